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

    // interpolator writes and u memory read data of the same pass
    input wire        err_y_valid,
    input wire [13:0] err_y_index,
    input wire [31:0] err_y_data,
    input wire [31:0] err_u_data,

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

  // err_done rises as the sum completes, two cycles after its last enable
  localparam integer ERR_DRAIN = 7;

  // The interpolator reads u[n] six cycles before it writes y[n], and the
  // error meets u in stage 4, so u is delayed by ten cycles in all.
  localparam integer ERR_U_LEAD = 6;
  localparam integer ERR_U_MEET = 4;
  localparam integer ERR_U_DELAY = ERR_U_LEAD + ERR_U_MEET;

  localparam integer ERR_LAST_INT = CAP_DEPTH + VL_CAP_HIST - 1;

  localparam [ERR_AW-1:0] ERR_FIRST = VL_CAP_HIST[ERR_AW-1:0];
  localparam [ERR_AW-1:0] ERR_LAST = ERR_LAST_INT[ERR_AW-1:0];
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
  // A start arms the unit for the pass that starts with it. Samples before
  // the processing range are written but not summed.
  localparam integer ERR_STATE_W = 2;
  localparam [ERR_STATE_W-1:0] ERR_IDLE = 2'd0;
  localparam [ERR_STATE_W-1:0] ERR_RUN = 2'd1;
  localparam [ERR_STATE_W-1:0] ERR_FLUSH = 2'd2;

  reg  [ERR_STATE_W-1:0] err_state;
  reg  [     ERR_AW-1:0] err_cnt;
  wire                   err_clear;
  wire                   err_ev_s0;
  wire                   err_last_s0;

  assign err_clear   = (err_state == ERR_IDLE) && err_start;
  assign err_ev_s0   = (err_state == ERR_RUN) && err_y_valid && (err_y_index >= ERR_FIRST);
  assign err_last_s0 = err_ev_s0 && (err_y_index == ERR_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_state <= ERR_IDLE;
      err_cnt   <= {ERR_AW{1'b0}};
      err_done  <= 1'b0;
    end else begin
      err_done <= 1'b0;
      case (err_state)
        ERR_IDLE: begin
          err_cnt <= {ERR_AW{1'b0}};
          if (err_start) err_state <= ERR_RUN;
        end
        ERR_RUN: begin
          if (err_last_s0) err_state <= ERR_FLUSH;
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

  // ===========================================================================
  // Valid line
  // ===========================================================================
  reg err_ev_s1;
  reg err_ev_s2;
  reg err_ev_s3;
  reg err_ev_s4;
  reg err_ev_s5;
  reg err_ev_s6;
  reg err_ev_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_ev_s1 <= 1'b0;
      err_ev_s2 <= 1'b0;
      err_ev_s3 <= 1'b0;
      err_ev_s4 <= 1'b0;
      err_ev_s5 <= 1'b0;
      err_ev_s6 <= 1'b0;
      err_ev_s7 <= 1'b0;
    end else begin
      err_ev_s1 <= err_ev_s0;
      err_ev_s2 <= err_ev_s1;
      err_ev_s3 <= err_ev_s2;
      err_ev_s4 <= err_ev_s3;
      err_ev_s5 <= err_ev_s4;
      err_ev_s6 <= err_ev_s5;
      err_ev_s7 <= err_ev_s6;
    end
  end

  // ===========================================================================
  // u[n] and y[n]
  // ===========================================================================
  reg  [ERR_U_DELAY*ERR_IQ_W-1:0] err_u_line;
  reg  [            ERR_IQ_W-1:0] err_y_s1;
  wire [            ERR_IQ_W-1:0] err_u_s4;

  always @(posedge clk) begin
    err_u_line <= {err_u_line[(ERR_U_DELAY-1)*ERR_IQ_W-1:0], err_u_data};
    err_y_s1   <= err_y_data;
  end

  assign err_u_s4 = err_u_line[ERR_U_DELAY*ERR_IQ_W-1-:ERR_IQ_W];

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
