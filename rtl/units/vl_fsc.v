// ============================================================================
// vl_fsc.v : fair-share controller, contexts and pulse synthesis
// ============================================================================
module vl_fsc #(
    parameter integer NUM_CARRIERS = 8
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire                       reg_cfr_en,
    input wire [               15:0] reg_threshold,
    input wire [                3:0] reg_window,
    input wire [                4:0] reg_frame_log2,
    input wire [               31:0] reg_fsc_cfg,
    input wire [               31:0] reg_fsc_thr,
    input wire [               31:0] reg_fsc_guard,
    input wire                       reg_cmd_commit,
    input wire [NUM_CARRIERS*32-1:0] reg_sh_freq,
    input wire [ NUM_CARRIERS*2-1:0] reg_sh_class,
    input wire [NUM_CARRIERS*16-1:0] reg_sh_budget,
    input wire [   NUM_CARRIERS-1:0] reg_sh_enable,
    input wire [NUM_CARRIERS*32-1:0] reg_act_freq,
    input wire [ NUM_CARRIERS*2-1:0] reg_act_class,
    input wire [NUM_CARRIERS*16-1:0] reg_act_budget,
    input wire [   NUM_CARRIERS-1:0] reg_act_enable,

    // sequencing
    input  wire seq_frame_start,
    input  wire seq_synth_req,
    input  wire seq_commit_apply,
    input  wire seq_commit_pending,
    input  wire seq_cfr_hold,
    output reg  fsc_synth_done,
    output reg  fsc_synth_busy,

    // pass-2 output slot and removed signal
    input wire [15:0] cpg2_y_i,
    input wire [15:0] cpg2_y_q,
    input wire [17:0] cpg2_r_i,
    input wire [17:0] cpg2_r_q,

    // contexts, index = tag
    output reg        fsc_ctx_tag,
    output reg [ 1:0] fsc_ctx_active,
    output reg [ 1:0] fsc_ctx_bank,
    output reg [31:0] fsc_ctx_thresh,
    output reg [ 7:0] fsc_ctx_window,

    // pulse store write, both passes
    output reg         fsc_pulse_wr_en,
    output reg         fsc_pulse_wr_bank,
    output reg  [ 6:0] fsc_pulse_wr_addr,
    output reg  [31:0] fsc_pulse_wr_data,
    input  wire [ 1:0] cpg1_bank_busy,
    input  wire [ 1:0] cpg2_bank_busy,

    // events and readback
    output reg                       fsc_thr_raised,
    output reg                       fsc_silent,
    output reg                       fsc_update_pend,
    output reg [NUM_CARRIERS*32-1:0] fsc_share,
    output reg [NUM_CARRIERS*16-1:0] fsc_weight,
    output reg                       fsc_bank_sel,
    output reg                       fsc_bank_valid
);

  `include "vl_defs.vh"
  `include "vl_regmap.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer FSC_DRAIN_W = $clog2(VL_DRAIN_CYC) + 1;
  localparam integer FSC_REC_W = 2;
  localparam integer FSC_AGE_W = $clog2(VL_FSC_DECIDE) + 1;
  localparam integer FSC_SHARE_W = NUM_CARRIERS * 32;
  localparam integer FSC_TAPS_M1 = VL_PULSE_HALF - 1;
  localparam integer FSC_APPLY_WAIT = VL_FSC_DECIDE - 2;

  localparam [FSC_DRAIN_W-1:0] FSC_DRAINED = VL_DRAIN_CYC[FSC_DRAIN_W-1:0];
  localparam [VL_PULSE_AW-1:0] FSC_LAST_TAP = FSC_TAPS_M1[VL_PULSE_AW-1:0];
  localparam [FSC_AGE_W-1:0] FSC_AGE_APPLY = FSC_APPLY_WAIT[FSC_AGE_W-1:0];

  localparam FSC_WGT_COMMIT = 1'b0;
  localparam FSC_WGT_STEP = 1'b1;

  localparam [2:0] FSC_IDLE = 3'd0;
  localparam [2:0] FSC_WEIGHT = 3'd1;
  localparam [2:0] FSC_DRAIN = 3'd2;
  localparam [2:0] FSC_WRITE = 3'd3;
  localparam [2:0] FSC_FINISH = 3'd4;

  // ---------------------------------------------------------------------------
  // Swaps
  // ---------------------------------------------------------------------------
  reg  [                         2:0] fsc_state;
  reg                                 fsc_job_commit;
  reg                                 fsc_commit_wait;
  reg                                 fsc_syn_start;
  reg                                 fsc_wgt_start;
  reg                                 fsc_wgt_mode;

  wire                                fsc_job_start_commit;
  wire                                fsc_job_start_update;
  wire                                fsc_wgt_done;

  wire                                fsc_tap_valid;
  wire [             VL_PULSE_AW-1:0] fsc_tap_addr;
  wire [              VL_PULSE_W-1:0] fsc_tap_i;
  wire [              VL_PULSE_W-1:0] fsc_tap_q;

  reg                                 fsc_new_valid;
  reg                                 fsc_update_ready;
  reg  [               FSC_AGE_W-1:0] fsc_apply_wait;
  reg  [             VL_THRESH_W-1:0] fsc_offset;
  reg  [             VL_THRESH_W-1:0] fsc_offset_new;
  reg  [             FSC_DRAIN_W-1:0] fsc_drain_cnt;

  wire [NUM_CARRIERS*VL_WEIGHT_W-1:0] fsc_new_weight;
  wire                                fsc_commit_seen;
  wire                                fsc_commit_swap;
  wire                                fsc_update_swap;
  wire                                fsc_apply;
  wire                                fsc_idle_bank;
  wire                                fsc_drained;

  // A commit request discards an update that is still waiting. A request
  // that completes with the frame-start cycle of the update comes too late
  // and the update is applied.
  assign fsc_commit_seen = reg_cmd_commit || seq_commit_pending;
  assign fsc_commit_swap = seq_frame_start && seq_commit_apply;
  assign fsc_update_swap = seq_frame_start && fsc_update_ready && !seq_cfr_hold && !seq_commit_pending
                        && (fsc_apply_wait == {FSC_AGE_W{1'b0}});
  assign fsc_apply = fsc_commit_swap || fsc_update_swap;
  assign fsc_idle_bank = !fsc_bank_sel;
  assign fsc_drained   = (fsc_drain_cnt == FSC_DRAINED)
                      && !cpg1_bank_busy[fsc_idle_bank]
                      && !cpg2_bank_busy[fsc_idle_bank];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_bank_sel   <= 1'b0;
      fsc_bank_valid <= 1'b0;
      fsc_weight     <= {NUM_CARRIERS * VL_WEIGHT_W{1'b0}};
      fsc_offset     <= {VL_THRESH_W{1'b0}};
    end else if (fsc_apply) begin
      fsc_bank_sel   <= fsc_idle_bank;
      fsc_bank_valid <= fsc_new_valid;
      fsc_weight     <= fsc_new_weight;
      if (fsc_update_swap) begin
        fsc_offset <= fsc_offset_new;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_drain_cnt <= FSC_DRAINED;
    end else if (fsc_apply) begin
      fsc_drain_cnt <= {FSC_DRAIN_W{1'b0}};
    end else if (fsc_drain_cnt != FSC_DRAINED) begin
      fsc_drain_cnt <= fsc_drain_cnt + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // CFR contexts
  // ---------------------------------------------------------------------------
  reg                    fsc_cfr_en;

  wire                   fsc_load;
  wire                   fsc_load_en;
  wire                   fsc_load_bank;
  wire                   fsc_load_valid;
  wire [  VL_THRESH_W:0] fsc_sum_now;
  wire [  VL_THRESH_W:0] fsc_sum_new;
  wire [VL_THRESH_W-1:0] fsc_sat_now;
  wire [VL_THRESH_W-1:0] fsc_sat_new;
  wire [VL_THRESH_W-1:0] fsc_load_thresh;
  wire [VL_WINDOW_W-1:0] fsc_load_window;

  // A hold keeps the values in force, but a commit applied at the same frame
  // start still moves the bank, so the contexts never name the bank that the
  // next synthesis will overwrite.
  assign fsc_load = !fsc_ctx_tag;
  assign fsc_load_bank = fsc_apply ? fsc_idle_bank : fsc_bank_sel;
  assign fsc_load_valid = fsc_apply ? fsc_new_valid : fsc_bank_valid;
  assign fsc_load_en = seq_cfr_hold ? fsc_cfr_en : reg_cfr_en;
  assign fsc_sum_now = {1'b0, reg_threshold} + {1'b0, fsc_offset};
  assign fsc_sum_new = {1'b0, reg_threshold} + {1'b0, fsc_offset_new};

  // Both sums are saturated before the update select, so that synthesis
  // cannot share one adder behind a select that seq_commit_pending drives
  // late in the cycle.
  assign fsc_sat_now = fsc_sum_now[VL_THRESH_W] ? {VL_THRESH_W{1'b1}}
                                                : fsc_sum_now[VL_THRESH_W-1:0];
  assign fsc_sat_new = fsc_sum_new[VL_THRESH_W] ? {VL_THRESH_W{1'b1}}
                                                : fsc_sum_new[VL_THRESH_W-1:0];
  assign fsc_load_thresh = seq_cfr_hold ? fsc_ctx_thresh[VL_THRESH_W*fsc_ctx_tag+:VL_THRESH_W]
                         : fsc_update_swap ? fsc_sat_new : fsc_sat_now;
  assign fsc_load_window = seq_cfr_hold ? fsc_ctx_window[VL_WINDOW_W*fsc_ctx_tag+:VL_WINDOW_W]
                                        : reg_window;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ctx_tag    <= 1'b0;
      fsc_ctx_active <= 2'b00;
      fsc_ctx_bank   <= 2'b00;
      fsc_ctx_thresh <= {2{VL_THRESH_RESET}};
      fsc_ctx_window <= {2{VL_WINDOW_RESET}};
      fsc_cfr_en     <= VL_CTRL_RESET[VL_CTRL_CFR_EN];
    end else if (seq_frame_start) begin
      fsc_ctx_tag                                       <= fsc_load;
      fsc_ctx_active[fsc_load]                          <= fsc_load_en && fsc_load_valid;
      fsc_ctx_bank[fsc_load]                            <= fsc_load_bank;
      fsc_ctx_thresh[VL_THRESH_W*fsc_load+:VL_THRESH_W] <= fsc_load_thresh;
      fsc_ctx_window[VL_WINDOW_W*fsc_load+:VL_WINDOW_W] <= fsc_load_window;
      fsc_cfr_en                                        <= fsc_load_en;
    end
  end

  // ---------------------------------------------------------------------------
  // Measurement and evaluation
  // ---------------------------------------------------------------------------
  wire                                 meas_done;
  wire [NUM_CARRIERS*VL_FSC_ACC_W-1:0] meas_acc_x;
  wire [NUM_CARRIERS*VL_FSC_ACC_W-1:0] meas_acc_r;
  wire [             NUM_CARRIERS-1:0] meas_enable;
  wire [  NUM_CARRIERS*VL_CLASS_W-1:0] meas_class;
  wire [                          4:0] meas_log2;

  wire                                 ctl_done;
  wire [NUM_CARRIERS*VL_FSC_ACC_W-1:0] win_acc_x;
  wire [NUM_CARRIERS*VL_FSC_ACC_W-1:0] win_acc_r;
  wire [             NUM_CARRIERS-1:0] ctl_live;
  wire [             NUM_CARRIERS-1:0] ctl_silent;
  wire [             NUM_CARRIERS-1:0] ctl_over_share;
  wire                                 ctl_over_budget;
  wire                                 ctl_margin;
  wire [              FSC_SHARE_W-1:0] ctl_share;
  wire [                         15:0] fsc_eval_floor;
  wire [                         31:0] fsc_eval_guard;

  vl_fsc_meas #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_meas (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_frame_start(seq_frame_start),
      .reg_frame_log2 (reg_frame_log2),
      .cpg_y_i        (cpg2_y_i),
      .cpg_y_q        (cpg2_y_q),
      .cpg_r_i        (cpg2_r_i),
      .cpg_r_q        (cpg2_r_q),
      .reg_act_freq   (reg_act_freq),
      .reg_act_class  (reg_act_class),
      .reg_act_enable (reg_act_enable),
      .meas_done      (meas_done),
      .meas_acc_x     (meas_acc_x),
      .meas_acc_r     (meas_acc_r),
      .meas_enable    (meas_enable),
      .meas_class     (meas_class),
      .meas_log2      (meas_log2)
  );

  vl_fsc_ctl #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_ctl (
      .clk             (clk),
      .rst_n           (rst_n),
      .meas_done       (meas_done),
      .meas_acc_x      (meas_acc_x),
      .meas_acc_r      (meas_acc_r),
      .meas_enable     (meas_enable),
      .meas_class      (meas_class),
      .meas_log2       (meas_log2),
      .reg_act_budget  (reg_act_budget),
      .reg_signal_floor(fsc_eval_floor),
      .reg_fsc_guard   (fsc_eval_guard),
      .win_acc_x       (win_acc_x),
      .win_acc_r       (win_acc_r),
      .ctl_done        (ctl_done),
      .ctl_live        (ctl_live),
      .ctl_silent      (ctl_silent),
      .ctl_over_share  (ctl_over_share),
      .ctl_over_budget (ctl_over_budget),
      .ctl_margin      (ctl_margin),
      .ctl_share       (ctl_share)
  );

  // ---------------------------------------------------------------------------
  // Frame records
  // ---------------------------------------------------------------------------
  // FSC_CFG, FSC_THR and FSC_GUARD are sampled per frame at its F' and serve
  // its evaluation and decision; no decision reads them live.
  wire [    FSC_REC_W-1:0] fsc_meas_rec;
  wire                     fsc_dec_any;
  wire [    FSC_REC_W-1:0] fsc_dec_rec;
  wire                     fsc_dec_fit;
  wire [  VL_THRESH_W-1:0] fsc_dec_thresh;
  wire                     fsc_dec_en;
  wire [VL_FSC_STEP_W-1:0] fsc_dec_wstep;
  wire [             31:0] fsc_dec_thr;

  vl_fsc_frame u_frame (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_fsc_cfg    (reg_fsc_cfg),
      .reg_fsc_thr    (reg_fsc_thr),
      .reg_fsc_guard  (reg_fsc_guard),
      .seq_frame_start(seq_frame_start),
      .fsc_commit_seen(fsc_commit_seen),
      .fsc_update_pend(fsc_update_pend),
      .fsc_cfr_en     (fsc_cfr_en),
      .fsc_ctx_tag    (fsc_ctx_tag),
      .fsc_ctx_active (fsc_ctx_active),
      .fsc_ctx_thresh (fsc_ctx_thresh),
      .fsc_ctx_window (fsc_ctx_window),
      .meas_done      (meas_done),
      .fsc_meas_rec   (fsc_meas_rec),
      .fsc_eval_floor (fsc_eval_floor),
      .fsc_eval_guard (fsc_eval_guard),
      .fsc_dec_any    (fsc_dec_any),
      .fsc_dec_rec    (fsc_dec_rec),
      .fsc_dec_fit    (fsc_dec_fit),
      .fsc_dec_thresh (fsc_dec_thresh),
      .fsc_dec_en     (fsc_dec_en),
      .fsc_dec_wstep  (fsc_dec_wstep),
      .fsc_dec_thr    (fsc_dec_thr)
  );

  // ---------------------------------------------------------------------------
  // Evaluation results by frame parity
  // ---------------------------------------------------------------------------
  // With 1,024-slot frames the next frame can finish its evaluation before
  // this one reaches its decision edge, so two results are kept, each with
  // the record of its frame.
  reg [             1:0] fsc_res_valid;
  reg [   FSC_REC_W-1:0] fsc_res_rec    [0:1];
  reg [NUM_CARRIERS-1:0] fsc_res_live   [0:1];
  reg [NUM_CARRIERS-1:0] fsc_res_silent [0:1];
  reg [NUM_CARRIERS-1:0] fsc_res_over   [0:1];
  reg [             1:0] fsc_res_budget;
  reg [             1:0] fsc_res_margin;
  reg [ FSC_SHARE_W-1:0] fsc_res_share  [0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_res_valid     <= 2'b00;
      fsc_res_rec[0]    <= {FSC_REC_W{1'b0}};
      fsc_res_rec[1]    <= {FSC_REC_W{1'b0}};
      fsc_res_live[0]   <= {NUM_CARRIERS{1'b0}};
      fsc_res_live[1]   <= {NUM_CARRIERS{1'b0}};
      fsc_res_silent[0] <= {NUM_CARRIERS{1'b0}};
      fsc_res_silent[1] <= {NUM_CARRIERS{1'b0}};
      fsc_res_over[0]   <= {NUM_CARRIERS{1'b0}};
      fsc_res_over[1]   <= {NUM_CARRIERS{1'b0}};
      fsc_res_budget    <= 2'b00;
      fsc_res_margin    <= 2'b00;
      fsc_res_share[0]  <= {FSC_SHARE_W{1'b0}};
      fsc_res_share[1]  <= {FSC_SHARE_W{1'b0}};
    end else begin
      if (ctl_done) begin
        fsc_res_valid[fsc_meas_rec[0]]  <= 1'b1;
        fsc_res_rec[fsc_meas_rec[0]]    <= fsc_meas_rec;
        fsc_res_live[fsc_meas_rec[0]]   <= ctl_live;
        fsc_res_silent[fsc_meas_rec[0]] <= ctl_silent;
        fsc_res_over[fsc_meas_rec[0]]   <= ctl_over_share;
        fsc_res_budget[fsc_meas_rec[0]] <= ctl_over_budget;
        fsc_res_margin[fsc_meas_rec[0]] <= ctl_margin;
        fsc_res_share[fsc_meas_rec[0]]  <= ctl_share;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  wire fsc_dec_slot;
  wire fsc_dec_used;
  wire fsc_dec_update;

  // FSC_EN as sampled at F' of the decided frame
  assign fsc_dec_slot = fsc_dec_rec[0];
  assign fsc_dec_used = fsc_dec_any && fsc_dec_fit && fsc_dec_en
                     && fsc_res_valid[fsc_dec_slot] && (fsc_res_rec[fsc_dec_slot] == fsc_dec_rec);
  assign fsc_dec_update = fsc_dec_used && (|fsc_res_live[fsc_dec_slot]);

  // Every update pushes the sums of its frame into the window.
  vl_fsc_window #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .meas_acc_x      (meas_acc_x),
      .meas_acc_r      (meas_acc_r),
      .win_capture     (ctl_done),
      .win_capture_slot(fsc_meas_rec[0]),
      .win_live        (ctl_live),
      .win_push        (fsc_dec_update),
      .win_push_slot   (fsc_dec_slot),
      .win_acc_x       (win_acc_x),
      .win_acc_r       (win_acc_r)
  );

  // The silent event leaves in the decision cycle, so STATUS.SILENT is set at
  // the decision edge together with SHARE.
  always @* begin
    fsc_silent = fsc_dec_used && (|fsc_res_silent[fsc_dec_slot]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_share <= {FSC_SHARE_W{1'b0}};
    end else if (fsc_dec_used) begin
      fsc_share <= fsc_res_share[fsc_dec_slot];
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold offset, two stages after the decision
  // ---------------------------------------------------------------------------
  reg  [             NUM_CARRIERS-1:0] fsc_upd_live;
  reg  [             NUM_CARRIERS-1:0] fsc_upd_over;
  reg                                  fsc_upd_s1;
  reg                                  fsc_upd_s2;
  reg                                  fsc_upd_budget;
  reg                                  fsc_upd_margin;
  reg  [              VL_THRESH_W-1:0] fsc_upd_thresh;
  reg  [              VL_THRESH_W-1:0] fsc_upd_thr_step;
  reg  [              VL_THRESH_W-1:0] fsc_upd_thr_max;
  reg  [            VL_FSC_STEP_W-1:0] fsc_upd_wstep;
  reg  [                VL_THRESH_W:0] fsc_thr_next_s2;
  reg  [              VL_THRESH_W-1:0] fsc_off_up_s2;
  reg  [                VL_THRESH_W:0] fsc_off_down_s2;
  reg                                  fsc_update_todo;

  wire                                 fsc_raise_s2;

  // The raise test takes THRESH + O from the frame's own context, which is
  // also the context loaded at F', and THR_STEP and THR_MAX sampled at F'.
  assign fsc_raise_s2 = fsc_upd_budget && (fsc_thr_next_s2 <= {1'b0, fsc_upd_thr_max});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_upd_s1       <= 1'b0;
      fsc_upd_s2       <= 1'b0;
      fsc_upd_live     <= {NUM_CARRIERS{1'b0}};
      fsc_upd_over     <= {NUM_CARRIERS{1'b0}};
      fsc_upd_budget   <= 1'b0;
      fsc_upd_margin   <= 1'b0;
      fsc_upd_thresh   <= {VL_THRESH_W{1'b0}};
      fsc_upd_thr_step <= {VL_THRESH_W{1'b0}};
      fsc_upd_thr_max  <= {VL_THRESH_W{1'b0}};
      fsc_upd_wstep    <= {VL_FSC_STEP_W{1'b0}};
      fsc_thr_next_s2  <= {VL_THRESH_W + 1{1'b0}};
      fsc_off_up_s2    <= {VL_THRESH_W{1'b0}};
      fsc_off_down_s2  <= {VL_THRESH_W + 1{1'b0}};
      fsc_offset_new   <= {VL_THRESH_W{1'b0}};
      fsc_thr_raised   <= 1'b0;
      fsc_update_todo  <= 1'b0;
      fsc_update_pend  <= 1'b0;
      fsc_apply_wait   <= {FSC_AGE_W{1'b0}};
    end else begin
      fsc_thr_raised <= 1'b0;

      // stage 1: flags and the settings of the decided frame
      fsc_upd_s1 <= fsc_dec_update;
      if (fsc_dec_update) begin
        fsc_upd_live     <= fsc_res_live[fsc_dec_slot];
        fsc_upd_over     <= fsc_res_over[fsc_dec_slot];
        fsc_upd_budget   <= fsc_res_budget[fsc_dec_slot];
        fsc_upd_margin   <= fsc_res_margin[fsc_dec_slot];
        fsc_upd_thresh   <= fsc_dec_thresh;
        fsc_upd_thr_step <= fsc_dec_thr[15:0];
        fsc_upd_thr_max  <= fsc_dec_thr[31:16];
        fsc_upd_wstep    <= fsc_dec_wstep;
      end

      // stage 2: raised threshold, offset moved both ways
      fsc_upd_s2      <= fsc_upd_s1;
      fsc_thr_next_s2 <= {1'b0, fsc_upd_thresh} + {1'b0, fsc_upd_thr_step};
      fsc_off_up_s2   <= fsc_offset + fsc_upd_thr_step;
      fsc_off_down_s2 <= {1'b0, fsc_offset} - {1'b0, fsc_upd_thr_step};

      // offset up, down or kept
      if (fsc_upd_s2) begin
        fsc_update_todo <= 1'b1;
        fsc_thr_raised  <= fsc_raise_s2;
        if (fsc_raise_s2) begin
          fsc_offset_new <= fsc_off_up_s2;
        end else if (fsc_upd_margin && (fsc_offset != {VL_THRESH_W{1'b0}})) begin
          fsc_offset_new <= fsc_off_down_s2[VL_THRESH_W] ? {VL_THRESH_W{1'b0}}
                                                         : fsc_off_down_s2[VL_THRESH_W-1:0];
        end else begin
          fsc_offset_new <= fsc_offset;
        end
      end else if (fsc_job_start_update) begin
        fsc_update_todo <= 1'b0;
      end

      if (fsc_dec_update) begin
        fsc_update_pend <= 1'b1;
      end else if (fsc_update_swap) begin
        fsc_update_pend <= 1'b0;
      end

      if (fsc_dec_update) begin
        fsc_apply_wait <= FSC_AGE_APPLY;
      end else if (fsc_apply_wait != {FSC_AGE_W{1'b0}}) begin
        fsc_apply_wait <= fsc_apply_wait - 1'b1;
      end

      // discarded by a commit request
      if (reg_cmd_commit) begin
        fsc_upd_s1      <= 1'b0;
        fsc_upd_s2      <= 1'b0;
        fsc_update_todo <= 1'b0;
        fsc_update_pend <= 1'b0;
        fsc_thr_raised  <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Synthesis jobs
  // ---------------------------------------------------------------------------
  // A commit waits for a running update synthesis and then takes the idle
  // bank over.
  assign fsc_job_start_commit = (fsc_state == FSC_IDLE) && fsc_commit_wait;
  assign fsc_job_start_update = (fsc_state == FSC_IDLE) && !fsc_commit_wait && fsc_update_todo
                             && !reg_cmd_commit;

  always @* begin
    fsc_synth_busy = (fsc_state != FSC_IDLE) || fsc_commit_wait;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_state        <= FSC_IDLE;
      fsc_job_commit   <= 1'b0;
      fsc_commit_wait  <= 1'b0;
      fsc_new_valid    <= 1'b0;
      fsc_syn_start    <= 1'b0;
      fsc_wgt_start    <= 1'b0;
      fsc_wgt_mode     <= FSC_WGT_COMMIT;
      fsc_synth_done   <= 1'b0;
      fsc_update_ready <= 1'b0;
    end else begin
      fsc_syn_start  <= 1'b0;
      fsc_wgt_start  <= 1'b0;
      fsc_synth_done <= 1'b0;

      if (seq_synth_req) begin
        fsc_commit_wait <= 1'b1;
      end

      case (fsc_state)
        FSC_IDLE: begin
          if (fsc_job_start_commit) begin
            fsc_state       <= FSC_WEIGHT;
            fsc_job_commit  <= 1'b1;
            fsc_commit_wait <= 1'b0;
            fsc_new_valid   <= |reg_sh_enable;
            fsc_wgt_start   <= 1'b1;
            fsc_wgt_mode    <= FSC_WGT_COMMIT;
          end else if (fsc_job_start_update) begin
            fsc_state      <= FSC_WEIGHT;
            fsc_job_commit <= 1'b0;
            fsc_new_valid  <= |reg_act_enable;
            fsc_wgt_start  <= 1'b1;
            fsc_wgt_mode   <= FSC_WGT_STEP;
          end
        end

        FSC_WEIGHT: begin
          if (fsc_wgt_done) begin
            fsc_state <= FSC_DRAIN;
          end
        end

        FSC_DRAIN: begin
          if (fsc_drained) begin
            fsc_state     <= FSC_WRITE;
            fsc_syn_start <= 1'b1;
          end
        end

        FSC_WRITE: begin
          if (fsc_tap_valid && (fsc_tap_addr == FSC_LAST_TAP)) begin
            fsc_state <= FSC_FINISH;
          end
        end

        FSC_FINISH: begin
          fsc_state <= FSC_IDLE;
          if (fsc_job_commit) begin
            fsc_synth_done <= 1'b1;
          end else if (fsc_update_pend && !reg_cmd_commit) begin
            fsc_update_ready <= 1'b1;
          end
        end

        default: begin
          fsc_state <= FSC_IDLE;
        end
      endcase

      if (reg_cmd_commit || fsc_update_swap) begin
        fsc_update_ready <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Weights
  // ---------------------------------------------------------------------------
  vl_fsc_weight #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_weight (
      .clk           (clk),
      .rst_n         (rst_n),
      .wgt_start     (fsc_wgt_start),
      .wgt_mode      (fsc_wgt_mode),
      .wgt_done      (fsc_wgt_done),
      .reg_sh_budget (reg_sh_budget),
      .reg_sh_enable (reg_sh_enable),
      .reg_act_enable(reg_act_enable),
      .fsc_weight    (fsc_weight),
      .wgt_live      (fsc_upd_live),
      .wgt_over_share(fsc_upd_over),
      .wgt_step      (fsc_upd_wstep),
      .wgt_weight    (fsc_new_weight)
  );

  // ---------------------------------------------------------------------------
  // Composite pulse
  // ---------------------------------------------------------------------------
  // A commit builds from the shadow carriers, an update from those in force.
  wire [ NUM_CARRIERS*VL_FREQ_W-1:0] fsc_syn_freq;
  wire [NUM_CARRIERS*VL_CLASS_W-1:0] fsc_syn_class;

  assign fsc_syn_freq  = fsc_job_commit ? reg_sh_freq : reg_act_freq;
  assign fsc_syn_class = fsc_job_commit ? reg_sh_class : reg_act_class;

  vl_fsc_synth #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_synth (
      .clk          (clk),
      .rst_n        (rst_n),
      .fsc_freq     (fsc_syn_freq),
      .fsc_class    (fsc_syn_class),
      .fsc_weight   (fsc_new_weight),
      .fsc_syn_start(fsc_syn_start),
      .fsc_tap_valid(fsc_tap_valid),
      .fsc_tap_addr (fsc_tap_addr),
      .fsc_tap_i    (fsc_tap_i),
      .fsc_tap_q    (fsc_tap_q)
  );

  // ---------------------------------------------------------------------------
  // Pulse store write
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_pulse_wr_en   <= 1'b0;
      fsc_pulse_wr_bank <= 1'b0;
      fsc_pulse_wr_addr <= {VL_PULSE_AW{1'b0}};
      fsc_pulse_wr_data <= {2 * VL_PULSE_W{1'b0}};
    end else begin
      fsc_pulse_wr_en <= fsc_tap_valid;
      if (fsc_tap_valid) begin
        fsc_pulse_wr_bank <= fsc_idle_bank;
        fsc_pulse_wr_addr <= fsc_tap_addr;
        fsc_pulse_wr_data <= {fsc_tap_q, fsc_tap_i};
      end
    end
  end

endmodule
