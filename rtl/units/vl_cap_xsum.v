// ============================================================================
// vl_cap_xsum.v : conjugate product sum of two sample streams
// ============================================================================
module vl_cap_xsum (
    input wire clk,
    input wire rst_n,

    input wire        xsum_clear,
    input wire        xsum_en_s7,
    input wire [15:0] xsum_a_re,
    input wire [15:0] xsum_a_im,
    input wire [15:0] xsum_b_re,
    input wire [15:0] xsum_b_im,

    // copies of a and b for the cross products, equal whenever xsum_en_s7
    // follows two cycles later
    input wire [15:0] xsum_cross_a_re,
    input wire [15:0] xsum_cross_a_im,
    input wire [15:0] xsum_cross_b_re,
    input wire [15:0] xsum_cross_b_im,

    // sum of conj(a) * b, complete two cycles after the last xsum_en_s7
    output wire [47:0] xsum_re,
    output wire [47:0] xsum_im
);

  `include "vl_defs.vh"

  localparam integer XSUM_PROD_W = 2 * VL_SAMPLE_W;
  localparam integer XSUM_PAIR_W = XSUM_PROD_W + 1;
  localparam integer XSUM_ACC_W = 48;

  // ---------------------------------------------------------------------------
  // Products and pairs
  // ---------------------------------------------------------------------------
  wire signed [VL_SAMPLE_W-1:0] xsum_ar;
  wire signed [VL_SAMPLE_W-1:0] xsum_ai;
  wire signed [VL_SAMPLE_W-1:0] xsum_br;
  wire signed [VL_SAMPLE_W-1:0] xsum_bi;
  wire signed [VL_SAMPLE_W-1:0] xsum_cross_ar;
  wire signed [VL_SAMPLE_W-1:0] xsum_cross_ai;
  wire signed [VL_SAMPLE_W-1:0] xsum_cross_br;
  wire signed [VL_SAMPLE_W-1:0] xsum_cross_bi;

  reg signed  [XSUM_PROD_W-1:0] xsum_rr_s6;
  reg signed  [XSUM_PROD_W-1:0] xsum_ii_s6;
  reg signed  [XSUM_PROD_W-1:0] xsum_ri_s6;
  reg signed  [XSUM_PROD_W-1:0] xsum_ir_s6;
  reg signed  [XSUM_PAIR_W-1:0] xsum_re_s7;
  reg signed  [XSUM_PAIR_W-1:0] xsum_im_s7;

  assign xsum_ar = xsum_a_re;
  assign xsum_ai = xsum_a_im;
  assign xsum_br = xsum_b_re;
  assign xsum_bi = xsum_b_im;
  assign xsum_cross_ar = xsum_cross_a_re;
  assign xsum_cross_ai = xsum_cross_a_im;
  assign xsum_cross_br = xsum_cross_b_re;
  assign xsum_cross_bi = xsum_cross_b_im;

  always @(posedge clk) begin
    xsum_rr_s6 <= xsum_ar * xsum_br;
    xsum_ii_s6 <= xsum_ai * xsum_bi;
    xsum_ri_s6 <= xsum_cross_ar * xsum_cross_bi;
    xsum_ir_s6 <= xsum_cross_ai * xsum_cross_br;
    xsum_re_s7 <= xsum_rr_s6 + xsum_ii_s6;
    xsum_im_s7 <= xsum_ri_s6 - xsum_ir_s6;
  end

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  vl_cap_acc #(
      .IN_W (XSUM_PAIR_W),
      .ACC_W(XSUM_ACC_W),
      .LO_W (XSUM_ACC_W / 2)
  ) u_re (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_clear(xsum_clear),
      .acc_en   (xsum_en_s7),
      .acc_in   (xsum_re_s7),
      .acc_sum  (xsum_re)
  );

  vl_cap_acc #(
      .IN_W (XSUM_PAIR_W),
      .ACC_W(XSUM_ACC_W),
      .LO_W (XSUM_ACC_W / 2)
  ) u_im (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_clear(xsum_clear),
      .acc_en   (xsum_en_s7),
      .acc_in   (xsum_im_s7),
      .acc_sum  (xsum_im)
  );

endmodule
