// ============================================================================
// vl_seq_chk.sv : bound assertions for frames, banks, adaptation and status
// ============================================================================
module vl_seq_chk #(
    parameter int DPD_ORDER = 7
) (
    input logic             clk,
    input logic             rst_n,
    input logic [      4:0] reg_frame_log2,
    input logic             reg_adapt_en,
    input logic             reg_dpd_bypass,
    input logic [     31:0] reg_adp_cfg,
    input logic             reg_cmd_commit,
    input logic             reg_cmd_swap,
    input logic [     13:0] reg_status_clr,
    input logic [     14:0] reg_cnt_clr,
    input logic [     13:0] reg_irq_en,
    input logic             reg_coef_wr_en,
    input logic             reg_coef_wr_bank,
    input logic             cap_busy,
    input logic             cap_rec_end,
    input logic             cap_done,
    input logic             cap_reject,
    input logic             nwt_busy,
    input logic             nwt_coef_wr_en,
    input logic             nwt_coef_wr_bank,
    input logic             seq_cap_start,
    input logic             seq_nwt_start,
    input logic             seq_nwt_bank,
    input logic [      3:0] seq_step_halvings,
    input logic             seq_frame_start,
    input logic             seq_synth_req,
    input logic             seq_commit_apply,
    input logic             seq_commit_pending,
    input logic             seq_cfr_hold,
    input logic             seq_coef_bank,
    input logic             seq_coef_committed,
    input logic             seq_trial,
    input logic [      1:0] seq_host_loaded,
    input logic             seq_swap_ok,
    input logic [      1:0] seq_coef_wr_ok,
    input logic [      3:0] seq_engine_state,
    input logic [     31:0] seq_eref,
    input logic [     31:0] seq_etrial,
    input logic [     31:0] seq_pref,
    input logic [     31:0] seq_ptrial,
    input logic [     13:0] seq_status,
    input logic [15*32-1:0] seq_cnt,
    input logic             seq_irq,
    input logic [     13:0] seq_status_set,
    input logic [     14:0] seq_cnt_inc,
    input logic             seq_synth_ready,
    input logic [     19:0] seq_frame_cnt,
    input logic             seq_trial_swap,
    input logic             seq_trial_accept,
    input logic             seq_trial_restore,
    input logic             seq_freeze_rollback,
    input logic             seq_host_swap,
    input logic             seq_ev_rollback,
    input logic             seq_ev_restore,
    input logic [      1:0] seq_cap_kind,
    input logic             seq_drain
);

  `include "vl_defs.vh"
  `include "vl_regmap.vh"

  localparam int CHK_COUNT_W = VL_CNT_W - 1;
  localparam int CHK_HALVE_MAX = 8;
  localparam int CHK_SYNTH_MAX = 3072;
  localparam int CHK_ENGINE_LAST = 9;
  localparam logic [1:0] CHK_KIND_REF = 2'd1;
  localparam logic [1:0] CHK_KIND_EVAL = 2'd2;

  // ---------------------------------------------------------------------------
  // Binary32 reference arithmetic, round to nearest even, flush to zero
  // ---------------------------------------------------------------------------
  // The result is mag * 2^(biased - 127), rounded.
  function automatic logic [31:0] chk_fp_round(input logic sign, input int biased,
                                               input logic [63:0] mag);
    int lead;
    logic [63:0] norm;
    logic [24:0] kept;
    logic guard;
    logic sticky;
    if (mag == '0) return 32'h0;
    lead = 63;
    while (!mag[lead]) lead--;
    norm   = mag << (63 - lead);
    biased = biased + lead;
    kept   = {1'b0, norm[63:40]};
    guard  = norm[39];
    sticky = |norm[38:0];
    if (guard && (sticky || kept[0])) kept = kept + 1'b1;
    if (kept[24]) begin
      kept = kept >> 1;
      biased++;
    end
    if (biased >= 255) return {sign, 8'hFF, 23'h0};
    if (biased <= 0) return {sign, 31'h0};
    return {sign, biased[7:0], kept[22:0]};
  endfunction

  function automatic logic [31:0] chk_fp_mul(input logic [31:0] a, input logic [31:0] b);
    logic sign = a[31] ^ b[31];
    logic [63:0] product;
    if (a[30:23] == 0 || b[30:23] == 0) return {sign, 31'h0};
    product = {40'h0, 1'b1, a[22:0]} * {40'h0, 1'b1, b[22:0]};
    return chk_fp_round(sign, int'(a[30:23]) + int'(b[30:23]) - 127 - 46, product);
  endfunction

  // Significands sit at [62:39], so a sum cannot carry out and 39 guard bits
  // remain below the last place.
  function automatic logic [31:0] chk_fp_sub(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] greater;
    logic [31:0] lesser;
    logic [63:0] greater_mag;
    logic [63:0] lesser_mag;
    logic [63:0] lost;
    logic sticky;
    int shift;
    b[31] = ~b[31];
    if (a[30:23] == 0) a = {a[31], 31'h0};
    if (b[30:23] == 0) b = {b[31], 31'h0};
    if (a[30:0] == 0) return b[30:0] == 0 ? 32'h0 : b;
    if (b[30:0] == 0) return a;
    if (a[30:0] >= b[30:0]) begin
      greater = a;
      lesser  = b;
    end else begin
      greater = b;
      lesser  = a;
    end
    shift = int'(greater[30:23]) - int'(lesser[30:23]);
    greater_mag = {2'b01, greater[22:0], 39'h0};
    lesser_mag = {2'b01, lesser[22:0], 39'h0};
    if (shift > 62) begin
      sticky = 1'b1;
      lesser_mag = '0;
    end else begin
      lost = lesser_mag << (64 - shift);
      sticky = (shift != 0) && (lost != '0);
      lesser_mag = lesser_mag >> shift;
    end
    if (greater[31] == lesser[31]) greater_mag = greater_mag + lesser_mag;
    else if (sticky) greater_mag = greater_mag - lesser_mag - 1'b1;
    else greater_mag = greater_mag - lesser_mag;
    greater_mag[0] = greater_mag[0] | sticky;
    return chk_fp_round(greater[31], int'(greater[30:23]) - 62, greater_mag);
  endfunction

  function automatic bit chk_fp_greater(input logic [31:0] a, input logic [31:0] b);
    if (a[30:0] == 0 && b[30:0] == 0) return 1'b0;
    if (a[31] != b[31]) return !a[31];
    return a[31] ? (a[30:0] < b[30:0]) : (a[30:0] > b[30:0]);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference slot number
  // ---------------------------------------------------------------------------
  logic                      chk_out_of_reset;
  logic [VL_FRAME_CNT_W-1:0] chk_slot;
  logic [  VL_FRAME_CNT_W:0] chk_next_slot;
  logic [  VL_FRAME_CNT_W:0] chk_frame_len;

  // Slot numbering starts one edge after reset ends, with the input ready.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_out_of_reset <= 1'b0;
      chk_slot         <= '0;
    end else begin
      chk_out_of_reset <= 1'b1;
      if (chk_out_of_reset) chk_slot <= chk_slot + 1'b1;
    end
  end

  assign chk_next_slot = {1'b0, chk_slot} + 1'b1;
  assign chk_frame_len = 1 << reg_frame_log2;

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic                     chk_commit_prev;
  logic                     chk_bank_prev;
  logic                     chk_committed_prev;
  logic                     chk_nwt_bank_prev;
  logic                     chk_wr_bank_prev;
  logic [VL_NUM_STATUS-1:0] chk_irq_en_prev;

  always_ff @(posedge clk) begin
    chk_commit_prev    <= reg_cmd_commit;
    chk_bank_prev      <= seq_coef_bank;
    chk_committed_prev <= seq_coef_committed;
    chk_nwt_bank_prev  <= seq_nwt_bank;
    chk_wr_bank_prev   <= reg_coef_wr_bank;
    chk_irq_en_prev    <= reg_irq_en;
  end

  // ---------------------------------------------------------------------------
  // Frames and commit
  // ---------------------------------------------------------------------------
  a_frame_count :
  assert property (@(posedge clk) disable iff (!rst_n) seq_frame_cnt == chk_slot)
  else $error("frame counter differs from the slot number");

  a_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_frame_start == (chk_out_of_reset && (chk_next_slot % chk_frame_len) == 0))
  else $error("frame start not in the cycle before a multiple of the frame length");

  a_apply_at_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_commit_apply |-> seq_frame_start && seq_commit_pending)
  else $error("commit applied outside a frame start or without a pending commit");

  a_apply_ends_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_commit_apply |=> !seq_commit_pending && seq_status[VL_ST_COMMIT_DONE])
  else $error("commit still pending, or COMMIT_DONE clear, after the apply");

  // A pending commit ends at the first frame start after its pulse is ready,
  // and at the latest one frame after the synthesis bound.
  logic [VL_FRAME_CNT_W:0] chk_pend_age;
  logic [VL_FRAME_CNT_W:0] chk_pend_frame;

  always_ff @(posedge clk) begin
    if (!rst_n || !seq_commit_pending) begin
      chk_pend_age   <= '0;
      chk_pend_frame <= '0;
    end else begin
      chk_pend_age   <= chk_pend_age + 1'b1;
      chk_pend_frame <= (chk_frame_len > chk_pend_frame) ? chk_frame_len : chk_pend_frame;
    end
  end

  a_apply_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_synth_ready && seq_frame_start |-> seq_commit_apply)
  else $error("frame start passed with the commit pulse ready");

  a_commit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) seq_commit_pending |->
      chk_pend_age <= CHK_SYNTH_MAX + ((chk_frame_len > chk_pend_frame) ? chk_frame_len : chk_pend_frame))
  else $error("commit pending beyond the synthesis bound plus one frame");

  a_commit_starts_synthesis :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_cmd_commit |=> seq_synth_req && seq_commit_pending)
  else $error("commit command did not request a synthesis");

  a_synth_req_from_commit :
  assert property (@(posedge clk) disable iff (!rst_n) seq_synth_req |-> chk_commit_prev)
  else $error("synthesis requested without a commit command");

  // ---------------------------------------------------------------------------
  // Bank ownership
  // ---------------------------------------------------------------------------
  wire chk_rollback = seq_freeze_rollback || seq_trial_restore;
  wire chk_mode_change = !reg_adapt_en || reg_dpd_bypass || reg_cmd_commit ||
      (seq_commit_pending && !seq_commit_apply);

  a_active_changes_by_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(chk_rollback || seq_trial_swap || seq_host_swap) |=> seq_coef_bank == chk_bank_prev)
  else $error("active bank changed without a swap or a rollback");

  a_committed_changes_by_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seq_trial_accept || seq_host_swap) |=> seq_coef_committed == chk_committed_prev)
  else $error("committed bank changed without an accept or a host swap");

  a_rollback_restores :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_rollback |=> !seq_trial && seq_coef_bank == seq_coef_committed &&
      seq_coef_committed == chk_committed_prev)
  else $error("rollback did not restore the committed set");

  a_accept_commits_trial :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_trial_accept && !chk_rollback |=> !seq_trial && seq_coef_bank == chk_bank_prev &&
      seq_coef_committed == chk_bank_prev)
  else $error("accept did not make the trial bank committed");

  a_trial_swap_installs_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_trial_swap && !chk_rollback && !seq_trial_accept |=> seq_trial &&
      seq_coef_bank == chk_nwt_bank_prev && seq_coef_bank != seq_coef_committed)
  else $error("trial swap did not make the candidate bank active");

  a_host_swap_installs_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_host_swap |=> seq_coef_bank != chk_bank_prev && seq_coef_committed == seq_coef_bank)
  else $error("host swap did not make the idle bank active and committed");

  a_host_swap_when_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) reg_cmd_swap |-> seq_swap_ok)
  else $error("host swap taken while not allowed");

  // A swap is judged on the state of the cycle in which it acts, so it can
  // never meet an engine request.
  a_host_swap_acts_when_judged :
  assert property (@(posedge clk) disable iff (!rst_n) reg_cmd_swap |-> seq_host_swap)
  else $error("accepted host swap did not act at the edge where it was judged");

  a_host_swap_loses :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_host_swap |-> reg_cmd_swap && !chk_rollback && !seq_trial_accept && !seq_trial_swap)
  else $error("host swap applied together with an engine bank request");

  a_no_write_to_live_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      nwt_coef_wr_en |-> nwt_coef_wr_bank != seq_coef_committed && nwt_coef_wr_bank == seq_nwt_bank &&
      !(seq_trial && nwt_coef_wr_bank == seq_coef_bank))
  else $error("engine wrote the committed or the trial bank");

  a_no_host_write_to_live_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_coef_wr_en |-> reg_coef_wr_bank != seq_coef_committed && reg_coef_wr_bank != seq_coef_bank)
  else $error("host wrote the active or committed bank");

  a_write_ok_excludes_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_coef_wr_ok[seq_coef_bank] && !seq_coef_wr_ok[seq_coef_committed])
  else $error("active or committed bank open to host writes");

  a_adapt_locks_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_adapt_en || seq_engine_state != VL_ENGINE_IDLE |-> seq_coef_wr_ok == '0 && !seq_swap_ok)
  else $error("host write or swap allowed with ADAPT_EN set or the engine busy");

  a_host_loaded_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_coef_wr_en |-> !nwt_coef_wr_en ##1 seq_host_loaded[chk_wr_bank_prev])
  else $error("host-loaded flag not set at the edge of a host write, or the engine wrote too");

  a_host_loaded_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) nwt_coef_wr_en |=> !seq_host_loaded[$past(
      nwt_coef_wr_bank
  )])
  else $error("host-loaded flag kept after an engine write");

  // ---------------------------------------------------------------------------
  // Trials and mode changes
  // ---------------------------------------------------------------------------
  a_idle_without_trial :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_engine_state == VL_ENGINE_IDLE |-> !seq_trial)
  else $error("engine idle with a trial active");

  a_freeze_rollback_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_freeze_rollback |-> seq_trial && chk_mode_change)
  else $error("freeze rollback without a trial or a mode change");

  a_mode_change_ends_trial :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_trial && chk_mode_change |-> seq_freeze_rollback)
  else $error("trial kept through a mode change");

  a_trial_swap_after_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_trial_swap |-> seq_engine_state == VL_ENGINE_REF && cap_done && !seq_drain && !seq_trial)
  else $error("trial swap outside the end of a reference capture");

  a_restore_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_trial_restore |-> seq_trial && !seq_drain && (seq_engine_state == VL_ENGINE_JUDGE ||
      (seq_engine_state == VL_ENGINE_EVAL && cap_reject)))
  else $error("trial restored outside a judgement or a failed evaluation");

  a_accept_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_trial_accept |-> seq_trial && !seq_drain && seq_engine_state == VL_ENGINE_JUDGE)
  else $error("trial accepted outside a judgement");

  a_hold_in_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_cfr_hold |-> seq_trial || seq_engine_state == VL_ENGINE_REF ||
      seq_engine_state == VL_ENGINE_EVAL ||
      (seq_engine_state == VL_ENGINE_WAIT && seq_cap_kind == CHK_KIND_REF))
  else $error("CFR hold outside an evaluation pair");

  a_hold_through_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_engine_state == VL_ENGINE_REF || seq_engine_state == VL_ENGINE_EVAL) && !seq_drain
      |-> seq_cfr_hold)
  else $error("CFR hold released during a reference or evaluation capture");

  a_restore_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_rollback |-> seq_ev_rollback != seq_ev_restore)
  else $error("restore of the committed set counted twice or not at all");

  a_restore_count_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_ev_rollback || seq_ev_restore |-> chk_rollback)
  else $error("ROLLBACK or RESTORE counted without a restore");

  a_restore_on_mode_change :
  assert property (@(posedge clk) disable iff (!rst_n) seq_freeze_rollback |-> seq_ev_restore)
  else $error("trial ended by a mode change not counted in RESTORE");

  a_halvings_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(seq_step_halvings) <= CHK_HALVE_MAX)
  else $error("step halvings above eight");

  a_engine_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(seq_engine_state) <= CHK_ENGINE_LAST)
  else $error("engine state outside the defined values");

  // ---------------------------------------------------------------------------
  // Capture and step starts
  // ---------------------------------------------------------------------------
  // Bit n holds seq_frame_start of n + 1 cycles ago.
  logic [VL_CAP_LEAD+1:0] chk_frame_hist;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_frame_hist <= '0;
    else chk_frame_hist <= {chk_frame_hist[VL_CAP_LEAD:0], seq_frame_start};
  end

  a_capture_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_cap_start |-> chk_frame_hist[VL_CAP_LEAD+1])
  else $error("capture start not 401 cycles after a frame start edge");

  a_capture_unit_free :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cap_start |-> !cap_busy)
  else $error("capture started while the capture unit is busy");

  a_capture_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_cap_start |-> (seq_cap_kind == CHK_KIND_EVAL) == seq_trial)
  else $error("evaluation capture without a trial, or another capture with one");

  // A Gram capture shows aligning from the edge that ends its recording,
  // also while the engine drains or meets a mode change.
  a_align_at_record_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_engine_state == VL_ENGINE_CAPTURE && cap_rec_end |=> seq_engine_state == VL_ENGINE_ALIGN)
  else $error("Gram capture not shown as aligning after the end of its recording");

  a_align_only_at_record_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_engine_state == VL_ENGINE_CAPTURE && !cap_rec_end |=> seq_engine_state != VL_ENGINE_ALIGN)
  else $error("Gram capture shown as aligning before the end of its recording");

  a_step_units_free :
  assert property (@(posedge clk) disable iff (!rst_n) seq_nwt_start |-> !cap_busy && !nwt_busy)
  else $error("Newton step started while a unit is busy");

  a_step_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_nwt_start |-> seq_nwt_bank != seq_coef_committed && !seq_trial)
  else $error("Newton step aimed at the committed bank or started during a trial");

  // ---------------------------------------------------------------------------
  // Judgement against binary32 reference arithmetic
  // ---------------------------------------------------------------------------
  logic [15:0] chk_margin;
  logic [31:0] chk_scale;
  logic [31:0] chk_unit_ref;
  logic [31:0] chk_unit_trial;
  logic [31:0] chk_pow_ref;
  logic [31:0] chk_pow_trial;
  logic [31:0] chk_error_trial;
  logic [31:0] chk_error_limit;
  logic [31:0] chk_power_delta;
  logic [31:0] chk_power_tol;
  logic        chk_low_drive;
  logic        chk_power_bad;
  logic        chk_error_rose;
  logic        chk_judged;

  // x * 2^-shift for a nonnegative x, flushed like the arithmetic above
  function automatic logic [31:0] chk_fp_scale(input logic [31:0] x, input int shift);
    if (x[30:23] == 0) return 32'h0;
    return chk_fp_round(1'b0, int'(x[30:23]) - 23 - shift, {40'h0, 1'b1, x[22:0]});
  endfunction

  always_ff @(posedge clk) begin
    if (seq_engine_state == VL_ENGINE_EVAL && !seq_drain && cap_done && !cap_reject)
      chk_margin <= reg_adp_cfg[VL_MARGIN_SHIFT+:16];
  end

  always_comb begin
    chk_scale = chk_fp_round(1'b0, 127 - 16, 64'h1_0000 + 64'(chk_margin));
    chk_low_drive = chk_fp_greater(seq_pref, seq_ptrial);
    chk_unit_ref = chk_fp_scale(seq_pref, int'(seq_pref[30:23]) - 127);
    chk_unit_trial = chk_fp_scale(seq_ptrial, int'(seq_pref[30:23]) - 127);
    chk_pow_ref = chk_unit_ref;
    chk_pow_trial = chk_unit_trial;
    for (int order = 3; order <= DPD_ORDER; order++) begin
      chk_pow_ref = chk_fp_mul(chk_pow_ref, chk_unit_ref);
      chk_pow_trial = chk_fp_mul(chk_pow_trial, chk_unit_trial);
    end
    chk_error_trial = chk_fp_mul(seq_etrial, seq_pref);
    chk_error_limit = chk_fp_mul(chk_fp_mul(chk_scale, seq_eref), seq_ptrial);
    if (chk_low_drive) begin
      chk_error_trial = chk_fp_mul(chk_error_trial, chk_pow_ref);
      chk_error_limit = chk_fp_mul(chk_error_limit, chk_pow_trial);
    end
    chk_power_delta = chk_fp_sub(seq_ptrial, seq_pref) & 32'h7FFF_FFFF;
    chk_power_tol = chk_fp_scale(seq_pref, 3);
    chk_power_bad = chk_fp_greater(chk_power_delta, chk_power_tol);
    chk_error_rose = chk_fp_greater(chk_error_trial, chk_error_limit);
    chk_judged = seq_engine_state == VL_ENGINE_JUDGE && !seq_drain &&
        (seq_trial_restore || seq_trial_accept);
  end

  a_power_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_judged && chk_power_bad |-> seq_trial_restore && !seq_ev_rollback && seq_ev_restore)
  else $error("input power changed beyond P_r/8 but the pair was not repeated");

  a_no_commit_of_worse :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_judged && !chk_power_bad && chk_error_rose |-> seq_trial_restore && seq_ev_rollback)
  else $error("trial whose drive-bounded error rose beyond the margin was not rolled back");

  a_accept_when_not_worse :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_judged && !chk_power_bad && !chk_error_rose |-> seq_trial_accept)
  else $error("trial within the margin was not accepted");

  c_low_drive_judged :
  cover property (@(posedge clk) disable iff (!rst_n) chk_judged && !chk_power_bad && chk_low_drive);

  // ---------------------------------------------------------------------------
  // Status and interrupt
  // ---------------------------------------------------------------------------
  for (genvar bit_index = 0; bit_index < VL_NUM_STATUS; bit_index++) begin : g_status
    a_set_wins :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_status_set[bit_index] |=> seq_status[bit_index])
    else $error("status bit %0d not set after its event", bit_index);

    a_sticky :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_status[bit_index] && !reg_status_clr[bit_index] |=> seq_status[bit_index])
    else $error("status bit %0d cleared without a write", bit_index);

    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        reg_status_clr[bit_index] && !seq_status_set[bit_index] |=> !seq_status[bit_index])
    else $error("status bit %0d not cleared by its write", bit_index);

    a_no_spurious_set :
    assert property (@(posedge clk) disable iff (!rst_n)
        !seq_status[bit_index] && !seq_status_set[bit_index] |=> !seq_status[bit_index])
    else $error("status bit %0d set without an event", bit_index);
  end

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) seq_irq == |(seq_status & chk_irq_en_prev))
  else $error("irq differs from STATUS and IRQ_EN");

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  for (genvar counter = 0; counter < VL_NUM_CNT; counter++) begin : g_cnt
    wire  [CHK_COUNT_W-1:0] chk_count = seq_cnt[counter*VL_CNT_W+:CHK_COUNT_W];
    wire                    chk_overflow = seq_cnt[counter*VL_CNT_W+CHK_COUNT_W];
    logic [CHK_COUNT_W-1:0] chk_count_prev;
    logic                   chk_overflow_prev;
    logic                   chk_clear_prev;
    logic                   chk_inc_prev;

    always_ff @(posedge clk) begin
      chk_count_prev    <= chk_count;
      chk_overflow_prev <= chk_overflow;
      chk_clear_prev    <= reg_cnt_clr[counter];
      chk_inc_prev      <= seq_cnt_inc[counter];
    end

    a_no_decrease :
    assert property (@(posedge clk) disable iff (!rst_n) !chk_clear_prev |->
        chk_count == chk_count_prev || chk_count == chk_count_prev + 1'b1)
    else $error("counter %0d moved by other than zero or one without a clear", counter);

    a_overflow_sticky :
    assert property (@(posedge clk) disable iff (!rst_n) !chk_clear_prev && chk_overflow_prev
        |-> chk_overflow)
    else $error("counter %0d lost its overflow bit without a clear", counter);

    a_clear_result :
    assert property (@(posedge clk) disable iff (!rst_n) chk_clear_prev |->
        chk_count <= 1 && !chk_overflow)
    else $error("counter %0d above one or overflowed after a clear", counter);

    a_clear_keeps_increment :
    assert property (@(posedge clk) disable iff (!rst_n) chk_clear_prev |->
        chk_count == CHK_COUNT_W'(chk_inc_prev) && !chk_overflow)
    else $error("counter %0d lost an increment that met its clear", counter);

    a_increment :
    assert property (@(posedge clk) disable iff (!rst_n)
        !chk_clear_prev && chk_inc_prev && !(&chk_count_prev) |->
        chk_count == chk_count_prev + 1'b1 && chk_overflow == chk_overflow_prev)
    else $error("counter %0d did not count its event", counter);

    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n) !chk_clear_prev && !chk_inc_prev |->
        chk_count == chk_count_prev && chk_overflow == chk_overflow_prev)
    else $error("counter %0d moved without an event or a clear", counter);

    a_saturate :
    assert property (@(posedge clk) disable iff (!rst_n)
        !chk_clear_prev && chk_inc_prev && (&chk_count_prev) |-> (&chk_count) && chk_overflow)
    else $error("counter %0d did not saturate and set its overflow bit", counter);

    a_overflow_status :
    assert property (@(posedge clk) disable iff (!rst_n) chk_overflow && !chk_overflow_prev |->
        seq_status[VL_ST_CNT_OVF])
    else $error("counter %0d overflowed without CNT_OVF", counter);
  end

endmodule
