// ============================================================================
// tb.sv : top-level testbench for vl_top
// ============================================================================

`include "vl_tb_build.svh"

module tb;
  timeunit 1ns; timeprecision 1ps;
  import vl_tb_pkg::*;

  localparam int NUM_CARRIERS = `TB_NUM_CARRIERS;
  localparam int DPD_ORDER = `TB_DPD_ORDER;
  localparam int DPD_MEMORY = `TB_DPD_MEMORY;
  localparam int CAP_DEPTH = `TB_CAP_DEPTH;

  // The two halves of the 480 MHz clock add up to 2.083 ns
  localparam realtime CLK_LOW = 1.041ns;
  localparam realtime CLK_HIGH = 1.042ns;

  logic clk = 1'b0;

  vl_sys_if sys (.clk(clk));
  vl_axis_if axis (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  vl_apb_if apb (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

`ifdef TB_GATE
  // The netlist has the default build fixed in it and takes no parameters
  initial
    if (NUM_CARRIERS != 8 || DPD_ORDER != 7 || DPD_MEMORY != 4 || CAP_DEPTH != 4096)
      $fatal(1, "tb: the netlist holds the default build only");

  vl_top dut (
`else
  vl_top #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .DPD_ORDER   (DPD_ORDER),
      .DPD_MEMORY  (DPD_MEMORY),
      .CAP_DEPTH   (CAP_DEPTH)
  ) dut (
`endif
      .clk          (clk),
      .rst_n        (sys.rst_n),
      .s_axis_tvalid(axis.tvalid),
      .s_axis_tready(axis.tready),
      .s_axis_tdata (axis.tdata),
      .dac_valid    (sys.dac_valid),
      .dac_i        (sys.dac_i),
      .dac_q        (sys.dac_q),
      .adc_valid    (sys.adc_valid),
      .adc_i        (sys.adc_i),
      .adc_q        (sys.adc_q),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .paddr        (apb.paddr),
      .pwdata       (apb.pwdata),
      .pstrb        (apb.pstrb),
      .pprot        (apb.pprot),
      .pready       (apb.pready),
      .prdata       (apb.prdata),
      .pslverr      (apb.pslverr),
      .irq          (sys.irq)
  );

  // ==========================================================================
  // Clock and recorder
  // ==========================================================================
  vl_tests env;

  always begin
    #CLK_LOW clk = 1'b1;
    #CLK_HIGH clk = 1'b0;
  end

  always @(negedge sys.rst_n) if (env != null) env.reset_asserted();

  always @(posedge clk) if (env != null) env.sample_edge();

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin : main
    string test_name;
    string trace_path;
    int    seed;
    int    max_cycles;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "passthrough";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TRACE=%s", trace_path)) trace_path = "trace.txt";
    $display("tb: test %s seed %0d", test_name, seed);

    env = new(sys, axis, apb, NUM_CARRIERS, DPD_ORDER, DPD_MEMORY, CAP_DEPTH, test_name, seed);
    if ($value$plusargs("MAX_CYCLES=%d", max_cycles)) env.max_cycles = max_cycles;
    if (!trace.open(trace_path)) env.end_test({"cannot open trace ", trace_path});
    trace.param("test", test_name);
    trace.param_int("seed", seed);
    trace.param_int("NUM_CARRIERS", NUM_CARRIERS);
    trace.param_int("DPD_ORDER", DPD_ORDER);
    trace.param_int("DPD_MEMORY", DPD_MEMORY);
    trace.param_int("CAP_DEPTH", CAP_DEPTH);

    #(CLK_LOW / 2) sys.rst_n = 1'b0;
    env.run();
  end

endmodule
