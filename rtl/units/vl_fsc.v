// ============================================================================
// vl_fsc.v : fair-share controller, contexts and pulse synthesis
// ============================================================================
module vl_fsc #(
    parameter integer NUM_CARRIERS = 8
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire                       reg_cfr_en,
    input wire [               15:0] reg_threshold,
    input wire [                3:0] reg_window,
    input wire [NUM_CARRIERS*32-1:0] reg_sh_freq,
    input wire [ NUM_CARRIERS*2-1:0] reg_sh_class,
    input wire [NUM_CARRIERS*16-1:0] reg_sh_budget,
    input wire [   NUM_CARRIERS-1:0] reg_sh_enable,

    // sequencing
    input  wire seq_frame_start,
    input  wire seq_synth_req,
    input  wire seq_commit_apply,
    input  wire seq_cfr_hold,
    output reg  fsc_synth_done,
    output reg  fsc_synth_busy,

    // contexts, index = tag
    output reg        fsc_ctx_tag,
    output reg [ 1:0] fsc_ctx_active,
    output reg [ 1:0] fsc_ctx_bank,
    output reg [31:0] fsc_ctx_thresh,
    output reg [ 7:0] fsc_ctx_window,

    // pulse store write, both passes
    output reg         fsc_pulse_wr_en,
    output reg         fsc_pulse_wr_bank,
    output reg  [ 6:0] fsc_pulse_wr_addr,
    output reg  [31:0] fsc_pulse_wr_data,
    input  wire [ 1:0] cpg1_bank_busy,
    input  wire [ 1:0] cpg2_bank_busy,

    // readback
    output reg [NUM_CARRIERS*16-1:0] fsc_weight,
    output reg                       fsc_bank_sel,
    output reg                       fsc_bank_valid
);

  `include "vl_defs.vh"
  `include "vl_regmap.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer FSC_CAR_W = $clog2(VL_MAX_CARRIERS);
  localparam integer FSC_BSUM_W = VL_BUDGET_W + FSC_CAR_W;
  localparam integer FSC_TRIAL_W = FSC_BSUM_W + 1;
  localparam integer FSC_FRAC = 14;
  localparam integer FSC_QUOT_W = FSC_FRAC + 1;
  localparam integer FSC_STEP_W = $clog2(FSC_QUOT_W);
  localparam integer FSC_DRAIN_W = $clog2(VL_DRAIN_CYC) + 1;

  localparam integer FSC_CARRIERS_M1 = NUM_CARRIERS - 1;
  localparam integer FSC_TAPS_M1 = VL_PULSE_HALF - 1;

  localparam [FSC_CAR_W-1:0] FSC_LAST_CAR = FSC_CARRIERS_M1[FSC_CAR_W-1:0];
  localparam [FSC_STEP_W-1:0] FSC_LAST_STEP = FSC_FRAC[FSC_STEP_W-1:0];
  localparam [FSC_DRAIN_W-1:0] FSC_DRAINED = VL_DRAIN_CYC[FSC_DRAIN_W-1:0];
  localparam [VL_PULSE_AW-1:0] FSC_LAST_TAP = FSC_TAPS_M1[VL_PULSE_AW-1:0];

  localparam [2:0] FSC_IDLE = 3'd0;
  localparam [2:0] FSC_SUM = 3'd1;
  localparam [2:0] FSC_DIVIDE = 3'd2;
  localparam [2:0] FSC_DRAIN = 3'd3;
  localparam [2:0] FSC_WRITE = 3'd4;
  localparam [2:0] FSC_FINISH = 3'd5;

  // ---------------------------------------------------------------------------
  // Bank in force and drain
  // ---------------------------------------------------------------------------
  reg                                 fsc_new_valid;
  reg  [NUM_CARRIERS*VL_WEIGHT_W-1:0] fsc_new_weight;
  reg  [             FSC_DRAIN_W-1:0] fsc_drain_cnt;

  wire                                fsc_apply;
  wire                                fsc_idle_bank;
  wire                                fsc_drained;

  assign fsc_apply = seq_frame_start && seq_commit_apply;
  assign fsc_idle_bank = !fsc_bank_sel;
  assign fsc_drained   = (fsc_drain_cnt == FSC_DRAINED)
                      && !cpg1_bank_busy[fsc_idle_bank]
                      && !cpg2_bank_busy[fsc_idle_bank];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_bank_sel   <= 1'b0;
      fsc_bank_valid <= 1'b0;
      fsc_weight     <= {NUM_CARRIERS * VL_WEIGHT_W{1'b0}};
    end else if (fsc_apply) begin
      fsc_bank_sel   <= fsc_idle_bank;
      fsc_bank_valid <= fsc_new_valid;
      fsc_weight     <= fsc_new_weight;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_drain_cnt <= FSC_DRAINED;
    end else if (fsc_apply) begin
      fsc_drain_cnt <= {FSC_DRAIN_W{1'b0}};
    end else if (fsc_drain_cnt != FSC_DRAINED) begin
      fsc_drain_cnt <= fsc_drain_cnt + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // CFR contexts
  // ---------------------------------------------------------------------------
  reg                    fsc_cfr_en;

  wire                   fsc_load;
  wire                   fsc_load_en;
  wire                   fsc_load_bank;
  wire                   fsc_load_valid;
  wire [VL_THRESH_W-1:0] fsc_load_thresh;
  wire [VL_WINDOW_W-1:0] fsc_load_window;

  // A hold keeps the values in force, but a commit applied at the same frame
  // start still moves the bank, so the contexts never name the bank that the
  // next synthesis will overwrite.
  assign fsc_load = !fsc_ctx_tag;
  assign fsc_load_bank = fsc_apply ? fsc_idle_bank : fsc_bank_sel;
  assign fsc_load_valid = fsc_apply ? fsc_new_valid : fsc_bank_valid;
  assign fsc_load_en = seq_cfr_hold ? fsc_cfr_en : reg_cfr_en;
  assign fsc_load_thresh = seq_cfr_hold ? fsc_ctx_thresh[VL_THRESH_W*fsc_ctx_tag+:VL_THRESH_W]
                                        : reg_threshold;
  assign fsc_load_window = seq_cfr_hold ? fsc_ctx_window[VL_WINDOW_W*fsc_ctx_tag+:VL_WINDOW_W]
                                        : reg_window;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ctx_tag    <= 1'b0;
      fsc_ctx_active <= 2'b00;
      fsc_ctx_bank   <= 2'b00;
      fsc_ctx_thresh <= {2{VL_THRESH_RESET}};
      fsc_ctx_window <= {2{VL_WINDOW_RESET}};
      fsc_cfr_en     <= VL_CTRL_RESET[VL_CTRL_CFR_EN];
    end else if (seq_frame_start) begin
      fsc_ctx_tag                                       <= fsc_load;
      fsc_ctx_active[fsc_load]                          <= fsc_load_en && fsc_load_valid;
      fsc_ctx_bank[fsc_load]                            <= fsc_load_bank;
      fsc_ctx_thresh[VL_THRESH_W*fsc_load+:VL_THRESH_W] <= fsc_load_thresh;
      fsc_ctx_window[VL_WINDOW_W*fsc_load+:VL_WINDOW_W] <= fsc_load_window;
      fsc_cfr_en                                        <= fsc_load_en;
    end
  end

  // ---------------------------------------------------------------------------
  // Carrier selects
  // ---------------------------------------------------------------------------
  wire [VL_BUDGET_W-1:0] fsc_budget_car[0:VL_MAX_CARRIERS-1];

  genvar car;
  generate
    for (car = 0; car < VL_MAX_CARRIERS; car = car + 1) begin : g_car
      if (car < NUM_CARRIERS) begin : g_used
        assign fsc_budget_car[car] = reg_sh_enable[car] ? reg_sh_budget[VL_BUDGET_W*car+:VL_BUDGET_W]
                                                        : {VL_BUDGET_W{1'b0}};
      end else begin : g_unused
        assign fsc_budget_car[car] = {VL_BUDGET_W{1'b0}};
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Weights by shift-subtract division
  // ---------------------------------------------------------------------------
  reg  [            2:0] fsc_state;
  reg  [  FSC_CAR_W-1:0] fsc_car;
  reg  [ FSC_STEP_W-1:0] fsc_step;
  reg  [ FSC_BSUM_W-1:0] fsc_budget_sum;
  reg  [ FSC_BSUM_W-1:0] fsc_rem;
  reg  [ FSC_QUOT_W-2:0] fsc_quot;
  reg                    fsc_syn_start;

  wire [VL_BUDGET_W-1:0] fsc_budget;
  wire [FSC_TRIAL_W-1:0] fsc_trial;
  wire [  FSC_TRIAL_W:0] fsc_diff;
  wire                   fsc_fits;
  wire [VL_WEIGHT_W-1:0] fsc_quotient;
  wire                   fsc_last_car;

  wire                   fsc_tap_valid;
  wire [VL_PULSE_AW-1:0] fsc_tap_addr;
  wire [ VL_PULSE_W-1:0] fsc_tap_i;
  wire [ VL_PULSE_W-1:0] fsc_tap_q;

  // The first step compares the budget itself, because the quotient can reach
  // 2^14 when one carrier holds the whole budget sum.
  assign fsc_budget = fsc_budget_car[fsc_car];
  assign fsc_trial    = (fsc_step == {FSC_STEP_W{1'b0}}) ? {{FSC_TRIAL_W - VL_BUDGET_W{1'b0}}, fsc_budget}
                                                         : {fsc_rem, 1'b0};
  assign fsc_diff = {1'b0, fsc_trial} - {2'b00, fsc_budget_sum};
  assign fsc_fits = !fsc_diff[FSC_TRIAL_W];
  assign fsc_quotient = (fsc_budget_sum == {FSC_BSUM_W{1'b0}}) ? {VL_WEIGHT_W{1'b0}}
                                                               : {{VL_WEIGHT_W - FSC_QUOT_W{1'b0}}, fsc_quot, fsc_fits};
  assign fsc_last_car = (fsc_car == FSC_LAST_CAR);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_state      <= FSC_IDLE;
      fsc_car        <= {FSC_CAR_W{1'b0}};
      fsc_step       <= {FSC_STEP_W{1'b0}};
      fsc_budget_sum <= {FSC_BSUM_W{1'b0}};
      fsc_rem        <= {FSC_BSUM_W{1'b0}};
      fsc_quot       <= {FSC_QUOT_W - 1{1'b0}};
      fsc_new_valid  <= 1'b0;
      fsc_new_weight <= {NUM_CARRIERS * VL_WEIGHT_W{1'b0}};
      fsc_syn_start  <= 1'b0;
      fsc_synth_busy <= 1'b0;
      fsc_synth_done <= 1'b0;
    end else begin
      fsc_syn_start  <= 1'b0;
      fsc_synth_done <= 1'b0;

      case (fsc_state)
        FSC_IDLE: begin
          if (seq_synth_req) begin
            fsc_state      <= FSC_SUM;
            fsc_car        <= {FSC_CAR_W{1'b0}};
            fsc_budget_sum <= {FSC_BSUM_W{1'b0}};
            fsc_new_valid  <= |reg_sh_enable;
            fsc_synth_busy <= 1'b1;
          end
        end

        FSC_SUM: begin
          fsc_budget_sum <= fsc_budget_sum + {{FSC_CAR_W{1'b0}}, fsc_budget};
          if (fsc_last_car) begin
            fsc_state <= FSC_DIVIDE;
            fsc_car   <= {FSC_CAR_W{1'b0}};
            fsc_step  <= {FSC_STEP_W{1'b0}};
          end else begin
            fsc_car <= fsc_car + 1'b1;
          end
        end

        FSC_DIVIDE: begin
          fsc_rem  <= fsc_fits ? fsc_diff[FSC_BSUM_W-1:0] : fsc_trial[FSC_BSUM_W-1:0];
          fsc_quot <= {fsc_quot[FSC_QUOT_W-3:0], fsc_fits};
          if (fsc_step == FSC_LAST_STEP) begin
            fsc_new_weight[VL_WEIGHT_W*fsc_car+:VL_WEIGHT_W] <= fsc_quotient;
            fsc_step                                         <= {FSC_STEP_W{1'b0}};
            if (fsc_last_car) begin
              fsc_state <= FSC_DRAIN;
            end else begin
              fsc_car <= fsc_car + 1'b1;
            end
          end else begin
            fsc_step <= fsc_step + 1'b1;
          end
        end

        FSC_DRAIN: begin
          if (fsc_drained) begin
            fsc_state     <= FSC_WRITE;
            fsc_syn_start <= 1'b1;
          end
        end

        FSC_WRITE: begin
          if (fsc_tap_valid && (fsc_tap_addr == FSC_LAST_TAP)) begin
            fsc_state <= FSC_FINISH;
          end
        end

        FSC_FINISH: begin
          fsc_state      <= FSC_IDLE;
          fsc_synth_busy <= 1'b0;
          fsc_synth_done <= 1'b1;
        end

        default: begin
          fsc_state <= FSC_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Composite pulse
  // ---------------------------------------------------------------------------
  vl_fsc_synth #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_synth (
      .clk          (clk),
      .rst_n        (rst_n),
      .fsc_freq     (reg_sh_freq),
      .fsc_class    (reg_sh_class),
      .fsc_weight   (fsc_new_weight),
      .fsc_syn_start(fsc_syn_start),
      .fsc_tap_valid(fsc_tap_valid),
      .fsc_tap_addr (fsc_tap_addr),
      .fsc_tap_i    (fsc_tap_i),
      .fsc_tap_q    (fsc_tap_q)
  );

  // ---------------------------------------------------------------------------
  // Pulse store write
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_pulse_wr_en   <= 1'b0;
      fsc_pulse_wr_bank <= 1'b0;
      fsc_pulse_wr_addr <= {VL_PULSE_AW{1'b0}};
      fsc_pulse_wr_data <= {2 * VL_PULSE_W{1'b0}};
    end else begin
      fsc_pulse_wr_en <= fsc_tap_valid;
      if (fsc_tap_valid) begin
        fsc_pulse_wr_bank <= fsc_idle_bank;
        fsc_pulse_wr_addr <= fsc_tap_addr;
        fsc_pulse_wr_data <= {fsc_tap_q, fsc_tap_i};
      end
    end
  end

endmodule
