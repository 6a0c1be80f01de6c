// ============================================================================
// vl_axis_chk.sv : stream input and DAC port protocol checker
// ============================================================================

module vl_axis_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic [31:0] s_axis_tdata,
    input logic        dac_valid,
    input logic [15:0] dac_i,
    input logic [15:0] dac_q
);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // Checked from the second rising edge of a reset, because a simulation that
  // starts from random state applies a reset whose synchronizer already reads
  // low only at the first clock edge.
  a_tready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_axis_tready)
  else $error("s_axis_tready is high while rst_n is low");

  a_tvalid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tvalid)
  else $error("s_axis_tvalid is driven high while rst_n is low");

  a_dac_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !dac_valid && dac_i == '0 && dac_q == '0)
  else $error("DAC port is not idle while rst_n is low");

  // --------------------------------------------------------------------------
  // AXI4-Stream handshake
  // --------------------------------------------------------------------------
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("s_axis_tvalid dropped before the transfer was accepted");

  a_tdata_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready |=> $stable(s_axis_tdata))
  else $error("s_axis_tdata changed while the transfer was waiting");

  a_tready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axis_tready))
  else $error("s_axis_tready is unknown");

  a_tvalid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axis_tvalid))
  else $error("s_axis_tvalid is unknown");

  a_tdata_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid |-> !$isunknown(s_axis_tdata))
  else $error("s_axis_tdata is unknown in a valid cycle");

  // --------------------------------------------------------------------------
  // DAC port
  // --------------------------------------------------------------------------
  a_dac_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({dac_valid, dac_i, dac_q}))
  else $error("DAC port carries an unknown value");

  a_dac_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dac_valid |-> dac_i == '0 && dac_q == '0)
  else $error("DAC data is not zero in an invalid slot");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_transfer :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && s_axis_tready);

  c_underflow :
  cover property (@(posedge clk) disable iff (!rst_n) !s_axis_tvalid && s_axis_tready);

  c_held_valid :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready);

  c_gap_run :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_tready && !s_axis_tvalid [* 4] ##1 s_axis_tvalid);

  c_dac_valid_after_gap :
  cover property (@(posedge clk) disable iff (!rst_n) !dac_valid ##1 dac_valid);

endmodule
