// ============================================================================
// fakeram7_256x32.v : behavioral model of the 256 x 32 SRAM macro
// ============================================================================
module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output reg  [31:0] rd_out
);

  localparam integer WORDS = 256;
  localparam integer BITS = 32;

  reg [BITS-1:0] ram_words[0:WORDS-1];

  // A write cycle returns the word before the write. With ce_in low the
  // output keeps the last word read.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        ram_words[addr_in] <= wd_in;
      end
      rd_out <= ram_words[addr_in];
    end
  end

endmodule
