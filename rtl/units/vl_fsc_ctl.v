// ============================================================================
// vl_fsc_ctl.v : frame-rate share and budget evaluation, binary32
// ============================================================================
module vl_fsc_ctl #(
    parameter integer NUM_CARRIERS = 8
) (
    input wire clk,
    input wire rst_n,

    // frame sums
    input wire                       meas_done,
    input wire [NUM_CARRIERS*48-1:0] meas_acc_x,
    input wire [NUM_CARRIERS*48-1:0] meas_acc_r,
    input wire [   NUM_CARRIERS-1:0] meas_enable,
    input wire [ NUM_CARRIERS*2-1:0] meas_class,
    input wire [                4:0] meas_log2,

    // configuration in force
    input wire [NUM_CARRIERS*16-1:0] reg_act_budget,
    input wire [               15:0] reg_signal_floor,

    // evaluation
    output reg                       ctl_done,
    output reg [   NUM_CARRIERS-1:0] ctl_live,
    output reg [   NUM_CARRIERS-1:0] ctl_silent,
    output reg [   NUM_CARRIERS-1:0] ctl_over_share,
    output reg                       ctl_over_budget,
    output reg                       ctl_margin,
    output reg [NUM_CARRIERS*32-1:0] ctl_share
);
endmodule
