// ============================================================================
// vl_act_lim.v : actuator output peak limiter
// ============================================================================
module vl_act_lim (
    input wire clk,
    input wire rst_n,

    // slot at the limiter input
    input wire        lim_in_on,
    input wire [15:0] lim_in_level,
    input wire [15:0] lim_in_i,
    input wire [15:0] lim_in_q,

    // slot 2 * VL_CORDIC_LAT + 1 cycles later
    output reg [15:0] lim_out_i,
    output reg [15:0] lim_out_q,
    output reg        lim_out_clip
);

  `include "vl_defs.vh"
  `include "vl_regmap.vh"

  // ---------------------------------------------------------------------------
  // Stages, counted in cycles from the limiter input
  // ---------------------------------------------------------------------------
  localparam integer LIM_MAG_STAGE = VL_CORDIC_LAT;  // 17
  localparam integer LIM_CLIP_STAGE = LIM_MAG_STAGE + 1;  // 18
  localparam integer LIM_ROT_STAGE = LIM_MAG_STAGE + VL_CORDIC_LAT;  // 34

  // ---------------------------------------------------------------------------
  // Line lengths
  // ---------------------------------------------------------------------------
  localparam integer LIM_LEVEL_LEN = LIM_MAG_STAGE - 1;
  localparam integer LIM_ON_LEN = LIM_MAG_STAGE;
  localparam integer LIM_CLIP_LEN = LIM_ROT_STAGE - LIM_CLIP_STAGE + 1;
  localparam integer LIM_DATA_LEN = LIM_ROT_STAGE;

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam integer LIM_IQ_W = 2 * VL_SAMPLE_W;
  localparam integer LIM_PROD_W = 2 * VL_THRESH_W;
  localparam integer LIM_ROUND_W = VL_CORDIC_W + 1;
  localparam integer LIM_GUARD = 2;

  // The gain constants carry 14 and 16 fraction bits and the CORDIC value
  // holds four times the sample, so both shifts keep two guard bits.
  localparam integer LIM_LC_SHIFT = 12;
  localparam integer LIM_LR_SHIFT = 14;
  localparam integer LIM_LC_W = LIM_PROD_W - LIM_LC_SHIFT;
  localparam integer LIM_LR_W = LIM_PROD_W - LIM_LR_SHIFT;

  localparam [LIM_PROD_W-1:0] LIM_GAIN = VL_CORDIC_GAIN;
  localparam [LIM_PROD_W-1:0] LIM_INV_GAIN = VL_CORDIC_INVG;
  localparam [LIM_ROUND_W-1:0] LIM_ROUND_HALF = 1 << (LIM_GUARD - 1);
  localparam [VL_SAMPLE_W-1:0] LIM_SAMPLE_MAX = {1'b0, {(VL_SAMPLE_W - 1) {1'b1}}};
  localparam [VL_SAMPLE_W-1:0] LIM_SAMPLE_MIN = {1'b1, {(VL_SAMPLE_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Saturation to one sample component
  // ---------------------------------------------------------------------------
  function [VL_SAMPLE_W-1:0] lim_sat;
    input [LIM_ROUND_W-LIM_GUARD-1:0] value;
    begin
      if (!value[LIM_ROUND_W-LIM_GUARD-1] && (|value[LIM_ROUND_W-LIM_GUARD-2:VL_SAMPLE_W-1])) begin
        lim_sat = LIM_SAMPLE_MAX;
      end else if (value[LIM_ROUND_W-LIM_GUARD-1] && !(&value[LIM_ROUND_W-LIM_GUARD-2:VL_SAMPLE_W-1])) begin
        lim_sat = LIM_SAMPLE_MIN;
      end else begin
        lim_sat = value[VL_SAMPLE_W-1:0];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Slot lines
  // ---------------------------------------------------------------------------
  reg  [               LIM_ON_LEN-1:0] lim_on_line;
  reg  [LIM_LEVEL_LEN*VL_THRESH_W-1:0] lim_level_line;
  reg  [    LIM_DATA_LEN*LIM_IQ_W-1:0] lim_data_line;

  wire                                 lim_on_s17;
  wire [              VL_THRESH_W-1:0] lim_level_s16;
  wire [                 LIM_IQ_W-1:0] lim_data_s34;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lim_on_line    <= {LIM_ON_LEN{1'b0}};
      lim_level_line <= {LIM_LEVEL_LEN{VL_LIMIT_RESET}};
    end else begin
      lim_on_line    <= {lim_on_line[LIM_ON_LEN-2:0], lim_in_on};
      lim_level_line <= {lim_level_line[(LIM_LEVEL_LEN-1)*VL_THRESH_W-1:0], lim_in_level};
    end
  end

  always @(posedge clk) begin
    lim_data_line <= {lim_data_line[(LIM_DATA_LEN-1)*LIM_IQ_W-1:0], lim_in_q, lim_in_i};
  end

  assign lim_on_s17    = lim_on_line[LIM_ON_LEN-1];
  assign lim_level_s16 = lim_level_line[(LIM_LEVEL_LEN-1)*VL_THRESH_W+:VL_THRESH_W];
  assign lim_data_s34  = lim_data_line[(LIM_DATA_LEN-1)*LIM_IQ_W+:LIM_IQ_W];

  // ---------------------------------------------------------------------------
  // Magnitude and phase
  // ---------------------------------------------------------------------------
  wire [VL_CORDIC_W-1:0] lim_mag_s17;
  wire [ VL_ANGLE_W-1:0] lim_phase_s17;

  vl_cordic_vec u_cordic_vec (
      .clk         (clk),
      .cordic_in_i (lim_in_i),
      .cordic_in_q (lim_in_q),
      .cordic_mag  (lim_mag_s17),
      .cordic_phase(lim_phase_s17)
  );

  // ---------------------------------------------------------------------------
  // Threshold and radius of the slot level
  // ---------------------------------------------------------------------------
  wire [    LIM_LC_W-1:0] lim_lc_next;
  wire [    LIM_LR_W-1:0] lim_lr_next;
  wire [LIM_LC_SHIFT-1:0] lim_lc_frac_unused;
  wire [LIM_LR_SHIFT-1:0] lim_lr_frac_unused;

  reg  [    LIM_LC_W-1:0] lim_lc_s17;
  reg  [    LIM_LR_W-1:0] lim_lr_s17;

  assign {lim_lc_next, lim_lc_frac_unused} = {{VL_THRESH_W{1'b0}}, lim_level_s16} * LIM_GAIN;
  assign {lim_lr_next, lim_lr_frac_unused} = {{VL_THRESH_W{1'b0}}, lim_level_s16} * LIM_INV_GAIN;

  always @(posedge clk) begin
    lim_lc_s17 <= lim_lc_next;
    lim_lr_s17 <= lim_lr_next;
  end

  // ---------------------------------------------------------------------------
  // Clip decision
  // ---------------------------------------------------------------------------
  reg  [LIM_CLIP_LEN-1:0] lim_clip_line;
  wire                    lim_clip_s34;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lim_clip_line <= {LIM_CLIP_LEN{1'b0}};
    end else begin
      lim_clip_line <= {lim_clip_line[LIM_CLIP_LEN-2:0], lim_on_s17 & (lim_mag_s17 > lim_lc_s17)};
    end
  end

  assign lim_clip_s34 = lim_clip_line[LIM_CLIP_LEN-1];

  // ---------------------------------------------------------------------------
  // Limit vector at the slot phase
  // ---------------------------------------------------------------------------
  wire [VL_CORDIC_W-1:0] lim_rot_x_s34;
  wire [VL_CORDIC_W-1:0] lim_rot_y_s34;

  vl_cordic_rot u_cordic_rot (
      .clk            (clk),
      .cordic_in_x    ({{(VL_CORDIC_W - LIM_LR_W) {1'b0}}, lim_lr_s17}),
      .cordic_in_angle(lim_phase_s17),
      .cordic_out_x   (lim_rot_x_s34),
      .cordic_out_y   (lim_rot_y_s34)
  );

  // ---------------------------------------------------------------------------
  // Rounding and output select
  // ---------------------------------------------------------------------------
  wire [LIM_ROUND_W-LIM_GUARD-1:0] lim_value_x;
  wire [LIM_ROUND_W-LIM_GUARD-1:0] lim_value_y;
  wire [            LIM_GUARD-1:0] lim_x_frac_unused;
  wire [            LIM_GUARD-1:0] lim_y_frac_unused;

  assign {lim_value_x, lim_x_frac_unused} =
      {lim_rot_x_s34[VL_CORDIC_W-1], lim_rot_x_s34} + LIM_ROUND_HALF;
  assign {lim_value_y, lim_y_frac_unused} =
      {lim_rot_y_s34[VL_CORDIC_W-1], lim_rot_y_s34} + LIM_ROUND_HALF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lim_out_clip <= 1'b0;
    end else begin
      lim_out_clip <= lim_clip_s34;
    end
  end

  always @(posedge clk) begin
    if (lim_clip_s34) begin
      lim_out_i <= lim_sat(lim_value_x);
      lim_out_q <= lim_sat(lim_value_y);
    end else begin
      lim_out_i <= lim_data_s34[VL_SAMPLE_W-1:0];
      lim_out_q <= lim_data_s34[LIM_IQ_W-1:VL_SAMPLE_W];
    end
  end

endmodule
