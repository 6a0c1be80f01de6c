// ============================================================================
// vl_nwt_solve.v : equilibrated and regularized LDL^H solve
// ============================================================================
module vl_nwt_solve #(
    parameter integer NUM_COLS = 28
) (
    input wire clk,
    input wire rst_n,

    // control
    input  wire        solve_start,
    input  wire [31:0] solve_lambda,
    output reg         solve_busy,
    output reg         solve_done,
    output reg         solve_fail,

    // exact Gram matrix, packed upper triangle, data one cycle later
    output wire        solve_r_rd_en,
    output wire [10:0] solve_r_rd_addr,
    input  wire [95:0] solve_r_rd_data,

    // exact gradient, data one cycle later
    output wire        solve_g_rd_en,
    output wire [ 5:0] solve_g_rd_addr,
    input  wire [95:0] solve_g_rd_data,

    // solved step
    output reg        solve_step_wr_en,
    output reg [ 5:0] solve_step_wr_index,
    output reg [31:0] solve_step_re,
    output reg [31:0] solve_step_im
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Stages, counted from the issue register
  // ---------------------------------------------------------------------------
  // Every RAM and Gram output is registered once more before it enters an
  // operator, so the datapath takes its operands at stage 2. The result
  // reaches write-back at stage 33 and a base read is issued at stage 25.
  localparam integer SOLVE_WB_STAGE = 3 + 3 * VL_FP_MUL_LAT + 2 * VL_FP_ADD_LAT;  // 33
  localparam integer SOLVE_BASE_STAGE = SOLVE_WB_STAGE - VL_FP_ADD_LAT - 2;  // 25
  localparam integer SOLVE_RECIP_STAGE = 2 + VL_FP_RECIP_LAT;  // 25
  localparam integer SOLVE_ROOT_STAGE = 2 + VL_FP_RSQRT_LAT;  // 33

  // A pass that updates every accumulator entry must not read an entry
  // before the previous pass has written it back. A pass whose scalar is
  // an entry finished by the pass before waits for that write-back.
  localparam integer SOLVE_ACC_GAP = SOLVE_WB_STAGE - SOLVE_BASE_STAGE + 1;  // 9
  localparam integer SOLVE_CHAIN_GAP = SOLVE_WB_STAGE + 1;  // 34

  // ---------------------------------------------------------------------------
  // Sizes and constants
  // ---------------------------------------------------------------------------
  localparam integer SOLVE_TRI = NUM_COLS * (NUM_COLS + 1) / 2;
  localparam integer SOLVE_IDX_W = $clog2(NUM_COLS);
  localparam integer SOLVE_AW = $clog2(SOLVE_TRI);
  localparam integer SOLVE_PORT_IDX_W = 6;
  localparam integer SOLVE_CPX_W = 2 * VL_FP_W;
  localparam integer SOLVE_MAG_W = VL_FP_W - 1;
  localparam integer SOLVE_EXP_W = 8;
  localparam integer SOLVE_MANT_W = 23;
  localparam integer SOLVE_FLAG_W = 4;
  localparam integer SOLVE_MAIN_LEN = SOLVE_WB_STAGE;
  localparam integer SOLVE_SIDE_LEN = SOLVE_ROOT_STAGE;
  localparam integer SOLVE_INDEX_LEN = (SOLVE_WB_STAGE > SOLVE_ROOT_STAGE) ? SOLVE_WB_STAGE :
      SOLVE_ROOT_STAGE;

  localparam [VL_FP_W-1:0] SOLVE_FP_ZERO = {VL_FP_W{1'b0}};
  localparam [SOLVE_MAG_W-1:0] SOLVE_MAG_ZERO = {SOLVE_MAG_W{1'b0}};
  localparam [VL_FP_W-1:0] SOLVE_FP_ONE = 32'h3F80_0000;
  localparam [SOLVE_EXP_W-1:0] SOLVE_EXP_MAX = {SOLVE_EXP_W{1'b1}};
  localparam integer SOLVE_EXP_RE = SOLVE_MANT_W;
  localparam integer SOLVE_EXP_IM = VL_FP_W + SOLVE_MANT_W;

  // The diagonal floor is 2^-20 of the largest entry, and the smallest
  // pivot is a quarter of lambda. Both are exponent offsets.
  localparam [SOLVE_EXP_W-1:0] SOLVE_FLOOR_SHIFT = 20;
  localparam [SOLVE_EXP_W-1:0] SOLVE_PIVOT_SHIFT = 2;

  // Flag line fields
  localparam integer FL_COPY = 0;
  localparam integer FL_LAMBDA = 1;
  localparam integer FL_SUB = 2;
  localparam integer FL_FINAL = 3;

  // ---------------------------------------------------------------------------
  // Overflow test
  // ---------------------------------------------------------------------------
  function solve_is_max_exp;
    input [SOLVE_EXP_W-1:0] exponent;
    begin
      solve_is_max_exp = (exponent == SOLVE_EXP_MAX);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  wire                   solve_finish;
  wire                   solve_pipe_empty;
  reg                    solve_failed;

  wire                   solve_valid_s0;
  wire [SOLVE_IDX_W-1:0] solve_index_s0;
  wire [SOLVE_IDX_W-1:0] solve_vector_s0;
  wire [   SOLVE_AW-1:0] solve_addr_s0;
  wire                   solve_conj_s0;
  wire                   solve_sub_s0;
  wire                   solve_copy_s0;
  wire                   solve_lambda_s0;
  wire                   solve_fetch_s0;
  wire                   solve_final_s0;

  wire                   solve_x_mat;
  wire                   solve_x_int;
  wire                   solve_x_grad;
  wire                   solve_x_acc;
  wire                   solve_x_rhs;
  wire                   solve_x_sol;
  wire                   solve_y_sol;
  wire                   solve_y_aux;
  wire                   solve_y_scale;
  wire                   solve_x_scale;
  wire                   solve_y_pivot;
  wire                   solve_y_inverse;
  wire                   solve_y_one;
  wire                   solve_y_recip;
  wire                   solve_b_acc;
  wire                   solve_w_scale;
  wire                   solve_w_mat;
  wire                   solve_w_rhs;
  wire                   solve_w_aux;
  wire                   solve_w_acc;
  wire                   solve_side_root;
  wire                   solve_side_pivot;
  wire                   solve_side_out;

  vl_nwt_solve_seq #(
      .NUM_COLS (NUM_COLS),
      .INDEX_W  (SOLVE_IDX_W),
      .ADDR_W   (SOLVE_AW),
      .ACC_GAP  (SOLVE_ACC_GAP),
      .CHAIN_GAP(SOLVE_CHAIN_GAP)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .solve_start      (solve_start && !solve_busy),
      .solve_failed     (solve_failed),
      .solve_pipe_empty (solve_pipe_empty),
      .solve_finish     (solve_finish),
      .solve_valid_s0   (solve_valid_s0),
      .solve_index_s0   (solve_index_s0),
      .solve_vector_s0  (solve_vector_s0),
      .solve_addr_s0    (solve_addr_s0),
      .solve_conj_s0    (solve_conj_s0),
      .solve_sub_s0     (solve_sub_s0),
      .solve_copy_s0    (solve_copy_s0),
      .solve_lambda_s0  (solve_lambda_s0),
      .solve_fetch_s0   (solve_fetch_s0),
      .solve_final_s0   (solve_final_s0),
      .solve_x_mat      (solve_x_mat),
      .solve_x_int      (solve_x_int),
      .solve_x_grad     (solve_x_grad),
      .solve_x_acc      (solve_x_acc),
      .solve_x_rhs      (solve_x_rhs),
      .solve_x_sol      (solve_x_sol),
      .solve_y_sol      (solve_y_sol),
      .solve_y_aux      (solve_y_aux),
      .solve_y_scale    (solve_y_scale),
      .solve_x_scale    (solve_x_scale),
      .solve_y_pivot    (solve_y_pivot),
      .solve_y_inverse  (solve_y_inverse),
      .solve_y_one      (solve_y_one),
      .solve_y_recip    (solve_y_recip),
      .solve_b_acc      (solve_b_acc),
      .solve_w_scale    (solve_w_scale),
      .solve_w_mat      (solve_w_mat),
      .solve_w_rhs      (solve_w_rhs),
      .solve_w_aux      (solve_w_aux),
      .solve_w_acc      (solve_w_acc),
      .solve_side_root  (solve_side_root),
      .solve_side_pivot (solve_side_pivot),
      .solve_side_out   (solve_side_out)
  );

  // ---------------------------------------------------------------------------
  // Start, busy and done
  // ---------------------------------------------------------------------------
  reg [VL_FP_W-1:0] solve_lambda_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_busy        <= 1'b0;
      solve_done        <= 1'b0;
      solve_fail        <= 1'b0;
      solve_lambda_hold <= SOLVE_FP_ZERO;
    end else begin
      solve_done <= solve_finish;
      solve_fail <= solve_finish && solve_failed;
      if (solve_start && !solve_busy) begin
        solve_busy        <= 1'b1;
        solve_lambda_hold <= solve_lambda;
      end else if (solve_done) begin
        solve_busy <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage lines
  // ---------------------------------------------------------------------------
  wire                                   solve_main_s0;
  wire                                   solve_side_s0;
  reg  [             SOLVE_MAIN_LEN-1:0] solve_main_line;
  reg  [             SOLVE_SIDE_LEN-1:0] solve_side_line;
  reg  [SOLVE_INDEX_LEN*SOLVE_IDX_W-1:0] solve_index_line;
  reg  [    SOLVE_MAIN_LEN*SOLVE_AW-1:0] solve_addr_line;
  reg  [SOLVE_MAIN_LEN*SOLVE_FLAG_W-1:0] solve_flag_line;

  wire [               SOLVE_FLAG_W-1:0] solve_flags_s0;

  assign solve_side_s0 = solve_valid_s0 & (solve_side_root | solve_side_pivot | solve_side_out);
  assign solve_main_s0 = solve_valid_s0 & !solve_side_s0;
  assign solve_flags_s0 = {
    solve_final_s0, solve_sub_s0, solve_lambda_s0, solve_copy_s0
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_main_line <= {SOLVE_MAIN_LEN{1'b0}};
      solve_side_line <= {SOLVE_SIDE_LEN{1'b0}};
    end else begin
      solve_main_line <= {solve_main_line[SOLVE_MAIN_LEN-2:0], solve_main_s0};
      solve_side_line <= {solve_side_line[SOLVE_SIDE_LEN-2:0], solve_side_s0};
    end
  end

  always @(posedge clk) begin
    solve_index_line <= {solve_index_line[(SOLVE_INDEX_LEN-1)*SOLVE_IDX_W-1:0], solve_index_s0};
    solve_addr_line  <= {solve_addr_line[(SOLVE_MAIN_LEN-1)*SOLVE_AW-1:0], solve_addr_s0};
    solve_flag_line  <= {solve_flag_line[(SOLVE_MAIN_LEN-1)*SOLVE_FLAG_W-1:0], solve_flags_s0};
  end

  assign solve_pipe_empty = !solve_valid_s0 && !(|solve_main_line) && !(|solve_side_line);

  // Stage taps
  wire solve_main_s25 = solve_main_line[SOLVE_BASE_STAGE-1];
  wire solve_main_s33 = solve_main_line[SOLVE_WB_STAGE-1];
  wire solve_side_s1 = solve_side_line[0];
  wire solve_side_s2 = solve_side_line[1];
  wire solve_recip_valid_s25 = solve_side_line[SOLVE_RECIP_STAGE-1];
  wire solve_root_valid_s33 = solve_side_line[SOLVE_ROOT_STAGE-1];
  wire [SOLVE_IDX_W-1:0] solve_index_s1 = solve_index_line[0+:SOLVE_IDX_W];
  wire [SOLVE_IDX_W-1:0] solve_index_s25 =
      solve_index_line[(SOLVE_BASE_STAGE-1)*SOLVE_IDX_W+:SOLVE_IDX_W];
  wire [SOLVE_IDX_W-1:0] solve_index_s33 =
      solve_index_line[(SOLVE_WB_STAGE-1)*SOLVE_IDX_W+:SOLVE_IDX_W];
  wire [SOLVE_IDX_W-1:0] solve_root_index_s33 =
      solve_index_line[(SOLVE_ROOT_STAGE-1)*SOLVE_IDX_W+:SOLVE_IDX_W];
  wire [SOLVE_AW-1:0] solve_addr_s33 = solve_addr_line[(SOLVE_WB_STAGE-1)*SOLVE_AW+:SOLVE_AW];
  wire [SOLVE_FLAG_W-1:0] solve_flags_s1 = solve_flag_line[0+:SOLVE_FLAG_W];
  wire [SOLVE_FLAG_W-1:0] solve_flags_s26 =
      solve_flag_line[SOLVE_BASE_STAGE*SOLVE_FLAG_W+:SOLVE_FLAG_W];
  wire [SOLVE_FLAG_W-1:0] solve_flags_s33 =
      solve_flag_line[(SOLVE_WB_STAGE-1)*SOLVE_FLAG_W+:SOLVE_FLAG_W];

  // The conjugate travels only to stage 1
  reg solve_conj_s1;
  reg solve_fetch_s1;

  always @(posedge clk) begin
    solve_conj_s1 <= solve_conj_s0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_fetch_s1 <= 1'b0;
    end else begin
      solve_fetch_s1 <= solve_fetch_s0;
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back decode
  // ---------------------------------------------------------------------------
  wire [SOLVE_CPX_W-1:0] solve_result_s33;
  wire solve_final_s33 = solve_flags_s33[FL_FINAL];
  wire solve_wr_mat = solve_main_s33 & solve_w_mat;
  wire solve_wr_acc = solve_main_s33 & solve_w_acc;
  wire solve_wr_rhs = solve_main_s33 & solve_w_rhs;
  wire solve_wr_sol = solve_main_s33 & solve_final_s33;
  wire solve_wr_aux = solve_main_s33 & solve_w_aux;

  // ---------------------------------------------------------------------------
  // Matrix RAM, S then the factor U = L^H, packed upper triangle
  // ---------------------------------------------------------------------------
  wire [SOLVE_CPX_W-1:0] solve_mat_rdata_s1;

  vl_ram_sp #(
      .DEPTH (SOLVE_TRI),
      .WIDTH (SOLVE_CPX_W),
      .ADDR_W(SOLVE_AW)
  ) u_mat (
      .clk  (clk),
      .en   ((solve_main_s0 & solve_x_mat) | solve_wr_mat),
      .we   (solve_wr_mat),
      .addr (solve_wr_mat ? solve_addr_s33 : solve_addr_s0),
      .wdata(solve_result_s33),
      .rdata(solve_mat_rdata_s1)
  );

  // ---------------------------------------------------------------------------
  // Vector RAMs
  // ---------------------------------------------------------------------------
  // The sol RAM holds w and then z. The aux RAM holds the column products y
  // while factoring.
  wire [SOLVE_CPX_W-1:0] solve_acc_rdata;
  wire [SOLVE_CPX_W-1:0] solve_rhs_rdata;
  wire [SOLVE_CPX_W-1:0] solve_sol_rdata;
  wire [SOLVE_CPX_W-1:0] solve_aux_rdata;
  wire [    VL_FP_W-1:0] solve_scale_rdata_s1;
  wire [SOLVE_CPX_W-1:0] solve_pivot_rdata_s1;

  wire                   solve_scale_wr;
  wire [SOLVE_IDX_W-1:0] solve_scale_wr_index;
  wire [    VL_FP_W-1:0] solve_scale_wr_data;
  reg  [    VL_FP_W-1:0] solve_piv_d;
  reg  [SOLVE_IDX_W-1:0] solve_piv_index;
  wire [    VL_FP_W-1:0] solve_recip_s25;

  vl_ram_1r1w #(
      .DEPTH (NUM_COLS),
      .WIDTH (SOLVE_CPX_W),
      .ADDR_W(SOLVE_IDX_W)
  ) u_acc (
      .clk(clk),
      .wr_en(solve_wr_acc),
      .wr_addr(solve_index_s33),
      .wr_data(solve_result_s33),
      .rd_en  ((solve_valid_s0 & (solve_x_acc | solve_side_pivot | solve_side_out)) |
               (solve_main_s25 & solve_b_acc)),
      .rd_addr(solve_b_acc ? solve_index_s25 : solve_vector_s0),
      .rd_data(solve_acc_rdata)
  );

  vl_ram_1r1w #(
      .DEPTH (NUM_COLS),
      .WIDTH (SOLVE_CPX_W),
      .ADDR_W(SOLVE_IDX_W)
  ) u_rhs (
      .clk    (clk),
      .wr_en  (solve_wr_rhs),
      .wr_addr(solve_index_s33),
      .wr_data(solve_result_s33),
      .rd_en  (solve_main_s0 & solve_x_rhs),
      .rd_addr(solve_vector_s0),
      .rd_data(solve_rhs_rdata)
  );

  vl_ram_1r1w #(
      .DEPTH (NUM_COLS),
      .WIDTH (SOLVE_CPX_W),
      .ADDR_W(SOLVE_IDX_W)
  ) u_sol (
      .clk    (clk),
      .wr_en  (solve_wr_sol),
      .wr_addr(solve_index_s33),
      .wr_data(solve_result_s33),
      .rd_en  (solve_main_s0 & (solve_x_sol | solve_y_sol)),
      .rd_addr(solve_vector_s0),
      .rd_data(solve_sol_rdata)
  );

  vl_ram_1r1w #(
      .DEPTH (NUM_COLS),
      .WIDTH (SOLVE_CPX_W),
      .ADDR_W(SOLVE_IDX_W)
  ) u_aux (
      .clk    (clk),
      .wr_en  (solve_wr_aux),
      .wr_addr(solve_index_s33),
      .wr_data(solve_result_s33),
      .rd_en  (solve_main_s0 & solve_y_aux),
      .rd_addr(solve_vector_s0),
      .rd_data(solve_aux_rdata)
  );

  vl_ram_1r1w #(
      .DEPTH (NUM_COLS),
      .WIDTH (VL_FP_W),
      .ADDR_W(SOLVE_IDX_W)
  ) u_scale (
      .clk(clk),
      .wr_en(solve_scale_wr),
      .wr_addr(solve_scale_wr_index),
      .wr_data(solve_scale_wr_data),
      .rd_en((solve_valid_s0 & (solve_y_scale | solve_x_scale | solve_side_root)) | solve_fetch_s0),
      .rd_addr(solve_index_s0),
      .rd_data(solve_scale_rdata_s1)
  );

  vl_ram_1r1w #(
      .DEPTH (NUM_COLS),
      .WIDTH (SOLVE_CPX_W),
      .ADDR_W(SOLVE_IDX_W)
  ) u_pivot (
      .clk    (clk),
      .wr_en  (solve_recip_valid_s25 & solve_side_pivot),
      .wr_addr(solve_piv_index),
      .wr_data({solve_recip_s25, solve_piv_d}),
      .rd_en  (solve_main_s0 & (solve_y_pivot | solve_y_inverse)),
      .rd_addr(solve_index_s0),
      .rd_data(solve_pivot_rdata_s1)
  );

  // ---------------------------------------------------------------------------
  // Gram and gradient reads
  // ---------------------------------------------------------------------------
  assign solve_r_rd_en   = solve_main_s0 & solve_x_int & !solve_x_grad;
  assign solve_r_rd_addr = {{(VL_NWT_TRI_AW - SOLVE_AW) {1'b0}}, solve_addr_s0};
  assign solve_g_rd_en   = solve_main_s0 & solve_x_grad;
  assign solve_g_rd_addr = {{(SOLVE_PORT_IDX_W - SOLVE_IDX_W) {1'b0}}, solve_index_s0};

  // ---------------------------------------------------------------------------
  // Operand select, stage 1
  // ---------------------------------------------------------------------------
  reg [SOLVE_CPX_W-1:0] solve_x_s1;
  reg [SOLVE_CPX_W-1:0] solve_y_s1;
  reg [    VL_FP_W-1:0] solve_row_scale;
  reg [    VL_FP_W-1:0] solve_recip_hold;

  always @* begin
    solve_x_s1 = {SOLVE_CPX_W{1'b0}};
    if (solve_x_mat) solve_x_s1 = solve_mat_rdata_s1;
    if (solve_x_acc) solve_x_s1 = solve_acc_rdata;
    if (solve_x_rhs) solve_x_s1 = solve_rhs_rdata;
    if (solve_x_sol) solve_x_s1 = solve_sol_rdata;
  end

  always @* begin
    solve_y_s1 = {SOLVE_CPX_W{1'b0}};
    if (solve_y_sol) solve_y_s1 = solve_sol_rdata;
    if (solve_y_aux) solve_y_s1 = solve_aux_rdata;
    if (solve_y_scale) solve_y_s1 = {SOLVE_FP_ZERO, solve_scale_rdata_s1};
    if (solve_y_pivot) solve_y_s1 = {SOLVE_FP_ZERO, solve_pivot_rdata_s1[0+:VL_FP_W]};
    if (solve_y_inverse) solve_y_s1 = {SOLVE_FP_ZERO, solve_pivot_rdata_s1[VL_FP_W+:VL_FP_W]};
    if (solve_y_recip) solve_y_s1 = {SOLVE_FP_ZERO, solve_recip_hold};
    if (solve_y_one || solve_flags_s1[FL_COPY]) solve_y_s1 = {SOLVE_FP_ZERO, SOLVE_FP_ONE};
  end

  // Row scale D[p] of S
  always @(posedge clk) begin
    if (solve_fetch_s1) begin
      solve_row_scale <= solve_scale_rdata_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Base select, stage 26
  // ---------------------------------------------------------------------------
  reg [SOLVE_CPX_W-1:0] solve_base_s26;

  always @* begin
    solve_base_s26 = {SOLVE_CPX_W{1'b0}};
    if (solve_b_acc) solve_base_s26 = solve_acc_rdata;
    if (solve_flags_s26[FL_LAMBDA]) solve_base_s26 = {SOLVE_FP_ZERO, solve_lambda_hold};
    if (solve_flags_s26[FL_COPY]) solve_base_s26 = {SOLVE_CPX_W{1'b0}};
  end

  // ---------------------------------------------------------------------------
  // Multiply-accumulate datapath
  // ---------------------------------------------------------------------------
  vl_nwt_solve_dp u_dp (
      .clk             (clk),
      .solve_int_s1    (solve_x_grad ? solve_g_rd_data : solve_r_rd_data),
      .solve_fp_s1     (solve_x_s1),
      .solve_use_int_s1(solve_x_int),
      .solve_conj_s1   (solve_conj_s1),
      .solve_scale_s1  (solve_x_scale),
      .solve_scale_a_s1(solve_scale_rdata_s1),
      .solve_scale_b_s1(solve_row_scale),
      .solve_y_s1      (solve_y_s1),
      .solve_base_s26  (solve_base_s26),
      .solve_sub_s26   (solve_flags_s26[FL_SUB]),
      .solve_result_s33(solve_result_s33)
  );

  // ---------------------------------------------------------------------------
  // Largest diagonal entry and its floor
  // ---------------------------------------------------------------------------
  reg [SOLVE_MAG_W-1:0] solve_diag_max;
  reg [SOLVE_MAG_W-1:0] solve_floor;
  wire [SOLVE_EXP_W-1:0] solve_max_exp = solve_diag_max[SOLVE_EXP_RE+:SOLVE_EXP_W];
  wire solve_scan_wr = solve_main_s33 & solve_w_scale;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_diag_max <= SOLVE_MAG_ZERO;
      solve_floor    <= SOLVE_MAG_ZERO;
    end else begin
      if (solve_start && !solve_busy) begin
        solve_diag_max <= SOLVE_MAG_ZERO;
      end else if (solve_scan_wr && !solve_result_s33[SOLVE_MAG_W] &&
                   (solve_result_s33[0+:SOLVE_MAG_W] > solve_diag_max)) begin
        solve_diag_max <= solve_result_s33[0+:SOLVE_MAG_W];
      end
      if (solve_max_exp > SOLVE_FLOOR_SHIFT) begin
        solve_floor <= {solve_max_exp - SOLVE_FLOOR_SHIFT, solve_diag_max[0+:SOLVE_MANT_W]};
      end else begin
        solve_floor <= SOLVE_MAG_ZERO;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Equilibration scale, D = rsqrt(diagonal) above the floor
  // ---------------------------------------------------------------------------
  reg  [         VL_FP_W-1:0] solve_root_in_s2;
  reg                         solve_root_mask_s3;
  reg  [SOLVE_ROOT_STAGE-4:0] solve_root_mask_line;
  wire [         VL_FP_W-1:0] solve_root_s33;
  wire                        solve_root_mask_s33 = solve_root_mask_line[SOLVE_ROOT_STAGE-4];
  wire                        solve_root_wr = solve_root_valid_s33 & solve_side_root;

  // A negative diagonal entry is below the floor as well
  always @(posedge clk) begin
    solve_root_in_s2 <= solve_scale_rdata_s1;
    solve_root_mask_s3   <= solve_root_in_s2[SOLVE_MAG_W] ||
        (solve_root_in_s2[0+:SOLVE_MAG_W] < solve_floor);
    solve_root_mask_line <= {solve_root_mask_line[SOLVE_ROOT_STAGE-5:0], solve_root_mask_s3};
  end

  vl_fp_rsqrt u_rsqrt (
      .clk (clk),
      .fp_a(solve_root_in_s2),
      .fp_y(solve_root_s33)
  );

  assign solve_scale_wr = solve_scan_wr | solve_root_wr;
  assign solve_scale_wr_index = solve_root_wr ? solve_root_index_s33 : solve_index_s33;
  assign solve_scale_wr_data = !solve_root_wr ? solve_result_s33[0+:VL_FP_W] :
                               solve_root_mask_s33 ? SOLVE_FP_ZERO : solve_root_s33;

  // ---------------------------------------------------------------------------
  // Pivot and its reciprocal
  // ---------------------------------------------------------------------------
  reg  [    VL_FP_W-1:0] solve_piv_s2;
  wire [SOLVE_EXP_W-1:0] solve_lambda_exp = solve_lambda_hold[SOLVE_EXP_RE+:SOLVE_EXP_W];
  reg  [SOLVE_MAG_W-1:0] solve_piv_min;
  wire                   solve_piv_low_s2;

  always @(posedge clk) begin
    solve_piv_s2 <= solve_acc_rdata[0+:VL_FP_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_piv_min    <= SOLVE_MAG_ZERO;
      solve_piv_d      <= SOLVE_FP_ZERO;
      solve_piv_index  <= {SOLVE_IDX_W{1'b0}};
      solve_recip_hold <= SOLVE_FP_ZERO;
    end else begin
      if (solve_lambda_exp > SOLVE_PIVOT_SHIFT) begin
        solve_piv_min <= {solve_lambda_exp - SOLVE_PIVOT_SHIFT, solve_lambda_hold[0+:SOLVE_MANT_W]};
      end else begin
        solve_piv_min <= SOLVE_MAG_ZERO;
      end
      if (solve_side_s1 && solve_side_pivot) begin
        solve_piv_index <= solve_index_s1;
      end
      if (solve_side_s2 && solve_side_pivot) begin
        solve_piv_d <= solve_piv_s2;
      end
      if (solve_recip_valid_s25 && solve_side_pivot) begin
        solve_recip_hold <= solve_recip_s25;
      end
    end
  end

  assign solve_piv_low_s2 = solve_piv_s2[SOLVE_MAG_W] ||
      (solve_piv_s2[0+:SOLVE_MAG_W] < solve_piv_min);

  vl_fp_recip u_recip (
      .clk (clk),
      .fp_a(solve_piv_s2),
      .fp_y(solve_recip_s25)
  );

  // ---------------------------------------------------------------------------
  // Failure
  // ---------------------------------------------------------------------------
  wire solve_bad_result = solve_main_s33 & (solve_is_max_exp(
      solve_result_s33[SOLVE_EXP_RE+:SOLVE_EXP_W]
  ) | solve_is_max_exp(
      solve_result_s33[SOLVE_EXP_IM+:SOLVE_EXP_W]
  ));
  wire solve_bad_root = solve_root_wr & !solve_root_mask_s33 & solve_is_max_exp(
      solve_root_s33[SOLVE_EXP_RE+:SOLVE_EXP_W]
  );
  wire solve_bad_pivot = solve_side_s2 & solve_side_pivot & (solve_piv_low_s2 | solve_is_max_exp(
      solve_piv_s2[SOLVE_EXP_RE+:SOLVE_EXP_W]
  ));
  wire solve_bad_recip = solve_recip_valid_s25 & solve_side_pivot & solve_is_max_exp(
      solve_recip_s25[SOLVE_EXP_RE+:SOLVE_EXP_W]
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_failed <= 1'b0;
    end else if (solve_start && !solve_busy) begin
      solve_failed <= 1'b0;
    end else if (solve_bad_result | solve_bad_root | solve_bad_pivot | solve_bad_recip) begin
      solve_failed <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Step output
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_step_wr_en    <= 1'b0;
      solve_step_wr_index <= {SOLVE_PORT_IDX_W{1'b0}};
      solve_step_re       <= SOLVE_FP_ZERO;
      solve_step_im       <= SOLVE_FP_ZERO;
    end else begin
      solve_step_wr_en <= solve_side_s1 & solve_side_out;
      if (solve_side_s1 & solve_side_out) begin
        solve_step_wr_index <= {{(SOLVE_PORT_IDX_W - SOLVE_IDX_W) {1'b0}}, solve_index_s1};
        solve_step_re       <= solve_acc_rdata[0+:VL_FP_W];
        solve_step_im       <= solve_acc_rdata[VL_FP_W+:VL_FP_W];
      end
    end
  end

endmodule
