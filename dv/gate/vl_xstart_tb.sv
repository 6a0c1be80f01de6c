// ============================================================================
// vl_xstart_tb.sv : control outputs known after a reset from X
// ============================================================================

module vl_xstart_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam realtime CLK_LOW = 1.041ns;
  localparam realtime CLK_HIGH = 1.042ns;

  // ---------------------------------------------------------------------------
  // Phases, in clock cycles
  // ---------------------------------------------------------------------------
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 2048;
  localparam int READY_EDGE = 4;
  localparam int STREAM_FIRST = 8;
  localparam int STREAM_LAST = 1500;
  localparam int APB_TIMEOUT = 16;

  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_STATUS = 12'h020;
  localparam logic [11:0] ADDR_UNMAPPED = 12'h038;
  localparam logic [31:0] ID_VALUE = 32'h564C4450;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        s_axis_tvalid = 1'b0;
  logic        s_axis_tready;
  logic [31:0] s_axis_tdata = '0;
  logic        dac_valid;
  logic [15:0] dac_i;
  logic [15:0] dac_q;
  logic        adc_valid = 1'b0;
  logic [13:0] adc_i = '0;
  logic [13:0] adc_q = '0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq;

  vl_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .dac_valid    (dac_valid),
      .dac_i        (dac_i),
      .dac_q        (dac_q),
      .adc_valid    (adc_valid),
      .adc_i        (adc_i),
      .adc_q        (adc_q),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  always begin
    #CLK_LOW clk = 1'b1;
    #CLK_HIGH clk = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Output monitor
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checked_edges = 0;
  int reset_edges = 0;
  int edge_after = -1;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("edge %0d after release: %s", edge_after, text);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_edges++;
      if ($isunknown({s_axis_tready, dac_valid, pready, pslverr, irq}))
        fail($sformatf("control output unknown in reset: tready %b dac_valid %b pready %b pslverr %b irq %b",
                       s_axis_tready, dac_valid, pready, pslverr, irq));
    end else if (edge_after >= 0 && edge_after < CHECK_CYCLES) begin
      checked_edges++;
      if ($isunknown(s_axis_tready)) fail("s_axis_tready unknown");
      if ($isunknown(dac_valid)) fail("dac_valid unknown");
      if ($isunknown(pready)) fail("pready unknown");
      if ($isunknown(pslverr)) fail("pslverr unknown");
      if ($isunknown(irq)) fail("irq unknown");
      if (edge_after >= READY_EDGE - 1 && s_axis_tready !== 1'b1)
        fail($sformatf("s_axis_tready %b out of reset with CTRL.ENABLE at its reset value",
                       s_axis_tready));
      if (irq !== 1'b0) fail($sformatf("irq %b with IRQ_EN at its reset value", irq));
    end
    if (edge_after >= 0) edge_after++;
  end

  // ---------------------------------------------------------------------------
  // APB read
  // ---------------------------------------------------------------------------
  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic err);
    int waited = 0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    pstrb = '0;
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < APB_TIMEOUT);
    data = prdata;
    err = pslverr;
    if (pready !== 1'b1) fail($sformatf("no pready in %0d cycles at 0x%03h", APB_TIMEOUT, addr));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin : main
    logic [31:0] data;
    logic        err;
    $display("tb: test xstart");

    // Every flop is unknown until reset falls, before the first rising edge
    #(CLK_LOW / 2) rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    edge_after = 0;

    // Stream of random samples
    fork
      begin
        wait (edge_after >= STREAM_FIRST);
        while (edge_after < STREAM_LAST) begin
          @(negedge clk);
          s_axis_tvalid = 1'b1;
          s_axis_tdata = $urandom;
        end
        @(negedge clk);
        s_axis_tvalid = 1'b0;
        s_axis_tdata = '0;
      end
    join_none

    // Reads in the first cycles out of reset and under traffic
    repeat (4) begin
      apb_read(ADDR_ID, data, err);
      if (data !== ID_VALUE || err !== 1'b0)
        fail($sformatf("ID read 0x%08h pslverr %b", data, err));
      apb_read(ADDR_STATUS, data, err);
      if ($isunknown(data) || err !== 1'b0)
        fail($sformatf("STATUS read 0x%08h pslverr %b", data, err));
      apb_read(ADDR_UNMAPPED, data, err);
      if (err !== 1'b1) fail($sformatf("unmapped read pslverr %b", err));
      repeat (300) @(posedge clk);
    end

    wait (edge_after >= CHECK_CYCLES);
    @(posedge clk);
    if (reset_edges != RESET_CYCLES) fail($sformatf("%0d edges checked in reset", reset_edges));
    if (checked_edges != CHECK_CYCLES) fail($sformatf("%0d edges checked", checked_edges));
    if (errors == 0) $display("TEST xstart PASS");
    else $display("TEST xstart FAIL %0d unknown or wrong control outputs", errors);
    $finish;
  end

endmodule
