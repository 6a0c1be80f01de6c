// ============================================================================
// vl_pk.v : CFR peak search, excess and generator allocation
// ============================================================================
module vl_pk (
    input wire clk,
    input wire rst_n,

    // pass input slot
    input wire        x_valid,
    input wire        x_tag,
    input wire [15:0] x_i,
    input wire [15:0] x_q,

    // CFR contexts, index = slot tag
    input wire [ 1:0] fsc_ctx_active,
    input wire [ 1:0] fsc_ctx_bank,
    input wire [31:0] fsc_ctx_thresh,
    input wire [ 7:0] fsc_ctx_window,

    // generator start
    output reg        pk_start,
    output reg [ 2:0] pk_gen,
    output reg        pk_bank,
    output reg [15:0] pk_exc_i,
    output reg [15:0] pk_exc_q,

    // events
    output reg pk_qualified,
    output reg pk_unserved
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Stages, counted in cycles from the slot at the x inputs
  // ---------------------------------------------------------------------------
  localparam integer PK_IN_STAGE = 1;
  localparam integer PK_MAG_STAGE = PK_IN_STAGE + VL_CORDIC_LAT;  // 18
  localparam integer PK_CMP_STAGE = PK_MAG_STAGE + 1 + VL_WINDOW_MAX;  // 27
  localparam integer PK_QUAL_STAGE = PK_CMP_STAGE + 2;  // 29
  localparam integer PK_ROT_STAGE = PK_MAG_STAGE + VL_CORDIC_LAT;  // 35
  localparam integer PK_EXC_STAGE = PK_ROT_STAGE + 2;  // 37
  localparam integer PK_ALLOC_STAGE = VL_PK_LAT - 1;  // 55

  // ---------------------------------------------------------------------------
  // Delay line lengths
  // ---------------------------------------------------------------------------
  localparam integer PK_VALID_LEN = PK_MAG_STAGE - PK_IN_STAGE;
  localparam integer PK_TAG_LEN = PK_CMP_STAGE + 1 - PK_IN_STAGE;
  localparam integer PK_X_LEN = PK_ROT_STAGE + 1 - PK_IN_STAGE;
  localparam integer PK_MAG_LEN = 2 * VL_WINDOW_MAX + 1;
  localparam integer PK_QUAL_LEN = PK_ALLOC_STAGE - PK_QUAL_STAGE;
  localparam integer PK_EXC_LEN = PK_ALLOC_STAGE - PK_EXC_STAGE;

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam integer PK_NUM_CTX = 2;
  localparam integer PK_IQ_W = 2 * VL_SAMPLE_W;
  localparam integer PK_PROD_W = 2 * VL_THRESH_W;
  localparam integer PK_ROUND_W = VL_CORDIC_W + 1;
  localparam integer PK_CORR_W = VL_CORDIC_W - 1;
  localparam integer PK_DIFF_W = VL_CORDIC_W;
  localparam integer PK_BUSY_W = 8;
  localparam integer PK_GUARD = 2;

  // The gain constants carry 14 and 16 fraction bits and the CORDIC value
  // holds four times the sample. Both shifts therefore keep two guard bits.
  localparam integer PK_TC_SHIFT = 12;
  localparam integer PK_TR_SHIFT = 14;
  localparam integer PK_TR_W = PK_PROD_W - PK_TR_SHIFT;

  localparam [PK_PROD_W-1:0] PK_GAIN = VL_CORDIC_GAIN;
  localparam [PK_PROD_W-1:0] PK_INV_GAIN = VL_CORDIC_INVG;
  localparam [PK_ROUND_W-1:0] PK_ROUND_HALF = 2;
  localparam integer PK_BUSY_CYC = VL_PULSE_LEN - 1;
  localparam [VL_SAMPLE_W-1:0] PK_SAMPLE_MAX = {1'b0, {(VL_SAMPLE_W - 1) {1'b1}}};
  localparam [VL_SAMPLE_W-1:0] PK_SAMPLE_MIN = {1'b1, {(VL_SAMPLE_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Saturation to one sample component
  // ---------------------------------------------------------------------------
  function [VL_SAMPLE_W-1:0] pk_sat;
    input [PK_DIFF_W-1:0] value;
    begin
      if (!value[PK_DIFF_W-1] && (|value[PK_DIFF_W-2:VL_SAMPLE_W-1])) begin
        pk_sat = PK_SAMPLE_MAX;
      end else if (value[PK_DIFF_W-1] && !(&value[PK_DIFF_W-2:VL_SAMPLE_W-1])) begin
        pk_sat = PK_SAMPLE_MIN;
      end else begin
        pk_sat = value[VL_SAMPLE_W-1:0];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Context registers
  // ---------------------------------------------------------------------------
  // A context is reloaded only while no slot in the pass carries its tag.
  // Two register stages ahead of every use are therefore safe.
  reg [PK_NUM_CTX*VL_THRESH_W-1:0] pk_ctx_thresh;
  reg [PK_NUM_CTX*VL_WINDOW_W-1:0] pk_ctx_window;
  reg [            PK_NUM_CTX-1:0] pk_ctx_active;
  reg [            PK_NUM_CTX-1:0] pk_ctx_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_ctx_thresh <= {(PK_NUM_CTX * VL_THRESH_W) {1'b0}};
      pk_ctx_window <= {(PK_NUM_CTX * VL_WINDOW_W) {1'b0}};
      pk_ctx_active <= {PK_NUM_CTX{1'b0}};
      pk_ctx_bank   <= {PK_NUM_CTX{1'b0}};
    end else begin
      pk_ctx_thresh <= fsc_ctx_thresh;
      pk_ctx_window <= fsc_ctx_window;
      pk_ctx_active <= fsc_ctx_active;
      pk_ctx_bank   <= fsc_ctx_bank;
    end
  end

  // ---------------------------------------------------------------------------
  // Context constants
  // ---------------------------------------------------------------------------
  wire [  PK_NUM_CTX*VL_CORDIC_W-1:0] pk_ctx_tc_next;
  wire [      PK_NUM_CTX*PK_TR_W-1:0] pk_ctx_tr_next;
  wire [PK_NUM_CTX*VL_WINDOW_MAX-1:0] pk_ctx_mask_next;

  reg  [  PK_NUM_CTX*VL_CORDIC_W-1:0] pk_ctx_tc;
  reg  [      PK_NUM_CTX*PK_TR_W-1:0] pk_ctx_tr;
  reg  [PK_NUM_CTX*VL_WINDOW_MAX-1:0] pk_ctx_mask;

  genvar ctx;
  generate
    for (ctx = 0; ctx < PK_NUM_CTX; ctx = ctx + 1) begin : g_ctx
      wire [  PK_PROD_W-1:0] pk_thresh;
      wire [VL_WINDOW_W-1:0] pk_window;
      wire [PK_TC_SHIFT-1:0] pk_tc_frac_unused;
      wire [PK_TR_SHIFT-1:0] pk_tr_frac_unused;

      assign pk_thresh = {{VL_THRESH_W{1'b0}}, pk_ctx_thresh[ctx*VL_THRESH_W+:VL_THRESH_W]};
      assign pk_window = pk_ctx_window[ctx*VL_WINDOW_W+:VL_WINDOW_W];

      assign {pk_ctx_tc_next[ctx*VL_CORDIC_W+:VL_CORDIC_W], pk_tc_frac_unused} =
          pk_thresh * PK_GAIN;
      assign {pk_ctx_tr_next[ctx*PK_TR_W+:PK_TR_W], pk_tr_frac_unused} = pk_thresh * PK_INV_GAIN;
      assign pk_ctx_mask_next[ctx*VL_WINDOW_MAX+:VL_WINDOW_MAX] =
          ~({VL_WINDOW_MAX{1'b1}} << pk_window);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_ctx_tc   <= {(PK_NUM_CTX * VL_CORDIC_W) {1'b0}};
      pk_ctx_tr   <= {(PK_NUM_CTX * PK_TR_W) {1'b0}};
      pk_ctx_mask <= {(PK_NUM_CTX * VL_WINDOW_MAX) {1'b0}};
    end else begin
      pk_ctx_tc   <= pk_ctx_tc_next;
      pk_ctx_tr   <= pk_ctx_tr_next;
      pk_ctx_mask <= pk_ctx_mask_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  reg                   pk_valid_s1;
  reg                   pk_tag_s1;
  reg [VL_SAMPLE_W-1:0] pk_x_i_s1;
  reg [VL_SAMPLE_W-1:0] pk_x_q_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_valid_s1 <= 1'b0;
      pk_tag_s1   <= 1'b0;
    end else begin
      pk_valid_s1 <= x_valid;
      pk_tag_s1   <= x_tag;
    end
  end

  always @(posedge clk) begin
    pk_x_i_s1 <= x_i;
    pk_x_q_s1 <= x_q;
  end

  // ---------------------------------------------------------------------------
  // Slot valid and tag lines
  // ---------------------------------------------------------------------------
  reg  [PK_VALID_LEN-1:0] pk_valid_line;
  reg  [  PK_TAG_LEN-1:0] pk_tag_line;

  wire                    pk_valid_s18;
  wire                    pk_tag_s18;
  wire                    pk_tag_s27;
  wire                    pk_tag_s28;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_valid_line <= {PK_VALID_LEN{1'b0}};
      pk_tag_line   <= {PK_TAG_LEN{1'b0}};
    end else begin
      pk_valid_line <= {pk_valid_line[PK_VALID_LEN-2:0], pk_valid_s1};
      pk_tag_line   <= {pk_tag_line[PK_TAG_LEN-2:0], pk_tag_s1};
    end
  end

  assign pk_valid_s18 = pk_valid_line[PK_MAG_STAGE-PK_IN_STAGE-1];
  assign pk_tag_s18   = pk_tag_line[PK_MAG_STAGE-PK_IN_STAGE-1];
  assign pk_tag_s27   = pk_tag_line[PK_CMP_STAGE-PK_IN_STAGE-1];
  assign pk_tag_s28   = pk_tag_line[PK_CMP_STAGE-PK_IN_STAGE];

  // ---------------------------------------------------------------------------
  // Magnitude and phase
  // ---------------------------------------------------------------------------
  wire [VL_CORDIC_W-1:0] pk_cordic_mag_s18;
  wire [ VL_ANGLE_W-1:0] pk_phase_s18;
  wire [VL_CORDIC_W-1:0] pk_mag_s18;

  vl_cordic_vec u_cordic_vec (
      .clk         (clk),
      .cordic_in_i (pk_x_i_s1),
      .cordic_in_q (pk_x_q_s1),
      .cordic_mag  (pk_cordic_mag_s18),
      .cordic_phase(pk_phase_s18)
  );

  // Invalid slots and the slots before reset release count as zero
  assign pk_mag_s18 = pk_valid_s18 ? pk_cordic_mag_s18 : {VL_CORDIC_W{1'b0}};

  // ---------------------------------------------------------------------------
  // Magnitude window, newest at index 0
  // ---------------------------------------------------------------------------
  reg [PK_MAG_LEN*VL_CORDIC_W-1:0] pk_mag_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_mag_line <= {(PK_MAG_LEN * VL_CORDIC_W) {1'b0}};
    end else begin
      pk_mag_line <= {pk_mag_line[(PK_MAG_LEN-1)*VL_CORDIC_W-1:0], pk_mag_s18};
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbour and threshold compares
  // ---------------------------------------------------------------------------
  wire [  VL_CORDIC_W-1:0] pk_center_s27;
  wire [  VL_CORDIC_W-1:0] pk_tc_s27;
  wire [VL_WINDOW_MAX-1:0] pk_before_s27;
  wire [VL_WINDOW_MAX-1:0] pk_after_s27;

  reg  [VL_WINDOW_MAX-1:0] pk_before_s28;
  reg  [VL_WINDOW_MAX-1:0] pk_after_s28;
  reg                      pk_above_s28;

  assign pk_center_s27 = pk_mag_line[VL_WINDOW_MAX*VL_CORDIC_W+:VL_CORDIC_W];
  assign pk_tc_s27 = pk_tag_s27 ? pk_ctx_tc[VL_CORDIC_W+:VL_CORDIC_W] : pk_ctx_tc[0+:VL_CORDIC_W];

  // Bit k-1 compares with the sample k slots away
  genvar side;
  generate
    for (side = 0; side < VL_WINDOW_MAX; side = side + 1) begin : g_cmp
      assign pk_before_s27[side] =
          pk_center_s27 > pk_mag_line[(VL_WINDOW_MAX+1+side)*VL_CORDIC_W+:VL_CORDIC_W];
      assign pk_after_s27[side] =
          pk_center_s27 >= pk_mag_line[(VL_WINDOW_MAX-1-side)*VL_CORDIC_W+:VL_CORDIC_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_before_s28 <= {VL_WINDOW_MAX{1'b0}};
      pk_after_s28  <= {VL_WINDOW_MAX{1'b0}};
      pk_above_s28  <= 1'b0;
    end else begin
      pk_before_s28 <= pk_before_s27;
      pk_after_s28  <= pk_after_s27;
      pk_above_s28  <= pk_center_s27 > pk_tc_s27;
    end
  end

  // ---------------------------------------------------------------------------
  // Qualification
  // ---------------------------------------------------------------------------
  wire [VL_WINDOW_MAX-1:0] pk_mask_s28;
  wire                     pk_active_s28;
  wire                     pk_peak_s28;

  reg                      pk_qual_s29;
  reg                      pk_bank_s29;

  assign pk_mask_s28   = pk_tag_s28 ? pk_ctx_mask[VL_WINDOW_MAX+:VL_WINDOW_MAX]
                                    : pk_ctx_mask[0+:VL_WINDOW_MAX];
  assign pk_active_s28 = pk_ctx_active[pk_tag_s28];
  assign pk_peak_s28 = (&(pk_before_s28 | ~pk_mask_s28)) & (&(pk_after_s28 | ~pk_mask_s28));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_qual_s29 <= 1'b0;
      pk_bank_s29 <= 1'b0;
    end else begin
      pk_qual_s29 <= pk_peak_s28 & pk_above_s28 & pk_active_s28;
      pk_bank_s29 <= pk_ctx_bank[pk_tag_s28];
    end
  end

  // ---------------------------------------------------------------------------
  // Qualified peak delay
  // ---------------------------------------------------------------------------
  reg  [PK_QUAL_LEN-1:0] pk_qual_line;
  reg  [PK_QUAL_LEN-1:0] pk_bank_line;

  wire                   pk_qual_s55;
  wire                   pk_bank_s55;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_qual_line <= {PK_QUAL_LEN{1'b0}};
      pk_bank_line <= {PK_QUAL_LEN{1'b0}};
    end else begin
      pk_qual_line <= {pk_qual_line[PK_QUAL_LEN-2:0], pk_qual_s29};
      pk_bank_line <= {pk_bank_line[PK_QUAL_LEN-2:0], pk_bank_s29};
    end
  end

  assign pk_qual_s55 = pk_qual_line[PK_QUAL_LEN-1];
  assign pk_bank_s55 = pk_bank_line[PK_QUAL_LEN-1];

  // ---------------------------------------------------------------------------
  // Threshold vector at the peak phase
  // ---------------------------------------------------------------------------
  wire [    PK_TR_W-1:0] pk_tr_s18;
  wire [VL_CORDIC_W-1:0] pk_rot_x_s35;
  wire [VL_CORDIC_W-1:0] pk_rot_y_s35;

  assign pk_tr_s18 = pk_tag_s18 ? pk_ctx_tr[PK_TR_W+:PK_TR_W] : pk_ctx_tr[0+:PK_TR_W];

  vl_cordic_rot u_cordic_rot (
      .clk            (clk),
      .cordic_in_x    ({{(VL_CORDIC_W - PK_TR_W) {1'b0}}, pk_tr_s18}),
      .cordic_in_angle(pk_phase_s18),
      .cordic_out_x   (pk_rot_x_s35),
      .cordic_out_y   (pk_rot_y_s35)
  );

  // ---------------------------------------------------------------------------
  // Sample delay to the excess
  // ---------------------------------------------------------------------------
  reg  [PK_X_LEN*PK_IQ_W-1:0] pk_x_line;

  wire [     VL_SAMPLE_W-1:0] pk_x_i_s36;
  wire [     VL_SAMPLE_W-1:0] pk_x_q_s36;

  always @(posedge clk) begin
    pk_x_line <= {pk_x_line[(PK_X_LEN-1)*PK_IQ_W-1:0], pk_x_q_s1, pk_x_i_s1};
  end

  assign pk_x_i_s36 = pk_x_line[(PK_X_LEN-1)*PK_IQ_W+:VL_SAMPLE_W];
  assign pk_x_q_s36 = pk_x_line[(PK_X_LEN-1)*PK_IQ_W+VL_SAMPLE_W+:VL_SAMPLE_W];

  // ---------------------------------------------------------------------------
  // Excess
  // ---------------------------------------------------------------------------
  wire [  PK_CORR_W-1:0] pk_round_x_s35;
  wire [  PK_CORR_W-1:0] pk_round_y_s35;
  wire [   PK_GUARD-1:0] pk_round_x_frac_unused;
  wire [   PK_GUARD-1:0] pk_round_y_frac_unused;
  wire [  PK_DIFF_W-1:0] pk_diff_i_s36;
  wire [  PK_DIFF_W-1:0] pk_diff_q_s36;

  reg  [  PK_CORR_W-1:0] pk_corr_i_s36;
  reg  [  PK_CORR_W-1:0] pk_corr_q_s36;
  reg  [VL_SAMPLE_W-1:0] pk_exc_i_s37;
  reg  [VL_SAMPLE_W-1:0] pk_exc_q_s37;

  // Round off the guard bits
  assign {pk_round_x_s35, pk_round_x_frac_unused} =
      {pk_rot_x_s35[VL_CORDIC_W-1], pk_rot_x_s35} + PK_ROUND_HALF;
  assign {pk_round_y_s35, pk_round_y_frac_unused} =
      {pk_rot_y_s35[VL_CORDIC_W-1], pk_rot_y_s35} + PK_ROUND_HALF;

  always @(posedge clk) begin
    pk_corr_i_s36 <= pk_round_x_s35;
    pk_corr_q_s36 <= pk_round_y_s35;
  end

  // Subtract and saturate
  assign pk_diff_i_s36 = {{(PK_DIFF_W - VL_SAMPLE_W) {pk_x_i_s36[VL_SAMPLE_W-1]}}, pk_x_i_s36} -
                         {pk_corr_i_s36[PK_CORR_W-1], pk_corr_i_s36};
  assign pk_diff_q_s36 = {{(PK_DIFF_W - VL_SAMPLE_W) {pk_x_q_s36[VL_SAMPLE_W-1]}}, pk_x_q_s36} -
                         {pk_corr_q_s36[PK_CORR_W-1], pk_corr_q_s36};

  always @(posedge clk) begin
    pk_exc_i_s37 <= pk_sat(pk_diff_i_s36);
    pk_exc_q_s37 <= pk_sat(pk_diff_q_s36);
  end

  // ---------------------------------------------------------------------------
  // Excess delay to the start
  // ---------------------------------------------------------------------------
  reg  [PK_EXC_LEN*PK_IQ_W-1:0] pk_exc_line;

  wire [       VL_SAMPLE_W-1:0] pk_exc_i_s55;
  wire [       VL_SAMPLE_W-1:0] pk_exc_q_s55;

  always @(posedge clk) begin
    pk_exc_line <= {pk_exc_line[(PK_EXC_LEN-1)*PK_IQ_W-1:0], pk_exc_q_s37, pk_exc_i_s37};
  end

  assign pk_exc_i_s55 = pk_exc_line[(PK_EXC_LEN-1)*PK_IQ_W+:VL_SAMPLE_W];
  assign pk_exc_q_s55 = pk_exc_line[(PK_EXC_LEN-1)*PK_IQ_W+VL_SAMPLE_W+:VL_SAMPLE_W];

  // ---------------------------------------------------------------------------
  // Generator allocation
  // ---------------------------------------------------------------------------
  wire    [VL_NUM_GEN-1:0] pk_busy;
  reg     [  VL_GEN_W-1:0] pk_free_gen;
  reg                      pk_free_any;
  wire                     pk_grant_s55;

  integer                  gen_idx;

  genvar gen;
  generate
    for (gen = 0; gen < VL_NUM_GEN; gen = gen + 1) begin : g_gen
      localparam [VL_GEN_W-1:0] PK_GEN_ID = gen;

      reg [PK_BUSY_W-1:0] pk_busy_cnt;

      // Loaded with 254 at the start. The generator is free again from the
      // slot 255 after its peak.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pk_busy_cnt <= {PK_BUSY_W{1'b0}};
        end else if (pk_grant_s55 && (pk_free_gen == PK_GEN_ID)) begin
          pk_busy_cnt <= PK_BUSY_CYC[PK_BUSY_W-1:0];
        end else if (pk_busy[gen]) begin
          pk_busy_cnt <= pk_busy_cnt - 1'b1;
        end
      end

      assign pk_busy[gen] = |pk_busy_cnt;
    end
  endgenerate

  // Lowest-numbered free generator
  always @(*) begin
    pk_free_any = 1'b0;
    pk_free_gen = {VL_GEN_W{1'b0}};
    for (gen_idx = VL_NUM_GEN - 1; gen_idx >= 0; gen_idx = gen_idx - 1) begin
      if (!pk_busy[gen_idx]) begin
        pk_free_any = 1'b1;
        pk_free_gen = gen_idx[VL_GEN_W-1:0];
      end
    end
  end

  assign pk_grant_s55 = pk_qual_s55 & pk_free_any;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_start     <= 1'b0;
      pk_gen       <= {VL_GEN_W{1'b0}};
      pk_bank      <= 1'b0;
      pk_exc_i     <= {VL_SAMPLE_W{1'b0}};
      pk_exc_q     <= {VL_SAMPLE_W{1'b0}};
      pk_qualified <= 1'b0;
      pk_unserved  <= 1'b0;
    end else begin
      pk_start     <= pk_grant_s55;
      pk_gen       <= pk_grant_s55 ? pk_free_gen : {VL_GEN_W{1'b0}};
      pk_bank      <= pk_grant_s55 & pk_bank_s55;
      pk_exc_i     <= pk_grant_s55 ? pk_exc_i_s55 : {VL_SAMPLE_W{1'b0}};
      pk_exc_q     <= pk_grant_s55 ? pk_exc_q_s55 : {VL_SAMPLE_W{1'b0}};
      pk_qualified <= pk_qual_s55;
      pk_unserved  <= pk_qual_s55 & ~pk_free_any;
    end
  end

endmodule
