// ============================================================================
// vl_fp_add.v : pipelined binary32 adder, flush to zero
// ============================================================================
module vl_fp_add (
    input  wire        clk,
    input  wire [31:0] fp_a,
    input  wire [31:0] fp_b,
    input  wire        fp_sub,
    output wire [31:0] fp_y
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Format
  // ---------------------------------------------------------------------------
  localparam integer ADD_EXP_W = 8;
  localparam integer ADD_FRAC_W = 23;
  localparam integer ADD_SIG_W = ADD_FRAC_W + 1;
  localparam integer ADD_MAG_W = ADD_EXP_W + ADD_FRAC_W;
  localparam integer ADD_ALIGN_W = ADD_SIG_W + 2;  // significand, guard, round
  localparam integer ADD_SUM_W = ADD_ALIGN_W + 2;  // carry and sticky added
  localparam integer ADD_SHIFT_W = 5;
  localparam integer ADD_E_W = ADD_EXP_W + 2;  // signed exponent

  localparam [ADD_EXP_W-1:0] ADD_EXP_MAX = {ADD_EXP_W{1'b1}};
  localparam [ADD_EXP_W-1:0] ADD_EXP_ZERO = {ADD_EXP_W{1'b0}};
  localparam [ADD_EXP_W-1:0] ADD_FAR = 26;  // shifts from here on leave only sticky
  localparam signed [ADD_E_W-1:0] ADD_E_ZERO = 0;
  localparam signed [ADD_E_W-1:0] ADD_E_TOP = 254;

  // ---------------------------------------------------------------------------
  // Stage 1: operand registers
  // ---------------------------------------------------------------------------
  reg [31:0] add_a_s1;
  reg [31:0] add_b_s1;
  reg        add_sub_s1;

  always @(posedge clk) begin
    add_a_s1   <= fp_a;
    add_b_s1   <= fp_b;
    add_sub_s1 <= fp_sub;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: unpack and compare magnitudes
  // ---------------------------------------------------------------------------
  wire [ADD_EXP_W-1:0] add_a_exp;
  wire [ADD_EXP_W-1:0] add_b_exp;
  wire [ADD_MAG_W-1:0] add_a_mag;
  wire [ADD_MAG_W-1:0] add_b_mag;

  assign add_a_exp = add_a_s1[ADD_FRAC_W+:ADD_EXP_W];
  assign add_b_exp = add_b_s1[ADD_FRAC_W+:ADD_EXP_W];
  assign add_a_mag = {
    add_a_exp, (add_a_exp == ADD_EXP_ZERO) ? {ADD_FRAC_W{1'b0}} : add_a_s1[ADD_FRAC_W-1:0]
  };
  assign add_b_mag = {
    add_b_exp, (add_b_exp == ADD_EXP_ZERO) ? {ADD_FRAC_W{1'b0}} : add_b_s1[ADD_FRAC_W-1:0]
  };

  reg                 add_a_sign_s2;
  reg                 add_b_sign_s2;
  reg [ADD_MAG_W-1:0] add_a_mag_s2;
  reg [ADD_MAG_W-1:0] add_b_mag_s2;
  reg                 add_a_first_s2;
  reg [ADD_EXP_W-1:0] add_diff_ab_s2;
  reg [ADD_EXP_W-1:0] add_diff_ba_s2;
  reg                 add_a_special_s2;
  reg                 add_b_special_s2;

  always @(posedge clk) begin
    add_a_sign_s2    <= add_a_s1[31];
    add_b_sign_s2    <= add_b_s1[31] ^ add_sub_s1;
    add_a_mag_s2     <= add_a_mag;
    add_b_mag_s2     <= add_b_mag;
    add_a_first_s2   <= add_a_mag >= add_b_mag;
    add_diff_ab_s2   <= add_a_exp - add_b_exp;
    add_diff_ba_s2   <= add_b_exp - add_a_exp;
    add_a_special_s2 <= add_a_exp == ADD_EXP_MAX;
    add_b_special_s2 <= add_b_exp == ADD_EXP_MAX;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: swap and align the smaller operand
  // ---------------------------------------------------------------------------
  wire [    ADD_MAG_W-1:0] add_big_mag;
  wire [    ADD_MAG_W-1:0] add_small_mag;
  wire [    ADD_EXP_W-1:0] add_diff;
  wire [    ADD_SIG_W-1:0] add_big_sig;
  wire [    ADD_SIG_W-1:0] add_small_sig;
  wire [2*ADD_ALIGN_W-1:0] add_shifted;

  assign add_big_mag = add_a_first_s2 ? add_a_mag_s2 : add_b_mag_s2;
  assign add_small_mag = add_a_first_s2 ? add_b_mag_s2 : add_a_mag_s2;
  assign add_diff = add_a_first_s2 ? add_diff_ab_s2 : add_diff_ba_s2;
  assign add_big_sig = {
    add_big_mag[ADD_MAG_W-1-:ADD_EXP_W] != ADD_EXP_ZERO, add_big_mag[ADD_FRAC_W-1:0]
  };
  assign add_small_sig = {
    add_small_mag[ADD_MAG_W-1-:ADD_EXP_W] != ADD_EXP_ZERO, add_small_mag[ADD_FRAC_W-1:0]
  };
  assign add_shifted = {add_small_sig, {(2 * ADD_ALIGN_W - ADD_SIG_W) {1'b0}}} >>
                       add_diff[ADD_SHIFT_W-1:0];

  reg                   add_sign_s3;
  reg                   add_sub_s3;
  reg                   add_zero_sign_s3;
  reg                   add_special_s3;
  reg                   add_special_sign_s3;
  reg [  ADD_EXP_W-1:0] add_exp_s3;
  reg [  ADD_SIG_W-1:0] add_big_sig_s3;
  reg [ADD_ALIGN_W-1:0] add_small_sig_s3;
  reg                   add_sticky_s3;

  always @(posedge clk) begin
    add_sign_s3         <= add_a_first_s2 ? add_a_sign_s2 : add_b_sign_s2;
    add_sub_s3          <= add_a_sign_s2 ^ add_b_sign_s2;
    add_zero_sign_s3    <= add_a_sign_s2 & add_b_sign_s2;
    add_special_s3      <= add_a_special_s2 | add_b_special_s2;
    add_special_sign_s3 <= add_a_special_s2 ? add_a_sign_s2 : add_b_sign_s2;
    add_exp_s3          <= add_big_mag[ADD_MAG_W-1-:ADD_EXP_W];
    add_big_sig_s3      <= add_big_sig;
    if (add_diff >= ADD_FAR) begin
      add_small_sig_s3 <= {ADD_ALIGN_W{1'b0}};
      add_sticky_s3    <= |add_small_sig;
    end else begin
      add_small_sig_s3 <= add_shifted[2*ADD_ALIGN_W-1-:ADD_ALIGN_W];
      add_sticky_s3    <= |add_shifted[ADD_ALIGN_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: add or subtract
  // ---------------------------------------------------------------------------
  // The larger magnitude comes first, so the difference is never negative
  wire [ADD_SUM_W-1:0] add_big_ext;
  wire [ADD_SUM_W-1:0] add_small_ext;

  assign add_big_ext   = {1'b0, add_big_sig_s3, 3'b000};
  assign add_small_ext = {1'b0, add_small_sig_s3, add_sticky_s3};

  reg                 add_sign_s4;
  reg                 add_zero_sign_s4;
  reg                 add_special_s4;
  reg                 add_special_sign_s4;
  reg [  ADD_E_W-1:0] add_exp_one_s4;
  reg [ADD_EXP_W-1:0] add_exp_two_s4;
  reg [ADD_SUM_W-1:0] add_sum_s4;

  always @(posedge clk) begin
    add_sign_s4         <= add_sign_s3;
    add_zero_sign_s4    <= add_zero_sign_s3;
    add_special_s4      <= add_special_s3;
    add_special_sign_s4 <= add_special_sign_s3;
    add_exp_one_s4      <= {2'b00, add_exp_s3} + {{(ADD_E_W - 1) {1'b0}}, 1'b1};
    add_exp_two_s4      <= add_exp_s3 + {{(ADD_EXP_W - 2) {1'b0}}, 2'd2};
    add_sum_s4          <= add_sub_s3 ? add_big_ext - add_small_ext : add_big_ext + add_small_ext;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: normalize and decide rounding
  // ---------------------------------------------------------------------------
  // The sum's top bit weighs twice the larger operand's leading one, so the
  // result exponent is that operand's exponent plus one less the shift. Both
  // it and the exponent after a rounding carry are one subtraction from a
  // value prepared in the stage before.
  wire        [ADD_SHIFT_W-1:0] add_lead;
  wire                          add_sum_zero;
  wire        [  ADD_SUM_W-1:0] add_norm;
  wire        [  ADD_SIG_W-1:0] add_sig;
  wire                          add_guard;
  wire                          add_sticky;
  wire                          add_round;
  wire signed [    ADD_E_W-1:0] add_exp;
  wire        [  ADD_EXP_W-1:0] add_exp_up;

  vl_fp_lzc #(
      .WIDTH  (ADD_SUM_W),
      .COUNT_W(ADD_SHIFT_W)
  ) u_lzc (
      .lzc_in   (add_sum_s4),
      .lzc_count(add_lead),
      .lzc_zero (add_sum_zero)
  );

  assign add_norm = add_sum_s4 << add_lead;
  assign add_sig = add_norm[ADD_SUM_W-1-:ADD_SIG_W];
  assign add_guard = add_norm[ADD_SUM_W-ADD_SIG_W-1];
  assign add_sticky = |add_norm[ADD_SUM_W-ADD_SIG_W-2:0];
  assign add_round = add_guard & (add_sticky | add_sig[0]);
  assign add_exp = $signed(add_exp_one_s4 - {{(ADD_E_W - ADD_SHIFT_W) {1'b0}}, add_lead});
  assign add_exp_up = add_exp_two_s4 - {{(ADD_EXP_W - ADD_SHIFT_W) {1'b0}}, add_lead};

  reg                  add_sign_s5;
  reg                  add_special_s5;
  reg                  add_zero_s5;
  reg [ADD_FRAC_W-1:0] add_frac_s5;
  reg                  add_round_s5;
  reg                  add_carry_s5;
  reg [ ADD_EXP_W-1:0] add_exp_s5;
  reg [ ADD_EXP_W-1:0] add_exp_up_s5;
  reg                  add_over_s5;
  reg                  add_over_up_s5;
  reg                  add_normal_s5;

  always @(posedge clk) begin
    if (add_special_s4) begin
      add_sign_s5 <= add_special_sign_s4;
    end else if (add_sum_zero) begin
      add_sign_s5 <= add_zero_sign_s4;
    end else begin
      add_sign_s5 <= add_sign_s4;
    end
    add_special_s5 <= add_special_s4;
    add_zero_s5    <= add_sum_zero;
    add_frac_s5    <= add_sig[ADD_FRAC_W-1:0];
    add_round_s5   <= add_round;
    add_carry_s5   <= add_round & (&add_sig);
    add_exp_s5     <= add_exp[ADD_EXP_W-1:0];
    add_exp_up_s5  <= add_exp_up;
    add_over_s5    <= add_exp > ADD_E_TOP;
    add_over_up_s5 <= add_exp == ADD_E_TOP;
    add_normal_s5  <= add_exp > ADD_E_ZERO;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: round and pack
  // ---------------------------------------------------------------------------
  // A sum of normals is a multiple of 2^-149, so it is exact wherever it lies
  // below 2^-126 and flushes to zero there with no rounding to the smallest
  // normal.
  wire [ADD_FRAC_W-1:0] add_frac_rounded;

  assign add_frac_rounded = add_frac_s5 + add_round_s5;

  reg [31:0] add_y_s6;

  always @(posedge clk) begin
    if (add_special_s5 | add_over_s5 | (add_over_up_s5 & add_carry_s5)) begin
      add_y_s6 <= {add_sign_s5, ADD_EXP_MAX, {ADD_FRAC_W{1'b0}}};
    end else if (add_zero_s5) begin
      add_y_s6 <= {add_sign_s5, ADD_EXP_ZERO, {ADD_FRAC_W{1'b0}}};
    end else if (add_normal_s5) begin
      add_y_s6 <= {add_sign_s5, add_carry_s5 ? add_exp_up_s5 : add_exp_s5, add_frac_rounded};
    end else begin
      add_y_s6 <= {add_sign_s5, ADD_EXP_ZERO, {ADD_FRAC_W{1'b0}}};
    end
  end

  assign fp_y = add_y_s6;

endmodule
