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

    // configuration in force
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

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam integer CTL_FP_W = VL_FP_W;
  localparam integer CTL_FRAC_W = 23;
  localparam integer CTL_EXP_W = 8;
  localparam integer CTL_MAG_W = CTL_FP_W - 1;
  localparam integer CTL_ACC_W = VL_FSC_ACC_W;
  localparam integer CTL_HALF_W = 16;  // one Q0.16 field of SHARE
  localparam integer CTL_IDX_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam integer CTL_CNT_W = CTL_IDX_W + 1;
  localparam integer CTL_PART_W = 2;
  localparam integer CTL_SHIFT_W = 4;
  localparam integer CTL_KEEP_W = CTL_EXP_W + CTL_HALF_W - 1;  // exponent and top fraction

  localparam [CTL_CNT_W-1:0] CTL_CARRIERS = NUM_CARRIERS[CTL_CNT_W-1:0];
  localparam [CTL_CNT_W-1:0] CTL_CNT_ZERO = {CTL_CNT_W{1'b0}};
  localparam [CTL_CNT_W-1:0] CTL_CNT_ONE = 1;
  localparam [CTL_IDX_W-1:0] CTL_IDX_ZERO = {CTL_IDX_W{1'b0}};
  localparam [CTL_PART_W-1:0] CTL_PART_ZERO = 2'd0;
  localparam [CTL_PART_W-1:0] CTL_PART_ONE = 2'd1;
  localparam [CTL_PART_W-1:0] CTL_PART_TWO = 2'd2;
  localparam [CTL_PART_W-1:0] CTL_PART_THREE = 2'd3;
  localparam [CTL_FP_W-1:0] CTL_FP_ZERO = {CTL_FP_W{1'b0}};
  localparam [CTL_EXP_W-1:0] CTL_EXP_ZERO = {CTL_EXP_W{1'b0}};
  localparam [CTL_HALF_W-1:0] CTL_HALF_ZERO = {CTL_HALF_W{1'b0}};
  localparam [CTL_HALF_W-1:0] CTL_HALF_FULL = {CTL_HALF_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Exponent offsets
  // ---------------------------------------------------------------------------
  // Every power-of-two scale here is applied to the exponent field. The
  // operands are zero or lie between 2^-16 and 2^55, so the scaled value
  // stays normal and equals the binary32 product bit for bit.
  localparam [CTL_EXP_W-1:0] CTL_DEC_TOP = VL_FSC_DEC_MAX[CTL_EXP_W-1:0];  // 2^(7-k)
  localparam [CTL_EXP_W-1:0] CTL_BUDGET_SCALE = -8'sd16;  // Q0.16 to value, budget and guard
  localparam [CTL_EXP_W-1:0] CTL_FLOOR_SCALE = 8'd8;  // 2^(FRAME_LOG2 + 8)

  // SHARE fields: exponents 111 to 126 give 1 to 0xFFFF. The top 16
  // significand bits shifted right by 126 - e give the truncated field.
  localparam [CTL_EXP_W-1:0] CTL_EXP_ONE = 8'd127;
  localparam [CTL_EXP_W-1:0] CTL_EXP_LSB = 8'd111;
  localparam [CTL_SHIFT_W-1:0] CTL_SHIFT_BASE = 4'd14;  // 126 mod 16

  // ---------------------------------------------------------------------------
  // States and operations
  // ---------------------------------------------------------------------------
  localparam integer CTL_ST_W = 4;
  localparam [CTL_ST_W-1:0] ST_IDLE = 4'd0;
  localparam [CTL_ST_W-1:0] ST_CONVERT = 4'd1;  // S, N, b and the floor
  localparam [CTL_ST_W-1:0] ST_WINDOW = 4'd2;  // Sw and Nw
  localparam [CTL_ST_W-1:0] ST_FRACTION = 4'd3;  // r and l
  localparam [CTL_ST_W-1:0] ST_SCALE = 4'd4;  // N = N*Kc, Q = S*b, same for the window
  localparam [CTL_ST_W-1:0] ST_ALLOW = 4'd5;  // Q = Q*b, Qw = Qw*b
  localparam [CTL_ST_W-1:0] ST_LEVEL = 4'd6;  // R = Qw*r, L = Qw*l, same for the frame
  localparam [CTL_ST_W-1:0] ST_JUDGE = 4'd7;  // silent, over R, margin
  localparam [CTL_ST_W-1:0] ST_SUM = 4'd8;  // SQ and SN
  localparam [CTL_ST_W-1:0] ST_INVERT = 4'd9;  // 1/N and 1/SN
  localparam [CTL_ST_W-1:0] ST_PRODUCT = 4'd10;  // share tests and ratios
  localparam [CTL_ST_W-1:0] ST_ROOT = 4'd11;  // sqrt(N/S)
  localparam [CTL_ST_W-1:0] ST_FINISH = 4'd12;

  localparam integer CVT_OP_W = 3;
  localparam [CVT_OP_W-1:0] CVT_SIG = 3'd0;
  localparam [CVT_OP_W-1:0] CVT_NOISE = 3'd1;
  localparam [CVT_OP_W-1:0] CVT_BUDGET = 3'd2;
  localparam [CVT_OP_W-1:0] CVT_FLOOR = 3'd3;
  localparam [CVT_OP_W-1:0] CVT_RAISE = 3'd4;
  localparam [CVT_OP_W-1:0] CVT_LOWER = 3'd5;
  localparam [CVT_OP_W-1:0] CVT_SIG_WIN = 3'd6;
  localparam [CVT_OP_W-1:0] CVT_NOISE_WIN = 3'd7;

  localparam integer MUL_OP_W = 4;
  localparam [MUL_OP_W-1:0] MUL_NOISE = 4'd0;  // N*Kc
  localparam [MUL_OP_W-1:0] MUL_PART = 4'd1;  // S*b
  localparam [MUL_OP_W-1:0] MUL_ALLOW = 4'd2;  // (S*b)*b
  localparam [MUL_OP_W-1:0] MUL_LEFT = 4'd3;  // N*SQ
  localparam [MUL_OP_W-1:0] MUL_RIGHT = 4'd4;  // SN*Q
  localparam [MUL_OP_W-1:0] MUL_SHARE = 4'd5;  // N*(1/SN)
  localparam [MUL_OP_W-1:0] MUL_RATIO = 4'd6;  // S*(1/N)
  localparam [MUL_OP_W-1:0] MUL_RAISE = 4'd7;  // Qw*r
  localparam [MUL_OP_W-1:0] MUL_LOWER = 4'd8;  // Qw*l
  localparam [MUL_OP_W-1:0] MUL_NOISE_WIN = 4'd9;  // Nw*Kc
  localparam [MUL_OP_W-1:0] MUL_PART_WIN = 4'd10;  // Sw*b
  localparam [MUL_OP_W-1:0] MUL_ALLOW_WIN = 4'd11;  // (Sw*b)*b
  localparam [MUL_OP_W-1:0] MUL_RAISE_FRAME = 4'd12;  // Q*r
  localparam [MUL_OP_W-1:0] MUL_LOWER_FRAME = 4'd13;  // Q*l

  localparam ADD_ALLOW = 1'b0;
  localparam ADD_NOISE = 1'b1;
  localparam RECIP_NOISE = 1'b0;
  localparam RECIP_SUM = 1'b1;

  localparam integer CVT_PIPE = VL_FP_CVT_LAT + 1;  // operand register first
  localparam integer CVT_TAG_W = 1 + CVT_OP_W + CTL_IDX_W + CTL_EXP_W;
  localparam integer MUL_TAG_W = 1 + MUL_OP_W + CTL_IDX_W;
  localparam integer ADD_TAG_W = 2;
  localparam integer RECIP_TAG_W = 2 + CTL_IDX_W;
  localparam integer RSQRT_TAG_W = 1 + CTL_IDX_W;

  // ---------------------------------------------------------------------------
  // Carrier views of the flat ports
  // ---------------------------------------------------------------------------
  wire [ CTL_ACC_W-1:0] ctl_acc_x [0:NUM_CARRIERS-1];
  wire [ CTL_ACC_W-1:0] ctl_acc_r [0:NUM_CARRIERS-1];
  wire [VL_CLASS_W-1:0] ctl_class [0:NUM_CARRIERS-1];
  wire [ CTL_ACC_W-1:0] ctl_budget[0:NUM_CARRIERS-1];
  wire [ CTL_ACC_W-1:0] ctl_win_x [0:NUM_CARRIERS-1];
  wire [ CTL_ACC_W-1:0] ctl_win_r [0:NUM_CARRIERS-1];

  genvar carrier;
  generate
    for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin : g_view
      assign ctl_acc_x[carrier] = meas_acc_x[carrier*CTL_ACC_W+:CTL_ACC_W];
      assign ctl_acc_r[carrier] = meas_acc_r[carrier*CTL_ACC_W+:CTL_ACC_W];
      assign ctl_class[carrier] = meas_class[carrier*VL_CLASS_W+:VL_CLASS_W];
      assign ctl_win_x[carrier] = win_acc_x[carrier*CTL_ACC_W+:CTL_ACC_W];
      assign ctl_win_r[carrier] = win_acc_r[carrier*CTL_ACC_W+:CTL_ACC_W];
      assign ctl_budget[carrier] = {
        {(CTL_ACC_W - VL_BUDGET_W) {1'b0}}, reg_act_budget[carrier*VL_BUDGET_W+:VL_BUDGET_W]
      };
    end
  endgenerate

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
  wire [    CTL_FP_W-1:0] ctl_corr_pick;
  wire [   CTL_EXP_W-1:0] ctl_dec_pick;
  wire                    ctl_working;

  assign ctl_dec_pick = CTL_DEC_TOP - {{(CTL_EXP_W - VL_CLASS_W) {1'b0}}, ctl_class[ctl_pick]};
  assign ctl_working  = !ctl_issued & !ctl_stall;

  vl_fsc_corr_rom u_corr_rom (
      .rom_class(ctl_class[ctl_pick]),
      .rom_data (ctl_corr_pick)
  );

  reg                 cvt_issue;
  reg [CTL_ACC_W-1:0] cvt_int;
  reg [ CVT_OP_W-1:0] cvt_op;
  reg [CTL_EXP_W-1:0] cvt_scale;
  reg                 mul_issue;
  reg [ MUL_OP_W-1:0] mul_op;
  reg [ CTL_FP_W-1:0] mul_a;
  reg [ CTL_FP_W-1:0] mul_b;
  reg                 add_issue;
  reg                 add_op;
  reg [ CTL_FP_W-1:0] add_a;
  reg [ CTL_FP_W-1:0] add_b;
  reg                 recip_issue;
  reg                 recip_op;
  reg [ CTL_FP_W-1:0] recip_a;
  reg                 rsqrt_issue;
  reg                 judge_issue;

  always @(*) begin
    cvt_issue   = 1'b0;
    cvt_int     = {CTL_ACC_W{1'b0}};
    cvt_op      = CVT_SIG;
    cvt_scale   = CTL_EXP_ZERO;
    mul_issue   = 1'b0;
    mul_op      = MUL_NOISE;
    mul_a       = CTL_FP_ZERO;
    mul_b       = CTL_FP_ZERO;
    add_issue   = 1'b0;
    add_op      = ADD_ALLOW;
    add_a       = CTL_FP_ZERO;
    add_b       = CTL_FP_ZERO;
    recip_issue = 1'b0;
    recip_op    = RECIP_NOISE;
    recip_a     = CTL_FP_ZERO;
    rsqrt_issue = 1'b0;
    judge_issue = 1'b0;

    case (ctl_state)
      ST_CONVERT: begin
        cvt_issue = ctl_working & ((ctl_part != CTL_PART_THREE) | ctl_first);
        case (ctl_part)
          CTL_PART_ZERO: begin
            cvt_op    = CVT_SIG;
            cvt_int   = ctl_acc_x[ctl_pick];
            cvt_scale = ctl_dec_pick;
          end
          CTL_PART_ONE: begin
            cvt_op    = CVT_NOISE;
            cvt_int   = ctl_acc_r[ctl_pick];
            cvt_scale = ctl_dec_pick;
          end
          CTL_PART_TWO: begin
            cvt_op    = CVT_BUDGET;
            cvt_int   = ctl_budget[ctl_pick];
            cvt_scale = CTL_BUDGET_SCALE;
          end
          default: begin
            cvt_op    = CVT_FLOOR;
            cvt_int   = {{(CTL_ACC_W - VL_BUDGET_W) {1'b0}}, reg_signal_floor};
            cvt_scale = {{(CTL_EXP_W - 5) {1'b0}}, meas_log2} + CTL_FLOOR_SCALE;
          end
        endcase
      end

      ST_WINDOW: begin
        cvt_issue = ctl_working;
        cvt_scale = ctl_dec_pick;
        if (ctl_part == CTL_PART_ZERO) begin
          cvt_op  = CVT_SIG_WIN;
          cvt_int = ctl_win_x[ctl_pick];
        end else begin
          cvt_op  = CVT_NOISE_WIN;
          cvt_int = ctl_win_r[ctl_pick];
        end
      end

      ST_FRACTION: begin
        cvt_issue = ctl_working & ctl_first;
        cvt_scale = CTL_BUDGET_SCALE;
        if (ctl_part == CTL_PART_ZERO) begin
          cvt_op  = CVT_RAISE;
          cvt_int = {{(CTL_ACC_W - VL_BUDGET_W) {1'b0}}, reg_fsc_guard[VL_BUDGET_W-1:0]};
        end else begin
          cvt_op  = CVT_LOWER;
          cvt_int = {{(CTL_ACC_W - VL_BUDGET_W) {1'b0}}, reg_fsc_guard[VL_BUDGET_W+:VL_BUDGET_W]};
        end
      end

      ST_SCALE: begin
        mul_issue = ctl_working;
        case (ctl_part)
          CTL_PART_ZERO: begin
            mul_op = MUL_NOISE;
            mul_a  = ctl_noise_pick;
            mul_b  = ctl_corr_pick;
          end
          CTL_PART_ONE: begin
            mul_op = MUL_PART;
            mul_a  = ctl_sig_pick;
            mul_b  = ctl_aux_pick;
          end
          CTL_PART_TWO: begin
            mul_op = MUL_NOISE_WIN;
            mul_a  = ctl_noise_win_pick;
            mul_b  = ctl_corr_pick;
          end
          default: begin
            mul_op = MUL_PART_WIN;
            mul_a  = ctl_allow_win_pick;
            mul_b  = ctl_aux_pick;
          end
        endcase
      end

      ST_ALLOW: begin
        mul_issue = ctl_working;
        mul_b     = ctl_aux_pick;
        if (ctl_part == CTL_PART_ZERO) begin
          mul_op = MUL_ALLOW;
          mul_a  = ctl_allow_pick;
        end else begin
          mul_op = MUL_ALLOW_WIN;
          mul_a  = ctl_allow_win_pick;
        end
      end

      ST_LEVEL: begin
        mul_issue = ctl_working;
        case (ctl_part)
          CTL_PART_ZERO: begin
            mul_op = MUL_RAISE;
            mul_a  = ctl_allow_win_pick;
            mul_b  = ctl_raise_frac;
          end
          CTL_PART_ONE: begin
            mul_op = MUL_LOWER;
            mul_a  = ctl_allow_win_pick;
            mul_b  = ctl_lower_frac;
          end
          CTL_PART_TWO: begin
            mul_op = MUL_RAISE_FRAME;
            mul_a  = ctl_allow_pick;
            mul_b  = ctl_raise_frac;
          end
          default: begin
            mul_op = MUL_LOWER_FRAME;
            mul_a  = ctl_allow_pick;
            mul_b  = ctl_lower_frac;
          end
        endcase
      end

      ST_JUDGE: begin
        judge_issue = ctl_working;
      end

      ST_SUM: begin
        add_issue = ctl_working & ctl_live_next[ctl_pick];
        if (ctl_part == CTL_PART_ZERO) begin
          add_op = ADD_ALLOW;
          add_a  = ctl_sum_allow;
          add_b  = ctl_allow_pick;
        end else begin
          add_op = ADD_NOISE;
          add_a  = ctl_sum_noise;
          add_b  = ctl_noise_pick;
        end
      end

      ST_INVERT: begin
        if (ctl_part == CTL_PART_ZERO) begin
          recip_issue = ctl_working;
          recip_op    = RECIP_NOISE;
          recip_a     = ctl_noise_pick;
        end else begin
          recip_issue = ctl_working & ctl_first;
          recip_op    = RECIP_SUM;
          recip_a     = ctl_sum_noise;
        end
      end

      ST_PRODUCT: begin
        mul_issue = ctl_working;
        case (ctl_part)
          CTL_PART_ZERO: begin
            mul_op = MUL_LEFT;
            mul_a  = ctl_noise_pick;
            mul_b  = ctl_sum_allow;
          end
          CTL_PART_ONE: begin
            mul_op = MUL_RIGHT;
            mul_a  = ctl_sum_noise;
            mul_b  = ctl_allow_pick;
          end
          CTL_PART_TWO: begin
            mul_op = MUL_SHARE;
            mul_a  = ctl_noise_pick;
            mul_b  = ctl_sum_recip;
          end
          default: begin
            mul_op = MUL_RATIO;
            mul_a  = ctl_sig_pick;
            mul_b  = ctl_aux_pick;
          end
        endcase
      end

      ST_ROOT: begin
        rsqrt_issue = ctl_working;
      end

      default: begin
      end
    endcase
  end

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
  // Converter
  // ---------------------------------------------------------------------------
  wire [ CTL_FP_W-1:0] cvt_y;
  reg  [CVT_TAG_W-1:0] cvt_tag        [0:CVT_PIPE-1];
  wire                 cvt_valid;
  wire [ CVT_OP_W-1:0] cvt_done_op;
  wire [CTL_IDX_W-1:0] cvt_done_idx;
  wire [CTL_EXP_W-1:0] cvt_done_scale;
  wire [ CTL_FP_W-1:0] cvt_scaled;

  // The converter negates its input before the first register, so the
  // operand mux gets a register of its own ahead of it.
  reg  [CTL_ACC_W-1:0] cvt_int_s0;

  always @(posedge clk) begin
    cvt_int_s0 <= cvt_int;
  end

  vl_fp_from_int u_cvt (
      .clk   (clk),
      .fp_int(cvt_int_s0),
      .fp_y  (cvt_y)
  );

  assign {cvt_valid, cvt_done_op, cvt_done_idx, cvt_done_scale} = cvt_tag[CVT_PIPE-1];
  assign cvt_scaled = (cvt_y[CTL_FRAC_W+:CTL_EXP_W] == CTL_EXP_ZERO) ? CTL_FP_ZERO :
      {cvt_y[CTL_MAG_W], cvt_y[CTL_FRAC_W+:CTL_EXP_W] + cvt_done_scale, cvt_y[CTL_FRAC_W-1:0]};

  // ---------------------------------------------------------------------------
  // Multiplier
  // ---------------------------------------------------------------------------
  wire [ CTL_FP_W-1:0] mul_y;
  reg  [MUL_TAG_W-1:0] mul_tag      [0:VL_FP_MUL_LAT-1];
  wire                 mul_valid;
  wire [ MUL_OP_W-1:0] mul_done_op;
  wire [CTL_IDX_W-1:0] mul_done_idx;

  vl_fp_mul u_mul (
      .clk (clk),
      .fp_a(mul_a),
      .fp_b(mul_b),
      .fp_y(mul_y)
  );

  assign {mul_valid, mul_done_op, mul_done_idx} = mul_tag[VL_FP_MUL_LAT-1];

  // ---------------------------------------------------------------------------
  // Adder
  // ---------------------------------------------------------------------------
  wire [ CTL_FP_W-1:0] add_y;
  reg  [ADD_TAG_W-1:0] add_tag     [0:VL_FP_ADD_LAT-1];
  wire                 add_valid;
  wire                 add_done_op;

  vl_fp_add u_add (
      .clk   (clk),
      .fp_a  (add_a),
      .fp_b  (add_b),
      .fp_sub(1'b0),
      .fp_y  (add_y)
  );

  assign {add_valid, add_done_op} = add_tag[VL_FP_ADD_LAT-1];

  // ---------------------------------------------------------------------------
  // Reciprocal and reciprocal square root
  // ---------------------------------------------------------------------------
  wire [   CTL_FP_W-1:0] recip_y;
  reg  [RECIP_TAG_W-1:0] recip_tag      [0:VL_FP_RECIP_LAT-1];
  wire                   recip_valid;
  wire                   recip_done_op;
  wire [  CTL_IDX_W-1:0] recip_done_idx;

  vl_fp_recip u_recip (
      .clk (clk),
      .fp_a(recip_a),
      .fp_y(recip_y)
  );

  assign {recip_valid, recip_done_op, recip_done_idx} = recip_tag[VL_FP_RECIP_LAT-1];

  wire [   CTL_FP_W-1:0] rsqrt_y;
  reg  [RSQRT_TAG_W-1:0] rsqrt_tag      [0:VL_FP_RSQRT_LAT-1];
  wire                   rsqrt_valid;
  wire [  CTL_IDX_W-1:0] rsqrt_done_idx;

  vl_fp_rsqrt u_rsqrt (
      .clk (clk),
      .fp_a(ctl_aux_pick),
      .fp_y(rsqrt_y)
  );

  assign {rsqrt_valid, rsqrt_done_idx} = rsqrt_tag[VL_FP_RSQRT_LAT-1];

  // ---------------------------------------------------------------------------
  // Tag lines
  // ---------------------------------------------------------------------------
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < CVT_PIPE; stage = stage + 1) begin
        cvt_tag[stage] <= {CVT_TAG_W{1'b0}};
      end
      for (stage = 0; stage < VL_FP_MUL_LAT; stage = stage + 1) begin
        mul_tag[stage] <= {MUL_TAG_W{1'b0}};
      end
      for (stage = 0; stage < VL_FP_ADD_LAT; stage = stage + 1) begin
        add_tag[stage] <= {ADD_TAG_W{1'b0}};
      end
      for (stage = 0; stage < VL_FP_RECIP_LAT; stage = stage + 1) begin
        recip_tag[stage] <= {RECIP_TAG_W{1'b0}};
      end
      for (stage = 0; stage < VL_FP_RSQRT_LAT; stage = stage + 1) begin
        rsqrt_tag[stage] <= {RSQRT_TAG_W{1'b0}};
      end
    end else begin
      cvt_tag[0]   <= {cvt_issue & !meas_done, cvt_op, ctl_pick, cvt_scale};
      mul_tag[0]   <= {mul_issue & !meas_done, mul_op, ctl_pick};
      add_tag[0]   <= {add_issue & !meas_done, add_op};
      recip_tag[0] <= {recip_issue & !meas_done, recip_op, ctl_pick};
      rsqrt_tag[0] <= {rsqrt_issue & !meas_done, ctl_pick};
      for (stage = 1; stage < CVT_PIPE; stage = stage + 1) begin
        cvt_tag[stage] <= meas_done ? {CVT_TAG_W{1'b0}} : cvt_tag[stage-1];
      end
      for (stage = 1; stage < VL_FP_MUL_LAT; stage = stage + 1) begin
        mul_tag[stage] <= meas_done ? {MUL_TAG_W{1'b0}} : mul_tag[stage-1];
      end
      for (stage = 1; stage < VL_FP_ADD_LAT; stage = stage + 1) begin
        add_tag[stage] <= meas_done ? {ADD_TAG_W{1'b0}} : add_tag[stage-1];
      end
      for (stage = 1; stage < VL_FP_RECIP_LAT; stage = stage + 1) begin
        recip_tag[stage] <= meas_done ? {RECIP_TAG_W{1'b0}} : recip_tag[stage-1];
      end
      for (stage = 1; stage < VL_FP_RSQRT_LAT; stage = stage + 1) begin
        rsqrt_tag[stage] <= meas_done ? {RSQRT_TAG_W{1'b0}} : rsqrt_tag[stage-1];
      end
    end
  end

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
  // Truncation to Q0.16
  // ---------------------------------------------------------------------------
  // The library integer converter rounds and stops at 0x7FFF, so SHARE
  // truncates here. A zero noise sum gives zero in both fields, also where the
  // reciprocal of zero would saturate them.
  wire trunc_take_share = mul_valid & (mul_done_op == MUL_SHARE);
  wire [ CTL_KEEP_W-1:0] trunc_value = rsqrt_valid ? rsqrt_y[CTL_MAG_W-1-:CTL_KEEP_W] :
      mul_y[CTL_MAG_W-1-:CTL_KEEP_W];
  wire [CTL_IDX_W-1:0] trunc_idx = rsqrt_valid ? rsqrt_done_idx : mul_done_idx;
  wire [CTL_EXP_W-1:0] trunc_exp = trunc_value[CTL_KEEP_W-1-:CTL_EXP_W];

  reg trunc_valid_s1;
  reg trunc_evm_s1;
  reg [CTL_IDX_W-1:0] trunc_idx_s1;
  reg trunc_full_s1;
  reg trunc_zero_s1;
  reg [CTL_SHIFT_W-1:0] trunc_shift_s1;
  reg [CTL_HALF_W-1:0] trunc_sig_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trunc_valid_s1 <= 1'b0;
    end else begin
      trunc_valid_s1 <= (trunc_take_share | rsqrt_valid) & !meas_done;
    end
  end

  always @(posedge clk) begin
    trunc_evm_s1   <= rsqrt_valid;
    trunc_idx_s1   <= trunc_idx;
    trunc_full_s1  <= trunc_exp >= CTL_EXP_ONE;
    trunc_zero_s1  <= (trunc_exp < CTL_EXP_LSB) | ctl_quiet[trunc_idx];
    trunc_shift_s1 <= CTL_SHIFT_BASE - trunc_exp[CTL_SHIFT_W-1:0];
    trunc_sig_s1   <= {1'b1, trunc_value[CTL_HALF_W-2:0]};
  end

  wire [CTL_HALF_W-1:0] trunc_shifted = trunc_sig_s1 >> trunc_shift_s1;
  wire [CTL_HALF_W-1:0] trunc_field = trunc_zero_s1 ? CTL_HALF_ZERO :
      trunc_full_s1 ? CTL_HALF_FULL : trunc_shifted;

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
  integer lane;
  reg     add_busy;
  reg     unit_busy;

  always @(*) begin
    add_busy = 1'b0;
    for (lane = 0; lane < VL_FP_ADD_LAT; lane = lane + 1) begin
      add_busy = add_busy | add_tag[lane][ADD_TAG_W-1];
    end

    unit_busy = judge_valid_s1 | trunc_valid_s1;
    for (lane = 0; lane < CVT_PIPE; lane = lane + 1) begin
      unit_busy = unit_busy | cvt_tag[lane][CVT_TAG_W-1];
    end
    for (lane = 0; lane < VL_FP_MUL_LAT; lane = lane + 1) begin
      unit_busy = unit_busy | mul_tag[lane][MUL_TAG_W-1];
    end
    for (lane = 0; lane < VL_FP_RECIP_LAT; lane = lane + 1) begin
      unit_busy = unit_busy | recip_tag[lane][RECIP_TAG_W-1];
    end
    for (lane = 0; lane < VL_FP_RSQRT_LAT; lane = lane + 1) begin
      unit_busy = unit_busy | rsqrt_tag[lane][RSQRT_TAG_W-1];
    end
  end

  assign ctl_busy  = unit_busy | add_busy;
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
