// ============================================================================
// vl_fsc_ctl_issue.v : fair-share control operand select per phase
// ============================================================================
module vl_fsc_ctl_issue #(
    parameter integer NUM_CARRIERS = 8,
    parameter integer INDEX_W      = 3
) (
    // frame sums, budgets in force, SIGNAL_FLOOR and FSC_GUARD sampled at F'
    input wire [NUM_CARRIERS*48-1:0] meas_acc_x,
    input wire [NUM_CARRIERS*48-1:0] meas_acc_r,
    input wire [ NUM_CARRIERS*2-1:0] meas_class,
    input wire [                4:0] meas_log2,
    input wire [NUM_CARRIERS*16-1:0] reg_act_budget,
    input wire [               15:0] reg_signal_floor,
    input wire [               31:0] reg_fsc_guard,
    input wire [NUM_CARRIERS*48-1:0] win_acc_x,
    input wire [NUM_CARRIERS*48-1:0] win_acc_r,

    // sequencer position
    input wire [        3:0] ctl_state,
    input wire [        1:0] ctl_part,
    input wire [INDEX_W-1:0] ctl_pick,
    input wire               ctl_working,
    input wire               ctl_first,

    // working values of the picked carrier
    input wire        ctl_live_pick,
    input wire [31:0] ctl_sig_pick,
    input wire [31:0] ctl_noise_pick,
    input wire [31:0] ctl_allow_pick,
    input wire [31:0] ctl_aux_pick,
    input wire [31:0] ctl_noise_win_pick,
    input wire [31:0] ctl_allow_win_pick,
    input wire [31:0] ctl_raise_frac,
    input wire [31:0] ctl_lower_frac,
    input wire [31:0] ctl_sum_allow,
    input wire [31:0] ctl_sum_noise,
    input wire [31:0] ctl_sum_recip,

    // unit operations
    output reg        cvt_issue,
    output reg [47:0] cvt_int,
    output reg [ 2:0] cvt_op,
    output reg [ 7:0] cvt_scale,
    output reg        mul_issue,
    output reg [ 3:0] mul_op,
    output reg [31:0] mul_a,
    output reg [31:0] mul_b,
    output reg        add_issue,
    output reg        add_op,
    output reg [31:0] add_a,
    output reg [31:0] add_b,
    output reg        recip_issue,
    output reg        recip_op,
    output reg [31:0] recip_a,
    output reg        rsqrt_issue,
    output reg        judge_issue
);

  `include "vl_defs.vh"
  `include "vl_fsc_ctl_defs.vh"

  // ---------------------------------------------------------------------------
  // Exponent offsets
  // ---------------------------------------------------------------------------
  // Every power-of-two scale is added to the exponent field of the converted
  // value. The operands are zero or lie between 2^-16 and 2^55, so the scaled
  // value stays normal and equals the binary32 product bit for bit.
  localparam [CTL_EXP_W-1:0] CTL_DEC_TOP = VL_FSC_DEC_MAX[CTL_EXP_W-1:0];  // 2^(7-k)
  localparam [CTL_EXP_W-1:0] CTL_BUDGET_SCALE = -8'sd16;  // Q0.16 to value, budget and guard
  localparam [CTL_EXP_W-1:0] CTL_FLOOR_SCALE = 8'd8;  // 2^(FRAME_LOG2 + 8)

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
  // Operands
  // ---------------------------------------------------------------------------
  wire [ CTL_FP_W-1:0] ctl_corr_pick;
  wire [CTL_EXP_W-1:0] ctl_dec_pick;

  assign ctl_dec_pick = CTL_DEC_TOP - {{(CTL_EXP_W - VL_CLASS_W) {1'b0}}, ctl_class[ctl_pick]};

  vl_fsc_corr_rom u_corr_rom (
      .rom_class(ctl_class[ctl_pick]),
      .rom_data (ctl_corr_pick)
  );

  // ---------------------------------------------------------------------------
  // Issue by phase and part
  // ---------------------------------------------------------------------------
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
        add_issue = ctl_working & ctl_live_pick;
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

endmodule
