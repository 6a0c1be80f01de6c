// ============================================================================
// vl_seq.v : frames, commit, banks, adaptation, status and counters
// ============================================================================
module vl_seq #(
    parameter integer DPD_ORDER = 7,
    parameter integer COUNT_W   = 31
) (
    input wire clk,
    input wire rst_n,

    // configuration and commands
    input wire [ 4:0] reg_frame_log2,
    input wire        reg_adapt_en,
    input wire        reg_adapt_cont,
    input wire        reg_step_only,
    input wire        reg_dpd_bypass,
    input wire [31:0] reg_adp_cfg,
    input wire [31:0] reg_adp_sched,
    input wire        reg_cmd_commit,
    input wire        reg_cmd_swap,
    input wire [13:0] reg_status_clr,
    input wire [14:0] reg_cnt_clr,
    input wire [13:0] reg_irq_en,
    input wire        reg_coef_wr_en,
    input wire        reg_coef_wr_bank,

    // events
    input wire top_underflow,
    input wire pk1_unserved,
    input wire pk2_unserved,
    input wire act_lim_clip,
    input wire fsc_synth_done,
    input wire fsc_thr_raised,
    input wire fsc_silent,

    // capture unit
    input  wire        cap_busy,
    input  wire        cap_rec_end,
    input  wire        cap_done,
    input  wire        cap_reject,
    input  wire [ 3:0] cap_reason,
    input  wire [31:0] cap_energy,
    input  wire [31:0] cap_power,
    output wire        seq_cap_start,

    // Newton engine
    input  wire       nwt_busy,
    input  wire       nwt_done,
    input  wire       nwt_fail,
    input  wire       nwt_cap_rd_en,
    input  wire       nwt_coef_wr_en,
    input  wire       nwt_coef_wr_bank,
    output wire       seq_nwt_start,
    output wire       seq_nwt_reuse,
    output wire       seq_nwt_bank,
    output wire [3:0] seq_step_halvings,

    // frames and commit
    output reg  seq_frame_start,
    output reg  seq_synth_req,
    output reg  seq_commit_apply,
    output reg  seq_commit_pending,
    output wire seq_cfr_hold,

    // coefficient banks
    output reg        seq_coef_bank,
    output reg        seq_coef_committed,
    output reg        seq_trial,
    output reg  [1:0] seq_host_loaded,
    output wire       seq_swap_ok,
    output wire [1:0] seq_coef_wr_ok,
    output wire [3:0] seq_engine_state,

    // adaptation results
    output wire [31:0] seq_adp_stat,
    output wire [31:0] seq_eref,
    output wire [31:0] seq_etrial,
    output wire [31:0] seq_pref,
    output wire [31:0] seq_ptrial,

    // status, counters, interrupt
    output reg  [     13:0] seq_status,
    output wire [15*32-1:0] seq_cnt,
    output reg              seq_irq
);

  `include "vl_defs.vh"
  `include "vl_regmap.vh"

  localparam integer SEQ_NUM_BANKS = 2;
  // COUNT_W below VL_CNT_W - 1 only shortens the saturation proof
  localparam integer SEQ_COUNT_W = COUNT_W;
  localparam integer SEQ_OVF_BIT = VL_CNT_W - 1;
  localparam integer SEQ_PAD_W = SEQ_OVF_BIT - SEQ_COUNT_W;
  localparam [SEQ_COUNT_W-1:0] SEQ_COUNT_ONE = {{(SEQ_COUNT_W - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Frame counter
  // ==========================================================================
  reg                       seq_run;
  reg  [VL_FRAME_CNT_W-1:0] seq_frame_cnt;
  reg                       seq_synth_ready;

  wire [VL_FRAME_CNT_W-1:0] seq_frame_mask = ~({VL_FRAME_CNT_W{1'b1}} << reg_frame_log2);

  // The count holds at zero through the first edge out of reset, where the
  // input ready rises, so that it reads k in the cycle that ends with edge k.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_run       <= 1'b0;
      seq_frame_cnt <= {VL_FRAME_CNT_W{1'b0}};
    end else begin
      seq_run <= 1'b1;
      if (seq_run) seq_frame_cnt <= seq_frame_cnt + 1'b1;
    end
  end

  always @* begin
    seq_frame_start  = seq_run && ((seq_frame_cnt & seq_frame_mask) == seq_frame_mask);
    seq_commit_apply = seq_frame_start && seq_synth_ready;
  end

  // ==========================================================================
  // Carrier commit
  // ==========================================================================
  // The pulse counts as ready one edge after fsc_synth_done, so a synthesis
  // that ends in a frame-start cycle is applied at the following frame start.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_commit_pending <= 1'b0;
      seq_synth_req      <= 1'b0;
      seq_synth_ready    <= 1'b0;
    end else begin
      seq_synth_req <= reg_cmd_commit;
      if (seq_commit_apply) begin
        seq_commit_pending <= 1'b0;
        seq_synth_ready    <= 1'b0;
      end else begin
        if (reg_cmd_commit) seq_commit_pending <= 1'b1;
        if (fsc_synth_done && seq_commit_pending) seq_synth_ready <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Adaptation
  // ==========================================================================
  wire       seq_trial_swap;
  wire       seq_trial_accept;
  wire       seq_trial_restore;
  wire       seq_freeze_rollback;
  wire       seq_ev_iter;
  wire       seq_ev_rollback;
  wire       seq_ev_restore;
  wire       seq_ev_rej_limit;

  // read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  wire [1:0] seq_cap_kind;
  wire       seq_drain;
  // verilator lint_on UNUSEDSIGNAL

  vl_seq_adapt #(
      .DPD_ORDER(DPD_ORDER)
  ) u_adapt (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_adapt_en       (reg_adapt_en),
      .reg_adapt_cont     (reg_adapt_cont),
      .reg_step_only      (reg_step_only),
      .reg_dpd_bypass     (reg_dpd_bypass),
      .reg_cmd_commit     (reg_cmd_commit),
      .reg_adp_cfg        (reg_adp_cfg),
      .reg_adp_sched      (reg_adp_sched),
      .seq_frame_start    (seq_frame_start),
      .seq_commit_apply   (seq_commit_apply),
      .seq_commit_pending (seq_commit_pending),
      .seq_coef_committed (seq_coef_committed),
      .seq_trial          (seq_trial),
      .cap_busy           (cap_busy),
      .cap_rec_end        (cap_rec_end),
      .cap_done           (cap_done),
      .cap_reject         (cap_reject),
      .cap_reason         (cap_reason),
      .cap_energy         (cap_energy),
      .cap_power          (cap_power),
      .seq_cap_start      (seq_cap_start),
      .nwt_busy           (nwt_busy),
      .nwt_done           (nwt_done),
      .nwt_fail           (nwt_fail),
      .nwt_cap_rd_en      (nwt_cap_rd_en),
      .nwt_coef_wr_en     (nwt_coef_wr_en),
      .seq_nwt_start      (seq_nwt_start),
      .seq_nwt_reuse      (seq_nwt_reuse),
      .seq_nwt_bank       (seq_nwt_bank),
      .seq_step_halvings  (seq_step_halvings),
      .seq_trial_swap     (seq_trial_swap),
      .seq_trial_accept   (seq_trial_accept),
      .seq_trial_restore  (seq_trial_restore),
      .seq_freeze_rollback(seq_freeze_rollback),
      .seq_ev_iter        (seq_ev_iter),
      .seq_ev_rollback    (seq_ev_rollback),
      .seq_ev_restore     (seq_ev_restore),
      .seq_ev_rej_limit   (seq_ev_rej_limit),
      .seq_cfr_hold       (seq_cfr_hold),
      .seq_engine_state   (seq_engine_state),
      .seq_cap_kind       (seq_cap_kind),
      .seq_drain          (seq_drain),
      .seq_adp_stat       (seq_adp_stat),
      .seq_eref           (seq_eref),
      .seq_etrial         (seq_etrial),
      .seq_pref           (seq_pref),
      .seq_ptrial         (seq_ptrial)
  );

  // ==========================================================================
  // Coefficient banks
  // ==========================================================================
  wire seq_engine_idle = (seq_engine_state == VL_ENGINE_IDLE);
  wire seq_engine_act = seq_freeze_rollback | seq_trial_restore | seq_trial_accept | seq_trial_swap;
  wire seq_host_swap = reg_cmd_swap & ~seq_engine_act;

  // A trial always sits in the active bank, so the two tags cover it.
  genvar bank;
  generate
    for (bank = 0; bank < SEQ_NUM_BANKS; bank = bank + 1) begin : g_bank
      assign seq_coef_wr_ok[bank] = ~reg_adapt_en & seq_engine_idle &
          (seq_coef_bank != bank) & (seq_coef_committed != bank);
    end
  endgenerate

  // An engine write wins, so a half-written candidate is never host-loaded.
  integer bank_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_host_loaded <= {SEQ_NUM_BANKS{1'b0}};
    end else begin
      for (bank_index = 0; bank_index < SEQ_NUM_BANKS; bank_index = bank_index + 1) begin
        if (nwt_coef_wr_en && nwt_coef_wr_bank == bank_index[0])
          seq_host_loaded[bank_index] <= 1'b0;
        else if (reg_coef_wr_en && reg_coef_wr_bank == bank_index[0])
          seq_host_loaded[bank_index] <= 1'b1;
      end
    end
  end

  assign seq_swap_ok = ~reg_adapt_en & seq_engine_idle & seq_host_loaded[~seq_coef_bank];

  // freeze rollback, then accept or rollback, then trial swap, then host swap
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_coef_bank      <= 1'b0;
      seq_coef_committed <= 1'b0;
      seq_trial          <= 1'b0;
    end else if (seq_freeze_rollback || seq_trial_restore) begin
      seq_coef_bank <= seq_coef_committed;
      seq_trial     <= 1'b0;
    end else if (seq_trial_accept) begin
      seq_coef_committed <= seq_coef_bank;
      seq_trial          <= 1'b0;
    end else if (seq_trial_swap) begin
      seq_coef_bank <= seq_nwt_bank;
      seq_trial     <= 1'b1;
    end else if (seq_host_swap) begin
      seq_coef_bank      <= ~seq_coef_bank;
      seq_coef_committed <= ~seq_coef_bank;
    end
  end

  // ==========================================================================
  // Event counters
  // ==========================================================================
  reg  [VL_NUM_CNT-1:0] seq_cnt_inc;
  wire [VL_NUM_CNT-1:0] seq_cnt_saturated;

  always @* begin
    seq_cnt_inc                   = {VL_NUM_CNT{1'b0}};
    seq_cnt_inc[VL_CNT_UNDERFLOW] = top_underflow;
    seq_cnt_inc[VL_CNT_UNSERVED1] = pk1_unserved;
    seq_cnt_inc[VL_CNT_UNSERVED2] = pk2_unserved;
    seq_cnt_inc[VL_CNT_LIM_CLIP]  = act_lim_clip;
    if (cap_reject) begin
      case (cap_reason)
        VL_REASON_CLIP:   seq_cnt_inc[VL_CNT_REJ_CLIP] = 1'b1;
        VL_REASON_GAP:    seq_cnt_inc[VL_CNT_REJ_GAP] = 1'b1;
        VL_REASON_UFLOW:  seq_cnt_inc[VL_CNT_REJ_UFLOW] = 1'b1;
        VL_REASON_BYPASS: seq_cnt_inc[VL_CNT_REJ_BYPASS] = 1'b1;
        VL_REASON_CORR:   seq_cnt_inc[VL_CNT_REJ_CORR] = 1'b1;
        VL_REASON_GAIN:   seq_cnt_inc[VL_CNT_REJ_GAIN] = 1'b1;
        default:          ;
      endcase
    end
    seq_cnt_inc[VL_CNT_ROLLBACK]   = seq_ev_rollback;
    seq_cnt_inc[VL_CNT_ACCEPT]     = seq_trial_accept;
    seq_cnt_inc[VL_CNT_ITER]       = seq_ev_iter;
    seq_cnt_inc[VL_CNT_SOLVE_FAIL] = nwt_done & nwt_fail;
    seq_cnt_inc[VL_CNT_RESTORE]    = seq_ev_restore;
  end

  genvar counter;
  generate
    for (counter = 0; counter < VL_NUM_CNT; counter = counter + 1) begin : g_cnt
      reg  [SEQ_COUNT_W-1:0] seq_count;
      reg                    seq_overflow;
      wire                   seq_at_max = &seq_count;

      // A clear that meets an increment keeps the increment.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seq_count    <= {SEQ_COUNT_W{1'b0}};
          seq_overflow <= 1'b0;
        end else if (reg_cnt_clr[counter]) begin
          seq_count    <= seq_cnt_inc[counter] ? SEQ_COUNT_ONE : {SEQ_COUNT_W{1'b0}};
          seq_overflow <= 1'b0;
        end else if (seq_cnt_inc[counter]) begin
          if (seq_at_max) seq_overflow <= 1'b1;
          else seq_count <= seq_count + SEQ_COUNT_ONE;
        end
      end

      assign seq_cnt_saturated[counter] = seq_cnt_inc[counter] & seq_at_max & ~reg_cnt_clr[counter];
      assign seq_cnt[counter*VL_CNT_W+:SEQ_COUNT_W] = seq_count;
      assign seq_cnt[counter*VL_CNT_W+SEQ_OVF_BIT] = seq_overflow;

      if (SEQ_PAD_W > 0) begin : g_pad
        assign seq_cnt[counter*VL_CNT_W+SEQ_COUNT_W+:SEQ_PAD_W] = {SEQ_PAD_W{1'b0}};
      end
    end
  endgenerate

  // ==========================================================================
  // Status and interrupt
  // ==========================================================================
  reg  [VL_NUM_STATUS-1:0] seq_status_set;
  wire [VL_NUM_STATUS-1:0] seq_status_next = (seq_status & ~reg_status_clr) | seq_status_set;

  always @* begin
    seq_status_set                    = {VL_NUM_STATUS{1'b0}};
    seq_status_set[VL_ST_UNDERFLOW]   = top_underflow;
    seq_status_set[VL_ST_UNSERVED]    = pk1_unserved | pk2_unserved;
    seq_status_set[VL_ST_LIM_CLIP]    = act_lim_clip;
    seq_status_set[VL_ST_COMMIT_DONE] = seq_commit_apply;
    seq_status_set[VL_ST_THR_RAISED]  = fsc_thr_raised;
    seq_status_set[VL_ST_SILENT]      = fsc_silent;
    seq_status_set[VL_ST_CAP_REJECT]  = cap_reject;
    seq_status_set[VL_ST_REJ_LIMIT]   = seq_ev_rej_limit;
    seq_status_set[VL_ST_SOLVE_FAIL]  = nwt_done & nwt_fail;
    seq_status_set[VL_ST_ROLLBACK]    = seq_ev_rollback;
    seq_status_set[VL_ST_ACCEPT]      = seq_trial_accept;
    seq_status_set[VL_ST_ITER_DONE]   = seq_ev_iter;
    seq_status_set[VL_ST_CNT_OVF]     = |seq_cnt_saturated;
    seq_status_set[VL_ST_SWAP_DONE]   = seq_host_swap;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_status <= {VL_NUM_STATUS{1'b0}};
      seq_irq    <= 1'b0;
    end else begin
      seq_status <= seq_status_next;
      seq_irq    <= |(seq_status_next & reg_irq_en);
    end
  end
endmodule
