// ============================================================================
// vl_ram_1r1w.v : 1R1W register file, behavioral model
// ============================================================================
module vl_ram_1r1w #(
    parameter integer DEPTH  = 128,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 7
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] ram_mem[0:DEPTH-1];

  // Write port
  always @(posedge clk) begin
    if (wr_en) begin
      ram_mem[wr_addr] <= wr_data;
    end
  end

  // Read of the address being written returns the old word
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= ram_mem[rd_addr];
    end
  end

endmodule
