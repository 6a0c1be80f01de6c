// ============================================================================
// fakeregfile_128x64.v : behavioral model of the 128 x 64 register file
// ============================================================================
module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out
);

  localparam integer WORDS = 128;
  localparam integer BITS = 64;

  reg [BITS-1:0] regfile_words[0:WORDS-1];

  // Write port, a mask bit at one writes its data bit
  always @(posedge wclk) begin
    if (wen_in) begin
      regfile_words[waddr_in] <= (wdata_in & wmask_in) | (regfile_words[waddr_in] & ~wmask_in);
    end
  end

  // Read port. A read of the word being written on the same edge returns
  // the old word, and with ren_in low the output holds.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= regfile_words[raddr_in];
    end
  end

endmodule
