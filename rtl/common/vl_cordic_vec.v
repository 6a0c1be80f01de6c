// ============================================================================
// vl_cordic_vec.v : pipelined vectoring CORDIC, magnitude and phase
// ============================================================================
module vl_cordic_vec (
    input  wire        clk,
    input  wire [15:0] cordic_in_i,
    input  wire [15:0] cordic_in_q,
    output wire [19:0] cordic_mag,
    output wire [15:0] cordic_phase
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer CORDIC_GUARD = 2;  // value x4
  localparam integer CORDIC_EXT = VL_CORDIC_W - VL_SAMPLE_W - CORDIC_GUARD;
  localparam [VL_ANGLE_W-1:0] CORDIC_HALF_TURN = 16'h8000;

  // A[15] first, A[0] last
  localparam [VL_CORDIC_ITER*VL_ANGLE_W-1:0] CORDIC_ANGLES = {
    16'd0,
    16'd1,
    16'd1,
    16'd3,
    16'd5,
    16'd10,
    16'd20,
    16'd41,
    16'd81,
    16'd163,
    16'd326,
    16'd651,
    16'd1297,
    16'd2555,
    16'd4836,
    16'd8192
  };

  // ---------------------------------------------------------------------------
  // Pipeline registers, index = iteration
  // ---------------------------------------------------------------------------
  reg signed  [VL_CORDIC_W-1:0] cordic_x_pipe[  0:VL_CORDIC_ITER];
  reg signed  [VL_CORDIC_W-1:0] cordic_y_pipe[0:VL_CORDIC_ITER-1];
  reg         [ VL_ANGLE_W-1:0] cordic_z_pipe[  0:VL_CORDIC_ITER];

  // ---------------------------------------------------------------------------
  // Pre-rotation
  // ---------------------------------------------------------------------------
  wire signed [VL_CORDIC_W-1:0] cordic_x_in;
  wire signed [VL_CORDIC_W-1:0] cordic_y_in;

  assign cordic_x_in = {
    {CORDIC_EXT{cordic_in_i[VL_SAMPLE_W-1]}}, cordic_in_i, {CORDIC_GUARD{1'b0}}
  };
  assign cordic_y_in = {
    {CORDIC_EXT{cordic_in_q[VL_SAMPLE_W-1]}}, cordic_in_q, {CORDIC_GUARD{1'b0}}
  };

  // Left half-plane turns by 180 degrees, so every iteration starts with x >= 0
  always @(posedge clk) begin
    if (cordic_x_in[VL_CORDIC_W-1]) begin
      cordic_x_pipe[0] <= -cordic_x_in;
      cordic_y_pipe[0] <= -cordic_y_in;
      cordic_z_pipe[0] <= CORDIC_HALF_TURN;
    end else begin
      cordic_x_pipe[0] <= cordic_x_in;
      cordic_y_pipe[0] <= cordic_y_in;
      cordic_z_pipe[0] <= {VL_ANGLE_W{1'b0}};
    end
  end

  // ---------------------------------------------------------------------------
  // Iterations
  // ---------------------------------------------------------------------------
  genvar iter;
  generate
    for (iter = 0; iter < VL_CORDIC_ITER; iter = iter + 1) begin : g_iter
      wire signed [VL_CORDIC_W-1:0] cordic_y_shift;
      wire        [ VL_ANGLE_W-1:0] cordic_angle;
      wire                          cordic_y_neg;

      assign cordic_y_shift = cordic_y_pipe[iter] >>> iter;
      assign cordic_angle   = CORDIC_ANGLES[iter*VL_ANGLE_W+:VL_ANGLE_W];
      assign cordic_y_neg   = cordic_y_pipe[iter][VL_CORDIC_W-1];

      always @(posedge clk) begin
        if (cordic_y_neg) begin
          cordic_x_pipe[iter+1] <= cordic_x_pipe[iter] - cordic_y_shift;
          cordic_z_pipe[iter+1] <= cordic_z_pipe[iter] - cordic_angle;
        end else begin
          cordic_x_pipe[iter+1] <= cordic_x_pipe[iter] + cordic_y_shift;
          cordic_z_pipe[iter+1] <= cordic_z_pipe[iter] + cordic_angle;
        end
      end

      // Final y is not needed
      if (iter < VL_CORDIC_ITER - 1) begin : g_y
        wire signed [VL_CORDIC_W-1:0] cordic_x_shift;

        assign cordic_x_shift = cordic_x_pipe[iter] >>> iter;

        always @(posedge clk) begin
          if (cordic_y_neg) begin
            cordic_y_pipe[iter+1] <= cordic_y_pipe[iter] + cordic_x_shift;
          end else begin
            cordic_y_pipe[iter+1] <= cordic_y_pipe[iter] - cordic_x_shift;
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign cordic_mag   = cordic_x_pipe[VL_CORDIC_ITER];
  assign cordic_phase = cordic_z_pipe[VL_CORDIC_ITER];

endmodule
