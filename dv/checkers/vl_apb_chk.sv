// ============================================================================
// vl_apb_chk.sv : APB4 slave port protocol checker
// ============================================================================

module vl_apb_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr
);

  // CAP_DATA may take up to four wait states, every other address exactly one
  localparam logic [9:0] CAP_DATA_WORD = 10'h201;
  localparam int CAP_DATA_MAX_WAIT = 4;

  logic setup_phase;
  logic access_phase;
  logic capture_read;

  assign setup_phase  = psel && !penable;
  assign access_phase = psel && penable;
  assign capture_read = paddr[11:2] == CAP_DATA_WORD;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // Checked from the second rising edge of a reset, because a simulation that
  // starts from random state applies a reset whose synchronizer already reads
  // low only at the first clock edge.
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready)
  else $error("pready is high while rst_n is low");

  a_response_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pslverr && prdata == '0)
  else $error("pslverr or prdata is not zero while rst_n is low");

  // --------------------------------------------------------------------------
  // Requester rules
  // --------------------------------------------------------------------------
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("penable is high without psel");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup_phase |=> access_phase)
  else $error("setup phase is not followed by an access phase");

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_phase || (access_phase && !pready) |=>
      $stable(paddr) && $stable(pwrite) && $stable(pwdata) && $stable(pstrb) && $stable(pprot))
  else $error("address, control or write data changed inside a transfer");

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n) access_phase && !pready |=> access_phase)
  else $error("transfer abandoned before pready");

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) access_phase && pready |=> !penable)
  else $error("penable stayed high after the transfer completed");

  a_read_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == 4'b0000)
  else $error("pstrb is not zero in a read transfer");

  a_select_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(psel))
  else $error("psel is unknown");

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel |-> !$isunknown({penable, pwrite, paddr, pstrb}))
  else $error("APB request carries an unknown value");

  // --------------------------------------------------------------------------
  // Completer rules
  // --------------------------------------------------------------------------
  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_phase && !capture_read |=> !pready ##1 pready)
  else $error("pready is not high exactly in the second access cycle");

  a_capture_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_phase && capture_read |=> !pready ##[1:CAP_DATA_MAX_WAIT] pready)
  else $error("CAP_DATA transfer outside one to four wait states");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("pslverr is high without pready");

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    access_phase |-> !$isunknown(pready) && (!pready || !$isunknown(pslverr)))
  else $error("pready or pslverr is unknown in an access phase");

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    access_phase && pready && !pwrite |-> !$isunknown(prdata))
  else $error("prdata is unknown when a read completes");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_write :
  cover property (@(posedge clk) disable iff (!rst_n) access_phase && pready && pwrite);

  c_read :
  cover property (@(posedge clk) disable iff (!rst_n) access_phase && pready && !pwrite);

  c_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) access_phase && pready && pwrite && pslverr);

  c_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) access_phase && pready && !pwrite && pslverr);

  c_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n)
    access_phase && pready && pwrite && pstrb != 4'b1111 && pstrb != 4'b0000);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) access_phase && pready ##1 setup_phase);

endmodule
