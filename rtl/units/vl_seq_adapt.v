// ============================================================================
// vl_seq_adapt.v : adaptation iterations, evaluation pair and judgement
// ============================================================================
module vl_seq_adapt #(
    parameter integer DPD_ORDER = 7
) (
    input wire clk,
    input wire rst_n,

    // modes and settings
    input wire        reg_adapt_en,
    input wire        reg_adapt_cont,
    input wire        reg_step_only,
    input wire        reg_dpd_bypass,
    input wire        reg_cmd_commit,
    input wire [31:0] reg_adp_cfg,
    input wire [31:0] reg_adp_sched,

    // frames and coefficient banks
    input wire seq_frame_start,
    input wire seq_commit_apply,
    input wire seq_commit_pending,
    input wire seq_coef_committed,
    input wire seq_trial,

    // capture unit
    input  wire        cap_busy,
    input  wire        cap_rec_end,
    input  wire        cap_done,
    input  wire        cap_reject,
    input  wire [ 3:0] cap_reason,
    input  wire [31:0] cap_energy,
    input  wire [31:0] cap_power,
    output reg         seq_cap_start,

    // Newton engine
    input  wire       nwt_busy,
    input  wire       nwt_done,
    input  wire       nwt_fail,
    input  wire       nwt_cap_rd_en,
    input  wire       nwt_coef_wr_en,
    output reg        seq_nwt_start,
    output reg        seq_nwt_reuse,
    output reg        seq_nwt_bank,
    output reg  [3:0] seq_step_halvings,

    // bank requests, applied by vl_seq in the same cycle
    output reg seq_trial_swap,
    output reg seq_trial_accept,
    output reg seq_trial_restore,
    output reg seq_freeze_rollback,

    // events
    output reg seq_ev_iter,
    output reg seq_ev_rollback,
    output reg seq_ev_restore,
    output reg seq_ev_rej_limit,

    // state and results
    output reg         seq_cfr_hold,
    output reg  [ 3:0] seq_engine_state,
    output reg  [ 1:0] seq_cap_kind,
    output reg         seq_drain,
    output wire [31:0] seq_adp_stat,
    output reg  [31:0] seq_eref,
    output reg  [31:0] seq_etrial,
    output reg  [31:0] seq_pref,
    output reg  [31:0] seq_ptrial
);

  `include "vl_defs.vh"
  `include "vl_regmap.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer SEQ_KIND_W = 2;
  localparam [SEQ_KIND_W-1:0] SEQ_KIND_GRAM = 2'd0;
  localparam [SEQ_KIND_W-1:0] SEQ_KIND_REF = 2'd1;
  localparam [SEQ_KIND_W-1:0] SEQ_KIND_EVAL = 2'd2;

  localparam integer SEQ_FIELD_W = 8;
  localparam integer SEQ_MARGIN_W = 16;
  localparam integer SEQ_HALVE_MAX = 8;
  localparam integer SEQ_RUN_W = SEQ_FIELD_W + 1;

  // seq_cap_start rises one edge after the lead count reaches one, so the
  // count starts one above the frame-start-to-actuator distance.
  localparam integer SEQ_LEAD_CYCLES = VL_CAP_LEAD + 1;
  localparam integer SEQ_LEAD_W = $clog2(SEQ_LEAD_CYCLES + 1);
  localparam [SEQ_LEAD_W-1:0] SEQ_LEAD_LOAD = SEQ_LEAD_CYCLES[SEQ_LEAD_W-1:0];
  localparam [SEQ_LEAD_W-1:0] SEQ_LEAD_LAST = {{(SEQ_LEAD_W - 1) {1'b0}}, 1'b1};

  // judgement steps, one binary32 product each up to CMP
  localparam integer SEQ_OP_W = 4;
  localparam [SEQ_OP_W-1:0] SEQ_OP_LHS = 4'd0;
  localparam [SEQ_OP_W-1:0] SEQ_OP_SCALE = 4'd1;
  localparam [SEQ_OP_W-1:0] SEQ_OP_RHS = 4'd2;
  localparam [SEQ_OP_W-1:0] SEQ_OP_POW_REF = 4'd3;
  localparam [SEQ_OP_W-1:0] SEQ_OP_POW_TRIAL = 4'd4;
  localparam [SEQ_OP_W-1:0] SEQ_OP_LHS_POW = 4'd5;
  localparam [SEQ_OP_W-1:0] SEQ_OP_RHS_POW = 4'd6;
  localparam [SEQ_OP_W-1:0] SEQ_OP_CMP = 4'd7;
  localparam [SEQ_OP_W-1:0] SEQ_OP_END = 4'd8;

  // operands go out at phase 0 and the product is taken at the last phase
  localparam integer SEQ_PHASE_LAST = VL_FP_MUL_LAT + 1;
  localparam integer SEQ_PHASE_W = $clog2(SEQ_PHASE_LAST + 1);
  localparam [SEQ_PHASE_W-1:0] SEQ_PHASE_TAKE = SEQ_PHASE_LAST[SEQ_PHASE_W-1:0];

  // p^(K-1) takes K-2 products
  localparam integer SEQ_POW_STEPS = DPD_ORDER - 2;
  localparam integer SEQ_POW_W = $clog2(SEQ_POW_STEPS + 1);
  localparam [SEQ_POW_W-1:0] SEQ_POW_LOAD = SEQ_POW_STEPS[SEQ_POW_W-1:0];
  localparam integer SEQ_POW_ONE = 1;
  localparam [SEQ_POW_W-1:0] SEQ_POW_LAST = SEQ_POW_ONE[SEQ_POW_W-1:0];

  // binary32 fields
  localparam integer SEQ_FP_FRAC_W = 23;
  localparam integer SEQ_FP_EXP_W = 8;
  localparam [SEQ_FP_EXP_W-1:0] SEQ_FP_BIAS = 8'd127;
  localparam [SEQ_FP_EXP_W-1:0] SEQ_EIGHTH = 8'd3;
  localparam integer SEQ_SCALE_PAD = SEQ_FP_FRAC_W - SEQ_MARGIN_W;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // a > b for binary32 values taken as sign and magnitude, with +0 = -0
  function fp_greater;
    input [VL_FP_W-1:0] a;
    input [VL_FP_W-1:0] b;
    reg a_zero;
    reg b_zero;
    begin
      a_zero = (a[VL_FP_W-2:0] == {(VL_FP_W - 1) {1'b0}});
      b_zero = (b[VL_FP_W-2:0] == {(VL_FP_W - 1) {1'b0}});
      if (a_zero && b_zero) fp_greater = 1'b0;
      else if (a[VL_FP_W-1] != b[VL_FP_W-1]) fp_greater = ~a[VL_FP_W-1];
      else if (a[VL_FP_W-1]) fp_greater = (a[VL_FP_W-2:0] < b[VL_FP_W-2:0]);
      else fp_greater = (a[VL_FP_W-2:0] > b[VL_FP_W-2:0]);
    end
  endfunction

  // ==========================================================================
  // Settings
  // ==========================================================================
  wire [ SEQ_FIELD_W-1:0] seq_interval = reg_adp_sched[SEQ_FIELD_W-1:0];
  wire [ SEQ_FIELD_W-1:0] seq_freeze_frames = reg_adp_sched[VL_FREEZE_FRAMES_SHIFT+:SEQ_FIELD_W];
  wire [ SEQ_FIELD_W-1:0] seq_reject_limit = reg_adp_sched[VL_REJECT_LIMIT_SHIFT+:SEQ_FIELD_W];
  wire [SEQ_MARGIN_W-1:0] seq_margin_in = reg_adp_cfg[VL_MARGIN_SHIFT+:SEQ_MARGIN_W];

  // ==========================================================================
  // Capture schedule
  // ==========================================================================
  reg  [ SEQ_FIELD_W-1:0] seq_freeze_left;
  reg  [ SEQ_FIELD_W-1:0] seq_frames_since;
  reg  [ SEQ_FIELD_W-1:0] seq_freeze_next;
  reg                     seq_cap_active;
  reg                     seq_nwt_active;

  wire [   SEQ_FIELD_W:0] seq_frames_elapsed = {1'b0, seq_frames_since} + 1'b1;
  wire                    seq_interval_ok = (seq_frames_elapsed >= {1'b0, seq_interval});

  // FREEZE_FRAMES counts frame starts from the one that applies the commit
  always @* begin
    if (seq_commit_apply) seq_freeze_next = seq_freeze_frames;
    else if (seq_freeze_left != {SEQ_FIELD_W{1'b0}}) seq_freeze_next = seq_freeze_left - 1'b1;
    else seq_freeze_next = seq_freeze_left;
  end

  wire seq_units_idle = ~cap_busy & ~nwt_busy & ~seq_cap_active & ~seq_nwt_active;
  wire seq_permit = seq_frame_start & seq_interval_ok & (seq_freeze_next == {SEQ_FIELD_W{1'b0}}) &
      seq_units_idle;

  wire seq_run_ok = reg_adapt_en & ~reg_dpd_bypass & ~reg_cmd_commit &
      ~(seq_commit_pending & ~seq_commit_apply);

  // ==========================================================================
  // Iteration state machine
  // ==========================================================================
  reg [3:0] seq_state_next;
  reg [SEQ_KIND_W-1:0] seq_cap_kind_next;
  reg seq_drain_next;
  reg seq_reuse;
  reg seq_reuse_next;
  reg seq_stopped;
  reg seq_stop;
  reg seq_lead_on;
  reg [SEQ_LEAD_W-1:0] seq_lead_cnt;
  reg seq_reads_seen;
  reg [SEQ_OP_W-1:0] seq_judge_op;
  reg seq_power_bad;
  reg seq_error_rose;

  reg seq_lead_go;
  reg seq_cap_go;
  reg seq_nwt_go;
  reg seq_hold_set;
  reg seq_hold_clr;
  reg seq_store_ref;
  reg seq_store_eval;
  reg seq_trial_failed;
  reg seq_accept;

  wire seq_cap_end = cap_done | cap_reject;
  wire seq_rec_over = (seq_engine_state == VL_ENGINE_CAPTURE) & cap_rec_end;
  wire seq_gram_over = seq_reads_seen & ~nwt_cap_rd_en;
  wire seq_judged = (seq_judge_op == SEQ_OP_END);

  always @* begin
    seq_state_next      = seq_engine_state;
    seq_cap_kind_next   = seq_cap_kind;
    seq_drain_next      = seq_drain;
    seq_reuse_next      = seq_reuse;
    seq_stop            = 1'b0;
    seq_lead_go         = 1'b0;
    seq_cap_go          = 1'b0;
    seq_nwt_go          = 1'b0;
    seq_hold_set        = 1'b0;
    seq_hold_clr        = 1'b0;
    seq_store_ref       = 1'b0;
    seq_store_eval      = 1'b0;
    seq_trial_failed    = 1'b0;
    seq_accept          = 1'b0;
    seq_trial_swap      = 1'b0;
    seq_trial_restore   = 1'b0;
    seq_freeze_rollback = 1'b0;
    seq_ev_iter         = 1'b0;
    seq_ev_rollback     = 1'b0;
    seq_ev_restore      = 1'b0;

    // An abandoned iteration still waits for the capture or step that is
    // running, because neither unit can be stopped and both write state
    // that a host access may read next.
    if (seq_drain) begin
      if (seq_units_idle) begin
        seq_state_next = VL_ENGINE_IDLE;
        seq_drain_next = 1'b0;
      end else if (seq_rec_over) begin
        seq_state_next = VL_ENGINE_ALIGN;
      end else if (seq_nwt_active && nwt_coef_wr_en) begin
        seq_state_next = VL_ENGINE_WRITE;
      end else if (seq_engine_state == VL_ENGINE_GRAM && seq_gram_over) begin
        seq_state_next = VL_ENGINE_SOLVE;
      end

    end else if (seq_engine_state != VL_ENGINE_IDLE && !seq_run_ok) begin
      seq_freeze_rollback = seq_trial;
      seq_ev_restore      = seq_trial;
      seq_hold_clr        = 1'b1;
      seq_drain_next      = 1'b1;
      seq_reuse_next      = 1'b0;

      // The end of recording lasts one cycle, so a mode change that meets
      // it must still move the state on.
      if (seq_rec_over) seq_state_next = VL_ENGINE_ALIGN;

    end else begin
      case (seq_engine_state)
        VL_ENGINE_IDLE: begin
          if (seq_run_ok && !seq_stopped && seq_units_idle) begin
            seq_state_next    = VL_ENGINE_WAIT;
            seq_cap_kind_next = SEQ_KIND_GRAM;
            seq_lead_go       = seq_permit;
          end
        end

        VL_ENGINE_WAIT: begin
          if (seq_lead_on) begin
            if (seq_lead_cnt == SEQ_LEAD_LAST) begin
              seq_cap_go = 1'b1;
              case (seq_cap_kind)
                SEQ_KIND_REF:  seq_state_next = VL_ENGINE_REF;
                SEQ_KIND_EVAL: seq_state_next = VL_ENGINE_EVAL;
                default:       seq_state_next = VL_ENGINE_CAPTURE;
              endcase
            end
          end else if (seq_permit) begin
            seq_lead_go  = 1'b1;
            seq_hold_set = (seq_cap_kind == SEQ_KIND_REF);
          end
        end

        VL_ENGINE_CAPTURE, VL_ENGINE_ALIGN: begin
          if (cap_reject) begin
            seq_state_next    = VL_ENGINE_WAIT;
            seq_cap_kind_next = SEQ_KIND_GRAM;
          end else if (cap_done) begin
            seq_state_next = VL_ENGINE_GRAM;
          end else if (seq_rec_over) begin
            seq_state_next = VL_ENGINE_ALIGN;
          end
        end

        VL_ENGINE_GRAM, VL_ENGINE_SOLVE, VL_ENGINE_WRITE: begin
          if (!seq_nwt_active) begin
            seq_nwt_go     = ~cap_busy & ~nwt_busy;
            seq_reuse_next = seq_reuse & ~seq_nwt_go;
          end else if (nwt_done) begin
            if (nwt_fail || reg_step_only) begin
              seq_ev_iter = 1'b1;
            end else begin
              seq_state_next    = VL_ENGINE_WAIT;
              seq_cap_kind_next = SEQ_KIND_REF;
            end
          end else if (nwt_coef_wr_en) begin
            seq_state_next = VL_ENGINE_WRITE;
          end else if (seq_engine_state == VL_ENGINE_GRAM && seq_gram_over) begin
            seq_state_next = VL_ENGINE_SOLVE;
          end
        end

        VL_ENGINE_REF: begin
          if (cap_reject) begin
            seq_hold_clr      = 1'b1;
            seq_state_next    = VL_ENGINE_WAIT;
            seq_cap_kind_next = SEQ_KIND_REF;
          end else if (cap_done) begin
            seq_store_ref     = 1'b1;
            seq_trial_swap    = 1'b1;
            seq_state_next    = VL_ENGINE_WAIT;
            seq_cap_kind_next = SEQ_KIND_EVAL;
          end
        end

        VL_ENGINE_EVAL: begin
          if (cap_reject) begin
            seq_hold_clr      = 1'b1;
            seq_trial_restore = 1'b1;
            seq_trial_failed  = 1'b1;
            seq_ev_rollback   = 1'b1;
            seq_ev_iter       = 1'b1;
          end else if (cap_done) begin
            seq_hold_clr   = 1'b1;
            seq_store_eval = 1'b1;
            seq_state_next = VL_ENGINE_JUDGE;
          end
        end

        VL_ENGINE_JUDGE: begin
          if (seq_judged) begin
            seq_trial_restore = seq_power_bad | seq_error_rose;
            if (seq_power_bad) begin
              seq_ev_restore    = 1'b1;
              seq_state_next    = VL_ENGINE_WAIT;
              seq_cap_kind_next = SEQ_KIND_REF;
            end else begin
              seq_accept      = ~seq_error_rose;
              seq_ev_rollback = seq_error_rose;
              seq_ev_iter     = 1'b1;
            end
          end
        end

        default: seq_state_next = VL_ENGINE_IDLE;
      endcase

      // An accepted trial leaves its evaluation capture in the memories, so
      // the next step needs no Gram capture. A rolled back trial keeps its
      // step, which is written again with the new halving count.
      if (seq_ev_iter) begin
        if (reg_adapt_cont) begin
          seq_cap_kind_next = SEQ_KIND_GRAM;
          if (seq_accept) seq_state_next = VL_ENGINE_GRAM;
          else if (seq_ev_rollback) begin
            seq_state_next = VL_ENGINE_WRITE;
            seq_reuse_next = 1'b1;
          end else seq_state_next = VL_ENGINE_WAIT;
        end else begin
          seq_state_next = VL_ENGINE_IDLE;
          seq_stop       = 1'b1;
        end
      end
    end

    seq_trial_accept = seq_accept;
  end

  // state registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_engine_state <= VL_ENGINE_IDLE;
      seq_cap_kind     <= SEQ_KIND_GRAM;
      seq_drain        <= 1'b0;
      seq_reuse        <= 1'b0;
      seq_stopped      <= 1'b0;
      seq_lead_on      <= 1'b0;
      seq_lead_cnt     <= {SEQ_LEAD_W{1'b0}};
      seq_cap_start    <= 1'b0;
      seq_cap_active   <= 1'b0;
      seq_nwt_start    <= 1'b0;
      seq_nwt_reuse    <= 1'b0;
      seq_nwt_active   <= 1'b0;
      seq_nwt_bank     <= 1'b1;
      seq_reads_seen   <= 1'b0;
      seq_cfr_hold     <= 1'b0;
    end else begin
      seq_engine_state <= seq_state_next;
      seq_cap_kind     <= seq_cap_kind_next;
      seq_drain        <= seq_drain_next;
      seq_reuse        <= seq_reuse_next;
      seq_cap_start    <= seq_cap_go;
      seq_nwt_start    <= seq_nwt_go;
      seq_nwt_reuse    <= seq_nwt_go & seq_reuse;

      if (seq_stop) seq_stopped <= 1'b1;
      else if (!reg_adapt_en) seq_stopped <= 1'b0;

      if (seq_lead_go) begin
        seq_lead_on  <= 1'b1;
        seq_lead_cnt <= SEQ_LEAD_LOAD;
      end else if (seq_cap_go || seq_drain_next) begin
        seq_lead_on <= 1'b0;
      end else if (seq_lead_on) begin
        seq_lead_cnt <= seq_lead_cnt - 1'b1;
      end

      if (seq_cap_go) seq_cap_active <= 1'b1;
      else if (seq_cap_end) seq_cap_active <= 1'b0;

      if (seq_nwt_go) begin
        seq_nwt_active <= 1'b1;
        seq_nwt_bank   <= ~seq_coef_committed;
        seq_reads_seen <= 1'b0;
      end else begin
        if (nwt_done) seq_nwt_active <= 1'b0;
        if (nwt_cap_rd_en) seq_reads_seen <= 1'b1;
      end

      if (seq_hold_clr) seq_cfr_hold <= 1'b0;
      else if (seq_hold_set) seq_cfr_hold <= 1'b1;
    end
  end

  // frame bookkeeping
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_freeze_left  <= {SEQ_FIELD_W{1'b0}};
      seq_frames_since <= {SEQ_FIELD_W{1'b1}};
    end else if (seq_frame_start) begin
      seq_freeze_left <= seq_freeze_next;
      if (seq_lead_go) seq_frames_since <= {SEQ_FIELD_W{1'b0}};
      else if (seq_frames_since != {SEQ_FIELD_W{1'b1}}) seq_frames_since <= seq_frames_since + 1'b1;
    end
  end

  // ==========================================================================
  // Judgement
  // ==========================================================================
  // E_t * P_r * A against (1 + MARGIN/2^16) * E_r * P_t * B, each side
  // multiplied left to right on one binary32 multiplier. A and B are the
  // (K-1)th powers of P_r and P_t scaled by the exponent of P_r, and only
  // apply when P_t < P_r. The adder forms P_t - P_r for the drive check.
  reg  [SEQ_MARGIN_W-1:0] seq_margin;
  reg  [    SEQ_OP_W-1:0] seq_judge_next;
  reg  [ SEQ_PHASE_W-1:0] seq_judge_phase;
  reg  [   SEQ_POW_W-1:0] seq_pow_left;
  reg                     seq_low_drive;
  reg  [     VL_FP_W-1:0] seq_mul_a;
  reg  [     VL_FP_W-1:0] seq_mul_b;
  reg  [     VL_FP_W-1:0] seq_trial_side;
  reg  [     VL_FP_W-1:0] seq_ref_side;
  reg  [     VL_FP_W-1:0] seq_pow_ref;
  reg  [     VL_FP_W-1:0] seq_pow_trial;
  reg  [     VL_FP_W-1:0] seq_eighth;
  reg  [     VL_FP_W-1:0] seq_unit_ref;
  reg  [     VL_FP_W-1:0] seq_unit_trial;
  wire [     VL_FP_W-1:0] seq_mul_y;
  wire [     VL_FP_W-1:0] seq_add_y;

  wire                    seq_taken = (seq_judge_phase == SEQ_PHASE_TAKE);
  wire [     VL_FP_W-1:0] seq_scale = {1'b0, SEQ_FP_BIAS, seq_margin, {SEQ_SCALE_PAD{1'b0}}};

  vl_fp_mul u_mul (
      .clk (clk),
      .fp_a(seq_mul_a),
      .fp_b(seq_mul_b),
      .fp_y(seq_mul_y)
  );

  vl_fp_add u_add (
      .clk   (clk),
      .fp_a  (seq_ptrial),
      .fp_b  (seq_pref),
      .fp_sub(1'b1),
      .fp_y  (seq_add_y)
  );

  // scaled powers
  wire [SEQ_FP_EXP_W-1:0] seq_exp_ref = seq_pref[SEQ_FP_FRAC_W+:SEQ_FP_EXP_W];
  wire [SEQ_FP_EXP_W-1:0] seq_exp_trial = seq_ptrial[SEQ_FP_FRAC_W+:SEQ_FP_EXP_W];
  wire [  SEQ_FP_EXP_W:0] seq_exp_scaled = {1'b0, seq_exp_trial} + {1'b0, SEQ_FP_BIAS} -
      {1'b0, seq_exp_ref};

  // Both powers are sums of squares and never negative. The scaled trial
  // power is used only when P_t < P_r, so its exponent cannot overflow, and
  // it can fall below the normal range only when the drive check fails.
  always @(posedge clk) begin
    seq_low_drive <= fp_greater(seq_pref, seq_ptrial);

    if (seq_exp_ref > SEQ_EIGHTH)
      seq_eighth <= {1'b0, seq_exp_ref - SEQ_EIGHTH, seq_pref[SEQ_FP_FRAC_W-1:0]};
    else seq_eighth <= {VL_FP_W{1'b0}};

    seq_unit_ref <= {1'b0, SEQ_FP_BIAS, seq_pref[SEQ_FP_FRAC_W-1:0]};

    if (seq_exp_trial == {SEQ_FP_EXP_W{1'b0}} || seq_exp_scaled[SEQ_FP_EXP_W] ||
        seq_exp_scaled[SEQ_FP_EXP_W-1:0] == {SEQ_FP_EXP_W{1'b0}})
      seq_unit_trial <= {VL_FP_W{1'b0}};
    else seq_unit_trial <= {1'b0, seq_exp_scaled[SEQ_FP_EXP_W-1:0], seq_ptrial[SEQ_FP_FRAC_W-1:0]};
  end

  // operands
  always @(posedge clk) begin
    case (seq_judge_op)
      SEQ_OP_LHS: begin
        seq_mul_a <= seq_etrial;
        seq_mul_b <= seq_pref;
      end
      SEQ_OP_SCALE: begin
        seq_mul_a <= seq_scale;
        seq_mul_b <= seq_eref;
      end
      SEQ_OP_RHS: begin
        seq_mul_a <= seq_ref_side;
        seq_mul_b <= seq_ptrial;
      end
      SEQ_OP_POW_REF: begin
        seq_mul_a <= seq_pow_ref;
        seq_mul_b <= seq_unit_ref;
      end
      SEQ_OP_POW_TRIAL: begin
        seq_mul_a <= seq_pow_trial;
        seq_mul_b <= seq_unit_trial;
      end
      SEQ_OP_LHS_POW: begin
        seq_mul_a <= seq_trial_side;
        seq_mul_b <= seq_pow_ref;
      end
      SEQ_OP_RHS_POW: begin
        seq_mul_a <= seq_ref_side;
        seq_mul_b <= seq_pow_trial;
      end
      default: ;
    endcase
  end

  // products
  always @(posedge clk) begin
    if (seq_judge_op == SEQ_OP_LHS) begin
      seq_pow_ref   <= seq_unit_ref;
      seq_pow_trial <= seq_unit_trial;
    end

    if (seq_taken) begin
      case (seq_judge_op)
        SEQ_OP_LHS, SEQ_OP_LHS_POW: seq_trial_side <= seq_mul_y;
        SEQ_OP_SCALE, SEQ_OP_RHS, SEQ_OP_RHS_POW: seq_ref_side <= seq_mul_y;
        SEQ_OP_POW_REF: seq_pow_ref <= seq_mul_y;
        SEQ_OP_POW_TRIAL: seq_pow_trial <= seq_mul_y;
        default: ;
      endcase
    end
  end

  // step order
  always @* begin
    seq_judge_next = seq_judge_op;
    if (seq_judge_op == SEQ_OP_CMP) begin
      seq_judge_next = SEQ_OP_END;
    end else if (seq_taken) begin
      case (seq_judge_op)
        SEQ_OP_LHS: seq_judge_next = SEQ_OP_SCALE;
        SEQ_OP_SCALE: seq_judge_next = SEQ_OP_RHS;
        SEQ_OP_RHS: seq_judge_next = seq_low_drive ? SEQ_OP_POW_REF : SEQ_OP_CMP;
        SEQ_OP_POW_REF: if (seq_pow_left == SEQ_POW_LAST) seq_judge_next = SEQ_OP_POW_TRIAL;
        SEQ_OP_POW_TRIAL: if (seq_pow_left == SEQ_POW_LAST) seq_judge_next = SEQ_OP_LHS_POW;
        SEQ_OP_LHS_POW: seq_judge_next = SEQ_OP_RHS_POW;
        default: seq_judge_next = SEQ_OP_CMP;
      endcase
    end
  end

  // step counters, margin and decision
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_judge_op    <= SEQ_OP_LHS;
      seq_judge_phase <= {SEQ_PHASE_W{1'b0}};
      seq_pow_left    <= SEQ_POW_LOAD;
      seq_margin      <= {SEQ_MARGIN_W{1'b0}};
      seq_power_bad   <= 1'b0;
      seq_error_rose  <= 1'b0;
    end else begin
      if (seq_engine_state == VL_ENGINE_JUDGE && !seq_drain) begin
        seq_judge_op <= seq_judge_next;
        if (seq_taken) seq_judge_phase <= {SEQ_PHASE_W{1'b0}};
        else if (seq_judge_op < SEQ_OP_CMP) seq_judge_phase <= seq_judge_phase + 1'b1;
        if (seq_taken && seq_judge_next != seq_judge_op) seq_pow_left <= SEQ_POW_LOAD;
        else if (seq_taken) seq_pow_left <= seq_pow_left - 1'b1;
      end else begin
        seq_judge_op    <= SEQ_OP_LHS;
        seq_judge_phase <= {SEQ_PHASE_W{1'b0}};
        seq_pow_left    <= SEQ_POW_LOAD;
      end

      if (seq_store_eval) seq_margin <= seq_margin_in;

      // The adder settled on the stored powers several products ago.
      if (seq_judge_op == SEQ_OP_CMP) begin
        seq_power_bad  <= fp_greater({1'b0, seq_add_y[VL_FP_W-2:0]}, seq_eighth);
        seq_error_rose <= fp_greater(seq_trial_side, seq_ref_side);
      end
    end
  end

  // ==========================================================================
  // Results and ADP_STAT
  // ==========================================================================
  reg [VL_REASON_W-1:0] seq_last_reason;
  reg [VL_REASON_W-1:0] seq_trial_reason;
  reg [SEQ_FIELD_W-1:0] seq_iterations;
  reg [SEQ_RUN_W-1:0] seq_reject_run;

  // saturates at all ones
  wire [  SEQ_RUN_W-1:0] seq_reject_run_next =
      seq_reject_run + {{(SEQ_RUN_W - 1) {1'b0}}, ~&seq_reject_run};

  always @* begin
    seq_ev_rej_limit = cap_reject & (seq_reject_run_next > {1'b0, seq_reject_limit});
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_eref          <= {VL_FP_W{1'b0}};
      seq_pref          <= {VL_FP_W{1'b0}};
      seq_etrial        <= {VL_FP_W{1'b0}};
      seq_ptrial        <= {VL_FP_W{1'b0}};
      seq_last_reason   <= {VL_REASON_W{1'b0}};
      seq_trial_reason  <= {VL_REASON_W{1'b0}};
      seq_iterations    <= {SEQ_FIELD_W{1'b0}};
      seq_reject_run    <= {SEQ_RUN_W{1'b0}};
      seq_step_halvings <= 4'd0;
    end else begin
      if (seq_store_ref) begin
        seq_eref <= cap_energy;
        seq_pref <= cap_power;
      end
      if (seq_store_eval) begin
        seq_etrial <= cap_energy;
        seq_ptrial <= cap_power;
      end

      if (cap_reject) begin
        seq_last_reason <= cap_reason;
        seq_reject_run  <= seq_reject_run_next;
      end else if (cap_done) begin
        seq_reject_run <= {SEQ_RUN_W{1'b0}};
      end
      if (seq_trial_failed) seq_trial_reason <= cap_reason;

      if (seq_accept) begin
        seq_iterations    <= {SEQ_FIELD_W{1'b0}};
        seq_step_halvings <= 4'd0;
      end else begin
        if (seq_ev_iter && seq_iterations != {SEQ_FIELD_W{1'b1}})
          seq_iterations <= seq_iterations + 1'b1;
        if (seq_ev_rollback && seq_step_halvings != SEQ_HALVE_MAX[3:0])
          seq_step_halvings <= seq_step_halvings + 1'b1;
      end
    end
  end

  assign seq_adp_stat = {
    {(VL_FP_W - VL_HALVINGS_SHIFT - 4) {1'b0}},
    seq_step_halvings,
    seq_iterations,
    seq_trial_reason,
    seq_last_reason
  };

  // MU and the top of ADP_SCHED belong to other units, and only the
  // magnitude of the power difference is compared
  // verilator lint_off UNUSEDSIGNAL
  wire seq_unused = &{1'b0, reg_adp_cfg[VL_MARGIN_SHIFT-1:0], reg_adp_sched[VL_FP_W-1:VL_REJECT_LIMIT_SHIFT+SEQ_FIELD_W],
                      seq_add_y[VL_FP_W-1]};
  // verilator lint_on UNUSEDSIGNAL
endmodule
