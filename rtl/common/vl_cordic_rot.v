// ============================================================================
// vl_cordic_rot.v : pipelined rotation CORDIC of a real vector
// ============================================================================
module vl_cordic_rot (
    input  wire        clk,
    input  wire [19:0] cordic_in_x,
    input  wire [15:0] cordic_in_angle,
    output wire [19:0] cordic_out_x,
    output wire [19:0] cordic_out_y
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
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
  reg signed [VL_CORDIC_W-1:0] cordic_x_pipe   [  0:VL_CORDIC_ITER];
  reg signed [VL_CORDIC_W-1:0] cordic_y_pipe   [  0:VL_CORDIC_ITER];
  reg        [ VL_ANGLE_W-1:0] cordic_z_pipe   [0:VL_CORDIC_ITER-1];

  // ---------------------------------------------------------------------------
  // Pre-rotation
  // ---------------------------------------------------------------------------
  wire                         cordic_far_half;

  // Angles in the second and third quadrant flip x and turn by 180 degrees
  assign cordic_far_half = cordic_in_angle[VL_ANGLE_W-1] ^ cordic_in_angle[VL_ANGLE_W-2];

  always @(posedge clk) begin
    cordic_y_pipe[0] <= {VL_CORDIC_W{1'b0}};
    if (cordic_far_half) begin
      cordic_x_pipe[0] <= -$signed(cordic_in_x);
      cordic_z_pipe[0] <= cordic_in_angle ^ CORDIC_HALF_TURN;
    end else begin
      cordic_x_pipe[0] <= cordic_in_x;
      cordic_z_pipe[0] <= cordic_in_angle;
    end
  end

  // ---------------------------------------------------------------------------
  // Iterations
  // ---------------------------------------------------------------------------
  genvar iter;
  generate
    for (iter = 0; iter < VL_CORDIC_ITER; iter = iter + 1) begin : g_iter
      wire signed [VL_CORDIC_W-1:0] cordic_x_shift;
      wire signed [VL_CORDIC_W-1:0] cordic_y_shift;
      wire                          cordic_z_neg;

      assign cordic_x_shift = cordic_x_pipe[iter] >>> iter;
      assign cordic_y_shift = cordic_y_pipe[iter] >>> iter;
      assign cordic_z_neg   = cordic_z_pipe[iter][VL_ANGLE_W-1];

      always @(posedge clk) begin
        if (cordic_z_neg) begin
          cordic_x_pipe[iter+1] <= cordic_x_pipe[iter] + cordic_y_shift;
          cordic_y_pipe[iter+1] <= cordic_y_pipe[iter] - cordic_x_shift;
        end else begin
          cordic_x_pipe[iter+1] <= cordic_x_pipe[iter] - cordic_y_shift;
          cordic_y_pipe[iter+1] <= cordic_y_pipe[iter] + cordic_x_shift;
        end
      end

      // Residual angle after the last iteration is not needed
      if (iter < VL_CORDIC_ITER - 1) begin : g_z
        wire [VL_ANGLE_W-1:0] cordic_angle;

        assign cordic_angle = CORDIC_ANGLES[iter*VL_ANGLE_W+:VL_ANGLE_W];

        always @(posedge clk) begin
          if (cordic_z_neg) begin
            cordic_z_pipe[iter+1] <= cordic_z_pipe[iter] + cordic_angle;
          end else begin
            cordic_z_pipe[iter+1] <= cordic_z_pipe[iter] - cordic_angle;
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign cordic_out_x = cordic_x_pipe[VL_CORDIC_ITER];
  assign cordic_out_y = cordic_y_pipe[VL_CORDIC_ITER];

endmodule
