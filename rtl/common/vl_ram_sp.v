// ============================================================================
// vl_ram_sp.v : single-port RAM, flops or SRAM macros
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
    output wire [ WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Mapping
  // ---------------------------------------------------------------------------
  localparam integer RAM_FLOP_BITS = 4096;
  localparam integer RAM_MACRO_DEPTH = 256;
  localparam integer RAM_MACRO_AW = 8;
  localparam integer RAM_MACRO_W = 32;

  localparam integer RAM_ROWS = (DEPTH + RAM_MACRO_DEPTH - 1) / RAM_MACRO_DEPTH;
  localparam integer RAM_COLS = (WIDTH + RAM_MACRO_W - 1) / RAM_MACRO_W;
  localparam integer RAM_PAD_W = RAM_COLS * RAM_MACRO_W;
  localparam integer RAM_FULL_AW = (ADDR_W > RAM_MACRO_AW) ? ADDR_W : RAM_MACRO_AW + 1;
  localparam integer RAM_ROW_W = RAM_FULL_AW - RAM_MACRO_AW;

  generate
    if (DEPTH * WIDTH <= RAM_FLOP_BITS) begin : g_flops

      // =======================================================================
      // Flop array
      // =======================================================================
      reg [WIDTH-1:0] ram_mem   [0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata;

      // Write
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            ram_mem[addr] <= wdata;
          end
        end
      end

      // Read
      // A write cycle also reads, and returns the word before the write. An
      // array short of a power of two reads zero past its last row, so that
      // no x reaches the read port. The range test stands in the read
      // itself, because the elaboration check does not follow it through a
      // wire.
      if (DEPTH < (1 << ADDR_W)) begin : g_rd_short
        localparam integer RAM_LAST = DEPTH - 1;
        localparam [ADDR_W-1:0] RAM_LAST_ADDR = RAM_LAST[ADDR_W-1:0];

        always @(posedge clk) begin
          if (en) begin
            if (addr <= RAM_LAST_ADDR) begin
              ram_rdata <= ram_mem[addr];
            end else begin
              ram_rdata <= {WIDTH{1'b0}};
            end
          end
        end
      end else begin : g_rd_full
        always @(posedge clk) begin
          if (en) begin
            ram_rdata <= ram_mem[addr];
          end
        end
      end

      assign rdata = ram_rdata;

    end else begin : g_macros

      // =======================================================================
      // Macro tiles, RAM_ROWS deep and RAM_COLS wide
      // =======================================================================
      wire [   RAM_FULL_AW-1:0] ram_addr;
      wire [     RAM_ROW_W-1:0] ram_row;
      wire [     RAM_PAD_W-1:0] ram_wdata;
      wire [      RAM_ROWS-1:0] ram_row_sel;
      wire [RAM_ROWS*WIDTH-1:0] ram_row_rdata;
      reg  [      RAM_ROWS-1:0] ram_row_sel_s1;
      reg  [         WIDTH-1:0] ram_rdata;

      // Address and data padding
      if (ADDR_W < RAM_FULL_AW) begin : g_addr_pad
        assign ram_addr = {{(RAM_FULL_AW - ADDR_W) {1'b0}}, addr};
      end else begin : g_addr_full
        assign ram_addr = addr;
      end

      if (RAM_PAD_W > WIDTH) begin : g_data_pad
        assign ram_wdata = {{(RAM_PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_data_full
        assign ram_wdata = wdata;
      end

      assign ram_row = ram_addr[RAM_FULL_AW-1:RAM_MACRO_AW];

      genvar row;
      genvar column;
      for (row = 0; row < RAM_ROWS; row = row + 1) begin : g_row
        wire [RAM_PAD_W-1:0] ram_row_out;

        assign ram_row_sel[row] = (ram_row == row);

        for (column = 0; column < RAM_COLS; column = column + 1) begin : g_col
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (en & ram_row_sel[row]),
              .we_in  (we),
              .addr_in(ram_addr[RAM_MACRO_AW-1:0]),
              .wd_in  (ram_wdata[column*RAM_MACRO_W+:RAM_MACRO_W]),
              .rd_out (ram_row_out[column*RAM_MACRO_W+:RAM_MACRO_W])
          );
        end

        assign ram_row_rdata[row*WIDTH+:WIDTH] = ram_row_out[WIDTH-1:0];

        if (RAM_PAD_W > WIDTH) begin : g_spare
          wire [RAM_PAD_W-WIDTH-1:0] ram_spare_unused;

          assign ram_spare_unused = ram_row_out[RAM_PAD_W-1:WIDTH];
        end
      end

      // Read row select. It has no reset because the wrapper has none, and
      // like the read data it is defined from the first read on.
      always @(posedge clk) begin
        if (en) begin
          ram_row_sel_s1 <= ram_row_sel;
        end
      end

      // Read data, AND-OR over the rows
      integer index;
      always @(*) begin
        ram_rdata = {WIDTH{1'b0}};
        for (index = 0; index < RAM_ROWS; index = index + 1) begin
          ram_rdata = ram_rdata |
              (ram_row_rdata[index*WIDTH+:WIDTH] & {WIDTH{ram_row_sel_s1[index]}});
        end
      end

      assign rdata = ram_rdata;

    end
  endgenerate

endmodule
