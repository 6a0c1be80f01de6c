// ============================================================================
// vl_cpg.v : CFR pulse generators and delay-matched subtraction
// ============================================================================
module vl_cpg (
    input wire clk,
    input wire rst_n,

    // pass input slot
    input wire        x_valid,
    input wire        x_tag,
    input wire [15:0] x_i,
    input wire [15:0] x_q,

    // removed by earlier passes, aligned with x
    input wire [17:0] r_in_i,
    input wire [17:0] r_in_q,

    // generator start
    input wire        pk_start,
    input wire [ 2:0] pk_gen,
    input wire        pk_bank,
    input wire [15:0] pk_exc_i,
    input wire [15:0] pk_exc_q,

    // pulse store write
    input wire        fsc_pulse_wr_en,
    input wire        fsc_pulse_wr_bank,
    input wire [ 6:0] fsc_pulse_wr_addr,
    input wire [31:0] fsc_pulse_wr_data,

    // pass output slot, VL_PASS_LAT after the input
    output reg        cpg_y_valid,
    output reg        cpg_y_tag,
    output reg [15:0] cpg_y_i,
    output reg [15:0] cpg_y_q,
    output reg [17:0] cpg_r_i,
    output reg [17:0] cpg_r_q,

    // bank drain
    output reg [1:0] cpg_bank_busy
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Pipeline plan
  // ---------------------------------------------------------------------------
  // Stage numbers count from the generator state register, in which a tap
  // address is presented to the pulse store. The registered ring output
  // meets the pulse sum of the same slot in stage 7.
  localparam integer CPG_SUM_STAGE = 7;
  localparam integer CPG_TAIL_STAGES = 3;
  localparam integer CPG_IN_STAGES = 1;
  localparam integer CPG_RING_OUT_STAGES = 1;
  localparam integer CPG_START_DELAY = VL_PASS_LAT - CPG_TAIL_STAGES - VL_PK_LAT -
      (VL_PULSE_HALF - 1) - (CPG_SUM_STAGE + 1);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam integer CPG_TAP_W = 2 * VL_PULSE_W;
  localparam integer CPG_STORE_DEPTH = 2 * VL_PULSE_HALF;
  localparam integer CPG_TAP_FRAC = 14;
  localparam integer CPG_PROD_W = VL_SAMPLE_W + VL_PULSE_W;
  localparam integer CPG_COMPLEX_W = CPG_PROD_W + 1;
  localparam integer CPG_TERM_W = CPG_COMPLEX_W - CPG_TAP_FRAC;
  localparam integer CPG_NUM_PAIRS = VL_NUM_GEN / 2;
  localparam integer CPG_PAIR_W = CPG_TERM_W + 1;
  localparam integer CPG_QUAD_W = CPG_TERM_W + 2;
  localparam integer CPG_SUM_W = CPG_TERM_W + 3;
  localparam integer CPG_DIFF_W = CPG_SUM_W + 1;
  localparam integer CPG_DELTA_W = VL_SAMPLE_W + 1;

  localparam [VL_PULSE_AW-1:0] CPG_ADDR_LAST = {VL_PULSE_AW{1'b1}};
  localparam [VL_PULSE_AW-1:0] CPG_ADDR_FIRST = 1;
  localparam signed [CPG_COMPLEX_W-1:0] CPG_ROUND_HALF = 1 << (CPG_TAP_FRAC - 1);

  localparam signed [VL_SAMPLE_W-1:0] CPG_SAMPLE_MAX = $signed({1'b0, {(VL_SAMPLE_W - 1) {1'b1}}});
  localparam signed [VL_SAMPLE_W-1:0] CPG_SAMPLE_MIN = $signed({1'b1, {(VL_SAMPLE_W - 1) {1'b0}}});
  localparam signed [CPG_DIFF_W-1:0] CPG_DIFF_MAX = $signed(
      {{(CPG_DIFF_W - VL_SAMPLE_W) {1'b0}}, CPG_SAMPLE_MAX}
  );
  localparam signed [CPG_DIFF_W-1:0] CPG_DIFF_MIN = $signed(
      {{(CPG_DIFF_W - VL_SAMPLE_W) {1'b1}}, CPG_SAMPLE_MIN}
  );

  // ---------------------------------------------------------------------------
  // Ring buffer geometry
  // ---------------------------------------------------------------------------
  localparam integer CPG_RING_DEPTH = 256;
  localparam integer CPG_RING_AW = 8;
  localparam integer CPG_RING_LAT = VL_PASS_LAT - CPG_IN_STAGES - CPG_RING_OUT_STAGES -
      CPG_TAIL_STAGES;
  localparam integer CPG_RING_W = 2 + 2 * VL_SAMPLE_W + 2 * VL_REMOVED_W;

  localparam integer CPG_RING_RD_INIT = CPG_RING_DEPTH - (CPG_RING_LAT - 1);

  localparam [CPG_RING_AW-1:0] CPG_RING_LAST = {CPG_RING_AW{1'b1}};

  // ===========================================================================
  // Pulse store
  // ===========================================================================
  // Kept as one flat vector so that synthesis builds flops and read
  // multiplexers rather than inferring a memory macro.
  reg [CPG_STORE_DEPTH*CPG_TAP_W-1:0] cpg_pulse_store;

  always @(posedge clk) begin
    if (fsc_pulse_wr_en) begin
      cpg_pulse_store[{fsc_pulse_wr_bank, fsc_pulse_wr_addr}*CPG_TAP_W+:CPG_TAP_W] <=
          fsc_pulse_wr_data;
    end
  end

  // ===========================================================================
  // Start delay line
  // ===========================================================================
  reg  [            CPG_START_DELAY-1:0] cpg_start_valid;
  reg  [            CPG_START_DELAY-1:0] cpg_start_bank;
  reg  [   CPG_START_DELAY*VL_GEN_W-1:0] cpg_start_gen;
  reg  [CPG_START_DELAY*VL_SAMPLE_W-1:0] cpg_start_exc_i;
  reg  [CPG_START_DELAY*VL_SAMPLE_W-1:0] cpg_start_exc_q;

  wire [                   VL_GEN_W-1:0] cpg_start_gen_out;
  wire [                VL_SAMPLE_W-1:0] cpg_start_exc_i_out;
  wire [                VL_SAMPLE_W-1:0] cpg_start_exc_q_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpg_start_valid <= {CPG_START_DELAY{1'b0}};
      cpg_start_bank  <= {CPG_START_DELAY{1'b0}};
      cpg_start_gen   <= {(CPG_START_DELAY * VL_GEN_W) {1'b0}};
    end else begin
      cpg_start_valid <= {cpg_start_valid[CPG_START_DELAY-2:0], pk_start};
      cpg_start_bank  <= {cpg_start_bank[CPG_START_DELAY-2:0], pk_bank};
      cpg_start_gen   <= {cpg_start_gen[(CPG_START_DELAY-1)*VL_GEN_W-1:0], pk_gen};
    end
  end

  always @(posedge clk) begin
    cpg_start_exc_i <= {cpg_start_exc_i[(CPG_START_DELAY-1)*VL_SAMPLE_W-1:0], pk_exc_i};
    cpg_start_exc_q <= {cpg_start_exc_q[(CPG_START_DELAY-1)*VL_SAMPLE_W-1:0], pk_exc_q};
  end

  assign cpg_start_gen_out   = cpg_start_gen[CPG_START_DELAY*VL_GEN_W-1-:VL_GEN_W];
  assign cpg_start_exc_i_out = cpg_start_exc_i[CPG_START_DELAY*VL_SAMPLE_W-1-:VL_SAMPLE_W];
  assign cpg_start_exc_q_out = cpg_start_exc_q[CPG_START_DELAY*VL_SAMPLE_W-1-:VL_SAMPLE_W];

  // ===========================================================================
  // Generators
  // ===========================================================================
  wire [           VL_NUM_GEN-1:0] cpg_gen_start;
  wire [           VL_NUM_GEN-1:0] cpg_gen_run;
  wire [           VL_NUM_GEN-1:0] cpg_gen_last;
  wire [           VL_NUM_GEN-1:0] cpg_gen_bank;
  wire [VL_NUM_GEN*CPG_TERM_W-1:0] cpg_terms_i_s4;
  wire [VL_NUM_GEN*CPG_TERM_W-1:0] cpg_terms_q_s4;

  genvar g;
  generate
    for (g = 0; g < VL_NUM_GEN; g = g + 1) begin : gen_unit

      // Run state and tap address
      reg                             cpg_run;
      reg                             cpg_upper;
      reg                             cpg_bank;
      reg         [  VL_PULSE_AW-1:0] cpg_addr;
      reg signed  [  VL_SAMPLE_W-1:0] cpg_exc_i;
      reg signed  [  VL_SAMPLE_W-1:0] cpg_exc_q;

      // Tap read
      reg                             cpg_valid_s1;
      reg                             cpg_conj_s1;
      reg signed  [   VL_PULSE_W-1:0] cpg_tap_i_s1;
      reg signed  [   VL_PULSE_W-1:0] cpg_tap_q_s1;
      reg signed  [  VL_SAMPLE_W-1:0] cpg_exc_i_s1;
      reg signed  [  VL_SAMPLE_W-1:0] cpg_exc_q_s1;

      // Partial products
      reg                             cpg_valid_s2;
      (* keep *)reg                             cpg_conj_i_s2;
      (* keep *)reg                             cpg_conj_q_s2;
      reg signed  [   CPG_PROD_W-1:0] cpg_prod_ii_s2;
      reg signed  [   CPG_PROD_W-1:0] cpg_prod_qq_s2;
      reg signed  [   CPG_PROD_W-1:0] cpg_prod_iq_s2;
      reg signed  [   CPG_PROD_W-1:0] cpg_prod_qi_s2;

      // Complex sum and rounded term
      reg                             cpg_valid_s3;
      reg signed  [CPG_COMPLEX_W-1:0] cpg_complex_i_s3;
      reg signed  [CPG_COMPLEX_W-1:0] cpg_complex_q_s3;
      reg         [   CPG_TERM_W-1:0] cpg_term_i_s4;
      reg         [   CPG_TERM_W-1:0] cpg_term_q_s4;

      // The rounding shift drops the low fraction bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [CPG_COMPLEX_W-1:0] cpg_round_i_s3;
      wire signed [CPG_COMPLEX_W-1:0] cpg_round_q_s3;
      /* verilator lint_on UNUSEDSIGNAL */

      assign cpg_gen_start[g] = cpg_start_valid[CPG_START_DELAY-1] && (cpg_start_gen_out == g);
      assign cpg_gen_last[g]  = cpg_run && cpg_upper && (cpg_addr == CPG_ADDR_LAST);

      // The taps run 127 down to 0 and back up to 127. The falling half is
      // t < 0 and reads the conjugate.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cpg_run   <= 1'b0;
          cpg_upper <= 1'b0;
          cpg_bank  <= 1'b0;
          cpg_addr  <= CPG_ADDR_LAST;
        end else if (cpg_gen_start[g]) begin
          cpg_run   <= 1'b1;
          cpg_upper <= 1'b0;
          cpg_bank  <= cpg_start_bank[CPG_START_DELAY-1];
          cpg_addr  <= CPG_ADDR_LAST;
        end else if (cpg_gen_last[g]) begin
          cpg_run <= 1'b0;
        end else if (cpg_run && cpg_upper) begin
          cpg_addr <= cpg_addr + 1'b1;
        end else if (cpg_run) begin
          cpg_addr <= cpg_addr - 1'b1;
          if (cpg_addr == CPG_ADDR_FIRST) begin
            cpg_upper <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (cpg_gen_start[g]) begin
          cpg_exc_i <= $signed(cpg_start_exc_i_out);
          cpg_exc_q <= $signed(cpg_start_exc_q_out);
        end
      end

      // Stage valid bits
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cpg_valid_s1 <= 1'b0;
          cpg_valid_s2 <= 1'b0;
          cpg_valid_s3 <= 1'b0;
        end else begin
          cpg_valid_s1 <= cpg_run;
          cpg_valid_s2 <= cpg_valid_s1;
          cpg_valid_s3 <= cpg_valid_s2;
        end
      end

      // Stage 1: tap read from the latched bank. The excess is copied along
      // because the next pulse can start right after the last tap.
      always @(posedge clk) begin
        {cpg_tap_q_s1, cpg_tap_i_s1} <= cpg_pulse_store[{cpg_bank, cpg_addr}*CPG_TAP_W+:CPG_TAP_W];
        cpg_conj_s1                  <= !cpg_upper;
        cpg_exc_i_s1                 <= cpg_exc_i;
        cpg_exc_q_s1                 <= cpg_exc_q;
      end

      // Stage 2: four products
      always @(posedge clk) begin
        cpg_prod_ii_s2 <= cpg_exc_i_s1 * cpg_tap_i_s1;
        cpg_prod_qq_s2 <= cpg_exc_q_s1 * cpg_tap_q_s1;
        cpg_prod_iq_s2 <= cpg_exc_i_s1 * cpg_tap_q_s1;
        cpg_prod_qi_s2 <= cpg_exc_q_s1 * cpg_tap_i_s1;
        cpg_conj_i_s2  <= cpg_conj_s1;
        cpg_conj_q_s2  <= cpg_conj_s1;
      end

      // Stage 3: add or subtract, conjugate taps flip the tap Q sign. Each sum
      // reads its own copy of the conjugate flag, because one flag driving both
      // adders missed the clock. Synthesis would otherwise join the copies.
      always @(posedge clk) begin
        if (cpg_conj_i_s2) cpg_complex_i_s3 <= cpg_prod_ii_s2 + cpg_prod_qq_s2;
        else cpg_complex_i_s3 <= cpg_prod_ii_s2 - cpg_prod_qq_s2;

        if (cpg_conj_q_s2) cpg_complex_q_s3 <= cpg_prod_qi_s2 - cpg_prod_iq_s2;
        else cpg_complex_q_s3 <= cpg_prod_qi_s2 + cpg_prod_iq_s2;
      end

      // Stage 4: round to the sample scale
      assign cpg_round_i_s3 = cpg_complex_i_s3 + CPG_ROUND_HALF;
      assign cpg_round_q_s3 = cpg_complex_q_s3 + CPG_ROUND_HALF;

      always @(posedge clk) begin
        if (cpg_valid_s3) begin
          cpg_term_i_s4 <= cpg_round_i_s3[CPG_COMPLEX_W-1:CPG_TAP_FRAC];
          cpg_term_q_s4 <= cpg_round_q_s3[CPG_COMPLEX_W-1:CPG_TAP_FRAC];
        end else begin
          cpg_term_i_s4 <= {CPG_TERM_W{1'b0}};
          cpg_term_q_s4 <= {CPG_TERM_W{1'b0}};
        end
      end

      assign cpg_gen_run[g]                           = cpg_run;
      assign cpg_gen_bank[g]                          = cpg_bank;
      assign cpg_terms_i_s4[g*CPG_TERM_W+:CPG_TERM_W] = cpg_term_i_s4;
      assign cpg_terms_q_s4[g*CPG_TERM_W+:CPG_TERM_W] = cpg_term_q_s4;
    end
  endgenerate

  // ===========================================================================
  // Bank hold
  // ===========================================================================
  // A bank counts as held from the start request on, including the starts
  // still in the delay line.
  wire [1:0] cpg_bank_hold;

  assign cpg_bank_hold[1] = (pk_start && pk_bank) || (|(cpg_start_valid & cpg_start_bank)) ||
                            (|(cpg_gen_run & cpg_gen_bank));
  assign cpg_bank_hold[0] = (pk_start && !pk_bank) || (|(cpg_start_valid & ~cpg_start_bank)) ||
                            (|(cpg_gen_run & ~cpg_gen_bank));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpg_bank_busy <= 2'b00;
    end else begin
      cpg_bank_busy <= cpg_bank_hold;
    end
  end

  // ===========================================================================
  // Pulse sum across the six generators
  // ===========================================================================
  reg signed [CPG_PAIR_W-1:0] cpg_pair_i_s5[0:CPG_NUM_PAIRS-1];
  reg signed [CPG_PAIR_W-1:0] cpg_pair_q_s5[0:CPG_NUM_PAIRS-1];
  reg signed [CPG_QUAD_W-1:0] cpg_quad_i_s6;
  reg signed [CPG_QUAD_W-1:0] cpg_quad_q_s6;
  reg signed [CPG_PAIR_W-1:0] cpg_rest_i_s6;
  reg signed [CPG_PAIR_W-1:0] cpg_rest_q_s6;
  reg signed [CPG_SUM_W-1:0] cpg_sum_i_s7;
  reg signed [CPG_SUM_W-1:0] cpg_sum_q_s7;

  wire signed [CPG_TERM_W-1:0] cpg_addend_i_s4[0:VL_NUM_GEN-1];
  wire signed [CPG_TERM_W-1:0] cpg_addend_q_s4[0:VL_NUM_GEN-1];

  generate
    for (g = 0; g < VL_NUM_GEN; g = g + 1) begin : gen_term
      assign cpg_addend_i_s4[g] = $signed(cpg_terms_i_s4[g*CPG_TERM_W+:CPG_TERM_W]);
      assign cpg_addend_q_s4[g] = $signed(cpg_terms_q_s4[g*CPG_TERM_W+:CPG_TERM_W]);
    end
  endgenerate

  always @(posedge clk) begin
    cpg_pair_i_s5[0] <= cpg_addend_i_s4[0] + cpg_addend_i_s4[1];
    cpg_pair_i_s5[1] <= cpg_addend_i_s4[2] + cpg_addend_i_s4[3];
    cpg_pair_i_s5[2] <= cpg_addend_i_s4[4] + cpg_addend_i_s4[5];
    cpg_pair_q_s5[0] <= cpg_addend_q_s4[0] + cpg_addend_q_s4[1];
    cpg_pair_q_s5[1] <= cpg_addend_q_s4[2] + cpg_addend_q_s4[3];
    cpg_pair_q_s5[2] <= cpg_addend_q_s4[4] + cpg_addend_q_s4[5];

    cpg_quad_i_s6    <= cpg_pair_i_s5[0] + cpg_pair_i_s5[1];
    cpg_quad_q_s6    <= cpg_pair_q_s5[0] + cpg_pair_q_s5[1];
    cpg_rest_i_s6    <= cpg_pair_i_s5[2];
    cpg_rest_q_s6    <= cpg_pair_q_s5[2];

    cpg_sum_i_s7     <= cpg_quad_i_s6 + $signed({cpg_rest_i_s6[CPG_PAIR_W-1], cpg_rest_i_s6});
    cpg_sum_q_s7     <= cpg_quad_q_s6 + $signed({cpg_rest_q_s6[CPG_PAIR_W-1], cpg_rest_q_s6});
  end

  // ===========================================================================
  // Main path delay
  // ===========================================================================
  reg                           cpg_in_valid;
  reg                           cpg_in_tag;
  reg        [ VL_SAMPLE_W-1:0] cpg_in_i;
  reg        [ VL_SAMPLE_W-1:0] cpg_in_q;
  reg        [VL_REMOVED_W-1:0] cpg_in_r_i;
  reg        [VL_REMOVED_W-1:0] cpg_in_r_q;

  reg        [ CPG_RING_AW-1:0] cpg_wr_ptr;
  reg        [ CPG_RING_AW-1:0] cpg_rd_ptr;
  reg                           cpg_ring_live;
  reg                           cpg_live_s6;

  wire       [  CPG_RING_W-1:0] cpg_ring_wr_data;
  wire       [  CPG_RING_W-1:0] cpg_ring_rd_data;

  wire                          cpg_rd_valid_s6;
  wire                          cpg_rd_tag_s6;
  wire       [ VL_SAMPLE_W-1:0] cpg_rd_i_s6;
  wire       [ VL_SAMPLE_W-1:0] cpg_rd_q_s6;
  wire       [VL_REMOVED_W-1:0] cpg_rd_r_i_s6;
  wire       [VL_REMOVED_W-1:0] cpg_rd_r_q_s6;

  reg                           cpg_valid_s7;
  reg                           cpg_tag_s7;
  reg signed [ VL_SAMPLE_W-1:0] cpg_x_i_s7;
  reg signed [ VL_SAMPLE_W-1:0] cpg_x_q_s7;
  reg signed [VL_REMOVED_W-1:0] cpg_r_i_s7;
  reg signed [VL_REMOVED_W-1:0] cpg_r_q_s7;

  // Input register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpg_in_valid <= 1'b0;
      cpg_in_tag   <= 1'b0;
    end else begin
      cpg_in_valid <= x_valid;
      cpg_in_tag   <= x_tag;
    end
  end

  always @(posedge clk) begin
    cpg_in_i   <= x_i;
    cpg_in_q   <= x_q;
    cpg_in_r_i <= r_in_i;
    cpg_in_r_q <= r_in_q;
  end

  // Ring pointers. The ring holds no valid data after reset, so its output
  // is masked until the read pointer first reaches an entry written since.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpg_wr_ptr    <= {CPG_RING_AW{1'b0}};
      cpg_rd_ptr    <= CPG_RING_RD_INIT[CPG_RING_AW-1:0];
      cpg_ring_live <= 1'b0;
      cpg_live_s6   <= 1'b0;
    end else begin
      cpg_wr_ptr    <= cpg_wr_ptr + 1'b1;
      cpg_rd_ptr    <= cpg_rd_ptr + 1'b1;
      cpg_ring_live <= cpg_ring_live || (cpg_rd_ptr == CPG_RING_LAST);
      cpg_live_s6   <= cpg_ring_live;
    end
  end

  assign cpg_ring_wr_data = {cpg_in_valid, cpg_in_tag, cpg_in_q, cpg_in_i, cpg_in_r_q, cpg_in_r_i};

  vl_ram_1r1w #(
      .DEPTH (CPG_RING_DEPTH),
      .WIDTH (CPG_RING_W),
      .ADDR_W(CPG_RING_AW)
  ) u_ring (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(cpg_wr_ptr),
      .wr_data(cpg_ring_wr_data),
      .rd_en  (1'b1),
      .rd_addr(cpg_rd_ptr),
      .rd_data(cpg_ring_rd_data)
  );

  assign {cpg_rd_valid_s6, cpg_rd_tag_s6, cpg_rd_q_s6, cpg_rd_i_s6, cpg_rd_r_q_s6, cpg_rd_r_i_s6} =
      cpg_ring_rd_data;

  // Read data register, so that the macro output does not feed the subtractor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpg_valid_s7 <= 1'b0;
      cpg_tag_s7   <= 1'b0;
    end else begin
      cpg_valid_s7 <= cpg_live_s6 && cpg_rd_valid_s6;
      cpg_tag_s7   <= cpg_live_s6 && cpg_rd_tag_s6;
    end
  end

  always @(posedge clk) begin
    cpg_x_i_s7 <= $signed(cpg_rd_i_s6);
    cpg_x_q_s7 <= $signed(cpg_rd_q_s6);
    cpg_r_i_s7 <= $signed(cpg_rd_r_i_s6);
    cpg_r_q_s7 <= $signed(cpg_rd_r_q_s6);
  end

  // ===========================================================================
  // Subtraction and removed signal
  // ===========================================================================
  reg                            cpg_valid_s8;
  reg                            cpg_tag_s8;
  reg signed  [ VL_SAMPLE_W-1:0] cpg_x_i_s8;
  reg signed  [ VL_SAMPLE_W-1:0] cpg_x_q_s8;
  reg signed  [VL_REMOVED_W-1:0] cpg_r_i_s8;
  reg signed  [VL_REMOVED_W-1:0] cpg_r_q_s8;
  reg signed  [  CPG_DIFF_W-1:0] cpg_diff_i_s8;
  reg signed  [  CPG_DIFF_W-1:0] cpg_diff_q_s8;

  reg                            cpg_valid_s9;
  reg                            cpg_tag_s9;
  reg         [ VL_SAMPLE_W-1:0] cpg_y_i_s9;
  reg         [ VL_SAMPLE_W-1:0] cpg_y_q_s9;
  reg signed  [ CPG_DELTA_W-1:0] cpg_delta_i_s9;
  reg signed  [ CPG_DELTA_W-1:0] cpg_delta_q_s9;
  reg signed  [VL_REMOVED_W-1:0] cpg_r_i_s9;
  reg signed  [VL_REMOVED_W-1:0] cpg_r_q_s9;

  wire signed [   CPG_SUM_W-1:0] cpg_x_wide_i_s7;
  wire signed [   CPG_SUM_W-1:0] cpg_x_wide_q_s7;
  wire        [ VL_SAMPLE_W-1:0] cpg_sat_i_s8;
  wire        [ VL_SAMPLE_W-1:0] cpg_sat_q_s8;

  // Stage 8: subtract the pulse sum
  assign cpg_x_wide_i_s7 = $signed(
      {{(CPG_SUM_W - VL_SAMPLE_W) {cpg_x_i_s7[VL_SAMPLE_W-1]}}, cpg_x_i_s7}
  );
  assign cpg_x_wide_q_s7 = $signed(
      {{(CPG_SUM_W - VL_SAMPLE_W) {cpg_x_q_s7[VL_SAMPLE_W-1]}}, cpg_x_q_s7}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpg_valid_s8 <= 1'b0;
      cpg_tag_s8   <= 1'b0;
      cpg_valid_s9 <= 1'b0;
      cpg_tag_s9   <= 1'b0;
    end else begin
      cpg_valid_s8 <= cpg_valid_s7;
      cpg_tag_s8   <= cpg_tag_s7;
      cpg_valid_s9 <= cpg_valid_s8;
      cpg_tag_s9   <= cpg_tag_s8;
    end
  end

  always @(posedge clk) begin
    cpg_x_i_s8    <= cpg_x_i_s7;
    cpg_x_q_s8    <= cpg_x_q_s7;
    cpg_r_i_s8    <= cpg_r_i_s7;
    cpg_r_q_s8    <= cpg_r_q_s7;
    cpg_diff_i_s8 <= cpg_x_wide_i_s7 - cpg_sum_i_s7;
    cpg_diff_q_s8 <= cpg_x_wide_q_s7 - cpg_sum_q_s7;
  end

  // Stage 9: saturate, removed by this pass
  assign cpg_sat_i_s8 = (cpg_diff_i_s8 > CPG_DIFF_MAX) ? CPG_SAMPLE_MAX :
                        (cpg_diff_i_s8 < CPG_DIFF_MIN) ? CPG_SAMPLE_MIN :
                        cpg_diff_i_s8[VL_SAMPLE_W-1:0];
  assign cpg_sat_q_s8 = (cpg_diff_q_s8 > CPG_DIFF_MAX) ? CPG_SAMPLE_MAX :
                        (cpg_diff_q_s8 < CPG_DIFF_MIN) ? CPG_SAMPLE_MIN :
                        cpg_diff_q_s8[VL_SAMPLE_W-1:0];

  always @(posedge clk) begin
    cpg_r_i_s9 <= cpg_r_i_s8;
    cpg_r_q_s9 <= cpg_r_q_s8;
    if (cpg_valid_s8) begin
      cpg_y_i_s9     <= cpg_sat_i_s8;
      cpg_y_q_s9     <= cpg_sat_q_s8;
      cpg_delta_i_s9 <= cpg_x_i_s8 - $signed(cpg_sat_i_s8);
      cpg_delta_q_s9 <= cpg_x_q_s8 - $signed(cpg_sat_q_s8);
    end else begin
      cpg_y_i_s9     <= {VL_SAMPLE_W{1'b0}};
      cpg_y_q_s9     <= {VL_SAMPLE_W{1'b0}};
      cpg_delta_i_s9 <= {CPG_DELTA_W{1'b0}};
      cpg_delta_q_s9 <= {CPG_DELTA_W{1'b0}};
    end
  end

  // Stage 10: outputs. An invalid slot leaves with zero data and zero
  // removed signal.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpg_y_valid <= 1'b0;
      cpg_y_tag   <= 1'b0;
      cpg_y_i     <= {VL_SAMPLE_W{1'b0}};
      cpg_y_q     <= {VL_SAMPLE_W{1'b0}};
      cpg_r_i     <= {VL_REMOVED_W{1'b0}};
      cpg_r_q     <= {VL_REMOVED_W{1'b0}};
    end else begin
      cpg_y_valid <= cpg_valid_s9;
      cpg_y_tag   <= cpg_tag_s9;
      cpg_y_i     <= cpg_y_i_s9;
      cpg_y_q     <= cpg_y_q_s9;
      if (cpg_valid_s9) begin
        cpg_r_i <= $unsigned(cpg_r_i_s9 + $signed({cpg_delta_i_s9[CPG_DELTA_W-1], cpg_delta_i_s9}));
        cpg_r_q <= $unsigned(cpg_r_q_s9 + $signed({cpg_delta_q_s9[CPG_DELTA_W-1], cpg_delta_q_s9}));
      end else begin
        cpg_r_i <= {VL_REMOVED_W{1'b0}};
        cpg_r_q <= {VL_REMOVED_W{1'b0}};
      end
    end
  end

endmodule
