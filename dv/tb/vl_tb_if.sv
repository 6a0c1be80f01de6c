// ============================================================================
// vl_tb_if.sv : testbench interfaces for the ports of vl_top
// ============================================================================

interface vl_sys_if (
    input logic clk
);
  timeunit 1ns; timeprecision 1ps;

  // rst_n falls before the first rising edge
  logic        rst_n = 1'b1;

  logic        dac_valid;
  logic [15:0] dac_i;
  logic [15:0] dac_q;
  logic        irq;
  logic        adc_valid = 1'b0;
  logic [13:0] adc_i = '0;
  logic [13:0] adc_q = '0;

  // set by the recorder from edge 0 of a reset segment until rst_n falls
  logic        in_segment = 1'b0;

  // CFR hold of the sequencer, driven by a bound probe
  logic        cfr_hold;
endinterface

interface vl_axis_if (
    input logic clk,
    input logic rst_n
);
  timeunit 1ns; timeprecision 1ps;

  logic        tvalid = 1'b0;
  logic        tready;
  logic [31:0] tdata = '0;

  // number of the current rising edge, updated by the recorder
  int          edge_num = -1;
endinterface

interface vl_apb_if (
    input logic clk,
    input logic rst_n
);
  timeunit 1ns; timeprecision 1ps;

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

  // number of the current rising edge, updated by the recorder
  int          edge_num = -1;
endinterface
