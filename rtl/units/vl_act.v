// ============================================================================
// vl_act.v : Volterra actuator, coefficient banks and limiter
// ============================================================================
module vl_act #(
    parameter integer DPD_ORDER  = 7,
    parameter integer DPD_MEMORY = 4
) (
    input  wire        clk,
    input  wire        rst_n,

    // actuator input slot
    input  wire        u_valid,
    input  wire [15:0] u_i,
    input  wire [15:0] u_q,

    // control
    input  wire        seq_coef_bank,
    input  wire        reg_dpd_bypass,
    input  wire        reg_lim_en,
    input  wire [15:0] reg_lim_level,

    // coefficient write and read
    input  wire        coef_wr_en,
    input  wire        coef_wr_bank,
    input  wire [6:0]  coef_wr_index,
    input  wire [31:0] coef_wr_data,
    input  wire        coef_rd_bank,
    input  wire [6:0]  coef_rd_index,
    output reg  [31:0] act_coef_rd_data,

    // output slot, VL_ACT_LAT after the input
    output reg         act_y_valid,
    output reg  [15:0] act_y_i,
    output reg  [15:0] act_y_q,
    output reg         act_lim_clip
);
endmodule
