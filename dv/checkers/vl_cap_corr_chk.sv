// ============================================================================
// vl_cap_corr_chk.sv : start and stop checker of the correlator
// ============================================================================
module vl_cap_corr_chk #(
    parameter logic [3:0] IDLE_STATE = 4'd0
) (
    input logic       clk,
    input logic       rst_n,
    input logic       corr_start,
    input logic       corr_stop,
    input logic       corr_done,
    input logic [3:0] corr_state
);

  // A start away from idle would be lost, and a run that survives its stop
  // would end with a done taken for the next capture's.
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) corr_start |-> (corr_state == IDLE_STATE))
  else $error("correlator started in state %0d", corr_state);

  a_stop_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_stop |=> (corr_state == IDLE_STATE) && !corr_done)
  else $error("correlator still running in state %0d after its stop", corr_state);

endmodule
