// ============================================================================
// vl_cap_corr.v : coarse delay correlator and peak pick
// ============================================================================
module vl_cap_corr (
    input wire clk,
    input wire rst_n,

    input wire corr_start,
    input wire corr_stop,

    // capture memory reads, data one cycle later
    output wire        corr_u_rd_en,
    output wire [13:0] corr_u_rd_addr,
    input  wire [31:0] corr_u_data,
    output wire        corr_f_rd_en,
    output wire [13:0] corr_f_rd_addr,
    input  wire [27:0] corr_f_data,

    // peak and energies, held from corr_done
    output reg         corr_done,
    output reg  [ 5:0] corr_lag,
    output wire        corr_edge,
    output reg  [19:0] corr_mag_a,
    output reg  [19:0] corr_mag_b,
    output reg  [19:0] corr_mag_c,
    output reg  [31:0] corr_peak_re,
    output reg  [31:0] corr_peak_im,
    output wire [47:0] corr_u_energy,
    output wire [47:0] corr_f_energy
);

  `include "vl_defs.vh"

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer CORR_PAR = 32;  // lags per pass
  localparam integer CORR_GROUPS = VL_CAP_LAGS / CORR_PAR;
  localparam integer CORR_GROUP_W = $clog2(CORR_GROUPS);
  localparam integer CORR_LAG_W = $clog2(VL_CAP_LAGS);
  localparam integer CORR_STEPS = VL_CAP_CORR_LEN + CORR_PAR - 1;
  localparam integer CORR_CNT_W = $clog2(CORR_STEPS + 1);
  localparam integer CORR_AW = VL_CAP_AW;
  localparam integer CORR_DRAIN = 6;
  localparam integer CORR_SCAN_LAT = VL_CORDIC_LAT + 2;

  localparam integer CORR_LAST_STEP_INT = CORR_STEPS - 1;
  localparam integer CORR_LAST_PAR_INT = CORR_PAR - 1;
  localparam integer CORR_LAST_LAG_INT = VL_CAP_LAGS - 1;
  localparam integer CORR_LAST_ENERGY_INT = VL_CAP_CORR_LEN - 1;
  localparam integer CORR_LAST_GROUP_INT = CORR_GROUPS - 1;

  localparam [CORR_CNT_W-1:0] CORR_LAST_STEP = CORR_LAST_STEP_INT[CORR_CNT_W-1:0];
  localparam [CORR_CNT_W-1:0] CORR_FIRST_U_STEP = CORR_LAST_PAR_INT[CORR_CNT_W-1:0];
  localparam [CORR_CNT_W-1:0] CORR_LAST_UNLOAD = CORR_LAST_PAR_INT[CORR_CNT_W-1:0];
  localparam [CORR_CNT_W-1:0] CORR_LAST_SCAN = CORR_LAST_LAG_INT[CORR_CNT_W-1:0];
  localparam [CORR_CNT_W-1:0] CORR_LAST_ENERGY = CORR_LAST_ENERGY_INT[CORR_CNT_W-1:0];
  localparam [CORR_CNT_W-1:0] CORR_DRAIN_END = CORR_DRAIN[CORR_CNT_W-1:0];
  localparam [CORR_GROUP_W-1:0] CORR_LAST_GROUP = CORR_LAST_GROUP_INT[CORR_GROUP_W-1:0];
  localparam [CORR_LAG_W-1:0] CORR_LAG_MAX = CORR_LAST_LAG_INT[CORR_LAG_W-1:0];
  localparam [CORR_LAG_W:0] CORR_SCAN_END = VL_CAP_LAGS[CORR_LAG_W:0];

  // u[8] pairs with f[16 + lag]. The f pointer of a pass starts at the first
  // lag of its group and u waits until the lag line is full.
  localparam integer CORR_F_FIRST_INT = 2 * VL_CAP_HIST;
  localparam integer CORR_PAR_LOG2 = $clog2(CORR_PAR);
  localparam [CORR_AW-1:0] CORR_U_FIRST = VL_CAP_HIST[CORR_AW-1:0];
  localparam [CORR_AW-1:0] CORR_F_FIRST = CORR_F_FIRST_INT[CORR_AW-1:0];

  // Data widths
  localparam integer CORR_IQ_W = 2 * VL_SAMPLE_W;
  localparam integer CORR_RAW_W = 2 * VL_ADC_W;
  localparam integer CORR_PROD_W = VL_SAMPLE_W + VL_ADC_W;  // 30
  localparam integer CORR_PAIR_W = CORR_PROD_W + 1;  // 31
  localparam integer CORR_DROP = 9;  // fraction bits dropped per term
  localparam integer CORR_ACC_W = 32;
  localparam integer CORR_WORD_W = 2 * CORR_ACC_W;
  localparam integer CORR_SQ_W = 2 * VL_SAMPLE_W;
  localparam integer CORR_SQ_SUM_W = CORR_SQ_W + 1;
  localparam integer CORR_ENERGY_W = 48;
  localparam integer CORR_MAG_W = VL_CORDIC_W;
  localparam integer CORR_KEEP = VL_SAMPLE_W - 1;  // magnitude bits into the CORDIC
  localparam integer CORR_SHIFT_W = $clog2(CORR_ACC_W - CORR_KEEP + 1);

  // ===========================================================================
  // Sequence
  // ===========================================================================
  localparam integer CORR_STATE_W = 4;
  localparam [CORR_STATE_W-1:0] CORR_IDLE = 4'd0;
  localparam [CORR_STATE_W-1:0] CORR_LAGS = 4'd1;
  localparam [CORR_STATE_W-1:0] CORR_LAGS_DRAIN = 4'd2;
  localparam [CORR_STATE_W-1:0] CORR_UNLOAD = 4'd3;
  localparam [CORR_STATE_W-1:0] CORR_SCALE = 4'd4;
  localparam [CORR_STATE_W-1:0] CORR_SCAN = 4'd5;
  localparam [CORR_STATE_W-1:0] CORR_SCAN_WAIT = 4'd6;
  localparam [CORR_STATE_W-1:0] CORR_FETCH = 4'd7;
  localparam [CORR_STATE_W-1:0] CORR_FETCH_WAIT = 4'd8;
  localparam [CORR_STATE_W-1:0] CORR_ENERGY = 4'd9;
  localparam [CORR_STATE_W-1:0] CORR_ENERGY_DRAIN = 4'd10;
  localparam [CORR_STATE_W-1:0] CORR_FINISH = 4'd11;

  reg  [CORR_STATE_W-1:0] corr_state;
  reg  [  CORR_CNT_W-1:0] corr_cnt;
  reg  [CORR_GROUP_W-1:0] corr_group;
  reg  [     CORR_AW-1:0] corr_u_addr;
  reg  [     CORR_AW-1:0] corr_f_addr;
  reg  [    CORR_LAG_W:0] corr_mag_idx;

  wire                    corr_drained;

  assign corr_drained = (corr_cnt == CORR_DRAIN_END);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_state  <= CORR_IDLE;
      corr_cnt    <= {CORR_CNT_W{1'b0}};
      corr_group  <= {CORR_GROUP_W{1'b0}};
      corr_u_addr <= {CORR_AW{1'b0}};
      corr_f_addr <= {CORR_AW{1'b0}};
      corr_done   <= 1'b0;
    end else if (corr_stop) begin
      // the next start clears the sums
      corr_state <= CORR_IDLE;
      corr_done  <= 1'b0;
    end else begin
      corr_done <= 1'b0;
      case (corr_state)
        CORR_IDLE: begin
          corr_cnt    <= {CORR_CNT_W{1'b0}};
          corr_group  <= {CORR_GROUP_W{1'b0}};
          corr_u_addr <= CORR_U_FIRST;
          corr_f_addr <= CORR_F_FIRST;
          if (corr_start) corr_state <= CORR_LAGS;
        end

        // one f per cycle, u once the lag line is full
        CORR_LAGS: begin
          corr_cnt    <= corr_cnt + 1'b1;
          corr_f_addr <= corr_f_addr + 1'b1;
          if (corr_cnt >= CORR_FIRST_U_STEP) corr_u_addr <= corr_u_addr + 1'b1;
          if (corr_cnt == CORR_LAST_STEP) begin
            corr_state <= CORR_LAGS_DRAIN;
            corr_cnt   <= {CORR_CNT_W{1'b0}};
          end
        end
        CORR_LAGS_DRAIN: begin
          corr_cnt <= corr_cnt + 1'b1;
          if (corr_drained) begin
            corr_state <= CORR_UNLOAD;
            corr_cnt   <= {CORR_CNT_W{1'b0}};
          end
        end
        CORR_UNLOAD: begin
          corr_cnt <= corr_cnt + 1'b1;
          if (corr_cnt == CORR_LAST_UNLOAD) begin
            corr_cnt <= {CORR_CNT_W{1'b0}};
            corr_group <= corr_group + 1'b1;
            corr_u_addr <= CORR_U_FIRST;
            corr_f_addr <= CORR_F_FIRST + {{(CORR_AW - CORR_GROUP_W - CORR_PAR_LOG2) {1'b0}},
                                           corr_group + 1'b1, {CORR_PAR_LOG2{1'b0}}};
            if (corr_group == CORR_LAST_GROUP) corr_state <= CORR_SCALE;
            else corr_state <= CORR_LAGS;
          end
        end

        // magnitudes of all lags and the peak
        CORR_SCALE: begin
          corr_state <= CORR_SCAN;
        end
        CORR_SCAN: begin
          corr_cnt <= corr_cnt + 1'b1;
          if (corr_cnt == CORR_LAST_SCAN) corr_state <= CORR_SCAN_WAIT;
        end
        CORR_SCAN_WAIT: begin
          if (corr_mag_idx == CORR_SCAN_END) corr_state <= CORR_FETCH;
        end
        CORR_FETCH: begin
          corr_state <= CORR_FETCH_WAIT;
        end
        CORR_FETCH_WAIT: begin
          corr_cnt    <= {CORR_CNT_W{1'b0}};
          corr_f_addr <= CORR_F_FIRST + {{(CORR_AW - CORR_LAG_W) {1'b0}}, corr_lag};
          if (corr_edge) corr_state <= CORR_FINISH;
          else corr_state <= CORR_ENERGY;
        end

        // feedback energy at the peak lag
        CORR_ENERGY: begin
          corr_cnt    <= corr_cnt + 1'b1;
          corr_f_addr <= corr_f_addr + 1'b1;
          if (corr_cnt == CORR_LAST_ENERGY) begin
            corr_state <= CORR_ENERGY_DRAIN;
            corr_cnt   <= {CORR_CNT_W{1'b0}};
          end
        end
        CORR_ENERGY_DRAIN: begin
          corr_cnt <= corr_cnt + 1'b1;
          if (corr_drained) corr_state <= CORR_FINISH;
        end
        CORR_FINISH: begin
          corr_state <= CORR_IDLE;
          corr_done  <= 1'b1;
        end
        default: begin
          corr_state <= CORR_IDLE;
        end
      endcase
    end
  end

  assign corr_f_rd_en   = (corr_state == CORR_LAGS) || (corr_state == CORR_ENERGY);
  assign corr_f_rd_addr = corr_f_addr;
  assign corr_u_rd_en   = (corr_state == CORR_LAGS) && (corr_cnt >= CORR_FIRST_U_STEP);
  assign corr_u_rd_addr = corr_u_addr;

  // ===========================================================================
  // Read data valid
  // ===========================================================================
  reg corr_fv_s0;
  reg corr_uv_s0;
  reg corr_ev_s0;
  reg corr_mac_s1;
  reg corr_mac_s2;
  reg corr_mac_s3;
  reg corr_sqv_s1;
  reg corr_sqv_s2;
  reg corr_sqv_s3;
  reg corr_energy_s1;
  reg corr_energy_s2;
  reg corr_energy_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_fv_s0     <= 1'b0;
      corr_uv_s0     <= 1'b0;
      corr_ev_s0     <= 1'b0;
      corr_mac_s1    <= 1'b0;
      corr_mac_s2    <= 1'b0;
      corr_mac_s3    <= 1'b0;
      corr_sqv_s1    <= 1'b0;
      corr_sqv_s2    <= 1'b0;
      corr_sqv_s3    <= 1'b0;
      corr_energy_s1 <= 1'b0;
      corr_energy_s2 <= 1'b0;
      corr_energy_s3 <= 1'b0;
    end else begin
      corr_fv_s0     <= corr_f_rd_en;
      corr_uv_s0     <= corr_u_rd_en;
      corr_ev_s0     <= (corr_state == CORR_ENERGY);
      corr_mac_s1    <= corr_uv_s0;
      corr_mac_s2    <= corr_mac_s1;
      corr_mac_s3    <= corr_mac_s2;
      corr_sqv_s1    <= (corr_uv_s0 && (corr_group == {CORR_GROUP_W{1'b0}})) || corr_ev_s0;
      corr_sqv_s2    <= corr_sqv_s1;
      corr_sqv_s3    <= corr_sqv_s2;
      corr_energy_s1 <= corr_ev_s0;
      corr_energy_s2 <= corr_energy_s1;
      corr_energy_s3 <= corr_energy_s2;
    end
  end

  // ===========================================================================
  // Lag line
  // ===========================================================================
  // Entry i pairs f[n + 8 + 32*group + i] with u[n] in corr_u_s1.
  reg [CORR_PAR*CORR_RAW_W-1:0] corr_line_s1;
  reg [CORR_PAR*CORR_RAW_W-1:0] corr_cross_s1;
  reg [          CORR_IQ_W-1:0] corr_u_s1;

  always @(posedge clk) begin
    if (corr_fv_s0) begin
      corr_line_s1 <= {corr_f_data, corr_line_s1[CORR_PAR*CORR_RAW_W-1:CORR_RAW_W]};
    end
    corr_u_s1 <= corr_u_data;
  end

  // Second lag line for the cross products, so that each f register feeds
  // one multiplier. It shifts every cycle so that synthesis keeps it apart
  // from corr_line_s1. The two lines agree while the products are summed,
  // because f is read on every cycle of a pass.
  always @(posedge clk) begin
    corr_cross_s1 <= {corr_f_data, corr_cross_s1[CORR_PAR*CORR_RAW_W-1:CORR_RAW_W]};
  end

  // ===========================================================================
  // Lag products and accumulators
  // ===========================================================================
  wire [CORR_PAR*CORR_ACC_W-1:0] corr_acc_re_all;
  wire [CORR_PAR*CORR_ACC_W-1:0] corr_acc_im_all;
  wire [CORR_PAR*CORR_ACC_W-1:0] corr_shift_re_all;
  wire [CORR_PAR*CORR_ACC_W-1:0] corr_shift_im_all;
  wire [        CORR_WORD_W-1:0] corr_unload_word;
  wire                           corr_unloading;
  wire                           corr_clear;

  assign corr_unloading = (corr_state == CORR_UNLOAD);
  assign corr_clear = (corr_state == CORR_IDLE) && corr_start;

  // Unloading moves every sum one lag down and fills the top with zero
  assign corr_shift_re_all = {
    {CORR_ACC_W{1'b0}}, corr_acc_re_all[CORR_PAR*CORR_ACC_W-1:CORR_ACC_W]
  };
  assign corr_shift_im_all = {
    {CORR_ACC_W{1'b0}}, corr_acc_im_all[CORR_PAR*CORR_ACC_W-1:CORR_ACC_W]
  };
  assign corr_unload_word = {corr_acc_im_all[CORR_ACC_W-1:0], corr_acc_re_all[CORR_ACC_W-1:0]};

  genvar lag;
  generate
    for (lag = 0; lag < CORR_PAR; lag = lag + 1) begin : g_lag
      wire signed [VL_SAMPLE_W-1:0] corr_u_re;
      wire signed [VL_SAMPLE_W-1:0] corr_u_im;
      wire signed [   VL_ADC_W-1:0] corr_f_re;
      wire signed [   VL_ADC_W-1:0] corr_f_im;
      wire signed [   VL_ADC_W-1:0] corr_fx_re;
      wire signed [   VL_ADC_W-1:0] corr_fx_im;

      reg signed  [CORR_PROD_W-1:0] corr_rr_s2;
      reg signed  [CORR_PROD_W-1:0] corr_ii_s2;
      reg signed  [CORR_PROD_W-1:0] corr_ri_s2;
      reg signed  [CORR_PROD_W-1:0] corr_ir_s2;
      reg signed  [CORR_PAIR_W-1:0] corr_re_s3;
      reg signed  [CORR_PAIR_W-1:0] corr_im_s3;
      reg         [ CORR_ACC_W-1:0] corr_acc_re;
      reg         [ CORR_ACC_W-1:0] corr_acc_im;

      wire        [ CORR_ACC_W-1:0] corr_term_re;
      wire        [ CORR_ACC_W-1:0] corr_term_im;
      wire        [  CORR_DROP-1:0] corr_re_drop_unused;
      wire        [  CORR_DROP-1:0] corr_im_drop_unused;

      assign corr_u_re  = corr_u_s1[VL_SAMPLE_W-1:0];
      assign corr_u_im  = corr_u_s1[CORR_IQ_W-1:VL_SAMPLE_W];
      assign corr_f_re  = corr_line_s1[lag*CORR_RAW_W+:VL_ADC_W];
      assign corr_f_im  = corr_line_s1[lag*CORR_RAW_W+VL_ADC_W+:VL_ADC_W];
      assign corr_fx_re = corr_cross_s1[lag*CORR_RAW_W+:VL_ADC_W];
      assign corr_fx_im = corr_cross_s1[lag*CORR_RAW_W+VL_ADC_W+:VL_ADC_W];

      // conj(u) * f
      always @(posedge clk) begin
        corr_rr_s2 <= corr_u_re * corr_f_re;
        corr_ii_s2 <= corr_u_im * corr_f_im;
        corr_ri_s2 <= corr_u_re * corr_fx_im;
        corr_ir_s2 <= corr_u_im * corr_fx_re;
        corr_re_s3 <= corr_rr_s2 + corr_ii_s2;
        corr_im_s3 <= corr_ri_s2 - corr_ir_s2;
      end

      // Dropping nine bits keeps 1,024 terms inside 32 bits
      assign {corr_term_re, corr_re_drop_unused} = {
        {(CORR_ACC_W + CORR_DROP - CORR_PAIR_W) {corr_re_s3[CORR_PAIR_W-1]}}, corr_re_s3
      };
      assign {corr_term_im, corr_im_drop_unused} = {
        {(CORR_ACC_W + CORR_DROP - CORR_PAIR_W) {corr_im_s3[CORR_PAIR_W-1]}}, corr_im_s3
      };

      always @(posedge clk) begin
        if (corr_clear) begin
          corr_acc_re <= {CORR_ACC_W{1'b0}};
          corr_acc_im <= {CORR_ACC_W{1'b0}};
        end else if (corr_unloading) begin
          corr_acc_re <= corr_shift_re_all[lag*CORR_ACC_W+:CORR_ACC_W];
          corr_acc_im <= corr_shift_im_all[lag*CORR_ACC_W+:CORR_ACC_W];
        end else if (corr_mac_s3) begin
          corr_acc_re <= corr_acc_re + corr_term_re;
          corr_acc_im <= corr_acc_im + corr_term_im;
        end
      end

      assign corr_acc_re_all[lag*CORR_ACC_W+:CORR_ACC_W] = corr_acc_re;
      assign corr_acc_im_all[lag*CORR_ACC_W+:CORR_ACC_W] = corr_acc_im;
    end
  endgenerate

  // ===========================================================================
  // Lag store, one word per lag
  // ===========================================================================
  reg  [ CORR_LAG_W-1:0] corr_rd_addr;
  wire [CORR_WORD_W-1:0] corr_rd_data;
  wire                   corr_rd_en;

  assign corr_rd_en = (corr_state == CORR_SCAN) || (corr_state == CORR_FETCH);

  always @(*) begin
    if (corr_state == CORR_FETCH) corr_rd_addr = corr_lag;
    else corr_rd_addr = corr_cnt[CORR_LAG_W-1:0];
  end

  vl_ram_1r1w #(
      .DEPTH (VL_CAP_LAGS),
      .WIDTH (CORR_WORD_W),
      .ADDR_W(CORR_LAG_W)
  ) u_lag_store (
      .clk    (clk),
      .wr_en  (corr_unloading),
      .wr_addr({corr_group, corr_cnt[CORR_LAG_W-CORR_GROUP_W-1:0]}),
      .wr_data(corr_unload_word),
      .rd_en  (corr_rd_en),
      .rd_addr(corr_rd_addr),
      .rd_data(corr_rd_data)
  );

  // ===========================================================================
  // Common scale for the CORDIC
  // ===========================================================================
  // The OR of every component, ones' complemented when negative, has its top
  // bit where the largest component has. One shift brings that component to
  // 15 magnitude bits and keeps the lags comparable.
  reg  [  CORR_ACC_W-1:0] corr_span;
  reg  [CORR_SHIFT_W-1:0] corr_shift;

  wire [  CORR_ACC_W-1:0] corr_span_re;
  wire [  CORR_ACC_W-1:0] corr_span_im;

  assign corr_span_re = corr_unload_word[CORR_ACC_W-1:0] ^
      {CORR_ACC_W{corr_unload_word[CORR_ACC_W-1]}};
  assign corr_span_im = corr_unload_word[CORR_WORD_W-1:CORR_ACC_W] ^
      {CORR_ACC_W{corr_unload_word[CORR_WORD_W-1]}};

  function [CORR_SHIFT_W-1:0] corr_shift_of;
    input [CORR_ACC_W-1:0] span;
    integer bit_index;
    begin
      corr_shift_of = {CORR_SHIFT_W{1'b0}};
      for (bit_index = CORR_KEEP; bit_index < CORR_ACC_W; bit_index = bit_index + 1) begin
        if (span[bit_index])
          corr_shift_of = bit_index[CORR_SHIFT_W-1:0] - CORR_KEEP[CORR_SHIFT_W-1:0] + 1'b1;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_span  <= {CORR_ACC_W{1'b0}};
      corr_shift <= {CORR_SHIFT_W{1'b0}};
    end else if (corr_clear) begin
      corr_span <= {CORR_ACC_W{1'b0}};
    end else if (corr_unloading) begin
      corr_span <= corr_span | corr_span_re | corr_span_im;
    end else if (corr_state == CORR_SCALE) begin
      corr_shift <= corr_shift_of(corr_span);
    end
  end

  // ===========================================================================
  // Magnitudes
  // ===========================================================================
  reg         [         CORR_SCAN_LAT-1:0] corr_scan_line;
  reg         [           VL_SAMPLE_W-1:0] corr_cordic_re;
  reg         [           VL_SAMPLE_W-1:0] corr_cordic_im;
  wire signed [            CORR_ACC_W-1:0] corr_scaled_re;
  wire signed [            CORR_ACC_W-1:0] corr_scaled_im;
  wire        [CORR_ACC_W-VL_SAMPLE_W-1:0] corr_scaled_re_unused;
  wire        [CORR_ACC_W-VL_SAMPLE_W-1:0] corr_scaled_im_unused;
  wire        [           VL_SAMPLE_W-1:0] corr_cordic_re_in;
  wire        [           VL_SAMPLE_W-1:0] corr_cordic_im_in;
  wire        [            CORR_MAG_W-1:0] corr_mag;
  wire        [            VL_ANGLE_W-1:0] corr_phase_unused;
  wire                                     corr_mag_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_scan_line <= {CORR_SCAN_LAT{1'b0}};
    end else begin
      corr_scan_line <= {corr_scan_line[CORR_SCAN_LAT-2:0], corr_state == CORR_SCAN};
    end
  end

  assign corr_scaled_re = $signed(corr_rd_data[CORR_ACC_W-1:0]) >>> corr_shift;
  assign corr_scaled_im = $signed(corr_rd_data[CORR_WORD_W-1:CORR_ACC_W]) >>> corr_shift;
  assign {corr_scaled_re_unused, corr_cordic_re_in} = corr_scaled_re;
  assign {corr_scaled_im_unused, corr_cordic_im_in} = corr_scaled_im;
  assign corr_mag_valid = corr_scan_line[CORR_SCAN_LAT-1];

  always @(posedge clk) begin
    corr_cordic_re <= corr_cordic_re_in;
    corr_cordic_im <= corr_cordic_im_in;
  end

  vl_cordic_vec u_cordic (
      .clk         (clk),
      .cordic_in_i (corr_cordic_re),
      .cordic_in_q (corr_cordic_im),
      .cordic_mag  (corr_mag),
      .cordic_phase(corr_phase_unused)
  );

  // ===========================================================================
  // Peak and neighbours
  // ===========================================================================
  // The first strictly larger magnitude wins, so a tie keeps the lower lag.
  reg  [CORR_MAG_W-1:0] corr_mag_prev;
  reg                   corr_want_c;
  wire                  corr_new_peak;

  assign corr_new_peak = (corr_mag_idx == {(CORR_LAG_W + 1) {1'b0}}) || (corr_mag > corr_mag_b);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_mag_idx  <= {(CORR_LAG_W + 1) {1'b0}};
      corr_lag      <= {CORR_LAG_W{1'b0}};
      corr_mag_a    <= {CORR_MAG_W{1'b0}};
      corr_mag_b    <= {CORR_MAG_W{1'b0}};
      corr_mag_c    <= {CORR_MAG_W{1'b0}};
      corr_mag_prev <= {CORR_MAG_W{1'b0}};
      corr_want_c   <= 1'b0;
    end else if (corr_clear) begin
      corr_mag_idx <= {(CORR_LAG_W + 1) {1'b0}};
      corr_want_c  <= 1'b0;
    end else if (corr_mag_valid) begin
      corr_mag_idx  <= corr_mag_idx + 1'b1;
      corr_mag_prev <= corr_mag;
      if (corr_new_peak) begin
        corr_lag    <= corr_mag_idx[CORR_LAG_W-1:0];
        corr_mag_a  <= corr_mag_prev;
        corr_mag_b  <= corr_mag;
        corr_want_c <= 1'b1;
      end else if (corr_want_c) begin
        corr_mag_c  <= corr_mag;
        corr_want_c <= 1'b0;
      end
    end
  end

  assign corr_edge = (corr_lag == {CORR_LAG_W{1'b0}}) || (corr_lag == CORR_LAG_MAX);

  // ===========================================================================
  // Complex sum at the peak
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_peak_re <= {CORR_ACC_W{1'b0}};
      corr_peak_im <= {CORR_ACC_W{1'b0}};
    end else if (corr_state == CORR_FETCH_WAIT) begin
      corr_peak_re <= corr_rd_data[CORR_ACC_W-1:0];
      corr_peak_im <= corr_rd_data[CORR_WORD_W-1:CORR_ACC_W];
    end
  end

  // ===========================================================================
  // Energies: u over the window, then f at the peak lag
  // ===========================================================================
  reg signed [  VL_SAMPLE_W-1:0] corr_sq_re_s1;
  reg signed [  VL_SAMPLE_W-1:0] corr_sq_im_s1;
  reg signed [    CORR_SQ_W-1:0] corr_sq_re_s2;
  reg signed [    CORR_SQ_W-1:0] corr_sq_im_s2;
  reg        [CORR_SQ_SUM_W-1:0] corr_sq_s3;

  wire       [   CORR_RAW_W-1:0] corr_f_newest;

  assign corr_f_newest = corr_line_s1[CORR_PAR*CORR_RAW_W-1-:CORR_RAW_W];

  always @(*) begin
    if (corr_energy_s1) begin
      corr_sq_re_s1 = {
        {(VL_SAMPLE_W - VL_ADC_W) {corr_f_newest[VL_ADC_W-1]}}, corr_f_newest[VL_ADC_W-1:0]
      };
      corr_sq_im_s1 = {
        {(VL_SAMPLE_W - VL_ADC_W) {corr_f_newest[CORR_RAW_W-1]}},
        corr_f_newest[CORR_RAW_W-1:VL_ADC_W]
      };
    end else begin
      corr_sq_re_s1 = corr_u_s1[VL_SAMPLE_W-1:0];
      corr_sq_im_s1 = corr_u_s1[CORR_IQ_W-1:VL_SAMPLE_W];
    end
  end

  always @(posedge clk) begin
    corr_sq_re_s2 <= corr_sq_re_s1 * corr_sq_re_s1;
    corr_sq_im_s2 <= corr_sq_im_s1 * corr_sq_im_s1;
    corr_sq_s3    <= {1'b0, corr_sq_re_s2} + {1'b0, corr_sq_im_s2};
  end

  vl_cap_acc #(
      .IN_W (CORR_SQ_SUM_W + 1),
      .ACC_W(CORR_ENERGY_W),
      .LO_W (CORR_ENERGY_W / 2)
  ) u_u_energy (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_clear(corr_clear),
      .acc_en   (corr_sqv_s3 & ~corr_energy_s3),
      .acc_in   ({1'b0, corr_sq_s3}),
      .acc_sum  (corr_u_energy)
  );

  vl_cap_acc #(
      .IN_W (CORR_SQ_SUM_W + 1),
      .ACC_W(CORR_ENERGY_W),
      .LO_W (CORR_ENERGY_W / 2)
  ) u_f_energy (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_clear(corr_clear),
      .acc_en   (corr_sqv_s3 & corr_energy_s3),
      .acc_in   ({1'b0, corr_sq_s3}),
      .acc_sum  (corr_f_energy)
  );

endmodule
