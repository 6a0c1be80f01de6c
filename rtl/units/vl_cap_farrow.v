// ============================================================================
// vl_cap_farrow.v : cubic Lagrange interpolation pass and fit sums
// ============================================================================
module vl_cap_farrow #(
    parameter integer CAP_DEPTH = 4096
) (
    input wire clk,
    input wire rst_n,

    input wire        farrow_start,
    input wire [13:0] farrow_f_first,
    input wire [63:0] farrow_taps,

    // capture memory ports, read data one cycle later
    output wire        farrow_u_rd_en,
    output wire [13:0] farrow_u_rd_addr,
    input  wire [31:0] farrow_u_data,
    output wire        farrow_f_rd_en,
    output wire [13:0] farrow_f_rd_addr,
    input  wire [27:0] farrow_f_data,
    output wire        farrow_y_wr_en,
    output wire [13:0] farrow_y_wr_addr,
    output wire [31:0] farrow_y_wr_data,

    // sums over the processing range, held from farrow_done
    output reg         farrow_done,
    output wire [47:0] farrow_ag_re,
    output wire [47:0] farrow_ag_im,
    output wire [47:0] farrow_bg,
    output wire [47:0] farrow_dd,
    output wire [47:0] farrow_gg,
    output wire [47:0] farrow_ud_re,
    output wire [47:0] farrow_ud_im,
    output wire [47:0] farrow_ug_re,
    output wire [47:0] farrow_ug_im,
    output wire [47:0] farrow_dg_re,
    output wire [47:0] farrow_dg_im,
    output wire [47:0] farrow_dy_re,
    output wire [47:0] farrow_dy_im,
    output wire [47:0] farrow_gy_re,
    output wire [47:0] farrow_gy_im
);

  `include "vl_defs.vh"

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer FARROW_TAPS = 4;
  localparam integer FARROW_PARTS = 2;  // I and Q
  localparam integer FARROW_AW = VL_CAP_AW;
  localparam integer FARROW_WORDS = CAP_DEPTH + VL_CAP_HIST;
  localparam integer FARROW_STEPS = FARROW_WORDS + FARROW_TAPS - 1;
  localparam integer FARROW_DRAIN = 10;

  localparam integer FARROW_LAST_STEP_INT = FARROW_STEPS - 1;
  localparam integer FARROW_FIRST_U_INT = FARROW_TAPS - 1;

  localparam [FARROW_AW-1:0] FARROW_LAST_STEP = FARROW_LAST_STEP_INT[FARROW_AW-1:0];
  localparam [FARROW_AW-1:0] FARROW_FIRST_U_STEP = FARROW_FIRST_U_INT[FARROW_AW-1:0];
  localparam [FARROW_AW-1:0] FARROW_FIRST_SUM = VL_CAP_HIST[FARROW_AW-1:0];
  localparam [FARROW_AW-1:0] FARROW_DRAIN_END = FARROW_DRAIN[FARROW_AW-1:0];

  localparam integer FARROW_IQ_W = 2 * VL_SAMPLE_W;
  localparam integer FARROW_RAW_W = 2 * VL_ADC_W;
  localparam integer FARROW_PROD_W = VL_SAMPLE_W + VL_ADC_W;  // 30
  localparam integer FARROW_PAIR_W = FARROW_PROD_W + 1;
  localparam integer FARROW_SUM_W = FARROW_PAIR_W + 1;  // 32
  localparam integer FARROW_ROUND_W = FARROW_SUM_W + 1;

  // y = 4 * sum(h * f) with h in Q2.14
  localparam integer FARROW_TAP_FRAC = 14;
  localparam integer FARROW_Y_GAIN_LOG2 = 2;
  localparam integer FARROW_SHIFT = FARROW_TAP_FRAC - FARROW_Y_GAIN_LOG2;
  localparam [FARROW_ROUND_W-1:0] FARROW_HALF = 1 << (FARROW_SHIFT - 1);
  localparam integer FARROW_Y_W = FARROW_ROUND_W - FARROW_SHIFT;

  localparam integer FARROW_GPROD_W = 2 * VL_SAMPLE_W;
  localparam integer FARROW_GSUM_W = FARROW_GPROD_W + 1;
  localparam integer FARROW_ACC_W = 48;

  localparam [VL_SAMPLE_W-1:0] FARROW_SAT_MAX = {1'b0, {(VL_SAMPLE_W - 1) {1'b1}}};
  localparam [VL_SAMPLE_W-1:0] FARROW_SAT_MIN = {1'b1, {(VL_SAMPLE_W - 1) {1'b0}}};

  function [VL_SAMPLE_W-1:0] farrow_sat;
    input [FARROW_Y_W-1:0] value;
    begin
      if (!value[FARROW_Y_W-1] && (|value[FARROW_Y_W-2:VL_SAMPLE_W-1])) begin
        farrow_sat = FARROW_SAT_MAX;
      end else if (value[FARROW_Y_W-1] && !(&value[FARROW_Y_W-2:VL_SAMPLE_W-1])) begin
        farrow_sat = FARROW_SAT_MIN;
      end else begin
        farrow_sat = value[VL_SAMPLE_W-1:0];
      end
    end
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================
  localparam integer FARROW_STATE_W = 2;
  localparam [FARROW_STATE_W-1:0] FARROW_IDLE = 2'd0;
  localparam [FARROW_STATE_W-1:0] FARROW_RUN = 2'd1;
  localparam [FARROW_STATE_W-1:0] FARROW_FLUSH = 2'd2;

  reg  [FARROW_STATE_W-1:0] farrow_state;
  reg  [     FARROW_AW-1:0] farrow_cnt;
  reg  [     FARROW_AW-1:0] farrow_f_addr;
  reg  [     FARROW_AW-1:0] farrow_u_addr;
  wire                      farrow_clear;

  assign farrow_clear = (farrow_state == FARROW_IDLE) && farrow_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      farrow_state  <= FARROW_IDLE;
      farrow_cnt    <= {FARROW_AW{1'b0}};
      farrow_f_addr <= {FARROW_AW{1'b0}};
      farrow_u_addr <= {FARROW_AW{1'b0}};
      farrow_done   <= 1'b0;
    end else begin
      farrow_done <= 1'b0;
      case (farrow_state)
        FARROW_IDLE: begin
          farrow_cnt    <= {FARROW_AW{1'b0}};
          farrow_f_addr <= farrow_f_first;
          farrow_u_addr <= {FARROW_AW{1'b0}};
          if (farrow_start) farrow_state <= FARROW_RUN;
        end
        FARROW_RUN: begin
          farrow_cnt    <= farrow_cnt + 1'b1;
          farrow_f_addr <= farrow_f_addr + 1'b1;
          if (farrow_u_rd_en) farrow_u_addr <= farrow_u_addr + 1'b1;
          if (farrow_cnt == FARROW_LAST_STEP) begin
            farrow_state <= FARROW_FLUSH;
            farrow_cnt   <= {FARROW_AW{1'b0}};
          end
        end
        FARROW_FLUSH: begin
          farrow_cnt <= farrow_cnt + 1'b1;
          if (farrow_cnt == FARROW_DRAIN_END) begin
            farrow_state <= FARROW_IDLE;
            farrow_done  <= 1'b1;
          end
        end
        default: begin
          farrow_state <= FARROW_IDLE;
        end
      endcase
    end
  end

  // u[n] is read with the newest tap of y[n]
  assign farrow_f_rd_en   = (farrow_state == FARROW_RUN);
  assign farrow_f_rd_addr = farrow_f_addr;
  assign farrow_u_rd_en   = (farrow_state == FARROW_RUN) && (farrow_cnt >= FARROW_FIRST_U_STEP);
  assign farrow_u_rd_addr = farrow_u_addr;

  // ===========================================================================
  // Valid line
  // ===========================================================================
  reg                  farrow_fv_s0;
  reg                  farrow_yv_s0;
  reg                  farrow_yv_s1;
  reg                  farrow_yv_s2;
  reg                  farrow_yv_s3;
  reg                  farrow_yv_s4;
  reg                  farrow_yv_s5;
  reg                  farrow_sum_s6;
  reg                  farrow_sum_s7;
  reg                  farrow_sum_s8;
  reg                  farrow_sum_s9;
  reg  [FARROW_AW-1:0] farrow_y_addr;
  wire                 farrow_sum_s5;

  assign farrow_sum_s5 = farrow_yv_s5 && (farrow_y_addr >= FARROW_FIRST_SUM);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      farrow_fv_s0  <= 1'b0;
      farrow_yv_s0  <= 1'b0;
      farrow_yv_s1  <= 1'b0;
      farrow_yv_s2  <= 1'b0;
      farrow_yv_s3  <= 1'b0;
      farrow_yv_s4  <= 1'b0;
      farrow_yv_s5  <= 1'b0;
      farrow_sum_s6 <= 1'b0;
      farrow_sum_s7 <= 1'b0;
      farrow_sum_s8 <= 1'b0;
      farrow_sum_s9 <= 1'b0;
      farrow_y_addr <= {FARROW_AW{1'b0}};
    end else begin
      farrow_fv_s0  <= farrow_f_rd_en;
      farrow_yv_s0  <= farrow_u_rd_en;
      farrow_yv_s1  <= farrow_yv_s0;
      farrow_yv_s2  <= farrow_yv_s1;
      farrow_yv_s3  <= farrow_yv_s2;
      farrow_yv_s4  <= farrow_yv_s3;
      farrow_yv_s5  <= farrow_yv_s4;
      farrow_sum_s6 <= farrow_sum_s5;
      farrow_sum_s7 <= farrow_sum_s6;
      farrow_sum_s8 <= farrow_sum_s7;
      farrow_sum_s9 <= farrow_sum_s8;
      if (farrow_clear) farrow_y_addr <= {FARROW_AW{1'b0}};
      else if (farrow_yv_s5) farrow_y_addr <= farrow_y_addr + 1'b1;
    end
  end

  // ===========================================================================
  // Taps, oldest in entry 0
  // ===========================================================================
  reg [FARROW_TAPS*FARROW_RAW_W-1:0] farrow_line_s1;
  reg [             FARROW_IQ_W-1:0] farrow_u_s1;
  reg [             FARROW_IQ_W-1:0] farrow_u_s2;
  reg [             FARROW_IQ_W-1:0] farrow_u_s3;
  reg [             FARROW_IQ_W-1:0] farrow_u_s4;
  reg [             FARROW_IQ_W-1:0] farrow_u_s5;
  reg [             FARROW_IQ_W-1:0] farrow_u_s6;
  reg [             FARROW_IQ_W-1:0] farrow_u_s7;

  always @(posedge clk) begin
    if (farrow_fv_s0) begin
      farrow_line_s1 <= {farrow_f_data, farrow_line_s1[FARROW_TAPS*FARROW_RAW_W-1:FARROW_RAW_W]};
    end
    farrow_u_s1 <= farrow_u_data;
    farrow_u_s2 <= farrow_u_s1;
    farrow_u_s3 <= farrow_u_s2;
    farrow_u_s4 <= farrow_u_s3;
    farrow_u_s5 <= farrow_u_s4;
    farrow_u_s6 <= farrow_u_s5;
    farrow_u_s7 <= farrow_u_s6;
  end

  // ===========================================================================
  // Interpolation, per component
  // ===========================================================================
  // The imaginary part reads a copy of the taps one cycle late, so that each
  // tap register drives one multiplier. The taps are settled before the
  // first read of a run, so the copy agrees with them on every product.
  reg [FARROW_TAPS*VL_PULSE_W-1:0] farrow_late_taps;

  always @(posedge clk) begin
    farrow_late_taps <= farrow_taps;
  end

  reg [VL_SAMPLE_W-1:0] farrow_y_re_s5;
  reg [VL_SAMPLE_W-1:0] farrow_y_im_s5;

  genvar part;
  generate
    for (part = 0; part < FARROW_PARTS; part = part + 1) begin : g_part
      wire        [FARROW_TAPS*FARROW_PROD_W-1:0] farrow_prod_s2;
      wire signed [            FARROW_PROD_W-1:0] farrow_p0_s2;
      wire signed [            FARROW_PROD_W-1:0] farrow_p1_s2;
      wire signed [            FARROW_PROD_W-1:0] farrow_p2_s2;
      wire signed [            FARROW_PROD_W-1:0] farrow_p3_s2;
      reg signed  [            FARROW_PAIR_W-1:0] farrow_pair0_s3;
      reg signed  [            FARROW_PAIR_W-1:0] farrow_pair1_s3;
      reg signed  [             FARROW_SUM_W-1:0] farrow_sum_s4;
      wire signed [           FARROW_ROUND_W-1:0] farrow_rounded;
      wire        [               FARROW_Y_W-1:0] farrow_y_wide;
      wire        [             FARROW_SHIFT-1:0] farrow_drop_unused;

      genvar tap;
      for (tap = 0; tap < FARROW_TAPS; tap = tap + 1) begin : g_tap
        wire signed [   VL_PULSE_W-1:0] farrow_h;
        wire signed [     VL_ADC_W-1:0] farrow_f;
        reg signed  [FARROW_PROD_W-1:0] farrow_hf_s2;

        if (part == 0) begin : g_taps_now
          assign farrow_h = farrow_taps[tap*VL_PULSE_W+:VL_PULSE_W];
        end else begin : g_taps_late
          assign farrow_h = farrow_late_taps[tap*VL_PULSE_W+:VL_PULSE_W];
        end
        assign farrow_f = farrow_line_s1[tap*FARROW_RAW_W+part*VL_ADC_W+:VL_ADC_W];

        always @(posedge clk) begin
          farrow_hf_s2 <= farrow_h * farrow_f;
        end

        assign farrow_prod_s2[tap*FARROW_PROD_W+:FARROW_PROD_W] = farrow_hf_s2;
      end

      assign {farrow_p3_s2, farrow_p2_s2, farrow_p1_s2, farrow_p0_s2} = farrow_prod_s2;

      always @(posedge clk) begin
        farrow_pair0_s3 <= farrow_p0_s2 + farrow_p1_s2;
        farrow_pair1_s3 <= farrow_p2_s2 + farrow_p3_s2;
        farrow_sum_s4   <= farrow_pair0_s3 + farrow_pair1_s3;
      end

      assign farrow_rounded = farrow_sum_s4 + $signed(FARROW_HALF);
      assign {farrow_y_wide, farrow_drop_unused} = farrow_rounded;

      if (part == 0) begin : g_re
        always @(posedge clk) begin
          farrow_y_re_s5 <= farrow_sat(farrow_y_wide);
        end
      end else begin : g_im
        always @(posedge clk) begin
          farrow_y_im_s5 <= farrow_sat(farrow_y_wide);
        end
      end
    end
  endgenerate

  // The y memory spans many macros, so its write data has a register of its
  // own that loads valid samples only. Synthesis would merge a plain copy of
  // y_s5 and leave the macro pins on the gain products' operand.
  reg                   farrow_wr_en_s6;
  reg [  FARROW_AW-1:0] farrow_wr_addr_s6;
  reg [FARROW_IQ_W-1:0] farrow_wr_data_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      farrow_wr_en_s6 <= 1'b0;
    end else begin
      farrow_wr_en_s6 <= farrow_yv_s5;
    end
  end

  always @(posedge clk) begin
    farrow_wr_addr_s6 <= farrow_y_addr;
    if (farrow_yv_s5) farrow_wr_data_s6 <= {farrow_y_im_s5, farrow_y_re_s5};
  end

  assign farrow_y_wr_en   = farrow_wr_en_s6;
  assign farrow_y_wr_addr = farrow_wr_addr_s6;
  assign farrow_y_wr_data = farrow_wr_data_s6;

  // ===========================================================================
  // Fit regressors du and g, aligned with u in stage 4
  // ===========================================================================
  // du[n] = (u[n+1] - u[n-1]) >>> 1 is zero where u[n+1] was not read.
  // g = p * u >>> 15 with p = min(|u|^2 >> 14, 32767), so g stays within
  // 16 bits and keeps its resolution at low drive.
  localparam integer FARROW_MAG_W = 2 * VL_SAMPLE_W;
  localparam integer FARROW_P_SHIFT = 14;
  localparam integer FARROW_P_W = VL_SAMPLE_W - 1;
  localparam integer FARROW_G_SHIFT = 15;

  wire signed [   VL_SAMPLE_W-1:0] farrow_u1_re;
  wire signed [   VL_SAMPLE_W-1:0] farrow_u1_im;
  wire signed [   VL_SAMPLE_W-1:0] farrow_u2_re;
  wire signed [   VL_SAMPLE_W-1:0] farrow_u2_im;
  wire signed [   VL_SAMPLE_W-1:0] farrow_u3_re;
  wire signed [   VL_SAMPLE_W-1:0] farrow_u3_im;
  wire signed [   VL_SAMPLE_W-1:0] farrow_u4_re;
  wire signed [   VL_SAMPLE_W-1:0] farrow_u4_im;
  wire signed [     VL_SAMPLE_W:0] farrow_d2_re;
  wire signed [     VL_SAMPLE_W:0] farrow_d2_im;
  wire        [    FARROW_P_W-1:0] farrow_p;
  wire        [FARROW_P_SHIFT-1:0] farrow_gmag_unused;
  wire signed [   VL_SAMPLE_W-1:0] farrow_p_w;
  wire        [FARROW_G_SHIFT-1:0] farrow_g_re_unused;
  wire        [FARROW_G_SHIFT-1:0] farrow_g_im_unused;
  wire                             farrow_g_re_top_unused;
  wire                             farrow_g_im_top_unused;
  wire                             farrow_d2_re_unused;
  wire                             farrow_d2_im_unused;
  wire        [   VL_SAMPLE_W-1:0] farrow_du_re_w;
  wire        [   VL_SAMPLE_W-1:0] farrow_du_im_w;
  wire signed [   VL_SAMPLE_W-1:0] farrow_g_re_s4;
  wire signed [   VL_SAMPLE_W-1:0] farrow_g_im_s4;

  reg signed  [FARROW_GPROD_W-1:0] farrow_gm_re_s2;
  reg signed  [FARROW_GPROD_W-1:0] farrow_gm_im_s2;
  reg         [  FARROW_MAG_W-1:0] farrow_gmag_s3;
  reg signed  [FARROW_GPROD_W-1:0] farrow_gp_re_s4;
  reg signed  [FARROW_GPROD_W-1:0] farrow_gp_im_s4;
  reg signed  [   VL_SAMPLE_W-1:0] farrow_du_re_s4;
  reg signed  [   VL_SAMPLE_W-1:0] farrow_du_im_s4;

  assign farrow_u1_re = farrow_u_s1[VL_SAMPLE_W-1:0];
  assign farrow_u1_im = farrow_u_s1[FARROW_IQ_W-1:VL_SAMPLE_W];
  assign farrow_u2_re = farrow_u_s2[VL_SAMPLE_W-1:0];
  assign farrow_u2_im = farrow_u_s2[FARROW_IQ_W-1:VL_SAMPLE_W];
  assign farrow_u3_re = farrow_u_s3[VL_SAMPLE_W-1:0];
  assign farrow_u3_im = farrow_u_s3[FARROW_IQ_W-1:VL_SAMPLE_W];
  assign farrow_u4_re = farrow_u_s4[VL_SAMPLE_W-1:0];
  assign farrow_u4_im = farrow_u_s4[FARROW_IQ_W-1:VL_SAMPLE_W];

  // u_s2 holds u[n+1] and u_s4 holds u[n-1] while u_s3 holds u[n]
  assign farrow_d2_re = farrow_u2_re - farrow_u4_re;
  assign farrow_d2_im = farrow_u2_im - farrow_u4_im;
  assign {farrow_du_re_w, farrow_d2_re_unused} = farrow_d2_re;
  assign {farrow_du_im_w, farrow_d2_im_unused} = farrow_d2_im;

  always @(posedge clk) begin
    farrow_du_re_s4 <= farrow_yv_s2 ? farrow_du_re_w : {VL_SAMPLE_W{1'b0}};
    farrow_du_im_s4 <= farrow_yv_s2 ? farrow_du_im_w : {VL_SAMPLE_W{1'b0}};
  end

  assign farrow_p = (|farrow_gmag_s3[FARROW_MAG_W-1:FARROW_P_SHIFT+FARROW_P_W]) ?
      {FARROW_P_W{1'b1}} : farrow_gmag_s3[FARROW_P_SHIFT+:FARROW_P_W];
  assign farrow_p_w = {1'b0, farrow_p};
  assign farrow_gmag_unused = farrow_gmag_s3[FARROW_P_SHIFT-1:0];

  always @(posedge clk) begin
    farrow_gm_re_s2 <= farrow_u1_re * farrow_u1_re;
    farrow_gm_im_s2 <= farrow_u1_im * farrow_u1_im;
    farrow_gmag_s3  <= farrow_gm_re_s2 + farrow_gm_im_s2;
    farrow_gp_re_s4 <= farrow_p_w * farrow_u3_re;
    farrow_gp_im_s4 <= farrow_p_w * farrow_u3_im;
  end

  assign {farrow_g_re_top_unused, farrow_g_re_s4, farrow_g_re_unused} = farrow_gp_re_s4;
  assign {farrow_g_im_top_unused, farrow_g_im_s4, farrow_g_im_unused} = farrow_gp_im_s4;

  // ===========================================================================
  // Operand lines
  // ===========================================================================
  // Each product group reads its operands at a stage of its own, so that no
  // register drives more than two multipliers. Copies in one stage would be
  // merged by synthesis as equal registers.
  reg signed [ VL_SAMPLE_W-1:0] farrow_du_re_s5;
  reg signed [ VL_SAMPLE_W-1:0] farrow_du_im_s5;
  reg signed [ VL_SAMPLE_W-1:0] farrow_du_re_s6;
  reg signed [ VL_SAMPLE_W-1:0] farrow_du_im_s6;
  reg signed [ VL_SAMPLE_W-1:0] farrow_du_re_s7;
  reg signed [ VL_SAMPLE_W-1:0] farrow_du_im_s7;
  reg signed [ VL_SAMPLE_W-1:0] farrow_g_re_s5;
  reg signed [ VL_SAMPLE_W-1:0] farrow_g_im_s5;
  reg signed [ VL_SAMPLE_W-1:0] farrow_g_re_s6;
  reg signed [ VL_SAMPLE_W-1:0] farrow_g_im_s6;
  reg signed [ VL_SAMPLE_W-1:0] farrow_g_re_s7;
  reg signed [ VL_SAMPLE_W-1:0] farrow_g_im_s7;
  reg signed [ VL_SAMPLE_W-1:0] farrow_y_re_s6;
  reg signed [ VL_SAMPLE_W-1:0] farrow_y_im_s6;
  reg signed [ VL_SAMPLE_W-1:0] farrow_y_re_s7;
  reg signed [ VL_SAMPLE_W-1:0] farrow_y_im_s7;
  reg        [FARROW_MAG_W-1:0] farrow_gmag_s4;
  reg        [FARROW_MAG_W-1:0] farrow_gmag_s5;
  reg        [FARROW_MAG_W-1:0] farrow_gmag_s6;

  always @(posedge clk) begin
    farrow_du_re_s5 <= farrow_du_re_s4;
    farrow_du_im_s5 <= farrow_du_im_s4;
    farrow_du_re_s6 <= farrow_du_re_s5;
    farrow_du_im_s6 <= farrow_du_im_s5;
    farrow_du_re_s7 <= farrow_du_re_s6;
    farrow_du_im_s7 <= farrow_du_im_s6;
    farrow_g_re_s5  <= farrow_g_re_s4;
    farrow_g_im_s5  <= farrow_g_im_s4;
    farrow_g_re_s6  <= farrow_g_re_s5;
    farrow_g_im_s6  <= farrow_g_im_s5;
    farrow_g_re_s7  <= farrow_g_re_s6;
    farrow_g_im_s7  <= farrow_g_im_s6;
    farrow_y_re_s6  <= farrow_y_re_s5;
    farrow_y_im_s6  <= farrow_y_im_s5;
    farrow_y_re_s7  <= farrow_y_re_s6;
    farrow_y_im_s7  <= farrow_y_im_s6;
    farrow_gmag_s4  <= farrow_gmag_s3;
    farrow_gmag_s5  <= farrow_gmag_s4;
    farrow_gmag_s6  <= farrow_gmag_s5;
  end

  // ---------------------------------------------------------------------------
  // Cross operand copies
  // ---------------------------------------------------------------------------
  // The cross products of each fit sum read these copies, so that every
  // operand register drives one multiplier. Each copy loads only when its
  // slot will be summed, so that synthesis does not merge it with the plain
  // register, and the two agree whenever the sum is enabled.
  reg signed [VL_SAMPLE_W-1:0] farrow_dg_du_re_s5;
  reg signed [VL_SAMPLE_W-1:0] farrow_dg_du_im_s5;
  reg signed [VL_SAMPLE_W-1:0] farrow_dg_g_re_s5;
  reg signed [VL_SAMPLE_W-1:0] farrow_dg_g_im_s5;
  reg signed [VL_SAMPLE_W-1:0] farrow_ud_u_re_s6;
  reg signed [VL_SAMPLE_W-1:0] farrow_ud_u_im_s6;
  reg signed [VL_SAMPLE_W-1:0] farrow_ud_du_re_s6;
  reg signed [VL_SAMPLE_W-1:0] farrow_ud_du_im_s6;
  reg signed [VL_SAMPLE_W-1:0] farrow_gy_g_re_s6;
  reg signed [VL_SAMPLE_W-1:0] farrow_gy_g_im_s6;
  reg signed [VL_SAMPLE_W-1:0] farrow_gy_y_re_s6;
  reg signed [VL_SAMPLE_W-1:0] farrow_gy_y_im_s6;
  reg signed [VL_SAMPLE_W-1:0] farrow_ug_u_re_s7;
  reg signed [VL_SAMPLE_W-1:0] farrow_ug_u_im_s7;
  reg signed [VL_SAMPLE_W-1:0] farrow_ug_g_re_s7;
  reg signed [VL_SAMPLE_W-1:0] farrow_ug_g_im_s7;
  reg signed [VL_SAMPLE_W-1:0] farrow_dy_du_re_s7;
  reg signed [VL_SAMPLE_W-1:0] farrow_dy_du_im_s7;
  reg signed [VL_SAMPLE_W-1:0] farrow_dy_y_re_s7;
  reg signed [VL_SAMPLE_W-1:0] farrow_dy_y_im_s7;

  always @(posedge clk) begin
    if (farrow_yv_s4) begin
      farrow_dg_du_re_s5 <= farrow_du_re_s4;
      farrow_dg_du_im_s5 <= farrow_du_im_s4;
      farrow_dg_g_re_s5  <= farrow_g_re_s4;
      farrow_dg_g_im_s5  <= farrow_g_im_s4;
    end
    if (farrow_sum_s5) begin
      farrow_ud_u_re_s6  <= farrow_u_s5[VL_SAMPLE_W-1:0];
      farrow_ud_u_im_s6  <= farrow_u_s5[FARROW_IQ_W-1:VL_SAMPLE_W];
      farrow_ud_du_re_s6 <= farrow_du_re_s5;
      farrow_ud_du_im_s6 <= farrow_du_im_s5;
      farrow_gy_g_re_s6  <= farrow_g_re_s5;
      farrow_gy_g_im_s6  <= farrow_g_im_s5;
      farrow_gy_y_re_s6  <= farrow_y_re_s5;
      farrow_gy_y_im_s6  <= farrow_y_im_s5;
    end
    if (farrow_sum_s6) begin
      farrow_ug_u_re_s7  <= farrow_u_s6[VL_SAMPLE_W-1:0];
      farrow_ug_u_im_s7  <= farrow_u_s6[FARROW_IQ_W-1:VL_SAMPLE_W];
      farrow_ug_g_re_s7  <= farrow_g_re_s6;
      farrow_ug_g_im_s7  <= farrow_g_im_s6;
      farrow_dy_du_re_s7 <= farrow_du_re_s6;
      farrow_dy_du_im_s7 <= farrow_du_im_s6;
      farrow_dy_y_re_s7  <= farrow_y_re_s6;
      farrow_dy_y_im_s7  <= farrow_y_im_s6;
    end
  end

  wire signed [VL_SAMPLE_W-1:0] farrow_u5_re;
  wire signed [VL_SAMPLE_W-1:0] farrow_u5_im;
  wire signed [VL_SAMPLE_W-1:0] farrow_u6_re;
  wire signed [VL_SAMPLE_W-1:0] farrow_u6_im;
  wire signed [VL_SAMPLE_W-1:0] farrow_u7_re;
  wire signed [VL_SAMPLE_W-1:0] farrow_u7_im;

  assign farrow_u5_re = farrow_u_s5[VL_SAMPLE_W-1:0];
  assign farrow_u5_im = farrow_u_s5[FARROW_IQ_W-1:VL_SAMPLE_W];
  assign farrow_u6_re = farrow_u_s6[VL_SAMPLE_W-1:0];
  assign farrow_u6_im = farrow_u_s6[FARROW_IQ_W-1:VL_SAMPLE_W];
  assign farrow_u7_re = farrow_u_s7[VL_SAMPLE_W-1:0];
  assign farrow_u7_im = farrow_u_s7[FARROW_IQ_W-1:VL_SAMPLE_W];

  // ===========================================================================
  // Gain sums, conj(u) * y and |u|^2
  // ===========================================================================
  wire signed [   VL_SAMPLE_W-1:0] farrow_y_re;
  wire signed [   VL_SAMPLE_W-1:0] farrow_y_im;

  reg signed  [FARROW_GPROD_W-1:0] farrow_rr_s6;
  reg signed  [FARROW_GPROD_W-1:0] farrow_ii_s6;
  reg signed  [FARROW_GPROD_W-1:0] farrow_ri_s6;
  reg signed  [FARROW_GPROD_W-1:0] farrow_ir_s6;
  reg signed  [ FARROW_GSUM_W-1:0] farrow_ag_re_s7;
  reg signed  [ FARROW_GSUM_W-1:0] farrow_ag_im_s7;
  reg         [ FARROW_GSUM_W-1:0] farrow_bg_s7;

  assign farrow_y_re = farrow_y_re_s5;
  assign farrow_y_im = farrow_y_im_s5;

  // |u|^2 is the one of the g path, carried along
  always @(posedge clk) begin
    farrow_rr_s6    <= farrow_u5_re * farrow_y_re;
    farrow_ii_s6    <= farrow_u5_im * farrow_y_im;
    farrow_ri_s6    <= farrow_u5_re * farrow_y_im;
    farrow_ir_s6    <= farrow_u5_im * farrow_y_re;
    farrow_ag_re_s7 <= farrow_rr_s6 + farrow_ii_s6;
    farrow_ag_im_s7 <= farrow_ri_s6 - farrow_ir_s6;
    farrow_bg_s7    <= {1'b0, farrow_gmag_s6};
  end

  vl_cap_acc #(
      .IN_W (FARROW_GSUM_W),
      .ACC_W(FARROW_ACC_W),
      .LO_W (FARROW_ACC_W / 2)
  ) u_ag_re (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_clear(farrow_clear),
      .acc_en   (farrow_sum_s7),
      .acc_in   (farrow_ag_re_s7),
      .acc_sum  (farrow_ag_re)
  );

  vl_cap_acc #(
      .IN_W (FARROW_GSUM_W),
      .ACC_W(FARROW_ACC_W),
      .LO_W (FARROW_ACC_W / 2)
  ) u_ag_im (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_clear(farrow_clear),
      .acc_en   (farrow_sum_s7),
      .acc_in   (farrow_ag_im_s7),
      .acc_sum  (farrow_ag_im)
  );

  vl_cap_acc #(
      .IN_W (FARROW_GSUM_W + 1),
      .ACC_W(FARROW_ACC_W),
      .LO_W (FARROW_ACC_W / 2)
  ) u_bg (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_clear(farrow_clear),
      .acc_en   (farrow_sum_s7),
      .acc_in   ({1'b0, farrow_bg_s7}),
      .acc_sum  (farrow_bg)
  );

  // ===========================================================================
  // Fit sums
  // ===========================================================================
  // Operands in stage 5, sums enabled in stage 7
  vl_cap_xsum u_dg (
      .clk            (clk),
      .rst_n          (rst_n),
      .xsum_clear     (farrow_clear),
      .xsum_en_s7     (farrow_sum_s7),
      .xsum_a_re      (farrow_du_re_s5),
      .xsum_a_im      (farrow_du_im_s5),
      .xsum_b_re      (farrow_g_re_s5),
      .xsum_b_im      (farrow_g_im_s5),
      .xsum_cross_a_re(farrow_dg_du_re_s5),
      .xsum_cross_a_im(farrow_dg_du_im_s5),
      .xsum_cross_b_re(farrow_dg_g_re_s5),
      .xsum_cross_b_im(farrow_dg_g_im_s5),
      .xsum_re        (farrow_dg_re),
      .xsum_im        (farrow_dg_im)
  );

  // Operands in stage 6, sums enabled in stage 8
  vl_cap_xsum u_ud (
      .clk            (clk),
      .rst_n          (rst_n),
      .xsum_clear     (farrow_clear),
      .xsum_en_s7     (farrow_sum_s8),
      .xsum_a_re      (farrow_u6_re),
      .xsum_a_im      (farrow_u6_im),
      .xsum_b_re      (farrow_du_re_s6),
      .xsum_b_im      (farrow_du_im_s6),
      .xsum_cross_a_re(farrow_ud_u_re_s6),
      .xsum_cross_a_im(farrow_ud_u_im_s6),
      .xsum_cross_b_re(farrow_ud_du_re_s6),
      .xsum_cross_b_im(farrow_ud_du_im_s6),
      .xsum_re        (farrow_ud_re),
      .xsum_im        (farrow_ud_im)
  );

  vl_cap_xsum u_gy (
      .clk            (clk),
      .rst_n          (rst_n),
      .xsum_clear     (farrow_clear),
      .xsum_en_s7     (farrow_sum_s8),
      .xsum_a_re      (farrow_g_re_s6),
      .xsum_a_im      (farrow_g_im_s6),
      .xsum_b_re      (farrow_y_re_s6),
      .xsum_b_im      (farrow_y_im_s6),
      .xsum_cross_a_re(farrow_gy_g_re_s6),
      .xsum_cross_a_im(farrow_gy_g_im_s6),
      .xsum_cross_b_re(farrow_gy_y_re_s6),
      .xsum_cross_b_im(farrow_gy_y_im_s6),
      .xsum_re        (farrow_gy_re),
      .xsum_im        (farrow_gy_im)
  );

  // Operands in stage 7, sums enabled in stage 9 and complete with
  // farrow_done
  vl_cap_xsum u_ug (
      .clk            (clk),
      .rst_n          (rst_n),
      .xsum_clear     (farrow_clear),
      .xsum_en_s7     (farrow_sum_s9),
      .xsum_a_re      (farrow_u7_re),
      .xsum_a_im      (farrow_u7_im),
      .xsum_b_re      (farrow_g_re_s7),
      .xsum_b_im      (farrow_g_im_s7),
      .xsum_cross_a_re(farrow_ug_u_re_s7),
      .xsum_cross_a_im(farrow_ug_u_im_s7),
      .xsum_cross_b_re(farrow_ug_g_re_s7),
      .xsum_cross_b_im(farrow_ug_g_im_s7),
      .xsum_re        (farrow_ug_re),
      .xsum_im        (farrow_ug_im)
  );

  vl_cap_xsum u_dy (
      .clk            (clk),
      .rst_n          (rst_n),
      .xsum_clear     (farrow_clear),
      .xsum_en_s7     (farrow_sum_s9),
      .xsum_a_re      (farrow_du_re_s7),
      .xsum_a_im      (farrow_du_im_s7),
      .xsum_b_re      (farrow_y_re_s7),
      .xsum_b_im      (farrow_y_im_s7),
      .xsum_cross_a_re(farrow_dy_du_re_s7),
      .xsum_cross_a_im(farrow_dy_du_im_s7),
      .xsum_cross_b_re(farrow_dy_y_re_s7),
      .xsum_cross_b_im(farrow_dy_y_im_s7),
      .xsum_re        (farrow_dy_re),
      .xsum_im        (farrow_dy_im)
  );

  // |du|^2 and |g|^2, operands in stage 4
  reg signed [FARROW_GPROD_W-1:0] farrow_dd_re_s5;
  reg signed [FARROW_GPROD_W-1:0] farrow_dd_im_s5;
  reg signed [FARROW_GPROD_W-1:0] farrow_gg_re_s5;
  reg signed [FARROW_GPROD_W-1:0] farrow_gg_im_s5;
  reg        [ FARROW_GSUM_W-1:0] farrow_dd_s6;
  reg        [ FARROW_GSUM_W-1:0] farrow_gg_s6;

  always @(posedge clk) begin
    farrow_dd_re_s5 <= farrow_du_re_s4 * farrow_du_re_s4;
    farrow_dd_im_s5 <= farrow_du_im_s4 * farrow_du_im_s4;
    farrow_gg_re_s5 <= farrow_g_re_s4 * farrow_g_re_s4;
    farrow_gg_im_s5 <= farrow_g_im_s4 * farrow_g_im_s4;
    farrow_dd_s6    <= {1'b0, farrow_dd_re_s5} + {1'b0, farrow_dd_im_s5};
    farrow_gg_s6    <= {1'b0, farrow_gg_re_s5} + {1'b0, farrow_gg_im_s5};
  end

  vl_cap_acc #(
      .IN_W (FARROW_GSUM_W + 1),
      .ACC_W(FARROW_ACC_W),
      .LO_W (FARROW_ACC_W / 2)
  ) u_dd (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_clear(farrow_clear),
      .acc_en   (farrow_sum_s6),
      .acc_in   ({1'b0, farrow_dd_s6}),
      .acc_sum  (farrow_dd)
  );

  vl_cap_acc #(
      .IN_W (FARROW_GSUM_W + 1),
      .ACC_W(FARROW_ACC_W),
      .LO_W (FARROW_ACC_W / 2)
  ) u_gg (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_clear(farrow_clear),
      .acc_en   (farrow_sum_s6),
      .acc_in   ({1'b0, farrow_gg_s6}),
      .acc_sum  (farrow_gg)
  );

endmodule
