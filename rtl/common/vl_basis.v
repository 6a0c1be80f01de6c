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
  localparam signed [BASIS_MAG_W:0] BASIS_FULL = {1'b0, {BASIS_MAG_W{1'b1}}};
  localparam [VL_SAMPLE_W-1:0] BASIS_SAMPLE_MAX = {1'b0, {(VL_SAMPLE_W - 1) {1'b1}}};
  localparam [VL_SAMPLE_W-1:0] BASIS_SAMPLE_MIN = {1'b1, {(VL_SAMPLE_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Stages, counted in cycles from the basis input
  // ---------------------------------------------------------------------------
  // Each power step is a product stage and a rounding stage, so lower orders
  // start late behind an input delay and every order leaves at VL_BASIS_LAT.
  // The term product, its rounding and the saturating select take the last
  // three stages.
  localparam integer BASIS_CORE_LAT = VL_CORDIC_LAT + 2 * DPD_ORDER + 1;
  localparam integer BASIS_PAD = VL_BASIS_LAT - BASIS_CORE_LAT;
  localparam integer BASIS_PROD_STAGE = VL_BASIS_LAT - 2;
  localparam integer BASIS_SAT_PROD_STAGE = VL_BASIS_LAT - 3;
  localparam integer BASIS_LINE_LEN = VL_BASIS_LAT - 1;

  // ---------------------------------------------------------------------------
  // Saturation of rounded term products
  // ---------------------------------------------------------------------------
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
  wire [               BASIS_IQ_W-1:0] basis_u_sat_prod;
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

  assign basis_u_prod     = basis_u_line[(BASIS_PROD_STAGE-2)*BASIS_IQ_W+:BASIS_IQ_W];
  assign basis_u_sat_prod = basis_u_line[(BASIS_SAT_PROD_STAGE-2)*BASIS_IQ_W+:BASIS_IQ_W];
  assign basis_u_out      = basis_u_line[(BASIS_LINE_LEN-1)*BASIS_IQ_W+:BASIS_IQ_W];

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

  reg  [BASIS_PROD_W-1:0] basis_mag_prod;
  wire [ BASIS_MAG_W-1:0] basis_mag_value;
  wire                    basis_mag_high_unused;
  wire [  BASIS_FRAC-1:0] basis_mag_frac_unused;

  always @(posedge clk) begin
    basis_mag_prod <= basis_mu_scaled * BASIS_INV_GAIN;
  end

  // ---------------------------------------------------------------------------
  // Power chain
  // ---------------------------------------------------------------------------
  // Row r holds q_1..q_r, each with a saturation flag, and the step register
  // of row r+1 holds the product q_r * m. A product that rounds past 65535
  // keeps only its low 16 bits and sets the flag. The flag is sticky, because
  // a saturated step needs m > 32768 and then every later step saturates
  // too, so the select to 65535 waits for the term stage and stays off the
  // chain.
  //
  // mu >> 3 stays below 38,200 for any 16-bit sample, so m never reaches
  // 65536 and q_1 needs no saturation.
  assign {basis_mag_high_unused, basis_mag_value, basis_mag_frac_unused} =
      basis_mag_prod + BASIS_HALF;

  genvar row;
  generate
    for (row = 1; row <= BASIS_POWERS; row = row + 1) begin : g_row
      reg [row*BASIS_MAG_W-1:0] basis_pow;
      reg [            row-1:0] basis_sat;

      if (row == 1) begin : g_first
        always @(posedge clk) begin
          basis_pow <= basis_mag_value;
          basis_sat <= 1'b0;
        end
      end else begin : g_step
        reg  [       BASIS_PROD_W-1:0] basis_step_prod;
        reg  [(row-1)*BASIS_MAG_W-1:0] basis_step_pow;
        reg  [                row-2:0] basis_step_sat;
        wire [  BASIS_MAG_VALUE_W-1:0] basis_value;
        wire [         BASIS_FRAC-1:0] basis_frac_unused;
        wire [        BASIS_MAG_W-1:0] basis_q1;
        wire [        BASIS_MAG_W-1:0] basis_q_prev;

        assign basis_q1 = g_row[row-1].basis_pow[BASIS_MAG_W-1:0];
        assign basis_q_prev = g_row[row-1].basis_pow[(row-1)*BASIS_MAG_W-1-:BASIS_MAG_W];

        always @(posedge clk) begin
          basis_step_prod <= basis_q_prev * basis_q1;
          basis_step_pow  <= g_row[row-1].basis_pow;
          basis_step_sat  <= g_row[row-1].basis_sat;
        end

        assign {basis_value, basis_frac_unused} = basis_step_prod + BASIS_HALF;

        always @(posedge clk) begin
          basis_pow <= {basis_value[BASIS_MAG_W-1:0], basis_step_pow};
          basis_sat <= {basis_step_sat[row-2] | basis_value[BASIS_MAG_VALUE_W-1], basis_step_sat};
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Term of a saturated power
  // ---------------------------------------------------------------------------
  // sat16((65535 * u + 16384) >>> 15), formed once for every order
  reg signed [ BASIS_TERM_PROD_W-1:0] basis_full_prod_i;
  reg signed [ BASIS_TERM_PROD_W-1:0] basis_full_prod_q;
  reg        [BASIS_TERM_VALUE_W-1:0] basis_full_value_i;
  reg        [BASIS_TERM_VALUE_W-1:0] basis_full_value_q;
  reg        [        BASIS_IQ_W-1:0] basis_full_term;
  wire       [        BASIS_FRAC-1:0] basis_full_i_frac_unused;
  wire       [        BASIS_FRAC-1:0] basis_full_q_frac_unused;
  wire       [BASIS_TERM_VALUE_W-1:0] basis_full_sum_i;
  wire       [BASIS_TERM_VALUE_W-1:0] basis_full_sum_q;

  always @(posedge clk) begin
    basis_full_prod_i <= BASIS_FULL * $signed(basis_u_sat_prod[VL_SAMPLE_W-1:0]);
    basis_full_prod_q <= BASIS_FULL * $signed(basis_u_sat_prod[BASIS_IQ_W-1:VL_SAMPLE_W]);
  end

  assign {basis_full_sum_i, basis_full_i_frac_unused} = $unsigned(
      basis_full_prod_i
  ) + BASIS_TERM_HALF;
  assign {basis_full_sum_q, basis_full_q_frac_unused} = $unsigned(
      basis_full_prod_q
  ) + BASIS_TERM_HALF;

  always @(posedge clk) begin
    basis_full_value_i <= basis_full_sum_i;
    basis_full_value_q <= basis_full_sum_q;
    basis_full_term    <= {basis_sat_term(basis_full_value_q), basis_sat_term(basis_full_value_i)};
  end

  // ---------------------------------------------------------------------------
  // Term products and output
  // ---------------------------------------------------------------------------
  // The early orders below read their powers from the step register instead
  // verilator lint_off UNUSEDSIGNAL
  wire [BASIS_POWERS*BASIS_MAG_W-1:0] basis_q_all;
  // verilator lint_on UNUSEDSIGNAL
  wire [            BASIS_POWERS-1:0] basis_sat_all;

  assign basis_q_all   = g_row[BASIS_POWERS].basis_pow;
  assign basis_sat_all = g_row[BASIS_POWERS].basis_sat;

  always @(posedge clk) begin
    basis_out[BASIS_IQ_W-1:0] <= basis_u_out;
  end

  genvar order;
  generate
    for (order = 2; order <= DPD_ORDER; order = order + 1) begin : g_term
      wire signed [         BASIS_MAG_W:0] basis_q;
      reg signed  [ BASIS_TERM_PROD_W-1:0] basis_prod_i;
      reg signed  [ BASIS_TERM_PROD_W-1:0] basis_prod_q;
      reg                                  basis_prod_sat;
      reg         [BASIS_TERM_VALUE_W-1:0] basis_value_i;
      reg         [BASIS_TERM_VALUE_W-1:0] basis_value_q;
      reg                                  basis_value_sat;
      wire        [BASIS_TERM_VALUE_W-1:0] basis_sum_i;
      wire        [BASIS_TERM_VALUE_W-1:0] basis_sum_q;
      wire        [        BASIS_FRAC-1:0] basis_i_frac_unused;
      wire        [        BASIS_FRAC-1:0] basis_q_frac_unused;

      // Every other order multiplies a stage early, from the power chain's
      // step register and the previous sample register, and holds its
      // product for a stage. Each sample register then feeds half of the
      // products, because one register under all of them misses the clock.
      if (((DPD_ORDER - order) % 2) == 1) begin : g_early
        reg signed [BASIS_TERM_PROD_W-1:0] basis_early_i;
        reg signed [BASIS_TERM_PROD_W-1:0] basis_early_q;

        assign basis_q = $signed(
            {1'b0, g_row[BASIS_POWERS].g_step.basis_step_pow[(order-2)*BASIS_MAG_W+:BASIS_MAG_W]}
        );

        always @(posedge clk) begin
          basis_early_i <= basis_q * $signed(basis_u_sat_prod[VL_SAMPLE_W-1:0]);
          basis_early_q <= basis_q * $signed(basis_u_sat_prod[BASIS_IQ_W-1:VL_SAMPLE_W]);
          basis_prod_i  <= basis_early_i;
          basis_prod_q  <= basis_early_q;
        end
      end else begin : g_late
        assign basis_q = $signed({1'b0, basis_q_all[(order-2)*BASIS_MAG_W+:BASIS_MAG_W]});

        always @(posedge clk) begin
          basis_prod_i <= basis_q * $signed(basis_u_prod[VL_SAMPLE_W-1:0]);
          basis_prod_q <= basis_q * $signed(basis_u_prod[BASIS_IQ_W-1:VL_SAMPLE_W]);
        end
      end

      always @(posedge clk) begin
        basis_prod_sat <= basis_sat_all[order-2];
      end

      assign {basis_sum_i, basis_i_frac_unused} = $unsigned(basis_prod_i) + BASIS_TERM_HALF;
      assign {basis_sum_q, basis_q_frac_unused} = $unsigned(basis_prod_q) + BASIS_TERM_HALF;

      always @(posedge clk) begin
        basis_value_i   <= basis_sum_i;
        basis_value_q   <= basis_sum_q;
        basis_value_sat <= basis_prod_sat;
      end

      always @(posedge clk) begin
        if (basis_value_sat) begin
          basis_out[(order-1)*BASIS_IQ_W+:BASIS_IQ_W] <= basis_full_term;
        end else begin
          basis_out[(order-1)*BASIS_IQ_W+:BASIS_IQ_W] <= {
            basis_sat_term(basis_value_q), basis_sat_term(basis_value_i)
          };
        end
      end
    end
  endgenerate

endmodule
