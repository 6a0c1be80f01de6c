// ============================================================================
// vl_fsc_meas.v : per-carrier signal and noise power per frame
// ============================================================================
module vl_fsc_meas #(
    parameter integer NUM_CARRIERS = 8
) (
    input wire clk,
    input wire rst_n,

    // frame starts
    input wire       seq_frame_start,
    input wire [4:0] reg_frame_log2,

    // pass-2 output slot and removed signal
    input wire [15:0] cpg_y_i,
    input wire [15:0] cpg_y_q,
    input wire [17:0] cpg_r_i,
    input wire [17:0] cpg_r_q,

    // carriers in force
    input wire [NUM_CARRIERS*32-1:0] reg_act_freq,
    input wire [ NUM_CARRIERS*2-1:0] reg_act_class,
    input wire [   NUM_CARRIERS-1:0] reg_act_enable,

    // frame sums, held until the next meas_done
    output reg                       meas_done,
    output reg [NUM_CARRIERS*48-1:0] meas_acc_x,
    output reg [NUM_CARRIERS*48-1:0] meas_acc_r,
    output reg [   NUM_CARRIERS-1:0] meas_enable,
    output reg [ NUM_CARRIERS*2-1:0] meas_class,
    output reg [                4:0] meas_log2
);
endmodule
