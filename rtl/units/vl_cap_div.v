// ============================================================================
// vl_cap_div.v : shift-subtract fraction divider, clamped to half
// ============================================================================
module vl_cap_div #(
    parameter integer IN_W   = 48,
    parameter integer DIV_W  = 24,
    parameter integer FRAC_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire            div_start,
    input wire [IN_W-1:0] div_num,
    input wire [IN_W-1:0] div_den,

    // round(num / den * 2^FRAC_W), clamped to +-2^(FRAC_W-1)
    output reg            div_done,
    output reg [FRAC_W:0] div_quot
);

  // ---------------------------------------------------------------------------
  // States and constants
  // ---------------------------------------------------------------------------
  localparam integer DIV_STATE_W = 3;
  localparam [DIV_STATE_W-1:0] DIV_IDLE = 3'd0;
  localparam [DIV_STATE_W-1:0] DIV_NORM = 3'd1;
  localparam [DIV_STATE_W-1:0] DIV_MAG = 3'd2;
  localparam [DIV_STATE_W-1:0] DIV_CHECK = 3'd3;
  localparam [DIV_STATE_W-1:0] DIV_STEP = 3'd4;
  localparam [DIV_STATE_W-1:0] DIV_ROUND = 3'd5;
  localparam [DIV_STATE_W-1:0] DIV_SIGN = 3'd6;

  // One quotient bit beyond FRAC_W for rounding
  localparam integer DIV_QBITS = FRAC_W + 1;
  localparam integer DIV_CNT_W = $clog2(DIV_QBITS + 1);
  localparam [DIV_CNT_W-1:0] DIV_LAST = DIV_QBITS[DIV_CNT_W-1:0] - 1'b1;
  localparam [FRAC_W:0] DIV_HALF = 1 << (FRAC_W - 1);

  reg  [DIV_STATE_W-1:0] div_state;
  reg  [  DIV_CNT_W-1:0] div_cnt;

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  reg  [       IN_W-1:0] div_num_r;
  reg  [       IN_W-1:0] div_den_r;
  reg                    div_neg;
  reg  [      DIV_W-1:0] div_num_mag;
  reg  [      DIV_W-1:0] div_den_mag;
  reg  [      DIV_W-1:0] div_rem;
  reg  [  DIV_QBITS-1:0] div_q;
  reg  [       FRAC_W:0] div_qmag;

  wire                   div_num_fits;
  wire                   div_den_fits;
  wire [        DIV_W:0] div_rem_twice;
  wire [        DIV_W:0] div_rem_diff;
  wire                   div_rem_ge;
  wire                   div_clamp;
  wire                   div_den_zero;

  // A value fits when every bit above the kept field equals its sign
  assign div_num_fits = (&div_num_r[IN_W-1:DIV_W-1]) | ~(|div_num_r[IN_W-1:DIV_W-1]);
  assign div_den_fits = (&div_den_r[IN_W-1:DIV_W-1]) | ~(|div_den_r[IN_W-1:DIV_W-1]);

  assign div_rem_twice = {div_rem, 1'b0};
  assign div_rem_diff = div_rem_twice - {1'b0, div_den_mag};
  assign div_rem_ge = ~div_rem_diff[DIV_W];
  assign div_clamp = ({div_num_mag, 1'b0} >= {1'b0, div_den_mag});
  assign div_den_zero = ~(|div_den_mag);

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_state <= DIV_IDLE;
      div_cnt   <= {DIV_CNT_W{1'b0}};
      div_done  <= 1'b0;
      div_quot  <= {(FRAC_W + 1) {1'b0}};
    end else begin
      div_done <= 1'b0;
      case (div_state)
        DIV_IDLE: begin
          if (div_start) div_state <= DIV_NORM;
        end
        DIV_NORM: begin
          if (div_num_fits && div_den_fits) div_state <= DIV_MAG;
        end
        DIV_MAG: begin
          div_state <= DIV_CHECK;
        end
        DIV_CHECK: begin
          div_cnt <= {DIV_CNT_W{1'b0}};
          if (div_den_zero || div_clamp) div_state <= DIV_SIGN;
          else div_state <= DIV_STEP;
        end
        DIV_STEP: begin
          div_cnt <= div_cnt + 1'b1;
          if (div_cnt == DIV_LAST) div_state <= DIV_ROUND;
        end
        DIV_ROUND: begin
          div_state <= DIV_SIGN;
        end
        DIV_SIGN: begin
          div_state <= DIV_IDLE;
          div_done  <= 1'b1;
          div_quot  <= div_neg ? -div_qmag : div_qmag;
        end
        default: begin
          div_state <= DIV_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    case (div_state)
      DIV_IDLE: begin
        div_num_r <= div_num;
        div_den_r <= div_den;
      end
      DIV_NORM: begin
        if (!(div_num_fits && div_den_fits)) begin
          div_num_r <= {div_num_r[IN_W-1], div_num_r[IN_W-1:1]};
          div_den_r <= {div_den_r[IN_W-1], div_den_r[IN_W-1:1]};
        end
      end
      DIV_MAG: begin
        div_neg     <= div_num_r[DIV_W-1] ^ div_den_r[DIV_W-1];
        div_num_mag <= div_num_r[DIV_W-1] ? -div_num_r[DIV_W-1:0] : div_num_r[DIV_W-1:0];
        div_den_mag <= div_den_r[DIV_W-1] ? -div_den_r[DIV_W-1:0] : div_den_r[DIV_W-1:0];
      end
      DIV_CHECK: begin
        div_rem  <= div_num_mag;
        div_q    <= {DIV_QBITS{1'b0}};
        div_qmag <= div_den_zero ? {(FRAC_W + 1) {1'b0}} : DIV_HALF;
      end
      DIV_STEP: begin
        div_rem <= div_rem_ge ? div_rem_diff[DIV_W-1:0] : div_rem_twice[DIV_W-1:0];
        div_q   <= {div_q[DIV_QBITS-2:0], div_rem_ge};
      end
      DIV_ROUND: begin
        div_qmag <= {1'b0, div_q[DIV_QBITS-1:1]} + {{FRAC_W{1'b0}}, div_q[0]};
      end
      default: begin
      end
    endcase
  end

endmodule
