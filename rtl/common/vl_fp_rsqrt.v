// ============================================================================
// vl_fp_rsqrt.v : pipelined binary32 reciprocal square root
// ============================================================================
module vl_fp_rsqrt (
    input  wire        clk,
    input  wire [31:0] fp_a,
    output wire [31:0] fp_y
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Format
  // ---------------------------------------------------------------------------
  localparam integer RSQRT_EXP_W = 8;
  localparam integer RSQRT_FRAC_W = 23;
  localparam integer RSQRT_SIG_W = RSQRT_FRAC_W + 1;
  localparam integer RSQRT_HI_W = 16;  // significand split 16 + 8
  localparam integer RSQRT_LO_W = RSQRT_SIG_W - RSQRT_HI_W;

  localparam [RSQRT_EXP_W-1:0] RSQRT_EXP_MAX = {RSQRT_EXP_W{1'b1}};
  localparam [RSQRT_EXP_W-1:0] RSQRT_EXP_ZERO = {RSQRT_EXP_W{1'b0}};
  localparam [RSQRT_EXP_W:0] RSQRT_E_BASE = 380;  // 2*126 + 127 + 1

  // ---------------------------------------------------------------------------
  // Fixed-point datapath
  // ---------------------------------------------------------------------------
  // The operand is taken as x = m (odd exponent) or x = 2m (even exponent), so
  // the result exponent halves exactly. Seed y0 (2^-10 units) from the parity
  // and the top 7 fraction bits, then two Newton steps
  // y' = y - y*(x*y^2 - 1)/2. The first keeps y1 to 16 bits, the second gives
  // y2 in Q1.31 within 2^-27 of x^-1/2, so rounding it to 24 bits is faithful
  // for every significand. The factor 2 of an even exponent is applied by
  // taking each x*y^2 - 1 window one bit lower.
  localparam integer RSQRT_INDEX_W = 7;
  localparam integer RSQRT_INDEX_N = 1 << RSQRT_INDEX_W;
  localparam integer RSQRT_SEED_W = 10;
  localparam integer RSQRT_ROOT_W = 24;  // fraction bits of the seed roots
  localparam integer RSQRT_ROOT_SHIFT = 2 * RSQRT_ROOT_W - RSQRT_INDEX_W;
  localparam integer RSQRT_Y_W = 16;  // y1, 2^-16 units
  localparam integer RSQRT_D_W = 16;  // x*y^2 - 1, signed window
  localparam integer RSQRT_SQ0_W = 2 * RSQRT_SEED_W - 4;  // y0^2 in 2^-16 units
  localparam integer RSQRT_W0_W = RSQRT_HI_W + RSQRT_SQ0_W;  // 2^-31 units
  localparam integer RSQRT_D0_LSB = 8;  // d0 in 2^-22 units, even exponent
  localparam integer RSQRT_C0_W = RSQRT_SEED_W + 1 + RSQRT_D_W;  // 2^-32 units
  localparam integer RSQRT_C0_SHIFT = 17;  // includes the halving
  localparam integer RSQRT_C0_STEP_W = RSQRT_C0_W - RSQRT_C0_SHIFT;
  localparam integer RSQRT_SEED_ALIGN = RSQRT_Y_W - RSQRT_SEED_W;
  localparam integer RSQRT_SQ1_W = 2 * RSQRT_Y_W;  // y1^2 in 2^-32 units
  localparam integer RSQRT_HALF_W = RSQRT_SQ1_W / 2;
  localparam integer RSQRT_W_W = 32;  // low bits of x*y1^2, 2^-42 units
  localparam integer RSQRT_PP_PAD = RSQRT_W_W - RSQRT_LO_W - RSQRT_HALF_W;
  localparam integer RSQRT_HH_SHIFT = 11;
  localparam integer RSQRT_LH_SHIFT = 3;
  localparam integer RSQRT_HL_SHIFT = 5;
  localparam integer RSQRT_LL_SHIFT = 13;
  localparam integer RSQRT_D_LSB = 14;  // d in 2^-27 units, even exponent
  localparam integer RSQRT_C_W = RSQRT_Y_W + 1 + RSQRT_D_W;  // 2^-43 units
  localparam integer RSQRT_C_SHIFT = 13;  // includes the halving
  localparam integer RSQRT_C_STEP_W = RSQRT_C_W - RSQRT_C_SHIFT;
  localparam integer RSQRT_Q_W = 32;  // y2, Q1.31
  localparam integer RSQRT_Q_ALIGN = RSQRT_Q_W - 1 - RSQRT_Y_W;
  localparam integer RSQRT_REST_W = RSQRT_Q_W - RSQRT_SIG_W;

  localparam [RSQRT_Y_W-1:0] RSQRT_Y_MAX = {RSQRT_Y_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------
  localparam integer RSQRT_CORE_LAT = 14;
  localparam integer RSQRT_PAD = VL_FP_RSQRT_LAT - RSQRT_CORE_LAT;

  // ---------------------------------------------------------------------------
  // Seed table, 2 / (sqrt(a) + sqrt(b)) over each interval [a, b)
  // ---------------------------------------------------------------------------
  // Entries 0 to 127 serve x = m and entries 128 to 255 serve x = 2m. The
  // square roots and the division are evaluated at elaboration only.
  function [63:0] rsqrt_isqrt;
    input [63:0] value;
    integer        bit_index;
    reg     [63:0] root;
    reg     [63:0] trial;
    begin
      root = 64'd0;
      for (bit_index = 31; bit_index >= 0; bit_index = bit_index - 1) begin
        trial = root | (64'd1 << bit_index);
        if (trial * trial <= value) begin
          root = trial;
        end
      end
      rsqrt_isqrt = root;
    end
  endfunction

  function [2*RSQRT_INDEX_N*RSQRT_SEED_W-1:0] rsqrt_seed_table;
    input integer scale_log2;
    integer                     parity;
    integer                     index;
    integer                     entry;
    reg     [             63:0] root_low;
    reg     [             63:0] root_high;
    reg     [             63:0] scale;
    reg     [63-RSQRT_SEED_W:0] quotient_high_unused;
    reg     [ RSQRT_SEED_W-1:0] quotient;
    begin
      rsqrt_seed_table = {(2 * RSQRT_INDEX_N * RSQRT_SEED_W) {1'b0}};
      scale = 64'd1 << scale_log2;
      for (parity = 0; parity < 2; parity = parity + 1) begin
        for (index = 0; index < RSQRT_INDEX_N; index = index + 1) begin
          entry = parity * RSQRT_INDEX_N + index;
          root_low = rsqrt_isqrt({32'd0, RSQRT_INDEX_N + index} << (parity + RSQRT_ROOT_SHIFT));
          root_high =
              rsqrt_isqrt({32'd0, RSQRT_INDEX_N + index + 1} << (parity + RSQRT_ROOT_SHIFT));
          {quotient_high_unused, quotient} = (2 * scale + root_low + root_high) /
                                             (2 * (root_low + root_high));
          rsqrt_seed_table[entry*RSQRT_SEED_W+:RSQRT_SEED_W] = quotient;
        end
      end
    end
  endfunction

  localparam [2*RSQRT_INDEX_N*RSQRT_SEED_W-1:0] RSQRT_SEEDS = rsqrt_seed_table(
      RSQRT_SEED_W + 1 + RSQRT_ROOT_W
  );

  // ---------------------------------------------------------------------------
  // Stage 1: operand register
  // ---------------------------------------------------------------------------
  reg [31:0] rsqrt_a_s1;

  always @(posedge clk) begin
    rsqrt_a_s1 <= fp_a;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: unpack and seed
  // ---------------------------------------------------------------------------
  // Zero, infinity and negative operands give the all-ones exponent
  wire [RSQRT_EXP_W-1:0] rsqrt_exp;
  wire                   rsqrt_even;
  wire [RSQRT_INDEX_W:0] rsqrt_index;
  wire [RSQRT_EXP_W-1:0] rsqrt_exp_half;
  wire                   rsqrt_exp_odd_unused;

  assign rsqrt_exp = rsqrt_a_s1[RSQRT_FRAC_W+:RSQRT_EXP_W];
  assign rsqrt_even = ~rsqrt_exp[0];
  assign rsqrt_index = {rsqrt_even, rsqrt_a_s1[RSQRT_FRAC_W-1-:RSQRT_INDEX_W]};
  assign {rsqrt_exp_half, rsqrt_exp_odd_unused} = RSQRT_E_BASE - {1'b0, rsqrt_exp};

  reg                    rsqrt_sign_s2;
  reg                    rsqrt_inf_s2;
  reg                    rsqrt_even_s2;
  reg [ RSQRT_EXP_W-1:0] rsqrt_exp_s2;
  reg [ RSQRT_SIG_W-1:0] rsqrt_sig_s2;
  reg [RSQRT_SEED_W-1:0] rsqrt_seed_s2;

  always @(posedge clk) begin
    rsqrt_sign_s2 <= rsqrt_a_s1[31];
    rsqrt_inf_s2  <= (rsqrt_exp == RSQRT_EXP_ZERO) | (rsqrt_exp == RSQRT_EXP_MAX) | rsqrt_a_s1[31];
    rsqrt_even_s2 <= rsqrt_even;
    rsqrt_exp_s2  <= rsqrt_exp_half;
    rsqrt_sig_s2  <= {1'b1, rsqrt_a_s1[RSQRT_FRAC_W-1:0]};
    rsqrt_seed_s2 <= RSQRT_SEEDS[rsqrt_index*RSQRT_SEED_W+:RSQRT_SEED_W];
  end

  // ---------------------------------------------------------------------------
  // Stage 3: first step, y0^2
  // ---------------------------------------------------------------------------
  wire [RSQRT_SQ0_W-1:0] rsqrt_sq0;
  wire [            3:0] rsqrt_sq0_low_unused;

  assign {rsqrt_sq0, rsqrt_sq0_low_unused} = rsqrt_seed_s2 * rsqrt_seed_s2;

  reg                    rsqrt_sign_s3;
  reg                    rsqrt_inf_s3;
  reg                    rsqrt_even_s3;
  reg [ RSQRT_EXP_W-1:0] rsqrt_exp_s3;
  reg [ RSQRT_SIG_W-1:0] rsqrt_sig_s3;
  reg [RSQRT_SEED_W-1:0] rsqrt_seed_s3;
  reg [ RSQRT_SQ0_W-1:0] rsqrt_sq0_s3;

  always @(posedge clk) begin
    rsqrt_sign_s3 <= rsqrt_sign_s2;
    rsqrt_inf_s3  <= rsqrt_inf_s2;
    rsqrt_even_s3 <= rsqrt_even_s2;
    rsqrt_exp_s3  <= rsqrt_exp_s2;
    rsqrt_sig_s3  <= rsqrt_sig_s2;
    rsqrt_seed_s3 <= rsqrt_seed_s2;
    rsqrt_sq0_s3  <= rsqrt_sq0;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: first step, x*y0^2
  // ---------------------------------------------------------------------------
  // x*y0^2 lies within 2^-7 of one, so a 16-bit window of it holds x*y0^2 - 1
  wire [RSQRT_W0_W-RSQRT_D0_LSB-RSQRT_D_W-2:0] rsqrt_w0_top_unused;
  wire [                          RSQRT_D_W:0] rsqrt_w0;
  wire [                     RSQRT_D0_LSB-1:0] rsqrt_w0_low_unused;

  assign {rsqrt_w0_top_unused, rsqrt_w0, rsqrt_w0_low_unused} =
      rsqrt_sig_s3[RSQRT_SIG_W-1-:RSQRT_HI_W] * rsqrt_sq0_s3;

  reg                           rsqrt_sign_s4;
  reg                           rsqrt_inf_s4;
  reg                           rsqrt_even_s4;
  reg        [ RSQRT_EXP_W-1:0] rsqrt_exp_s4;
  reg        [ RSQRT_SIG_W-1:0] rsqrt_sig_s4;
  reg        [RSQRT_SEED_W-1:0] rsqrt_seed_s4;
  reg signed [   RSQRT_D_W-1:0] rsqrt_d0_s4;

  always @(posedge clk) begin
    rsqrt_sign_s4 <= rsqrt_sign_s3;
    rsqrt_inf_s4  <= rsqrt_inf_s3;
    rsqrt_even_s4 <= rsqrt_even_s3;
    rsqrt_exp_s4  <= rsqrt_exp_s3;
    rsqrt_sig_s4  <= rsqrt_sig_s3;
    rsqrt_seed_s4 <= rsqrt_seed_s3;
    rsqrt_d0_s4   <= rsqrt_even_s3 ? rsqrt_w0[RSQRT_D_W-1:0] : rsqrt_w0[RSQRT_D_W:1];
  end

  // ---------------------------------------------------------------------------
  // Stage 5: first step, y0*d0
  // ---------------------------------------------------------------------------
  reg                           rsqrt_sign_s5;
  reg                           rsqrt_inf_s5;
  reg                           rsqrt_even_s5;
  reg        [ RSQRT_EXP_W-1:0] rsqrt_exp_s5;
  reg        [ RSQRT_SIG_W-1:0] rsqrt_sig_s5;
  reg        [RSQRT_SEED_W-1:0] rsqrt_seed_s5;
  reg signed [  RSQRT_C0_W-1:0] rsqrt_c0_s5;

  always @(posedge clk) begin
    rsqrt_sign_s5 <= rsqrt_sign_s4;
    rsqrt_inf_s5  <= rsqrt_inf_s4;
    rsqrt_even_s5 <= rsqrt_even_s4;
    rsqrt_exp_s5  <= rsqrt_exp_s4;
    rsqrt_sig_s5  <= rsqrt_sig_s4;
    rsqrt_seed_s5 <= rsqrt_seed_s4;
    rsqrt_c0_s5   <= $signed({1'b0, rsqrt_seed_s4}) * rsqrt_d0_s4;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: first step, y1 = y0 - y0*d0/2
  // ---------------------------------------------------------------------------
  // x^-1/2 never exceeds one, so y1 is held just below it where truncation
  // lifts it
  wire signed [RSQRT_C0_STEP_W-1:0] rsqrt_c0_step;
  wire        [ RSQRT_C0_SHIFT-1:0] rsqrt_c0_frac_unused;
  wire                              rsqrt_y1_sign_unused;
  wire                              rsqrt_y1_over;
  wire        [      RSQRT_Y_W-1:0] rsqrt_y1_value;

  assign {rsqrt_c0_step, rsqrt_c0_frac_unused} = rsqrt_c0_s5;
  assign {rsqrt_y1_sign_unused, rsqrt_y1_over, rsqrt_y1_value} = $signed(
      {2'b00, rsqrt_seed_s5, {RSQRT_SEED_ALIGN{1'b0}}}
  ) - $signed(
      {{(RSQRT_Y_W + 2 - RSQRT_C0_STEP_W) {rsqrt_c0_step[RSQRT_C0_STEP_W-1]}}, rsqrt_c0_step}
  );

  reg                   rsqrt_sign_s6;
  reg                   rsqrt_inf_s6;
  reg                   rsqrt_even_s6;
  reg [RSQRT_EXP_W-1:0] rsqrt_exp_s6;
  reg [RSQRT_SIG_W-1:0] rsqrt_sig_s6;
  reg [  RSQRT_Y_W-1:0] rsqrt_y1_s6;

  always @(posedge clk) begin
    rsqrt_sign_s6 <= rsqrt_sign_s5;
    rsqrt_inf_s6  <= rsqrt_inf_s5;
    rsqrt_even_s6 <= rsqrt_even_s5;
    rsqrt_exp_s6  <= rsqrt_exp_s5;
    rsqrt_sig_s6  <= rsqrt_sig_s5;
    rsqrt_y1_s6   <= rsqrt_y1_over ? RSQRT_Y_MAX : rsqrt_y1_value;
  end

  // ---------------------------------------------------------------------------
  // Stage 7: second step, y1^2
  // ---------------------------------------------------------------------------
  reg                   rsqrt_sign_s7;
  reg                   rsqrt_inf_s7;
  reg                   rsqrt_even_s7;
  reg [RSQRT_EXP_W-1:0] rsqrt_exp_s7;
  reg [RSQRT_SIG_W-1:0] rsqrt_sig_s7;
  reg [  RSQRT_Y_W-1:0] rsqrt_y1_s7;
  reg [RSQRT_SQ1_W-1:0] rsqrt_sq1_s7;

  always @(posedge clk) begin
    rsqrt_sign_s7 <= rsqrt_sign_s6;
    rsqrt_inf_s7  <= rsqrt_inf_s6;
    rsqrt_even_s7 <= rsqrt_even_s6;
    rsqrt_exp_s7  <= rsqrt_exp_s6;
    rsqrt_sig_s7  <= rsqrt_sig_s6;
    rsqrt_y1_s7   <= rsqrt_y1_s6;
    rsqrt_sq1_s7  <= rsqrt_y1_s6 * rsqrt_y1_s6;
  end

  // ---------------------------------------------------------------------------
  // Stage 8: second step, m*y1^2 partial products
  // ---------------------------------------------------------------------------
  wire [  RSQRT_HI_W-1:0] rsqrt_sig_high;
  wire [  RSQRT_LO_W-1:0] rsqrt_sig_low;
  wire [RSQRT_HALF_W-1:0] rsqrt_sq1_high;
  wire [RSQRT_HALF_W-1:0] rsqrt_sq1_low;

  assign {rsqrt_sig_high, rsqrt_sig_low} = rsqrt_sig_s7;
  assign {rsqrt_sq1_high, rsqrt_sq1_low} = rsqrt_sq1_s7;

  reg                               rsqrt_sign_s8;
  reg                               rsqrt_inf_s8;
  reg                               rsqrt_even_s8;
  reg [            RSQRT_EXP_W-1:0] rsqrt_exp_s8;
  reg [              RSQRT_Y_W-1:0] rsqrt_y1_s8;
  reg [RSQRT_HI_W+RSQRT_HALF_W-1:0] rsqrt_hh_s8;
  reg [RSQRT_HI_W+RSQRT_HALF_W-1:0] rsqrt_hl_s8;
  reg [RSQRT_LO_W+RSQRT_HALF_W-1:0] rsqrt_lh_s8;
  reg [RSQRT_LO_W+RSQRT_HALF_W-1:0] rsqrt_ll_s8;

  always @(posedge clk) begin
    rsqrt_sign_s8 <= rsqrt_sign_s7;
    rsqrt_inf_s8  <= rsqrt_inf_s7;
    rsqrt_even_s8 <= rsqrt_even_s7;
    rsqrt_exp_s8  <= rsqrt_exp_s7;
    rsqrt_y1_s8   <= rsqrt_y1_s7;
    rsqrt_hh_s8   <= rsqrt_sig_high * rsqrt_sq1_high;
    rsqrt_hl_s8   <= rsqrt_sig_high * rsqrt_sq1_low;
    rsqrt_lh_s8   <= rsqrt_sig_low * rsqrt_sq1_high;
    rsqrt_ll_s8   <= rsqrt_sig_low * rsqrt_sq1_low;
  end

  // ---------------------------------------------------------------------------
  // Stage 9: second step, pairwise sums
  // ---------------------------------------------------------------------------
  // Only the low 32 bits in 2^-42 units are kept: m*y1^2 lies within 2^-12 of
  // one (or of one half), and the bits dropped below 2^-42 cost at most 2^-40
  wire [RSQRT_W_W-1:0] rsqrt_upper;
  wire [RSQRT_W_W-1:0] rsqrt_lower;

  assign rsqrt_upper = (rsqrt_hh_s8 << RSQRT_HH_SHIFT) +
                       ({{RSQRT_PP_PAD{1'b0}}, rsqrt_lh_s8} << RSQRT_LH_SHIFT);
  assign rsqrt_lower = (rsqrt_hl_s8 >> RSQRT_HL_SHIFT) +
                       ({{RSQRT_PP_PAD{1'b0}}, rsqrt_ll_s8} >> RSQRT_LL_SHIFT);

  reg                   rsqrt_sign_s9;
  reg                   rsqrt_inf_s9;
  reg                   rsqrt_even_s9;
  reg [RSQRT_EXP_W-1:0] rsqrt_exp_s9;
  reg [  RSQRT_Y_W-1:0] rsqrt_y1_s9;
  reg [  RSQRT_W_W-1:0] rsqrt_upper_s9;
  reg [  RSQRT_W_W-1:0] rsqrt_lower_s9;

  always @(posedge clk) begin
    rsqrt_sign_s9  <= rsqrt_sign_s8;
    rsqrt_inf_s9   <= rsqrt_inf_s8;
    rsqrt_even_s9  <= rsqrt_even_s8;
    rsqrt_exp_s9   <= rsqrt_exp_s8;
    rsqrt_y1_s9    <= rsqrt_y1_s8;
    rsqrt_upper_s9 <= rsqrt_upper;
    rsqrt_lower_s9 <= rsqrt_lower;
  end

  // ---------------------------------------------------------------------------
  // Stage 10: second step, x*y1^2 - 1
  // ---------------------------------------------------------------------------
  wire [RSQRT_W_W-RSQRT_D_LSB-RSQRT_D_W-2:0] rsqrt_w_top_unused;
  wire [                        RSQRT_D_W:0] rsqrt_w;
  wire [                    RSQRT_D_LSB-1:0] rsqrt_w_low_unused;

  assign {rsqrt_w_top_unused, rsqrt_w, rsqrt_w_low_unused} = rsqrt_upper_s9 + rsqrt_lower_s9;

  reg                          rsqrt_sign_s10;
  reg                          rsqrt_inf_s10;
  reg        [RSQRT_EXP_W-1:0] rsqrt_exp_s10;
  reg        [  RSQRT_Y_W-1:0] rsqrt_y1_s10;
  reg signed [  RSQRT_D_W-1:0] rsqrt_d_s10;

  always @(posedge clk) begin
    rsqrt_sign_s10 <= rsqrt_sign_s9;
    rsqrt_inf_s10 <= rsqrt_inf_s9;
    rsqrt_exp_s10 <= rsqrt_exp_s9;
    rsqrt_y1_s10 <= rsqrt_y1_s9;
    rsqrt_d_s10    <= rsqrt_even_s9 ? rsqrt_w[RSQRT_D_W-1:0] : rsqrt_w[RSQRT_D_W:1];
  end

  // ---------------------------------------------------------------------------
  // Stage 11: second step, y1*d
  // ---------------------------------------------------------------------------
  reg                          rsqrt_sign_s11;
  reg                          rsqrt_inf_s11;
  reg        [RSQRT_EXP_W-1:0] rsqrt_exp_s11;
  reg        [  RSQRT_Y_W-1:0] rsqrt_y1_s11;
  reg signed [  RSQRT_C_W-1:0] rsqrt_c_s11;

  always @(posedge clk) begin
    rsqrt_sign_s11 <= rsqrt_sign_s10;
    rsqrt_inf_s11  <= rsqrt_inf_s10;
    rsqrt_exp_s11  <= rsqrt_exp_s10;
    rsqrt_y1_s11   <= rsqrt_y1_s10;
    rsqrt_c_s11    <= $signed({1'b0, rsqrt_y1_s10}) * rsqrt_d_s10;
  end

  // ---------------------------------------------------------------------------
  // Stage 12: second step, y2 = y1 - y1*d/2
  // ---------------------------------------------------------------------------
  wire signed [RSQRT_C_STEP_W-1:0] rsqrt_c_step;
  wire        [ RSQRT_C_SHIFT-1:0] rsqrt_c_frac_unused;
  wire                             rsqrt_y2_sign_unused;
  wire        [     RSQRT_Q_W-1:0] rsqrt_y2;

  assign {rsqrt_c_step, rsqrt_c_frac_unused} = rsqrt_c_s11;
  assign {rsqrt_y2_sign_unused, rsqrt_y2} = $signed(
      {2'b00, rsqrt_y1_s11, {RSQRT_Q_ALIGN{1'b0}}}
  ) - $signed(
      {{(RSQRT_Q_W + 1 - RSQRT_C_STEP_W) {rsqrt_c_step[RSQRT_C_STEP_W-1]}}, rsqrt_c_step}
  );

  reg                   rsqrt_sign_s12;
  reg                   rsqrt_inf_s12;
  reg [RSQRT_EXP_W-1:0] rsqrt_exp_s12;
  reg [RSQRT_EXP_W-1:0] rsqrt_exp_one_s12;
  reg [RSQRT_EXP_W-1:0] rsqrt_exp_two_s12;
  reg [  RSQRT_Q_W-1:0] rsqrt_y2_s12;

  always @(posedge clk) begin
    rsqrt_sign_s12 <= rsqrt_sign_s11;
    rsqrt_inf_s12 <= rsqrt_inf_s11;
    rsqrt_exp_s12 <= rsqrt_exp_s11;
    rsqrt_exp_one_s12 <= rsqrt_exp_s11 + {{(RSQRT_EXP_W - 1) {1'b0}}, 1'b1};
    rsqrt_exp_two_s12 <= rsqrt_exp_s11 + {{(RSQRT_EXP_W - 2) {1'b0}}, 2'd2};
    rsqrt_y2_s12 <= rsqrt_y2;
  end

  // ---------------------------------------------------------------------------
  // Stage 13: normalize and decide rounding
  // ---------------------------------------------------------------------------
  // Only x = 1 brings y2 to one or above, and no result leaves the normal range
  wire                   rsqrt_norm;
  wire [RSQRT_SIG_W-1:0] rsqrt_sig;
  wire                   rsqrt_guard;
  wire                   rsqrt_sticky;
  wire                   rsqrt_round;
  wire [RSQRT_EXP_W-1:0] rsqrt_exp_norm;
  wire [RSQRT_EXP_W-1:0] rsqrt_exp_norm_up;

  assign rsqrt_norm = rsqrt_y2_s12[RSQRT_Q_W-1];
  assign rsqrt_sig = rsqrt_norm ? rsqrt_y2_s12[RSQRT_Q_W-1-:RSQRT_SIG_W]
                                : rsqrt_y2_s12[RSQRT_Q_W-2-:RSQRT_SIG_W];
  assign rsqrt_guard = rsqrt_norm ? rsqrt_y2_s12[RSQRT_REST_W-1] : rsqrt_y2_s12[RSQRT_REST_W-2];
  assign rsqrt_sticky = rsqrt_norm ? |rsqrt_y2_s12[RSQRT_REST_W-2:0]
                                   : |rsqrt_y2_s12[RSQRT_REST_W-3:0];
  assign rsqrt_round = rsqrt_guard & (rsqrt_sticky | rsqrt_sig[0]);
  assign rsqrt_exp_norm = rsqrt_norm ? rsqrt_exp_one_s12 : rsqrt_exp_s12;
  assign rsqrt_exp_norm_up = rsqrt_norm ? rsqrt_exp_two_s12 : rsqrt_exp_one_s12;

  reg                    rsqrt_sign_s13;
  reg                    rsqrt_inf_s13;
  reg [RSQRT_FRAC_W-1:0] rsqrt_frac_s13;
  reg                    rsqrt_round_s13;
  reg                    rsqrt_carry_s13;
  reg [ RSQRT_EXP_W-1:0] rsqrt_exp_s13;
  reg [ RSQRT_EXP_W-1:0] rsqrt_exp_up_s13;

  always @(posedge clk) begin
    rsqrt_sign_s13   <= rsqrt_sign_s12;
    rsqrt_inf_s13    <= rsqrt_inf_s12;
    rsqrt_frac_s13   <= rsqrt_sig[RSQRT_FRAC_W-1:0];
    rsqrt_round_s13  <= rsqrt_round;
    rsqrt_carry_s13  <= rsqrt_round & (&rsqrt_sig);
    rsqrt_exp_s13    <= rsqrt_exp_norm;
    rsqrt_exp_up_s13 <= rsqrt_exp_norm_up;
  end

  // ---------------------------------------------------------------------------
  // Stage 14: round and pack
  // ---------------------------------------------------------------------------
  wire [RSQRT_FRAC_W-1:0] rsqrt_frac_rounded;

  assign rsqrt_frac_rounded = rsqrt_frac_s13 + rsqrt_round_s13;

  reg [31:0] rsqrt_y_s14;

  always @(posedge clk) begin
    if (rsqrt_inf_s13) begin
      rsqrt_y_s14 <= {rsqrt_sign_s13, RSQRT_EXP_MAX, {RSQRT_FRAC_W{1'b0}}};
    end else begin
      rsqrt_y_s14 <= {
        rsqrt_sign_s13, rsqrt_carry_s13 ? rsqrt_exp_up_s13 : rsqrt_exp_s13, rsqrt_frac_rounded
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Output delay to the fixed latency
  // ---------------------------------------------------------------------------
  genvar pad;
  generate
    if (RSQRT_PAD == 0) begin : g_no_pad
      assign fp_y = rsqrt_y_s14;
    end else begin : g_pad
      for (pad = 0; pad < RSQRT_PAD; pad = pad + 1) begin : g_stage
        reg [31:0] rsqrt_y_delay;

        if (pad == 0) begin : g_first
          always @(posedge clk) begin
            rsqrt_y_delay <= rsqrt_y_s14;
          end
        end else begin : g_next
          always @(posedge clk) begin
            rsqrt_y_delay <= g_stage[pad-1].rsqrt_y_delay;
          end
        end
      end

      assign fp_y = g_stage[RSQRT_PAD-1].rsqrt_y_delay;
    end
  endgenerate

endmodule
