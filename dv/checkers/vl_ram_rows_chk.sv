// ============================================================================
// vl_ram_rows_chk.sv : row clash checker of the two-port row RAM
// ============================================================================
module vl_ram_rows_chk #(
    parameter int ADDR_W = 12
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  localparam int CHK_ROW_LSB = 8;  // 256-word macro rows

  logic [ADDR_W-1:0] chk_wr_row;
  logic [ADDR_W-1:0] chk_rd_row;

  assign chk_wr_row = wr_addr >> CHK_ROW_LSB;
  assign chk_rd_row = rd_addr >> CHK_ROW_LSB;

  // The macro of a row has one port, so a write and a read of that row in
  // one cycle return a wrong word. The flop array is held to the same rule,
  // so that every size is checked alike, and the run stops at once.
  a_row_clash :
  assert property (@(posedge clk) (wr_en && rd_en) |-> (chk_wr_row != chk_rd_row))
  else $fatal(1, "write of %0h and read of %0h in row %0d", wr_addr, rd_addr, chk_wr_row);

endmodule
