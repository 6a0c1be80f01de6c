// ============================================================================
// fv_reg_seq.sv : APB, shadow bank and commit proof harness
// ============================================================================
module fv_reg_seq (
    input logic clk,
    input logic rst_n,

    // APB master
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,

    // other units
    input logic [31:0] act_coef_rd_data,
    input logic        cap_rd_valid,
    input logic [31:0] cap_rd_data,
    input logic [31:0] nwt_step_rd_data,
    input logic [31:0] cap_ginv,
    input logic [15:0] cap_delay,
    input logic        fsc_synth_done,
    input logic        top_underflow,
    input logic        pk1_unserved,
    input logic        pk2_unserved,
    input logic        act_lim_clip,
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

  localparam int NUM_CARRIERS = 2;
  localparam int FV_FRAME_LOG2 = VL_FRAME_MIN;
  localparam int FV_SYNTH_MAX = 3072;
  localparam int FV_CAP_ANSWER_MAX = 3;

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

  // ---------------------------------------------------------------------------
  // Units under proof
  // ---------------------------------------------------------------------------
  logic                       pready;
  logic [               31:0] prdata;
  logic                       pslverr;

  logic                       reg_adapt_en;
  logic                       reg_adapt_cont;
  logic                       reg_step_only;
  logic                       reg_dpd_bypass;
  logic [               31:0] reg_adp_cfg;
  logic [               31:0] reg_adp_sched;
  logic [               13:0] reg_irq_en;
  logic [NUM_CARRIERS*32-1:0] reg_sh_freq;
  logic [ NUM_CARRIERS*2-1:0] reg_sh_class;
  logic [NUM_CARRIERS*16-1:0] reg_sh_budget;
  logic [   NUM_CARRIERS-1:0] reg_sh_enable;
  logic [NUM_CARRIERS*32-1:0] reg_act_freq;
  logic [ NUM_CARRIERS*2-1:0] reg_act_class;
  logic [NUM_CARRIERS*16-1:0] reg_act_budget;
  logic [   NUM_CARRIERS-1:0] reg_act_enable;
  logic                       reg_cmd_commit;
  logic                       reg_cmd_swap;
  logic [               13:0] reg_status_clr;
  logic [               14:0] reg_cnt_clr;
  logic                       reg_coef_wr_en;
  logic                       reg_coef_wr_bank;
  logic                       reg_cap_rd_en;

  logic                       seq_frame_start;
  logic                       seq_synth_req;
  logic                       seq_commit_apply;
  logic                       seq_commit_pending;
  logic                       seq_swap_ok;
  logic [                1:0] seq_coef_wr_ok;
  logic [               13:0] seq_status;
  logic [          15*32-1:0] seq_cnt;
  logic                       seq_coef_bank;
  logic                       seq_coef_committed;
  logic                       seq_trial;
  logic [                1:0] seq_host_loaded;
  logic [                3:0] seq_engine_state;
  logic [               31:0] seq_adp_stat;
  logic [               31:0] seq_eref;
  logic [               31:0] seq_etrial;
  logic [               31:0] seq_pref;
  logic [               31:0] seq_ptrial;

  vl_reg #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .DPD_ORDER   (3),
      .DPD_MEMORY  (1),
      .CAP_DEPTH   (1024)
  ) u_reg (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .pready            (pready),
      .prdata            (prdata),
      .pslverr           (pslverr),
      .reg_enable        (),
      .reg_cfr_en        (),
      .reg_dpd_bypass    (reg_dpd_bypass),
      .reg_lim_en        (),
      .reg_adapt_en      (reg_adapt_en),
      .reg_adapt_cont    (reg_adapt_cont),
      .reg_step_only     (reg_step_only),
      .reg_frame_log2    (),
      .reg_threshold     (),
      .reg_window        (),
      .reg_lim_level     (),
      .reg_fsc_cfg       (),
      .reg_fsc_thr       (),
      .reg_adp_cfg       (reg_adp_cfg),
      .reg_adp_lambda    (),
      .reg_adp_sched     (reg_adp_sched),
      .reg_cap_cfg       (),
      .reg_cap_qual      (),
      .reg_irq_en        (reg_irq_en),
      .reg_sh_freq       (reg_sh_freq),
      .reg_sh_class      (reg_sh_class),
      .reg_sh_budget     (reg_sh_budget),
      .reg_sh_enable     (reg_sh_enable),
      .reg_act_freq      (reg_act_freq),
      .reg_act_class     (reg_act_class),
      .reg_act_budget    (reg_act_budget),
      .reg_act_enable    (reg_act_enable),
      .reg_cmd_commit    (reg_cmd_commit),
      .reg_cmd_swap      (reg_cmd_swap),
      .reg_status_clr    (reg_status_clr),
      .reg_cnt_clr       (reg_cnt_clr),
      .reg_coef_wr_en    (reg_coef_wr_en),
      .reg_coef_wr_bank  (reg_coef_wr_bank),
      .reg_coef_wr_index (),
      .reg_coef_wr_data  (),
      .reg_coef_rd_bank  (),
      .reg_coef_rd_index (),
      .act_coef_rd_data  (act_coef_rd_data),
      .reg_cap_rd_en     (reg_cap_rd_en),
      .reg_cap_rd_mem    (),
      .reg_cap_rd_index  (),
      .cap_rd_valid      (cap_rd_valid),
      .cap_rd_data       (cap_rd_data),
      .reg_step_rd_index (),
      .reg_step_rd_imag  (),
      .nwt_step_rd_data  (nwt_step_rd_data),
      .seq_commit_apply  (seq_commit_apply),
      .seq_commit_pending(seq_commit_pending),
      .seq_swap_ok       (seq_swap_ok),
      .seq_coef_wr_ok    (seq_coef_wr_ok),
      .seq_status        (seq_status),
      .seq_cnt           (seq_cnt),
      .seq_coef_bank     (seq_coef_bank),
      .seq_coef_committed(seq_coef_committed),
      .seq_trial         (seq_trial),
      .seq_host_loaded   (seq_host_loaded),
      .seq_engine_state  (seq_engine_state),
      .seq_adp_stat      (seq_adp_stat),
      .seq_eref          (seq_eref),
      .seq_etrial        (seq_etrial),
      .seq_pref          (seq_pref),
      .seq_ptrial        (seq_ptrial),
      .cap_ginv          (cap_ginv),
      .cap_delay         (cap_delay),
      .fsc_synth_busy    (1'b0),
      .fsc_bank_sel      (1'b0),
      .fsc_bank_valid    (1'b0),
      .fsc_ctx_tag       (1'b0),
      .fsc_ctx_active    (2'b00),
      .fsc_ctx_thresh    (32'd0),
      .fsc_ctx_window    (8'd0),
      .fsc_update_pend   (1'b0),
      .fsc_share         ({NUM_CARRIERS * 32{1'b0}}),
      .fsc_weight        ({NUM_CARRIERS * 16{1'b0}})
  );

  // The frame length is pinned to its minimum, which gives the most frame
  // starts inside the synthesis bound.
  vl_seq #(
      .DPD_ORDER(3)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_frame_log2    (FV_FRAME_LOG2[4:0]),
      .reg_adapt_en      (reg_adapt_en),
      .reg_adapt_cont    (reg_adapt_cont),
      .reg_step_only     (reg_step_only),
      .reg_dpd_bypass    (reg_dpd_bypass),
      .reg_adp_cfg       (reg_adp_cfg),
      .reg_adp_sched     (reg_adp_sched),
      .reg_cmd_commit    (reg_cmd_commit),
      .reg_cmd_swap      (reg_cmd_swap),
      .reg_status_clr    (reg_status_clr),
      .reg_cnt_clr       (reg_cnt_clr),
      .reg_irq_en        (reg_irq_en),
      .reg_coef_wr_en    (reg_coef_wr_en),
      .reg_coef_wr_bank  (reg_coef_wr_bank),
      .top_underflow     (top_underflow),
      .pk1_unserved      (pk1_unserved),
      .pk2_unserved      (pk2_unserved),
      .act_lim_clip      (act_lim_clip),
      .fsc_synth_done    (fsc_synth_done),
      .fsc_thr_raised    (fsc_thr_raised),
      .fsc_silent        (fsc_silent),
      .cap_busy          (cap_busy),
      .cap_rec_end       (cap_rec_end),
      .cap_done          (cap_done),
      .cap_reject        (cap_reject),
      .cap_reason        (cap_reason),
      .cap_energy        (cap_energy),
      .cap_power         (cap_power),
      .seq_cap_start     (),
      .nwt_busy          (nwt_busy),
      .nwt_done          (nwt_done),
      .nwt_fail          (nwt_fail),
      .nwt_cap_rd_en     (nwt_cap_rd_en),
      .nwt_coef_wr_en    (nwt_coef_wr_en),
      .nwt_coef_wr_bank  (nwt_coef_wr_bank),
      .seq_nwt_start     (),
      .seq_nwt_bank      (),
      .seq_step_halvings (),
      .seq_frame_start   (seq_frame_start),
      .seq_synth_req     (seq_synth_req),
      .seq_commit_apply  (seq_commit_apply),
      .seq_commit_pending(seq_commit_pending),
      .seq_cfr_hold      (),
      .seq_coef_bank     (seq_coef_bank),
      .seq_coef_committed(seq_coef_committed),
      .seq_trial         (seq_trial),
      .seq_host_loaded   (seq_host_loaded),
      .seq_swap_ok       (seq_swap_ok),
      .seq_coef_wr_ok    (seq_coef_wr_ok),
      .seq_engine_state  (seq_engine_state),
      .seq_adp_stat      (seq_adp_stat),
      .seq_eref          (seq_eref),
      .seq_etrial        (seq_etrial),
      .seq_pref          (seq_pref),
      .seq_ptrial        (seq_ptrial),
      .seq_status        (seq_status),
      .seq_cnt           (seq_cnt),
      .seq_irq           ()
  );

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  logic        fv_apb_hold;
  logic [48:0] fv_apb_request;
  logic [48:0] fv_apb_request_prev;

  assign fv_apb_request = {pwrite, paddr, pwdata, pstrb};

  always_ff @(posedge clk) begin
    fv_apb_hold         <= rst_n && psel && !(penable && pready);
    fv_apb_request_prev <= fv_apb_request;
  end

  always_comb begin
    if (!rst_n) assume (!psel);
    if (penable) assume (psel);
    if (fv_started && fv_apb_hold) begin
      assume (psel && penable);
      assume (fv_apb_request == fv_apb_request_prev);
    end
    if (fv_started && !fv_apb_hold) assume (!penable);
    if (psel && !pwrite) assume (pstrb == 4'd0);
  end

  // ---------------------------------------------------------------------------
  // Capture window answers within three cycles of the request
  // ---------------------------------------------------------------------------
  logic [1:0] fv_cap_age;

  always_ff @(posedge clk) begin
    if (!rst_n) fv_cap_age <= 2'd0;
    else if (reg_cap_rd_en) fv_cap_age <= 2'd1;
    else if (cap_rd_valid) fv_cap_age <= 2'd0;
    else if (fv_cap_age != 2'd0) fv_cap_age <= fv_cap_age + 2'd1;
  end

  always_comb begin
    if (cap_rd_valid) assume (fv_cap_age != 2'd0);
    if (fv_cap_age == FV_CAP_ANSWER_MAX[1:0]) assume (cap_rd_valid);
  end

  // ---------------------------------------------------------------------------
  // Commit synthesis ends within 3,072 cycles of its request
  // ---------------------------------------------------------------------------
  logic        fv_synth_open;
  logic [11:0] fv_synth_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fv_synth_open <= 1'b0;
      fv_synth_age  <= '0;
    end else if (seq_synth_req) begin
      fv_synth_open <= 1'b1;
      fv_synth_age  <= '0;
    end else if (fsc_synth_done) begin
      fv_synth_open <= 1'b0;
    end else if (fv_synth_open) begin
      fv_synth_age <= fv_synth_age + 1'b1;
    end
  end

  always_comb begin
    if (fsc_synth_done) assume (fv_synth_open && !seq_synth_req);
    if (fv_synth_open && fv_synth_age == 12'(FV_SYNTH_MAX - 1)) assume (fsc_synth_done);
  end

  // ---------------------------------------------------------------------------
  // Transfer tracking
  // ---------------------------------------------------------------------------
  wire        fv_access = psel && penable;
  wire        fv_cap_data = (paddr[11:2] == VL_ADDR_CAP_DATA[11:2]);
  logic [2:0] fv_waits;

  always_ff @(posedge clk) begin
    if (!rst_n || !fv_access || pready) fv_waits <= '0;
    else fv_waits <= fv_waits + 1'b1;
  end

  // first access cycle of a write to a shadow carrier register
  wire [11:0] fv_car_offset = {paddr[11:2], 2'b00} - VL_ADDR_CAR_BASE;
  wire fv_shadow_addr = ({paddr[11:2], 2'b00} >= VL_ADDR_CAR_BASE) &&
      (fv_car_offset < 12'(NUM_CARRIERS * VL_CAR_STRIDE)) &&
      ((fv_car_offset[4:0] == VL_CAR_SH_FREQ) || (fv_car_offset[4:0] == VL_CAR_SH_CFG) ||
       (fv_car_offset[4:0] == VL_CAR_SH_BUDGET));
  wire fv_shadow_first = fv_access && !pready && (fv_waits == 3'd0) && pwrite && fv_shadow_addr;
  logic fv_shadow_refuse;

  always_ff @(posedge clk) begin
    if (!rst_n) fv_shadow_refuse <= 1'b0;
    else if (fv_shadow_first) fv_shadow_refuse <= seq_commit_pending;
  end

  // cycles since COMMIT_PEND rose and since the pulse became ready
  logic [12:0] fv_pend_age;
  logic [12:0] fv_ready_age;
  wire         fv_ready = u_seq.seq_synth_ready;
  wire  [ 9:0] fv_phase = u_seq.seq_frame_cnt[9:0];

  always_ff @(posedge clk) begin
    if (!rst_n || !seq_commit_pending) fv_pend_age <= '0;
    else if (fv_pend_age != '1) fv_pend_age <= fv_pend_age + 1'b1;
    if (!rst_n || !fv_ready) fv_ready_age <= '0;
    else if (fv_ready_age != '1) fv_ready_age <= fv_ready_age + 1'b1;
  end

  logic [NUM_CARRIERS*51-1:0] fv_shadow;
  logic [NUM_CARRIERS*51-1:0] fv_active;
  logic [NUM_CARRIERS*51-1:0] fv_shadow_prev;
  logic [NUM_CARRIERS*51-1:0] fv_active_prev;
  logic                       fv_apply_prev;
  logic                       fv_pending_prev;
  logic                       fv_shadow_wr_prev;

  assign fv_shadow = {reg_sh_freq, reg_sh_class, reg_sh_budget, reg_sh_enable};
  assign fv_active = {reg_act_freq, reg_act_class, reg_act_budget, reg_act_enable};

  always_ff @(posedge clk) begin
    fv_shadow_prev    <= fv_shadow;
    fv_active_prev    <= fv_active;
    fv_apply_prev     <= seq_commit_apply;
    fv_pending_prev   <= seq_commit_pending;
    fv_shadow_wr_prev <= fv_shadow_first && !seq_commit_pending;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
`ifdef FV_APB_COMPLETE
      // one wait state, up to four for CAP_DATA
      if (fv_access && !pready) assert (fv_waits < (fv_cap_data ? 3'd4 : 3'd1));
      if (pready) assert (fv_access);
`endif
`ifdef FV_SHADOW_REFUSED
      // judged on COMMIT_PEND of the first access cycle
      if (fv_access && pready && pwrite && fv_shadow_addr && fv_shadow_refuse) assert (pslverr);
      if (fv_valid_prev && fv_shadow != fv_shadow_prev) assert (fv_shadow_wr_prev);
      if (fv_valid_prev && fv_shadow_wr_prev) assert (!fv_pending_prev);
      if (reg_cmd_commit) assert (!seq_commit_pending);
`endif
`ifdef FV_COMMIT_APPLY
      if (seq_commit_apply) assert (seq_frame_start && seq_commit_pending);
      if (fv_valid_prev && fv_active != fv_active_prev) assert (fv_apply_prev);
      if (fv_valid_prev && fv_apply_prev) begin
        assert (fv_active == fv_shadow_prev);
        assert (!seq_commit_pending);
        assert (seq_status[VL_ST_COMMIT_DONE]);
      end
`endif
`ifdef FV_COMMIT_PROGRESS
      // applied at the first frame start after the pulse is ready
      if (fv_ready && seq_frame_start) assert (seq_commit_apply);
      assert (!seq_commit_pending || fv_pend_age <= 13'(FV_SYNTH_MAX + (1 << FV_FRAME_LOG2)));

      // supporting invariants
      if (fv_ready) begin
        assert (seq_commit_pending);
        assert (u_seq.seq_run);
        assert (fv_ready_age <= 13'(fv_phase));
        assert (fv_pend_age <= 13'(FV_SYNTH_MAX + 1) + fv_ready_age);
      end
      if (seq_commit_pending && !fv_ready && fv_pend_age != '0) begin
        assert (fv_synth_open);
        assert (13'(fv_synth_age) + 13'd1 == fv_pend_age);
      end
      if (seq_commit_pending && fv_pend_age == '0) assert (seq_synth_req);
      if (seq_synth_req) assert (seq_commit_pending && !fv_ready);
      if (fv_synth_open)
        assert (seq_commit_pending && !fv_ready && fv_synth_age < 12'(FV_SYNTH_MAX));
`endif
    end
  end

endmodule
