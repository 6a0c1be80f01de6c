// ============================================================================
// vl_seq.v : frames, commit, bank ownership, status and counters
// ============================================================================
module vl_seq (
    input  wire               clk,
    input  wire               rst_n,

    // configuration and commands
    input  wire [4:0]         reg_frame_log2,
    input  wire               reg_adapt_en,
    input  wire               reg_cmd_commit,
    input  wire               reg_cmd_swap,
    input  wire [13:0]        reg_status_clr,
    input  wire [13:0]        reg_cnt_clr,
    input  wire [13:0]        reg_irq_en,
    input  wire               reg_coef_wr_en,
    input  wire               reg_coef_wr_bank,

    // events
    input  wire               top_underflow,
    input  wire               pk1_unserved,
    input  wire               pk2_unserved,
    input  wire               act_lim_clip,
    input  wire               fsc_synth_done,

    // frames and commit
    output reg                seq_frame_start,
    output reg                seq_synth_req,
    output reg                seq_commit_apply,
    output reg                seq_commit_pending,
    output reg                seq_cfr_hold,

    // coefficient banks
    output reg                seq_coef_bank,
    output reg                seq_coef_committed,
    output reg                seq_trial,
    output reg  [1:0]         seq_host_loaded,
    output wire               seq_swap_ok,
    output wire [1:0]         seq_coef_wr_ok,
    output reg  [3:0]         seq_engine_state,

    // status, counters, interrupt
    output reg  [13:0]        seq_status,
    output wire [14*32-1:0]   seq_cnt,
    output reg                seq_irq
);
endmodule
