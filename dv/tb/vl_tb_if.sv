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

  // ==========================================================================
  // Staged drives
  // ==========================================================================
  // A nonblocking assignment made in class code costs Verilator a process of
  // its own on every call. The classes stage a value with a function instead,
  // and a process here applies it in the nonblocking region of the same time
  // step, so every port sees the same values at the same time.
  logic        adc_valid_next;
  logic [13:0] adc_i_next;
  logic [13:0] adc_q_next;
  int          adc_drives = 0;

  always @(adc_drives) begin
    adc_valid <= adc_valid_next;
    adc_i     <= adc_i_next;
    adc_q     <= adc_q_next;
  end

  function automatic void drive_adc(logic valid, logic [13:0] i, logic [13:0] q);
    adc_valid_next = valid;
    adc_i_next = i;
    adc_q_next = q;
    adc_drives++;
  endfunction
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

  // ==========================================================================
  // Staged drives, as in vl_sys_if
  // ==========================================================================
  logic        tvalid_next;
  logic [31:0] tdata_next;
  int          edge_num_next;
  int          tvalid_drives = 0;
  int          tdata_drives = 0;
  int          edge_num_drives = 0;

  always @(tvalid_drives) tvalid <= tvalid_next;

  always @(tdata_drives) tdata <= tdata_next;

  always @(edge_num_drives) edge_num <= edge_num_next;

  function automatic void drive_tvalid(logic value);
    tvalid_next = value;
    tvalid_drives++;
  endfunction

  function automatic void drive_tdata(logic [31:0] value);
    tdata_next = value;
    tdata_drives++;
  endfunction

  function automatic void drive_edge_num(int value);
    edge_num_next = value;
    edge_num_drives++;
  endfunction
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

  // ==========================================================================
  // Staged drives, as in vl_sys_if
  // ==========================================================================
  logic        psel_next;
  logic        penable_next;
  logic        pwrite_next;
  logic [11:0] paddr_next;
  logic [31:0] pwdata_next;
  logic [ 3:0] pstrb_next;
  logic [ 2:0] pprot_next;
  int          edge_num_next;
  int          psel_drives = 0;
  int          penable_drives = 0;
  int          request_drives = 0;
  int          edge_num_drives = 0;

  always @(psel_drives) psel <= psel_next;

  always @(penable_drives) penable <= penable_next;

  always @(request_drives) begin
    pwrite <= pwrite_next;
    paddr  <= paddr_next;
    pwdata <= pwdata_next;
    pstrb  <= pstrb_next;
    pprot  <= pprot_next;
  end

  always @(edge_num_drives) edge_num <= edge_num_next;

  function automatic void drive_psel(logic value);
    psel_next = value;
    psel_drives++;
  endfunction

  function automatic void drive_penable(logic value);
    penable_next = value;
    penable_drives++;
  endfunction

  function automatic void drive_request(logic write, logic [11:0] addr, logic [31:0] wdata,
                                        logic [3:0] strb, logic [2:0] prot);
    pwrite_next = write;
    paddr_next = addr;
    pwdata_next = wdata;
    pstrb_next = strb;
    pprot_next = prot;
    request_drives++;
  endfunction

  function automatic void drive_edge_num(int value);
    edge_num_next = value;
    edge_num_drives++;
  endfunction
endinterface
