// ============================================================================
// fv_seq_cnt.sv : event counter proof harness at a short width
// ============================================================================
module fv_seq_cnt #(
    parameter int COUNT_W = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic        top_underflow,
    input logic        pk1_unserved,
    input logic        pk2_unserved,
    input logic        act_lim_clip,
    input logic        cap_reject,
    input logic [ 3:0] cap_reason,
    input logic        nwt_done,
    input logic        nwt_fail,
    input logic [14:0] reg_cnt_clr,
    input logic [13:0] reg_status_clr,
    input logic [13:0] reg_irq_en
);

  `include "vl_defs.vh"
  `include "vl_regmap.vh"

  localparam int FV_NUM_CHECKED = 10;
  localparam logic [COUNT_W-1:0] FV_MAX = '1;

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
  wire [15*32-1:0] seq_cnt;
  wire [     13:0] seq_status;

  vl_seq #(
      .DPD_ORDER(3),
      .COUNT_W  (COUNT_W)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_frame_log2    (5'd10),
      .reg_adapt_en      (1'b0),
      .reg_adapt_cont    (1'b0),
      .reg_step_only     (1'b0),
      .reg_dpd_bypass    (1'b0),
      .reg_adp_cfg       (32'd0),
      .reg_adp_sched     (32'd0),
      .reg_cmd_commit    (1'b0),
      .reg_cmd_swap      (1'b0),
      .reg_status_clr    (reg_status_clr),
      .reg_cnt_clr       (reg_cnt_clr),
      .reg_irq_en        (reg_irq_en),
      .reg_coef_wr_en    (1'b0),
      .reg_coef_wr_bank  (1'b0),
      .top_underflow     (top_underflow),
      .pk1_unserved      (pk1_unserved),
      .pk2_unserved      (pk2_unserved),
      .act_lim_clip      (act_lim_clip),
      .fsc_synth_done    (1'b0),
      .fsc_thr_raised    (1'b0),
      .fsc_silent        (1'b0),
      .cap_busy          (1'b0),
      .cap_rec_end       (1'b0),
      .cap_done          (1'b0),
      .cap_reject        (cap_reject),
      .cap_reason        (cap_reason),
      .cap_energy        (32'd0),
      .cap_power         (32'd0),
      .seq_cap_start     (),
      .nwt_busy          (1'b0),
      .nwt_done          (nwt_done),
      .nwt_fail          (nwt_fail),
      .nwt_cap_rd_en     (1'b0),
      .nwt_coef_wr_en    (1'b0),
      .nwt_coef_wr_bank  (1'b0),
      .seq_nwt_start     (),
      .seq_nwt_bank      (),
      .seq_step_halvings (),
      .seq_frame_start   (),
      .seq_synth_req     (),
      .seq_commit_apply  (),
      .seq_commit_pending(),
      .seq_cfr_hold      (),
      .seq_coef_bank     (),
      .seq_coef_committed(),
      .seq_trial         (),
      .seq_host_loaded   (),
      .seq_swap_ok       (),
      .seq_coef_wr_ok    (),
      .seq_engine_state  (),
      .seq_adp_stat      (),
      .seq_eref          (),
      .seq_etrial        (),
      .seq_pref          (),
      .seq_ptrial        (),
      .seq_status        (seq_status),
      .seq_cnt           (seq_cnt),
      .seq_irq           ()
  );

  // ---------------------------------------------------------------------------
  // Expected increments of the counters fed from the ports
  // ---------------------------------------------------------------------------
  logic [FV_NUM_CHECKED-1:0] fv_inc;

  always_comb begin
    fv_inc                    = '0;
    fv_inc[VL_CNT_UNDERFLOW]  = top_underflow;
    fv_inc[VL_CNT_UNSERVED1]  = pk1_unserved;
    fv_inc[VL_CNT_UNSERVED2]  = pk2_unserved;
    fv_inc[VL_CNT_LIM_CLIP]   = act_lim_clip;
    fv_inc[VL_CNT_REJ_CLIP]   = cap_reject && (cap_reason == VL_REASON_CLIP);
    fv_inc[VL_CNT_REJ_GAP]    = cap_reject && (cap_reason == VL_REASON_GAP);
    fv_inc[VL_CNT_REJ_UFLOW]  = cap_reject && (cap_reason == VL_REASON_UFLOW);
    fv_inc[VL_CNT_REJ_BYPASS] = cap_reject && (cap_reason == VL_REASON_BYPASS);
    fv_inc[VL_CNT_REJ_CORR]   = cap_reject && (cap_reason == VL_REASON_CORR);
    fv_inc[VL_CNT_REJ_GAIN]   = cap_reject && (cap_reason == VL_REASON_GAIN);
  end

  // ---------------------------------------------------------------------------
  // Counter properties
  // ---------------------------------------------------------------------------
  logic fv_valid_prev = 1'b0;

  always_ff @(posedge clk) fv_valid_prev <= rst_n;

  for (genvar counter = 0; counter < FV_NUM_CHECKED; counter++) begin : g_cnt
    wire  [COUNT_W-1:0] fv_count = seq_cnt[counter*VL_CNT_W+:COUNT_W];
    wire                fv_overflow = seq_cnt[counter*VL_CNT_W+VL_CNT_W-1];
    logic [COUNT_W-1:0] fv_count_prev;
    logic               fv_overflow_prev;
    logic               fv_clear_prev;
    logic               fv_inc_prev;

    always_ff @(posedge clk) begin
      fv_count_prev    <= fv_count;
      fv_overflow_prev <= fv_overflow;
      fv_clear_prev    <= reg_cnt_clr[counter];
      fv_inc_prev      <= fv_inc[counter];
    end

    always_comb begin
      if (fv_valid_prev && rst_n) begin
`ifdef FV_CLEAR_KEEPS_INCREMENT
        if (fv_clear_prev) begin
          assert (fv_count == {{(COUNT_W - 1) {1'b0}}, fv_inc_prev});
          assert (!fv_overflow);
        end
`endif
`ifdef FV_INCREMENT
        if (!fv_clear_prev && !fv_inc_prev) begin
          assert (fv_count == fv_count_prev);
          assert (fv_overflow == fv_overflow_prev);
        end
        if (!fv_clear_prev && fv_inc_prev && fv_count_prev != FV_MAX) begin
          assert (fv_count == fv_count_prev + 1'b1);
          assert (fv_overflow == fv_overflow_prev);
        end
`endif
`ifdef FV_SATURATE
        if (!fv_clear_prev && fv_inc_prev && fv_count_prev == FV_MAX) begin
          assert (fv_count == FV_MAX);
          assert (fv_overflow);
          assert (seq_status[VL_ST_CNT_OVF]);
        end
        if (!fv_clear_prev && fv_overflow_prev) assert (fv_overflow);
`endif
      end
    end
  end

endmodule
