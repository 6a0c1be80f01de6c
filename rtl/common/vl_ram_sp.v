// ============================================================================
// vl_ram_sp.v : single-port RAM, behavioral model
// ============================================================================
module vl_ram_sp #(
    parameter integer DEPTH  = 4096,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 12
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] ram_mem[0:DEPTH-1];

  // A write cycle also reads, and returns the word before the write
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        ram_mem[addr] <= wdata;
      end
      rdata <= ram_mem[addr];
    end
  end

endmodule
