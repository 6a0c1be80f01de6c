// ============================================================================
// vl_fsc_synth.v : composite pulse synthesis datapath
// ============================================================================
module vl_fsc_synth #(
    parameter integer NUM_CARRIERS = 8
) (
    input wire clk,
    input wire rst_n,

    // carrier set, taken at fsc_syn_start
    input wire [NUM_CARRIERS*32-1:0] fsc_freq,
    input wire [ NUM_CARRIERS*2-1:0] fsc_class,
    input wire [NUM_CARRIERS*16-1:0] fsc_weight,

    // one-cycle start
    input wire fsc_syn_start,

    // taps, t = 0..127 in order
    output wire        fsc_tap_valid,
    output wire [ 6:0] fsc_tap_addr,
    output wire [15:0] fsc_tap_i,
    output wire [15:0] fsc_tap_q
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer FSC_CAR_W = $clog2(VL_MAX_CARRIERS);
  localparam integer FSC_FRAC = 14;
  localparam integer FSC_AMP_W = VL_WEIGHT_W + 1;
  localparam integer FSC_AMP_PROD = FSC_AMP_W + VL_PULSE_W;
  localparam integer FSC_TERM_PROD = FSC_AMP_W + VL_SINCOS_W;
  localparam integer FSC_SUM_W = FSC_AMP_W + FSC_CAR_W;

  localparam integer FSC_CARRIERS_M1 = NUM_CARRIERS - 1;
  localparam integer FSC_TAPS_M1 = VL_PULSE_HALF - 1;

  localparam [FSC_CAR_W-1:0] FSC_LAST_CAR = FSC_CARRIERS_M1[FSC_CAR_W-1:0];
  localparam [VL_PULSE_AW-1:0] FSC_LAST_TAP = FSC_TAPS_M1[VL_PULSE_AW-1:0];
  localparam [FSC_AMP_PROD-1:0] FSC_AMP_HALF = 1 << (FSC_FRAC - 1);
  localparam [FSC_TERM_PROD-1:0] FSC_TERM_HALF = 1 << (FSC_FRAC - 1);
  localparam [VL_PULSE_W-1:0] FSC_TAP_ONE = VL_PULSE_ONE[VL_PULSE_W-1:0];
  localparam [VL_PULSE_W-1:0] FSC_TAP_MAX = {1'b0, {(VL_PULSE_W - 1) {1'b1}}};
  localparam [VL_PULSE_W-1:0] FSC_TAP_MIN = {1'b1, {(VL_PULSE_W - 1) {1'b0}}};

  // The accumulators start half a table step ahead, so the top ten bits of
  // the phase are already the rounded sine table index.
  localparam [VL_FREQ_W-1:0] FSC_PHASE_INIT = 1 << (VL_FREQ_W - VL_SINCOS_AW - 1);

  // ---------------------------------------------------------------------------
  // Per-carrier selects and phase accumulators
  // ---------------------------------------------------------------------------
  reg                    fsc_run;
  reg  [VL_PULSE_AW-1:0] fsc_tap;
  reg  [  FSC_CAR_W-1:0] fsc_car;

  // The frequencies and classes are taken at the start, so the phase
  // accumulators and the table select start from flops and not from the
  // register unit through the commit/update select of vl_fsc. Both sets are
  // constant through a job, because shadow writes are refused while a commit
  // is pending and the carriers in force change only at a commit swap, which
  // waits for a running synthesis. Taking them early therefore changes no tap.
  reg  [NUM_CARRIERS*VL_FREQ_W-1:0]  fsc_freq_q;
  reg  [NUM_CARRIERS*VL_CLASS_W-1:0] fsc_class_q;

  wire                   fsc_centre;
  wire                   fsc_last_car;
  wire                   fsc_phase_step;
  wire [  VL_FREQ_W-1:0] fsc_theta;

  wire [  VL_FREQ_W-1:0] fsc_freq_car   [0:VL_MAX_CARRIERS-1];
  wire [ VL_CLASS_W-1:0] fsc_class_car  [0:VL_MAX_CARRIERS-1];
  wire [VL_WEIGHT_W-1:0] fsc_weight_car [0:VL_MAX_CARRIERS-1];
  wire [  VL_FREQ_W-1:0] fsc_phase_car  [0:VL_MAX_CARRIERS-1];

  assign fsc_centre     = (fsc_tap == {VL_PULSE_AW{1'b0}});
  assign fsc_last_car   = fsc_centre || (fsc_car == FSC_LAST_CAR);
  assign fsc_phase_step = fsc_run && !fsc_centre;
  assign fsc_theta      = fsc_phase_car[fsc_car] + fsc_freq_car[fsc_car];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_freq_q  <= {(NUM_CARRIERS * VL_FREQ_W) {1'b0}};
      fsc_class_q <= {(NUM_CARRIERS * VL_CLASS_W) {1'b0}};
    end else if (fsc_syn_start) begin
      fsc_freq_q  <= fsc_freq;
      fsc_class_q <= fsc_class;
    end
  end

  genvar car;
  generate
    for (car = 0; car < VL_MAX_CARRIERS; car = car + 1) begin : g_car
      if (car < NUM_CARRIERS) begin : g_used
        reg [VL_FREQ_W-1:0] fsc_phase;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            fsc_phase <= {VL_FREQ_W{1'b0}};
          end else if (fsc_syn_start) begin
            fsc_phase <= FSC_PHASE_INIT;
          end else if (fsc_phase_step && (fsc_car == car)) begin
            fsc_phase <= fsc_theta;
          end
        end

        assign fsc_freq_car[car]   = fsc_freq_q[VL_FREQ_W*car+:VL_FREQ_W];
        assign fsc_class_car[car]  = fsc_class_q[VL_CLASS_W*car+:VL_CLASS_W];
        assign fsc_weight_car[car] = fsc_weight[VL_WEIGHT_W*car+:VL_WEIGHT_W];
        assign fsc_phase_car[car]  = fsc_phase;
      end else begin : g_unused
        assign fsc_freq_car[car]   = {VL_FREQ_W{1'b0}};
        assign fsc_class_car[car]  = {VL_CLASS_W{1'b0}};
        assign fsc_weight_car[car] = {VL_WEIGHT_W{1'b0}};
        assign fsc_phase_car[car]  = {VL_FREQ_W{1'b0}};
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Tap and carrier sequence
  // ---------------------------------------------------------------------------
  // The centre tap is issued once, not once per carrier, because its value is
  // fixed and it must not advance the phase accumulators.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_run <= 1'b0;
      fsc_tap <= {VL_PULSE_AW{1'b0}};
      fsc_car <= {FSC_CAR_W{1'b0}};
    end else if (fsc_syn_start) begin
      fsc_run <= 1'b1;
      fsc_tap <= {VL_PULSE_AW{1'b0}};
      fsc_car <= {FSC_CAR_W{1'b0}};
    end else if (fsc_run) begin
      if (fsc_last_car) begin
        fsc_car <= {FSC_CAR_W{1'b0}};
        fsc_tap <= fsc_tap + 1'b1;
        if (fsc_tap == FSC_LAST_TAP) begin
          fsc_run <= 1'b0;
        end
      end else begin
        fsc_car <= fsc_car + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------
  localparam integer FSC_CTL_VALID = 0;
  localparam integer FSC_CTL_FIRST = 1;
  localparam integer FSC_CTL_LAST = 2;
  localparam integer FSC_CTL_CENTRE = 3;
  localparam integer FSC_CTL_TAP = 4;
  localparam integer FSC_CTL_W = FSC_CTL_TAP + VL_PULSE_AW;

  wire [  FSC_CTL_W-1:0] fsc_ctl_s0;
  reg  [  FSC_CTL_W-1:0] fsc_ctl_s1;
  reg  [  FSC_CTL_W-1:0] fsc_ctl_s2;
  reg  [  FSC_CTL_W-1:0] fsc_ctl_s3;
  reg  [  FSC_CTL_W-1:0] fsc_ctl_s4;
  reg  [  FSC_CTL_W-1:0] fsc_ctl_s5;
  reg                    fsc_out_valid_s6;
  reg                    fsc_out_centre_s6;
  reg  [VL_PULSE_AW-1:0] fsc_out_tap_s6;

  assign fsc_ctl_s0 = {fsc_tap, fsc_centre, fsc_last_car, fsc_car == {FSC_CAR_W{1'b0}}, fsc_run};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ctl_s1        <= {FSC_CTL_W{1'b0}};
      fsc_ctl_s2        <= {FSC_CTL_W{1'b0}};
      fsc_ctl_s3        <= {FSC_CTL_W{1'b0}};
      fsc_ctl_s4        <= {FSC_CTL_W{1'b0}};
      fsc_ctl_s5        <= {FSC_CTL_W{1'b0}};
      fsc_out_valid_s6  <= 1'b0;
      fsc_out_centre_s6 <= 1'b0;
      fsc_out_tap_s6    <= {VL_PULSE_AW{1'b0}};
    end else begin
      fsc_ctl_s1        <= fsc_ctl_s0;
      fsc_ctl_s2        <= fsc_ctl_s1;
      fsc_ctl_s3        <= fsc_ctl_s2;
      fsc_ctl_s4        <= fsc_ctl_s3;
      fsc_ctl_s5        <= fsc_ctl_s4;
      fsc_out_valid_s6  <= fsc_ctl_s5[FSC_CTL_VALID] && fsc_ctl_s5[FSC_CTL_LAST];
      fsc_out_centre_s6 <= fsc_ctl_s5[FSC_CTL_CENTRE];
      fsc_out_tap_s6    <= fsc_ctl_s5[FSC_CTL_TAP+:VL_PULSE_AW];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: prototype and table index
  // ---------------------------------------------------------------------------
  wire [  VL_PULSE_W-1:0] fsc_proto_s1;
  reg  [ VL_WEIGHT_W-1:0] fsc_weight_s1;
  reg  [VL_SINCOS_AW-1:0] fsc_index_s1;
  reg  [VL_SINCOS_AW-1:0] fsc_index_s2;

  vl_proto_rom u_proto_rom (
      .clk      (clk),
      .rom_class(fsc_class_car[fsc_car]),
      .rom_addr (fsc_tap),
      .rom_data (fsc_proto_s1)
  );

  always @(posedge clk) begin
    fsc_weight_s1 <= fsc_weight_car[fsc_car];
    fsc_index_s1  <= fsc_theta[VL_FREQ_W-1-:VL_SINCOS_AW];
    fsc_index_s2  <= fsc_index_s1;
  end

  // ---------------------------------------------------------------------------
  // Stages 2 and 3: carrier amplitude
  // ---------------------------------------------------------------------------
  reg signed [ FSC_AMP_PROD-1:0] fsc_amp_prod_s2;
  reg signed [    FSC_AMP_W-1:0] fsc_amp_s3;

  // Rounded products drop their fraction, and their top bits only copy the
  // sign because every table value is at most 2^14 in magnitude.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [ FSC_AMP_PROD-1:0] fsc_amp_round_s2;
  wire       [FSC_TERM_PROD-1:0] fsc_re_round_s4;
  wire       [FSC_TERM_PROD-1:0] fsc_im_round_s4;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fsc_amp_round_s2 = fsc_amp_prod_s2 + FSC_AMP_HALF;

  always @(posedge clk) begin
    fsc_amp_prod_s2 <= $signed({1'b0, fsc_weight_s1}) * $signed(fsc_proto_s1);
    fsc_amp_s3      <= fsc_amp_round_s2[FSC_FRAC+:FSC_AMP_W];
  end

  // ---------------------------------------------------------------------------
  // Stages 4 and 5: carrier mix
  // ---------------------------------------------------------------------------
  wire signed [ VL_SINCOS_W-1:0] fsc_cos_s3;
  wire signed [ VL_SINCOS_W-1:0] fsc_sin_s3;
  reg  signed [FSC_TERM_PROD-1:0] fsc_re_prod_s4;
  reg  signed [FSC_TERM_PROD-1:0] fsc_im_prod_s4;
  reg  signed [   FSC_AMP_W-1:0] fsc_re_term_s5;
  reg  signed [   FSC_AMP_W-1:0] fsc_im_term_s5;

  vl_sincos_rom u_sincos_rom (
      .clk     (clk),
      .rom_addr(fsc_index_s2),
      .rom_cos (fsc_cos_s3),
      .rom_sin (fsc_sin_s3)
  );

  assign fsc_re_round_s4 = fsc_re_prod_s4 + FSC_TERM_HALF;
  assign fsc_im_round_s4 = fsc_im_prod_s4 + FSC_TERM_HALF;

  always @(posedge clk) begin
    fsc_re_prod_s4 <= fsc_amp_s3 * fsc_cos_s3;
    fsc_im_prod_s4 <= fsc_amp_s3 * fsc_sin_s3;
    fsc_re_term_s5 <= fsc_re_round_s4[FSC_FRAC+:FSC_AMP_W];
    fsc_im_term_s5 <= fsc_im_round_s4[FSC_FRAC+:FSC_AMP_W];
  end

  // ---------------------------------------------------------------------------
  // Stage 6: sum over carriers
  // ---------------------------------------------------------------------------
  reg  [FSC_SUM_W-1:0] fsc_re_sum_s6;
  reg  [FSC_SUM_W-1:0] fsc_im_sum_s6;
  wire [FSC_SUM_W-1:0] fsc_re_term_ext_s5;
  wire [FSC_SUM_W-1:0] fsc_im_term_ext_s5;

  assign fsc_re_term_ext_s5 = {{FSC_CAR_W{fsc_re_term_s5[FSC_AMP_W-1]}}, fsc_re_term_s5};
  assign fsc_im_term_ext_s5 = {{FSC_CAR_W{fsc_im_term_s5[FSC_AMP_W-1]}}, fsc_im_term_s5};

  always @(posedge clk) begin
    if (fsc_ctl_s5[FSC_CTL_VALID]) begin
      if (fsc_ctl_s5[FSC_CTL_FIRST]) begin
        fsc_re_sum_s6 <= fsc_re_term_ext_s5;
        fsc_im_sum_s6 <= fsc_im_term_ext_s5;
      end else begin
        fsc_re_sum_s6 <= fsc_re_sum_s6 + fsc_re_term_ext_s5;
        fsc_im_sum_s6 <= fsc_im_sum_s6 + fsc_im_term_ext_s5;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Saturation and centre tap
  // ---------------------------------------------------------------------------
  wire fsc_re_high;
  wire fsc_re_low;
  wire fsc_im_high;
  wire fsc_im_low;
  wire [VL_PULSE_W-1:0] fsc_re_sat;
  wire [VL_PULSE_W-1:0] fsc_im_sat;

  assign fsc_re_high = !fsc_re_sum_s6[FSC_SUM_W-1] && (|fsc_re_sum_s6[FSC_SUM_W-2:VL_PULSE_W-1]);
  assign fsc_re_low = fsc_re_sum_s6[FSC_SUM_W-1] && !(&fsc_re_sum_s6[FSC_SUM_W-2:VL_PULSE_W-1]);
  assign fsc_im_high = !fsc_im_sum_s6[FSC_SUM_W-1] && (|fsc_im_sum_s6[FSC_SUM_W-2:VL_PULSE_W-1]);
  assign fsc_im_low = fsc_im_sum_s6[FSC_SUM_W-1] && !(&fsc_im_sum_s6[FSC_SUM_W-2:VL_PULSE_W-1]);

  assign fsc_re_sat = fsc_re_high ? FSC_TAP_MAX :
                      fsc_re_low  ? FSC_TAP_MIN : fsc_re_sum_s6[VL_PULSE_W-1:0];
  assign fsc_im_sat = fsc_im_high ? FSC_TAP_MAX :
                      fsc_im_low  ? FSC_TAP_MIN : fsc_im_sum_s6[VL_PULSE_W-1:0];

  assign fsc_tap_valid = fsc_out_valid_s6;
  assign fsc_tap_addr = fsc_out_tap_s6;
  assign fsc_tap_i = fsc_out_centre_s6 ? FSC_TAP_ONE : fsc_re_sat;
  assign fsc_tap_q = fsc_out_centre_s6 ? {VL_PULSE_W{1'b0}} : fsc_im_sat;

endmodule
