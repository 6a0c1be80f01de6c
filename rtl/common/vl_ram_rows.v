// ============================================================================
// vl_ram_rows.v : write and read port over single-port macro rows
// ============================================================================
module vl_ram_rows #(
    parameter integer DEPTH  = 4096,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 12
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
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
      // Flop array, which has a write and a read port of its own
      // =======================================================================
      vl_ram_1r1w #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_flops (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );

    end else begin : g_macros

      // =======================================================================
      // Macro tiles, RAM_ROWS deep and RAM_COLS wide
      // =======================================================================
      // Each row has one port, which takes the write address when the write
      // hits the row and the read address otherwise. A write and a read may
      // therefore act in one cycle only in different rows. The write port
      // should be driven from registers, so that its row decode stays
      // shallow, because it selects the address of every row. Unlike the
      // flop array, a later write to the row of the last read changes
      // rd_data, so the reader must take rd_data in the cycle after its read.
      wire [   RAM_FULL_AW-1:0] ram_wr_addr;
      wire [   RAM_FULL_AW-1:0] ram_rd_addr;
      wire [     RAM_ROW_W-1:0] ram_wr_row;
      wire [     RAM_ROW_W-1:0] ram_rd_row;
      wire [     RAM_PAD_W-1:0] ram_wr_data;
      wire [      RAM_ROWS-1:0] ram_wr_sel;
      wire [      RAM_ROWS-1:0] ram_rd_sel;
      wire [RAM_ROWS*WIDTH-1:0] ram_row_rd_data;
      reg  [      RAM_ROWS-1:0] ram_rd_sel_s1;
      reg  [         WIDTH-1:0] ram_rd_data;

      // Address and data padding
      if (ADDR_W < RAM_FULL_AW) begin : g_addr_pad
        assign ram_wr_addr = {{(RAM_FULL_AW - ADDR_W) {1'b0}}, wr_addr};
        assign ram_rd_addr = {{(RAM_FULL_AW - ADDR_W) {1'b0}}, rd_addr};
      end else begin : g_addr_full
        assign ram_wr_addr = wr_addr;
        assign ram_rd_addr = rd_addr;
      end

      if (RAM_PAD_W > WIDTH) begin : g_data_pad
        assign ram_wr_data = {{(RAM_PAD_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_data_full
        assign ram_wr_data = wr_data;
      end

      assign ram_wr_row = ram_wr_addr[RAM_FULL_AW-1:RAM_MACRO_AW];
      assign ram_rd_row = ram_rd_addr[RAM_FULL_AW-1:RAM_MACRO_AW];

      genvar row;
      genvar column;
      for (row = 0; row < RAM_ROWS; row = row + 1) begin : g_row
        wire [   RAM_PAD_W-1:0] ram_row_out;
        wire [RAM_MACRO_AW-1:0] ram_row_addr;

        assign ram_wr_sel[row] = wr_en && (ram_wr_row == row);
        assign ram_rd_sel[row] = rd_en && (ram_rd_row == row);
        assign ram_row_addr = ram_wr_sel[row] ? ram_wr_addr[RAM_MACRO_AW-1:0] :
            ram_rd_addr[RAM_MACRO_AW-1:0];

        for (column = 0; column < RAM_COLS; column = column + 1) begin : g_col
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (ram_wr_sel[row] | ram_rd_sel[row]),
              .we_in  (ram_wr_sel[row]),
              .addr_in(ram_row_addr),
              .wd_in  (ram_wr_data[column*RAM_MACRO_W+:RAM_MACRO_W]),
              .rd_out (ram_row_out[column*RAM_MACRO_W+:RAM_MACRO_W])
          );
        end

        assign ram_row_rd_data[row*WIDTH+:WIDTH] = ram_row_out[WIDTH-1:0];

        if (RAM_PAD_W > WIDTH) begin : g_spare
          wire [RAM_PAD_W-WIDTH-1:0] ram_spare_unused;

          assign ram_spare_unused = ram_row_out[RAM_PAD_W-1:WIDTH];
        end
      end

      // Read row select. It has no reset because the wrapper has none, and
      // like the read data it is defined from the first read on.
      always @(posedge clk) begin
        if (rd_en) begin
          ram_rd_sel_s1 <= ram_rd_sel;
        end
      end

      // Read data, AND-OR over the rows
      integer index;
      always @(*) begin
        ram_rd_data = {WIDTH{1'b0}};
        for (index = 0; index < RAM_ROWS; index = index + 1) begin
          ram_rd_data = ram_rd_data |
              (ram_row_rd_data[index*WIDTH+:WIDTH] & {WIDTH{ram_rd_sel_s1[index]}});
        end
      end

      assign rd_data = ram_rd_data;

    end
  endgenerate

endmodule
