// ============================================================================
// vl_nwt.v : Newton engine, Gram build and candidate update
// ============================================================================
module vl_nwt #(
    parameter integer DPD_ORDER  = 7,
    parameter integer DPD_MEMORY = 4,
    parameter integer CAP_DEPTH  = 4096
) (
    input wire clk,
    input wire rst_n,

    // sequencing
    input  wire        seq_nwt_start,
    input  wire        seq_nwt_reuse,
    input  wire        seq_nwt_bank,
    input  wire        seq_coef_committed,
    input  wire [ 3:0] seq_step_halvings,
    input  wire [23:0] reg_adp_lambda,
    input  wire [15:0] reg_adp_mu,
    output reg         nwt_busy,
    output reg         nwt_done,
    output reg         nwt_fail,

    // capture read port
    input  wire [31:0] cap_ginv,
    output wire        nwt_cap_rd_en,
    output wire [13:0] nwt_cap_rd_addr,
    input  wire [31:0] cap_u_rd_data,
    input  wire [31:0] cap_y_rd_data,

    // coefficient read of the committed set and candidate write
    output wire [ 6:0] nwt_coef_rd_index,
    input  wire [31:0] act_nwt_rd_data,
    output reg         nwt_coef_wr_en,
    output reg         nwt_coef_wr_bank,
    output reg  [ 6:0] nwt_coef_wr_index,
    output reg  [31:0] nwt_coef_wr_data,

    // step window read, data one cycle later
    input  wire [ 5:0] reg_step_rd_index,
    input  wire        reg_step_rd_imag,
    output reg  [31:0] nwt_step_rd_data
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes and formats
  // ---------------------------------------------------------------------------
  localparam integer NWT_IQ_W = 2 * VL_SAMPLE_W;
  localparam integer NWT_COLS = DPD_ORDER * DPD_MEMORY;
  localparam integer NWT_TRI = NWT_COLS * (NWT_COLS + 1) / 2;
  localparam integer NWT_COL_AW = $clog2(VL_NWT_COLS_MAX);
  localparam integer NWT_ENTRY_W = 2 * VL_GRAM_W;
  localparam integer NWT_STEP_W = 2 * VL_FP_W;
  localparam integer NWT_ORDER_W = $clog2(VL_MAX_ORDER);
  localparam integer NWT_MEM_W = $clog2(VL_COEF_STRIDE);
  localparam integer NWT_INT_W = 48;  // integer input of the converter
  localparam integer NWT_HALVINGS_W = 4;
  localparam integer NWT_LOG2_W = 32;  // integer exponent in nwt_fp_of
  localparam integer NWT_TRI_RAM_AW = $clog2(NWT_TRI);
  localparam integer NWT_COL_RAM_AW = $clog2(NWT_COLS);

  // ---------------------------------------------------------------------------
  // Binary32 fields and register scalings
  // ---------------------------------------------------------------------------
  localparam integer NWT_FP_SIG_W = 24;
  localparam integer NWT_FP_EXP_W = 8;
  localparam integer NWT_BASE_W = NWT_FP_EXP_W + 2;  // biased exponent of bit 0, signed
  localparam integer NWT_FP_BIAS = 127;
  localparam integer NWT_MU_FRAC = 15;  // ADP_CFG.MU is Q1.15
  localparam integer NWT_LAMBDA_FRAC = 24;  // ADP_LAMBDA is Q0.24
  localparam integer NWT_LAMBDA_MIN_LOG2 = 9;

  localparam [NWT_FP_SIG_W-1:0] NWT_LAMBDA_FLOOR = 1 << (NWT_LAMBDA_FRAC - NWT_LAMBDA_MIN_LOG2);
  localparam integer NWT_FIRST_BASE_INT = NWT_FP_BIAS + VL_COEF_F1 - NWT_MU_FRAC;
  localparam integer NWT_REST_BASE_INT = NWT_FP_BIAS + VL_COEF_FK - NWT_MU_FRAC;
  localparam integer NWT_LAMBDA_BASE_INT = NWT_FP_BIAS - NWT_LAMBDA_FRAC;
  localparam signed [NWT_BASE_W-1:0] NWT_FIRST_BASE = NWT_FIRST_BASE_INT[NWT_BASE_W-1:0];
  localparam signed [NWT_BASE_W-1:0] NWT_REST_BASE = NWT_REST_BASE_INT[NWT_BASE_W-1:0];
  localparam signed [NWT_BASE_W-1:0] NWT_LAMBDA_BASE = NWT_LAMBDA_BASE_INT[NWT_BASE_W-1:0];

  // ---------------------------------------------------------------------------
  // Candidate stages, counted in cycles from the coefficient read
  // ---------------------------------------------------------------------------
  localparam integer NWT_OPER_STAGE = 2;
  localparam integer NWT_PROD_STAGE = NWT_OPER_STAGE + VL_FP_MUL_LAT;  // 8
  localparam integer NWT_CVT_STAGE = NWT_OPER_STAGE + VL_FP_CVT_LAT;  // 5
  localparam integer NWT_SUM_STAGE = NWT_PROD_STAGE + VL_FP_ADD_LAT;  // 14
  localparam integer NWT_INT_STAGE = NWT_SUM_STAGE + VL_FP_INT_LAT;  // 17
  localparam integer NWT_CVT_PAD = NWT_PROD_STAGE - NWT_CVT_STAGE;
  localparam integer NWT_CAND_LEN = NWT_INT_STAGE;

  localparam integer NWT_CAND_VALID = 0;
  localparam integer NWT_CAND_LAST = 1;
  localparam integer NWT_CAND_FIRST_ORDER = 2;
  localparam integer NWT_CAND_INDEX = 3;
  localparam integer NWT_CAND_W = NWT_CAND_INDEX + VL_COEF_AW;

  localparam integer NWT_LAST_ORDER_INT = DPD_ORDER - 1;
  localparam integer NWT_LAST_MEM_INT = DPD_MEMORY - 1;

  localparam [NWT_ORDER_W-1:0] NWT_LAST_ORDER = NWT_LAST_ORDER_INT[NWT_ORDER_W-1:0];
  localparam [NWT_MEM_W-1:0] NWT_LAST_MEM = NWT_LAST_MEM_INT[NWT_MEM_W-1:0];

  // ---------------------------------------------------------------------------
  // Engine states
  // ---------------------------------------------------------------------------
  localparam integer NWT_STATE_W = 2;

  localparam [NWT_STATE_W-1:0] NWT_IDLE = 2'd0;
  localparam [NWT_STATE_W-1:0] NWT_GRAM = 2'd1;
  localparam [NWT_STATE_W-1:0] NWT_SOLVE = 2'd2;
  localparam [NWT_STATE_W-1:0] NWT_CAND = 2'd3;

  // ---------------------------------------------------------------------------
  // Exact binary32 of a 24-bit integer times a power of two
  // ---------------------------------------------------------------------------
  // The second argument is the biased exponent that bit 0 of the value
  // would carry, so the exponent is one add.
  function [VL_FP_W-1:0] nwt_fp_of;
    input [NWT_FP_SIG_W-1:0] value;
    input signed [NWT_BASE_W-1:0] bit0_exponent;
    integer                               bit_index;
    integer                               msb;
    reg     [           NWT_FP_EXP_W-1:0] exponent;
    reg     [NWT_LOG2_W-NWT_FP_EXP_W-1:0] exponent_high_unused;
    reg     [           NWT_FP_SIG_W-2:0] fraction;
    reg                                   hidden_unused;
    begin
      msb = 0;
      for (bit_index = 0; bit_index < NWT_FP_SIG_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          msb = bit_index;
        end
      end
      {hidden_unused, fraction} = value << (NWT_FP_SIG_W - 1 - msb);
      {exponent_high_unused, exponent} =
          $signed({{(NWT_LOG2_W - NWT_BASE_W) {bit0_exponent[NWT_BASE_W-1]}}, bit0_exponent}) + msb;
      if (value == {NWT_FP_SIG_W{1'b0}}) begin
        nwt_fp_of = {VL_FP_W{1'b0}};
      end else begin
        nwt_fp_of = {1'b0, exponent, fraction};
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Step control
  // ---------------------------------------------------------------------------
  reg         [ NWT_STATE_W-1:0] nwt_state;
  reg                            nwt_solve_start;
  reg         [     VL_FP_W-1:0] nwt_lambda;
  reg         [     VL_FP_W-1:0] nwt_scale_first;
  reg         [     VL_FP_W-1:0] nwt_scale_rest;

  wire                           nwt_start;
  wire                           nwt_gram_done;
  wire                           nwt_solve_done;
  wire                           nwt_solve_fail;
  reg                            nwt_cand_done_s18;
  wire        [NWT_FP_SIG_W-1:0] nwt_lambda_floored;
  wire        [NWT_FP_SIG_W-1:0] nwt_mu_value;
  wire signed [  NWT_BASE_W-1:0] nwt_halvings;

  assign nwt_start = seq_nwt_start && !nwt_busy;
  assign nwt_lambda_floored = (reg_adp_lambda < NWT_LAMBDA_FLOOR) ? NWT_LAMBDA_FLOOR : reg_adp_lambda;
  assign nwt_mu_value = {{(NWT_FP_SIG_W - VL_COEF_W) {1'b0}}, reg_adp_mu};
  assign nwt_halvings = $signed({{(NWT_BASE_W - NWT_HALVINGS_W) {1'b0}}, seq_step_halvings});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nwt_state       <= NWT_IDLE;
      nwt_busy        <= 1'b0;
      nwt_done        <= 1'b0;
      nwt_fail        <= 1'b0;
      nwt_solve_start <= 1'b0;
    end else begin
      nwt_done        <= 1'b0;
      nwt_fail        <= 1'b0;
      nwt_solve_start <= 1'b0;
      if (nwt_done) begin
        nwt_busy <= 1'b0;
      end
      case (nwt_state)
        NWT_IDLE: begin
          if (nwt_start) begin
            nwt_state <= seq_nwt_reuse ? NWT_CAND : NWT_GRAM;
            nwt_busy  <= 1'b1;
          end
        end
        NWT_GRAM: begin
          if (nwt_gram_done) begin
            nwt_state       <= NWT_SOLVE;
            nwt_solve_start <= 1'b1;
          end
        end
        NWT_SOLVE: begin
          if (nwt_solve_done && nwt_solve_fail) begin
            nwt_state <= NWT_IDLE;
            nwt_done  <= 1'b1;
            nwt_fail  <= 1'b1;
          end else if (nwt_solve_done) begin
            nwt_state <= NWT_CAND;
          end
        end
        NWT_CAND: begin
          if (nwt_cand_done_s18) begin
            nwt_state <= NWT_IDLE;
            nwt_done  <= 1'b1;
          end
        end
      endcase
    end
  end

  // Lambda and the two step scalings are exact in binary32, so they are
  // formed directly and held for the whole step. The inputs are sampled at
  // the start and converted one cycle later, in time for stage 2 of a
  // candidate that starts at once from the kept step.
  reg                           nwt_scalar_load;
  reg        [NWT_FP_SIG_W-1:0] nwt_lambda_value;
  reg        [NWT_FP_SIG_W-1:0] nwt_mu_hold;
  reg signed [  NWT_BASE_W-1:0] nwt_first_base;
  reg signed [  NWT_BASE_W-1:0] nwt_rest_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nwt_scalar_load  <= 1'b0;
      nwt_lambda_value <= {NWT_FP_SIG_W{1'b0}};
      nwt_mu_hold      <= {NWT_FP_SIG_W{1'b0}};
      nwt_first_base   <= {NWT_BASE_W{1'b0}};
      nwt_rest_base    <= {NWT_BASE_W{1'b0}};
    end else begin
      nwt_scalar_load <= nwt_start;
      if (nwt_start) begin
        nwt_lambda_value <= nwt_lambda_floored;
        nwt_mu_hold      <= nwt_mu_value;
        nwt_first_base   <= NWT_FIRST_BASE - nwt_halvings;
        nwt_rest_base    <= NWT_REST_BASE - nwt_halvings;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nwt_lambda      <= {VL_FP_W{1'b0}};
      nwt_scale_first <= {VL_FP_W{1'b0}};
      nwt_scale_rest  <= {VL_FP_W{1'b0}};
    end else if (nwt_scalar_load) begin
      nwt_lambda      <= nwt_fp_of(nwt_lambda_value, NWT_LAMBDA_BASE);
      nwt_scale_first <= nwt_fp_of(nwt_mu_hold, nwt_first_base);
      nwt_scale_rest  <= nwt_fp_of(nwt_mu_hold, nwt_rest_base);
    end
  end

  // ---------------------------------------------------------------------------
  // Gram matrix and gradient
  // ---------------------------------------------------------------------------
  wire                     nwt_gram_wr_r_en;
  wire                     nwt_gram_wr_g_en;
  wire [VL_NWT_TRI_AW-1:0] nwt_gram_wr_addr;
  wire [  NWT_ENTRY_W-1:0] nwt_gram_wr_data;

  vl_nwt_gram #(
      .DPD_ORDER (DPD_ORDER),
      .DPD_MEMORY(DPD_MEMORY),
      .CAP_DEPTH (CAP_DEPTH)
  ) u_gram (
      .clk             (clk),
      .rst_n           (rst_n),
      .gram_start      (nwt_start & ~seq_nwt_reuse),
      .gram_ginv       (cap_ginv),
      .gram_done       (nwt_gram_done),
      .gram_cap_rd_en  (nwt_cap_rd_en),
      .gram_cap_rd_addr(nwt_cap_rd_addr),
      .cap_u_rd_data   (cap_u_rd_data),
      .cap_y_rd_data   (cap_y_rd_data),
      .gram_wr_r_en    (nwt_gram_wr_r_en),
      .gram_wr_g_en    (nwt_gram_wr_g_en),
      .gram_wr_addr    (nwt_gram_wr_addr),
      .gram_wr_data    (nwt_gram_wr_data)
  );

  // ---------------------------------------------------------------------------
  // Exact Gram and gradient memories
  // ---------------------------------------------------------------------------
  // The array writes them and the solver reads them, never in the same
  // cycle, so one port serves both.
  wire                     nwt_solve_r_rd_en;
  wire [VL_NWT_TRI_AW-1:0] nwt_solve_r_rd_addr;
  wire [  NWT_ENTRY_W-1:0] nwt_solve_r_rd_data;
  wire                     nwt_solve_g_rd_en;
  wire [   NWT_COL_AW-1:0] nwt_solve_g_rd_addr;
  wire [  NWT_ENTRY_W-1:0] nwt_solve_g_rd_data;
  wire [VL_NWT_TRI_AW-1:0] nwt_r_addr;
  wire [   NWT_COL_AW-1:0] nwt_g_addr;

  assign nwt_r_addr = nwt_gram_wr_r_en ? nwt_gram_wr_addr : nwt_solve_r_rd_addr;
  assign nwt_g_addr = nwt_gram_wr_g_en ? nwt_gram_wr_addr[NWT_COL_AW-1:0] : nwt_solve_g_rd_addr;

  vl_ram_sp #(
      .DEPTH (NWT_TRI),
      .WIDTH (NWT_ENTRY_W),
      .ADDR_W(NWT_TRI_RAM_AW)
  ) u_r_ram (
      .clk  (clk),
      .en   (nwt_gram_wr_r_en | nwt_solve_r_rd_en),
      .we   (nwt_gram_wr_r_en),
      .addr (nwt_r_addr[NWT_TRI_RAM_AW-1:0]),
      .wdata(nwt_gram_wr_data),
      .rdata(nwt_solve_r_rd_data)
  );

  vl_ram_sp #(
      .DEPTH (NWT_COLS),
      .WIDTH (NWT_ENTRY_W),
      .ADDR_W(NWT_COL_RAM_AW)
  ) u_g_ram (
      .clk  (clk),
      .en   (nwt_gram_wr_g_en | nwt_solve_g_rd_en),
      .we   (nwt_gram_wr_g_en),
      .addr (nwt_g_addr[NWT_COL_RAM_AW-1:0]),
      .wdata(nwt_gram_wr_data),
      .rdata(nwt_solve_g_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Solver
  // ---------------------------------------------------------------------------
  wire                  nwt_solve_busy_unused;
  wire                  nwt_solve_step_wr_en;
  wire [NWT_COL_AW-1:0] nwt_solve_step_wr_index;
  wire [   VL_FP_W-1:0] nwt_solve_step_re;
  wire [   VL_FP_W-1:0] nwt_solve_step_im;

  vl_nwt_solve #(
      .NUM_COLS(NWT_COLS)
  ) u_solve (
      .clk                (clk),
      .rst_n              (rst_n),
      .solve_start        (nwt_solve_start),
      .solve_lambda       (nwt_lambda),
      .solve_busy         (nwt_solve_busy_unused),
      .solve_done         (nwt_solve_done),
      .solve_fail         (nwt_solve_fail),
      .solve_r_rd_en      (nwt_solve_r_rd_en),
      .solve_r_rd_addr    (nwt_solve_r_rd_addr),
      .solve_r_rd_data    (nwt_solve_r_rd_data),
      .solve_g_rd_en      (nwt_solve_g_rd_en),
      .solve_g_rd_addr    (nwt_solve_g_rd_addr),
      .solve_g_rd_data    (nwt_solve_g_rd_data),
      .solve_step_wr_en   (nwt_solve_step_wr_en),
      .solve_step_wr_index(nwt_solve_step_wr_index),
      .solve_step_re      (nwt_solve_step_re),
      .solve_step_im      (nwt_solve_step_im)
  );

  // ---------------------------------------------------------------------------
  // Step memory, {imag, real} per column
  // ---------------------------------------------------------------------------
  // The candidate reads it during the step and the step window otherwise. A
  // start with seq_nwt_reuse skips the Gram build and the solve and writes
  // the candidate again from the step held here.
  reg                   nwt_cand_run;
  reg  [NWT_COL_AW-1:0] nwt_cand_col;
  reg                   nwt_step_imag;

  wire [NWT_COL_AW-1:0] nwt_step_rd_addr;
  wire [NWT_STEP_W-1:0] nwt_step_word_s1;

  assign nwt_step_rd_addr = nwt_busy ? nwt_cand_col : reg_step_rd_index;

  vl_ram_1r1w #(
      .DEPTH (NWT_COLS),
      .WIDTH (NWT_STEP_W),
      .ADDR_W(NWT_COL_RAM_AW)
  ) u_step_ram (
      .clk    (clk),
      .wr_en  (nwt_solve_step_wr_en),
      .wr_addr(nwt_solve_step_wr_index[NWT_COL_RAM_AW-1:0]),
      .wr_data({nwt_solve_step_im, nwt_solve_step_re}),
      .rd_en  (1'b1),
      .rd_addr(nwt_step_rd_addr[NWT_COL_RAM_AW-1:0]),
      .rd_data(nwt_step_word_s1)
  );

  // Memory addresses are cut to the memory depth. Column and entry numbers
  // never reach the depth, so the bits above are always zero.
  generate
    if (NWT_TRI_RAM_AW < VL_NWT_TRI_AW) begin : g_r_addr_high
      wire [VL_NWT_TRI_AW-NWT_TRI_RAM_AW-1:0] nwt_r_addr_high_unused;

      assign nwt_r_addr_high_unused = nwt_r_addr[VL_NWT_TRI_AW-1:NWT_TRI_RAM_AW];
    end
    if (NWT_COL_RAM_AW < NWT_COL_AW) begin : g_col_addr_high
      wire [NWT_COL_AW-NWT_COL_RAM_AW-1:0] nwt_g_addr_high_unused;
      wire [NWT_COL_AW-NWT_COL_RAM_AW-1:0] nwt_step_wr_high_unused;
      wire [NWT_COL_AW-NWT_COL_RAM_AW-1:0] nwt_step_rd_high_unused;

      assign nwt_g_addr_high_unused  = nwt_g_addr[NWT_COL_AW-1:NWT_COL_RAM_AW];
      assign nwt_step_wr_high_unused = nwt_solve_step_wr_index[NWT_COL_AW-1:NWT_COL_RAM_AW];
      assign nwt_step_rd_high_unused = nwt_step_rd_addr[NWT_COL_AW-1:NWT_COL_RAM_AW];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nwt_step_imag <= 1'b0;
    end else begin
      nwt_step_imag <= reg_step_rd_imag;
    end
  end

  always @(*) begin
    if (nwt_step_imag) begin
      nwt_step_rd_data = nwt_step_word_s1[NWT_STEP_W-1:VL_FP_W];
    end else begin
      nwt_step_rd_data = nwt_step_word_s1[VL_FP_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate read sequence, one column per cycle
  // ---------------------------------------------------------------------------
  reg  [NWT_ORDER_W-1:0] nwt_cand_order;
  reg  [  NWT_MEM_W-1:0] nwt_cand_mem;

  wire [ VL_COEF_AW-1:0] nwt_cand_index;
  wire                   nwt_cand_row_end;
  wire                   nwt_cand_last_s0;
  wire [ NWT_CAND_W-1:0] nwt_cand_ctl_s0;

  assign nwt_cand_row_end = (nwt_cand_mem == NWT_LAST_MEM);
  assign nwt_cand_last_s0 = nwt_cand_row_end && (nwt_cand_order == NWT_LAST_ORDER);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nwt_cand_run   <= 1'b0;
      nwt_cand_order <= {NWT_ORDER_W{1'b0}};
      nwt_cand_mem   <= {NWT_MEM_W{1'b0}};
      nwt_cand_col   <= {NWT_COL_AW{1'b0}};
    end else if (((nwt_state == NWT_SOLVE) && nwt_solve_done && !nwt_solve_fail) ||
                 (nwt_start && seq_nwt_reuse)) begin
      nwt_cand_run   <= 1'b1;
      nwt_cand_order <= {NWT_ORDER_W{1'b0}};
      nwt_cand_mem   <= {NWT_MEM_W{1'b0}};
      nwt_cand_col   <= {NWT_COL_AW{1'b0}};
    end else if (nwt_cand_run) begin
      nwt_cand_col <= nwt_cand_col + 1'b1;
      if (nwt_cand_row_end) begin
        nwt_cand_mem   <= {NWT_MEM_W{1'b0}};
        nwt_cand_order <= nwt_cand_order + 1'b1;
        if (nwt_cand_last_s0) begin
          nwt_cand_run <= 1'b0;
        end
      end else begin
        nwt_cand_mem <= nwt_cand_mem + 1'b1;
      end
    end
  end

  assign nwt_cand_index = {nwt_cand_order, nwt_cand_mem};
  assign nwt_coef_rd_index = nwt_cand_index;

  assign nwt_cand_ctl_s0[NWT_CAND_VALID] = nwt_cand_run;
  assign nwt_cand_ctl_s0[NWT_CAND_LAST] = nwt_cand_run && nwt_cand_last_s0;
  assign nwt_cand_ctl_s0[NWT_CAND_FIRST_ORDER] = (nwt_cand_order == {NWT_ORDER_W{1'b0}});
  assign nwt_cand_ctl_s0[NWT_CAND_W-1:NWT_CAND_INDEX] = nwt_cand_index;

  // ---------------------------------------------------------------------------
  // Candidate flag line, entry s-1 at stage s
  // ---------------------------------------------------------------------------
  reg  [NWT_CAND_LEN*NWT_CAND_W-1:0] nwt_cand_line;
  wire [             NWT_CAND_W-1:0] nwt_cand_ctl_s1;
  wire [             NWT_CAND_W-1:0] nwt_cand_ctl_s17;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nwt_cand_line <= {(NWT_CAND_LEN * NWT_CAND_W) {1'b0}};
    end else begin
      nwt_cand_line <= {nwt_cand_line[(NWT_CAND_LEN-1)*NWT_CAND_W-1:0], nwt_cand_ctl_s0};
    end
  end

  assign nwt_cand_ctl_s1  = nwt_cand_line[NWT_CAND_W-1:0];
  assign nwt_cand_ctl_s17 = nwt_cand_line[(NWT_INT_STAGE-1)*NWT_CAND_W+:NWT_CAND_W];

  // ---------------------------------------------------------------------------
  // a + mu_eff * delta * 2^F_k in binary32
  // ---------------------------------------------------------------------------
  reg  [              NWT_IQ_W-1:0] nwt_a_s2;
  reg  [            NWT_STEP_W-1:0] nwt_delta_s2;
  reg  [               VL_FP_W-1:0] nwt_scale_s2;
  reg  [NWT_CVT_PAD*NWT_STEP_W-1:0] nwt_a_fp_line;

  wire [            NWT_STEP_W-1:0] nwt_a_fp_s5;
  wire [            NWT_STEP_W-1:0] nwt_a_fp_s8;
  wire [            NWT_STEP_W-1:0] nwt_prod_s8;
  wire [            NWT_STEP_W-1:0] nwt_sum_s14;
  wire [              NWT_IQ_W-1:0] nwt_new_s17;

  always @(posedge clk) begin
    nwt_a_s2     <= act_nwt_rd_data;
    nwt_delta_s2 <= nwt_step_word_s1;
    if (nwt_cand_ctl_s1[NWT_CAND_FIRST_ORDER]) begin
      nwt_scale_s2 <= nwt_scale_first;
    end else begin
      nwt_scale_s2 <= nwt_scale_rest;
    end
  end

  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      wire [VL_SAMPLE_W-1:0] nwt_a_part;

      assign nwt_a_part = nwt_a_s2[part*VL_SAMPLE_W+:VL_SAMPLE_W];

      vl_fp_from_int u_from_int (
          .clk   (clk),
          .fp_int({{(NWT_INT_W - VL_SAMPLE_W) {nwt_a_part[VL_SAMPLE_W-1]}}, nwt_a_part}),
          .fp_y  (nwt_a_fp_s5[part*VL_FP_W+:VL_FP_W])
      );

      vl_fp_mul u_mul (
          .clk (clk),
          .fp_a(nwt_scale_s2),
          .fp_b(nwt_delta_s2[part*VL_FP_W+:VL_FP_W]),
          .fp_y(nwt_prod_s8[part*VL_FP_W+:VL_FP_W])
      );

      vl_fp_add u_add (
          .clk   (clk),
          .fp_a  (nwt_a_fp_s8[part*VL_FP_W+:VL_FP_W]),
          .fp_b  (nwt_prod_s8[part*VL_FP_W+:VL_FP_W]),
          .fp_sub(1'b0),
          .fp_y  (nwt_sum_s14[part*VL_FP_W+:VL_FP_W])
      );

      vl_fp_to_int u_to_int (
          .clk   (clk),
          .fp_a  (nwt_sum_s14[part*VL_FP_W+:VL_FP_W]),
          .fp_int(nwt_new_s17[part*VL_SAMPLE_W+:VL_SAMPLE_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    nwt_a_fp_line <= {nwt_a_fp_line[(NWT_CVT_PAD-1)*NWT_STEP_W-1:0], nwt_a_fp_s5};
  end

  assign nwt_a_fp_s8 = nwt_a_fp_line[(NWT_CVT_PAD-1)*NWT_STEP_W+:NWT_STEP_W];

  // ---------------------------------------------------------------------------
  // Candidate write
  // ---------------------------------------------------------------------------
  // A write is dropped rather than reach the committed set, should the
  // sequencer ever name the committed bank as the free one.
  wire nwt_free_bank;

  assign nwt_free_bank = (seq_nwt_bank != seq_coef_committed);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nwt_coef_wr_en    <= 1'b0;
      nwt_coef_wr_bank  <= 1'b0;
      nwt_coef_wr_index <= {VL_COEF_AW{1'b0}};
      nwt_coef_wr_data  <= {NWT_IQ_W{1'b0}};
      nwt_cand_done_s18 <= 1'b0;
    end else begin
      nwt_coef_wr_en    <= nwt_cand_ctl_s17[NWT_CAND_VALID] && nwt_free_bank;
      nwt_cand_done_s18 <= nwt_cand_ctl_s17[NWT_CAND_LAST];
      if (nwt_cand_ctl_s17[NWT_CAND_VALID]) begin
        nwt_coef_wr_bank  <= seq_nwt_bank;
        nwt_coef_wr_index <= nwt_cand_ctl_s17[NWT_CAND_W-1:NWT_CAND_INDEX];
        nwt_coef_wr_data  <= nwt_new_s17;
      end
    end
  end

endmodule
