// ============================================================================
// vl_fsc_chk.sv : fair-share controller pulse and update assertions
// ============================================================================
module vl_fsc_chk #(
    parameter integer NUM_CARRIERS = 8
) (
    input wire clk,
    input wire rst_n,

    input wire seq_frame_start,
    input wire seq_synth_req,
    input wire seq_commit_apply,
    input wire seq_commit_pending,
    input wire seq_cfr_hold,
    input wire reg_cmd_commit,
    input wire fsc_synth_done,
    input wire fsc_synth_busy,
    input wire fsc_commit_wait,
    input wire fsc_syn_start,
    input wire fsc_job_commit,
    input wire [2:0] fsc_state,

    input wire [              15:0] reg_threshold,
    input wire [              31:0] reg_fsc_cfg,
    input wire [              31:0] reg_fsc_thr,
    input wire [              31:0] reg_fsc_guard,
    input wire [NUM_CARRIERS-1:0] reg_act_enable,
    input wire [NUM_CARRIERS*16-1:0] reg_act_budget,

    input wire        meas_done,
    input wire        ctl_done,
    input wire [15:0] fsc_eval_floor,
    input wire [31:0] fsc_eval_guard,

    input wire        fsc_dec_any,
    input wire        fsc_dec_en,
    input wire [ 7:0] fsc_dec_wstep,
    input wire [31:0] fsc_dec_thr,
    input wire        fsc_dec_update,
    input wire        fsc_update_swap,
    input wire        fsc_update_pend,
    input wire        fsc_thr_raised,
    input wire [15:0] fsc_offset,
    input wire [15:0] fsc_offset_new,
    input wire [15:0] fsc_upd_thresh,

    input wire       fsc_ctx_tag,
    input wire [1:0] fsc_ctx_active,
    input wire [1:0] fsc_ctx_bank,
    input wire       fsc_bank_sel,
    input wire       fsc_bank_valid,

    input wire                       fsc_pulse_wr_en,
    input wire                       fsc_pulse_wr_bank,
    input wire [                6:0] fsc_pulse_wr_addr,
    input wire [                1:0] cpg1_bank_busy,
    input wire [                1:0] cpg2_bank_busy,
    input wire [NUM_CARRIERS*16-1:0] fsc_weight,
    input wire [NUM_CARRIERS*16-1:0] fsc_new_weight,
    input wire                       fsc_new_valid,
    input wire [NUM_CARRIERS*32-1:0] fsc_syn_freq,
    input wire [ NUM_CARRIERS*2-1:0] fsc_syn_class
);

  `include "vl_defs.vh"

  localparam integer CHK_SYNTH_LIMIT = 3072;
  localparam [2:0] CHK_FSC_WRITE = 3'd3;

  // ---------------------------------------------------------------------------
  // Request tracking
  // ---------------------------------------------------------------------------
  logic                            chk_armed;
  logic                            chk_ready;
  logic        [VL_PULSE_HALF-1:0] chk_written;
  int unsigned                     chk_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_armed   <= 1'b0;
      chk_ready   <= 1'b0;
      chk_written <= '0;
      chk_age     <= 0;
    end else begin
      if (seq_synth_req && !chk_armed) begin
        chk_armed <= 1'b1;
        chk_age   <= 0;
      end else if (chk_armed) begin
        chk_age <= chk_age + 1;
      end

      if (fsc_syn_start) begin
        chk_written <= '0;
      end else if (fsc_pulse_wr_en) begin
        chk_written[fsc_pulse_wr_addr] <= 1'b1;
      end

      if (fsc_synth_done) begin
        chk_armed <= 1'b0;
        chk_ready <= 1'b1;
      end else if (seq_frame_start && seq_commit_apply) begin
        chk_ready <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pulse store writes
  // ---------------------------------------------------------------------------
  a_wr_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_pulse_wr_en |-> (fsc_pulse_wr_bank != fsc_bank_sel))
  else $error("pulse tap written into the bank in force");

  a_wr_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_pulse_wr_en |-> !cpg1_bank_busy[fsc_pulse_wr_bank] && !cpg2_bank_busy[fsc_pulse_wr_bank])
  else $error("pulse tap written into a bank that a generator still holds");

  a_wr_in_synth :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_pulse_wr_en |-> fsc_synth_busy)
  else $error("pulse tap written outside a synthesis");

  a_wr_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_pulse_wr_en |-> !chk_written[fsc_pulse_wr_addr])
  else $error("pulse tap written twice in one synthesis");

  // ---------------------------------------------------------------------------
  // Synthesis handshake
  // ---------------------------------------------------------------------------
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_synth_done |-> chk_armed)
  else $error("synthesis done without an open request");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_synth_done |=> !fsc_synth_done)
  else $error("synthesis done held for more than one cycle");

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_synth_done |-> &chk_written)
  else $error("synthesis done before every tap was written");

  a_synth_time :
  assert property (@(posedge clk) disable iff (!rst_n) chk_armed |-> (chk_age < CHK_SYNTH_LIMIT))
  else $error("synthesis took longer than 3072 cycles");

  // An update synthesis may be running, a commit synthesis may not.
  a_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_synth_req |-> !fsc_commit_wait && !(fsc_job_commit && fsc_state != 3'd0) && !chk_armed)
  else $error("commit synthesis requested while one is running");

  // The synthesizer takes the carrier set at its start; the set it was given
  // must not change while it writes the taps.
  a_syn_set_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fsc_state == CHK_FSC_WRITE) && !fsc_syn_start |-> $stable(fsc_syn_freq) && $stable(fsc_syn_class))
  else $error("carrier set changed during a pulse synthesis");

  a_busy_on_req :
  assert property (@(posedge clk) disable iff (!rst_n) seq_synth_req |=> fsc_synth_busy)
  else $error("synthesis busy not raised by a request");

  a_apply_frame :
  assert property (@(posedge clk) disable iff (!rst_n) seq_commit_apply |-> seq_frame_start)
  else $error("commit applied away from a frame start");

  a_apply_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_commit_apply |-> chk_ready && !fsc_synth_busy)
  else $error("commit applied without a finished synthesis");

  // ---------------------------------------------------------------------------
  // Contexts and bank in force
  // ---------------------------------------------------------------------------
  a_tag_on_frame :
  assert property (@(posedge clk) disable iff (!rst_n) (fsc_ctx_tag != $past(
      fsc_ctx_tag
  )) |-> $past(
      seq_frame_start
  ))
  else $error("context tag changed away from a frame start");

  a_tag_flips :
  assert property (@(posedge clk) disable iff (!rst_n) seq_frame_start |=> (fsc_ctx_tag != $past(
      fsc_ctx_tag
  )))
  else $error("context tag did not flip at a frame start");

  a_ctx_bank :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_ctx_bank[fsc_ctx_tag] == fsc_bank_sel)
  else $error("selected context names a bank other than the bank in force");

  a_ctx_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_ctx_active[fsc_ctx_tag] |-> fsc_bank_valid)
  else $error("selected context active on an invalid bank");

  a_bank_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n) (fsc_bank_sel != $past(
      fsc_bank_sel
  )) |-> $past(
      seq_frame_start && (seq_commit_apply || fsc_update_swap)
  ))
  else $error("pulse bank swapped without a commit or update");

  a_weight_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n) (fsc_weight != $past(
      fsc_weight
  )) |-> $past(
      seq_frame_start && (seq_commit_apply || fsc_update_swap)
  ))
  else $error("weights changed without a commit or update");

  a_commit_swap :
  assert property (@(posedge clk) disable iff (!rst_n) seq_commit_apply |=>
      fsc_bank_sel != $past(fsc_bank_sel) && fsc_weight == $past(fsc_new_weight) &&
      fsc_bank_valid == $past(fsc_new_valid))
  else $error("commit did not swap the bank and weights in its frame-start cycle");

  a_offset_on_update :
  assert property (@(posedge clk) disable iff (!rst_n) (fsc_offset != $past(
      fsc_offset
  )) |-> $past(
      fsc_update_swap
  ))
  else $error("threshold offset changed without an update swap");

  // ---------------------------------------------------------------------------
  // Settings sampled at F'
  // ---------------------------------------------------------------------------
  // FSC_CFG, FSC_THR and FSC_GUARD as held in the cycle that ends with edge
  // F', the cycle after a frame-start cycle, serve the evaluation of the
  // frame that F' ends and its decision at F' + VL_FSC_DECIDE, whatever is
  // written in between. Frames are at least 1,024 cycles long, so at most
  // three F' lie within one decision delay.
  localparam int CHK_SET_DEPTH = 4;

  // {FSC_GUARD, SIGNAL_FLOOR} and {FSC_THR, FSC_EN, WEIGHT_STEP}
  logic            [             47:0] chk_eval_now;
  logic            [             40:0] chk_dec_now;
  logic                              chk_started;
  longint unsigned                   chk_cycle;
  logic            [CHK_SET_DEPTH-1:0] chk_set_valid;
  longint unsigned                   chk_set_cycle  [CHK_SET_DEPTH];
  logic            [             40:0] chk_set_dec    [CHK_SET_DEPTH];
  int unsigned                       chk_set_next;
  logic                              chk_last_valid;
  logic            [             47:0] chk_last_eval;
  logic                              chk_eval_open;
  logic            [             47:0] chk_eval_set;
  logic                              chk_dec_found;
  logic            [             40:0] chk_dec_set;

  assign chk_eval_now = {reg_fsc_guard, reg_fsc_cfg[31:16]};
  assign chk_dec_now  = {reg_fsc_thr, reg_fsc_cfg[8:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_started    <= 1'b0;
      chk_cycle      <= 0;
      chk_set_valid  <= '0;
      chk_set_next   <= 0;
      chk_last_valid <= 1'b0;
      chk_last_eval  <= '0;
      chk_eval_open  <= 1'b0;
      chk_eval_set   <= '0;
    end else begin
      chk_started <= seq_frame_start;
      chk_cycle   <= chk_cycle + 1;
      if (chk_started) begin
        chk_set_valid[chk_set_next] <= 1'b1;
        chk_set_cycle[chk_set_next] <= chk_cycle;
        chk_set_dec[chk_set_next]   <= chk_dec_now;
        chk_set_next                <= (chk_set_next + 1) % CHK_SET_DEPTH;
        chk_last_valid              <= 1'b1;
        chk_last_eval               <= chk_eval_now;
      end
      // meas_done belongs to the frame that the latest F' ended
      if (meas_done) begin
        chk_eval_open <= chk_started || chk_last_valid;
        chk_eval_set  <= chk_started ? chk_eval_now : chk_last_eval;
      end else if (ctl_done) begin
        chk_eval_open <= 1'b0;
      end
    end
  end

  always_comb begin
    chk_dec_found = 1'b0;
    chk_dec_set   = '0;
    for (int i = 0; i < CHK_SET_DEPTH; i++) begin
      if (chk_set_valid[i] && (chk_set_cycle[i] + VL_FSC_DECIDE == chk_cycle)) begin
        chk_dec_found = 1'b1;
        chk_dec_set   = chk_set_dec[i];
      end
    end
  end

  a_meas_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) meas_done |-> !seq_frame_start)
  else $error("meas_done in a frame-start cycle");

  a_eval_settings :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_eval_open |-> ({fsc_eval_guard, fsc_eval_floor} == chk_eval_set))
  else $error("evaluation read SIGNAL_FLOOR or FSC_GUARD other than sampled at its F'");

  a_decision_settings :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_dec_any |-> chk_dec_found && ({fsc_dec_thr, fsc_dec_en, fsc_dec_wstep} == chk_dec_set))
  else $error("decision took FSC_EN, WEIGHT_STEP or FSC_THR other than sampled at its F'");

  // ---------------------------------------------------------------------------
  // Weight updates
  // ---------------------------------------------------------------------------
  localparam integer CHK_APPLY_GAP = VL_FSC_DECIDE - 1;

  int unsigned chk_since_swap;
  int unsigned chk_since_decision;
  int unsigned chk_weight_sum;
  logic        chk_budget_on;
  logic [15:0] chk_dec_max;
  int unsigned chk_since_change;
  logic        chk_limit_known;
  logic [15:0] chk_thresh_prev;
  logic [15:0] chk_thr_max_prev;
  logic        chk_limit_change;
  logic        chk_raise_in_force;

  always_comb begin
    chk_weight_sum = 0;
    chk_budget_on  = 1'b0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      chk_weight_sum += fsc_weight[16*c+:16];
      if (reg_act_enable[c] && reg_act_budget[16*c+:16] != 16'd0) chk_budget_on = 1'b1;
    end
  end

  // The offset bound is known only while THRESH and THR_MAX are those seen
  // by the decision that last raised the offset, from its frame start F' on.
  // A change drops the bound in the cycle that first holds the new value,
  // because the bound of the last raise does not apply to that value.
  always_ff @(posedge clk) begin
    chk_thresh_prev  <= reg_threshold;
    chk_thr_max_prev <= reg_fsc_thr[31:16];
  end

  assign chk_limit_change = (reg_threshold != chk_thresh_prev) ||
      (reg_fsc_thr[31:16] != chk_thr_max_prev);

  // A raise decided under a CFR hold is judged on the threshold of the held
  // context, which can predate THRESH, so the bound is taken up again only
  // from a raise whose T is the unsaturated THRESH + O and whose THR_MAX is
  // the one in the register.
  assign chk_raise_in_force = (32'(reg_threshold) + 32'(fsc_offset) == 32'(fsc_upd_thresh)) &&
      (chk_dec_max == reg_fsc_thr[31:16]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_since_swap     <= VL_DRAIN_CYC;
      chk_since_decision <= 0;
      chk_dec_max        <= '0;
      chk_since_change   <= 0;
      chk_limit_known    <= 1'b1;
    end else begin
      if (seq_frame_start && (seq_commit_apply || fsc_update_swap)) chk_since_swap <= 1;
      else if (chk_since_swap < VL_DRAIN_CYC) chk_since_swap <= chk_since_swap + 1;

      if (fsc_dec_update) chk_since_decision <= 1;
      else if (chk_since_decision < 2 * VL_FSC_DECIDE) chk_since_decision <= chk_since_decision + 1;

      if (fsc_dec_update) chk_dec_max <= chk_dec_set[40:25];

      if (chk_limit_change) begin
        chk_since_change <= 0;
        chk_limit_known  <= 1'b0;
      end else begin
        if (chk_since_change < 4 * VL_FSC_DECIDE) chk_since_change <= chk_since_change + 1;
        if (fsc_thr_raised && chk_raise_in_force && chk_since_change > VL_FSC_DECIDE + 4)
          chk_limit_known <= 1'b1;
      end
    end
  end

  // seq_frame_start of VL_FSC_DECIDE + 1 edges before, through a ring of
  // VL_FSC_DECIDE entries. $past of that depth costs Verilator a copy of
  // every stage on every edge.
  logic chk_frame_ring[VL_FSC_DECIDE];
  logic chk_frame_old;
  int   chk_frame_ptr;

  always_ff @(posedge clk) begin
    chk_frame_old <= chk_frame_ring[chk_frame_ptr];
    chk_frame_ring[chk_frame_ptr] <= seq_frame_start;
    chk_frame_ptr <= (chk_frame_ptr < 0 || chk_frame_ptr >= VL_FSC_DECIDE - 1) ? 0 :
        chk_frame_ptr + 1;
  end

  a_update_swap_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_update_swap |-> seq_frame_start && !seq_cfr_hold)
  else $error("update applied away from a frame start or during a CFR hold");

  a_update_swap_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_update_swap |-> (chk_since_decision >= CHK_APPLY_GAP))
  else $error("update applied before F' + 2*VL_FSC_DECIDE");

  a_one_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_frame_start && (seq_commit_apply || fsc_update_swap)) |->
      !(seq_commit_apply && fsc_update_swap) && !(fsc_update_pend && seq_commit_pending))
  else $error("commit and update both lead to one swap");

  a_pend_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(fsc_update_pend && seq_commit_pending))
  else $error("UPDATE_PEND and COMMIT_PEND set together");

  a_decision_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_dec_update |-> chk_frame_old)
  else $error("update decided away from edge F' + VL_FSC_DECIDE");

  a_decision_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_dec_update |-> !fsc_update_pend && !seq_commit_pending && !reg_cmd_commit)
  else $error("update decided while a commit or another update is open");

  a_pend_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(fsc_update_pend) |-> $past(fsc_dec_update))
  else $error("UPDATE_PEND set without a decision");

  a_pend_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(fsc_update_pend) |-> $past(fsc_update_swap || reg_cmd_commit))
  else $error("UPDATE_PEND cleared without a swap or a commit");

  a_swap_pending :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_update_swap |-> fsc_update_pend)
  else $error("update applied without UPDATE_PEND");

  a_wr_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_pulse_wr_en |-> (chk_since_swap >= VL_DRAIN_CYC))
  else $error("idle bank written before the drain interval");

  a_weight_sum :
  assert property (@(posedge clk) disable iff (!rst_n) chk_weight_sum <= VL_PULSE_ONE)
  else $error("weights sum to more than 16384");

  a_weight_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) chk_budget_on |-> (chk_weight_sum != 0))
  else $error("carrier enabled with every weight zero");

  a_raise_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_thr_raised |->
      (32'(fsc_upd_thresh) + 32'(fsc_offset_new) - 32'(fsc_offset) <= 32'(chk_dec_max)))
  else $error("threshold raised beyond THR_MAX");

  a_offset_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((chk_limit_known && !chk_limit_change) || fsc_offset == 16'd0) |->
      (32'(reg_threshold) + 32'(fsc_offset) <=
       ((reg_threshold > reg_fsc_thr[31:16]) ? 32'(reg_threshold) : 32'(reg_fsc_thr[31:16]))))
  else $error("THRESH + O above max(THRESH, THR_MAX)");

endmodule
