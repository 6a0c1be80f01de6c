// ============================================================================
// vl_fsc_frame.v : fair-share frame records and the settings sampled at F'
// ============================================================================
module vl_fsc_frame (
    input wire clk,
    input wire rst_n,

    // settings, sampled at the frame start F' that ends a frame
    input wire [31:0] reg_fsc_cfg,
    input wire [31:0] reg_fsc_thr,
    input wire [31:0] reg_fsc_guard,

    // frame starts, contexts in force and activity that spoils a frame
    input wire        seq_frame_start,
    input wire        fsc_commit_seen,
    input wire        fsc_update_pend,
    input wire        fsc_cfr_en,
    input wire        fsc_ctx_tag,
    input wire [ 1:0] fsc_ctx_active,
    input wire [31:0] fsc_ctx_thresh,
    input wire [ 7:0] fsc_ctx_window,

    // measured frame: its record and the settings of its evaluation
    input  wire        meas_done,
    output reg  [ 1:0] fsc_meas_rec,
    output wire [15:0] fsc_eval_floor,
    output wire [31:0] fsc_eval_guard,

    // frame at its decision edge, with the settings of its decision
    output reg        fsc_dec_any,
    output reg [ 1:0] fsc_dec_rec,
    output reg        fsc_dec_fit,
    output reg [15:0] fsc_dec_thresh,
    output reg        fsc_dec_en,
    output reg [ 7:0] fsc_dec_wstep,
    output reg [31:0] fsc_dec_thr
);

  `include "vl_defs.vh"
  `include "vl_regmap.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer FSC_NUM_REC = 4;
  localparam integer FSC_REC_W = 2;
  localparam integer FSC_AGE_W = $clog2(VL_FSC_DECIDE) + 1;
  localparam integer FSC_CFG_W = 1 + VL_WINDOW_W + VL_THRESH_W;
  localparam integer FSC_FLOOR_W = 16;
  localparam integer FSC_DECIDE_AGE = VL_FSC_DECIDE + 1;

  localparam [FSC_AGE_W-1:0] FSC_AGE_DECIDE = FSC_DECIDE_AGE[FSC_AGE_W-1:0];

  // FSC_CFG bits 15:9 hold no field
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:VL_FSC_CFG_EN+1] fsc_cfg_spare = reg_fsc_cfg[15:VL_FSC_CFG_EN+1];
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Frame sequence
  // ---------------------------------------------------------------------------
  reg                       fsc_frame_started;
  reg  [     FSC_REC_W-1:0] fsc_frame_seq;
  wire [     FSC_REC_W-1:0] fsc_frame_next;
  wire [     FSC_REC_W-1:0] fsc_frame_prev;
  wire [     FSC_CFG_W-1:0] fsc_ctx_cfg;
  wire                      fsc_disturb;

  wire [   FSC_NUM_REC-1:0] fsc_rec_decide;
  wire [   FSC_NUM_REC-1:0] fsc_rec_fit;
  wire [   VL_THRESH_W-1:0] fsc_rec_thresh                                  [0:FSC_NUM_REC-1];

  // settings sampled at F', one set per record
  wire [ VL_FSC_STEP_W-1:0] fsc_set_wstep                                   [0:FSC_NUM_REC-1];
  wire [   FSC_NUM_REC-1:0] fsc_set_en;
  wire [   FSC_FLOOR_W-1:0] fsc_set_floor                                   [0:FSC_NUM_REC-1];
  wire [              31:0] fsc_set_thr                                     [0:FSC_NUM_REC-1];
  wire [              31:0] fsc_set_guard                                   [0:FSC_NUM_REC-1];

  // A frame is spoiled by commit or update activity in any cycle from the one
  // after its frame-start cycle through its decision cycle. A commit or update
  // applied at its own frame start therefore leaves the frame usable.
  assign fsc_frame_next = fsc_frame_seq + 1'b1;
  assign fsc_frame_prev = fsc_frame_seq - 1'b1;
  assign fsc_disturb = fsc_commit_seen || fsc_update_pend;

  // The context of a frame is read from the context registers in the cycle
  // after its frame start, which keeps the compare off the threshold adder.
  assign fsc_ctx_cfg = {
    fsc_cfr_en,
    fsc_ctx_window[VL_WINDOW_W*fsc_ctx_tag+:VL_WINDOW_W],
    fsc_ctx_thresh[VL_THRESH_W*fsc_ctx_tag+:VL_THRESH_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_frame_started <= 1'b0;
      fsc_frame_seq     <= {FSC_REC_W{1'b0}};
    end else begin
      fsc_frame_started <= seq_frame_start;
      if (seq_frame_start) begin
        fsc_frame_seq <= fsc_frame_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame records
  // ---------------------------------------------------------------------------
  // A record opens in the frame-start cycle of its frame F and ends in the
  // frame-start cycle of F', which ends with edge F'-1. The cycle after it
  // ends with edge F': there the record takes the context loaded at F' and
  // the settings, so a write whose register update is at edge F'-1 is seen
  // and one at edge F' or later is left to the next frame.
  genvar rec;
  generate
    for (rec = 0; rec < FSC_NUM_REC; rec = rec + 1) begin : g_rec
      reg                     fsc_rec_busy;
      reg                     fsc_rec_ended;
      reg                     fsc_rec_clean;
      reg                     fsc_rec_active;
      reg                     fsc_rec_same;
      reg [    FSC_CFG_W-1:0] fsc_rec_cfg;
      reg [    FSC_AGE_W-1:0] fsc_rec_age;
      reg [VL_FSC_STEP_W-1:0] fsc_rec_wstep;
      reg                     fsc_rec_en;
      reg [  FSC_FLOOR_W-1:0] fsc_rec_floor;
      reg [             31:0] fsc_rec_thr;
      reg [             31:0] fsc_rec_guard;

      localparam [FSC_REC_W-1:0] FSC_REC_ID = rec;

      wire fsc_rec_open = seq_frame_start && (fsc_frame_next == FSC_REC_ID);
      wire fsc_rec_load = fsc_frame_started && (fsc_frame_seq == FSC_REC_ID);
      wire fsc_rec_end = seq_frame_start && (fsc_frame_seq == FSC_REC_ID) && fsc_rec_busy && !fsc_rec_ended;
      wire fsc_rec_sample = fsc_frame_started && (fsc_frame_prev == FSC_REC_ID);
      wire fsc_rec_next = fsc_rec_sample && fsc_rec_ended;

      assign fsc_rec_decide[rec] = fsc_rec_busy && fsc_rec_ended && (fsc_rec_age == FSC_AGE_DECIDE);
      assign fsc_rec_thresh[rec] = fsc_rec_cfg[VL_THRESH_W-1:0];
      assign fsc_rec_fit[rec] = fsc_rec_clean && !fsc_disturb && fsc_rec_active && fsc_rec_same;

      assign fsc_set_wstep[rec] = fsc_rec_wstep;
      assign fsc_set_en[rec] = fsc_rec_en;
      assign fsc_set_floor[rec] = fsc_rec_floor;
      assign fsc_set_thr[rec] = fsc_rec_thr;
      assign fsc_set_guard[rec] = fsc_rec_guard;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fsc_rec_busy   <= 1'b0;
          fsc_rec_ended  <= 1'b0;
          fsc_rec_clean  <= 1'b0;
          fsc_rec_active <= 1'b0;
          fsc_rec_same   <= 1'b0;
          fsc_rec_cfg    <= {FSC_CFG_W{1'b0}};
          fsc_rec_age    <= {FSC_AGE_W{1'b0}};
        end else if (fsc_rec_open) begin
          fsc_rec_busy  <= 1'b1;
          fsc_rec_ended <= 1'b0;
          fsc_rec_clean <= 1'b1;
          fsc_rec_same  <= 1'b0;
          fsc_rec_age   <= {FSC_AGE_W{1'b0}};
        end else begin
          if (fsc_disturb) begin
            fsc_rec_clean <= 1'b0;
          end
          if (fsc_rec_load) begin
            fsc_rec_active <= fsc_ctx_active[fsc_ctx_tag];
            fsc_rec_cfg    <= fsc_ctx_cfg;
          end
          if (fsc_rec_next) begin
            fsc_rec_same <= (fsc_rec_cfg == fsc_ctx_cfg);
          end
          if (fsc_rec_end) begin
            fsc_rec_ended <= 1'b1;
            fsc_rec_age   <= {{FSC_AGE_W - 1{1'b0}}, 1'b1};
          end else if (fsc_rec_decide[rec]) begin
            fsc_rec_busy <= 1'b0;
          end else if (fsc_rec_ended) begin
            fsc_rec_age <= fsc_rec_age + 1'b1;
          end
        end
      end

      // The settings are held until the record's next F', four frame starts
      // on, which is after its decision and after its evaluation.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fsc_rec_wstep <= {VL_FSC_STEP_W{1'b0}};
          fsc_rec_en    <= 1'b0;
          fsc_rec_floor <= {FSC_FLOOR_W{1'b0}};
          fsc_rec_thr   <= 32'd0;
          fsc_rec_guard <= 32'd0;
        end else if (fsc_rec_sample) begin
          fsc_rec_wstep <= reg_fsc_cfg[VL_FSC_STEP_W-1:0];
          fsc_rec_en    <= reg_fsc_cfg[VL_FSC_CFG_EN];
          fsc_rec_floor <= reg_fsc_cfg[31:16];
          fsc_rec_thr   <= reg_fsc_thr;
          fsc_rec_guard <= reg_fsc_guard;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Measured frame
  // ---------------------------------------------------------------------------
  // The sums of frame F are final after F' and before the frame start after
  // it, so meas_done always belongs to the frame before the latest frame
  // start, whose settings were sampled at that frame start.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_meas_rec <= {FSC_REC_W{1'b0}};
    end else if (meas_done) begin
      fsc_meas_rec <= fsc_frame_prev;
    end
  end

  assign fsc_eval_floor = fsc_set_floor[fsc_meas_rec];
  assign fsc_eval_guard = fsc_set_guard[fsc_meas_rec];

  // ---------------------------------------------------------------------------
  // Decided frame
  // ---------------------------------------------------------------------------
  integer rec_index;

  always @* begin
    fsc_dec_rec = {FSC_REC_W{1'b0}};
    fsc_dec_any = 1'b0;
    fsc_dec_fit = 1'b0;
    fsc_dec_thresh = {VL_THRESH_W{1'b0}};
    fsc_dec_en = 1'b0;
    fsc_dec_wstep = {VL_FSC_STEP_W{1'b0}};
    fsc_dec_thr = 32'd0;
    for (rec_index = 0; rec_index < FSC_NUM_REC; rec_index = rec_index + 1) begin
      if (fsc_rec_decide[rec_index]) begin
        fsc_dec_rec = rec_index[FSC_REC_W-1:0];
        fsc_dec_any = 1'b1;
        fsc_dec_fit = fsc_rec_fit[rec_index];
        fsc_dec_thresh = fsc_rec_thresh[rec_index];
        fsc_dec_en = fsc_set_en[rec_index];
        fsc_dec_wstep = fsc_set_wstep[rec_index];
        fsc_dec_thr = fsc_set_thr[rec_index];
      end
    end
  end

endmodule
