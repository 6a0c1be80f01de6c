// ============================================================================
// vl_fsc_ctl.v : frame-rate share and budget evaluation, binary32
// ============================================================================
module vl_fsc_ctl #(
    parameter integer NUM_CARRIERS = 8
) (
    input wire clk,
    input wire rst_n,

    // frame sums
    input wire                       meas_done,
    input wire [NUM_CARRIERS*48-1:0] meas_acc_x,
    input wire [NUM_CARRIERS*48-1:0] meas_acc_r,
    input wire [   NUM_CARRIERS-1:0] meas_enable,
    input wire [ NUM_CARRIERS*2-1:0] meas_class,
    input wire [                4:0] meas_log2,

    // budgets in force, SIGNAL_FLOOR and FSC_GUARD as sampled at F'
    input wire [NUM_CARRIERS*16-1:0] reg_act_budget,
    input wire [               15:0] reg_signal_floor,
    input wire [               31:0] reg_fsc_guard,

    // four-frame window sums
    input wire [NUM_CARRIERS*48-1:0] win_acc_x,
    input wire [NUM_CARRIERS*48-1:0] win_acc_r,

    // evaluation
    output reg                       ctl_done,
    output reg [   NUM_CARRIERS-1:0] ctl_live,
    output reg [   NUM_CARRIERS-1:0] ctl_silent,
    output reg [   NUM_CARRIERS-1:0] ctl_over_share,
    output reg                       ctl_over_budget,
    output reg                       ctl_margin,
    output reg [NUM_CARRIERS*32-1:0] ctl_share
);

  `include "vl_defs.vh"
  `include "vl_fsc_ctl_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam integer CTL_CNT_W = CTL_IDX_W + 1;

  localparam [CTL_CNT_W-1:0] CTL_CARRIERS = NUM_CARRIERS[CTL_CNT_W-1:0];
  localparam [CTL_CNT_W-1:0] CTL_CNT_ZERO = {CTL_CNT_W{1'b0}};
  localparam [CTL_CNT_W-1:0] CTL_CNT_ONE = 1;
  localparam [CTL_IDX_W-1:0] CTL_IDX_ZERO = {CTL_IDX_W{1'b0}};

  // ---------------------------------------------------------------------------
  // Sequencer state
  // ---------------------------------------------------------------------------
  reg  [  CTL_ST_W-1:0] ctl_state;
  reg  [ CTL_CNT_W-1:0] ctl_carrier;
  reg  [CTL_PART_W-1:0] ctl_part;
  reg  [CTL_PART_W-1:0] ctl_last_part;
  wire                  ctl_busy;
  wire                  ctl_stall;
  wire                  ctl_issued;
  wire [ CTL_IDX_W-1:0] ctl_pick;
  wire                  ctl_first;

  assign ctl_issued = (ctl_carrier == CTL_CARRIERS);
  assign ctl_pick   = ctl_issued ? CTL_IDX_ZERO : ctl_carrier[CTL_IDX_W-1:0];
  assign ctl_first  = (ctl_carrier == CTL_CNT_ZERO);

  always @(*) begin
    case (ctl_state)
      ST_CONVERT:  ctl_last_part = CTL_PART_THREE;
      ST_WINDOW:   ctl_last_part = CTL_PART_ONE;
      ST_FRACTION: ctl_last_part = CTL_PART_ONE;
      ST_SCALE:    ctl_last_part = CTL_PART_THREE;
      ST_ALLOW:    ctl_last_part = CTL_PART_ONE;
      ST_LEVEL:    ctl_last_part = CTL_PART_THREE;
      ST_SUM:      ctl_last_part = CTL_PART_ONE;
      ST_INVERT:   ctl_last_part = CTL_PART_ONE;
      ST_PRODUCT:  ctl_last_part = CTL_PART_THREE;
      default:     ctl_last_part = CTL_PART_ZERO;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Working values per carrier
  // ---------------------------------------------------------------------------
  // ctl_aux holds b, then R, then 1/N, then S/N
  reg  [    CTL_FP_W-1:0] ctl_sig                                          [0:NUM_CARRIERS-1];
  reg  [    CTL_FP_W-1:0] ctl_noise                                        [0:NUM_CARRIERS-1];
  reg  [    CTL_FP_W-1:0] ctl_allow                                        [0:NUM_CARRIERS-1];
  reg  [    CTL_FP_W-1:0] ctl_aux                                          [0:NUM_CARRIERS-1];
  reg  [    CTL_FP_W-1:0] ctl_noise_win                                    [0:NUM_CARRIERS-1];
  reg  [    CTL_FP_W-1:0] ctl_allow_win                                    [0:NUM_CARRIERS-1];
  reg  [   CTL_MAG_W-1:0] ctl_lower                                        [0:NUM_CARRIERS-1];
  reg  [   CTL_MAG_W-1:0] ctl_raise_frame                                  [0:NUM_CARRIERS-1];
  reg  [   CTL_MAG_W-1:0] ctl_lower_frame                                  [0:NUM_CARRIERS-1];
  reg  [  CTL_HALF_W-1:0] ctl_share_part                                   [0:NUM_CARRIERS-1];
  reg  [  CTL_HALF_W-1:0] ctl_evm_part                                     [0:NUM_CARRIERS-1];

  reg  [   CTL_MAG_W-1:0] ctl_floor;
  reg  [    CTL_FP_W-1:0] ctl_raise_frac;
  reg  [    CTL_FP_W-1:0] ctl_lower_frac;
  reg  [    CTL_FP_W-1:0] ctl_sum_allow;
  reg  [    CTL_FP_W-1:0] ctl_sum_noise;
  reg  [    CTL_FP_W-1:0] ctl_sum_recip;
  reg  [   CTL_MAG_W-1:0] ctl_left;

  reg  [NUM_CARRIERS-1:0] ctl_live_next;
  reg  [NUM_CARRIERS-1:0] ctl_silent_next;
  reg  [NUM_CARRIERS-1:0] ctl_quiet;
  reg  [NUM_CARRIERS-1:0] ctl_over_share_next;
  reg                     ctl_over_budget_next;
  reg                     ctl_margin_next;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  wire [    CTL_FP_W-1:0] ctl_sig_pick = ctl_sig[ctl_pick];
  wire [    CTL_FP_W-1:0] ctl_noise_pick = ctl_noise[ctl_pick];
  wire [    CTL_FP_W-1:0] ctl_allow_pick = ctl_allow[ctl_pick];
  wire [    CTL_FP_W-1:0] ctl_aux_pick = ctl_aux[ctl_pick];
  wire [   CTL_MAG_W-1:0] ctl_lower_pick = ctl_lower[ctl_pick];
  wire [   CTL_MAG_W-1:0] ctl_raise_frame_pick = ctl_raise_frame[ctl_pick];
  wire [   CTL_MAG_W-1:0] ctl_lower_frame_pick = ctl_lower_frame[ctl_pick];
  wire [    CTL_FP_W-1:0] ctl_noise_win_pick = ctl_noise_win[ctl_pick];
  wire [    CTL_FP_W-1:0] ctl_allow_win_pick = ctl_allow_win[ctl_pick];
  wire                    ctl_working;

  assign ctl_working = !ctl_issued & !ctl_stall;

  wire                 cvt_issue;
  wire [CTL_ACC_W-1:0] cvt_int;
  wire [ CVT_OP_W-1:0] cvt_op;
  wire [CTL_EXP_W-1:0] cvt_scale;
  wire                 mul_issue;
  wire [ MUL_OP_W-1:0] mul_op;
  wire [ CTL_FP_W-1:0] mul_a;
  wire [ CTL_FP_W-1:0] mul_b;
  wire                 add_issue;
  wire                 add_op;
  wire [ CTL_FP_W-1:0] add_a;
  wire [ CTL_FP_W-1:0] add_b;
  wire                 recip_issue;
  wire                 recip_op;
  wire [ CTL_FP_W-1:0] recip_a;
  wire                 rsqrt_issue;
  wire                 judge_issue;

  vl_fsc_ctl_issue #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .INDEX_W     (CTL_IDX_W)
  ) u_issue (
      .meas_acc_x        (meas_acc_x),
      .meas_acc_r        (meas_acc_r),
      .meas_class        (meas_class),
      .meas_log2         (meas_log2),
      .reg_act_budget    (reg_act_budget),
      .reg_signal_floor  (reg_signal_floor),
      .reg_fsc_guard     (reg_fsc_guard),
      .win_acc_x         (win_acc_x),
      .win_acc_r         (win_acc_r),
      .ctl_state         (ctl_state),
      .ctl_part          (ctl_part),
      .ctl_pick          (ctl_pick),
      .ctl_working       (ctl_working),
      .ctl_first         (ctl_first),
      .ctl_live_pick     (ctl_live_next[ctl_pick]),
      .ctl_sig_pick      (ctl_sig_pick),
      .ctl_noise_pick    (ctl_noise_pick),
      .ctl_allow_pick    (ctl_allow_pick),
      .ctl_aux_pick      (ctl_aux_pick),
      .ctl_noise_win_pick(ctl_noise_win_pick),
      .ctl_allow_win_pick(ctl_allow_win_pick),
      .ctl_raise_frac    (ctl_raise_frac),
      .ctl_lower_frac    (ctl_lower_frac),
      .ctl_sum_allow     (ctl_sum_allow),
      .ctl_sum_noise     (ctl_sum_noise),
      .ctl_sum_recip     (ctl_sum_recip),
      .cvt_issue         (cvt_issue),
      .cvt_int           (cvt_int),
      .cvt_op            (cvt_op),
      .cvt_scale         (cvt_scale),
      .mul_issue         (mul_issue),
      .mul_op            (mul_op),
      .mul_a             (mul_a),
      .mul_b             (mul_b),
      .add_issue         (add_issue),
      .add_op            (add_op),
      .add_a             (add_a),
      .add_b             (add_b),
      .recip_issue       (recip_issue),
      .recip_op          (recip_op),
      .recip_a           (recip_a),
      .rsqrt_issue       (rsqrt_issue),
      .judge_issue       (judge_issue)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  // A new meas_done restarts the evaluation and drops every result in flight,
  // because the measurement has already replaced the sums being read.
  // Each phase waits for the pipelines to drain, so no operand is read before
  // the phase that writes it has finished.
  reg [CTL_ST_W-1:0] ctl_state_next;

  always @(*) begin
    case (ctl_state)
      ST_CONVERT:  ctl_state_next = ST_WINDOW;
      ST_WINDOW:   ctl_state_next = ST_FRACTION;
      ST_FRACTION: ctl_state_next = ST_SCALE;
      ST_SCALE:    ctl_state_next = ST_ALLOW;
      ST_ALLOW:    ctl_state_next = ST_LEVEL;
      ST_LEVEL:    ctl_state_next = ST_JUDGE;
      ST_JUDGE:    ctl_state_next = (|ctl_live_next) ? ST_SUM : ST_FINISH;
      ST_SUM:      ctl_state_next = ST_INVERT;
      ST_INVERT:   ctl_state_next = ST_PRODUCT;
      ST_PRODUCT:  ctl_state_next = ST_ROOT;
      default:     ctl_state_next = ST_FINISH;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_state   <= ST_IDLE;
      ctl_carrier <= CTL_CNT_ZERO;
      ctl_part    <= CTL_PART_ZERO;
      ctl_done    <= 1'b0;
    end else begin
      ctl_done <= 1'b0;
      if (meas_done) begin
        ctl_state   <= ST_CONVERT;
        ctl_carrier <= CTL_CNT_ZERO;
        ctl_part    <= CTL_PART_ZERO;
      end else if (ctl_state == ST_FINISH) begin
        if (!ctl_busy) begin
          ctl_state <= ST_IDLE;
          ctl_done  <= 1'b1;
        end
      end else if (ctl_state != ST_IDLE) begin
        if (ctl_working) begin
          if (ctl_part == ctl_last_part) begin
            ctl_part    <= CTL_PART_ZERO;
            ctl_carrier <= ctl_carrier + CTL_CNT_ONE;
          end else begin
            ctl_part <= ctl_part + CTL_PART_ONE;
          end
        end else if (ctl_issued & !ctl_busy) begin
          ctl_state   <= ctl_state_next;
          ctl_carrier <= CTL_CNT_ZERO;
          ctl_part    <= CTL_PART_ZERO;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Binary32 pipelines
  // ---------------------------------------------------------------------------
  wire                  cvt_valid;
  wire [  CVT_OP_W-1:0] cvt_done_op;
  wire [ CTL_IDX_W-1:0] cvt_done_idx;
  wire [  CTL_FP_W-1:0] cvt_scaled;
  wire                  mul_valid;
  wire [  MUL_OP_W-1:0] mul_done_op;
  wire [ CTL_IDX_W-1:0] mul_done_idx;
  wire [  CTL_FP_W-1:0] mul_y;
  wire                  add_valid;
  wire                  add_done_op;
  wire [  CTL_FP_W-1:0] add_y;
  wire                  recip_valid;
  wire                  recip_done_op;
  wire [ CTL_IDX_W-1:0] recip_done_idx;
  wire [  CTL_FP_W-1:0] recip_y;
  wire                  trunc_valid_s1;
  wire                  trunc_evm_s1;
  wire [ CTL_IDX_W-1:0] trunc_idx_s1;
  wire [CTL_HALF_W-1:0] trunc_field;
  wire                  add_busy;
  wire                  fp_busy;

  vl_fsc_ctl_fp #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .INDEX_W     (CTL_IDX_W)
  ) u_fp (
      .clk           (clk),
      .rst_n         (rst_n),
      .meas_done     (meas_done),
      .ctl_pick      (ctl_pick),
      .cvt_issue     (cvt_issue),
      .cvt_int       (cvt_int),
      .cvt_op        (cvt_op),
      .cvt_scale     (cvt_scale),
      .mul_issue     (mul_issue),
      .mul_op        (mul_op),
      .mul_a         (mul_a),
      .mul_b         (mul_b),
      .add_issue     (add_issue),
      .add_op        (add_op),
      .add_a         (add_a),
      .add_b         (add_b),
      .recip_issue   (recip_issue),
      .recip_op      (recip_op),
      .recip_a       (recip_a),
      .rsqrt_issue   (rsqrt_issue),
      .rsqrt_a       (ctl_aux_pick),
      .ctl_quiet     (ctl_quiet),
      .cvt_valid     (cvt_valid),
      .cvt_done_op   (cvt_done_op),
      .cvt_done_idx  (cvt_done_idx),
      .cvt_scaled    (cvt_scaled),
      .mul_valid     (mul_valid),
      .mul_done_op   (mul_done_op),
      .mul_done_idx  (mul_done_idx),
      .mul_y         (mul_y),
      .add_valid     (add_valid),
      .add_done_op   (add_done_op),
      .add_y         (add_y),
      .recip_valid   (recip_valid),
      .recip_done_op (recip_done_op),
      .recip_done_idx(recip_done_idx),
      .recip_y       (recip_y),
      .trunc_valid_s1(trunc_valid_s1),
      .trunc_evm_s1  (trunc_evm_s1),
      .trunc_idx_s1  (trunc_idx_s1),
      .trunc_field   (trunc_field),
      .add_busy      (add_busy),
      .fp_busy       (fp_busy)
  );

  // ---------------------------------------------------------------------------
  // Judgement, two stages
  // ---------------------------------------------------------------------------
  // Silent S < floor. Over the raise level and margin take the window and
  // the frame both: Nw > R and N > Q*r, Nw <= L and N <= Q*l. Operands
  // are never negative, so their bit patterns order as integers.
  reg                 judge_valid_s1;
  reg                 judge_enable_s1;
  reg [CTL_IDX_W-1:0] judge_idx_s1;
  reg [CTL_MAG_W-1:0] judge_sig_s1;
  reg [CTL_MAG_W-1:0] judge_noise_s1;
  reg [CTL_MAG_W-1:0] judge_noise_win_s1;
  reg [CTL_MAG_W-1:0] judge_raise_s1;
  reg [CTL_MAG_W-1:0] judge_lower_s1;
  reg [CTL_MAG_W-1:0] judge_raise_frame_s1;
  reg [CTL_MAG_W-1:0] judge_lower_frame_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_valid_s1 <= 1'b0;
    end else begin
      judge_valid_s1 <= judge_issue & !meas_done;
    end
  end

  always @(posedge clk) begin
    judge_enable_s1 <= meas_enable[ctl_pick];
    judge_idx_s1 <= ctl_pick;
    judge_sig_s1 <= ctl_sig_pick[CTL_MAG_W-1:0];
    judge_noise_s1 <= ctl_noise_pick[CTL_MAG_W-1:0];
    judge_noise_win_s1 <= ctl_noise_win_pick[CTL_MAG_W-1:0];
    judge_raise_s1 <= ctl_aux_pick[CTL_MAG_W-1:0];
    judge_lower_s1 <= ctl_lower_pick;
    judge_raise_frame_s1 <= ctl_raise_frame_pick;
    judge_lower_frame_s1 <= ctl_lower_frame_pick;
  end

  wire judge_silent = judge_sig_s1 < ctl_floor;
  wire judge_live = judge_enable_s1 & !judge_silent;
  wire judge_over = (judge_noise_win_s1 > judge_raise_s1) & (judge_noise_s1 > judge_raise_frame_s1);
  wire judge_margin = (judge_noise_win_s1 <= judge_lower_s1) &
      (judge_noise_s1 <= judge_lower_frame_s1);

  // ---------------------------------------------------------------------------
  // Write-back
  // ---------------------------------------------------------------------------
  // Results of one phase never meet: each unit writes its own destinations
  // and the phases do not overlap.
  always @(posedge clk) begin
    if (cvt_valid) begin
      case (cvt_done_op)
        CVT_SIG:    ctl_sig[cvt_done_idx] <= cvt_scaled;
        CVT_NOISE:  ctl_noise[cvt_done_idx] <= cvt_scaled;
        CVT_BUDGET: ctl_aux[cvt_done_idx] <= cvt_scaled;
        CVT_RAISE:  ctl_raise_frac <= cvt_scaled;
        CVT_LOWER:  ctl_lower_frac <= cvt_scaled;
        CVT_SIG_WIN:   ctl_allow_win[cvt_done_idx] <= cvt_scaled;
        CVT_NOISE_WIN: ctl_noise_win[cvt_done_idx] <= cvt_scaled;
        default:    ctl_floor <= cvt_scaled[CTL_MAG_W-1:0];
      endcase
    end

    if (mul_valid) begin
      case (mul_done_op)
        MUL_NOISE: ctl_noise[mul_done_idx] <= mul_y;
        MUL_PART: ctl_allow[mul_done_idx] <= mul_y;
        MUL_ALLOW: ctl_allow[mul_done_idx] <= mul_y;
        MUL_LEFT: ctl_left <= mul_y[CTL_MAG_W-1:0];
        MUL_RATIO: ctl_aux[mul_done_idx] <= mul_y;
        MUL_RAISE: ctl_aux[mul_done_idx] <= mul_y;
        MUL_LOWER: ctl_lower[mul_done_idx] <= mul_y[CTL_MAG_W-1:0];
        MUL_NOISE_WIN: ctl_noise_win[mul_done_idx] <= mul_y;
        MUL_PART_WIN: ctl_allow_win[mul_done_idx] <= mul_y;
        MUL_ALLOW_WIN: ctl_allow_win[mul_done_idx] <= mul_y;
        MUL_RAISE_FRAME: ctl_raise_frame[mul_done_idx] <= mul_y[CTL_MAG_W-1:0];
        MUL_LOWER_FRAME: ctl_lower_frame[mul_done_idx] <= mul_y[CTL_MAG_W-1:0];
        default: begin
        end
      endcase
    end

    if (recip_valid) begin
      if (recip_done_op == RECIP_SUM) begin
        ctl_sum_recip <= recip_y;
      end else begin
        ctl_aux[recip_done_idx] <= recip_y;
      end
    end

    if (trunc_valid_s1) begin
      if (trunc_evm_s1) begin
        ctl_evm_part[trunc_idx_s1] <= trunc_field;
      end else begin
        ctl_share_part[trunc_idx_s1] <= trunc_field;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sums and flags
  // ---------------------------------------------------------------------------
  // Both sums start at +0, and 0 + Q is exactly Q, so the first live carrier
  // enters unchanged.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_sum_allow        <= CTL_FP_ZERO;
      ctl_sum_noise        <= CTL_FP_ZERO;
      ctl_live_next        <= {NUM_CARRIERS{1'b0}};
      ctl_silent_next      <= {NUM_CARRIERS{1'b0}};
      ctl_quiet            <= {NUM_CARRIERS{1'b0}};
      ctl_over_share_next  <= {NUM_CARRIERS{1'b0}};
      ctl_over_budget_next <= 1'b0;
      ctl_margin_next      <= 1'b0;
    end else if (meas_done) begin
      ctl_sum_allow        <= CTL_FP_ZERO;
      ctl_sum_noise        <= CTL_FP_ZERO;
      ctl_live_next        <= {NUM_CARRIERS{1'b0}};
      ctl_silent_next      <= {NUM_CARRIERS{1'b0}};
      ctl_quiet            <= {NUM_CARRIERS{1'b0}};
      ctl_over_share_next  <= {NUM_CARRIERS{1'b0}};
      ctl_over_budget_next <= 1'b0;
      ctl_margin_next      <= 1'b1;
    end else begin
      if (add_valid) begin
        if (add_done_op == ADD_NOISE) begin
          ctl_sum_noise <= add_y;
        end else begin
          ctl_sum_allow <= add_y;
        end
      end

      if (judge_valid_s1) begin
        ctl_live_next[judge_idx_s1]   <= judge_live;
        ctl_silent_next[judge_idx_s1] <= judge_enable_s1 & judge_silent;
        ctl_quiet[judge_idx_s1]       <= (judge_noise_s1 == {CTL_MAG_W{1'b0}});
        if (judge_live & judge_over) begin
          ctl_over_budget_next <= 1'b1;
        end
        if (judge_live & !judge_margin) begin
          ctl_margin_next <= 1'b0;
        end
      end

      if (mul_valid & (mul_done_op == MUL_RIGHT)) begin
        ctl_over_share_next[mul_done_idx] <= ctl_live_next[mul_done_idx] &
            (ctl_left > mul_y[CTL_MAG_W-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline occupancy
  // ---------------------------------------------------------------------------
  assign ctl_busy  = judge_valid_s1 | fp_busy | add_busy;
  assign ctl_stall = (ctl_state == ST_SUM) & (ctl_part == CTL_PART_ZERO) & add_busy;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_live        <= {NUM_CARRIERS{1'b0}};
      ctl_silent      <= {NUM_CARRIERS{1'b0}};
      ctl_over_share  <= {NUM_CARRIERS{1'b0}};
      ctl_over_budget <= 1'b0;
      ctl_margin      <= 1'b0;
      ctl_share       <= {(NUM_CARRIERS * CTL_FP_W) {1'b0}};
    end else if ((ctl_state == ST_FINISH) & !ctl_busy & !meas_done) begin
      ctl_live        <= ctl_live_next;
      ctl_silent      <= ctl_silent_next;
      ctl_over_share  <= ctl_over_share_next;
      ctl_over_budget <= ctl_over_budget_next;
      ctl_margin      <= ctl_margin_next & (|ctl_live_next);
      for (index = 0; index < NUM_CARRIERS; index = index + 1) begin
        ctl_share[index*CTL_FP_W+:CTL_FP_W] <= ctl_live_next[index] ?
            {ctl_evm_part[index], ctl_share_part[index]} : CTL_FP_ZERO;
      end
    end
  end

endmodule
