// ============================================================================
// vl_fsc_meas_chk.sv : share measurement output assertions
// ============================================================================
module vl_fsc_meas_chk #(
    parameter integer NUM_CARRIERS = 8
) (
    input wire clk,
    input wire rst_n,

    input wire        seq_frame_start,
    input wire [15:0] cpg_y_i,
    input wire [15:0] cpg_y_q,
    input wire [17:0] cpg_r_i,
    input wire [17:0] cpg_r_q,
    input wire        meas_slot0,
    input wire        meas_started,

    input wire                       meas_done,
    input wire [NUM_CARRIERS*48-1:0] meas_acc_x,
    input wire [NUM_CARRIERS*48-1:0] meas_acc_r,
    input wire [   NUM_CARRIERS-1:0] meas_enable,
    input wire [ NUM_CARRIERS*2-1:0] meas_class,
    input wire [                4:0] meas_log2
);

  `include "vl_defs.vh"

  localparam integer CHK_FRAME_MIN = 1 << VL_FRAME_MIN;

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  // The CFR input x = y + r is the pass-1 input, so it must fit 16 bits once
  // slot 0 has reached the pass-2 output.
  function automatic logic chk_fits(input logic [15:0] y, input logic [17:0] r);
    logic signed [18:0] x;
    x = $signed(y) + $signed(r);
    return (x >= -32768) && (x <= 32767);
  endfunction

  a_x_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (meas_slot0 || meas_started) |-> chk_fits(cpg_y_i, cpg_r_i) && chk_fits(cpg_y_q, cpg_r_q))
  else $error("pass-2 output plus removed signal exceeds 16 bits");

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_frame_start |=> !seq_frame_start [* CHK_FRAME_MIN - 1])
  else $error("frame starts less than 1,024 slots apart");

  // ---------------------------------------------------------------------------
  // Frame results
  // ---------------------------------------------------------------------------
  a_done_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      meas_done |=> !meas_done [* CHK_FRAME_MIN - 1])
  else $error("meas_done less than 1,024 cycles after the previous one");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !meas_done |-> $stable(meas_acc_x) && $stable(meas_acc_r) && $stable(meas_enable) &&
          $stable(meas_class) && $stable(meas_log2))
  else $error("frame results changed without meas_done");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({meas_done, meas_enable, meas_class, meas_log2, meas_slot0, meas_started}))
  else $error("measurement control unknown");

  genvar car;
  generate
    for (car = 0; car < NUM_CARRIERS; car = car + 1) begin : g_car
      a_disabled_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          !meas_enable[car] |-> (meas_acc_x[48*car+:48] == 48'd0) &&
              (meas_acc_r[48*car+:48] == 48'd0))
      else $error("disabled carrier %0d reports a nonzero sum", car);
    end
  endgenerate

endmodule
