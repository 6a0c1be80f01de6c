// ============================================================================
// vl_seq.v : frames, commit, bank ownership, status and counters
// ============================================================================
module vl_seq (
    input wire clk,
    input wire rst_n,

    // configuration and commands
    input wire [ 4:0] reg_frame_log2,
    input wire        reg_adapt_en,
    input wire        reg_cmd_commit,
    input wire        reg_cmd_swap,
    input wire [13:0] reg_status_clr,
    input wire [13:0] reg_cnt_clr,
    input wire [13:0] reg_irq_en,
    input wire        reg_coef_wr_en,
    input wire        reg_coef_wr_bank,

    // events
    input wire top_underflow,
    input wire pk1_unserved,
    input wire pk2_unserved,
    input wire act_lim_clip,
    input wire fsc_synth_done,

    // frames and commit
    output reg seq_frame_start,
    output reg seq_synth_req,
    output reg seq_commit_apply,
    output reg seq_commit_pending,
    output reg seq_cfr_hold,

    // coefficient banks
    output reg        seq_coef_bank,
    output reg        seq_coef_committed,
    output reg        seq_trial,
    output reg  [1:0] seq_host_loaded,
    output wire       seq_swap_ok,
    output wire [1:0] seq_coef_wr_ok,
    output reg  [3:0] seq_engine_state,

    // status, counters, interrupt
    output reg  [     13:0] seq_status,
    output wire [14*32-1:0] seq_cnt,
    output reg              seq_irq
);

  `include "vl_defs.vh"
  `include "vl_regmap.vh"

  localparam integer SEQ_NUM_BANKS = 2;
  localparam integer SEQ_ENGINE_W = 4;
  localparam [SEQ_ENGINE_W-1:0] SEQ_ENGINE_IDLE = 4'd0;
  localparam integer SEQ_COUNT_W = VL_CNT_W - 1;
  localparam integer SEQ_OVF_BIT = VL_CNT_W - 1;
  localparam [SEQ_COUNT_W-1:0] SEQ_COUNT_ONE = {{(SEQ_COUNT_W - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Frame counter
  // ==========================================================================
  reg                       seq_run;
  reg  [VL_FRAME_CNT_W-1:0] seq_frame_cnt;
  reg                       seq_synth_ready;

  wire [VL_FRAME_CNT_W-1:0] seq_frame_mask = ~({VL_FRAME_CNT_W{1'b1}} << reg_frame_log2);

  // The count holds at zero through the first edge out of reset, where the
  // input ready rises, so that it reads k in the cycle that ends with edge k.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_run       <= 1'b0;
      seq_frame_cnt <= {VL_FRAME_CNT_W{1'b0}};
    end else begin
      seq_run <= 1'b1;
      if (seq_run) seq_frame_cnt <= seq_frame_cnt + 1'b1;
    end
  end

  always @* begin
    seq_frame_start  = seq_run && ((seq_frame_cnt & seq_frame_mask) == seq_frame_mask);
    seq_commit_apply = seq_frame_start && seq_synth_ready;
  end

  // ==========================================================================
  // Carrier commit
  // ==========================================================================
  // The pulse counts as ready one edge after fsc_synth_done, so a synthesis
  // that ends in a frame-start cycle is applied at the following frame start.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_commit_pending <= 1'b0;
      seq_synth_req      <= 1'b0;
      seq_synth_ready    <= 1'b0;
      seq_cfr_hold       <= 1'b0;
    end else begin
      seq_synth_req <= reg_cmd_commit;
      seq_cfr_hold  <= 1'b0;
      if (seq_commit_apply) begin
        seq_commit_pending <= 1'b0;
        seq_synth_ready    <= 1'b0;
      end else begin
        if (reg_cmd_commit) seq_commit_pending <= 1'b1;
        if (fsc_synth_done && seq_commit_pending) seq_synth_ready <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Coefficient banks
  // ==========================================================================
  wire seq_engine_idle = (seq_engine_state == SEQ_ENGINE_IDLE);

  // A trial always sits in the active bank, so the two tags cover it.
  genvar bank;
  generate
    for (bank = 0; bank < SEQ_NUM_BANKS; bank = bank + 1) begin : g_bank
      assign seq_coef_wr_ok[bank] = ~reg_adapt_en & seq_engine_idle &
          (seq_coef_bank != bank) & (seq_coef_committed != bank);
    end
  endgenerate

  assign seq_swap_ok = ~reg_adapt_en & seq_engine_idle & seq_host_loaded[~seq_coef_bank];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_coef_bank      <= 1'b0;
      seq_coef_committed <= 1'b0;
      seq_trial          <= 1'b0;
      seq_host_loaded    <= {SEQ_NUM_BANKS{1'b0}};
      seq_engine_state   <= SEQ_ENGINE_IDLE;
    end else begin
      // constant until an adaptation engine drives them
      seq_trial        <= 1'b0;
      seq_engine_state <= SEQ_ENGINE_IDLE;
      if (reg_cmd_swap) begin
        seq_coef_bank      <= ~seq_coef_bank;
        seq_coef_committed <= ~seq_coef_bank;
      end
      if (reg_coef_wr_en) seq_host_loaded[reg_coef_wr_bank] <= 1'b1;
    end
  end

  // ==========================================================================
  // Event counters
  // ==========================================================================
  reg  [VL_NUM_CNT-1:0] seq_cnt_inc;
  wire [VL_NUM_CNT-1:0] seq_cnt_saturated;

  always @* begin
    seq_cnt_inc                   = {VL_NUM_CNT{1'b0}};
    seq_cnt_inc[VL_CNT_UNDERFLOW] = top_underflow;
    seq_cnt_inc[VL_CNT_UNSERVED1] = pk1_unserved;
    seq_cnt_inc[VL_CNT_UNSERVED2] = pk2_unserved;
    seq_cnt_inc[VL_CNT_LIM_CLIP]  = act_lim_clip;
  end

  genvar counter;
  generate
    for (counter = 0; counter < VL_NUM_CNT; counter = counter + 1) begin : g_cnt
      reg  [SEQ_COUNT_W-1:0] seq_count;
      reg                    seq_overflow;
      wire                   seq_at_max = &seq_count;

      // A clear that meets an increment keeps the increment.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seq_count    <= {SEQ_COUNT_W{1'b0}};
          seq_overflow <= 1'b0;
        end else if (reg_cnt_clr[counter]) begin
          seq_count    <= seq_cnt_inc[counter] ? SEQ_COUNT_ONE : {SEQ_COUNT_W{1'b0}};
          seq_overflow <= 1'b0;
        end else if (seq_cnt_inc[counter]) begin
          if (seq_at_max) seq_overflow <= 1'b1;
          else seq_count <= seq_count + SEQ_COUNT_ONE;
        end
      end

      assign seq_cnt_saturated[counter] = seq_cnt_inc[counter] & seq_at_max & ~reg_cnt_clr[counter];
      assign seq_cnt[counter*VL_CNT_W+:SEQ_COUNT_W] = seq_count;
      assign seq_cnt[counter*VL_CNT_W+SEQ_OVF_BIT] = seq_overflow;
    end
  endgenerate

  // ==========================================================================
  // Status and interrupt
  // ==========================================================================
  reg  [VL_NUM_STATUS-1:0] seq_status_set;
  wire [VL_NUM_STATUS-1:0] seq_status_next = (seq_status & ~reg_status_clr) | seq_status_set;

  always @* begin
    seq_status_set                    = {VL_NUM_STATUS{1'b0}};
    seq_status_set[VL_ST_UNDERFLOW]   = top_underflow;
    seq_status_set[VL_ST_UNSERVED]    = pk1_unserved | pk2_unserved;
    seq_status_set[VL_ST_LIM_CLIP]    = act_lim_clip;
    seq_status_set[VL_ST_COMMIT_DONE] = seq_commit_apply;
    seq_status_set[VL_ST_CNT_OVF]     = |seq_cnt_saturated;
    seq_status_set[VL_ST_SWAP_DONE]   = reg_cmd_swap;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_status <= {VL_NUM_STATUS{1'b0}};
      seq_irq    <= 1'b0;
    end else begin
      seq_status <= seq_status_next;
      seq_irq    <= |(seq_status_next & reg_irq_en);
    end
  end
endmodule
