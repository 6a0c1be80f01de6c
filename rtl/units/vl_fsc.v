// ============================================================================
// vl_fsc.v : fair-share controller, contexts and pulse synthesis
// ============================================================================
module vl_fsc #(
    parameter integer NUM_CARRIERS = 8
) (
    input  wire                      clk,
    input  wire                      rst_n,

    // configuration
    input  wire                      reg_cfr_en,
    input  wire [15:0]               reg_threshold,
    input  wire [3:0]                reg_window,
    input  wire [NUM_CARRIERS*32-1:0] reg_sh_freq,
    input  wire [NUM_CARRIERS*2-1:0] reg_sh_class,
    input  wire [NUM_CARRIERS*16-1:0] reg_sh_budget,
    input  wire [NUM_CARRIERS-1:0]   reg_sh_enable,

    // sequencing
    input  wire                      seq_frame_start,
    input  wire                      seq_synth_req,
    input  wire                      seq_commit_apply,
    input  wire                      seq_cfr_hold,
    output reg                       fsc_synth_done,
    output reg                       fsc_synth_busy,

    // contexts, index = tag
    output reg                       fsc_ctx_tag,
    output reg  [1:0]                fsc_ctx_active,
    output reg  [1:0]                fsc_ctx_bank,
    output reg  [31:0]               fsc_ctx_thresh,
    output reg  [7:0]                fsc_ctx_window,

    // pulse store write, both passes
    output reg                       fsc_pulse_wr_en,
    output reg                       fsc_pulse_wr_bank,
    output reg  [6:0]                fsc_pulse_wr_addr,
    output reg  [31:0]               fsc_pulse_wr_data,
    input  wire [1:0]                cpg1_bank_busy,
    input  wire [1:0]                cpg2_bank_busy,

    // readback
    output reg  [NUM_CARRIERS*16-1:0] fsc_weight,
    output reg                       fsc_bank_sel,
    output reg                       fsc_bank_valid
);
endmodule
