// ============================================================================
// vl_fp_recip.v : pipelined binary32 reciprocal
// ============================================================================
module vl_fp_recip (
    input  wire        clk,
    input  wire [31:0] fp_a,
    output wire [31:0] fp_y
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Format
  // ---------------------------------------------------------------------------
  localparam integer RECIP_EXP_W = 8;
  localparam integer RECIP_FRAC_W = 23;
  localparam integer RECIP_SIG_W = RECIP_FRAC_W + 1;
  localparam integer RECIP_E_W = RECIP_EXP_W + 2;  // signed exponent
  localparam integer RECIP_HI_W = 16;  // significand split 16 + 8
  localparam integer RECIP_LO_W = RECIP_SIG_W - RECIP_HI_W;

  localparam [RECIP_EXP_W-1:0] RECIP_EXP_MAX = {RECIP_EXP_W{1'b1}};
  localparam [RECIP_EXP_W-1:0] RECIP_EXP_ZERO = {RECIP_EXP_W{1'b0}};
  localparam signed [RECIP_E_W-1:0] RECIP_E_BASE = 253;  // 1/m below one
  localparam signed [RECIP_E_W-1:0] RECIP_E_ZERO = 0;

  // ---------------------------------------------------------------------------
  // Fixed-point datapath
  // ---------------------------------------------------------------------------
  // Seed y0 (2^-10 units) from the top 7 fraction bits, then two Newton steps
  // y' = y - y*(m*y - 1). The first keeps y1 to 16 bits, the second gives y2
  // in Q1.31 within 2^-28 of 1/m, so rounding it to 24 bits is faithful for
  // every significand.
  localparam integer RECIP_INDEX_W = 7;
  localparam integer RECIP_INDEX_N = 1 << RECIP_INDEX_W;
  localparam integer RECIP_SEED_W = 10;
  localparam integer RECIP_Y_W = 16;  // y1, 2^-16 units
  localparam integer RECIP_D_W = 16;  // m*y - 1, signed window
  localparam integer RECIP_T1_W = RECIP_HI_W + RECIP_SEED_W;  // 2^-25 units
  localparam integer RECIP_D1_LSB = 3;  // d1 in 2^-22 units
  localparam integer RECIP_C1_W = RECIP_SEED_W + 1 + RECIP_D_W;  // 2^-32 units
  localparam integer RECIP_C1_SHIFT = 16;
  localparam integer RECIP_C1_STEP_W = RECIP_C1_W - RECIP_C1_SHIFT;
  localparam integer RECIP_SEED_ALIGN = RECIP_Y_W - RECIP_SEED_W;
  localparam integer RECIP_T2_W = 26;  // low bits of m*y1, 2^-39 units
  localparam integer RECIP_PH_W = RECIP_T2_W - RECIP_LO_W;
  localparam integer RECIP_PL_W = RECIP_LO_W + RECIP_Y_W;
  localparam integer RECIP_D2_LSB = 10;  // d2 in 2^-29 units
  localparam integer RECIP_C2_W = RECIP_Y_W + 1 + RECIP_D_W;  // 2^-45 units
  localparam integer RECIP_C2_SHIFT = 14;
  localparam integer RECIP_C2_STEP_W = RECIP_C2_W - RECIP_C2_SHIFT;
  localparam integer RECIP_Q_W = 32;  // y2, Q1.31
  localparam integer RECIP_Q_ALIGN = RECIP_Q_W - 1 - RECIP_Y_W;
  localparam integer RECIP_REST_W = RECIP_Q_W - RECIP_SIG_W;

  localparam [RECIP_Y_W-1:0] RECIP_Y_MAX = {RECIP_Y_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------
  localparam integer RECIP_CORE_LAT = 11;
  localparam integer RECIP_PAD = VL_FP_RECIP_LAT - RECIP_CORE_LAT;

  // ---------------------------------------------------------------------------
  // Seed table, round(2^10 / m) at the middle of each interval
  // ---------------------------------------------------------------------------
  // The division is evaluated at elaboration only and leaves a constant table.
  function [RECIP_INDEX_N*RECIP_SEED_W-1:0] recip_seed_table;
    input integer scale;
    integer                     index;
    integer                     divisor;
    reg     [31-RECIP_SEED_W:0] quotient_high_unused;
    reg     [ RECIP_SEED_W-1:0] quotient;
    begin
      recip_seed_table = {(RECIP_INDEX_N * RECIP_SEED_W) {1'b0}};
      for (index = 0; index < RECIP_INDEX_N; index = index + 1) begin
        divisor = 2 * RECIP_INDEX_N + 2 * index + 1;
        {quotient_high_unused, quotient} = (2 * scale + divisor) / (2 * divisor);
        recip_seed_table[index*RECIP_SEED_W+:RECIP_SEED_W] = quotient;
      end
    end
  endfunction

  localparam [RECIP_INDEX_N*RECIP_SEED_W-1:0] RECIP_SEEDS = recip_seed_table(
      1 << (RECIP_SEED_W + RECIP_INDEX_W + 1)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: operand register
  // ---------------------------------------------------------------------------
  reg [31:0] recip_a_s1;

  always @(posedge clk) begin
    recip_a_s1 <= fp_a;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: unpack and seed
  // ---------------------------------------------------------------------------
  wire [  RECIP_EXP_W-1:0] recip_exp;
  wire [RECIP_INDEX_W-1:0] recip_index;

  assign recip_exp   = recip_a_s1[RECIP_FRAC_W+:RECIP_EXP_W];
  assign recip_index = recip_a_s1[RECIP_FRAC_W-1-:RECIP_INDEX_W];

  reg                           recip_sign_s2;
  reg                           recip_inf_s2;
  reg signed [   RECIP_E_W-1:0] recip_exp_s2;
  reg        [ RECIP_SIG_W-1:0] recip_sig_s2;
  reg        [RECIP_SEED_W-1:0] recip_seed_s2;

  always @(posedge clk) begin
    recip_sign_s2 <= recip_a_s1[31];
    recip_inf_s2  <= (recip_exp == RECIP_EXP_ZERO) | (recip_exp == RECIP_EXP_MAX);
    recip_exp_s2  <= RECIP_E_BASE - $signed({2'b00, recip_exp});
    recip_sig_s2  <= {1'b1, recip_a_s1[RECIP_FRAC_W-1:0]};
    recip_seed_s2 <= RECIP_SEEDS[recip_index*RECIP_SEED_W+:RECIP_SEED_W];
  end

  // ---------------------------------------------------------------------------
  // Stage 3: first step, m*y0
  // ---------------------------------------------------------------------------
  // m*y0 lies within 2^-7 of one, so a 16-bit window of it holds m*y0 - 1
  wire [RECIP_T1_W-RECIP_D1_LSB-RECIP_D_W-1:0] recip_t1_top_unused;
  wire [                        RECIP_D_W-1:0] recip_d1;
  wire [                     RECIP_D1_LSB-1:0] recip_t1_low_unused;

  assign {recip_t1_top_unused, recip_d1, recip_t1_low_unused} =
      recip_sig_s2[RECIP_SIG_W-1-:RECIP_HI_W] * recip_seed_s2;

  reg                           recip_sign_s3;
  reg                           recip_inf_s3;
  reg signed [   RECIP_E_W-1:0] recip_exp_s3;
  reg        [ RECIP_SIG_W-1:0] recip_sig_s3;
  reg        [RECIP_SEED_W-1:0] recip_seed_s3;
  reg signed [   RECIP_D_W-1:0] recip_d1_s3;

  always @(posedge clk) begin
    recip_sign_s3 <= recip_sign_s2;
    recip_inf_s3  <= recip_inf_s2;
    recip_exp_s3  <= recip_exp_s2;
    recip_sig_s3  <= recip_sig_s2;
    recip_seed_s3 <= recip_seed_s2;
    recip_d1_s3   <= recip_d1;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: first step, y0*d1
  // ---------------------------------------------------------------------------
  reg                           recip_sign_s4;
  reg                           recip_inf_s4;
  reg signed [   RECIP_E_W-1:0] recip_exp_s4;
  reg        [ RECIP_SIG_W-1:0] recip_sig_s4;
  reg        [RECIP_SEED_W-1:0] recip_seed_s4;
  reg signed [  RECIP_C1_W-1:0] recip_c1_s4;

  always @(posedge clk) begin
    recip_sign_s4 <= recip_sign_s3;
    recip_inf_s4  <= recip_inf_s3;
    recip_exp_s4  <= recip_exp_s3;
    recip_sig_s4  <= recip_sig_s3;
    recip_seed_s4 <= recip_seed_s3;
    recip_c1_s4   <= $signed({1'b0, recip_seed_s3}) * recip_d1_s3;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: first step, y1 = y0 - y0*d1
  // ---------------------------------------------------------------------------
  // 1/m never exceeds one, so y1 is held just below it where truncation lifts it
  wire signed [RECIP_C1_STEP_W-1:0] recip_c1_step;
  wire        [ RECIP_C1_SHIFT-1:0] recip_c1_frac_unused;
  wire                              recip_y1_sign_unused;
  wire                              recip_y1_over;
  wire        [      RECIP_Y_W-1:0] recip_y1_value;

  assign {recip_c1_step, recip_c1_frac_unused} = recip_c1_s4;
  assign {recip_y1_sign_unused, recip_y1_over, recip_y1_value} = $signed(
      {2'b00, recip_seed_s4, {RECIP_SEED_ALIGN{1'b0}}}
  ) - $signed(
      {{(RECIP_Y_W + 2 - RECIP_C1_STEP_W) {recip_c1_step[RECIP_C1_STEP_W-1]}}, recip_c1_step}
  );

  reg                          recip_sign_s5;
  reg                          recip_inf_s5;
  reg signed [  RECIP_E_W-1:0] recip_exp_s5;
  reg        [RECIP_SIG_W-1:0] recip_sig_s5;
  reg        [  RECIP_Y_W-1:0] recip_y1_s5;

  always @(posedge clk) begin
    recip_sign_s5 <= recip_sign_s4;
    recip_inf_s5  <= recip_inf_s4;
    recip_exp_s5  <= recip_exp_s4;
    recip_sig_s5  <= recip_sig_s4;
    recip_y1_s5   <= recip_y1_over ? RECIP_Y_MAX : recip_y1_value;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: second step, m*y1 partial products
  // ---------------------------------------------------------------------------
  wire [RECIP_HI_W+RECIP_Y_W-RECIP_PH_W-1:0] recip_ph_top_unused;
  wire [                     RECIP_PH_W-1:0] recip_ph;

  assign {recip_ph_top_unused, recip_ph} = recip_sig_s5[RECIP_SIG_W-1-:RECIP_HI_W] * recip_y1_s5;

  reg                         recip_sign_s6;
  reg                         recip_inf_s6;
  reg signed [ RECIP_E_W-1:0] recip_exp_s6;
  reg        [ RECIP_Y_W-1:0] recip_y1_s6;
  reg        [RECIP_PH_W-1:0] recip_ph_s6;
  reg        [RECIP_PL_W-1:0] recip_pl_s6;

  always @(posedge clk) begin
    recip_sign_s6 <= recip_sign_s5;
    recip_inf_s6  <= recip_inf_s5;
    recip_exp_s6  <= recip_exp_s5;
    recip_y1_s6   <= recip_y1_s5;
    recip_ph_s6   <= recip_ph;
    recip_pl_s6   <= recip_sig_s5[RECIP_LO_W-1:0] * recip_y1_s5;
  end

  // ---------------------------------------------------------------------------
  // Stage 7: second step, low bits of m*y1
  // ---------------------------------------------------------------------------
  // m*y1 lies within 2^-14 of one, so its low 26 bits carry all of m*y1 - 1
  wire [   RECIP_D_W-1:0] recip_d2;
  wire [RECIP_D2_LSB-1:0] recip_t2_low_unused;

  assign {recip_d2, recip_t2_low_unused} = {recip_ph_s6, {RECIP_LO_W{1'b0}}} +
                                           {{(RECIP_T2_W - RECIP_PL_W) {1'b0}}, recip_pl_s6};

  reg                        recip_sign_s7;
  reg                        recip_inf_s7;
  reg signed [RECIP_E_W-1:0] recip_exp_s7;
  reg        [RECIP_Y_W-1:0] recip_y1_s7;
  reg signed [RECIP_D_W-1:0] recip_d2_s7;

  always @(posedge clk) begin
    recip_sign_s7 <= recip_sign_s6;
    recip_inf_s7  <= recip_inf_s6;
    recip_exp_s7  <= recip_exp_s6;
    recip_y1_s7   <= recip_y1_s6;
    recip_d2_s7   <= recip_d2;
  end

  // ---------------------------------------------------------------------------
  // Stage 8: second step, y1*d2
  // ---------------------------------------------------------------------------
  reg                         recip_sign_s8;
  reg                         recip_inf_s8;
  reg signed [ RECIP_E_W-1:0] recip_exp_s8;
  reg        [ RECIP_Y_W-1:0] recip_y1_s8;
  reg signed [RECIP_C2_W-1:0] recip_c2_s8;

  always @(posedge clk) begin
    recip_sign_s8 <= recip_sign_s7;
    recip_inf_s8  <= recip_inf_s7;
    recip_exp_s8  <= recip_exp_s7;
    recip_y1_s8   <= recip_y1_s7;
    recip_c2_s8   <= $signed({1'b0, recip_y1_s7}) * recip_d2_s7;
  end

  // ---------------------------------------------------------------------------
  // Stage 9: second step, y2 = y1 - y1*d2
  // ---------------------------------------------------------------------------
  wire signed [RECIP_C2_STEP_W-1:0] recip_c2_step;
  wire        [ RECIP_C2_SHIFT-1:0] recip_c2_frac_unused;
  wire                              recip_y2_sign_unused;
  wire        [      RECIP_Q_W-1:0] recip_y2;

  assign {recip_c2_step, recip_c2_frac_unused} = recip_c2_s8;
  assign {recip_y2_sign_unused, recip_y2} = $signed(
      {2'b00, recip_y1_s8, {RECIP_Q_ALIGN{1'b0}}}
  ) - $signed(
      {{(RECIP_Q_W + 1 - RECIP_C2_STEP_W) {recip_c2_step[RECIP_C2_STEP_W-1]}}, recip_c2_step}
  );

  reg                          recip_sign_s9;
  reg                          recip_inf_s9;
  reg signed [  RECIP_E_W-1:0] recip_exp_s9;
  reg signed [  RECIP_E_W-1:0] recip_exp_one_s9;
  reg        [RECIP_EXP_W-1:0] recip_exp_two_s9;
  reg        [  RECIP_Q_W-1:0] recip_y2_s9;

  always @(posedge clk) begin
    recip_sign_s9 <= recip_sign_s8;
    recip_inf_s9 <= recip_inf_s8;
    recip_exp_s9 <= recip_exp_s8;
    recip_exp_one_s9 <= recip_exp_s8 + $signed({{(RECIP_E_W - 1) {1'b0}}, 1'b1});
    recip_exp_two_s9 <= recip_exp_s8[RECIP_EXP_W-1:0] + {{(RECIP_EXP_W - 2) {1'b0}}, 2'd2};
    recip_y2_s9 <= recip_y2;
  end

  // ---------------------------------------------------------------------------
  // Stage 10: normalize and decide rounding
  // ---------------------------------------------------------------------------
  wire                          recip_norm;
  wire        [RECIP_SIG_W-1:0] recip_sig;
  wire                          recip_guard;
  wire                          recip_sticky;
  wire                          recip_round;
  wire signed [  RECIP_E_W-1:0] recip_exp_norm;
  wire        [RECIP_EXP_W-1:0] recip_exp_norm_up;

  assign recip_norm = recip_y2_s9[RECIP_Q_W-1];
  assign recip_sig = recip_norm ? recip_y2_s9[RECIP_Q_W-1-:RECIP_SIG_W]
                                : recip_y2_s9[RECIP_Q_W-2-:RECIP_SIG_W];
  assign recip_guard = recip_norm ? recip_y2_s9[RECIP_REST_W-1] : recip_y2_s9[RECIP_REST_W-2];
  assign recip_sticky = recip_norm ? |recip_y2_s9[RECIP_REST_W-2:0]
                                   : |recip_y2_s9[RECIP_REST_W-3:0];
  assign recip_round = recip_guard & (recip_sticky | recip_sig[0]);
  assign recip_exp_norm = recip_norm ? recip_exp_one_s9 : recip_exp_s9;
  assign recip_exp_norm_up = recip_norm ? recip_exp_two_s9 : recip_exp_one_s9[RECIP_EXP_W-1:0];

  reg                    recip_sign_s10;
  reg                    recip_inf_s10;
  reg [RECIP_FRAC_W-1:0] recip_frac_s10;
  reg                    recip_round_s10;
  reg                    recip_carry_s10;
  reg [ RECIP_EXP_W-1:0] recip_exp_s10;
  reg [ RECIP_EXP_W-1:0] recip_exp_up_s10;
  reg                    recip_normal_s10;
  reg                    recip_edge_s10;

  always @(posedge clk) begin
    recip_sign_s10   <= recip_sign_s9;
    recip_inf_s10    <= recip_inf_s9;
    recip_frac_s10   <= recip_sig[RECIP_FRAC_W-1:0];
    recip_round_s10  <= recip_round;
    recip_carry_s10  <= recip_round & (&recip_sig);
    recip_exp_s10    <= recip_exp_norm[RECIP_EXP_W-1:0];
    recip_exp_up_s10 <= recip_exp_norm_up;
    recip_normal_s10 <= recip_exp_norm > RECIP_E_ZERO;
    recip_edge_s10   <= recip_exp_norm == RECIP_E_ZERO;
  end

  // ---------------------------------------------------------------------------
  // Stage 11: round and pack
  // ---------------------------------------------------------------------------
  // Zero and infinity in both give the all-ones exponent. Results below 2^-126
  // flush to zero unless rounding carries them up to it.
  wire [RECIP_FRAC_W-1:0] recip_frac_rounded;

  assign recip_frac_rounded = recip_frac_s10 + recip_round_s10;

  reg [31:0] recip_y_s11;

  always @(posedge clk) begin
    if (recip_inf_s10) begin
      recip_y_s11 <= {recip_sign_s10, RECIP_EXP_MAX, {RECIP_FRAC_W{1'b0}}};
    end else if (recip_normal_s10 | (recip_edge_s10 & recip_carry_s10)) begin
      recip_y_s11 <= {
        recip_sign_s10, recip_carry_s10 ? recip_exp_up_s10 : recip_exp_s10, recip_frac_rounded
      };
    end else begin
      recip_y_s11 <= {recip_sign_s10, RECIP_EXP_ZERO, {RECIP_FRAC_W{1'b0}}};
    end
  end

  // ---------------------------------------------------------------------------
  // Output delay to the fixed latency
  // ---------------------------------------------------------------------------
  genvar pad;
  generate
    if (RECIP_PAD == 0) begin : g_no_pad
      assign fp_y = recip_y_s11;
    end else begin : g_pad
      for (pad = 0; pad < RECIP_PAD; pad = pad + 1) begin : g_stage
        reg [31:0] recip_y_delay;

        if (pad == 0) begin : g_first
          always @(posedge clk) begin
            recip_y_delay <= recip_y_s11;
          end
        end else begin : g_next
          always @(posedge clk) begin
            recip_y_delay <= g_stage[pad-1].recip_y_delay;
          end
        end
      end

      assign fp_y = g_stage[RECIP_PAD-1].recip_y_delay;
    end
  endgenerate

endmodule
