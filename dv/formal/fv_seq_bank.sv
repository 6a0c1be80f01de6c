// ============================================================================
// fv_seq_bank.sv : coefficient bank ownership proof harness
// ============================================================================
module fv_seq_bank (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_adapt_en,
    input logic        reg_adapt_cont,
    input logic        reg_step_only,
    input logic        reg_dpd_bypass,
    input logic [31:0] reg_adp_cfg,
    input logic [31:0] reg_adp_sched,
    input logic        reg_cmd_commit,
    input logic        reg_cmd_swap,
    input logic        reg_coef_wr_en,
    input logic        reg_coef_wr_bank,
    input logic        fsc_synth_done,
    input logic        fsc_thr_raised,
    input logic        fsc_silent,
    input logic        cap_busy,
    input logic        cap_rec_end,
    input logic        cap_done,
    input logic        cap_reject,
    input logic [ 3:0] cap_reason,
    input logic [31:0] cap_energy,
    input logic [31:0] cap_power,
    input logic        nwt_busy,
    input logic        nwt_done,
    input logic        nwt_fail,
    input logic        nwt_cap_rd_en,
    input logic        nwt_coef_wr_en,
    input logic        nwt_coef_wr_bank
);

  `include "vl_defs.vh"
  `include "vl_regmap.vh"

  localparam logic [1:0] FV_KIND_REF = 2'd1;
  localparam logic [1:0] FV_KIND_EVAL = 2'd2;

  // ---------------------------------------------------------------------------
  // Reset at the first edge, none after
  // ---------------------------------------------------------------------------
  logic fv_started = 1'b0;

  always_ff @(posedge clk) fv_started <= 1'b1;

  always_comb begin
    if (!fv_started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic       seq_cap_start;
  logic       seq_nwt_start;
  logic       seq_nwt_bank;
  logic       seq_commit_pending;
  logic       seq_coef_bank;
  logic       seq_coef_committed;
  logic       seq_swap_ok;
  logic [1:0] seq_coef_wr_ok;

  vl_seq #(
      .DPD_ORDER(3)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_frame_log2    (5'd10),
      .reg_adapt_en      (reg_adapt_en),
      .reg_adapt_cont    (reg_adapt_cont),
      .reg_step_only     (reg_step_only),
      .reg_dpd_bypass    (reg_dpd_bypass),
      .reg_adp_cfg       (reg_adp_cfg),
      .reg_adp_sched     (reg_adp_sched),
      .reg_cmd_commit    (reg_cmd_commit),
      .reg_cmd_swap      (reg_cmd_swap),
      .reg_status_clr    (14'd0),
      .reg_cnt_clr       (15'd0),
      .reg_irq_en        (14'd0),
      .reg_coef_wr_en    (reg_coef_wr_en),
      .reg_coef_wr_bank  (reg_coef_wr_bank),
      .top_underflow     (1'b0),
      .pk1_unserved      (1'b0),
      .pk2_unserved      (1'b0),
      .act_lim_clip      (1'b0),
      .fsc_synth_done    (fsc_synth_done),
      .fsc_thr_raised    (1'b0),
      .fsc_silent        (1'b0),
      .cap_busy          (cap_busy),
      .cap_rec_end       (cap_rec_end),
      .cap_done          (cap_done),
      .cap_reject        (cap_reject),
      .cap_reason        (cap_reason),
      .cap_energy        (cap_energy),
      .cap_power         (cap_power),
      .seq_cap_start     (seq_cap_start),
      .nwt_busy          (nwt_busy),
      .nwt_done          (nwt_done),
      .nwt_fail          (nwt_fail),
      .nwt_cap_rd_en     (nwt_cap_rd_en),
      .nwt_coef_wr_en    (nwt_coef_wr_en),
      .nwt_coef_wr_bank  (nwt_coef_wr_bank),
      .seq_nwt_start     (seq_nwt_start),
      .seq_nwt_bank      (seq_nwt_bank),
      .seq_step_halvings (),
      .seq_frame_start   (),
      .seq_synth_req     (),
      .seq_commit_apply  (),
      .seq_commit_pending(seq_commit_pending),
      .seq_cfr_hold      (),
      .seq_coef_bank     (seq_coef_bank),
      .seq_coef_committed(seq_coef_committed),
      .seq_trial         (),
      .seq_host_loaded   (),
      .seq_swap_ok       (seq_swap_ok),
      .seq_coef_wr_ok    (seq_coef_wr_ok),
      .seq_engine_state  (),
      .seq_adp_stat      (),
      .seq_eref          (),
      .seq_etrial        (),
      .seq_pref          (),
      .seq_ptrial        (),
      .seq_status        (),
      .seq_cnt           (),
      .seq_irq           ()
  );

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  always_comb begin
    if (reg_cmd_swap) assume (seq_swap_ok);
    if (reg_cmd_commit) assume (!seq_commit_pending);
    if (reg_coef_wr_en) assume (seq_coef_wr_ok[reg_coef_wr_bank]);
  end

  // ---------------------------------------------------------------------------
  // Capture unit: one capture per start, ended by done or reject
  // ---------------------------------------------------------------------------
  logic fv_cap_open;

  always_ff @(posedge clk) begin
    if (!rst_n) fv_cap_open <= 1'b0;
    else if (seq_cap_start) fv_cap_open <= 1'b1;
    else if (cap_done || cap_reject) fv_cap_open <= 1'b0;
  end

  // A start may meet the end of the previous capture, and busy is low in
  // the cycle of the end.
  always_comb begin
    assume (cap_busy == (fv_cap_open && !cap_done && !cap_reject));
    if (cap_done || cap_reject) assume (fv_cap_open && !(cap_done && cap_reject));
  end

  // ---------------------------------------------------------------------------
  // Newton engine: one step per start. The candidate write is registered
  // from the bank the sequencer names, within the step.
  // ---------------------------------------------------------------------------
  logic fv_step_open;
  logic fv_step_open_prev;
  logic fv_nwt_bank_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) fv_step_open <= 1'b0;
    else if (seq_nwt_start) fv_step_open <= 1'b1;
    else if (nwt_done) fv_step_open <= 1'b0;
    fv_step_open_prev <= rst_n && fv_step_open && !nwt_done;
    fv_nwt_bank_prev  <= seq_nwt_bank;
  end

  always_comb begin
    assume (nwt_busy == fv_step_open);
    if (nwt_done) assume (fv_step_open && !seq_nwt_start);
    if (nwt_fail) assume (nwt_done);
    if (nwt_cap_rd_en) assume (fv_step_open);
    if (nwt_coef_wr_en) assume (fv_step_open_prev && nwt_coef_wr_bank == fv_nwt_bank_prev);
  end

  // ---------------------------------------------------------------------------
  // Engine states
  // ---------------------------------------------------------------------------
  wire [3:0] fv_state = u_seq.seq_engine_state;
  wire [1:0] fv_kind = u_seq.u_adapt.seq_cap_kind;
  wire fv_drain = u_seq.u_adapt.seq_drain;
  wire fv_nwt_active = u_seq.u_adapt.seq_nwt_active;
  wire fv_ref_state = (fv_state == VL_ENGINE_WAIT && fv_kind == FV_KIND_REF) ||
      (fv_state == VL_ENGINE_REF);
  wire fv_trial_state = (fv_state == VL_ENGINE_WAIT && fv_kind == FV_KIND_EVAL) ||
      (fv_state == VL_ENGINE_EVAL) || (fv_state == VL_ENGINE_JUDGE);
  wire fv_nwt_state = (fv_state == VL_ENGINE_GRAM) || (fv_state == VL_ENGINE_SOLVE) ||
      (fv_state == VL_ENGINE_WRITE);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
`ifdef FV_ENGINE_BANK
      if (nwt_coef_wr_en) begin
        assert (nwt_coef_wr_bank != seq_coef_bank);
        assert (nwt_coef_wr_bank != seq_coef_committed);
      end
      if (reg_coef_wr_en) begin
        assert (reg_coef_wr_bank != seq_coef_bank);
        assert (reg_coef_wr_bank != seq_coef_committed);
      end

      // supporting invariants
      if (fv_step_open) assert (fv_nwt_active);
      if (fv_nwt_active && !fv_step_open) assert (seq_nwt_start);
      if (fv_nwt_active) begin
        assert (seq_nwt_bank != seq_coef_committed);
        assert (seq_coef_bank == seq_coef_committed);
        assert (!u_seq.seq_trial);
        assert (fv_nwt_state || fv_drain);
      end
      assert (u_seq.seq_trial == (seq_coef_bank != seq_coef_committed));
      if (fv_ref_state || fv_trial_state) assert (seq_nwt_bank != seq_coef_committed);
      if (u_seq.seq_trial) assert (!fv_drain);
      if (!fv_drain) assert (u_seq.seq_trial == fv_trial_state);
      if (fv_drain) assert (fv_state != VL_ENGINE_IDLE);
`endif
    end
  end

endmodule
