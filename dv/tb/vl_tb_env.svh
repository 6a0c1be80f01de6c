// ============================================================================
// vl_tb_env.svh : recorder, reset control and register access
// ============================================================================

`include "vl_tb_plant.svh"
`include "vl_tb_adapt.svh"

// Edge 0 must come by the fifth rising edge after rst_n rises mid-cycle
localparam int RELEASE_EDGES_MAX = 5;

// Slots kept for the latency check of runs longer than the slot history
localparam int LONG_RING = 1024;

class vl_env;
  virtual vl_sys_if  sys;
  virtual vl_axis_if axis;
  virtual vl_apb_if  apb;

  int                num_carriers;
  int                dpd_order;
  int                dpd_memory;
  int                cap_depth;

  string             test_name;
  int                seed;
  int                max_cycles = 400000;
  int                cycles;

  vl_rng             stimulus_rng;
  vl_rng             source_rng;
  vl_rng             bus_rng;
  vl_rng             test_rng;
  vl_rng             plant_rng;
  vl_modulator       modulator;
  vl_axis_source     source;
  vl_apb_master      master;
  vl_dac_monitor     monitor;
  vl_reg_table       reg_table;
  vl_plant           plant;

  function new(virtual vl_sys_if sys, virtual vl_axis_if axis, virtual vl_apb_if apb,
               int num_carriers, int dpd_order, int dpd_memory, int cap_depth,
               string test_name, int seed);
    this.sys = sys;
    this.axis = axis;
    this.apb = apb;
    this.num_carriers = num_carriers;
    this.dpd_order = dpd_order;
    this.dpd_memory = dpd_memory;
    this.cap_depth = cap_depth;
    this.test_name = test_name;
    this.seed = seed;
    stimulus_rng = new(longint'(seed) * 3 + 1);
    source_rng = new(longint'(seed) * 11 + 4);
    bus_rng = new(longint'(seed) * 5 + 2);
    test_rng = new(longint'(seed) * 7 + 3);
    plant_rng = new(longint'(seed) * 13 + 6);
    modulator = new(stimulus_rng);
    source = new(axis, source_rng);
    master = new(apb, bus_rng);
    monitor = new();
    plant = new(plant_rng);
    reg_table = new(build_value(num_carriers, dpd_order, dpd_memory, cap_depth));
    reset_state();
  endfunction

  // ==========================================================================
  // Recorder: one I and one D record per edge, an A record per transfer
  // ==========================================================================
  int segment_edge = -1;
  int release_edges;
  int reset_edges;
  int segments;
  bit stuck_reported;

  function void reset_asserted();
    if (sys.in_segment) trace.reset_after(segment_edge);
    sys.in_segment = 1'b0;
    release_edges = 0;
    reset_edges = 0;
    stuck_reported = 1'b0;
  endfunction

  // Called at every rising edge, before any flip-flop output changes
  function void sample_edge();
    cycles++;
    if (cycles == max_cycles) end_test($sformatf("watchdog after %0d cycles", cycles));

    if (!sys.in_segment) begin
      if (sys.rst_n) release_edges++;
      else reset_edges++;
      if (sys.rst_n && axis.tready === 1'b1) begin
        sys.in_segment = 1'b1;
        segment_edge = -1;
        segments++;
        trace.released();
        monitor.start_segment();
        plant.start_segment();
        trace.comment($sformatf("edge 0 at rising edge %0d after rst_n rose", release_edges));
        if (release_edges > RELEASE_EDGES_MAX)
          tb_error($sformatf("s_axis_tready rose %0d edges after rst_n, allowed %0d",
                             release_edges, RELEASE_EDGES_MAX));
      end else begin
        // the first edge of a reset is left out, as in the bound checkers
        if (sys.rst_n || reset_edges > 1) check_reset_outputs();
        if (sys.rst_n && release_edges > RELEASE_EDGES_MAX && !stuck_reported) begin
          tb_error($sformatf("block still in reset %0d edges after rst_n rose", release_edges));
          stuck_reported = 1'b1;
        end
      end
    end

    if (sys.in_segment) begin
      segment_edge++;
      record_edge(segment_edge);
      axis.drive_edge_num(segment_edge + 1);
      apb.drive_edge_num(segment_edge + 1);
    end else begin
      axis.drive_edge_num(-1);
      apb.drive_edge_num(-1);
    end
    if (plant.enabled) drive_feedback(sys.in_segment ? segment_edge : -1);
  endfunction

  // ==========================================================================
  // Plant: DAC sample in, ADC sample out for the next edge
  // ==========================================================================
  string window_name;
  int    window_first = -1;
  int    window_last = -1;
  real   window_re[];
  real   window_im[];
  bit    window_done;

  function void drive_feedback(int edge_num);
    bit      valid;
    shortint adc_i;
    shortint adc_q;
    plant.step(edge_num, sys.dac_valid === 1'b1, shortint'(sys.dac_i), shortint'(sys.dac_q), valid,
               adc_i, adc_q);
    sys.drive_adc(valid, adc_i[13:0], adc_q[13:0]);
    if (edge_num >= window_first && edge_num <= window_last && window_first >= 0) begin
      window_re[edge_num-window_first] = plant.out_re;
      window_im[edge_num-window_first] = plant.out_im;
      if (trace.fd != 0)
        $fwrite(trace.fd, "Y %0d %0.7f %0.7f\n", edge_num, plant.out_re, plant.out_im);
      if (edge_num == window_last) begin
        window_done = 1'b1;
        if (trace.fd != 0)
          $fwrite(trace.fd, "M %s %0d %0d\n", window_name, window_first, window_last);
      end
    end
  endfunction

  // Records the amplifier output for count edges from edge first on
  function void open_window(string name, int first, int count);
    window_name = name;
    window_first = first;
    window_last = first + count - 1;
    window_re = new[count];
    window_im = new[count];
    window_done = 1'b0;
  endfunction

  function void check_reset_outputs();
    if (axis.tready !== 1'b0 || apb.pready !== 1'b0 || apb.pslverr !== 1'b0 ||
        apb.prdata !== '0 || sys.dac_valid !== 1'b0 || sys.dac_i !== '0 ||
        sys.dac_q !== '0 || sys.irq !== 1'b0)
      tb_error($sformatf({"output not idle in reset: tready %b pready %b pslverr %b ",
                          "prdata %h dac_valid %b dac_i %h dac_q %h irq %b"}, axis.tready,
                         apb.pready, apb.pslverr, apb.prdata, sys.dac_valid, sys.dac_i,
                         sys.dac_q, sys.irq));
  endfunction

  function void record_edge(int edge_num);
    bit      ready = axis.tready;
    bit      valid = axis.tvalid;
    bit      taken = ready && valid;
    shortint in_i = taken ? shortint'(axis.tdata[15:0]) : 16'sd0;
    shortint in_q = taken ? shortint'(axis.tdata[31:16]) : 16'sd0;
    string   reason;

    if ($isunknown(axis.tready)) tb_error($sformatf("edge %0d: s_axis_tready unknown", edge_num));
    if (edge_num >= MAX_EDGES && !long_run)
      end_test($sformatf("edge %0d beyond the slot history", edge_num));
    trace.input_slot(edge_num, ready, valid, in_i, in_q);
    monitor.note_slot(edge_num, ready, taken, in_i, in_q);
    long_valid[edge_num%LONG_RING] = taken;

    if (apb.psel && apb.penable && apb.pready === 1'b1)
      trace.apb(edge_num, apb.pwrite, apb.paddr, apb.pwrite ? apb.pwdata : apb.prdata,
                apb.pwrite ? apb.pstrb : 4'b0000, apb.pslverr);

    if ($isunknown({sys.dac_valid, sys.dac_i, sys.dac_q, sys.irq}))
      tb_error($sformatf("edge %0d: DAC port or irq unknown", edge_num));
    trace.dac(edge_num, sys.dac_valid, shortint'(sys.dac_i), shortint'(sys.dac_q));
    if (record_feedback)
      trace.feedback(edge_num, sys.adc_valid === 1'b1, shortint'($signed(sys.adc_i)),
                     shortint'($signed(sys.adc_q)));
    if ($isunknown(sys.cfr_hold)) tb_error($sformatf("edge %0d: CFR hold unknown", edge_num));
    if (edge_num == 0 || sys.cfr_hold !== last_hold) trace.hold(edge_num, sys.cfr_hold === 1'b1);
    last_hold = sys.cfr_hold;
    if (edge_num - DAC_OFFSET >= MAX_EDGES) reason = check_long(edge_num);
    else
      reason = monitor.check(edge_num, sys.dac_valid, shortint'(sys.dac_i), shortint'(sys.dac_q));
    if (reason != "") tb_error(reason);
  endfunction

  logic last_hold;

  // The feedback port as sampled at every edge, for a check that rebuilds
  // captures the engine goes on from
  bit record_feedback;

  // Past the slot history only the latency and zero checks remain
  bit long_run;
  bit long_valid[LONG_RING];

  function string check_long(int edge_num);
    bit expect_valid = long_valid[(edge_num-DAC_OFFSET)%LONG_RING];
    if (sys.dac_valid != expect_valid)
      return $sformatf("edge %0d: dac_valid %0d for slot %0d, expected %0d", edge_num,
                       sys.dac_valid, edge_num - DAC_OFFSET, expect_valid);
    if (!sys.dac_valid && (sys.dac_i != 0 || sys.dac_q != 0))
      return $sformatf("edge %0d: invalid slot %0d leaves as (%0d, %0d), expected zero",
                       edge_num, edge_num - DAC_OFFSET, shortint'(sys.dac_i), shortint'(sys.dac_q));
    return "";
  endfunction

  // Edge number of the rising edge now being processed, or of the next one
  // when called between edges
  function int edge_now();
    return apb.edge_num;
  endfunction

  // ==========================================================================
  // Time
  // ==========================================================================
  task run_slots(int count);
    repeat (count) @(posedge sys.clk);
  endtask

  task run_until(int edge_num);
    while (!sys.in_segment || apb.edge_num < edge_num) @(posedge sys.clk);
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Assert rst_n at a random point inside a clock cycle
  task assert_reset();
    realtime offset;
    @(posedge sys.clk);
    offset = 0.1ns * real'(test_rng.range(1, 19));
    #offset sys.rst_n = 1'b0;
    tb_note($sformatf("rst_n asserted after edge %0d", segment_edge));
  endtask

  // Release rst_n mid-cycle after hold_cycles edges and wait for edge 0
  task release_reset(int hold_cycles);
    repeat (hold_cycles) @(posedge sys.clk);
    @(negedge sys.clk);
    sys.rst_n = 1'b1;
    wait (sys.in_segment);
    reset_state();
  endtask

  task reset_pulse(int hold_cycles);
    assert_reset();
    release_reset(hold_cycles);
  endtask

  // Release rst_n and start an APB transfer whose setup phase is the first
  // cycle out of reset, which must complete at edge 2
  task release_with_first_access(int hold_cycles, bit write, bit [11:0] addr, bit [31:0] data,
                                 bit [31:0] expected);
    bit [31:0] rdata;
    bit        err;
    repeat (hold_cycles) @(posedge sys.clk);
    @(negedge sys.clk);
    sys.rst_n = 1'b1;
    @(posedge axis.tready);
    master.skip_idle = 1'b1;
    master.transfer(write, addr, data, 4'hF, rdata, err);
    reset_state();
    if (write && !err) note_write(addr, data, 4'hF);
    cover_hit("access in the first cycle after reset");
    if (master.done_edge != 2)
      tb_error($sformatf("first access after reset completed at edge %0d, expected 2",
                         master.done_edge));
    if (err) tb_error($sformatf("first access after reset to %03x returned pslverr", addr));
    if (!write && rdata !== expected)
      tb_error($sformatf("first access after reset read %03x = %08x, expected %08x", addr,
                         rdata, expected));
  endtask

  // ==========================================================================
  // Register access
  // ==========================================================================
  function void check_wait_states(bit [11:0] addr);
    if (addr[11:2] != REG_CAP_DATA[11:2] && master.wait_states != 1)
      tb_error($sformatf("edge %0d: transfer to %03x took %0d wait states, expected 1",
                         master.done_edge, addr, master.wait_states));
  endfunction

  task reg_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit err;
    master.write(addr, data, strb, err);
    if (master.aborted) return;
    check_wait_states(addr);
    if (err)
      tb_error($sformatf("edge %0d: write %03x <= %08x strobes %1x refused", master.done_edge,
                         addr, data, strb));
    else note_write(addr, data, strb);
  endtask

  task reg_write_refused(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                         string why = "");
    bit err;
    master.write(addr, data, strb, err);
    if (master.aborted) return;
    check_wait_states(addr);
    if (!err) begin
      tb_error($sformatf("edge %0d: write %03x <= %08x accepted, expected pslverr (%s)",
                         master.done_edge, addr, data, why));
      note_write(addr, data, strb);
    end else cover_hit({"write refused: ", why});
  endtask

  task reg_read(bit [11:0] addr, output bit [31:0] data);
    bit err;
    master.read(addr, data, err);
    if (master.aborted) return;
    check_wait_states(addr);
    if (err) tb_error($sformatf("edge %0d: read %03x refused", master.done_edge, addr));
  endtask

  task reg_check(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = '1, string what = "");
    bit [31:0] data;
    reg_read(addr, data);
    if (master.aborted) return;
    if ((data & mask) !== (expected & mask))
      tb_error($sformatf("edge %0d: read %03x %s = %08x, expected %08x (mask %08x)",
                         master.done_edge, addr, what, data, expected, mask));
  endtask

  task reg_read_refused(bit [11:0] addr, string why = "");
    bit [31:0] data;
    bit        err;
    master.read(addr, data, err);
    if (master.aborted) return;
    check_wait_states(addr);
    if (!err)
      tb_error($sformatf("edge %0d: read %03x returned %08x, expected pslverr (%s)",
                         master.done_edge, addr, data, why));
    else cover_hit({"read refused: ", why});
  endtask

  // ==========================================================================
  // Testbench copy of the registers that tests drive
  // ==========================================================================
  bit [31:0] ctrl;
  int        frame_log2;
  bit [31:0] sh_freq  [MAX_CARRIERS];
  bit [31:0] sh_cfg   [MAX_CARRIERS];
  bit [31:0] sh_budget[MAX_CARRIERS];
  bit [31:0] coef_bank[2][COEF_ROWS*COEF_STRIDE];
  int        coef_active;
  bit        host_loaded[2];
  bit        commit_pending;
  bit [31:0] cfr_cfg;
  int        pulse_bank;
  bit        pulse_valid;

  // carriers and weights in force, from the commits seen
  bit        enabled_in_force[MAX_CARRIERS];
  int        weight_in_force[MAX_CARRIERS];

  function void reset_state();
    ctrl = 32'h1;
    frame_log2 = 15;
    commit_pending = 1'b0;
    coef_active = 0;
    host_loaded = '{1'b0, 1'b0};
    cfr_cfg = 32'h0004_4000;
    pulse_bank = 0;
    pulse_valid = 1'b0;
    for (int c = 0; c < MAX_CARRIERS; c++) begin
      sh_freq[c] = '0;
      sh_cfg[c] = '0;
      sh_budget[c] = '0;
      enabled_in_force[c] = 1'b0;
      weight_in_force[c] = 0;
    end
    for (int index = 0; index < COEF_ROWS * COEF_STRIDE; index++) begin
      coef_bank[0][index] = (index == 0) ? COEF_IDENTITY : '0;
      coef_bank[1][index] = '0;
    end
  endfunction

  function bit [31:0] merge_strobes(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
    bit [31:0] result = old;
    for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = data[8*b+:8];
    return result;
  endfunction

  // Track accepted writes to the registers the tests read back
  function void note_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    int offset;
    int carrier;
    int bank;
    if (addr == REG_CTRL) ctrl = merge_strobes(ctrl, data, strb) & 32'h7F;
    if (addr == REG_FRAME) begin
      frame_log2 = int'(merge_strobes(32'(frame_log2), data, strb) & 32'h1F);
      if (frame_log2 < FRAME_LOG2_MIN) frame_log2 = FRAME_LOG2_MIN;
      if (frame_log2 > FRAME_LOG2_MAX) frame_log2 = FRAME_LOG2_MAX;
    end
    if (addr >= REG_CAR_BASE && addr < REG_CAR_BASE + CAR_STRIDE * 12'(num_carriers)) begin
      carrier = (addr - REG_CAR_BASE) / CAR_STRIDE;
      offset = (addr - REG_CAR_BASE) % CAR_STRIDE;
      if (offset == CAR_SH_FREQ) sh_freq[carrier] = merge_strobes(sh_freq[carrier], data, strb);
      if (offset == CAR_SH_CFG)
        sh_cfg[carrier] = merge_strobes(sh_cfg[carrier], data, strb) & SH_CFG_MASK;
      if (offset == CAR_SH_BUDGET)
        sh_budget[carrier] = merge_strobes(sh_budget[carrier], data, strb) & SH_BUDGET_MASK;
    end
    if (addr >= REG_COEF_BASE && addr < REG_COEF_BASE + 2 * COEF_BANK_SPAN) begin
      offset = (addr - REG_COEF_BASE) / 4;
      bank = offset / (COEF_ROWS * COEF_STRIDE);
      offset = offset % (COEF_ROWS * COEF_STRIDE);
      coef_bank[bank][offset] = merge_strobes(coef_bank[bank][offset], data, strb);
    end
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================
  bit finished;
  int min_exact_outputs;
  int min_bounded_outputs;
  bit require_fewer_peaks;

  // Checks that the self-checks above were not vacuous
  function void final_checks();
    if (monitor.exact_outputs < min_exact_outputs)
      tb_error($sformatf("only %0d outputs checked unchanged, expected at least %0d",
                         monitor.exact_outputs, min_exact_outputs));
    if (monitor.bounded_outputs < min_bounded_outputs)
      tb_error($sformatf("only %0d outputs checked against the limit, expected at least %0d",
                         monitor.bounded_outputs, min_bounded_outputs));
    if (require_fewer_peaks) begin
      trace.comment($sformatf("samples above threshold: %0d at the input, %0d at the output",
                              monitor.inputs_above, monitor.outputs_above));
      if (monitor.inputs_above < 50)
        tb_error($sformatf("only %0d input samples above the threshold", monitor.inputs_above));
      else if (monitor.outputs_above >= monitor.inputs_above)
        tb_error($sformatf("CFR left %0d of %0d samples above the threshold",
                           monitor.outputs_above, monitor.inputs_above));
    end
  endfunction

  function void end_test(string reason);
    if (finished) return;
    finished = 1'b1;
    if (reason == "") final_checks();
    foreach (cover_count[name]) trace.comment($sformatf("cover %s %0d", name, cover_count[name]));
    trace.comment($sformatf("valid outputs %0d, checked unchanged %0d, checked bounded %0d",
                            monitor.valid_outputs, monitor.exact_outputs,
                            monitor.bounded_outputs));
    $display("tb: %0d segments, %0d valid outputs, %0d checked unchanged, %0d APB transfers",
             segments, monitor.valid_outputs, monitor.exact_outputs, master.transfers);
    if (reason == "" && error_count != 0) reason = first_error;
    if (reason == "") $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL %s", test_name, reason);
    trace.comment(reason == "" ? "result PASS" : {"result FAIL ", reason});
    trace.close();
    $finish;
  endfunction

  // Let every recorded slot reach its DAC record, then end
  task finish_test();
    run_slots(DAC_OFFSET + 16);
    end_test("");
  endtask
endclass
