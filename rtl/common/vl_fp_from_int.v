// ============================================================================
// vl_fp_from_int.v : 48-bit signed integer to binary32
// ============================================================================
module vl_fp_from_int (
    input  wire        clk,
    input  wire [47:0] fp_int,
    output wire [31:0] fp_y
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Format
  // ---------------------------------------------------------------------------
  localparam integer CVT_INT_W = 48;
  localparam integer CVT_HALF_W = CVT_INT_W / 2;
  localparam integer CVT_COUNT_W = 6;
  localparam integer CVT_EXP_W = 8;
  localparam integer CVT_FRAC_W = 23;
  localparam integer CVT_SIG_W = CVT_FRAC_W + 1;
  localparam integer CVT_REST_W = CVT_INT_W - CVT_SIG_W;

  // A leading one in bit 47 weighs 2^47
  localparam [CVT_EXP_W-1:0] CVT_EXP_TOP = 8'd174;

  // ---------------------------------------------------------------------------
  // Stage 1: magnitude
  // ---------------------------------------------------------------------------
  // The two's complement negation is split at bit 24, with both upper
  // results formed and the lower carry choosing one.
  wire                  cvt_neg;
  wire [CVT_HALF_W-1:0] cvt_inv_lo;
  wire [CVT_HALF_W-1:0] cvt_inv_hi;
  wire [  CVT_HALF_W:0] cvt_neg_lo;
  wire [CVT_HALF_W-1:0] cvt_neg_hi;

  assign cvt_neg    = fp_int[CVT_INT_W-1];
  assign cvt_inv_lo = ~fp_int[CVT_HALF_W-1:0];
  assign cvt_inv_hi = ~fp_int[CVT_INT_W-1:CVT_HALF_W];
  assign cvt_neg_lo = {1'b0, cvt_inv_lo} + 1'b1;
  assign cvt_neg_hi = cvt_neg_lo[CVT_HALF_W] ? cvt_inv_hi + 1'b1 : cvt_inv_hi;

  reg                 cvt_sign_s1;
  reg [CVT_INT_W-1:0] cvt_mag_s1;

  always @(posedge clk) begin
    cvt_sign_s1 <= cvt_neg;
    cvt_mag_s1  <= cvt_neg ? {cvt_neg_hi, cvt_neg_lo[CVT_HALF_W-1:0]} : fp_int;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: normalize
  // ---------------------------------------------------------------------------
  wire [CVT_COUNT_W-1:0] cvt_lead;
  wire                   cvt_zero;

  vl_fp_lzc #(
      .WIDTH  (CVT_INT_W),
      .COUNT_W(CVT_COUNT_W)
  ) u_lzc (
      .lzc_in   (cvt_mag_s1),
      .lzc_count(cvt_lead),
      .lzc_zero (cvt_zero)
  );

  reg                 cvt_sign_s2;
  reg                 cvt_zero_s2;
  reg [CVT_EXP_W-1:0] cvt_exp_s2;
  reg [CVT_EXP_W-1:0] cvt_exp_up_s2;
  reg [CVT_INT_W-1:0] cvt_norm_s2;

  always @(posedge clk) begin
    cvt_sign_s2 <= cvt_sign_s1;
    cvt_zero_s2 <= cvt_zero;
    cvt_exp_s2 <= CVT_EXP_TOP - {{(CVT_EXP_W - CVT_COUNT_W) {1'b0}}, cvt_lead};
    cvt_exp_up_s2 <= CVT_EXP_TOP + 1'b1 - {{(CVT_EXP_W - CVT_COUNT_W) {1'b0}}, cvt_lead};
    cvt_norm_s2 <= cvt_mag_s1 << cvt_lead;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: round and pack
  // ---------------------------------------------------------------------------
  // The exponent never exceeds 174, so the rounding carry cannot overflow it
  wire [ CVT_SIG_W-1:0] cvt_sig;
  wire                  cvt_guard;
  wire                  cvt_sticky;
  wire                  cvt_round;
  wire [CVT_FRAC_W-1:0] cvt_frac_rounded;
  wire                  cvt_carry;

  assign cvt_sig          = cvt_norm_s2[CVT_INT_W-1-:CVT_SIG_W];
  assign cvt_guard        = cvt_norm_s2[CVT_REST_W-1];
  assign cvt_sticky       = |cvt_norm_s2[CVT_REST_W-2:0];
  assign cvt_round        = cvt_guard & (cvt_sticky | cvt_sig[0]);
  assign cvt_frac_rounded = cvt_sig[CVT_FRAC_W-1:0] + cvt_round;
  assign cvt_carry        = cvt_round & (&cvt_sig);

  reg [31:0] cvt_y_s3;

  always @(posedge clk) begin
    if (cvt_zero_s2) begin
      cvt_y_s3 <= {(CVT_EXP_W + CVT_FRAC_W + 1) {1'b0}};
    end else begin
      cvt_y_s3 <= {cvt_sign_s2, cvt_carry ? cvt_exp_up_s2 : cvt_exp_s2, cvt_frac_rounded};
    end
  end

  assign fp_y = cvt_y_s3;

endmodule
