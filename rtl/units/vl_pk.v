// ============================================================================
// vl_pk.v : CFR peak search, excess and generator allocation
// ============================================================================
module vl_pk (
    input  wire        clk,
    input  wire        rst_n,

    // pass input slot
    input  wire        x_valid,
    input  wire        x_tag,
    input  wire [15:0] x_i,
    input  wire [15:0] x_q,

    // CFR contexts, index = slot tag
    input  wire [1:0]  fsc_ctx_active,
    input  wire [1:0]  fsc_ctx_bank,
    input  wire [31:0] fsc_ctx_thresh,
    input  wire [7:0]  fsc_ctx_window,

    // generator start
    output reg         pk_start,
    output reg  [2:0]  pk_gen,
    output reg         pk_bank,
    output reg  [15:0] pk_exc_i,
    output reg  [15:0] pk_exc_q,

    // events
    output reg         pk_qualified,
    output reg         pk_unserved
);
endmodule
