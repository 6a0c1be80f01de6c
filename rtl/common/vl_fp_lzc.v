// ============================================================================
// vl_fp_lzc.v : leading-zero counter, binary tree
// ============================================================================
module vl_fp_lzc #(
    parameter integer WIDTH   = 28,
    parameter integer COUNT_W = 5
) (
    input  wire [  WIDTH-1:0] lzc_in,
    output wire [COUNT_W-1:0] lzc_count,
    output wire               lzc_zero
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Padding
  // ---------------------------------------------------------------------------
  // Zeros below the input fill the tree to 2^COUNT_W leaves. They never change
  // the count of a nonzero input, and a zero input is flagged instead.
  localparam integer LZC_SPAN = 1 << COUNT_W;
  localparam integer LZC_PAD = LZC_SPAN - WIDTH;

  wire [LZC_SPAN-1:0] lzc_padded;

  generate
    if (LZC_PAD == 0) begin : g_no_pad
      assign lzc_padded = lzc_in;
    end else begin : g_pad
      assign lzc_padded = {lzc_in, {LZC_PAD{1'b0}}};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Tree, level k has 2^(COUNT_W-k) nodes with k-bit counts
  // ---------------------------------------------------------------------------
  genvar level;
  genvar node;
  generate
    for (level = 1; level <= COUNT_W; level = level + 1) begin : g_level
      localparam integer NODES = LZC_SPAN >> level;

      wire [      NODES-1:0] lzc_valid;
      wire [NODES*level-1:0] lzc_part;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        if (level == 1) begin : g_leaf
          assign lzc_valid[node] = lzc_padded[2*node+1] | lzc_padded[2*node];
          assign lzc_part[node]  = ~lzc_padded[2*node+1];
        end else begin : g_join
          wire             lzc_upper_valid;
          wire [level-2:0] lzc_upper_part;
          wire [level-2:0] lzc_lower_part;

          assign lzc_upper_valid = g_level[level-1].lzc_valid[2*node+1];
          assign lzc_upper_part = g_level[level-1].lzc_part[(2*node+1)*(level-1)+:(level-1)];
          assign lzc_lower_part = g_level[level-1].lzc_part[2*node*(level-1)+:(level-1)];

          assign lzc_valid[node] = lzc_upper_valid | g_level[level-1].lzc_valid[2*node];
          assign lzc_part[node*level+:level] = lzc_upper_valid ? {1'b0, lzc_upper_part}
                                                               : {1'b1, lzc_lower_part};
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign lzc_count = g_level[COUNT_W].lzc_part;
  assign lzc_zero  = ~g_level[COUNT_W].lzc_valid[0];

endmodule
