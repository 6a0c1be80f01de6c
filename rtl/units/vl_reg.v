// ============================================================================
// vl_reg.v : APB4 register file and carrier shadow banks
// ============================================================================
module vl_reg #(
    parameter integer NUM_CARRIERS = 8,
    parameter integer DPD_ORDER    = 7,
    parameter integer DPD_MEMORY   = 4,
    parameter integer CAP_DEPTH    = 4096
) (
    input  wire                        clk,
    input  wire                        rst_n,

    // APB4 slave
    input  wire                        psel,
    input  wire                        penable,
    input  wire                        pwrite,
    input  wire [11:0]                 paddr,
    input  wire [31:0]                 pwdata,
    input  wire [3:0]                  pstrb,
    input  wire [2:0]                  pprot,
    output reg                         pready,
    output reg  [31:0]                 prdata,
    output reg                         pslverr,

    // global configuration
    output wire                        reg_enable,
    output wire                        reg_cfr_en,
    output wire                        reg_dpd_bypass,
    output wire                        reg_lim_en,
    output wire                        reg_adapt_en,
    output wire                        reg_adapt_cont,
    output wire [4:0]                  reg_frame_log2,
    output wire [15:0]                 reg_threshold,
    output wire [3:0]                  reg_window,
    output wire [15:0]                 reg_lim_level,
    output wire [31:0]                 reg_fsc_cfg,
    output wire [31:0]                 reg_fsc_thr,
    output wire [31:0]                 reg_adp_cfg,
    output wire [23:0]                 reg_adp_lambda,
    output wire [31:0]                 reg_adp_sched,
    output wire [31:0]                 reg_cap_cfg,
    output wire [31:0]                 reg_cap_qual,
    output wire [13:0]                 reg_irq_en,

    // carrier shadow and active banks
    output wire [NUM_CARRIERS*32-1:0]  reg_sh_freq,
    output wire [NUM_CARRIERS*2-1:0]   reg_sh_class,
    output wire [NUM_CARRIERS*16-1:0]  reg_sh_budget,
    output wire [NUM_CARRIERS-1:0]     reg_sh_enable,
    output wire [NUM_CARRIERS*32-1:0]  reg_act_freq,
    output wire [NUM_CARRIERS*2-1:0]   reg_act_class,
    output wire [NUM_CARRIERS*16-1:0]  reg_act_budget,
    output wire [NUM_CARRIERS-1:0]     reg_act_enable,

    // commands and clears, one-cycle pulses
    output reg                         reg_cmd_commit,
    output reg                         reg_cmd_swap,
    output reg  [13:0]                 reg_status_clr,
    output reg  [13:0]                 reg_cnt_clr,

    // coefficient window
    output reg                         reg_coef_wr_en,
    output reg                         reg_coef_wr_bank,
    output reg  [6:0]                  reg_coef_wr_index,
    output reg  [31:0]                 reg_coef_wr_data,
    output reg                         reg_coef_rd_bank,
    output reg  [6:0]                  reg_coef_rd_index,
    input  wire [31:0]                 act_coef_rd_data,

    // sequencer state
    input  wire                        seq_commit_apply,
    input  wire                        seq_commit_pending,
    input  wire                        seq_swap_ok,
    input  wire [1:0]                  seq_coef_wr_ok,
    input  wire [13:0]                 seq_status,
    input  wire [14*32-1:0]            seq_cnt,
    input  wire                        seq_coef_bank,
    input  wire                        seq_coef_committed,
    input  wire                        seq_trial,
    input  wire [1:0]                  seq_host_loaded,
    input  wire [3:0]                  seq_engine_state,

    // fair-share controller state
    input  wire                        fsc_synth_busy,
    input  wire                        fsc_bank_sel,
    input  wire                        fsc_bank_valid,
    input  wire                        fsc_ctx_tag,
    input  wire [1:0]                  fsc_ctx_active,
    input  wire [31:0]                 fsc_ctx_thresh,
    input  wire [7:0]                  fsc_ctx_window,
    input  wire [NUM_CARRIERS*16-1:0]  fsc_weight
);
endmodule
