// ============================================================================
// vl_fsc_ctl_chk.sv : fair-share control evaluation assertions
// ============================================================================
module vl_fsc_ctl_chk #(
    parameter integer NUM_CARRIERS = 8
) (
    input wire clk,
    input wire rst_n,

    input wire meas_done,

    input wire                       ctl_done,
    input wire [   NUM_CARRIERS-1:0] ctl_live,
    input wire [   NUM_CARRIERS-1:0] ctl_silent,
    input wire [   NUM_CARRIERS-1:0] ctl_over_share,
    input wire                       ctl_over_budget,
    input wire                       ctl_margin,
    input wire [NUM_CARRIERS*32-1:0] ctl_share
);

  localparam integer CHK_DONE_LIMIT = 1024;

  // ---------------------------------------------------------------------------
  // Evaluation tracking
  // ---------------------------------------------------------------------------
  // A meas_done during an evaluation restarts it, so the bound runs from the
  // latest one.
  logic        chk_open;
  int unsigned chk_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_open <= 1'b0;
      chk_age  <= 0;
    end else if (meas_done) begin
      chk_open <= 1'b1;
      chk_age  <= 1;
    end else if (ctl_done) begin
      chk_open <= 1'b0;
    end else if (chk_open) begin
      chk_age <= chk_age + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Done
  // ---------------------------------------------------------------------------
  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_done |-> chk_open)
  else $error("ctl_done without a meas_done before it");

  a_done_time :
  assert property (@(posedge clk) disable iff (!rst_n) chk_open |-> (chk_age <= CHK_DONE_LIMIT))
  else $error("no ctl_done within 1024 cycles of meas_done");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_done |=> !ctl_done)
  else $error("ctl_done held for more than one cycle");

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !ctl_done |-> $stable(
      {ctl_live, ctl_silent, ctl_over_share, ctl_over_budget, ctl_margin, ctl_share}
  ))
  else $error("evaluation outputs changed without ctl_done");

  a_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (ctl_live & ctl_silent) == '0)
  else $error("a carrier both live and silent");

  a_share_live :
  assert property (@(posedge clk) disable iff (!rst_n) (ctl_over_share & ~ctl_live) == '0)
  else $error("over share on a carrier that is not live");

  a_summary_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_over_budget || ctl_margin) |-> (ctl_live != '0))
  else $error("over budget or margin with no live carrier");

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    a_share_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ctl_live[carrier] |-> (ctl_share[carrier*32+:32] == '0))
    else $error("nonzero SHARE for carrier %0d, which is not live", carrier);
  end

endmodule
