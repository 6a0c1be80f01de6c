// ============================================================================
// vl_nwt_tb.sv : unit testbench of the Newton engine
// ============================================================================

`include "vl_tb_build.svh"

module vl_nwt_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int DPD_ORDER = `TB_DPD_ORDER;
  localparam int DPD_MEMORY = `TB_DPD_MEMORY;
  localparam int CAP_DEPTH = `TB_CAP_DEPTH;

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes and bounds
  // ---------------------------------------------------------------------------
  localparam int TB_COLS = DPD_ORDER * DPD_MEMORY;
  localparam int TB_ENTRIES = TB_COLS * (TB_COLS + 1) / 2 + TB_COLS;
  localparam int TB_PASSES = (TB_ENTRIES + VL_NWT_MACS - 1) / VL_NWT_MACS;
  localparam int TB_SAMPLES = CAP_DEPTH + VL_CAP_HIST;
  localparam int TB_CAP_WORDS = 1 << VL_CAP_AW;

  // One capture pass per group of 16 entries, plus read and MAC latency
  localparam int TB_PIPE_MARGIN = 64;
  localparam int TB_GRAM_BOUND = TB_PASSES * TB_SAMPLES + TB_PIPE_MARGIN;

  // Coarse solver bound, cubic in the columns for the factorization and
  // substitutions plus a reciprocal square root and reciprocal drain per
  // column. It is kept loose because a failed solve may stop at any phase.
  localparam int TB_FP_DRAIN = VL_FP_RSQRT_LAT + VL_FP_RECIP_LAT + 2 * VL_FP_ADD_LAT;
  localparam int TB_SOLVE_BOUND = TB_COLS * TB_COLS * (TB_COLS + 8) / 2 + 16 * TB_COLS * TB_FP_DRAIN;
  localparam int TB_CAND_BOUND = TB_COLS + 32;
  localparam int TB_STEP_BOUND = TB_GRAM_BOUND + TB_SOLVE_BOUND + TB_CAND_BOUND;
  localparam int TB_WATCHDOG = 3 * TB_STEP_BOUND;

  // ---------------------------------------------------------------------------
  // Register values and banks
  // ---------------------------------------------------------------------------
  localparam logic [23:0] TB_LAMBDA = 24'h008000;
  localparam logic [15:0] TB_MU = 16'h4000;
  localparam logic [15:0] TB_GI_ONE = 16'd16384;
  localparam logic [15:0] TB_A_ONE = 16'd16384;
  localparam logic TB_COMMITTED = 1'b0;
  localparam logic TB_CANDIDATE = 1'b1;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  `include "vl_unit_tb.svh"

  logic rst_n;

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  logic        seq_nwt_start;
  logic        seq_nwt_reuse;
  logic [ 3:0] seq_step_halvings;
  logic [31:0] cap_ginv;
  logic        nwt_busy;
  logic        nwt_done;
  logic        nwt_fail;
  logic        nwt_cap_rd_en;
  logic [13:0] nwt_cap_rd_addr;
  logic [31:0] cap_u_rd_data;
  logic [31:0] cap_y_rd_data;
  logic [ 6:0] nwt_coef_rd_index;
  logic [31:0] act_nwt_rd_data;
  logic        nwt_coef_wr_en;
  logic        nwt_coef_wr_bank;
  logic [ 6:0] nwt_coef_wr_index;
  logic [31:0] nwt_coef_wr_data;
  logic [31:0] nwt_step_rd_data;

  vl_nwt #(
      .DPD_ORDER (DPD_ORDER),
      .DPD_MEMORY(DPD_MEMORY),
      .CAP_DEPTH (CAP_DEPTH)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_nwt_start     (seq_nwt_start),
      .seq_nwt_reuse     (seq_nwt_reuse),
      .seq_nwt_bank      (TB_CANDIDATE),
      .seq_coef_committed(TB_COMMITTED),
      .seq_step_halvings (seq_step_halvings),
      .reg_adp_lambda    (TB_LAMBDA),
      .reg_adp_mu        (TB_MU),
      .nwt_busy          (nwt_busy),
      .nwt_done          (nwt_done),
      .nwt_fail          (nwt_fail),
      .cap_ginv          (cap_ginv),
      .nwt_cap_rd_en     (nwt_cap_rd_en),
      .nwt_cap_rd_addr   (nwt_cap_rd_addr),
      .cap_u_rd_data     (cap_u_rd_data),
      .cap_y_rd_data     (cap_y_rd_data),
      .nwt_coef_rd_index (nwt_coef_rd_index),
      .act_nwt_rd_data   (act_nwt_rd_data),
      .nwt_coef_wr_en    (nwt_coef_wr_en),
      .nwt_coef_wr_bank  (nwt_coef_wr_bank),
      .nwt_coef_wr_index (nwt_coef_wr_index),
      .nwt_coef_wr_data  (nwt_coef_wr_data),
      .reg_step_rd_index (6'd0),
      .reg_step_rd_imag  (1'b0),
      .nwt_step_rd_data  (nwt_step_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Capture memory, u and aligned y
  // ---------------------------------------------------------------------------
  logic [31:0] cap_u_mem[TB_CAP_WORDS];
  logic [31:0] cap_y_mem[TB_CAP_WORDS];

  always @(posedge clk) begin
    if (nwt_cap_rd_en) begin
      cap_u_rd_data <= cap_u_mem[nwt_cap_rd_addr];
      cap_y_rd_data <= cap_y_mem[nwt_cap_rd_addr];
    end
  end

  // ---------------------------------------------------------------------------
  // Committed bank, identity set
  // ---------------------------------------------------------------------------
  logic [31:0] coef_mem[1 << VL_COEF_AW];

  always @(posedge clk) begin
    act_nwt_rd_data <= coef_mem[nwt_coef_rd_index];
  end

  // ---------------------------------------------------------------------------
  // Step monitor
  // ---------------------------------------------------------------------------
  int step_cycles;
  int done_count;
  int fail_count;
  int done_fail_count;
  int write_count;
  int committed_writes;
  int bad_index_writes;
  int repeat_writes;
  int done_cycle;
  int capture_reads;
  int unknown_cycles;
  bit written[1 << VL_COEF_AW];
  logic [31:0] written_data[1 << VL_COEF_AW];

  function automatic bit column_index(int index);
    return (index / VL_COEF_STRIDE < DPD_ORDER) && (index % VL_COEF_STRIDE < DPD_MEMORY);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      step_cycles <= step_cycles + 1;
      if ($isunknown({nwt_busy, nwt_done, nwt_fail, nwt_cap_rd_en, nwt_coef_wr_en}))
        unknown_cycles <= unknown_cycles + 1;
      if (nwt_cap_rd_en && $isunknown(nwt_cap_rd_addr)) unknown_cycles <= unknown_cycles + 1;
      if (nwt_coef_wr_en && $isunknown({nwt_coef_wr_bank, nwt_coef_wr_index, nwt_coef_wr_data}))
        unknown_cycles <= unknown_cycles + 1;
      if (nwt_done) begin
        done_count <= done_count + 1;
        done_cycle <= step_cycles;
      end
      if (nwt_fail) fail_count <= fail_count + 1;
      if (nwt_cap_rd_en) capture_reads <= capture_reads + 1;
      if (nwt_done && nwt_fail) done_fail_count <= done_fail_count + 1;
      if (nwt_coef_wr_en) begin
        write_count <= write_count + 1;
        if (nwt_coef_wr_bank == TB_COMMITTED) committed_writes <= committed_writes + 1;
        if (!column_index(int'(nwt_coef_wr_index))) bad_index_writes <= bad_index_writes + 1;
        if (written[nwt_coef_wr_index]) repeat_writes <= repeat_writes + 1;
        written[nwt_coef_wr_index] <= 1'b1;
        written_data[nwt_coef_wr_index] <= nwt_coef_wr_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    repeat (TB_WATCHDOG) @(posedge clk);
    $error("watchdog expired after %0d cycles", TB_WATCHDOG);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  task automatic report(string name, bit ok, string detail);
    if (ok) passed++;
    else failed++;
    tb_result(name, ok, detail);
  endtask

  task automatic fill_zero();
    foreach (cap_u_mem[index]) begin
      cap_u_mem[index] = '0;
      cap_y_mem[index] = '0;
    end
  endtask

  task automatic fill_random();
    foreach (cap_u_mem[index]) begin
      cap_u_mem[index] = $urandom;
      cap_y_mem[index] = $urandom;
    end
  endtask

  // Every case starts from reset, so that a hung step fails only its own case.
  task automatic reset_engine();
    rst_n = 1'b0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
  endtask

  task automatic run_step(bit kept = 1'b0);
    if (!kept) reset_engine();
    step_cycles      = 0;
    capture_reads    = 0;
    done_count       = 0;
    fail_count       = 0;
    done_fail_count  = 0;
    write_count      = 0;
    committed_writes = 0;
    bad_index_writes = 0;
    repeat_writes    = 0;
    unknown_cycles   = 0;
    done_cycle       = -1;
    foreach (written[index]) written[index] = 1'b0;
    seq_nwt_start = 1'b1;
    seq_nwt_reuse = kept;
    @(negedge clk);
    seq_nwt_start = 1'b0;
    seq_nwt_reuse = 1'b0;
    while (done_count == 0 && step_cycles <= TB_STEP_BOUND) @(negedge clk);
    repeat (TB_CAND_BOUND) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  initial begin
    rst_n             = 1'b0;
    seq_nwt_start     = 1'b0;
    seq_nwt_reuse     = 1'b0;
    seq_step_halvings = 4'd0;
    cap_ginv      = {16'd0, TB_GI_ONE};
    foreach (coef_mem[index]) coef_mem[index] = '0;
    coef_mem[0] = {16'd0, TB_A_ONE};
    step_cycles = 0;

    // all-zero capture fails the equilibration
    fill_zero();
    run_step();
    $display("zero_capture: done after %0d cycles, bound %0d", done_cycle, TB_STEP_BOUND);
    report("zero_capture",
           done_count == 1 && done_fail_count == 1 && fail_count == 1 &&
           done_cycle <= TB_STEP_BOUND && write_count == 0 && nwt_busy === 1'b0 &&
           unknown_cycles == 0,
           $sformatf(
           "done %0d, done with fail %0d, fail %0d, cycle %0d, writes %0d, busy %0b, unknown %0d",
           done_count,
           done_fail_count,
           fail_count,
           done_cycle,
           write_count,
           nwt_busy,
           unknown_cycles
           ));

    // random capture solves
    fill_random();
    run_step();
    $display("random_capture: done after %0d cycles, bound %0d", done_cycle, TB_STEP_BOUND);
    report("random_capture",
           done_count == 1 && fail_count == 0 && done_cycle <= TB_STEP_BOUND &&
           write_count == TB_COLS && committed_writes == 0 && bad_index_writes == 0 &&
           repeat_writes == 0 && nwt_busy === 1'b0 && unknown_cycles == 0,
           $sformatf(
           "done %0d, fail %0d, cycle %0d, writes %0d, committed %0d, bad index %0d, repeated %0d, unknown %0d",
           done_count,
           fail_count,
           done_cycle,
           write_count,
           committed_writes,
           bad_index_writes,
           repeat_writes,
           unknown_cycles
           ));

    // The kept step written again with one halving. The identity set is
    // committed, so every new coefficient less its committed value must be
    // half that of the first candidate, within the two roundings.
    begin
      logic [31:0] first[1 << VL_COEF_AW];
      automatic int off = 0;
      first = written_data;
      seq_step_halvings = 4'd1;
      run_step(1'b1);
      seq_step_halvings = 4'd0;
      for (int index = 0; index < (1 << VL_COEF_AW); index++) begin
        if (!column_index(index)) continue;
        for (int part = 0; part < 2; part++) begin
          automatic int base = (index == 0 && part == 0) ? int'(TB_A_ONE) : 0;
          automatic int full = int'($signed(first[index][16*part+:16])) - base;
          automatic int half = int'($signed(written_data[index][16*part+:16])) - base;
          if (2 * half - full > 2 || full - 2 * half > 2) off++;
        end
      end
      $display("kept_step: done after %0d cycles, bound %0d", done_cycle, TB_CAND_BOUND);
      report("kept_step",
             done_count == 1 && fail_count == 0 && done_cycle <= TB_CAND_BOUND &&
             capture_reads == 0 && write_count == TB_COLS && committed_writes == 0 &&
             bad_index_writes == 0 && repeat_writes == 0 && off == 0 && nwt_busy === 1'b0 &&
             unknown_cycles == 0,
             $sformatf(
             "done %0d, fail %0d, cycle %0d, capture reads %0d, writes %0d, committed %0d, bad index %0d, repeated %0d, not halved %0d, unknown %0d",
             done_count,
             fail_count,
             done_cycle,
             capture_reads,
             write_count,
             committed_writes,
             bad_index_writes,
             repeat_writes,
             off,
             unknown_cycles
             ));
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
