// ============================================================================
// vl_cap_err.v : normalized error and error power pass
// ============================================================================
module vl_cap_err #(
    parameter integer CAP_DEPTH = 4096
) (
    input wire clk,
    input wire rst_n,

    input wire        err_start,
    input wire [15:0] err_gi_re,
    input wire [15:0] err_gi_im,

    // capture memory reads, data one cycle later
    output wire        err_u_rd_en,
    output wire [13:0] err_u_rd_addr,
    input  wire [31:0] err_u_data,
    output wire        err_y_rd_en,
    output wire [13:0] err_y_rd_addr,
    input  wire [31:0] err_y_data,

    // sum |e|^2, held from err_done
    output reg         err_done,
    output wire [47:0] err_sum
);

  `include "vl_defs.vh"

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer ERR_AW = VL_CAP_AW;
  localparam integer ERR_IQ_W = 2 * VL_SAMPLE_W;
  localparam integer ERR_DRAIN = 10;

  // u runs one index ahead of y, so u[n] arrives one cycle after y[n] is
  // requested and the two meet in stage 2.
  localparam integer ERR_U_FIRST_INT = VL_CAP_HIST - 1;
  localparam integer ERR_LAST_STEP_INT = CAP_DEPTH + 1;

  localparam [ERR_AW-1:0] ERR_U_FIRST = ERR_U_FIRST_INT[ERR_AW-1:0];
  localparam [ERR_AW-1:0] ERR_Y_FIRST = VL_CAP_HIST[ERR_AW-1:0];
  localparam [ERR_AW-1:0] ERR_FIRST_Y_STEP = 2;
  localparam [ERR_AW-1:0] ERR_LAST_U_STEP = CAP_DEPTH[ERR_AW-1:0];
  localparam [ERR_AW-1:0] ERR_LAST_STEP = ERR_LAST_STEP_INT[ERR_AW-1:0];
  localparam [ERR_AW-1:0] ERR_DRAIN_END = ERR_DRAIN[ERR_AW-1:0];

  localparam integer ERR_PROD_W = 2 * VL_SAMPLE_W;
  localparam integer ERR_RAW_W = ERR_PROD_W + 1;
  localparam integer ERR_GI_FRAC = 14;
  localparam integer ERR_ROUND_W = ERR_RAW_W + 1;
  localparam integer ERR_YG_W = ERR_ROUND_W - ERR_GI_FRAC;
  localparam integer ERR_DIFF_W = ERR_YG_W + 1;
  localparam integer ERR_SUM_W = ERR_PROD_W + 1;
  localparam integer ERR_ACC_W = 48;

  localparam [ERR_ROUND_W-1:0] ERR_HALF = 1 << (ERR_GI_FRAC - 1);
  localparam [VL_SAMPLE_W-1:0] ERR_SAT_MAX = {1'b0, {(VL_SAMPLE_W - 1) {1'b1}}};
  localparam [VL_SAMPLE_W-1:0] ERR_SAT_MIN = {1'b1, {(VL_SAMPLE_W - 1) {1'b0}}};

  function [VL_SAMPLE_W-1:0] err_sat;
    input [ERR_DIFF_W-1:0] value;
    begin
      if (!value[ERR_DIFF_W-1] && (|value[ERR_DIFF_W-2:VL_SAMPLE_W-1])) begin
        err_sat = ERR_SAT_MAX;
      end else if (value[ERR_DIFF_W-1] && !(&value[ERR_DIFF_W-2:VL_SAMPLE_W-1])) begin
        err_sat = ERR_SAT_MIN;
      end else begin
        err_sat = value[VL_SAMPLE_W-1:0];
      end
    end
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================
  localparam integer ERR_STATE_W = 2;
  localparam [ERR_STATE_W-1:0] ERR_IDLE = 2'd0;
  localparam [ERR_STATE_W-1:0] ERR_RUN = 2'd1;
  localparam [ERR_STATE_W-1:0] ERR_FLUSH = 2'd2;

  reg  [ERR_STATE_W-1:0] err_state;
  reg  [     ERR_AW-1:0] err_cnt;
  reg  [     ERR_AW-1:0] err_u_addr;
  reg  [     ERR_AW-1:0] err_y_addr;
  wire                   err_clear;

  assign err_clear = (err_state == ERR_IDLE) && err_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_state  <= ERR_IDLE;
      err_cnt    <= {ERR_AW{1'b0}};
      err_u_addr <= {ERR_AW{1'b0}};
      err_y_addr <= {ERR_AW{1'b0}};
      err_done   <= 1'b0;
    end else begin
      err_done <= 1'b0;
      case (err_state)
        ERR_IDLE: begin
          err_cnt    <= {ERR_AW{1'b0}};
          err_u_addr <= ERR_U_FIRST;
          err_y_addr <= ERR_Y_FIRST;
          if (err_start) err_state <= ERR_RUN;
        end
        ERR_RUN: begin
          err_cnt <= err_cnt + 1'b1;
          if (err_u_rd_en) err_u_addr <= err_u_addr + 1'b1;
          if (err_y_rd_en) err_y_addr <= err_y_addr + 1'b1;
          if (err_cnt == ERR_LAST_STEP) begin
            err_state <= ERR_FLUSH;
            err_cnt   <= {ERR_AW{1'b0}};
          end
        end
        ERR_FLUSH: begin
          err_cnt <= err_cnt + 1'b1;
          if (err_cnt == ERR_DRAIN_END) begin
            err_state <= ERR_IDLE;
            err_done  <= 1'b1;
          end
        end
        default: begin
          err_state <= ERR_IDLE;
        end
      endcase
    end
  end

  assign err_u_rd_en   = (err_state == ERR_RUN) && (err_cnt <= ERR_LAST_U_STEP);
  assign err_u_rd_addr = err_u_addr;
  assign err_y_rd_en   = (err_state == ERR_RUN) && (err_cnt >= ERR_FIRST_Y_STEP);
  assign err_y_rd_addr = err_y_addr;

  // ===========================================================================
  // Valid line
  // ===========================================================================
  reg err_step_s0;
  reg err_ev_s0;
  reg err_ev_s1;
  reg err_ev_s2;
  reg err_ev_s3;
  reg err_ev_s4;
  reg err_ev_s5;
  reg err_ev_s6;
  reg err_ev_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_step_s0 <= 1'b0;
      err_ev_s0   <= 1'b0;
      err_ev_s1   <= 1'b0;
      err_ev_s2   <= 1'b0;
      err_ev_s3   <= 1'b0;
      err_ev_s4   <= 1'b0;
      err_ev_s5   <= 1'b0;
      err_ev_s6   <= 1'b0;
      err_ev_s7   <= 1'b0;
    end else begin
      err_step_s0 <= (err_state == ERR_RUN);
      err_ev_s0   <= err_y_rd_en;
      err_ev_s1   <= err_ev_s0;
      err_ev_s2   <= err_ev_s1;
      err_ev_s3   <= err_ev_s2;
      err_ev_s4   <= err_ev_s3;
      err_ev_s5   <= err_ev_s4;
      err_ev_s6   <= err_ev_s5;
      err_ev_s7   <= err_ev_s6;
    end
  end

  // ===========================================================================
  // u[n] and y[n]
  // ===========================================================================
  reg [ERR_IQ_W-1:0] err_u_next_s1;
  reg [ERR_IQ_W-1:0] err_u_cur_s1;
  reg [ERR_IQ_W-1:0] err_y_s1;

  always @(posedge clk) begin
    if (err_step_s0) begin
      err_u_next_s1 <= err_u_data;
      err_u_cur_s1  <= err_u_next_s1;
    end
    err_y_s1 <= err_y_data;
  end

  // ===========================================================================
  // Normalized feedback and error, per component
  // ===========================================================================
  wire signed [VL_SAMPLE_W-1:0] err_gi_re_w;
  wire signed [VL_SAMPLE_W-1:0] err_gi_im_w;
  wire signed [VL_SAMPLE_W-1:0] err_y_re_w;
  wire signed [VL_SAMPLE_W-1:0] err_y_im_w;

  reg signed  [ ERR_PROD_W-1:0] err_rr_s2;
  reg signed  [ ERR_PROD_W-1:0] err_ii_s2;
  reg signed  [ ERR_PROD_W-1:0] err_ri_s2;
  reg signed  [ ERR_PROD_W-1:0] err_ir_s2;
  reg signed  [  ERR_RAW_W-1:0] err_yg_re_s3;
  reg signed  [  ERR_RAW_W-1:0] err_yg_im_s3;
  reg signed  [   ERR_YG_W-1:0] err_yg_re_s4;
  reg signed  [   ERR_YG_W-1:0] err_yg_im_s4;
  reg signed  [VL_SAMPLE_W-1:0] err_e_re_s5;
  reg signed  [VL_SAMPLE_W-1:0] err_e_im_s5;

  wire signed [ERR_ROUND_W-1:0] err_round_re;
  wire signed [ERR_ROUND_W-1:0] err_round_im;
  wire        [ERR_GI_FRAC-1:0] err_round_re_unused;
  wire        [ERR_GI_FRAC-1:0] err_round_im_unused;
  wire        [   ERR_YG_W-1:0] err_yg_re;
  wire        [   ERR_YG_W-1:0] err_yg_im;

  assign err_gi_re_w = err_gi_re;
  assign err_gi_im_w = err_gi_im;
  assign err_y_re_w  = err_y_s1[VL_SAMPLE_W-1:0];
  assign err_y_im_w  = err_y_s1[ERR_IQ_W-1:VL_SAMPLE_W];

  always @(posedge clk) begin
    err_rr_s2    <= err_y_re_w * err_gi_re_w;
    err_ii_s2    <= err_y_im_w * err_gi_im_w;
    err_ri_s2    <= err_y_re_w * err_gi_im_w;
    err_ir_s2    <= err_y_im_w * err_gi_re_w;
    err_yg_re_s3 <= err_rr_s2 - err_ii_s2;
    err_yg_im_s3 <= err_ri_s2 + err_ir_s2;
  end

  assign err_round_re = err_yg_re_s3 + $signed(ERR_HALF);
  assign err_round_im = err_yg_im_s3 + $signed(ERR_HALF);
  assign {err_yg_re, err_round_re_unused} = err_round_re;
  assign {err_yg_im, err_round_im_unused} = err_round_im;

  always @(posedge clk) begin
    err_yg_re_s4 <= err_yg_re;
    err_yg_im_s4 <= err_yg_im;
  end

  // ===========================================================================
  // u alongside
  // ===========================================================================
  reg [ERR_IQ_W-1:0] err_u_s2;
  reg [ERR_IQ_W-1:0] err_u_s3;
  reg [ERR_IQ_W-1:0] err_u_s4;

  always @(posedge clk) begin
    err_u_s2 <= err_u_cur_s1;
    err_u_s3 <= err_u_s2;
    err_u_s4 <= err_u_s3;
  end

  // e = sat16(u - yg)
  wire signed [ERR_DIFF_W-1:0] err_diff_re;
  wire signed [ERR_DIFF_W-1:0] err_diff_im;

  wire signed [  ERR_YG_W-1:0] err_u_re_s4;
  wire signed [  ERR_YG_W-1:0] err_u_im_s4;

  assign err_u_re_s4 = {
    {(ERR_YG_W - VL_SAMPLE_W) {err_u_s4[VL_SAMPLE_W-1]}}, err_u_s4[VL_SAMPLE_W-1:0]
  };
  assign err_u_im_s4 = {
    {(ERR_YG_W - VL_SAMPLE_W) {err_u_s4[ERR_IQ_W-1]}}, err_u_s4[ERR_IQ_W-1:VL_SAMPLE_W]
  };
  assign err_diff_re = err_u_re_s4 - err_yg_re_s4;
  assign err_diff_im = err_u_im_s4 - err_yg_im_s4;

  always @(posedge clk) begin
    err_e_re_s5 <= err_sat(err_diff_re);
    err_e_im_s5 <= err_sat(err_diff_im);
  end

  // ===========================================================================
  // Sum
  // ===========================================================================
  reg signed [ERR_PROD_W-1:0] err_m_re_s6;
  reg signed [ERR_PROD_W-1:0] err_m_im_s6;
  reg        [ ERR_SUM_W-1:0] err_a_s7;

  always @(posedge clk) begin
    err_m_re_s6 <= err_e_re_s5 * err_e_re_s5;
    err_m_im_s6 <= err_e_im_s5 * err_e_im_s5;
    err_a_s7    <= {1'b0, err_m_re_s6} + {1'b0, err_m_im_s6};
  end

  vl_cap_acc #(
      .IN_W (ERR_SUM_W + 1),
      .ACC_W(ERR_ACC_W),
      .LO_W (ERR_ACC_W / 2)
  ) u_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_clear(err_clear),
      .acc_en   (err_ev_s7),
      .acc_in   ({1'b0, err_a_s7}),
      .acc_sum  (err_sum)
  );

endmodule
