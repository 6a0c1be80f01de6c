// ============================================================================
// vl_fp_to_int.v : binary32 to saturated 16-bit integer
// ============================================================================
module vl_fp_to_int (
    input  wire        clk,
    input  wire [31:0] fp_a,
    output wire [15:0] fp_int
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Format
  // ---------------------------------------------------------------------------
  localparam integer INT_EXP_W = 8;
  localparam integer INT_FRAC_W = 23;
  localparam integer INT_SIG_W = INT_FRAC_W + 1;
  localparam integer INT_OUT_W = 16;
  localparam integer INT_MAG_W = INT_OUT_W - 1;
  localparam integer INT_SHIFT_W = 4;
  localparam integer INT_FIX_W = INT_SIG_W + INT_MAG_W;  // 15 integer bits, 24 fraction

  // Exponents 126 (one half) to 141 leave a magnitude below 2^15 to round
  localparam [INT_EXP_W-1:0] INT_EXP_HALF = 8'd126;
  localparam [INT_EXP_W-1:0] INT_EXP_BIG = 8'd142;

  localparam [INT_OUT_W-1:0] INT_MAX = {1'b0, {INT_MAG_W{1'b1}}};
  localparam [INT_OUT_W-1:0] INT_MIN = {1'b1, {INT_MAG_W{1'b0}}};

  // ---------------------------------------------------------------------------
  // Stage 1: operand register
  // ---------------------------------------------------------------------------
  reg [31:0] int_a_s1;

  always @(posedge clk) begin
    int_a_s1 <= fp_a;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: range and alignment
  // ---------------------------------------------------------------------------
  wire [  INT_EXP_W-1:0] int_exp;
  wire [INT_SHIFT_W-1:0] int_shift;

  assign int_exp   = int_a_s1[INT_FRAC_W+:INT_EXP_W];
  assign int_shift = int_exp[INT_SHIFT_W-1:0] - INT_EXP_HALF[INT_SHIFT_W-1:0];

  reg                 int_sign_s2;
  reg                 int_small_s2;
  reg                 int_big_s2;
  reg [INT_FIX_W-1:0] int_fix_s2;

  always @(posedge clk) begin
    int_sign_s2  <= int_a_s1[31];
    int_small_s2 <= int_exp < INT_EXP_HALF;
    int_big_s2   <= int_exp >= INT_EXP_BIG;
    int_fix_s2   <= {{INT_MAG_W{1'b0}}, 1'b1, int_a_s1[INT_FRAC_W-1:0]} << int_shift;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: round, negate and saturate
  // ---------------------------------------------------------------------------
  // A negative result is formed as ~m + 1 - r, which needs one carry-in add
  wire [INT_MAG_W-1:0] int_mag;
  wire                 int_guard;
  wire                 int_sticky;
  wire                 int_round;
  wire                 int_carry;
  wire [INT_OUT_W-1:0] int_value;

  assign int_mag = int_fix_s2[INT_FIX_W-1-:INT_MAG_W];
  assign int_guard = int_fix_s2[INT_FRAC_W];
  assign int_sticky = |int_fix_s2[INT_FRAC_W-1:0];
  assign int_round = int_guard & (int_sticky | int_mag[0]);
  assign int_carry = int_round ^ int_sign_s2;
  assign int_value = ({1'b0, int_mag} ^ {INT_OUT_W{int_sign_s2}}) + {{INT_MAG_W{1'b0}}, int_carry};

  reg [INT_OUT_W-1:0] int_y_s3;

  always @(posedge clk) begin
    if (int_small_s2) begin
      int_y_s3 <= {INT_OUT_W{1'b0}};
    end else if (int_big_s2) begin
      int_y_s3 <= int_sign_s2 ? INT_MIN : INT_MAX;
    end else if (!int_sign_s2 & (&int_mag) & int_round) begin
      int_y_s3 <= INT_MAX;
    end else begin
      int_y_s3 <= int_value;
    end
  end

  assign fp_int = int_y_s3;

endmodule
