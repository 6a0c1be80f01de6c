// ============================================================================
// vl_top.v : Villarrica-DPD eight-carrier linearizer top level
// ============================================================================
module vl_top #(
    parameter integer NUM_CARRIERS = 8,
    parameter integer DPD_ORDER    = 7,
    parameter integer DPD_MEMORY   = 4,
    parameter integer CAP_DEPTH    = 4096
) (
    input  wire        clk,
    input  wire        rst_n,

    // AXI4-Stream input
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [31:0] s_axis_tdata,

    // DAC transport
    output reg         dac_valid,
    output reg  [15:0] dac_i,
    output reg  [15:0] dac_q,

    // observation ADC
    input  wire        adc_valid,
    input  wire [13:0] adc_i,
    input  wire [13:0] adc_q,

    // APB4 slave
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [3:0]  pstrb,
    input  wire [2:0]  pprot,
    output wire        pready,
    output wire [31:0] prdata,
    output wire        pslverr,

    // interrupt
    output wire        irq
);

`include "vl_defs.vh"

  // ==========================================================================
  // Reset
  // ==========================================================================
  wire top_rst_n;

  vl_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(top_rst_n)
  );

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  // register file
  wire                       reg_enable;
  wire                       reg_cfr_en;
  wire                       reg_dpd_bypass;
  wire                       reg_lim_en;
  wire                       reg_adapt_en;
  wire                       reg_adapt_cont;
  wire                       reg_step_only;
  wire [4:0]                 reg_frame_log2;
  wire [15:0]                reg_threshold;
  wire [3:0]                 reg_window;
  wire [15:0]                reg_lim_level;
  wire [31:0]                reg_fsc_cfg;
  wire [31:0]                reg_fsc_thr;
  wire [31:0]                reg_fsc_guard;
  wire [31:0]                reg_adp_cfg;
  wire [23:0]                reg_adp_lambda;
  wire [31:0]                reg_adp_sched;
  wire [31:0]                reg_cap_cfg;
  wire [31:0]                reg_cap_qual;
  wire [13:0]                reg_irq_en;
  wire [NUM_CARRIERS*32-1:0] reg_sh_freq;
  wire [NUM_CARRIERS*2-1:0]  reg_sh_class;
  wire [NUM_CARRIERS*16-1:0] reg_sh_budget;
  wire [NUM_CARRIERS-1:0]    reg_sh_enable;
  wire [NUM_CARRIERS*32-1:0] reg_act_freq;
  wire [NUM_CARRIERS*2-1:0]  reg_act_class;
  wire [NUM_CARRIERS*16-1:0] reg_act_budget;
  wire [NUM_CARRIERS-1:0]    reg_act_enable;
  wire                       reg_cmd_commit;
  wire                       reg_cmd_swap;
  wire [13:0]                reg_status_clr;
  wire [14:0]                reg_cnt_clr;
  wire                       reg_coef_wr_en;
  wire                       reg_coef_wr_bank;
  wire [6:0]                 reg_coef_wr_index;
  wire [31:0]                reg_coef_wr_data;
  wire                       reg_coef_rd_bank;
  wire [6:0]                 reg_coef_rd_index;
  wire                       reg_cap_rd_en;
  wire [1:0]                 reg_cap_rd_mem;
  wire [15:0]                reg_cap_rd_index;
  wire [5:0]                 reg_step_rd_index;
  wire                       reg_step_rd_imag;

  // sequencer
  wire                       seq_frame_start;
  wire                       seq_synth_req;
  wire                       seq_commit_apply;
  wire                       seq_commit_pending;
  wire                       seq_cfr_hold;
  wire                       seq_coef_bank;
  wire                       seq_coef_committed;
  wire                       seq_trial;
  wire [1:0]                 seq_host_loaded;
  wire                       seq_swap_ok;
  wire [1:0]                 seq_coef_wr_ok;
  wire [3:0]                 seq_engine_state;
  wire [13:0]                seq_status;
  wire [15*32-1:0]           seq_cnt;
  wire                       seq_irq;
  wire                       seq_cap_start;
  wire                       seq_nwt_start;
  wire                       seq_nwt_reuse;
  wire                       seq_nwt_bank;
  wire [3:0]                 seq_step_halvings;
  wire [31:0]                seq_adp_stat;
  wire [31:0]                seq_eref;
  wire [31:0]                seq_etrial;
  wire [31:0]                seq_pref;
  wire [31:0]                seq_ptrial;

  // capture
  wire                       cap_busy;
  wire                       cap_rec_end;
  wire                       cap_done;
  wire                       cap_reject;
  wire [3:0]                 cap_reason;
  wire [31:0]                cap_ginv;
  wire [31:0]                cap_energy;
  wire [31:0]                cap_power;
  wire [15:0]                cap_delay;
  wire [31:0]                cap_u_rd_data;
  wire [31:0]                cap_y_rd_data;
  wire                       cap_rd_valid;
  wire [31:0]                cap_rd_data;

  // Newton engine
  wire                       nwt_busy;
  wire                       nwt_done;
  wire                       nwt_fail;
  wire                       nwt_cap_rd_en;
  wire [13:0]                nwt_cap_rd_addr;
  wire [6:0]                 nwt_coef_rd_index;
  wire                       nwt_coef_wr_en;
  wire                       nwt_coef_wr_bank;
  wire [6:0]                 nwt_coef_wr_index;
  wire [31:0]                nwt_coef_wr_data;
  wire [31:0]                nwt_step_rd_data;

  // coefficient write, host or engine
  wire                       top_coef_wr_en;
  wire                       top_coef_wr_bank;
  wire [6:0]                 top_coef_wr_index;
  wire [31:0]                top_coef_wr_data;

  // fair-share controller
  wire                       fsc_synth_done;
  wire                       fsc_synth_busy;
  wire                       fsc_ctx_tag;
  wire [1:0]                 fsc_ctx_active;
  wire [1:0]                 fsc_ctx_bank;
  wire [31:0]                fsc_ctx_thresh;
  wire [7:0]                 fsc_ctx_window;
  wire                       fsc_pulse_wr_en;
  wire                       fsc_pulse_wr_bank;
  wire [6:0]                 fsc_pulse_wr_addr;
  wire [31:0]                fsc_pulse_wr_data;
  wire                       fsc_thr_raised;
  wire                       fsc_silent;
  wire                       fsc_update_pend;
  wire [NUM_CARRIERS*32-1:0] fsc_share;
  wire [NUM_CARRIERS*16-1:0] fsc_weight;
  wire                       fsc_bank_sel;
  wire                       fsc_bank_valid;

  // pass 1
  wire                       pk1_start;
  wire [2:0]                 pk1_gen;
  wire                       pk1_bank;
  wire [15:0]                pk1_exc_i;
  wire [15:0]                pk1_exc_q;
  wire                       pk1_qualified;
  wire                       pk1_unserved;
  wire                       cpg1_y_valid;
  wire                       cpg1_y_tag;
  wire [15:0]                cpg1_y_i;
  wire [15:0]                cpg1_y_q;
  wire [17:0]                cpg1_r_i;
  wire [17:0]                cpg1_r_q;
  wire [1:0]                 cpg1_bank_busy;

  // pass 2
  wire                       pk2_start;
  wire [2:0]                 pk2_gen;
  wire                       pk2_bank;
  wire [15:0]                pk2_exc_i;
  wire [15:0]                pk2_exc_q;
  wire                       pk2_qualified;
  wire                       pk2_unserved;
  wire                       cpg2_y_valid;
  wire                       cpg2_y_tag;
  wire [15:0]                cpg2_y_i;
  wire [15:0]                cpg2_y_q;
  wire [17:0]                cpg2_r_i;
  wire [17:0]                cpg2_r_q;
  wire [1:0]                 cpg2_bank_busy;

  // actuator
  wire [31:0]                act_coef_rd_data;
  wire [31:0]                act_nwt_rd_data;
  wire                       act_y_valid;
  wire [15:0]                act_y_i;
  wire [15:0]                act_y_q;
  wire                       act_lim_clip;

  // ==========================================================================
  // Input slot
  // ==========================================================================
  reg                        top_tready;
  reg                        top_underflow;
  reg                        top_x_valid_s0;
  reg                        top_x_tag_s0;
  reg  [15:0]                top_x_i_s0;
  reg  [15:0]                top_x_q_s0;

  assign s_axis_tready = top_tready;

  // Ready follows CTRL.ENABLE one cycle later and is low through reset, so
  // no sample is taken while the pipeline behind it is held.
  always @(posedge clk or negedge top_rst_n) begin
    if (!top_rst_n) begin
      top_tready     <= 1'b0;
      top_underflow  <= 1'b0;
      top_x_valid_s0 <= 1'b0;
      top_x_tag_s0   <= 1'b0;
      top_x_i_s0     <= 16'd0;
      top_x_q_s0     <= 16'd0;
    end else begin
      top_tready     <= reg_enable;
      top_underflow  <= top_tready & ~s_axis_tvalid;
      top_x_valid_s0 <= top_tready & s_axis_tvalid;
      top_x_tag_s0   <= fsc_ctx_tag;
      top_x_i_s0     <= (top_tready & s_axis_tvalid) ? s_axis_tdata[15:0] : 16'd0;
      top_x_q_s0     <= (top_tready & s_axis_tvalid) ? s_axis_tdata[31:16] : 16'd0;
    end
  end

  // ==========================================================================
  // CFR pass 1
  // ==========================================================================
  vl_pk u_pk1 (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .x_valid       (top_x_valid_s0),
      .x_tag         (top_x_tag_s0),
      .x_i           (top_x_i_s0),
      .x_q           (top_x_q_s0),
      .fsc_ctx_active(fsc_ctx_active),
      .fsc_ctx_bank  (fsc_ctx_bank),
      .fsc_ctx_thresh(fsc_ctx_thresh),
      .fsc_ctx_window(fsc_ctx_window),
      .pk_start      (pk1_start),
      .pk_gen        (pk1_gen),
      .pk_bank       (pk1_bank),
      .pk_exc_i      (pk1_exc_i),
      .pk_exc_q      (pk1_exc_q),
      .pk_qualified  (pk1_qualified),
      .pk_unserved   (pk1_unserved)
  );

  vl_cpg u_cpg1 (
      .clk              (clk),
      .rst_n            (top_rst_n),
      .x_valid          (top_x_valid_s0),
      .x_tag            (top_x_tag_s0),
      .x_i              (top_x_i_s0),
      .x_q              (top_x_q_s0),
      .r_in_i           (18'd0),
      .r_in_q           (18'd0),
      .pk_start         (pk1_start),
      .pk_gen           (pk1_gen),
      .pk_bank          (pk1_bank),
      .pk_exc_i         (pk1_exc_i),
      .pk_exc_q         (pk1_exc_q),
      .fsc_pulse_wr_en  (fsc_pulse_wr_en),
      .fsc_pulse_wr_bank(fsc_pulse_wr_bank),
      .fsc_pulse_wr_addr(fsc_pulse_wr_addr),
      .fsc_pulse_wr_data(fsc_pulse_wr_data),
      .cpg_y_valid      (cpg1_y_valid),
      .cpg_y_tag        (cpg1_y_tag),
      .cpg_y_i          (cpg1_y_i),
      .cpg_y_q          (cpg1_y_q),
      .cpg_r_i          (cpg1_r_i),
      .cpg_r_q          (cpg1_r_q),
      .cpg_bank_busy    (cpg1_bank_busy)
  );

  // ==========================================================================
  // CFR pass 2
  // ==========================================================================
  vl_pk u_pk2 (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .x_valid       (cpg1_y_valid),
      .x_tag         (cpg1_y_tag),
      .x_i           (cpg1_y_i),
      .x_q           (cpg1_y_q),
      .fsc_ctx_active(fsc_ctx_active),
      .fsc_ctx_bank  (fsc_ctx_bank),
      .fsc_ctx_thresh(fsc_ctx_thresh),
      .fsc_ctx_window(fsc_ctx_window),
      .pk_start      (pk2_start),
      .pk_gen        (pk2_gen),
      .pk_bank       (pk2_bank),
      .pk_exc_i      (pk2_exc_i),
      .pk_exc_q      (pk2_exc_q),
      .pk_qualified  (pk2_qualified),
      .pk_unserved   (pk2_unserved)
  );

  vl_cpg u_cpg2 (
      .clk              (clk),
      .rst_n            (top_rst_n),
      .x_valid          (cpg1_y_valid),
      .x_tag            (cpg1_y_tag),
      .x_i              (cpg1_y_i),
      .x_q              (cpg1_y_q),
      .r_in_i           (cpg1_r_i),
      .r_in_q           (cpg1_r_q),
      .pk_start         (pk2_start),
      .pk_gen           (pk2_gen),
      .pk_bank          (pk2_bank),
      .pk_exc_i         (pk2_exc_i),
      .pk_exc_q         (pk2_exc_q),
      .fsc_pulse_wr_en  (fsc_pulse_wr_en),
      .fsc_pulse_wr_bank(fsc_pulse_wr_bank),
      .fsc_pulse_wr_addr(fsc_pulse_wr_addr),
      .fsc_pulse_wr_data(fsc_pulse_wr_data),
      .cpg_y_valid      (cpg2_y_valid),
      .cpg_y_tag        (cpg2_y_tag),
      .cpg_y_i          (cpg2_y_i),
      .cpg_y_q          (cpg2_y_q),
      .cpg_r_i          (cpg2_r_i),
      .cpg_r_q          (cpg2_r_q),
      .cpg_bank_busy    (cpg2_bank_busy)
  );

  // ==========================================================================
  // Fair-share controller
  // ==========================================================================
  vl_fsc #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_fsc (
      .clk              (clk),
      .rst_n            (top_rst_n),
      .reg_cfr_en       (reg_cfr_en),
      .reg_threshold    (reg_threshold),
      .reg_window       (reg_window),
      .reg_frame_log2   (reg_frame_log2),
      .reg_fsc_cfg      (reg_fsc_cfg),
      .reg_fsc_thr      (reg_fsc_thr),
      .reg_fsc_guard    (reg_fsc_guard),
      .reg_cmd_commit   (reg_cmd_commit),
      .reg_sh_freq      (reg_sh_freq),
      .reg_sh_class     (reg_sh_class),
      .reg_sh_budget    (reg_sh_budget),
      .reg_sh_enable    (reg_sh_enable),
      .reg_act_freq     (reg_act_freq),
      .reg_act_class    (reg_act_class),
      .reg_act_budget   (reg_act_budget),
      .reg_act_enable   (reg_act_enable),
      .seq_frame_start  (seq_frame_start),
      .seq_synth_req    (seq_synth_req),
      .seq_commit_apply (seq_commit_apply),
      .seq_commit_pending(seq_commit_pending),
      .seq_cfr_hold     (seq_cfr_hold),
      .fsc_synth_done   (fsc_synth_done),
      .fsc_synth_busy   (fsc_synth_busy),
      .cpg2_y_i         (cpg2_y_i),
      .cpg2_y_q         (cpg2_y_q),
      .cpg2_r_i         (cpg2_r_i),
      .cpg2_r_q         (cpg2_r_q),
      .fsc_ctx_tag      (fsc_ctx_tag),
      .fsc_ctx_active   (fsc_ctx_active),
      .fsc_ctx_bank     (fsc_ctx_bank),
      .fsc_ctx_thresh   (fsc_ctx_thresh),
      .fsc_ctx_window   (fsc_ctx_window),
      .fsc_pulse_wr_en  (fsc_pulse_wr_en),
      .fsc_pulse_wr_bank(fsc_pulse_wr_bank),
      .fsc_pulse_wr_addr(fsc_pulse_wr_addr),
      .fsc_pulse_wr_data(fsc_pulse_wr_data),
      .cpg1_bank_busy   (cpg1_bank_busy),
      .cpg2_bank_busy   (cpg2_bank_busy),
      .fsc_thr_raised   (fsc_thr_raised),
      .fsc_silent       (fsc_silent),
      .fsc_update_pend  (fsc_update_pend),
      .fsc_share        (fsc_share),
      .fsc_weight       (fsc_weight),
      .fsc_bank_sel     (fsc_bank_sel),
      .fsc_bank_valid   (fsc_bank_valid)
  );

  // ==========================================================================
  // Actuator
  // ==========================================================================
  vl_act #(
      .DPD_ORDER (DPD_ORDER),
      .DPD_MEMORY(DPD_MEMORY)
  ) u_act (
      .clk             (clk),
      .rst_n           (top_rst_n),
      .u_valid         (cpg2_y_valid),
      .u_i             (cpg2_y_i),
      .u_q             (cpg2_y_q),
      .seq_coef_bank   (seq_coef_bank),
      .reg_dpd_bypass  (reg_dpd_bypass),
      .reg_lim_en      (reg_lim_en),
      .reg_lim_level   (reg_lim_level),
      .coef_wr_en      (top_coef_wr_en),
      .coef_wr_bank    (top_coef_wr_bank),
      .coef_wr_index   (top_coef_wr_index),
      .coef_wr_data    (top_coef_wr_data),
      .coef_rd_bank    (reg_coef_rd_bank),
      .coef_rd_index   (reg_coef_rd_index),
      .act_coef_rd_data(act_coef_rd_data),
      .nwt_coef_rd_bank (seq_coef_committed),
      .nwt_coef_rd_index(nwt_coef_rd_index),
      .act_nwt_rd_data  (act_nwt_rd_data),
      .act_y_valid     (act_y_valid),
      .act_y_i         (act_y_i),
      .act_y_q         (act_y_q),
      .act_lim_clip    (act_lim_clip)
  );

  // Host writes need the engine idle, so the two ports never meet
  assign top_coef_wr_en    = reg_coef_wr_en | nwt_coef_wr_en;
  assign top_coef_wr_bank  = reg_coef_wr_en ? reg_coef_wr_bank : nwt_coef_wr_bank;
  assign top_coef_wr_index = reg_coef_wr_en ? reg_coef_wr_index : nwt_coef_wr_index;
  assign top_coef_wr_data  = reg_coef_wr_en ? reg_coef_wr_data : nwt_coef_wr_data;

  // ==========================================================================
  // Capture
  // ==========================================================================
  vl_cap #(
      .CAP_DEPTH(CAP_DEPTH)
  ) u_cap (
      .clk             (clk),
      .rst_n           (top_rst_n),
      .act_u_valid     (cpg2_y_valid),
      .act_u_i         (cpg2_y_i),
      .act_u_q         (cpg2_y_q),
      .reg_dpd_bypass  (reg_dpd_bypass),
      .adc_valid       (adc_valid),
      .adc_i           (adc_i),
      .adc_q           (adc_q),
      .reg_cap_cfg     (reg_cap_cfg),
      .reg_cap_qual    (reg_cap_qual),
      .seq_cap_start   (seq_cap_start),
      .cap_busy        (cap_busy),
      .cap_rec_end     (cap_rec_end),
      .cap_done        (cap_done),
      .cap_reject      (cap_reject),
      .cap_reason      (cap_reason),
      .cap_ginv        (cap_ginv),
      .cap_energy      (cap_energy),
      .cap_power       (cap_power),
      .cap_delay       (cap_delay),
      .nwt_cap_rd_en   (nwt_cap_rd_en),
      .nwt_cap_rd_addr (nwt_cap_rd_addr),
      .cap_u_rd_data   (cap_u_rd_data),
      .cap_y_rd_data   (cap_y_rd_data),
      .reg_cap_rd_en   (reg_cap_rd_en),
      .reg_cap_rd_mem  (reg_cap_rd_mem),
      .reg_cap_rd_index(reg_cap_rd_index),
      .cap_rd_valid    (cap_rd_valid),
      .cap_rd_data     (cap_rd_data)
  );

  // ==========================================================================
  // Newton engine
  // ==========================================================================
  vl_nwt #(
      .DPD_ORDER (DPD_ORDER),
      .DPD_MEMORY(DPD_MEMORY),
      .CAP_DEPTH (CAP_DEPTH)
  ) u_nwt (
      .clk               (clk),
      .rst_n             (top_rst_n),
      .seq_nwt_start     (seq_nwt_start),
      .seq_nwt_reuse     (seq_nwt_reuse),
      .seq_nwt_bank      (seq_nwt_bank),
      .seq_coef_committed(seq_coef_committed),
      .seq_step_halvings (seq_step_halvings),
      .reg_adp_lambda    (reg_adp_lambda),
      .reg_adp_mu        (reg_adp_cfg[15:0]),
      .nwt_busy          (nwt_busy),
      .nwt_done          (nwt_done),
      .nwt_fail          (nwt_fail),
      .cap_ginv          (cap_ginv),
      .nwt_cap_rd_en     (nwt_cap_rd_en),
      .nwt_cap_rd_addr   (nwt_cap_rd_addr),
      .cap_u_rd_data     (cap_u_rd_data),
      .cap_y_rd_data     (cap_y_rd_data),
      .nwt_coef_rd_index (nwt_coef_rd_index),
      .act_nwt_rd_data   (act_nwt_rd_data),
      .nwt_coef_wr_en    (nwt_coef_wr_en),
      .nwt_coef_wr_bank  (nwt_coef_wr_bank),
      .nwt_coef_wr_index (nwt_coef_wr_index),
      .nwt_coef_wr_data  (nwt_coef_wr_data),
      .reg_step_rd_index (reg_step_rd_index),
      .reg_step_rd_imag  (reg_step_rd_imag),
      .nwt_step_rd_data  (nwt_step_rd_data)
  );

  // ==========================================================================
  // DAC output
  // ==========================================================================
  always @(posedge clk or negedge top_rst_n) begin
    if (!top_rst_n) begin
      dac_valid <= 1'b0;
      dac_i     <= 16'd0;
      dac_q     <= 16'd0;
    end else begin
      dac_valid <= act_y_valid;
      dac_i     <= act_y_valid ? act_y_i : 16'd0;
      dac_q     <= act_y_valid ? act_y_q : 16'd0;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  vl_reg #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .DPD_ORDER   (DPD_ORDER),
      .DPD_MEMORY  (DPD_MEMORY),
      .CAP_DEPTH   (CAP_DEPTH)
  ) u_reg (
      .clk               (clk),
      .rst_n             (top_rst_n),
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
      .reg_enable        (reg_enable),
      .reg_cfr_en        (reg_cfr_en),
      .reg_dpd_bypass    (reg_dpd_bypass),
      .reg_lim_en        (reg_lim_en),
      .reg_adapt_en      (reg_adapt_en),
      .reg_adapt_cont    (reg_adapt_cont),
      .reg_step_only     (reg_step_only),
      .reg_frame_log2    (reg_frame_log2),
      .reg_threshold     (reg_threshold),
      .reg_window        (reg_window),
      .reg_lim_level     (reg_lim_level),
      .reg_fsc_cfg       (reg_fsc_cfg),
      .reg_fsc_thr       (reg_fsc_thr),
      .reg_fsc_guard     (reg_fsc_guard),
      .reg_adp_cfg       (reg_adp_cfg),
      .reg_adp_lambda    (reg_adp_lambda),
      .reg_adp_sched     (reg_adp_sched),
      .reg_cap_cfg       (reg_cap_cfg),
      .reg_cap_qual      (reg_cap_qual),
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
      .reg_coef_wr_index (reg_coef_wr_index),
      .reg_coef_wr_data  (reg_coef_wr_data),
      .reg_coef_rd_bank  (reg_coef_rd_bank),
      .reg_coef_rd_index (reg_coef_rd_index),
      .act_coef_rd_data  (act_coef_rd_data),
      .reg_cap_rd_en     (reg_cap_rd_en),
      .reg_cap_rd_mem    (reg_cap_rd_mem),
      .reg_cap_rd_index  (reg_cap_rd_index),
      .cap_rd_valid      (cap_rd_valid),
      .cap_rd_data       (cap_rd_data),
      .reg_step_rd_index (reg_step_rd_index),
      .reg_step_rd_imag  (reg_step_rd_imag),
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
      .fsc_synth_busy    (fsc_synth_busy),
      .fsc_bank_sel      (fsc_bank_sel),
      .fsc_bank_valid    (fsc_bank_valid),
      .fsc_ctx_tag       (fsc_ctx_tag),
      .fsc_ctx_active    (fsc_ctx_active),
      .fsc_ctx_thresh    (fsc_ctx_thresh),
      .fsc_ctx_window    (fsc_ctx_window),
      .fsc_update_pend   (fsc_update_pend),
      .fsc_share         (fsc_share),
      .fsc_weight        (fsc_weight)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  vl_seq #(
      .DPD_ORDER(DPD_ORDER)
  ) u_seq (
      .clk               (clk),
      .rst_n             (top_rst_n),
      .reg_frame_log2    (reg_frame_log2),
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
      .seq_cap_start     (seq_cap_start),
      .nwt_busy          (nwt_busy),
      .nwt_done          (nwt_done),
      .nwt_fail          (nwt_fail),
      .nwt_cap_rd_en     (nwt_cap_rd_en),
      .nwt_coef_wr_en    (nwt_coef_wr_en),
      .nwt_coef_wr_bank  (nwt_coef_wr_bank),
      .seq_nwt_start     (seq_nwt_start),
      .seq_nwt_reuse     (seq_nwt_reuse),
      .seq_nwt_bank      (seq_nwt_bank),
      .seq_step_halvings (seq_step_halvings),
      .seq_frame_start   (seq_frame_start),
      .seq_synth_req     (seq_synth_req),
      .seq_commit_apply  (seq_commit_apply),
      .seq_commit_pending(seq_commit_pending),
      .seq_cfr_hold      (seq_cfr_hold),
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
      .seq_irq           (seq_irq)
  );

  assign irq = seq_irq;

  // CFR hold for gate-level runs
  // Synthesis renames the hold flop, so a kept copy that nothing in the
  // design reads gives the testbench a net of fixed name.
  (* keep *) wire top_cfr_hold;

  assign top_cfr_hold = seq_cfr_hold;

endmodule
