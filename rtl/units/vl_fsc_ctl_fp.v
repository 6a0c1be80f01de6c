// ============================================================================
// vl_fsc_ctl_fp.v : fair-share control binary32 pipelines and truncation
// ============================================================================
module vl_fsc_ctl_fp #(
    parameter integer NUM_CARRIERS = 8,
    parameter integer INDEX_W      = 3
) (
    input wire clk,
    input wire rst_n,

    // restart
    input wire meas_done,

    // unit operations
    input wire [INDEX_W-1:0] ctl_pick,
    input wire               cvt_issue,
    input wire [       47:0] cvt_int,
    input wire [        2:0] cvt_op,
    input wire [        7:0] cvt_scale,
    input wire               mul_issue,
    input wire [        3:0] mul_op,
    input wire [       31:0] mul_a,
    input wire [       31:0] mul_b,
    input wire               add_issue,
    input wire               add_op,
    input wire [       31:0] add_a,
    input wire [       31:0] add_b,
    input wire               recip_issue,
    input wire               recip_op,
    input wire [       31:0] recip_a,
    input wire               rsqrt_issue,
    input wire [       31:0] rsqrt_a,

    // carriers whose noise sum is zero
    input wire [NUM_CARRIERS-1:0] ctl_quiet,

    // results
    output wire               cvt_valid,
    output wire [        2:0] cvt_done_op,
    output wire [INDEX_W-1:0] cvt_done_idx,
    output wire [       31:0] cvt_scaled,
    output wire               mul_valid,
    output wire [        3:0] mul_done_op,
    output wire [INDEX_W-1:0] mul_done_idx,
    output wire [       31:0] mul_y,
    output wire               add_valid,
    output wire               add_done_op,
    output wire [       31:0] add_y,
    output wire               recip_valid,
    output wire               recip_done_op,
    output wire [INDEX_W-1:0] recip_done_idx,
    output wire [       31:0] recip_y,
    output reg                trunc_valid_s1,
    output reg                trunc_evm_s1,
    output reg  [INDEX_W-1:0] trunc_idx_s1,
    output wire [       15:0] trunc_field,

    // occupancy
    output reg add_busy,
    output reg fp_busy
);

  `include "vl_defs.vh"
  `include "vl_fsc_ctl_defs.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer CTL_SHIFT_W = 4;
  localparam integer CTL_KEEP_W = CTL_EXP_W + CTL_HALF_W - 1;  // exponent and top fraction

  localparam [CTL_HALF_W-1:0] CTL_HALF_ZERO = {CTL_HALF_W{1'b0}};
  localparam [CTL_HALF_W-1:0] CTL_HALF_FULL = {CTL_HALF_W{1'b1}};

  // SHARE fields: exponents 111 to 126 give 1 to 0xFFFF. The top 16
  // significand bits shifted right by 126 - e give the truncated field.
  localparam [CTL_EXP_W-1:0] CTL_EXP_ONE = 8'd127;
  localparam [CTL_EXP_W-1:0] CTL_EXP_LSB = 8'd111;
  localparam [CTL_SHIFT_W-1:0] CTL_SHIFT_BASE = 4'd14;  // 126 mod 16

  localparam integer CVT_PIPE = VL_FP_CVT_LAT + 1;  // operand register first
  localparam integer CVT_TAG_W = 1 + CVT_OP_W + CTL_IDX_W + CTL_EXP_W;
  localparam integer MUL_TAG_W = 1 + MUL_OP_W + CTL_IDX_W;
  localparam integer ADD_TAG_W = 2;
  localparam integer RECIP_TAG_W = 2 + CTL_IDX_W;
  localparam integer RSQRT_TAG_W = 1 + CTL_IDX_W;

  // ---------------------------------------------------------------------------
  // Converter
  // ---------------------------------------------------------------------------
  wire [ CTL_FP_W-1:0] cvt_y;
  reg  [CVT_TAG_W-1:0] cvt_tag        [0:CVT_PIPE-1];
  wire [CTL_EXP_W-1:0] cvt_done_scale;

  // The converter negates its input before the first register, so the
  // operand mux gets a register of its own ahead of it.
  reg  [CTL_ACC_W-1:0] cvt_int_s0;

  always @(posedge clk) begin
    cvt_int_s0 <= cvt_int;
  end

  vl_fp_from_int u_cvt (
      .clk   (clk),
      .fp_int(cvt_int_s0),
      .fp_y  (cvt_y)
  );

  assign {cvt_valid, cvt_done_op, cvt_done_idx, cvt_done_scale} = cvt_tag[CVT_PIPE-1];
  assign cvt_scaled = (cvt_y[CTL_FRAC_W+:CTL_EXP_W] == CTL_EXP_ZERO) ? CTL_FP_ZERO :
      {cvt_y[CTL_MAG_W], cvt_y[CTL_FRAC_W+:CTL_EXP_W] + cvt_done_scale, cvt_y[CTL_FRAC_W-1:0]};

  // ---------------------------------------------------------------------------
  // Multiplier
  // ---------------------------------------------------------------------------
  reg [MUL_TAG_W-1:0] mul_tag[0:VL_FP_MUL_LAT-1];

  vl_fp_mul u_mul (
      .clk (clk),
      .fp_a(mul_a),
      .fp_b(mul_b),
      .fp_y(mul_y)
  );

  assign {mul_valid, mul_done_op, mul_done_idx} = mul_tag[VL_FP_MUL_LAT-1];

  // ---------------------------------------------------------------------------
  // Adder
  // ---------------------------------------------------------------------------
  reg [ADD_TAG_W-1:0] add_tag[0:VL_FP_ADD_LAT-1];

  vl_fp_add u_add (
      .clk   (clk),
      .fp_a  (add_a),
      .fp_b  (add_b),
      .fp_sub(1'b0),
      .fp_y  (add_y)
  );

  assign {add_valid, add_done_op} = add_tag[VL_FP_ADD_LAT-1];

  // ---------------------------------------------------------------------------
  // Reciprocal and reciprocal square root
  // ---------------------------------------------------------------------------
  reg [RECIP_TAG_W-1:0] recip_tag[0:VL_FP_RECIP_LAT-1];

  vl_fp_recip u_recip (
      .clk (clk),
      .fp_a(recip_a),
      .fp_y(recip_y)
  );

  assign {recip_valid, recip_done_op, recip_done_idx} = recip_tag[VL_FP_RECIP_LAT-1];

  wire [   CTL_FP_W-1:0] rsqrt_y;
  reg  [RSQRT_TAG_W-1:0] rsqrt_tag      [0:VL_FP_RSQRT_LAT-1];
  wire                   rsqrt_valid;
  wire [  CTL_IDX_W-1:0] rsqrt_done_idx;

  vl_fp_rsqrt u_rsqrt (
      .clk (clk),
      .fp_a(rsqrt_a),
      .fp_y(rsqrt_y)
  );

  assign {rsqrt_valid, rsqrt_done_idx} = rsqrt_tag[VL_FP_RSQRT_LAT-1];

  // ---------------------------------------------------------------------------
  // Tag lines
  // ---------------------------------------------------------------------------
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < CVT_PIPE; stage = stage + 1) begin
        cvt_tag[stage] <= {CVT_TAG_W{1'b0}};
      end
      for (stage = 0; stage < VL_FP_MUL_LAT; stage = stage + 1) begin
        mul_tag[stage] <= {MUL_TAG_W{1'b0}};
      end
      for (stage = 0; stage < VL_FP_ADD_LAT; stage = stage + 1) begin
        add_tag[stage] <= {ADD_TAG_W{1'b0}};
      end
      for (stage = 0; stage < VL_FP_RECIP_LAT; stage = stage + 1) begin
        recip_tag[stage] <= {RECIP_TAG_W{1'b0}};
      end
      for (stage = 0; stage < VL_FP_RSQRT_LAT; stage = stage + 1) begin
        rsqrt_tag[stage] <= {RSQRT_TAG_W{1'b0}};
      end
    end else begin
      cvt_tag[0]   <= {cvt_issue & !meas_done, cvt_op, ctl_pick, cvt_scale};
      mul_tag[0]   <= {mul_issue & !meas_done, mul_op, ctl_pick};
      add_tag[0]   <= {add_issue & !meas_done, add_op};
      recip_tag[0] <= {recip_issue & !meas_done, recip_op, ctl_pick};
      rsqrt_tag[0] <= {rsqrt_issue & !meas_done, ctl_pick};
      for (stage = 1; stage < CVT_PIPE; stage = stage + 1) begin
        cvt_tag[stage] <= meas_done ? {CVT_TAG_W{1'b0}} : cvt_tag[stage-1];
      end
      for (stage = 1; stage < VL_FP_MUL_LAT; stage = stage + 1) begin
        mul_tag[stage] <= meas_done ? {MUL_TAG_W{1'b0}} : mul_tag[stage-1];
      end
      for (stage = 1; stage < VL_FP_ADD_LAT; stage = stage + 1) begin
        add_tag[stage] <= meas_done ? {ADD_TAG_W{1'b0}} : add_tag[stage-1];
      end
      for (stage = 1; stage < VL_FP_RECIP_LAT; stage = stage + 1) begin
        recip_tag[stage] <= meas_done ? {RECIP_TAG_W{1'b0}} : recip_tag[stage-1];
      end
      for (stage = 1; stage < VL_FP_RSQRT_LAT; stage = stage + 1) begin
        rsqrt_tag[stage] <= meas_done ? {RSQRT_TAG_W{1'b0}} : rsqrt_tag[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Truncation to Q0.16
  // ---------------------------------------------------------------------------
  // The library integer converter rounds and stops at 0x7FFF, so SHARE
  // truncates here. A zero noise sum gives zero in both fields, also where the
  // reciprocal of zero would saturate them.
  wire trunc_take_share = mul_valid & (mul_done_op == MUL_SHARE);
  wire [ CTL_KEEP_W-1:0] trunc_value = rsqrt_valid ? rsqrt_y[CTL_MAG_W-1-:CTL_KEEP_W] :
      mul_y[CTL_MAG_W-1-:CTL_KEEP_W];
  wire [CTL_IDX_W-1:0] trunc_idx = rsqrt_valid ? rsqrt_done_idx : mul_done_idx;
  wire [CTL_EXP_W-1:0] trunc_exp = trunc_value[CTL_KEEP_W-1-:CTL_EXP_W];

  reg trunc_full_s1;
  reg trunc_zero_s1;
  reg [CTL_SHIFT_W-1:0] trunc_shift_s1;
  reg [CTL_HALF_W-1:0] trunc_sig_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trunc_valid_s1 <= 1'b0;
    end else begin
      trunc_valid_s1 <= (trunc_take_share | rsqrt_valid) & !meas_done;
    end
  end

  always @(posedge clk) begin
    trunc_evm_s1   <= rsqrt_valid;
    trunc_idx_s1   <= trunc_idx;
    trunc_full_s1  <= trunc_exp >= CTL_EXP_ONE;
    trunc_zero_s1  <= (trunc_exp < CTL_EXP_LSB) | ctl_quiet[trunc_idx];
    trunc_shift_s1 <= CTL_SHIFT_BASE - trunc_exp[CTL_SHIFT_W-1:0];
    trunc_sig_s1   <= {1'b1, trunc_value[CTL_HALF_W-2:0]};
  end

  wire [CTL_HALF_W-1:0] trunc_shifted = trunc_sig_s1 >> trunc_shift_s1;

  assign trunc_field = trunc_zero_s1 ? CTL_HALF_ZERO : trunc_full_s1 ? CTL_HALF_FULL : trunc_shifted;

  // ---------------------------------------------------------------------------
  // Pipeline occupancy
  // ---------------------------------------------------------------------------
  integer lane;

  always @(*) begin
    add_busy = 1'b0;
    for (lane = 0; lane < VL_FP_ADD_LAT; lane = lane + 1) begin
      add_busy = add_busy | add_tag[lane][ADD_TAG_W-1];
    end

    fp_busy = trunc_valid_s1;
    for (lane = 0; lane < CVT_PIPE; lane = lane + 1) begin
      fp_busy = fp_busy | cvt_tag[lane][CVT_TAG_W-1];
    end
    for (lane = 0; lane < VL_FP_MUL_LAT; lane = lane + 1) begin
      fp_busy = fp_busy | mul_tag[lane][MUL_TAG_W-1];
    end
    for (lane = 0; lane < VL_FP_RECIP_LAT; lane = lane + 1) begin
      fp_busy = fp_busy | recip_tag[lane][RECIP_TAG_W-1];
    end
    for (lane = 0; lane < VL_FP_RSQRT_LAT; lane = lane + 1) begin
      fp_busy = fp_busy | rsqrt_tag[lane][RSQRT_TAG_W-1];
    end
  end

endmodule
