// ============================================================================
// vl_basis.v : Volterra basis terms from one complex sample
// ============================================================================
module vl_basis #(
    parameter integer DPD_ORDER = 7
) (
    input  wire                    clk,
    input  wire [            15:0] basis_in_i,
    input  wire [            15:0] basis_in_q,
    output reg  [DPD_ORDER*32-1:0] basis_out
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam integer BASIS_IQ_W = 2 * VL_SAMPLE_W;
  localparam integer BASIS_MAG_W = 16;  // |u| and its powers, unsigned Q1.15
  localparam integer BASIS_PROD_W = 2 * BASIS_MAG_W;
  localparam integer BASIS_TERM_PROD_W = BASIS_MAG_W + VL_SAMPLE_W + 1;
  localparam integer BASIS_FRAC = 15;
  localparam integer BASIS_MU_LSB = 3;
  localparam integer BASIS_MAG_VALUE_W = BASIS_PROD_W - BASIS_FRAC;
  localparam integer BASIS_TERM_VALUE_W = BASIS_TERM_PROD_W - BASIS_FRAC;
  localparam integer BASIS_POWERS = DPD_ORDER - 1;

  localparam [BASIS_PROD_W-1:0] BASIS_HALF = 1 << (BASIS_FRAC - 1);
  localparam [BASIS_TERM_PROD_W-1:0] BASIS_TERM_HALF = 1 << (BASIS_FRAC - 1);
  localparam [BASIS_PROD_W-1:0] BASIS_INV_GAIN = VL_CORDIC_INVG;
  localparam [BASIS_MAG_W-1:0] BASIS_MAG_MAX = {BASIS_MAG_W{1'b1}};
  localparam [VL_SAMPLE_W-1:0] BASIS_SAMPLE_MAX = {1'b0, {(VL_SAMPLE_W - 1) {1'b1}}};
  localparam [VL_SAMPLE_W-1:0] BASIS_SAMPLE_MIN = {1'b1, {(VL_SAMPLE_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Stages, counted in cycles from the basis input
  // ---------------------------------------------------------------------------
  // The power chain is one stage per order, so lower orders start late
  // behind an input delay and every order leaves at VL_BASIS_LAT.
  localparam integer BASIS_CORE_LAT = VL_CORDIC_LAT + DPD_ORDER + 2;
  localparam integer BASIS_PAD = VL_BASIS_LAT - BASIS_CORE_LAT;
  localparam integer BASIS_PROD_STAGE = VL_BASIS_LAT - 1;
  localparam integer BASIS_LINE_LEN = VL_BASIS_LAT - 1;

  // ---------------------------------------------------------------------------
  // Saturation of rounded products
  // ---------------------------------------------------------------------------
  function [BASIS_MAG_W-1:0] basis_sat_mag;
    input [BASIS_MAG_VALUE_W-1:0] value;
    begin
      if (value[BASIS_MAG_VALUE_W-1]) begin
        basis_sat_mag = BASIS_MAG_MAX;
      end else begin
        basis_sat_mag = value[BASIS_MAG_W-1:0];
      end
    end
  endfunction

  function [VL_SAMPLE_W-1:0] basis_sat_term;
    input [BASIS_TERM_VALUE_W-1:0] value;
    begin
      if (!value[BASIS_TERM_VALUE_W-1] && (|value[BASIS_TERM_VALUE_W-2:VL_SAMPLE_W-1])) begin
        basis_sat_term = BASIS_SAMPLE_MAX;
      end else if (value[BASIS_TERM_VALUE_W-1] && !(&value[BASIS_TERM_VALUE_W-2:VL_SAMPLE_W-1])) begin
        basis_sat_term = BASIS_SAMPLE_MIN;
      end else begin
        basis_sat_term = value[VL_SAMPLE_W-1:0];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sample delay line, entry n = input delayed n+1 cycles
  // ---------------------------------------------------------------------------
  reg  [BASIS_LINE_LEN*BASIS_IQ_W-1:0] basis_u_line;
  wire [               BASIS_IQ_W-1:0] basis_u_in;
  wire [               BASIS_IQ_W-1:0] basis_u_cordic;
  wire [               BASIS_IQ_W-1:0] basis_u_prod;
  wire [               BASIS_IQ_W-1:0] basis_u_out;

  assign basis_u_in = {basis_in_q, basis_in_i};

  always @(posedge clk) begin
    basis_u_line <= {basis_u_line[(BASIS_LINE_LEN-1)*BASIS_IQ_W-1:0], basis_u_in};
  end

  generate
    if (BASIS_PAD == 0) begin : g_no_pad
      assign basis_u_cordic = basis_u_in;
    end else begin : g_pad
      assign basis_u_cordic = basis_u_line[(BASIS_PAD-1)*BASIS_IQ_W+:BASIS_IQ_W];
    end
  endgenerate

  assign basis_u_prod = basis_u_line[(BASIS_PROD_STAGE-2)*BASIS_IQ_W+:BASIS_IQ_W];
  assign basis_u_out  = basis_u_line[(BASIS_LINE_LEN-1)*BASIS_IQ_W+:BASIS_IQ_W];

  // ---------------------------------------------------------------------------
  // Magnitude
  // ---------------------------------------------------------------------------
  wire [ VL_CORDIC_W-1:0] basis_mu;
  wire [  VL_ANGLE_W-1:0] basis_phase_unused;
  wire [BASIS_MU_LSB-1:0] basis_mu_frac_unused;
  wire                    basis_mu_sign_unused;
  wire [ BASIS_MAG_W-1:0] basis_mu_scaled;

  vl_cordic_vec u_cordic (
      .clk         (clk),
      .cordic_in_i (basis_u_cordic[VL_SAMPLE_W-1:0]),
      .cordic_in_q (basis_u_cordic[BASIS_IQ_W-1:VL_SAMPLE_W]),
      .cordic_mag  (basis_mu),
      .cordic_phase(basis_phase_unused)
  );

  // The magnitude never reaches 2^19, so its sign bit is dropped and mu >> 3
  // stays a 16-bit operand.
  assign {basis_mu_sign_unused, basis_mu_scaled, basis_mu_frac_unused} = basis_mu;

  reg [BASIS_PROD_W-1:0] basis_mag_prod;

  always @(posedge clk) begin
    basis_mag_prod <= basis_mu_scaled * BASIS_INV_GAIN;
  end

  // ---------------------------------------------------------------------------
  // Power chain
  // ---------------------------------------------------------------------------
  // Row r holds q_1..q_r and row r+1 adds q_(r+1) one cycle later. The
  // rounding constant sits in the multiplier's partial product array, so a
  // step is one multiply stage with a saturating select behind it.
  genvar row;
  generate
    for (row = 1; row <= BASIS_POWERS; row = row + 1) begin : g_row
      reg  [  row*BASIS_MAG_W-1:0] basis_pow;

      wire [BASIS_MAG_VALUE_W-1:0] basis_value;
      wire [       BASIS_FRAC-1:0] basis_frac_unused;

      if (row == 1) begin : g_first
        assign {basis_value, basis_frac_unused} = basis_mag_prod + BASIS_HALF;

        always @(posedge clk) begin
          basis_pow <= basis_sat_mag(basis_value);
        end
      end else begin : g_step
        wire [BASIS_MAG_W-1:0] basis_q1;
        wire [BASIS_MAG_W-1:0] basis_q_prev;

        assign basis_q1 = g_row[row-1].basis_pow[BASIS_MAG_W-1:0];
        assign basis_q_prev = g_row[row-1].basis_pow[(row-1)*BASIS_MAG_W-1-:BASIS_MAG_W];
        assign {basis_value, basis_frac_unused} = basis_q_prev * basis_q1 + BASIS_HALF;

        always @(posedge clk) begin
          basis_pow <= {basis_sat_mag(basis_value), g_row[row-1].basis_pow};
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Term products and output
  // ---------------------------------------------------------------------------
  wire [BASIS_POWERS*BASIS_MAG_W-1:0] basis_q_all;

  assign basis_q_all = g_row[BASIS_POWERS].basis_pow;

  always @(posedge clk) begin
    basis_out[BASIS_IQ_W-1:0] <= basis_u_out;
  end

  genvar order;
  generate
    for (order = 2; order <= DPD_ORDER; order = order + 1) begin : g_term
      wire signed [         BASIS_MAG_W:0] basis_q;
      reg signed  [ BASIS_TERM_PROD_W-1:0] basis_prod_i_s27;
      reg signed  [ BASIS_TERM_PROD_W-1:0] basis_prod_q_s27;
      wire        [BASIS_TERM_VALUE_W-1:0] basis_value_i;
      wire        [BASIS_TERM_VALUE_W-1:0] basis_value_q;
      wire        [        BASIS_FRAC-1:0] basis_i_frac_unused;
      wire        [        BASIS_FRAC-1:0] basis_q_frac_unused;

      assign basis_q = $signed({1'b0, basis_q_all[(order-2)*BASIS_MAG_W+:BASIS_MAG_W]});

      always @(posedge clk) begin
        basis_prod_i_s27 <= basis_q * $signed(basis_u_prod[VL_SAMPLE_W-1:0]);
        basis_prod_q_s27 <= basis_q * $signed(basis_u_prod[BASIS_IQ_W-1:VL_SAMPLE_W]);
      end

      assign {basis_value_i, basis_i_frac_unused} = $unsigned(basis_prod_i_s27) + BASIS_TERM_HALF;
      assign {basis_value_q, basis_q_frac_unused} = $unsigned(basis_prod_q_s27) + BASIS_TERM_HALF;

      always @(posedge clk) begin
        basis_out[(order-1)*BASIS_IQ_W+:BASIS_IQ_W] <= {
          basis_sat_term(basis_value_q), basis_sat_term(basis_value_i)
        };
      end
    end
  endgenerate

endmodule
