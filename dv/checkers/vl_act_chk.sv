// ============================================================================
// vl_act_chk.sv : bank, bypass and latency checker for vl_act
// ============================================================================
module vl_act_chk #(
    parameter int DPD_ORDER  = 7,
    parameter int DPD_MEMORY = 4
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               u_valid,
    input logic [                       15:0] u_i,
    input logic [                       15:0] u_q,
    input logic                               seq_coef_bank,
    input logic                               act_y_valid,
    input logic [                       15:0] act_y_i,
    input logic [                       15:0] act_y_q,
    input logic                               act_lim_clip,
    input logic                               act_bank_s18,
    input logic                               act_bank_s35,
    input logic                               act_bypass_s43,
    input logic                               act_wr_land_valid,
    input logic                               act_wr_land_bank,
    input logic [DPD_ORDER*DPD_MEMORY*32-1:0] act_coef_s36,
    input logic [DPD_ORDER*DPD_MEMORY*32-1:0] act_coef_cross_s36,
    input logic [DPD_ORDER*DPD_MEMORY*32-1:0] act_coef_bank0,
    input logic [DPD_ORDER*DPD_MEMORY*32-1:0] act_coef_bank1
);

  `include "vl_defs.vh"

  localparam int CHK_BANK_CARRY = 35 - 18;
  localparam int CHK_BYPASS_CARRY = VL_ACT_LAT - 43;

  // ---------------------------------------------------------------------------
  // Cycles since reset and slot history
  // ---------------------------------------------------------------------------
  // Entry n of a history holds the value sampled n + 1 cycles earlier. The
  // input samples go through a ring of VL_ACT_LAT - 1 entries into
  // chk_u_last, which holds entry VL_ACT_LAT - 1 of such a history. A shifted
  // array would cost Verilator a copy of every entry on every edge.
  localparam int CHK_U_RING = VL_ACT_LAT - 1;

  int                          chk_cycles;
  logic [      VL_ACT_LAT-1:0] chk_valid_hist;
  logic [                31:0] chk_u_ring      [CHK_U_RING];
  logic [                31:0] chk_u_last;
  int                          chk_u_ptr;
  logic [  CHK_BANK_CARRY-1:0] chk_bank_hist;
  logic [CHK_BYPASS_CARRY-1:0] chk_bypass_hist;

  // The count clears synchronously, because rst_n also feeds every
  // disable iff and a second asynchronous use draws a lint warning.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_cycles <= 0;
    end else if (chk_cycles < VL_ACT_LAT) begin
      chk_cycles <= chk_cycles + 1;
    end
  end

  always_ff @(posedge clk) begin
    chk_valid_hist  <= {chk_valid_hist[VL_ACT_LAT-2:0], u_valid};
    chk_bank_hist   <= {chk_bank_hist[CHK_BANK_CARRY-2:0], act_bank_s18};
    chk_bypass_hist <= {chk_bypass_hist[CHK_BYPASS_CARRY-2:0], act_bypass_s43};
  end

  // The pointer runs through reset, and any start value enters the range
  // within one edge
  always_ff @(posedge clk) begin
    chk_u_last <= chk_u_ring[chk_u_ptr];
    chk_u_ring[chk_u_ptr] <= {u_q, u_i};
    chk_u_ptr <= (chk_u_ptr < 0 || chk_u_ptr >= CHK_U_RING - 1) ? 0 : chk_u_ptr + 1;
  end

  // ---------------------------------------------------------------------------
  // One bank per slot
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) (chk_cycles >= 1) |-> (act_bank_s18 == $past(
      seq_coef_bank
  )))
  else $error("bank register did not take the sequencer bank");

  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_cycles > CHK_BANK_CARRY) |-> (act_bank_s35 == chk_bank_hist[CHK_BANK_CARRY-1]))
  else $error("bank of a slot changed between its sample and its products");

  assert property (@(posedge clk) disable iff (!rst_n) (chk_cycles >= 1) |-> (act_coef_s36 == $past(
      act_bank_s35 ? act_coef_bank1 : act_coef_bank0
  )))
  else $error("products read coefficients from more than one bank");

  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_cycles >= 1) |-> (act_coef_cross_s36 == act_coef_s36))
  else $error("cross products read other coefficients than the direct products");

  assert property (@(posedge clk) disable iff (!rst_n)
      act_wr_land_valid |-> (act_wr_land_bank != act_bank_s35))
  else $error("coefficient write into the bank in use by the products");

  // ---------------------------------------------------------------------------
  // Latency and invalid slots
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) (chk_cycles < VL_ACT_LAT) |-> !act_y_valid)
  else $error("output valid before the first slot after reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_cycles >= VL_ACT_LAT) |-> (act_y_valid == chk_valid_hist[VL_ACT_LAT-1]))
  else $error("output valid differs from the input valid of its slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      !act_y_valid |-> ((act_y_i == '0) && (act_y_q == '0) && !act_lim_clip))
  else $error("invalid output slot carries data or a clip");

  // ---------------------------------------------------------------------------
  // Bypass
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      ((chk_cycles >= VL_ACT_LAT) && act_y_valid && chk_bypass_hist[CHK_BYPASS_CARRY-1])
      |-> ({act_y_q, act_y_i} == chk_u_last))
  else $error("bypassed output differs from its input");

  assert property (@(posedge clk) disable iff (!rst_n)
      ((chk_cycles >= VL_ACT_LAT) && chk_bypass_hist[CHK_BYPASS_CARRY-1]) |-> !act_lim_clip)
  else $error("limiter clipped a bypassed slot");

endmodule
