// ============================================================================
// vl_nwt_solve_dp.v : solver complex multiply-accumulate datapath
// ============================================================================
module vl_nwt_solve_dp (
    input wire clk,

    // operands, stage 1
    input wire [95:0] solve_int_s1,
    input wire [63:0] solve_fp_s1,
    input wire        solve_use_int_s1,
    input wire        solve_conj_s1,
    input wire        solve_scale_s1,
    input wire [31:0] solve_scale_a_s1,
    input wire [31:0] solve_scale_b_s1,
    input wire [63:0] solve_y_s1,

    // base and sign, stage 26
    input wire [63:0] solve_base_s26,
    input wire        solve_sub_s26,

    // result, stage 33
    output wire [63:0] solve_result_s33
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  localparam integer DP_REG_STAGE = 2;
  localparam integer DP_CVT_STAGE = DP_REG_STAGE + VL_FP_CVT_LAT;  // 5
  localparam integer DP_SCALE_STAGE = DP_REG_STAGE + VL_FP_MUL_LAT;  // 8
  localparam integer DP_PROD_STAGE = DP_SCALE_STAGE + 1 + VL_FP_MUL_LAT;  // 15

  localparam integer DP_FP_LEN = DP_CVT_STAGE - DP_REG_STAGE;
  localparam integer DP_X_LEN = DP_SCALE_STAGE - DP_CVT_STAGE;
  localparam integer DP_Y_LEN = DP_PROD_STAGE - DP_REG_STAGE;
  localparam integer DP_CTL_LEN = DP_SCALE_STAGE - DP_REG_STAGE + 1;

  localparam integer DP_CPX_W = 2 * VL_FP_W;
  localparam integer DP_INT_W = 2 * VL_GRAM_W;
  localparam integer DP_MAG_W = VL_FP_W - 1;

  localparam [VL_FP_W-1:0] DP_ONE = 32'h3F80_0000;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  reg [DP_INT_W-1:0] dp_int_s2;
  reg [DP_CPX_W-1:0] dp_fp_s2;
  reg [ VL_FP_W-1:0] dp_scale_a_s2;
  reg [ VL_FP_W-1:0] dp_scale_b_s2;
  reg [DP_CPX_W-1:0] dp_y_s2;

  always @(posedge clk) begin
    dp_int_s2     <= solve_int_s1;
    dp_fp_s2      <= solve_fp_s1;
    dp_scale_a_s2 <= solve_scale_a_s1;
    dp_scale_b_s2 <= solve_scale_b_s1;
    dp_y_s2       <= solve_y_s1;
  end

  // ---------------------------------------------------------------------------
  // Control delay
  // ---------------------------------------------------------------------------
  reg  [DP_CTL_LEN-1:0] dp_use_int_line;
  reg  [DP_CTL_LEN-1:0] dp_conj_line;
  reg  [DP_CTL_LEN-1:0] dp_use_scale_line;

  wire                  dp_use_int_s5;
  wire                  dp_conj_s8;
  wire                  dp_use_scale_s8;

  always @(posedge clk) begin
    dp_use_int_line <= {dp_use_int_line[DP_CTL_LEN-2:0], solve_use_int_s1};
    dp_conj_line    <= {dp_conj_line[DP_CTL_LEN-2:0], solve_conj_s1};
    dp_use_scale_line <= {dp_use_scale_line[DP_CTL_LEN-2:0], solve_scale_s1};
  end

  assign dp_use_int_s5 = dp_use_int_line[DP_CVT_STAGE-DP_REG_STAGE];
  assign dp_conj_s8    = dp_conj_line[DP_CTL_LEN-1];
  assign dp_use_scale_s8 = dp_use_scale_line[DP_CTL_LEN-1];

  // ---------------------------------------------------------------------------
  // Integer conversion
  // ---------------------------------------------------------------------------
  wire [VL_FP_W-1:0] dp_cvt_re_s5;
  wire [VL_FP_W-1:0] dp_cvt_im_s5;

  vl_fp_from_int u_cvt_re (
      .clk   (clk),
      .fp_int(dp_int_s2[0+:VL_GRAM_W]),
      .fp_y  (dp_cvt_re_s5)
  );

  vl_fp_from_int u_cvt_im (
      .clk   (clk),
      .fp_int(dp_int_s2[VL_GRAM_W+:VL_GRAM_W]),
      .fp_y  (dp_cvt_im_s5)
  );

  // ---------------------------------------------------------------------------
  // X operand
  // ---------------------------------------------------------------------------
  reg  [DP_FP_LEN*DP_CPX_W-1:0] dp_fp_line;
  wire [          DP_CPX_W-1:0] dp_fp_s5;
  wire [          DP_CPX_W-1:0] dp_x_s5;
  reg  [ DP_X_LEN*DP_CPX_W-1:0] dp_x_line;
  wire [          DP_CPX_W-1:0] dp_x_s8;

  always @(posedge clk) begin
    dp_fp_line <= {dp_fp_line[(DP_FP_LEN-1)*DP_CPX_W-1:0], dp_fp_s2};
    dp_x_line  <= {dp_x_line[(DP_X_LEN-1)*DP_CPX_W-1:0], dp_x_s5};
  end

  assign dp_fp_s5 = dp_fp_line[(DP_FP_LEN-1)*DP_CPX_W+:DP_CPX_W];
  assign dp_x_s5  = dp_use_int_s5 ? {dp_cvt_im_s5, dp_cvt_re_s5} : dp_fp_s5;
  assign dp_x_s8  = dp_x_line[(DP_X_LEN-1)*DP_CPX_W+:DP_CPX_W];

  // ---------------------------------------------------------------------------
  // Real scale of X, D[i] D[k] or one
  // ---------------------------------------------------------------------------
  wire [VL_FP_W-1:0] dp_scale_s8;
  reg  [VL_FP_W-1:0] dp_x_re_s9;
  reg  [VL_FP_W-1:0] dp_x_im_s9;
  reg  [VL_FP_W-1:0] dp_scale_s9;
  wire [VL_FP_W-1:0] dp_x_re_s15;
  wire [VL_FP_W-1:0] dp_x_im_s15;

  vl_fp_mul u_mul_scale (
      .clk (clk),
      .fp_a(dp_scale_a_s2),
      .fp_b(dp_scale_b_s2),
      .fp_y(dp_scale_s8)
  );

  always @(posedge clk) begin
    dp_x_re_s9  <= dp_x_s8[0+:VL_FP_W];
    dp_x_im_s9  <= {dp_x_s8[DP_CPX_W-1] ^ dp_conj_s8, dp_x_s8[VL_FP_W+:DP_MAG_W]};
    dp_scale_s9 <= dp_use_scale_s8 ? dp_scale_s8 : DP_ONE;
  end

  vl_fp_mul u_mul_x_re (
      .clk (clk),
      .fp_a(dp_x_re_s9),
      .fp_b(dp_scale_s9),
      .fp_y(dp_x_re_s15)
  );

  vl_fp_mul u_mul_x_im (
      .clk (clk),
      .fp_a(dp_x_im_s9),
      .fp_b(dp_scale_s9),
      .fp_y(dp_x_im_s15)
  );

  // ---------------------------------------------------------------------------
  // Y operand
  // ---------------------------------------------------------------------------
  reg  [DP_Y_LEN*DP_CPX_W-1:0] dp_y_line;
  wire [          VL_FP_W-1:0] dp_y_re_s15;
  wire [          VL_FP_W-1:0] dp_y_im_s15;

  always @(posedge clk) begin
    dp_y_line <= {dp_y_line[(DP_Y_LEN-1)*DP_CPX_W-1:0], dp_y_s2};
  end

  assign {dp_y_im_s15, dp_y_re_s15} = dp_y_line[(DP_Y_LEN-1)*DP_CPX_W+:DP_CPX_W];

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  wire [VL_FP_W-1:0] dp_rr_s21;
  wire [VL_FP_W-1:0] dp_ii_s21;
  wire [VL_FP_W-1:0] dp_ri_s21;
  wire [VL_FP_W-1:0] dp_ir_s21;

  vl_fp_mul u_mul_rr (
      .clk (clk),
      .fp_a(dp_x_re_s15),
      .fp_b(dp_y_re_s15),
      .fp_y(dp_rr_s21)
  );

  vl_fp_mul u_mul_ii (
      .clk (clk),
      .fp_a(dp_x_im_s15),
      .fp_b(dp_y_im_s15),
      .fp_y(dp_ii_s21)
  );

  vl_fp_mul u_mul_ri (
      .clk (clk),
      .fp_a(dp_x_re_s15),
      .fp_b(dp_y_im_s15),
      .fp_y(dp_ri_s21)
  );

  vl_fp_mul u_mul_ir (
      .clk (clk),
      .fp_a(dp_x_im_s15),
      .fp_b(dp_y_re_s15),
      .fp_y(dp_ir_s21)
  );

  // ---------------------------------------------------------------------------
  // Complex product
  // ---------------------------------------------------------------------------
  wire [VL_FP_W-1:0] dp_prod_re_s27;
  wire [VL_FP_W-1:0] dp_prod_im_s27;

  vl_fp_add u_add_prod_re (
      .clk   (clk),
      .fp_a  (dp_rr_s21),
      .fp_b  (dp_ii_s21),
      .fp_sub(1'b1),
      .fp_y  (dp_prod_re_s27)
  );

  vl_fp_add u_add_prod_im (
      .clk   (clk),
      .fp_a  (dp_ri_s21),
      .fp_b  (dp_ir_s21),
      .fp_sub(1'b0),
      .fp_y  (dp_prod_im_s27)
  );

  // ---------------------------------------------------------------------------
  // Accumulate onto the base
  // ---------------------------------------------------------------------------
  reg [DP_CPX_W-1:0] dp_base_s27;
  reg                dp_sub_s27;

  always @(posedge clk) begin
    dp_base_s27 <= solve_base_s26;
    dp_sub_s27  <= solve_sub_s26;
  end

  vl_fp_add u_add_acc_re (
      .clk   (clk),
      .fp_a  (dp_base_s27[0+:VL_FP_W]),
      .fp_b  (dp_prod_re_s27),
      .fp_sub(dp_sub_s27),
      .fp_y  (solve_result_s33[0+:VL_FP_W])
  );

  vl_fp_add u_add_acc_im (
      .clk   (clk),
      .fp_a  (dp_base_s27[VL_FP_W+:VL_FP_W]),
      .fp_b  (dp_prod_im_s27),
      .fp_sub(dp_sub_s27),
      .fp_y  (solve_result_s33[VL_FP_W+:VL_FP_W])
  );

endmodule
