// ============================================================================
// vl_cap.v : capture, alignment, gain and error power
// ============================================================================
module vl_cap #(
    parameter integer CAP_DEPTH = 4096
) (
    input wire clk,
    input wire rst_n,

    // actuator input slot
    input wire        act_u_valid,
    input wire [15:0] act_u_i,
    input wire [15:0] act_u_q,
    input wire        reg_dpd_bypass,

    // observation ADC
    input wire        adc_valid,
    input wire [13:0] adc_i,
    input wire [13:0] adc_q,

    // configuration
    input wire [31:0] reg_cap_cfg,
    input wire [31:0] reg_cap_qual,

    // sequencing and results
    input  wire        seq_cap_start,
    output reg         cap_busy,
    output wire        cap_rec_end,
    output reg         cap_done,
    output reg         cap_reject,
    output reg  [ 3:0] cap_reason,
    output reg  [31:0] cap_ginv,
    output reg  [31:0] cap_energy,
    output reg  [31:0] cap_power,
    output reg  [15:0] cap_delay,

    // engine read port, one cycle latency
    input  wire        nwt_cap_rd_en,
    input  wire [13:0] nwt_cap_rd_addr,
    output wire [31:0] cap_u_rd_data,
    output wire [31:0] cap_y_rd_data,

    // register window read
    input  wire        reg_cap_rd_en,
    input  wire [ 1:0] reg_cap_rd_mem,
    input  wire [15:0] reg_cap_rd_index,
    output wire        cap_rd_valid,
    output wire [31:0] cap_rd_data
);

  `include "vl_defs.vh"

  // ===========================================================================
  // Sizes, fields and codes
  // ===========================================================================
  localparam integer CAP_AW = VL_CAP_AW;
  localparam integer CAP_IQ_W = 2 * VL_SAMPLE_W;
  localparam integer CAP_RAW_W = 2 * VL_ADC_W;
  localparam integer CAP_SUM_W = 48;
  localparam integer CAP_CORR_W = 32;
  localparam integer CAP_TAPS_W = 4 * VL_PULSE_W;

  // CAP_CFG and CAP_QUAL fields
  localparam integer CAP_CORR_MIN_W = 16;
  localparam integer CAP_GAIN_W = 8;
  localparam integer CAP_GAIN_MIN_LSB = 16;
  localparam integer CAP_GAIN_MAX_LSB = 24;

  localparam [VL_REASON_W-1:0] CAP_OK = 4'd0;
  localparam [VL_REASON_W-1:0] CAP_REJ_CORR = 4'd5;
  localparam [VL_REASON_W-1:0] CAP_REJ_GAIN = 4'd6;

  // Delay d in Q8.8, lag 32 is d = 0
  localparam integer CAP_D_W = 16;
  localparam integer CAP_D_FRAC = 8;
  localparam integer CAP_LAG_W = $clog2(VL_CAP_LAGS);
  localparam integer CAP_QUOT_W = CAP_D_FRAC + 1;
  localparam integer CAP_MAG_W = VL_CORDIC_W;
  localparam integer CAP_DIV_W = 24;
  localparam integer CAP_TAP_OFFSET_INT = VL_CAP_RAW_PRE - 1;
  localparam [CAP_AW-1:0] CAP_TAP_OFFSET = CAP_TAP_OFFSET_INT[CAP_AW-1:0];

  // Interpolation passes and delay steps, Q8.8
  localparam integer CAP_PASSES = 4;
  localparam integer CAP_PASS_W = 2;
  localparam integer CAP_STEP_W = 16;
  localparam integer CAP_PASS_LAST_INT = CAP_PASSES - 1;
  localparam [CAP_PASS_W-1:0] CAP_PASS_LAST = CAP_PASS_LAST_INT[CAP_PASS_W-1:0];
  localparam signed [CAP_STEP_W-1:0] CAP_STEP_LIMIT = 16'sd4096;
  localparam signed [CAP_STEP_W-1:0] CAP_STEP_STOP = 16'sd4;
  localparam integer CAP_D_RANGE_W = 14;
  localparam signed [CAP_D_W-1:0] CAP_D_MAX = 16'sd8191;
  localparam signed [CAP_D_W-1:0] CAP_D_MIN = -16'sd8192;

  // Program numbers of the binary32 sequencer
  localparam [2:0] CAP_PROG_CORR = 3'd0;
  localparam [2:0] CAP_PROG_TAPS = 3'd1;
  localparam [2:0] CAP_PROG_GAIN = 3'd2;
  localparam [2:0] CAP_PROG_POWER = 3'd3;
  localparam [2:0] CAP_PROG_STEP = 3'd4;

  // ===========================================================================
  // Sequence
  // ===========================================================================
  localparam integer CAP_STATE_W = 4;
  localparam [CAP_STATE_W-1:0] CAP_IDLE = 4'd0;
  localparam [CAP_STATE_W-1:0] CAP_RECORD = 4'd1;
  localparam [CAP_STATE_W-1:0] CAP_CHECK = 4'd2;
  localparam [CAP_STATE_W-1:0] CAP_CORR = 4'd3;
  localparam [CAP_STATE_W-1:0] CAP_PREP = 4'd4;
  localparam [CAP_STATE_W-1:0] CAP_DELTA = 4'd5;
  localparam [CAP_STATE_W-1:0] CAP_QUAL = 4'd6;
  localparam [CAP_STATE_W-1:0] CAP_TAPS = 4'd7;
  localparam [CAP_STATE_W-1:0] CAP_FARROW = 4'd8;
  localparam [CAP_STATE_W-1:0] CAP_STEP = 4'd9;
  localparam [CAP_STATE_W-1:0] CAP_GAIN = 4'd10;
  localparam [CAP_STATE_W-1:0] CAP_FINAL = 4'd11;
  localparam [CAP_STATE_W-1:0] CAP_POWER = 4'd12;
  localparam [CAP_STATE_W-1:0] CAP_FINISH = 4'd13;
  localparam [CAP_STATE_W-1:0] CAP_RETAP = 4'd14;

  reg         [   CAP_STATE_W-1:0] cap_state;
  reg         [    CAP_PASS_W-1:0] cap_pass;
  wire        [   VL_REASON_W-1:0] cap_end_reason;

  // settings, sampled at the start
  reg         [CAP_CORR_MIN_W-1:0] cap_corr_min;
  reg         [    CAP_GAIN_W-1:0] cap_gain_min;
  reg         [    CAP_GAIN_W-1:0] cap_gain_max;

  // unit starts, one cycle each, the final pass on cap_err_go
  reg                              cap_corr_go;
  reg                              cap_corr_stop;
  reg                              cap_corr_seen;
  reg                              cap_div_go;
  reg                              cap_calc_go;
  reg         [               2:0] cap_calc_prog;
  reg                              cap_farrow_go;
  reg                              cap_err_go;
  wire                             cap_pass_go;

  // alignment
  reg signed  [       CAP_MAG_W:0] cap_mag_diff;
  reg         [       CAP_MAG_W:0] cap_mag_pair;
  reg signed  [       CAP_D_W-1:0] cap_d;
  reg signed  [       CAP_D_W-1:0] cap_d_fit;
  reg signed  [       CAP_D_W-1:0] cap_tau;

  // read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  wire                             cap_u_write;
  wire                             cap_f_write;
  wire        [   VL_SAMPLE_W-1:0] calc_gif_re;
  wire        [   VL_SAMPLE_W-1:0] calc_gif_im;
  // verilator lint_on UNUSEDSIGNAL
  wire                             cap_rec_corr;
  wire                             cap_rec_last;
  wire                             cap_rec_start;
  wire                             cap_in_idle;
  wire                             cap_in_record;
  wire                             cap_in_corr;
  wire                             cap_in_farrow;

  wire                             corr_done;
  wire                             cap_corr_end;
  wire        [     CAP_LAG_W-1:0] corr_lag;
  wire                             corr_edge;
  wire                             div_done;
  wire signed [    CAP_QUOT_W-1:0] div_quot;
  wire                             calc_done;
  wire                             calc_corr_weak;
  wire                             calc_gain_low;
  wire                             calc_gain_high;
  wire        [    CAP_STEP_W-1:0] calc_step;
  wire                             cap_step_small;
  wire signed [    CAP_STEP_W-1:0] cap_step;
  wire                             farrow_done;
  wire                             err_done;
  wire                             calc_gi_miss;
  wire                             cap_gi_take;
  reg                              cap_regain;

  // ---------------------------------------------------------------------------
  // Pass sequence
  // ---------------------------------------------------------------------------
  reg         [   VL_REASON_W-1:0] cap_final_reason;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_state        <= CAP_IDLE;
      cap_pass         <= {CAP_PASS_W{1'b0}};
      cap_final_reason <= CAP_OK;
      cap_regain       <= 1'b0;
      cap_busy         <= 1'b0;
      cap_corr_go      <= 1'b0;
      cap_corr_stop    <= 1'b0;
      cap_div_go       <= 1'b0;
      cap_calc_go      <= 1'b0;
      cap_calc_prog    <= CAP_PROG_CORR;
      cap_farrow_go    <= 1'b0;
      cap_err_go       <= 1'b0;
    end else begin
      cap_corr_go   <= 1'b0;
      cap_corr_stop <= 1'b0;
      cap_div_go    <= 1'b0;
      cap_calc_go   <= 1'b0;
      cap_farrow_go <= 1'b0;
      cap_err_go    <= 1'b0;
      case (cap_state)
        CAP_IDLE: begin
          cap_pass         <= {CAP_PASS_W{1'b0}};
          cap_final_reason <= CAP_OK;
          cap_regain       <= 1'b0;
          if (seq_cap_start) begin
            cap_state <= CAP_RECORD;
            cap_busy  <= 1'b1;
          end
        end

        // The correlator starts during recording and may finish before it.
        // A capture rejected at the end of recording stops it, and its
        // result is then never used.
        CAP_RECORD: begin
          if (cap_rec_corr) cap_corr_go <= 1'b1;
          if (cap_rec_last) cap_state <= CAP_CHECK;
        end
        CAP_CHECK: begin
          if (cap_end_reason != CAP_OK) begin
            cap_state        <= CAP_FINISH;
            cap_final_reason <= cap_end_reason;
            cap_corr_stop    <= 1'b1;
          end else begin
            cap_state <= CAP_CORR;
          end
        end

        // coarse delay and its quality
        CAP_CORR: begin
          if (cap_corr_end && corr_edge) begin
            cap_state        <= CAP_FINISH;
            cap_final_reason <= CAP_REJ_CORR;
          end else if (cap_corr_end) begin
            cap_state <= CAP_PREP;
          end
        end
        CAP_PREP: begin
          cap_state  <= CAP_DELTA;
          cap_div_go <= 1'b1;
        end
        CAP_DELTA: begin
          if (div_done) begin
            cap_state     <= CAP_QUAL;
            cap_calc_go   <= 1'b1;
            cap_calc_prog <= CAP_PROG_CORR;
          end
        end
        CAP_QUAL: begin
          if (calc_done && calc_corr_weak) begin
            cap_state        <= CAP_FINISH;
            cap_final_reason <= CAP_REJ_CORR;
          end else if (calc_done) begin
            cap_state     <= CAP_TAPS;
            cap_calc_go   <= 1'b1;
            cap_calc_prog <= CAP_PROG_TAPS;
          end
        end

        // fit passes and delay steps
        CAP_TAPS: begin
          if (calc_done) begin
            cap_state     <= CAP_FARROW;
            cap_farrow_go <= 1'b1;
          end
        end
        CAP_FARROW: begin
          if (farrow_done) begin
            cap_state     <= CAP_STEP;
            cap_calc_go   <= 1'b1;
            cap_calc_prog <= CAP_PROG_STEP;
          end
        end
        CAP_STEP: begin
          if (calc_done && (cap_step_small || (cap_pass == CAP_PASS_LAST))) begin
            cap_state     <= CAP_RETAP;
            cap_calc_go   <= 1'b1;
            cap_calc_prog <= CAP_PROG_TAPS;
          end else if (calc_done) begin
            cap_state     <= CAP_TAPS;
            cap_pass      <= cap_pass + 1'b1;
            cap_calc_go   <= 1'b1;
            cap_calc_prog <= CAP_PROG_TAPS;
          end
        end

        // gain and the final pass at the final delay
        CAP_RETAP: begin
          if (calc_done) begin
            cap_state     <= CAP_GAIN;
            cap_calc_go   <= 1'b1;
            cap_calc_prog <= CAP_PROG_GAIN;
          end
        end
        CAP_GAIN: begin
          if (calc_done && (calc_gain_low || calc_gain_high)) begin
            cap_state        <= CAP_FINISH;
            cap_final_reason <= CAP_REJ_GAIN;
          end else if (calc_done) begin
            cap_state  <= CAP_FINAL;
            cap_err_go <= 1'b1;
          end
        end

        // err_done trails farrow_done, because the error sum completes
        // after the last y write
        CAP_FINAL: begin
          if (err_done) begin
            cap_state     <= CAP_POWER;
            cap_calc_go   <= 1'b1;
            cap_calc_prog <= CAP_PROG_POWER;
          end
        end
        CAP_POWER: begin
          if (cap_gi_take) begin
            cap_state  <= CAP_FINAL;
            cap_regain <= 1'b1;
            cap_err_go <= 1'b1;
          end else if (calc_done) begin
            cap_state <= CAP_FINISH;
          end
        end
        CAP_FINISH: begin
          cap_state <= CAP_IDLE;
          cap_busy  <= 1'b0;
        end
        default: begin
          cap_state <= CAP_IDLE;
        end
      endcase
    end
  end

  // When gi_f of the final y misses gi by more than one LSB, gi takes gi_f
  // and the final pass runs once more at the same delay and taps, which
  // gives the same y and forms E with the new gi.
  assign cap_gi_take = (cap_state == CAP_POWER) && calc_done && calc_gi_miss && !cap_regain;

  // correlator done in this capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_corr_seen <= 1'b0;
    end else if (cap_rec_start) begin
      cap_corr_seen <= 1'b0;
    end else if (corr_done) begin
      cap_corr_seen <= 1'b1;
    end
  end

  assign cap_corr_end = corr_done || cap_corr_seen;

  // ===========================================================================
  // Settings, sampled at the start
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_corr_min <= {CAP_CORR_MIN_W{1'b0}};
      cap_gain_min <= {CAP_GAIN_W{1'b0}};
      cap_gain_max <= {CAP_GAIN_W{1'b0}};
    end else if (cap_rec_start) begin
      cap_corr_min <= reg_cap_qual[CAP_CORR_MIN_W-1:0];
      cap_gain_min <= reg_cap_qual[CAP_GAIN_MIN_LSB+:CAP_GAIN_W];
      cap_gain_max <= reg_cap_qual[CAP_GAIN_MAX_LSB+:CAP_GAIN_W];
    end
  end

  // ===========================================================================
  // Delay
  // ===========================================================================
  // A, B and C are the magnitudes around the peak. (A - C) / (2 (A - 2B + C))
  // is set up over two cycles so that each holds one add.
  wire [CAP_MAG_W-1:0] corr_mag_a;
  wire [CAP_MAG_W-1:0] corr_mag_b;
  wire [CAP_MAG_W-1:0] corr_mag_c;
  wire [CAP_SUM_W-1:0] err_sum;
  wire signed [CAP_MAG_W+2:0] cap_curve;
  wire signed [CAP_D_W-1:0] cap_coarse;
  wire [CAP_SUM_W-1:0] cap_div_num;
  wire [CAP_SUM_W-1:0] cap_div_den;

  assign cap_curve = $signed({2'b00, cap_mag_pair}) - $signed({2'b00, corr_mag_b, 1'b0});

  // lag - 32 in the integer byte
  assign cap_coarse = {
    {(CAP_D_W - CAP_D_FRAC - CAP_LAG_W) {~corr_lag[CAP_LAG_W-1]}},
    ~corr_lag[CAP_LAG_W-1],
    corr_lag[CAP_LAG_W-2:0],
    {CAP_D_FRAC{1'b0}}
  };

  always @(posedge clk) begin
    if (cap_state == CAP_PREP) begin
      cap_mag_diff <= {1'b0, corr_mag_a} - {1'b0, corr_mag_c};
      cap_mag_pair <= {1'b0, corr_mag_a} + {1'b0, corr_mag_c};
    end
  end

  assign cap_div_num = {{(CAP_SUM_W - CAP_MAG_W - 1) {cap_mag_diff[CAP_MAG_W]}}, cap_mag_diff};
  assign cap_div_den = {{(CAP_SUM_W - CAP_MAG_W - 4) {cap_curve[CAP_MAG_W+2]}}, cap_curve, 1'b0};

  // A step within the stop band gives the final delay and ends the search.
  // A larger one is clamped to 16 samples and starts another fit pass, but
  // the fourth fit pass keeps its delay as the final one. The new delay is
  // saturated to the lag range -32 .. 32 so that every interpolator tap stays
  // inside the raw memory. The three sums are formed side by side, so the
  // saturation only looks at the top bits of the chosen one.
  wire signed [CAP_D_W-1:0] cap_d_up;
  wire signed [CAP_D_W-1:0] cap_d_down;
  wire signed [CAP_D_W-1:0] cap_d_free;
  reg signed  [CAP_D_W-1:0] cap_d_sum;
  reg signed  [CAP_D_W-1:0] cap_d_next;

  assign cap_step = calc_step;
  assign cap_step_small = (cap_step <= CAP_STEP_STOP) && (cap_step >= -CAP_STEP_STOP);
  assign cap_d_up = cap_d + CAP_STEP_LIMIT;
  assign cap_d_down = cap_d - CAP_STEP_LIMIT;
  assign cap_d_free = cap_d + cap_step;

  always @(*) begin
    if (cap_step > CAP_STEP_LIMIT) cap_d_sum = cap_d_up;
    else if (cap_step < -CAP_STEP_LIMIT) cap_d_sum = cap_d_down;
    else cap_d_sum = cap_d_free;

    if ((&cap_d_sum[CAP_D_W-1:CAP_D_RANGE_W-1]) || !(|cap_d_sum[CAP_D_W-1:CAP_D_RANGE_W-1]))
      cap_d_next = cap_d_sum;
    else if (cap_d_sum[CAP_D_W-1]) cap_d_next = CAP_D_MIN;
    else cap_d_next = CAP_D_MAX;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_d <= {CAP_D_W{1'b0}};
    end else if ((cap_state == CAP_IDLE) && seq_cap_start) begin
      cap_d <= {CAP_D_W{1'b0}};
    end else if ((cap_state == CAP_DELTA) && div_done) begin
      cap_d <= cap_coarse + {{(CAP_D_W - CAP_QUOT_W) {div_quot[CAP_QUOT_W-1]}}, div_quot};
    end else if ((cap_state == CAP_STEP) && calc_done &&
                 (cap_step_small || (cap_pass != CAP_PASS_LAST))) begin
      cap_d <= cap_d_next;
    end
  end

  // Delay of the last fit pass and the final step tau from it, which the
  // gain program reads long after the last change of d
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_d_fit <= {CAP_D_W{1'b0}};
      cap_tau   <= {CAP_D_W{1'b0}};
    end else begin
      if (cap_farrow_go) cap_d_fit <= cap_d;
      cap_tau <= cap_d - cap_d_fit;
    end
  end

  vl_cap_div #(
      .IN_W  (CAP_SUM_W),
      .DIV_W (CAP_DIV_W),
      .FRAC_W(CAP_D_FRAC)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .div_start(cap_div_go),
      .div_num  (cap_div_num),
      .div_den  (cap_div_den),
      .div_done (div_done),
      .div_quot (div_quot)
  );

  // ===========================================================================
  // Processing units
  // ===========================================================================
  wire                   corr_u_rd_en;
  wire [     CAP_AW-1:0] corr_u_rd_addr;
  wire                   corr_f_rd_en;
  wire [     CAP_AW-1:0] corr_f_rd_addr;
  wire [ CAP_CORR_W-1:0] corr_peak_re;
  wire [ CAP_CORR_W-1:0] corr_peak_im;
  wire [  CAP_SUM_W-1:0] corr_u_energy;
  wire [  CAP_SUM_W-1:0] corr_f_energy;

  wire                   farrow_u_rd_en;
  wire [     CAP_AW-1:0] farrow_u_rd_addr;
  wire                   farrow_f_rd_en;
  wire [     CAP_AW-1:0] farrow_f_rd_addr;
  wire                   farrow_y_wr_en;
  wire [     CAP_AW-1:0] farrow_y_wr_addr;
  wire [   CAP_IQ_W-1:0] farrow_y_wr_data;
  wire [  CAP_SUM_W-1:0] farrow_ag_re;
  wire [  CAP_SUM_W-1:0] farrow_ag_im;
  wire [  CAP_SUM_W-1:0] farrow_bg;
  wire [  CAP_SUM_W-1:0] farrow_dd;
  wire [  CAP_SUM_W-1:0] farrow_gg;
  wire [  CAP_SUM_W-1:0] farrow_ud_re;
  wire [  CAP_SUM_W-1:0] farrow_ud_im;
  wire [  CAP_SUM_W-1:0] farrow_ug_re;
  wire [  CAP_SUM_W-1:0] farrow_ug_im;
  wire [  CAP_SUM_W-1:0] farrow_dg_re;
  wire [  CAP_SUM_W-1:0] farrow_dg_im;
  wire [  CAP_SUM_W-1:0] farrow_dy_re;
  wire [  CAP_SUM_W-1:0] farrow_dy_im;
  wire [  CAP_SUM_W-1:0] farrow_gy_re;
  wire [  CAP_SUM_W-1:0] farrow_gy_im;
  wire [ CAP_TAPS_W-1:0] calc_taps;
  wire [VL_SAMPLE_W-1:0] calc_gi_re;
  wire [VL_SAMPLE_W-1:0] calc_gi_im;
  wire [    VL_FP_W-1:0] calc_energy_fp;
  wire [    VL_FP_W-1:0] calc_power_fp;

  wire [   CAP_IQ_W-1:0] cap_u_rdata;
  wire [  CAP_RAW_W-1:0] cap_f_rdata;
  wire [   CAP_IQ_W-1:0] cap_y_rdata;
  wire [     CAP_AW-1:0] cap_f_first;

  // First raw index of the interpolator, 39 + floor(d)
  assign cap_f_first = CAP_TAP_OFFSET + {{(CAP_AW - CAP_D_W + CAP_D_FRAC) {cap_d[CAP_D_W-1]}},
                                         cap_d[CAP_D_W-1:CAP_D_FRAC]};

  vl_cap_corr u_corr (
      .clk           (clk),
      .rst_n         (rst_n),
      .corr_start    (cap_corr_go),
      .corr_stop     (cap_corr_stop),
      .corr_u_rd_en  (corr_u_rd_en),
      .corr_u_rd_addr(corr_u_rd_addr),
      .corr_u_data   (cap_u_rdata),
      .corr_f_rd_en  (corr_f_rd_en),
      .corr_f_rd_addr(corr_f_rd_addr),
      .corr_f_data   (cap_f_rdata),
      .corr_done     (corr_done),
      .corr_lag      (corr_lag),
      .corr_edge     (corr_edge),
      .corr_mag_a    (corr_mag_a),
      .corr_mag_b    (corr_mag_b),
      .corr_mag_c    (corr_mag_c),
      .corr_peak_re  (corr_peak_re),
      .corr_peak_im  (corr_peak_im),
      .corr_u_energy (corr_u_energy),
      .corr_f_energy (corr_f_energy)
  );

  vl_cap_calc u_calc (
      .clk           (clk),
      .rst_n         (rst_n),
      .calc_start    (cap_calc_go),
      .calc_prog     (cap_calc_prog),
      .calc_corr_re  (corr_peak_re),
      .calc_corr_im  (corr_peak_im),
      .calc_u_energy (corr_u_energy),
      .calc_f_energy (corr_f_energy),
      .calc_corr_min (cap_corr_min),
      .calc_ag_re    (farrow_ag_re),
      .calc_ag_im    (farrow_ag_im),
      .calc_bg       (farrow_bg),
      .calc_gain_min (cap_gain_min),
      .calc_gain_max (cap_gain_max),
      .calc_mu       (cap_d[CAP_D_FRAC-1:0]),
      .calc_tau      (cap_tau),
      .calc_energy   (err_sum),
      .calc_dd       (farrow_dd),
      .calc_gg       (farrow_gg),
      .calc_ud_re    (farrow_ud_re),
      .calc_ud_im    (farrow_ud_im),
      .calc_ug_re    (farrow_ug_re),
      .calc_ug_im    (farrow_ug_im),
      .calc_dg_re    (farrow_dg_re),
      .calc_dg_im    (farrow_dg_im),
      .calc_dy_re    (farrow_dy_re),
      .calc_dy_im    (farrow_dy_im),
      .calc_gy_re    (farrow_gy_re),
      .calc_gy_im    (farrow_gy_im),
      .calc_gi_take  (cap_gi_take),
      .calc_done     (calc_done),
      .calc_taps     (calc_taps),
      .calc_gi_re    (calc_gi_re),
      .calc_gi_im    (calc_gi_im),
      .calc_gif_re   (calc_gif_re),
      .calc_gif_im   (calc_gif_im),
      .calc_gi_miss  (calc_gi_miss),
      .calc_step     (calc_step),
      .calc_corr_weak(calc_corr_weak),
      .calc_gain_low (calc_gain_low),
      .calc_gain_high(calc_gain_high),
      .calc_energy_fp(calc_energy_fp),
      .calc_power_fp (calc_power_fp)
  );

  vl_cap_farrow #(
      .CAP_DEPTH(CAP_DEPTH)
  ) u_farrow (
      .clk             (clk),
      .rst_n           (rst_n),
      .farrow_start    (cap_pass_go),
      .farrow_f_first  (cap_f_first),
      .farrow_taps     (calc_taps),
      .farrow_u_rd_en  (farrow_u_rd_en),
      .farrow_u_rd_addr(farrow_u_rd_addr),
      .farrow_u_data   (cap_u_rdata),
      .farrow_f_rd_en  (farrow_f_rd_en),
      .farrow_f_rd_addr(farrow_f_rd_addr),
      .farrow_f_data   (cap_f_rdata),
      .farrow_y_wr_en  (farrow_y_wr_en),
      .farrow_y_wr_addr(farrow_y_wr_addr),
      .farrow_y_wr_data(farrow_y_wr_data),
      .farrow_done     (farrow_done),
      .farrow_ag_re    (farrow_ag_re),
      .farrow_ag_im    (farrow_ag_im),
      .farrow_bg       (farrow_bg),
      .farrow_dd       (farrow_dd),
      .farrow_gg       (farrow_gg),
      .farrow_ud_re    (farrow_ud_re),
      .farrow_ud_im    (farrow_ud_im),
      .farrow_ug_re    (farrow_ug_re),
      .farrow_ug_im    (farrow_ug_im),
      .farrow_dg_re    (farrow_dg_re),
      .farrow_dg_im    (farrow_dg_im),
      .farrow_dy_re    (farrow_dy_re),
      .farrow_dy_im    (farrow_dy_im),
      .farrow_gy_re    (farrow_gy_re),
      .farrow_gy_im    (farrow_gy_im)
  );

  // The final pass is one interpolation pass, and the error unit takes
  // each y as it is written together with the u data that the interpolator
  // reads, so the pass costs no extra memory cycles.
  vl_cap_err #(
      .CAP_DEPTH(CAP_DEPTH)
  ) u_err (
      .clk        (clk),
      .rst_n      (rst_n),
      .err_start  (cap_err_go),
      .err_gi_re  (calc_gi_re),
      .err_gi_im  (calc_gi_im),
      .err_y_valid(farrow_y_wr_en),
      .err_y_index(farrow_y_wr_addr),
      .err_y_data (farrow_y_wr_data),
      .err_u_data (cap_u_rdata),
      .err_done   (err_done),
      .err_sum    (err_sum)
  );

  // ===========================================================================
  // Recording and memories
  // ===========================================================================
  // correlator reads from recording to CAP_CORR
  assign cap_rec_start = (cap_state == CAP_IDLE) && seq_cap_start;
  assign cap_in_idle   = (cap_state == CAP_IDLE);
  assign cap_in_record = (cap_state == CAP_RECORD);
  assign cap_in_corr   = (cap_state >= CAP_RECORD) && (cap_state <= CAP_CORR);
  assign cap_in_farrow = (cap_state == CAP_FARROW) || (cap_state == CAP_FINAL);
  assign cap_pass_go   = cap_farrow_go || cap_err_go;

  vl_cap_rec #(
      .CAP_DEPTH(CAP_DEPTH)
  ) u_rec (
      .clk             (clk),
      .rst_n           (rst_n),
      .act_u_valid     (act_u_valid),
      .act_u_i         (act_u_i),
      .act_u_q         (act_u_q),
      .reg_dpd_bypass  (reg_dpd_bypass),
      .adc_valid       (adc_valid),
      .adc_i           (adc_i),
      .adc_q           (adc_q),
      .reg_cap_cfg     (reg_cap_cfg),
      .rec_start       (cap_rec_start),
      .rec_idle        (cap_in_idle),
      .rec_record      (cap_in_record),
      .rec_corr        (cap_in_corr),
      .rec_farrow      (cap_in_farrow),
      .rec_busy        (cap_busy),
      .rec_u_write     (cap_u_write),
      .rec_f_write     (cap_f_write),
      .rec_corr_start  (cap_rec_corr),
      .rec_last        (cap_rec_last),
      .rec_end         (cap_rec_end),
      .rec_reason      (cap_end_reason),
      .corr_u_rd_en    (corr_u_rd_en),
      .corr_u_rd_addr  (corr_u_rd_addr),
      .corr_f_rd_en    (corr_f_rd_en),
      .corr_f_rd_addr  (corr_f_rd_addr),
      .farrow_u_rd_en  (farrow_u_rd_en),
      .farrow_u_rd_addr(farrow_u_rd_addr),
      .farrow_f_rd_en  (farrow_f_rd_en),
      .farrow_f_rd_addr(farrow_f_rd_addr),
      .farrow_y_wr_en  (farrow_y_wr_en),
      .farrow_y_wr_addr(farrow_y_wr_addr),
      .farrow_y_wr_data(farrow_y_wr_data),
      .rec_u_data      (cap_u_rdata),
      .rec_f_data      (cap_f_rdata),
      .rec_y_data      (cap_y_rdata),
      .nwt_cap_rd_en   (nwt_cap_rd_en),
      .nwt_cap_rd_addr (nwt_cap_rd_addr),
      .reg_cap_rd_en   (reg_cap_rd_en),
      .reg_cap_rd_mem  (reg_cap_rd_mem),
      .reg_cap_rd_index(reg_cap_rd_index),
      .cap_rd_valid    (cap_rd_valid),
      .cap_rd_data     (cap_rd_data)
  );

  assign cap_u_rd_data = cap_u_rdata;
  assign cap_y_rd_data = cap_y_rdata;

  // ===========================================================================
  // Results
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_done   <= 1'b0;
      cap_reject <= 1'b0;
      cap_reason <= CAP_OK;
      cap_ginv   <= {CAP_IQ_W{1'b0}};
      cap_energy <= {VL_FP_W{1'b0}};
      cap_power  <= {VL_FP_W{1'b0}};
      cap_delay  <= {CAP_D_W{1'b0}};
    end else begin
      cap_done   <= (cap_state == CAP_FINISH) && (cap_final_reason == CAP_OK);
      cap_reject <= (cap_state == CAP_FINISH) && (cap_final_reason != CAP_OK);
      if (cap_state == CAP_FINISH) cap_reason <= cap_final_reason;
      if ((cap_state == CAP_FINISH) && (cap_final_reason == CAP_OK)) begin
        cap_ginv   <= {calc_gi_im, calc_gi_re};
        cap_energy <= calc_energy_fp;
        cap_power  <= calc_power_fp;
        cap_delay  <= cap_d;
      end
    end
  end

endmodule
