// ============================================================================
// fv_fsc.sv : pulse bank and weight swap proof harness
// ============================================================================
module fv_fsc (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_cfr_en,
    input logic [15:0] reg_threshold,
    input logic [ 3:0] reg_window,
    input logic [ 4:0] reg_frame_log2,
    input logic [31:0] reg_fsc_cfg,
    input logic [31:0] reg_fsc_thr,
    input logic        reg_cmd_commit,
    input logic [63:0] reg_sh_freq,
    input logic [ 3:0] reg_sh_class,
    input logic [31:0] reg_sh_budget,
    input logic [ 1:0] reg_sh_enable,
    input logic [63:0] reg_act_freq,
    input logic [ 3:0] reg_act_class,
    input logic [31:0] reg_act_budget,
    input logic [ 1:0] reg_act_enable,
    input logic        seq_frame_start,
    input logic        seq_synth_req,
    input logic        seq_commit_apply,
    input logic        seq_commit_pending,
    input logic        seq_cfr_hold,
    input logic [15:0] cpg2_y_i,
    input logic [15:0] cpg2_y_q,
    input logic [17:0] cpg2_r_i,
    input logic [17:0] cpg2_r_q,
    input logic [ 1:0] cpg1_bank_busy,
    input logic [ 1:0] cpg2_bank_busy
);

  localparam int NUM_CARRIERS = 2;

  // ---------------------------------------------------------------------------
  // Reset at the first edge, none after
  // ---------------------------------------------------------------------------
  logic fv_started = 1'b0;
  logic fv_valid_prev = 1'b0;

  always_ff @(posedge clk) begin
    fv_started    <= 1'b1;
    fv_valid_prev <= rst_n;
  end

  always_comb begin
    if (!fv_started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // The sequencer applies a commit only in a frame-start cycle while the
  // commit is pending.
  always_comb begin
    if (seq_commit_apply) assume (seq_frame_start && seq_commit_pending);
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic [NUM_CARRIERS*16-1:0] fsc_weight;
  logic                       fsc_bank_sel;
  logic                       fsc_bank_valid;

  vl_fsc #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_fsc (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_cfr_en        (reg_cfr_en),
      .reg_threshold     (reg_threshold),
      .reg_window        (reg_window),
      .reg_frame_log2    (reg_frame_log2),
      .reg_fsc_cfg       (reg_fsc_cfg),
      .reg_fsc_thr       (reg_fsc_thr),
      .reg_cmd_commit    (reg_cmd_commit),
      .reg_sh_freq       (reg_sh_freq),
      .reg_sh_class      (reg_sh_class),
      .reg_sh_budget     (reg_sh_budget),
      .reg_sh_enable     (reg_sh_enable),
      .reg_act_freq      (reg_act_freq),
      .reg_act_class     (reg_act_class),
      .reg_act_budget    (reg_act_budget),
      .reg_act_enable    (reg_act_enable),
      .seq_frame_start   (seq_frame_start),
      .seq_synth_req     (seq_synth_req),
      .seq_commit_apply  (seq_commit_apply),
      .seq_commit_pending(seq_commit_pending),
      .seq_cfr_hold      (seq_cfr_hold),
      .fsc_synth_done    (),
      .fsc_synth_busy    (),
      .cpg2_y_i          (cpg2_y_i),
      .cpg2_y_q          (cpg2_y_q),
      .cpg2_r_i          (cpg2_r_i),
      .cpg2_r_q          (cpg2_r_q),
      .fsc_ctx_tag       (),
      .fsc_ctx_active    (),
      .fsc_ctx_bank      (),
      .fsc_ctx_thresh    (),
      .fsc_ctx_window    (),
      .fsc_pulse_wr_en   (),
      .fsc_pulse_wr_bank (),
      .fsc_pulse_wr_addr (),
      .fsc_pulse_wr_data (),
      .cpg1_bank_busy    (cpg1_bank_busy),
      .cpg2_bank_busy    (cpg2_bank_busy),
      .fsc_thr_raised    (),
      .fsc_silent        (),
      .fsc_update_pend   (),
      .fsc_share         (),
      .fsc_weight        (fsc_weight),
      .fsc_bank_sel      (fsc_bank_sel),
      .fsc_bank_valid    (fsc_bank_valid)
  );

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  wire                        fv_commit_swap = seq_frame_start && seq_commit_apply;
  wire                        fv_update_swap = u_fsc.fsc_update_swap;
  logic                       fv_commit_prev;
  logic                       fv_update_prev;
  logic                       fv_bank_prev;
  logic [NUM_CARRIERS*16-1:0] fv_weight_prev;
  logic [NUM_CARRIERS*16-1:0] fv_new_weight_prev;
  logic                       fv_new_valid_prev;

  always_ff @(posedge clk) begin
    fv_commit_prev     <= fv_commit_swap;
    fv_update_prev     <= fv_update_swap;
    fv_bank_prev       <= fsc_bank_sel;
    fv_weight_prev     <= fsc_weight;
    fv_new_weight_prev <= u_fsc.fsc_new_weight;
    fv_new_valid_prev  <= u_fsc.fsc_new_valid;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && fv_valid_prev) begin
`ifdef FV_COMMIT_SWAP
      // weights and bank move together, at a commit or update edge only
      if (fv_commit_prev) begin
        assert (fsc_bank_sel != fv_bank_prev);
        assert (fsc_weight == fv_new_weight_prev);
        assert (fsc_bank_valid == fv_new_valid_prev);
      end
      if (fsc_bank_sel != fv_bank_prev || fsc_weight != fv_weight_prev)
        assert (fv_commit_prev || fv_update_prev);
      if (fv_update_swap) assert (!seq_commit_pending);
`endif
    end
  end

endmodule
