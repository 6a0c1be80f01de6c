// ============================================================================
// vl_fsc_meas.v : per-carrier signal and noise power per frame
// ============================================================================
module vl_fsc_meas #(
    parameter integer NUM_CARRIERS = 8
) (
    input wire clk,
    input wire rst_n,

    // frame starts
    input wire       seq_frame_start,
    input wire [4:0] reg_frame_log2,

    // pass-2 output slot and removed signal
    input wire [15:0] cpg_y_i,
    input wire [15:0] cpg_y_q,
    input wire [17:0] cpg_r_i,
    input wire [17:0] cpg_r_q,

    // carriers in force
    input wire [NUM_CARRIERS*32-1:0] reg_act_freq,
    input wire [ NUM_CARRIERS*2-1:0] reg_act_class,
    input wire [   NUM_CARRIERS-1:0] reg_act_enable,

    // frame sums, held until the next meas_done
    output reg                       meas_done,
    output reg [NUM_CARRIERS*48-1:0] meas_acc_x,
    output reg [NUM_CARRIERS*48-1:0] meas_acc_r,
    output reg [   NUM_CARRIERS-1:0] meas_enable,
    output reg [ NUM_CARRIERS*2-1:0] meas_class,
    output reg [                4:0] meas_log2
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer MEAS_FRAC = 14;
  localparam integer MEAS_PROD_W = 2 * VL_SAMPLE_W;
  localparam integer MEAS_SUM_W = MEAS_PROD_W + 1;
  localparam integer MEAS_HALF_W = VL_FSC_CIC_W / 2;
  localparam integer MEAS_ACC_HALF = VL_FSC_ACC_W / 2;
  localparam integer MEAS_SQ_W = 2 * VL_SAMPLE_W;
  localparam integer MEAS_SQ_HIGH = MEAS_SQ_W - MEAS_ACC_HALF;
  localparam integer MEAS_CHANNELS = 4;
  localparam integer MEAS_J_W = VL_FRAME_CNT_W;
  localparam integer MEAS_DEC_W = VL_FSC_DEC_MAX;
  localparam integer MEAS_CLS_W = VL_CLASS_W;
  localparam integer MEAS_LOG2_W = 5;

  // The lead count is loaded at edge F-1 and slot F is at the ports in the
  // cycle after edge F + VL_CAP_LEAD, the same count as the capture start.
  localparam integer MEAS_LEAD = VL_CAP_LEAD + 1;
  localparam integer MEAS_LEAD_W = $clog2(MEAS_LEAD + 1);
  localparam [MEAS_LEAD_W-1:0] MEAS_LEAD_LOAD = MEAS_LEAD[MEAS_LEAD_W-1:0];
  localparam [MEAS_LEAD_W-1:0] MEAS_LEAD_LAST = {{(MEAS_LEAD_W - 1) {1'b0}}, 1'b1};

  // The last product of a frame reaches its sum 22 cycles after the next
  // frame's first slot enters stage 0. The sums are copied out 10 cycles later.
  localparam integer MEAS_DRAIN = 32;
  localparam integer MEAS_DRAIN_W = $clog2(MEAS_DRAIN + 1);
  localparam [MEAS_DRAIN_W-1:0] MEAS_DRAIN_LOAD = MEAS_DRAIN[MEAS_DRAIN_W-1:0];
  localparam [MEAS_DRAIN_W-1:0] MEAS_DRAIN_LAST = {{(MEAS_DRAIN_W - 1) {1'b0}}, 1'b1};

  localparam [MEAS_J_W-1:0] MEAS_SETTLE = VL_FSC_SETTLE[MEAS_J_W-1:0];

  // The phase starts half a table step ahead, so its top ten bits are the
  // rounded table index.
  localparam [VL_FREQ_W-1:0] MEAS_PHASE_INIT = 1 << (VL_FREQ_W - VL_SINCOS_AW - 1);

  localparam [VL_SAMPLE_W-1:0] MEAS_MAX = {1'b0, {(VL_SAMPLE_W - 1) {1'b1}}};
  localparam [VL_SAMPLE_W-1:0] MEAS_MIN = {1'b1, {(VL_SAMPLE_W - 1) {1'b0}}};

  // per-carrier sequence after a decimated output, one bit per cycle
  localparam integer MEAS_STEP_COMB = 0;  // steps 0..5, comb halves
  localparam integer MEAS_STEP_SCALE = 6;
  localparam integer MEAS_STEP_SQUARE = 7;  // steps 7..10, one operand each
  localparam integer MEAS_STEPS = 12;

  // comb subtrahend, one-hot over the history registers
  localparam integer MEAS_HIST_SEL = 3;
  localparam [MEAS_HIST_SEL-1:0] MEAS_SEL_NONE = 3'b000;
  localparam [MEAS_HIST_SEL-1:0] MEAS_SEL_HIST1 = 3'b001;
  localparam [MEAS_HIST_SEL-1:0] MEAS_SEL_HIST2 = 3'b010;
  localparam [MEAS_HIST_SEL-1:0] MEAS_SEL_HIST3 = 3'b100;

  // ---------------------------------------------------------------------------
  // Frame lead
  // ---------------------------------------------------------------------------
  reg                   meas_lead_on;
  reg [MEAS_LEAD_W-1:0] meas_lead_cnt;
  reg                   meas_slot0;
  reg                   meas_boot;
  reg [MEAS_LOG2_W-1:0] meas_lead_log2;

  // Reset stands for the frame start of slot 0, so the count starts loaded.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_lead_on   <= 1'b1;
      meas_lead_cnt  <= MEAS_LEAD_LOAD;
      meas_slot0     <= 1'b0;
      meas_boot      <= 1'b1;
      meas_lead_log2 <= {MEAS_LOG2_W{1'b0}};
    end else begin
      meas_boot  <= 1'b0;
      meas_slot0 <= meas_lead_on && (meas_lead_cnt == MEAS_LEAD_LAST);

      if (seq_frame_start) begin
        meas_lead_on  <= 1'b1;
        meas_lead_cnt <= MEAS_LEAD_LOAD;
      end else if (meas_lead_on) begin
        if (meas_lead_cnt == MEAS_LEAD_LAST) meas_lead_on <= 1'b0;
        else meas_lead_cnt <= meas_lead_cnt - 1'b1;
      end

      if (seq_frame_start || meas_boot) meas_lead_log2 <= reg_frame_log2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0: slot index and frame settings
  // ---------------------------------------------------------------------------
  reg                        meas_first_s0;
  reg                        meas_started;
  reg  [       MEAS_J_W-1:0] meas_j_s0;

  reg  [NUM_CARRIERS*32-1:0] meas_freq;
  reg  [ NUM_CARRIERS*2-1:0] meas_class_cur;
  reg  [   NUM_CARRIERS-1:0] meas_enable_cur;
  reg  [    MEAS_LOG2_W-1:0] meas_log2_cur;
  reg  [ NUM_CARRIERS*2-1:0] meas_class_prev;
  reg  [   NUM_CARRIERS-1:0] meas_enable_prev;
  reg  [    MEAS_LOG2_W-1:0] meas_log2_prev;

  reg  [    VL_SAMPLE_W-1:0] meas_x_i_s0;
  reg  [    VL_SAMPLE_W-1:0] meas_x_q_s0;
  reg  [   VL_REMOVED_W-1:0] meas_r_i_s0;
  reg  [   VL_REMOVED_W-1:0] meas_r_q_s0;

  wire                       meas_settled_s0;

  assign meas_settled_s0 = (meas_j_s0 >= MEAS_SETTLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_first_s0    <= 1'b0;
      meas_started     <= 1'b0;
      meas_j_s0        <= {MEAS_J_W{1'b0}};
      meas_freq        <= {(NUM_CARRIERS * VL_FREQ_W) {1'b0}};
      meas_class_cur   <= {(NUM_CARRIERS * MEAS_CLS_W) {1'b0}};
      meas_enable_cur  <= {NUM_CARRIERS{1'b0}};
      meas_log2_cur    <= {MEAS_LOG2_W{1'b0}};
      meas_class_prev  <= {(NUM_CARRIERS * MEAS_CLS_W) {1'b0}};
      meas_enable_prev <= {NUM_CARRIERS{1'b0}};
      meas_log2_prev   <= {MEAS_LOG2_W{1'b0}};
    end else begin
      meas_first_s0 <= meas_slot0;
      meas_j_s0     <= meas_slot0 ? {MEAS_J_W{1'b0}} : meas_j_s0 + 1'b1;

      if (meas_slot0) begin
        meas_started     <= 1'b1;
        meas_freq        <= reg_act_freq;
        meas_class_cur   <= reg_act_class;
        meas_enable_cur  <= reg_act_enable;
        meas_log2_cur    <= meas_lead_log2;
        meas_class_prev  <= meas_class_cur;
        meas_enable_prev <= meas_enable_cur;
        meas_log2_prev   <= meas_log2_cur;
      end
    end
  end

  // The CFR input equals the pass-1 input and fits 16 bits, so the sum is
  // taken modulo 2^16. It is formed on the way in because a plain copy of
  // the pass-2 output is merged by synthesis with the capture unit's u
  // register, which also drives the u memories.
  always @(posedge clk) begin
    meas_x_i_s0 <= cpg_y_i + cpg_r_i[VL_SAMPLE_W-1:0];
    meas_x_q_s0 <= cpg_y_q + cpg_r_q[VL_SAMPLE_W-1:0];
    meas_r_i_s0 <= cpg_r_i;
    meas_r_q_s0 <= cpg_r_q;
  end

  // ---------------------------------------------------------------------------
  // Slot flags along the pipeline
  // ---------------------------------------------------------------------------
  // Bit k of the first-slot pipe belongs to stage k, bit k of the other
  // pipes to stage k + 1.
  localparam integer MEAS_FLAG_DEPTH = 9;

  reg [MEAS_FLAG_DEPTH-1:0] meas_first_pipe;
  reg [MEAS_FLAG_DEPTH-2:0] meas_settled_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_first_pipe   <= {MEAS_FLAG_DEPTH{1'b0}};
      meas_settled_pipe <= {(MEAS_FLAG_DEPTH - 1) {1'b0}};
    end else begin
      meas_first_pipe   <= {meas_first_pipe[MEAS_FLAG_DEPTH-2:0], meas_slot0};
      meas_settled_pipe <= {meas_settled_pipe[MEAS_FLAG_DEPTH-3:0], meas_settled_s0};
    end
  end

  // A decimated output at stage 8 belongs to the previous frame when a newer
  // first slot is still in stages 0 to 7, because the settings have moved on.
  wire meas_old_s8;

  assign meas_old_s8 = |meas_first_pipe[7:0];

  // ---------------------------------------------------------------------------
  // Stage 1: CFR input and saturated removed signal
  // ---------------------------------------------------------------------------
  reg [VL_SAMPLE_W-1:0] meas_x_i_s1;
  reg [VL_SAMPLE_W-1:0] meas_x_q_s1;
  reg [VL_SAMPLE_W-1:0] meas_rs_i_s1;
  reg [VL_SAMPLE_W-1:0] meas_rs_q_s1;

  function [VL_SAMPLE_W-1:0] meas_sat_removed;
    input [VL_REMOVED_W-1:0] value;
    begin
      if (value[VL_REMOVED_W-1:VL_SAMPLE_W-1] == {(VL_REMOVED_W - VL_SAMPLE_W + 1) {1'b0}} ||
          value[VL_REMOVED_W-1:VL_SAMPLE_W-1] == {(VL_REMOVED_W - VL_SAMPLE_W + 1) {1'b1}})
        meas_sat_removed = value[VL_SAMPLE_W-1:0];
      else if (value[VL_REMOVED_W-1]) meas_sat_removed = MEAS_MIN;
      else meas_sat_removed = MEAS_MAX;
    end
  endfunction

  always @(posedge clk) begin
    meas_x_i_s1  <= meas_x_i_s0;
    meas_x_q_s1  <= meas_x_q_s0;
    meas_rs_i_s1 <= meas_sat_removed(meas_r_i_s0);
    meas_rs_q_s1 <= meas_sat_removed(meas_r_q_s0);
  end

  // Scale of a comb output, C3 >>> shift saturated to 16 bits
  function [VL_SAMPLE_W-1:0] meas_sat_cic;
    input [VL_FSC_CIC_W-1:0] value;
    input integer shift;
    reg [VL_FSC_CIC_W-1:0] shifted;
    begin
      shifted = $signed(value) >>> shift;
      if (shifted[VL_FSC_CIC_W-1:VL_SAMPLE_W-1] == {(VL_FSC_CIC_W - VL_SAMPLE_W + 1) {1'b0}} ||
          shifted[VL_FSC_CIC_W-1:VL_SAMPLE_W-1] == {(VL_FSC_CIC_W - VL_SAMPLE_W + 1) {1'b1}})
        meas_sat_cic = shifted[VL_SAMPLE_W-1:0];
      else if (shifted[VL_FSC_CIC_W-1]) meas_sat_cic = MEAS_MIN;
      else meas_sat_cic = MEAS_MAX;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 2: table read
  // ---------------------------------------------------------------------------
  reg signed [VL_SAMPLE_W-1:0] meas_x_i_s2;
  reg signed [VL_SAMPLE_W-1:0] meas_x_q_s2;
  reg signed [VL_SAMPLE_W-1:0] meas_rs_i_s2;
  reg signed [VL_SAMPLE_W-1:0] meas_rs_q_s2;

  always @(posedge clk) begin
    meas_x_i_s2  <= meas_x_i_s1;
    meas_x_q_s2  <= meas_x_q_s1;
    meas_rs_i_s2 <= meas_rs_i_s1;
    meas_rs_q_s2 <= meas_rs_q_s1;
  end

  // ---------------------------------------------------------------------------
  // Carriers
  // ---------------------------------------------------------------------------
  wire [NUM_CARRIERS*VL_FSC_ACC_W-1:0] meas_sum_x;
  wire [NUM_CARRIERS*VL_FSC_ACC_W-1:0] meas_sum_r;

  reg                                  meas_clear;

  genvar car;
  genvar ch;
  generate
    for (car = 0; car < NUM_CARRIERS; car = car + 1) begin : g_car

      // -----------------------------------------------------------------------
      // Settings of the carrier
      // -----------------------------------------------------------------------
      wire [ VL_FREQ_W-1:0] meas_car_freq;
      wire [MEAS_CLS_W-1:0] meas_car_class;
      wire [MEAS_CLS_W-1:0] meas_car_class_prev;
      wire                  meas_car_enable;
      wire                  meas_car_enable_prev;
      wire [MEAS_DEC_W-1:0] meas_dec_mask;

      assign meas_car_freq        = meas_freq[VL_FREQ_W*car+:VL_FREQ_W];
      assign meas_car_class       = meas_class_cur[MEAS_CLS_W*car+:MEAS_CLS_W];
      assign meas_car_class_prev  = meas_class_prev[MEAS_CLS_W*car+:MEAS_CLS_W];
      assign meas_car_enable      = meas_enable_cur[car];
      assign meas_car_enable_prev = meas_enable_prev[car];
      assign meas_dec_mask        = {MEAS_DEC_W{1'b1}} >> meas_car_class;

      // -----------------------------------------------------------------------
      // Decimation flags, stages 1 to 8
      // -----------------------------------------------------------------------
      reg [MEAS_FLAG_DEPTH-2:0] meas_dec_pipe;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          meas_dec_pipe <= {(MEAS_FLAG_DEPTH - 1) {1'b0}};
        end else begin
          meas_dec_pipe <= {
            meas_dec_pipe[MEAS_FLAG_DEPTH-3:0],
            ((meas_j_s0[MEAS_DEC_W-1:0] & meas_dec_mask) == meas_dec_mask)
          };
        end
      end

      // -----------------------------------------------------------------------
      // Stage 1: phase, stage 2: cosine and sine
      // -----------------------------------------------------------------------
      reg  [  VL_FREQ_W-1:0] meas_phase_s1;
      wire [VL_SINCOS_W-1:0] meas_cos_s2;
      wire [VL_SINCOS_W-1:0] meas_sin_s2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          meas_phase_s1 <= {VL_FREQ_W{1'b0}};
        end else if (meas_first_s0) begin
          meas_phase_s1 <= MEAS_PHASE_INIT;
        end else begin
          meas_phase_s1 <= meas_phase_s1 + meas_car_freq;
        end
      end

      vl_sincos_rom u_sincos_rom (
          .clk     (clk),
          .rom_addr(meas_phase_s1[VL_FREQ_W-1-:VL_SINCOS_AW]),
          .rom_cos (meas_cos_s2),
          .rom_sin (meas_sin_s2)
      );

      // -----------------------------------------------------------------------
      // Stage 3: operand copies, stage 4: downmix products
      // -----------------------------------------------------------------------
      // Each carrier takes its own copy of the sample and of the table words,
      // so no register drives more than two multipliers. The copies are kept
      // apart in synthesis, which would otherwise join the equal registers.
      (* keep *)reg signed [VL_SAMPLE_W-1:0] meas_x_i_s3;
      (* keep *)reg signed [VL_SAMPLE_W-1:0] meas_x_q_s3;
      (* keep *)reg signed [VL_SAMPLE_W-1:0] meas_rs_i_s3;
      (* keep *)reg signed [VL_SAMPLE_W-1:0] meas_rs_q_s3;
      (* keep *)reg signed [VL_SINCOS_W-1:0] meas_cos_x_s3;
      (* keep *)reg signed [VL_SINCOS_W-1:0] meas_sin_x_s3;
      (* keep *)reg signed [VL_SINCOS_W-1:0] meas_cos_r_s3;
      (* keep *)reg signed [VL_SINCOS_W-1:0] meas_sin_r_s3;

      reg signed [MEAS_PROD_W-1:0] meas_xc_i_s4;
      reg signed [MEAS_PROD_W-1:0] meas_xs_q_s4;
      reg signed [MEAS_PROD_W-1:0] meas_xc_q_s4;
      reg signed [MEAS_PROD_W-1:0] meas_xs_i_s4;
      reg signed [MEAS_PROD_W-1:0] meas_rc_i_s4;
      reg signed [MEAS_PROD_W-1:0] meas_rs_q_s4;
      reg signed [MEAS_PROD_W-1:0] meas_rc_q_s4;
      reg signed [MEAS_PROD_W-1:0] meas_rs_i_s4;

      always @(posedge clk) begin
        meas_x_i_s3   <= meas_x_i_s2;
        meas_x_q_s3   <= meas_x_q_s2;
        meas_rs_i_s3  <= meas_rs_i_s2;
        meas_rs_q_s3  <= meas_rs_q_s2;
        meas_cos_x_s3 <= meas_cos_s2;
        meas_sin_x_s3 <= meas_sin_s2;
        meas_cos_r_s3 <= meas_cos_s2;
        meas_sin_r_s3 <= meas_sin_s2;
      end

      always @(posedge clk) begin
        meas_xc_i_s4 <= meas_x_i_s3 * meas_cos_x_s3;
        meas_xs_q_s4 <= meas_x_q_s3 * meas_sin_x_s3;
        meas_xc_q_s4 <= meas_x_q_s3 * meas_cos_x_s3;
        meas_xs_i_s4 <= meas_x_i_s3 * meas_sin_x_s3;
        meas_rc_i_s4 <= meas_rs_i_s3 * meas_cos_r_s3;
        meas_rs_q_s4 <= meas_rs_q_s3 * meas_sin_r_s3;
        meas_rc_q_s4 <= meas_rs_q_s3 * meas_cos_r_s3;
        meas_rs_i_s4 <= meas_rs_i_s3 * meas_sin_r_s3;
      end

      // -----------------------------------------------------------------------
      // Stage 5: downmix sums, truncated
      // -----------------------------------------------------------------------
      wire signed [MEAS_SUM_W-1:0] meas_x_re_sum;
      wire signed [MEAS_SUM_W-1:0] meas_x_im_sum;
      wire signed [MEAS_SUM_W-1:0] meas_r_re_sum;
      wire signed [MEAS_SUM_W-1:0] meas_r_im_sum;

      assign meas_x_re_sum = meas_xc_i_s4 + meas_xs_q_s4;
      assign meas_x_im_sum = meas_xc_q_s4 - meas_xs_i_s4;
      assign meas_r_re_sum = meas_rc_i_s4 + meas_rs_q_s4;
      assign meas_r_im_sum = meas_rc_q_s4 - meas_rs_i_s4;

      // -----------------------------------------------------------------------
      // Decimated output of the carrier
      // -----------------------------------------------------------------------
      reg                   meas_fresh;
      reg                   meas_ev_first;
      reg                   meas_ev_count;
      reg  [MEAS_CLS_W-1:0] meas_ev_class;
      reg  [MEAS_STEPS-1:0] meas_step;

      wire                  meas_step_start;
      wire                  meas_ev_first_next;
      wire [MEAS_STEPS-1:0] meas_step_next;

      assign meas_step_start    = meas_dec_pipe[7] && !meas_first_pipe[8];
      assign meas_step_next     = {meas_step[MEAS_STEPS-2:0], meas_step_start};
      assign meas_ev_first_next = meas_step_start ? meas_fresh : meas_ev_first;

      // The comb history is cleared by the frame's first slot reaching stage
      // 8, so the frame's first output sees zeros before it.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          meas_fresh    <= 1'b1;
          meas_ev_first <= 1'b0;
          meas_ev_count <= 1'b0;
          meas_ev_class <= {MEAS_CLS_W{1'b0}};
          meas_step     <= {MEAS_STEPS{1'b0}};
        end else begin
          if (meas_first_pipe[8]) begin
            meas_fresh <= 1'b1;
          end else if (meas_dec_pipe[7]) begin
            meas_fresh <= 1'b0;
            meas_ev_first <= meas_fresh;
            meas_ev_class <= meas_old_s8 ? meas_car_class_prev : meas_car_class;
            meas_ev_count <= meas_settled_pipe[7] &&
                             (meas_old_s8 ? meas_car_enable_prev : meas_car_enable);
          end

          meas_step <= meas_step_next;
        end
      end

      // -----------------------------------------------------------------------
      // Channels: integrators, combs and scale
      // -----------------------------------------------------------------------
      wire [MEAS_CHANNELS*VL_SAMPLE_W-1:0] meas_out;

      for (ch = 0; ch < MEAS_CHANNELS; ch = ch + 1) begin : g_ch
        // Stage 5: downmix sum of the channel, truncated
        wire [                       MEAS_SUM_W-1:0] meas_mix_sum;
        wire [                     VL_FSC_MIX_W-1:0] meas_mix;
        wire [MEAS_SUM_W-VL_FSC_MIX_W-MEAS_FRAC-1:0] meas_mix_sign_unused;
        wire [                        MEAS_FRAC-1:0] meas_mix_frac_unused;
        reg  [                     VL_FSC_MIX_W-1:0] meas_mix_s5;

        assign meas_mix_sum = (ch == 0) ? meas_x_re_sum :
                              (ch == 1) ? meas_x_im_sum :
                              (ch == 2) ? meas_r_re_sum : meas_r_im_sum;
        assign {meas_mix_sign_unused, meas_mix, meas_mix_frac_unused} = meas_mix_sum;

        always @(posedge clk) begin
          meas_mix_s5 <= meas_mix;
        end

        // Integrators in two halves, each upper half one cycle behind its
        // lower half with the carry registered between them
        reg  [MEAS_HALF_W-1:0] meas_i1_lo;
        reg  [MEAS_HALF_W-1:0] meas_i1_hi;
        reg  [MEAS_HALF_W-1:0] meas_i2_lo;
        reg  [MEAS_HALF_W-1:0] meas_i2_hi;
        reg  [MEAS_HALF_W-1:0] meas_i3_lo;
        reg  [MEAS_HALF_W-1:0] meas_i3_hi;
        reg                    meas_i1_carry;
        reg                    meas_i2_carry;
        reg                    meas_i3_carry;
        reg                    meas_mix_sign_s6;

        wire [MEAS_HALF_W-1:0] meas_mix_lo;
        wire [MEAS_HALF_W-1:0] meas_mix_hi;
        wire [  MEAS_HALF_W:0] meas_i1_lo_sum;
        wire [  MEAS_HALF_W:0] meas_i2_lo_sum;
        wire [  MEAS_HALF_W:0] meas_i3_lo_sum;
        wire [MEAS_HALF_W-1:0] meas_i1_lo_base;
        wire [MEAS_HALF_W-1:0] meas_i1_hi_base;
        wire [MEAS_HALF_W-1:0] meas_i2_lo_base;
        wire [MEAS_HALF_W-1:0] meas_i2_hi_base;
        wire [MEAS_HALF_W-1:0] meas_i3_lo_base;
        wire [MEAS_HALF_W-1:0] meas_i3_hi_base;

        assign meas_mix_lo = {
          {(MEAS_HALF_W - VL_FSC_MIX_W) {meas_mix_s5[VL_FSC_MIX_W-1]}}, meas_mix_s5
        };
        assign meas_mix_hi = {MEAS_HALF_W{meas_mix_sign_s6}};

        assign meas_i1_lo_base = meas_first_pipe[5] ? {MEAS_HALF_W{1'b0}} : meas_i1_lo;
        assign meas_i1_hi_base = meas_first_pipe[6] ? {MEAS_HALF_W{1'b0}} : meas_i1_hi;
        assign meas_i2_lo_base = meas_first_pipe[6] ? {MEAS_HALF_W{1'b0}} : meas_i2_lo;
        assign meas_i2_hi_base = meas_first_pipe[7] ? {MEAS_HALF_W{1'b0}} : meas_i2_hi;
        assign meas_i3_lo_base = meas_first_pipe[7] ? {MEAS_HALF_W{1'b0}} : meas_i3_lo;
        assign meas_i3_hi_base = meas_first_pipe[8] ? {MEAS_HALF_W{1'b0}} : meas_i3_hi;

        assign meas_i1_lo_sum = {1'b0, meas_i1_lo_base} + {1'b0, meas_mix_lo};
        assign meas_i2_lo_sum = {1'b0, meas_i2_lo_base} + {1'b0, meas_i1_lo};
        assign meas_i3_lo_sum = {1'b0, meas_i3_lo_base} + {1'b0, meas_i2_lo};

        always @(posedge clk) begin
          meas_mix_sign_s6 <= meas_mix_s5[VL_FSC_MIX_W-1];
          {meas_i1_carry, meas_i1_lo} <= meas_i1_lo_sum;
          {meas_i2_carry, meas_i2_lo} <= meas_i2_lo_sum;
          {meas_i3_carry, meas_i3_lo} <= meas_i3_lo_sum;
          meas_i1_hi <= meas_i1_hi_base + meas_mix_hi + {{(MEAS_HALF_W - 1) {1'b0}}, meas_i1_carry};
          meas_i2_hi <= meas_i2_hi_base + meas_i1_hi + {{(MEAS_HALF_W - 1) {1'b0}}, meas_i2_carry};
          meas_i3_hi <= meas_i3_hi_base + meas_i2_hi + {{(MEAS_HALF_W - 1) {1'b0}}, meas_i3_carry};
        end

        // The comb enables and selects are decoded a cycle early from the next
        // step word, and every channel keeps its own copy, because one step bit
        // driving all four channels missed the clock. The copies are kept apart
        // in synthesis, which would otherwise join the equal registers.
        (* keep *)reg                     meas_load_lo;
        (* keep *)reg [MEAS_STEP_SCALE:0] meas_ch_step;
        (* keep *)reg                     meas_lo_step;
        (* keep *)reg                     meas_hi_step;
        (* keep *)reg [MEAS_HIST_SEL-1:0] meas_lo_sel;
        (* keep *)reg [MEAS_HIST_SEL-1:0] meas_hi_sel;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            meas_load_lo <= 1'b0;
            meas_ch_step <= {(MEAS_STEP_SCALE + 1) {1'b0}};
            meas_lo_step <= 1'b0;
            meas_hi_step <= 1'b0;
            meas_lo_sel  <= MEAS_SEL_HIST3;
            meas_hi_sel  <= MEAS_SEL_HIST3;
          end else begin
            meas_load_lo <= meas_dec_pipe[6];
            meas_ch_step <= meas_step_next[MEAS_STEP_SCALE:0];
            meas_lo_step <= meas_step_next[0] || meas_step_next[2] || meas_step_next[4];
            meas_hi_step <= meas_step_next[1] || meas_step_next[3] || meas_step_next[5];

            if (meas_ev_first_next) meas_lo_sel <= MEAS_SEL_NONE;
            else if (meas_step_next[0]) meas_lo_sel <= MEAS_SEL_HIST1;
            else if (meas_step_next[2]) meas_lo_sel <= MEAS_SEL_HIST2;
            else meas_lo_sel <= MEAS_SEL_HIST3;

            if (meas_ev_first_next) meas_hi_sel <= MEAS_SEL_NONE;
            else if (meas_step_next[1]) meas_hi_sel <= MEAS_SEL_HIST1;
            else if (meas_step_next[3]) meas_hi_sel <= MEAS_SEL_HIST2;
            else meas_hi_sel <= MEAS_SEL_HIST3;
          end
        end

        // Serial combs at the decimated rate. The work register takes the
        // integrator output and is turned into C1, C2 and C3 in place, one
        // half per cycle, while each history register takes the old value.
        reg  [MEAS_HALF_W-1:0] meas_work_lo;
        reg  [MEAS_HALF_W-1:0] meas_work_hi;
        reg                    meas_borrow;
        reg  [MEAS_HALF_W-1:0] meas_hist1_lo;
        reg  [MEAS_HALF_W-1:0] meas_hist1_hi;
        reg  [MEAS_HALF_W-1:0] meas_hist2_lo;
        reg  [MEAS_HALF_W-1:0] meas_hist2_hi;
        reg  [MEAS_HALF_W-1:0] meas_hist3_lo;
        reg  [MEAS_HALF_W-1:0] meas_hist3_hi;
        reg  [VL_SAMPLE_W-1:0] meas_out_s;

        wire [  MEAS_HALF_W:0] meas_comb_lo;
        wire [MEAS_HALF_W-1:0] meas_comb_hi;
        wire [MEAS_HALF_W-1:0] meas_sub_lo;
        wire [MEAS_HALF_W-1:0] meas_sub_hi;

        assign meas_sub_lo = ({MEAS_HALF_W{meas_lo_sel[0]}} & meas_hist1_lo) |
                             ({MEAS_HALF_W{meas_lo_sel[1]}} & meas_hist2_lo) |
                             ({MEAS_HALF_W{meas_lo_sel[2]}} & meas_hist3_lo);
        assign meas_sub_hi = ({MEAS_HALF_W{meas_hi_sel[0]}} & meas_hist1_hi) |
                             ({MEAS_HALF_W{meas_hi_sel[1]}} & meas_hist2_hi) |
                             ({MEAS_HALF_W{meas_hi_sel[2]}} & meas_hist3_hi);
        assign meas_comb_lo = {1'b0, meas_work_lo} - {1'b0, meas_sub_lo};
        assign meas_comb_hi = meas_work_hi - meas_sub_hi -
                              {{(MEAS_HALF_W - 1) {1'b0}}, meas_borrow};

        always @(posedge clk) begin
          if (meas_load_lo) meas_work_lo <= meas_i3_lo;
          else if (meas_lo_step) {meas_borrow, meas_work_lo} <= meas_comb_lo;

          if (meas_ch_step[MEAS_STEP_COMB]) meas_work_hi <= meas_i3_hi;
          else if (meas_hi_step) meas_work_hi <= meas_comb_hi;

          if (meas_ch_step[0]) meas_hist1_lo <= meas_work_lo;
          if (meas_ch_step[1]) meas_hist1_hi <= meas_work_hi;
          if (meas_ch_step[2]) meas_hist2_lo <= meas_work_lo;
          if (meas_ch_step[3]) meas_hist2_hi <= meas_work_hi;
          if (meas_ch_step[4]) meas_hist3_lo <= meas_work_lo;
          if (meas_ch_step[5]) meas_hist3_hi <= meas_work_hi;
        end

        // Scale to the per-sample level and saturate
        wire [VL_FSC_CIC_W-1:0] meas_c3;
        reg  [ VL_SAMPLE_W-1:0] meas_scaled;

        assign meas_c3 = {meas_work_hi, meas_work_lo};

        always @* begin
          case (meas_ev_class)
            2'd0:    meas_scaled = meas_sat_cic(meas_c3, 21);
            2'd1:    meas_scaled = meas_sat_cic(meas_c3, 18);
            2'd2:    meas_scaled = meas_sat_cic(meas_c3, 15);
            default: meas_scaled = meas_sat_cic(meas_c3, 12);
          endcase
        end

        always @(posedge clk) begin
          if (meas_ch_step[MEAS_STEP_SCALE]) meas_out_s <= meas_scaled;
        end

        assign meas_out[VL_SAMPLE_W*ch+:VL_SAMPLE_W] = meas_out_s;
      end

      // -----------------------------------------------------------------------
      // Power and frame sums
      // -----------------------------------------------------------------------
      reg signed  [  VL_SAMPLE_W-1:0] meas_sq_in;
      reg signed  [  VL_SAMPLE_W-1:0] meas_sq_in_s;
      reg         [    MEAS_SQ_W-1:0] meas_sq;
      reg                             meas_sq_x;
      reg                             meas_sq_r;
      reg         [MEAS_ACC_HALF-1:0] meas_acc_x_lo;
      reg         [MEAS_ACC_HALF-1:0] meas_acc_x_hi;
      reg         [MEAS_ACC_HALF-1:0] meas_acc_r_lo;
      reg         [MEAS_ACC_HALF-1:0] meas_acc_r_hi;
      reg                             meas_acc_x_carry;
      reg                             meas_acc_r_carry;
      reg         [ MEAS_SQ_HIGH-1:0] meas_acc_x_top;
      reg         [ MEAS_SQ_HIGH-1:0] meas_acc_r_top;

      wire signed [    MEAS_SQ_W-1:0] meas_square;
      wire        [  MEAS_ACC_HALF:0] meas_acc_x_sum;
      wire        [  MEAS_ACC_HALF:0] meas_acc_r_sum;
      wire        [MEAS_ACC_HALF-1:0] meas_sq_lo;

      always @* begin
        case (1'b1)
          meas_step[MEAS_STEP_SQUARE+1]: meas_sq_in = $signed(meas_out[VL_SAMPLE_W*1+:VL_SAMPLE_W]);
          meas_step[MEAS_STEP_SQUARE+2]: meas_sq_in = $signed(meas_out[VL_SAMPLE_W*2+:VL_SAMPLE_W]);
          meas_step[MEAS_STEP_SQUARE+3]: meas_sq_in = $signed(meas_out[VL_SAMPLE_W*3+:VL_SAMPLE_W]);
          default: meas_sq_in = $signed(meas_out[VL_SAMPLE_W*0+:VL_SAMPLE_W]);
        endcase
      end

      assign meas_square = meas_sq_in_s * meas_sq_in_s;
      assign meas_sq_lo = meas_sq[MEAS_ACC_HALF-1:0];
      assign meas_acc_x_sum = {1'b0, meas_acc_x_lo} + {1'b0, meas_sq_lo};
      assign meas_acc_r_sum = {1'b0, meas_acc_r_lo} + {1'b0, meas_sq_lo};

      always @(posedge clk) begin
        meas_sq_in_s <= meas_sq_in;
        meas_sq      <= meas_square;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          meas_sq_x        <= 1'b0;
          meas_sq_r        <= 1'b0;
          meas_acc_x_lo    <= {MEAS_ACC_HALF{1'b0}};
          meas_acc_x_hi    <= {MEAS_ACC_HALF{1'b0}};
          meas_acc_r_lo    <= {MEAS_ACC_HALF{1'b0}};
          meas_acc_r_hi    <= {MEAS_ACC_HALF{1'b0}};
          meas_acc_x_carry <= 1'b0;
          meas_acc_r_carry <= 1'b0;
          meas_acc_x_top   <= {MEAS_SQ_HIGH{1'b0}};
          meas_acc_r_top   <= {MEAS_SQ_HIGH{1'b0}};
        end else begin
          meas_sq_x <= meas_ev_count &&
                       (meas_step[MEAS_STEP_SQUARE+1] || meas_step[MEAS_STEP_SQUARE+2]);
          meas_sq_r <= meas_ev_count &&
                       (meas_step[MEAS_STEP_SQUARE+3] || meas_step[MEAS_STEP_SQUARE+4]);

          if (meas_clear) begin
            meas_acc_x_lo <= {MEAS_ACC_HALF{1'b0}};
            meas_acc_r_lo <= {MEAS_ACC_HALF{1'b0}};
            meas_acc_x_hi <= {MEAS_ACC_HALF{1'b0}};
            meas_acc_r_hi <= {MEAS_ACC_HALF{1'b0}};
            meas_acc_x_carry <= 1'b0;
            meas_acc_r_carry <= 1'b0;
            meas_acc_x_top <= {MEAS_SQ_HIGH{1'b0}};
            meas_acc_r_top <= {MEAS_SQ_HIGH{1'b0}};
          end else begin
            if (meas_sq_x) {meas_acc_x_carry, meas_acc_x_lo} <= meas_acc_x_sum;
            else meas_acc_x_carry <= 1'b0;
            if (meas_sq_r) {meas_acc_r_carry, meas_acc_r_lo} <= meas_acc_r_sum;
            else meas_acc_r_carry <= 1'b0;

            meas_acc_x_top <= meas_sq_x ? meas_sq[MEAS_SQ_W-1:MEAS_ACC_HALF] : {MEAS_SQ_HIGH{1'b0}};
            meas_acc_r_top <= meas_sq_r ? meas_sq[MEAS_SQ_W-1:MEAS_ACC_HALF] : {MEAS_SQ_HIGH{1'b0}};

            meas_acc_x_hi <= meas_acc_x_hi + {{(MEAS_ACC_HALF - MEAS_SQ_HIGH) {1'b0}}, meas_acc_x_top} +
                             {{(MEAS_ACC_HALF - 1) {1'b0}}, meas_acc_x_carry};
            meas_acc_r_hi <= meas_acc_r_hi + {{(MEAS_ACC_HALF - MEAS_SQ_HIGH) {1'b0}}, meas_acc_r_top} +
                             {{(MEAS_ACC_HALF - 1) {1'b0}}, meas_acc_r_carry};
          end
        end
      end

      assign meas_sum_x[VL_FSC_ACC_W*car+:VL_FSC_ACC_W] = {meas_acc_x_hi, meas_acc_x_lo};
      assign meas_sum_r[VL_FSC_ACC_W*car+:VL_FSC_ACC_W] = {meas_acc_r_hi, meas_acc_r_lo};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Frame end
  // ---------------------------------------------------------------------------
  reg                     meas_drain_on;
  reg  [MEAS_DRAIN_W-1:0] meas_drain_cnt;
  wire                    meas_copy;

  assign meas_copy = meas_drain_on && (meas_drain_cnt == MEAS_DRAIN_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_drain_on  <= 1'b0;
      meas_drain_cnt <= {MEAS_DRAIN_W{1'b0}};
      meas_clear     <= 1'b0;
    end else begin
      meas_clear <= meas_copy;

      if (meas_slot0 && meas_started) begin
        meas_drain_on  <= 1'b1;
        meas_drain_cnt <= MEAS_DRAIN_LOAD;
      end else if (meas_drain_on) begin
        if (meas_drain_cnt == MEAS_DRAIN_LAST) meas_drain_on <= 1'b0;
        else meas_drain_cnt <= meas_drain_cnt - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_done   <= 1'b0;
      meas_acc_x  <= {(NUM_CARRIERS * VL_FSC_ACC_W) {1'b0}};
      meas_acc_r  <= {(NUM_CARRIERS * VL_FSC_ACC_W) {1'b0}};
      meas_enable <= {NUM_CARRIERS{1'b0}};
      meas_class  <= {(NUM_CARRIERS * MEAS_CLS_W) {1'b0}};
      meas_log2   <= {MEAS_LOG2_W{1'b0}};
    end else begin
      meas_done <= meas_copy;
      if (meas_copy) begin
        meas_acc_x  <= meas_sum_x;
        meas_acc_r  <= meas_sum_r;
        meas_enable <= meas_enable_prev;
        meas_class  <= meas_class_prev;
        meas_log2   <= meas_log2_prev;
      end
    end
  end

endmodule
