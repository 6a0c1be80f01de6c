// ============================================================================
// vl_cpg.v : CFR pulse generators and delay-matched subtraction
// ============================================================================
module vl_cpg (
    input  wire        clk,
    input  wire        rst_n,

    // pass input slot
    input  wire        x_valid,
    input  wire        x_tag,
    input  wire [15:0] x_i,
    input  wire [15:0] x_q,

    // removed by earlier passes, aligned with x
    input  wire [17:0] r_in_i,
    input  wire [17:0] r_in_q,

    // generator start
    input  wire        pk_start,
    input  wire [2:0]  pk_gen,
    input  wire        pk_bank,
    input  wire [15:0] pk_exc_i,
    input  wire [15:0] pk_exc_q,

    // pulse store write
    input  wire        fsc_pulse_wr_en,
    input  wire        fsc_pulse_wr_bank,
    input  wire [6:0]  fsc_pulse_wr_addr,
    input  wire [31:0] fsc_pulse_wr_data,

    // pass output slot, VL_PASS_LAT after the input
    output reg         cpg_y_valid,
    output reg         cpg_y_tag,
    output reg  [15:0] cpg_y_i,
    output reg  [15:0] cpg_y_q,
    output reg  [17:0] cpg_r_i,
    output reg  [17:0] cpg_r_q,

    // bank drain
    output reg  [1:0]  cpg_bank_busy
);
endmodule
