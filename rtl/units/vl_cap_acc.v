// ============================================================================
// vl_cap_acc.v : wide accumulator with a pipelined carry
// ============================================================================
module vl_cap_acc #(
    parameter integer IN_W  = 33,
    parameter integer ACC_W = 48,
    parameter integer LO_W  = 24
) (
    input wire clk,
    input wire rst_n,

    input wire            acc_clear,
    input wire            acc_en,
    input wire [IN_W-1:0] acc_in,

    // complete two cycles after the last acc_en
    output wire [ACC_W-1:0] acc_sum
);

  localparam integer HI_W = ACC_W - LO_W;
  localparam integer IN_HI_W = IN_W - LO_W;

  // ---------------------------------------------------------------------------
  // Low half
  // ---------------------------------------------------------------------------
  reg  [LO_W-1:0] acc_lo;
  wire [  LO_W:0] acc_lo_next;

  assign acc_lo_next = {1'b0, acc_lo} + {1'b0, acc_in[LO_W-1:0]};

  always @(posedge clk) begin
    if (acc_clear) begin
      acc_lo <= {LO_W{1'b0}};
    end else if (acc_en) begin
      acc_lo <= acc_lo_next[LO_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // High half, one cycle behind
  // ---------------------------------------------------------------------------
  reg            acc_en_s1;
  reg            acc_carry_s1;
  reg [HI_W-1:0] acc_in_hi_s1;
  reg [HI_W-1:0] acc_hi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_en_s1 <= 1'b0;
    end else begin
      acc_en_s1 <= acc_en & ~acc_clear;
    end
  end

  always @(posedge clk) begin
    acc_carry_s1 <= acc_lo_next[LO_W];
    acc_in_hi_s1 <= {{(HI_W - IN_HI_W) {acc_in[IN_W-1]}}, acc_in[IN_W-1:LO_W]};
  end

  always @(posedge clk) begin
    if (acc_clear) begin
      acc_hi <= {HI_W{1'b0}};
    end else if (acc_en_s1) begin
      acc_hi <= acc_hi + acc_in_hi_s1 + {{(HI_W - 1) {1'b0}}, acc_carry_s1};
    end
  end

  assign acc_sum = {acc_hi, acc_lo};

endmodule
