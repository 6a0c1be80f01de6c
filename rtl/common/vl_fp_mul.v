// ============================================================================
// vl_fp_mul.v : pipelined binary32 multiplier, flush to zero
// ============================================================================
module vl_fp_mul (
    input  wire        clk,
    input  wire [31:0] fp_a,
    input  wire [31:0] fp_b,
    output wire [31:0] fp_y
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Format
  // ---------------------------------------------------------------------------
  localparam integer MUL_EXP_W = 8;
  localparam integer MUL_FRAC_W = 23;
  localparam integer MUL_SIG_W = MUL_FRAC_W + 1;
  localparam integer MUL_HI_W = 16;  // significand split 16 + 8
  localparam integer MUL_LO_W = MUL_SIG_W - MUL_HI_W;
  localparam integer MUL_PROD_W = 2 * MUL_SIG_W;
  localparam integer MUL_CROSS_W = MUL_HI_W + MUL_LO_W;
  localparam integer MUL_LOW_W = MUL_CROSS_W;  // product bits 8 to 31
  localparam integer MUL_TOP_W = MUL_PROD_W - MUL_LO_W - MUL_LOW_W;
  localparam integer MUL_E_W = MUL_EXP_W + 2;  // signed exponent

  localparam [MUL_EXP_W-1:0] MUL_EXP_MAX = {MUL_EXP_W{1'b1}};
  localparam [MUL_EXP_W-1:0] MUL_EXP_ZERO = {MUL_EXP_W{1'b0}};
  localparam signed [MUL_E_W-1:0] MUL_BIAS = 127;
  localparam signed [MUL_E_W-1:0] MUL_BIAS_NORM = 126;
  localparam signed [MUL_E_W-1:0] MUL_E_OVER = 255;
  localparam signed [MUL_E_W-1:0] MUL_E_TOP = 254;
  localparam signed [MUL_E_W-1:0] MUL_E_ZERO = 0;

  // ---------------------------------------------------------------------------
  // Stage 1: operand registers
  // ---------------------------------------------------------------------------
  reg [31:0] mul_a_s1;
  reg [31:0] mul_b_s1;

  always @(posedge clk) begin
    mul_a_s1 <= fp_a;
    mul_b_s1 <= fp_b;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: unpack and partial products
  // ---------------------------------------------------------------------------
  wire [MUL_EXP_W-1:0] mul_a_exp;
  wire [MUL_EXP_W-1:0] mul_b_exp;
  wire [MUL_SIG_W-1:0] mul_a_sig;
  wire [MUL_SIG_W-1:0] mul_b_sig;

  assign mul_a_exp = mul_a_s1[MUL_FRAC_W+:MUL_EXP_W];
  assign mul_b_exp = mul_b_s1[MUL_FRAC_W+:MUL_EXP_W];
  assign mul_a_sig = {1'b1, mul_a_s1[MUL_FRAC_W-1:0]};
  assign mul_b_sig = {1'b1, mul_b_s1[MUL_FRAC_W-1:0]};

  reg                          mul_sign_s2;
  reg                          mul_zero_s2;
  reg                          mul_special_s2;
  reg signed [    MUL_E_W-1:0] mul_exp_sum_s2;
  reg        [ 2*MUL_HI_W-1:0] mul_hh_s2;
  reg        [MUL_CROSS_W-1:0] mul_hl_s2;
  reg        [MUL_CROSS_W-1:0] mul_lh_s2;
  reg        [ 2*MUL_LO_W-1:0] mul_ll_s2;

  always @(posedge clk) begin
    mul_sign_s2    <= mul_a_s1[31] ^ mul_b_s1[31];
    mul_zero_s2    <= (mul_a_exp == MUL_EXP_ZERO) | (mul_b_exp == MUL_EXP_ZERO);
    mul_special_s2 <= (mul_a_exp == MUL_EXP_MAX) | (mul_b_exp == MUL_EXP_MAX);
    mul_exp_sum_s2 <= $signed({2'b00, mul_a_exp}) + $signed({2'b00, mul_b_exp});
    mul_hh_s2      <= mul_a_sig[MUL_SIG_W-1-:MUL_HI_W] * mul_b_sig[MUL_SIG_W-1-:MUL_HI_W];
    mul_hl_s2      <= mul_a_sig[MUL_SIG_W-1-:MUL_HI_W] * mul_b_sig[MUL_LO_W-1:0];
    mul_lh_s2      <= mul_a_sig[MUL_LO_W-1:0] * mul_b_sig[MUL_SIG_W-1-:MUL_HI_W];
    mul_ll_s2      <= mul_a_sig[MUL_LO_W-1:0] * mul_b_sig[MUL_LO_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Stage 3: cross terms and upper bit candidates
  // ---------------------------------------------------------------------------
  // hh and ll do not overlap, so {hh, ll} is their exact sum. The cross
  // terms add to bits 8 to 31 and carry at most 2 into the upper bits, so
  // the upper bits are prepared for each carry. The exponent is prepared
  // for both positions of the leading one.
  wire [MUL_PROD_W-1:0] mul_outer;

  assign mul_outer = {mul_hh_s2, mul_ll_s2};

  reg                        mul_sign_s3;
  reg                        mul_zero_s3;
  reg                        mul_special_s3;
  reg signed [  MUL_E_W-1:0] mul_exp_s3;
  reg signed [  MUL_E_W-1:0] mul_exp_norm_s3;
  reg        [MUL_CROSS_W:0] mul_cross_s3;
  reg        [MUL_LOW_W-1:0] mul_mid_s3;
  reg        [MUL_TOP_W-1:0] mul_top_s3;
  reg        [MUL_TOP_W-1:0] mul_top_one_s3;
  reg        [MUL_TOP_W-1:0] mul_top_two_s3;
  reg        [ MUL_LO_W-1:0] mul_bottom_s3;

  always @(posedge clk) begin
    mul_sign_s3     <= mul_sign_s2;
    mul_zero_s3     <= mul_zero_s2;
    mul_special_s3  <= mul_special_s2;
    mul_exp_s3      <= mul_exp_sum_s2 - MUL_BIAS;
    mul_exp_norm_s3 <= mul_exp_sum_s2 - MUL_BIAS_NORM;
    mul_cross_s3    <= {1'b0, mul_hl_s2} + {1'b0, mul_lh_s2};
    mul_mid_s3      <= mul_outer[MUL_LO_W+:MUL_LOW_W];
    mul_top_s3      <= mul_outer[MUL_PROD_W-1-:MUL_TOP_W];
    mul_top_one_s3  <= mul_outer[MUL_PROD_W-1-:MUL_TOP_W] + 1'b1;
    mul_top_two_s3  <= mul_outer[MUL_PROD_W-1-:MUL_TOP_W] + {{(MUL_TOP_W - 2) {1'b0}}, 2'd2};
    mul_bottom_s3   <= mul_outer[MUL_LO_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Stage 4: whole product
  // ---------------------------------------------------------------------------
  wire [MUL_LOW_W+1:0] mul_low;

  assign mul_low = {2'b00, mul_mid_s3} + {1'b0, mul_cross_s3};

  reg                         mul_sign_s4;
  reg                         mul_zero_s4;
  reg                         mul_special_s4;
  reg signed [   MUL_E_W-1:0] mul_exp_s4;
  reg signed [   MUL_E_W-1:0] mul_exp_norm_s4;
  reg        [MUL_PROD_W-1:0] mul_prod_s4;

  always @(posedge clk) begin
    mul_sign_s4     <= mul_sign_s3;
    mul_zero_s4     <= mul_zero_s3;
    mul_special_s4  <= mul_special_s3;
    mul_exp_s4      <= mul_exp_s3;
    mul_exp_norm_s4 <= mul_exp_norm_s3;
    case (mul_low[MUL_LOW_W+:2])
      2'd0:    mul_prod_s4 <= {mul_top_s3, mul_low[MUL_LOW_W-1:0], mul_bottom_s3};
      2'd1:    mul_prod_s4 <= {mul_top_one_s3, mul_low[MUL_LOW_W-1:0], mul_bottom_s3};
      default: mul_prod_s4 <= {mul_top_two_s3, mul_low[MUL_LOW_W-1:0], mul_bottom_s3};
    endcase
  end

  // ---------------------------------------------------------------------------
  // Stage 5: normalize and decide rounding
  // ---------------------------------------------------------------------------
  wire                        mul_norm;
  wire        [MUL_SIG_W-1:0] mul_sig;
  wire                        mul_guard;
  wire                        mul_sticky;
  wire                        mul_round;
  wire signed [  MUL_E_W-1:0] mul_exp;

  // Product of two significands lies in [1, 4)
  assign mul_norm = mul_prod_s4[MUL_PROD_W-1];
  assign mul_sig = mul_norm ? mul_prod_s4[MUL_PROD_W-1-:MUL_SIG_W] :
      mul_prod_s4[MUL_PROD_W-2-:MUL_SIG_W];
  assign mul_guard = mul_norm ? mul_prod_s4[MUL_FRAC_W] : mul_prod_s4[MUL_FRAC_W-1];
  assign mul_sticky = mul_norm ? |mul_prod_s4[MUL_FRAC_W-1:0] : |mul_prod_s4[MUL_FRAC_W-2:0];
  assign mul_round = mul_guard & (mul_sticky | mul_sig[0]);
  assign mul_exp = mul_norm ? mul_exp_norm_s4 : mul_exp_s4;

  reg                  mul_sign_s5;
  reg                  mul_zero_s5;
  reg                  mul_special_s5;
  reg [MUL_FRAC_W-1:0] mul_frac_s5;
  reg                  mul_round_s5;
  reg                  mul_carry_s5;
  reg [ MUL_EXP_W-1:0] mul_exp_s5;
  reg [ MUL_EXP_W-1:0] mul_exp_up_s5;
  reg                  mul_over_s5;
  reg                  mul_over_up_s5;
  reg                  mul_normal_s5;
  reg                  mul_min_s5;

  always @(posedge clk) begin
    mul_sign_s5    <= mul_sign_s4;
    mul_zero_s5    <= mul_zero_s4;
    mul_special_s5 <= mul_special_s4;
    mul_frac_s5    <= mul_sig[MUL_FRAC_W-1:0];
    mul_round_s5   <= mul_round;
    mul_carry_s5   <= mul_round & (&mul_sig);
    mul_exp_s5     <= mul_exp[MUL_EXP_W-1:0];
    mul_exp_up_s5  <= mul_exp[MUL_EXP_W-1:0] + 1'b1;
    mul_over_s5    <= mul_exp >= MUL_E_OVER;
    mul_over_up_s5 <= mul_exp == MUL_E_TOP;
    mul_normal_s5  <= mul_exp > MUL_E_ZERO;
    mul_min_s5     <= (mul_exp == MUL_E_ZERO) & (&mul_sig);
  end

  // ---------------------------------------------------------------------------
  // Stage 6: round and pack
  // ---------------------------------------------------------------------------
  // Just below 2^-126 a gradual-underflow result would round to the smallest
  // normal once the significand is all ones, so that case gives 2^-126 here
  // rather than zero.
  wire [MUL_FRAC_W-1:0] mul_frac_rounded;

  assign mul_frac_rounded = mul_frac_s5 + mul_round_s5;

  reg [31:0] mul_y_s6;

  always @(posedge clk) begin
    if (mul_special_s5 | mul_over_s5 | (mul_over_up_s5 & mul_carry_s5)) begin
      mul_y_s6 <= {mul_sign_s5, MUL_EXP_MAX, {MUL_FRAC_W{1'b0}}};
    end else if (mul_zero_s5) begin
      mul_y_s6 <= {mul_sign_s5, MUL_EXP_ZERO, {MUL_FRAC_W{1'b0}}};
    end else if (mul_normal_s5) begin
      mul_y_s6 <= {mul_sign_s5, mul_carry_s5 ? mul_exp_up_s5 : mul_exp_s5, mul_frac_rounded};
    end else if (mul_min_s5) begin
      mul_y_s6 <= {mul_sign_s5, {{(MUL_EXP_W - 1) {1'b0}}, 1'b1}, {MUL_FRAC_W{1'b0}}};
    end else begin
      mul_y_s6 <= {mul_sign_s5, MUL_EXP_ZERO, {MUL_FRAC_W{1'b0}}};
    end
  end

  assign fp_y = mul_y_s6;

endmodule
