// ============================================================================
// vl_fsc_ctl_tb.sv : unit testbench of the fair-share control unit
// ============================================================================

module vl_fsc_ctl_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int NUM_CARRIERS = 8;

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes and bounds
  // ---------------------------------------------------------------------------
  localparam int TB_MAX = VL_MAX_CARRIERS;
  localparam int TB_ACC_W = VL_FSC_ACC_W;
  localparam int TB_DONE_BOUND = 1024;
  localparam int TB_TIMEOUT = 4096;
  localparam int TB_SHARE_TOL = 2;
  localparam int TB_IDLE_GAP = 16;
  localparam int TB_RESTART_MAX = 200;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  `include "vl_unit_tb.svh"

  logic rst_n;

  // ---------------------------------------------------------------------------
  // Inputs shared by the three builds
  // ---------------------------------------------------------------------------
  logic [TB_MAX*TB_ACC_W-1:0] acc_x;
  logic [TB_MAX*TB_ACC_W-1:0] acc_r;
  logic [TB_MAX*TB_ACC_W-1:0] win_x;
  logic [TB_MAX*TB_ACC_W-1:0] win_r;
  logic [         TB_MAX-1:0] enable;
  logic [       TB_MAX*2-1:0] classes;
  logic [                4:0] log2;
  logic [      TB_MAX*16-1:0] budget;
  logic [               15:0] signal_floor;
  logic [               31:0] guard;
  logic [                2:0] meas_done;

  // ---------------------------------------------------------------------------
  // Units under test: 8, 3 and 1 carriers
  // ---------------------------------------------------------------------------
  localparam int TB_BUILDS = 3;
  localparam int TB_SIZES[TB_BUILDS] = '{8, 3, 1};

  logic [TB_BUILDS-1:0] done;
  logic [   TB_MAX-1:0] live        [TB_BUILDS];
  logic [   TB_MAX-1:0] silent      [TB_BUILDS];
  logic [   TB_MAX-1:0] over_share  [TB_BUILDS];
  logic [TB_BUILDS-1:0] over_budget;
  logic [TB_BUILDS-1:0] margin;
  logic [TB_MAX*32-1:0] share       [TB_BUILDS];

  for (genvar build = 0; build < TB_BUILDS; build++) begin : g_dut
    localparam int N = TB_SIZES[build];

    logic [N-1:0] dut_live;
    logic [N-1:0] dut_silent;
    logic [N-1:0] dut_over_share;
    logic [N*32-1:0] dut_share;

    vl_fsc_ctl #(
        .NUM_CARRIERS(N)
    ) dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .meas_done       (meas_done[build]),
        .meas_acc_x      (acc_x[N*TB_ACC_W-1:0]),
        .meas_acc_r      (acc_r[N*TB_ACC_W-1:0]),
        .meas_enable     (enable[N-1:0]),
        .meas_class      (classes[N*2-1:0]),
        .meas_log2       (log2),
        .reg_act_budget  (budget[N*16-1:0]),
        .reg_signal_floor(signal_floor),
        .reg_fsc_guard   (guard),
        .win_acc_x       (win_x[N*TB_ACC_W-1:0]),
        .win_acc_r       (win_r[N*TB_ACC_W-1:0]),
        .ctl_done        (done[build]),
        .ctl_live        (dut_live),
        .ctl_silent      (dut_silent),
        .ctl_over_share  (dut_over_share),
        .ctl_over_budget (over_budget[build]),
        .ctl_margin      (margin[build]),
        .ctl_share       (dut_share)
    );

    assign live[build]       = TB_MAX'(dut_live);
    assign silent[build]     = TB_MAX'(dut_silent);
    assign over_share[build] = TB_MAX'(dut_over_share);
    assign share[build]      = (TB_MAX * 32)'(dut_share);
  end

  // ---------------------------------------------------------------------------
  // Done monitor
  // ---------------------------------------------------------------------------
  int done_count  [TB_BUILDS];
  int done_unknown[TB_BUILDS];
  int cycle;

  // An unknown ctl_done is counted as a pulse, which fails the single-pulse
  // checks, and in done_unknown, which fails every later comparison.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int build = 0; build < TB_BUILDS; build++) begin
      if (rst_n && done[build] !== 1'b0) done_count[build] <= done_count[build] + 1;
      if (rst_n && $isunknown(done[build])) done_unknown[build] <= done_unknown[build] + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  int    passed = 0;
  int    failed = 0;
  string group_name = "";
  int    group_cases = 0;
  int    group_errors = 0;
  int    max_latency = 0;

  task automatic report(string name, bit ok, string detail);
    if (ok) passed++;
    else failed++;
    tb_result(name, ok, detail);
  endtask

  task automatic close_group();
    if (group_name != "") begin
      report(group_name, group_cases > 0 && group_errors == 0, $sformatf(
             "%0d of %0d cases wrong", group_errors, group_cases));
    end
    group_cases  = 0;
    group_errors = 0;
  endtask

  // ---------------------------------------------------------------------------
  // One case
  // ---------------------------------------------------------------------------
  typedef struct {
    string                      group;
    int                         size;
    logic [TB_MAX*TB_ACC_W-1:0] acc_x;
    logic [TB_MAX*TB_ACC_W-1:0] acc_r;
    logic [TB_MAX*TB_ACC_W-1:0] win_x;
    logic [TB_MAX*TB_ACC_W-1:0] win_r;
    logic [TB_MAX-1:0]          enable;
    logic [TB_MAX*2-1:0]        classes;
    logic [4:0]                 log2;
    logic [TB_MAX*16-1:0]       budget;
    logic [15:0]                signal_floor;
    logic [31:0]                guard;
    logic [7:0]                 live;
    logic [7:0]                 silent;
    logic [7:0]                 over_share;
    logic                       over_budget;
    logic                       margin;
    logic [31:0]                share[TB_MAX];
  } expect_t;

  function automatic int build_of(int size);
    for (int build = 0; build < TB_BUILDS; build++) begin
      if (TB_SIZES[build] == size) return build;
    end
    return -1;
  endfunction

  int share_error = 0;
  int evm_error = 0;

  function automatic int max(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int distance(logic [15:0] a, logic [15:0] b);
    return (a > b) ? int'(a - b) : int'(b - a);
  endfunction

  task automatic randomize_inputs();
    for (int c = 0; c < TB_MAX; c++) begin
      acc_x[c*TB_ACC_W+:TB_ACC_W] = {$urandom, $urandom} & {2'b00, {(TB_ACC_W - 2) {1'b1}}};
      acc_r[c*TB_ACC_W+:TB_ACC_W] = {$urandom, $urandom} & {2'b00, {(TB_ACC_W - 2) {1'b1}}};
      win_x[c*TB_ACC_W+:TB_ACC_W] = {$urandom, $urandom} & {2'b00, {(TB_ACC_W - 2) {1'b1}}};
      win_r[c*TB_ACC_W+:TB_ACC_W] = {$urandom, $urandom} & {2'b00, {(TB_ACC_W - 2) {1'b1}}};
      budget[c*16+:16] = 16'($urandom);
    end
    enable       = 8'($urandom);
    classes      = 16'($urandom);
    signal_floor = 16'($urandom);
    guard        = $urandom;
  endtask

  task automatic apply(expect_t expected);
    acc_x        = expected.acc_x;
    acc_r        = expected.acc_r;
    win_x        = expected.win_x;
    win_r        = expected.win_r;
    enable       = expected.enable;
    classes      = expected.classes;
    log2         = expected.log2;
    budget       = expected.budget;
    signal_floor = expected.signal_floor;
    guard        = expected.guard;
  endtask

  task automatic pulse_done(int build);
    meas_done[build] = 1'b1;
    @(negedge clk);
    meas_done[build] = 1'b0;
  endtask

  // Returns the latency in cycles, or -1 without a ctl_done
  task automatic evaluate(int build, output int latency);
    int start;
    int first;
    first = done_count[build];
    start = cycle;
    pulse_done(build);
    latency = -1;
    while (cycle - start <= TB_TIMEOUT) begin
      @(negedge clk);
      if (done_count[build] != first) begin
        latency = cycle - start - 1;
        break;
      end
    end
    repeat (TB_IDLE_GAP) @(negedge clk);
    if (done_count[build] != first + 1) latency = -1;
  endtask

  function automatic string compare(int build, expect_t expected);
    string problems = "";
    if (done_unknown[build] != 0)
      problems = {problems, $sformatf(" ctl_done unknown in %0d cycles", done_unknown[build])};
    if (live[build] !== expected.live)
      problems = {problems, $sformatf(" live %h/%h", live[build], expected.live)};
    if (silent[build] !== expected.silent)
      problems = {problems, $sformatf(" silent %h/%h", silent[build], expected.silent)};
    if (over_share[build] !== expected.over_share)
      problems = {problems, $sformatf(" over_share %h/%h", over_share[build], expected.over_share)};
    if (over_budget[build] !== expected.over_budget)
      problems = {
        problems, $sformatf(" over_budget %b/%b", over_budget[build], expected.over_budget)
      };
    if (margin[build] !== expected.margin)
      problems = {problems, $sformatf(" margin %b/%b", margin[build], expected.margin)};
    for (int c = 0; c < TB_MAX; c++) begin
      logic [31:0] got;
      int share_distance;
      int evm_distance;
      got = share[build][c*32+:32];
      share_distance = distance(got[15:0], expected.share[c][15:0]);
      evm_distance = distance(got[31:16], expected.share[c][31:16]);
      if (c >= expected.size || !expected.live[c]) begin
        if (got !== 0) problems = {problems, $sformatf(" share[%0d] %h not zero", c, got)};
      end else begin
        share_error = max(share_error, share_distance);
        evm_error   = max(evm_error, evm_distance);
        if ($isunknown(got) || share_distance > TB_SHARE_TOL || evm_distance > TB_SHARE_TOL) begin
          problems = {problems, $sformatf(" share[%0d] %h/%h", c, got, expected.share[c])};
        end
      end
    end
    return problems;
  endfunction

  // ---------------------------------------------------------------------------
  // Evaluation to be dropped
  // ---------------------------------------------------------------------------
  localparam int TB_OUTPUTS_W = TB_MAX * 35 + 2;

  function automatic logic [TB_OUTPUTS_W-1:0] outputs_of(int build);
    return {
      live[build], silent[build], over_share[build], over_budget[build], margin[build], share[build]
    };
  endfunction

  // Starts an evaluation of random sums and waits 1 to TB_RESTART_MAX cycles
  // before the restart. An evaluation that ends in the wait is not dropped,
  // so another one is started with at most half the wait, up to
  // TB_RESTART_TRIES times, and the case fails if none was dropped.
  localparam int TB_RESTART_TRIES = 8;

  task automatic start_dropped(int build, output string problems);
    int                      done_before;
    int                      wait_limit;
    int                      wait_cycles;
    int                      tries;
    int                      unheld;
    logic [TB_OUTPUTS_W-1:0] held;
    problems   = "";
    unheld     = 0;
    wait_limit = TB_RESTART_MAX;
    tries      = 0;
    do begin
      tries++;
      randomize_inputs();
      done_before = done_count[build];
      held        = outputs_of(build);
      pulse_done(build);
      wait_cycles = $urandom_range(wait_limit, 1);
      for (int step = 0; step <= wait_cycles; step++) begin
        if (outputs_of(build) !== held && done[build] !== 1'b1) unheld++;
        held = outputs_of(build);
        if (step < wait_cycles) @(negedge clk);
      end
      wait_limit = (wait_cycles > 1) ? wait_cycles / 2 : 1;
    end while (done_count[build] != done_before && tries < TB_RESTART_TRIES);

    if (done_count[build] != done_before) begin
      problems = {
        problems,
        $sformatf(" every evaluation of %0d ended before its restart, none dropped", tries)
      };
    end
    if (unheld != 0) begin
      problems = {
        problems, $sformatf(" outputs changed without ctl_done in %0d cycles of the wait", unheld)
      };
    end
  endtask

  // ---------------------------------------------------------------------------
  // Vector file
  // ---------------------------------------------------------------------------
  int file;

  function automatic bit read_case(output expect_t expected);
    int          got;
    logic [63:0] value;
    logic [15:0] raise_guard;
    logic [15:0] lower_guard;
    got = $fscanf(
        file,
        "%s %h %h %h %h %h %h",
        expected.group,
        expected.size,
        expected.enable,
        expected.log2,
        expected.signal_floor,
        raise_guard,
        lower_guard
    );
    if (got != 7) return 1'b0;
    expected.guard = {lower_guard, raise_guard};
    expected.acc_x   = '0;
    expected.acc_r   = '0;
    expected.win_x   = '0;
    expected.win_r   = '0;
    expected.budget  = '0;
    expected.classes = '0;
    for (int c = 0; c < expected.size; c++) begin
      got = $fscanf(file, "%h", value);
      expected.classes[c*2+:2] = value[1:0];
      got = got + $fscanf(file, "%h", value);
      expected.acc_x[c*TB_ACC_W+:TB_ACC_W] = value[TB_ACC_W-1:0];
      got = got + $fscanf(file, "%h", value);
      expected.acc_r[c*TB_ACC_W+:TB_ACC_W] = value[TB_ACC_W-1:0];
      got = got + $fscanf(file, "%h", value);
      expected.budget[c*16+:16] = value[15:0];
      got = got + $fscanf(file, "%h", value);
      expected.win_x[c*TB_ACC_W+:TB_ACC_W] = value[TB_ACC_W-1:0];
      got = got + $fscanf(file, "%h", value);
      expected.win_r[c*TB_ACC_W+:TB_ACC_W] = value[TB_ACC_W-1:0];
      if (got != 6) return 1'b0;
    end
    got = $fscanf(
        file,
        "%h %h %h %h %h",
        expected.live,
        expected.silent,
        expected.over_share,
        expected.over_budget,
        expected.margin
    );
    if (got != 5) return 1'b0;
    for (int c = 0; c < TB_MAX; c++) expected.share[c] = '0;
    for (int c = 0; c < expected.size; c++) begin
      got = $fscanf(file, "%h", expected.share[c]);
      if (got != 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  string   path;
  expect_t expected;
  expect_t last;
  int      latency;
  int      build;
  int      cases_read;
  string   problems;
  string   restart_problems;
  string   name;

  initial begin
    rst_n        = 1'b0;
    meas_done    = '0;
    cycle        = 0;
    acc_x        = '0;
    acc_r        = '0;
    win_x        = '0;
    win_r        = '0;
    enable       = '0;
    classes      = '0;
    log2         = 5'd15;
    budget       = '0;
    signal_floor = '0;
    guard        = '0;
    foreach (done_count[index]) done_count[index] = 0;
    foreach (done_unknown[index]) done_unknown[index] = 0;
    repeat (8) @(negedge clk);

    // reset values
    report("reset_outputs",
           {done, over_budget, margin} === '0 && {live[0], live[1], live[2]} === '0 &&
           {silent[0], silent[1], silent[2]} === '0 &&
           {over_share[0], over_share[1], over_share[2]} === '0 &&
           {share[0], share[1], share[2]} === '0,
           "outputs not cleared by reset");
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // vectors written by the reference script
    if (!$value$plusargs("vectors=%s", path)) path = "build/unit/vl_fsc_ctl_vectors.txt";
    file = $fopen(path, "r");
    if (file == 0) begin
      report("vectors_open", 1'b0, {"cannot open ", path});
    end else begin
      cases_read = 0;
      while (read_case(
          expected
      )) begin
        build = build_of(expected.size);
        name  = $sformatf("%s_n%0d", expected.group, expected.size);
        if (name != group_name) begin
          close_group();
          group_name = name;
        end
        group_cases++;
        cases_read++;
        if (build < 0) begin
          group_errors++;
          $error("no build with %0d carriers", expected.size);
          continue;
        end

        // a restart drops an evaluation of other sums in mid-flight
        restart_problems = "";
        if (expected.group == "restart") start_dropped(build, restart_problems);

        apply(expected);
        evaluate(build, latency);
        if (latency > max_latency) max_latency = latency;
        problems = {compare(build, expected), restart_problems};
        if (latency < 0 || latency > TB_DONE_BOUND) begin
          problems = {problems, $sformatf(" latency %0d", latency)};
        end
        if (problems != "") begin
          group_errors++;
          $display("%s case %0d:%s", name, group_cases, problems);
        end
        if (expected.size == TB_MAX) last = expected;
      end
      close_group();
      $fclose(file);
      report("vectors_read", cases_read > 300, $sformatf("%0d cases read", cases_read));
      $display("longest meas_done to ctl_done: %0d cycles", max_latency);
      $display("largest SHARE error: share %0d LSB, EVM %0d LSB", share_error, evm_error);
    end

    // reset in mid-evaluation clears the outputs and drops the evaluation
    apply(last);
    build = 0;
    pulse_done(build);
    repeat (60) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    begin
      bit cleared;
      int done_before;
      cleared = {live[0], silent[0], over_share[0], share[0], over_budget[0], margin[0]} === '0;
      rst_n = 1'b1;
      done_before = done_count[0];
      repeat (TB_DONE_BOUND + 64) @(negedge clk);
      report("reset_mid_evaluation", cleared && done_count[0] == done_before, $sformatf(
             "cleared %0b, done pulses %0d", cleared, done_count[0] - done_before));
    end

    // evaluation started in the first cycle after reset
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    evaluate(0, latency);
    problems = compare(0, last);
    report("first_cycle_after_reset", latency >= 0 && latency <= TB_DONE_BOUND && problems == "",
           $sformatf("latency %0d%s", latency, problems));

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
