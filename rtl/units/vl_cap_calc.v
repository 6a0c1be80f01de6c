// ============================================================================
// vl_cap_calc.v : binary32 sequencer for capture quality, delay and gain
// ============================================================================
module vl_cap_calc (
    input wire clk,
    input wire rst_n,

    // program start
    input wire       calc_start,
    input wire [2:0] calc_prog,

    // integer operands
    input wire [31:0] calc_corr_re,
    input wire [31:0] calc_corr_im,
    input wire [47:0] calc_u_energy,
    input wire [47:0] calc_f_energy,
    input wire [15:0] calc_corr_min,
    input wire [47:0] calc_ag_re,
    input wire [47:0] calc_ag_im,
    input wire [47:0] calc_bg,
    input wire [ 7:0] calc_gain_min,
    input wire [ 7:0] calc_gain_max,
    input wire [ 7:0] calc_mu,
    input wire [15:0] calc_tau,
    input wire [47:0] calc_energy,
    input wire [47:0] calc_dd,
    input wire [47:0] calc_gg,
    input wire [47:0] calc_ud_re,
    input wire [47:0] calc_ud_im,
    input wire [47:0] calc_ug_re,
    input wire [47:0] calc_ug_im,
    input wire [47:0] calc_dg_re,
    input wire [47:0] calc_dg_im,
    input wire [47:0] calc_dy_re,
    input wire [47:0] calc_dy_im,
    input wire [47:0] calc_gy_re,
    input wire [47:0] calc_gy_im,
    input wire        calc_gi_take,

    // results
    output reg         calc_done,
    output reg  [63:0] calc_taps,
    output reg  [15:0] calc_gi_re,
    output reg  [15:0] calc_gi_im,
    output reg  [15:0] calc_gif_re,
    output reg  [15:0] calc_gif_im,
    output reg         calc_gi_miss,
    output reg  [15:0] calc_step,
    output reg         calc_corr_weak,
    output reg         calc_gain_low,
    output reg         calc_gain_high,
    output wire [31:0] calc_energy_fp,
    output wire [31:0] calc_power_fp
);

  `include "vl_defs.vh"
  `include "vl_cap_calc_defs.vh"

  // ---------------------------------------------------------------------------
  // Constants, binary32
  // ---------------------------------------------------------------------------
  // 2^34 brings |c|^2 * 65536 to the scale of the energy product, because
  // each correlation term drops nine fraction bits.
  function [VL_FP_W-1:0] calc_const;
    input [CALC_SRC_W-1:0] index;
    begin
      case (index)
        K_ONE:            calc_const = 32'h3F80_0000;  // 1
        K_TWO:            calc_const = 32'h4000_0000;  // 2
        K_MU_LSB:         calc_const = 32'h3B80_0000;  // 2^-8
        K_Q14:            calc_const = 32'h4680_0000;  // 16384
        K_NEG_Q14:        calc_const = 32'hC680_0000;  // -16384
        K_HALF_Q14:       calc_const = 32'h4600_0000;  // 8192
        K_NEG_HALF_Q14:   calc_const = 32'hC600_0000;  // -8192
        K_SIXTH_Q14:      calc_const = 32'h452A_AAAB;  // 16384 / 6
        K_NEG_SIXTH_Q14:  calc_const = 32'hC52A_AAAB;  // -16384 / 6
        K_GAIN_SCALE:     calc_const = 32'h4580_0000;  // 4096
        K_CORR_SCALE:     calc_const = 32'h5080_0000;  // 2^34
        K_NEG_STEP_SCALE: calc_const = 32'hC380_0000;  // -256
        default:          calc_const = {VL_FP_W{1'b0}};
      endcase
    end
  endfunction

  // Program entry points
  function [CALC_PC_W-1:0] calc_entry;
    input [2:0] prog;
    begin
      case (prog)
        CALC_PROG_CORR:  calc_entry = CALC_ENTRY_CORR;
        CALC_PROG_TAPS:  calc_entry = CALC_ENTRY_TAPS;
        CALC_PROG_GAIN:  calc_entry = CALC_ENTRY_GAIN;
        CALC_PROG_POWER: calc_entry = CALC_ENTRY_POWER;
        CALC_PROG_STEP:  calc_entry = CALC_ENTRY_STEP;
        default:         calc_entry = CALC_ENTRY_POWER;
      endcase
    end
  endfunction

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  localparam integer CALC_STATE_W = 1;
  localparam [CALC_STATE_W-1:0] CALC_IDLE = 1'd0;
  localparam [CALC_STATE_W-1:0] CALC_RUN = 1'd1;

  localparam integer CALC_LAT_W = 5;
  localparam integer CALC_INT_W = 48;
  localparam integer CALC_OUT_W = 16;
  localparam integer CALC_NUM_TAPS = 4;

  // Result slots, slot 0 writes in this cycle. The reciprocal has the
  // longest latency, so no result in flight holds a slot beyond its own.
  localparam integer CALC_SLOTS = VL_FP_RECIP_LAT + 1;

  localparam integer CALC_INDEX_N = 1 << CALC_SRC_W;

  reg  [ CALC_STATE_W-1:0] calc_state;
  reg  [    CALC_PC_W-1:0] calc_pc;
  reg  [  CALC_INSN_W-1:0] calc_insn;
  reg  [CALC_NUM_REGS-1:0] calc_busy;
  reg  [   CALC_SLOTS-1:0] calc_slot_valid;
  reg  [    CALC_OP_W-1:0] calc_slot_op    [0:CALC_SLOTS-1];
  reg  [   CALC_DST_W-1:0] calc_slot_dst   [0:CALC_SLOTS-1];
  reg                      calc_port_taken;
  reg  [      VL_FP_W-1:0] calc_result;

  wire [    CALC_OP_W-1:0] calc_insn_op;
  wire [   CALC_SRC_W-1:0] calc_insn_a;
  wire [   CALC_SRC_W-1:0] calc_insn_b;
  wire [   CALC_DST_W-1:0] calc_insn_d;
  wire [   CALC_LAT_W-1:0] calc_lat;
  wire [ CALC_INDEX_N-1:0] calc_pending;
  wire                     calc_wait_a;
  wire                     calc_wait_b;
  wire                     calc_wait_d;
  wire                     calc_hold;
  wire                     calc_issue;
  wire                     calc_write;
  wire [    CALC_OP_W-1:0] calc_write_op;
  wire [   CALC_DST_W-1:0] calc_write_dst;
  wire                     calc_write_reg;
  wire                     calc_due_reg;

  function [CALC_LAT_W-1:0] calc_latency;
    input [CALC_OP_W-1:0] op;
    begin
      case (op)
        OP_FROM:        calc_latency = VL_FP_CVT_LAT[CALC_LAT_W-1:0];
        OP_MUL:         calc_latency = VL_FP_MUL_LAT[CALC_LAT_W-1:0];
        OP_ADD, OP_SUB: calc_latency = VL_FP_ADD_LAT[CALC_LAT_W-1:0];
        OP_RECIP:       calc_latency = VL_FP_RECIP_LAT[CALC_LAT_W-1:0];
        OP_TOINT:       calc_latency = VL_FP_INT_LAT[CALC_LAT_W-1:0];
        default:        calc_latency = {CALC_LAT_W{1'b0}};
      endcase
    end
  endfunction

  // Operand use by operation
  function calc_reads_a;
    input [CALC_OP_W-1:0] op;
    begin
      calc_reads_a = (op != OP_END) && (op != OP_FROM);
    end
  endfunction

  function calc_reads_b;
    input [CALC_OP_W-1:0] op;
    begin
      calc_reads_b = (op == OP_MUL) || (op == OP_ADD) || (op == OP_SUB) || (op == OP_LESS);
    end
  endfunction

  function calc_writes_reg;
    input [CALC_OP_W-1:0] op;
    begin
      calc_writes_reg = (op != OP_END) && (op != OP_TOINT) && (op != OP_LESS);
    end
  endfunction

  assign {calc_insn_op, calc_insn_a, calc_insn_b, calc_insn_d} = calc_insn;
  assign calc_lat = calc_latency(calc_insn_op);

  assign calc_write = calc_slot_valid[0];
  assign calc_write_op = calc_slot_op[0];
  assign calc_write_dst = calc_slot_dst[0];
  assign calc_write_reg = calc_write && calc_writes_reg(calc_write_op);
  assign calc_due_reg = calc_slot_valid[1] && calc_writes_reg(calc_slot_op[1]);

  // Write slot of this instruction taken
  always @(*) begin
    case (calc_insn_op)
      OP_FROM:        calc_port_taken = calc_slot_valid[VL_FP_CVT_LAT+1];
      OP_MUL:         calc_port_taken = calc_slot_valid[VL_FP_MUL_LAT+1];
      OP_ADD, OP_SUB: calc_port_taken = calc_slot_valid[VL_FP_ADD_LAT+1];
      OP_TOINT:       calc_port_taken = calc_slot_valid[VL_FP_INT_LAT+1];
      OP_LESS:        calc_port_taken = calc_slot_valid[1];
      default:        calc_port_taken = 1'b0;
    endcase
  end

  // Issue check, constants never pending
  assign calc_pending = {{(CALC_INDEX_N - CALC_NUM_REGS) {1'b0}}, calc_busy};
  assign calc_wait_a = calc_reads_a(calc_insn_op) && calc_pending[calc_insn_a];
  assign calc_wait_b = calc_reads_b(calc_insn_op) && calc_pending[calc_insn_b];
  assign calc_wait_d = calc_writes_reg(calc_insn_op) && calc_pending[calc_insn_d];
  assign calc_hold = calc_wait_a || calc_wait_b || calc_wait_d || calc_port_taken;
  assign calc_issue = (calc_state == CALC_RUN) && (calc_insn_op != OP_END) && !calc_hold;

  // Fetch and program end
  wire                   calc_enter = (calc_state == CALC_IDLE) && calc_start;
  wire [  CALC_PC_W-1:0] calc_fetch_pc = calc_enter ? calc_entry(calc_prog) : calc_pc;
  wire [CALC_INSN_W-1:0] calc_fetched;

  vl_cap_prog u_prog (
      .prog_pc  (calc_fetch_pc),
      .prog_insn(calc_fetched)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_state <= CALC_IDLE;
      calc_pc    <= {CALC_PC_W{1'b0}};
      calc_insn  <= {CALC_INSN_W{1'b0}};
      calc_done  <= 1'b0;
    end else begin
      calc_done <= 1'b0;
      if (calc_enter || calc_issue) begin
        calc_insn <= calc_fetched;
        calc_pc   <= calc_fetch_pc + 1'b1;
      end
      if (calc_enter) begin
        calc_state <= CALC_RUN;
      end else if ((calc_state == CALC_RUN) && (calc_insn_op == OP_END) && !(|calc_slot_valid)) begin
        calc_state <= CALC_IDLE;
        calc_done  <= 1'b1;
      end
    end
  end

  // Results in flight
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_slot_valid <= {CALC_SLOTS{1'b0}};
      for (slot = 0; slot < CALC_SLOTS; slot = slot + 1) begin
        calc_slot_op[slot]  <= OP_END;
        calc_slot_dst[slot] <= {CALC_DST_W{1'b0}};
      end
    end else begin
      calc_slot_valid <= {1'b0, calc_slot_valid[CALC_SLOTS-1:1]};
      for (slot = 0; slot < CALC_SLOTS - 1; slot = slot + 1) begin
        calc_slot_op[slot]  <= calc_slot_op[slot+1];
        calc_slot_dst[slot] <= calc_slot_dst[slot+1];
      end
      if (calc_issue) begin
        calc_slot_valid[calc_lat] <= 1'b1;
        calc_slot_op[calc_lat]    <= calc_insn_op;
        calc_slot_dst[calc_lat]   <= calc_insn_d;
      end
    end
  end

  // A busy bit clears one cycle ahead of its write, because the write stage
  // forwards the result to an instruction that issues in the same cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_busy <= {CALC_NUM_REGS{1'b0}};
    end else begin
      if (calc_due_reg) calc_busy[calc_slot_dst[1][CALC_REG_AW-1:0]] <= 1'b0;
      if (calc_issue && calc_writes_reg(calc_insn_op)) begin
        calc_busy[calc_insn_d[CALC_REG_AW-1:0]] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Operands
  // ===========================================================================
  reg [   VL_FP_W-1:0] calc_reg      [0:CALC_NUM_REGS-1];
  reg [   VL_FP_W-1:0] calc_opnd_a;
  reg [   VL_FP_W-1:0] calc_opnd_b;
  reg                  calc_opnd_sub;
  reg [CALC_INT_W-1:0] calc_opnd_int;

  function [VL_FP_W-1:0] calc_read;
    input [CALC_SRC_W-1:0] index;
    begin
      if (index >= CALC_CONST_BASE) calc_read = calc_const(index);
      else if (calc_write_reg && (index[CALC_REG_AW-1:0] == calc_write_dst[CALC_REG_AW-1:0]))
        calc_read = calc_result;
      else calc_read = calc_reg[index[CALC_REG_AW-1:0]];
    end
  endfunction

  function [CALC_INT_W-1:0] calc_int_operand;
    input [CALC_SRC_W-1:0] index;
    begin
      case (index)
        I_CORR_RE:  calc_int_operand = {{(CALC_INT_W - 32) {calc_corr_re[31]}}, calc_corr_re};
        I_CORR_IM:  calc_int_operand = {{(CALC_INT_W - 32) {calc_corr_im[31]}}, calc_corr_im};
        I_U_ENERGY: calc_int_operand = calc_u_energy;
        I_F_ENERGY: calc_int_operand = calc_f_energy;
        I_CORR_MIN: calc_int_operand = {{(CALC_INT_W - 16) {1'b0}}, calc_corr_min};
        I_AG_RE:    calc_int_operand = calc_ag_re;
        I_AG_IM:    calc_int_operand = calc_ag_im;
        I_BG:       calc_int_operand = calc_bg;
        I_GAIN_MIN: calc_int_operand = {{(CALC_INT_W - 8) {1'b0}}, calc_gain_min};
        I_GAIN_MAX: calc_int_operand = {{(CALC_INT_W - 8) {1'b0}}, calc_gain_max};
        I_MU:       calc_int_operand = {{(CALC_INT_W - 8) {1'b0}}, calc_mu};
        I_ENERGY:   calc_int_operand = calc_energy;
        I_DD:       calc_int_operand = calc_dd;
        I_GG:       calc_int_operand = calc_gg;
        I_UD_RE:    calc_int_operand = calc_ud_re;
        I_UD_IM:    calc_int_operand = calc_ud_im;
        I_UG_RE:    calc_int_operand = calc_ug_re;
        I_UG_IM:    calc_int_operand = calc_ug_im;
        I_DG_RE:    calc_int_operand = calc_dg_re;
        I_DG_IM:    calc_int_operand = calc_dg_im;
        I_DY_RE:    calc_int_operand = calc_dy_re;
        I_DY_IM:    calc_int_operand = calc_dy_im;
        I_GY_RE:    calc_int_operand = calc_gy_re;
        I_GY_IM:    calc_int_operand = calc_gy_im;
        I_TAU:      calc_int_operand = {{(CALC_INT_W - 16) {calc_tau[15]}}, calc_tau};
        default:    calc_int_operand = {CALC_INT_W{1'b0}};
      endcase
    end
  endfunction

  always @(posedge clk) begin
    if (calc_issue) begin
      calc_opnd_a   <= calc_read(calc_insn_a);
      calc_opnd_b   <= calc_read(calc_insn_b);
      calc_opnd_sub <= (calc_insn_op == OP_SUB);
      calc_opnd_int <= calc_int_operand(calc_insn_a);
    end
  end

  // ===========================================================================
  // Floating-point units
  // ===========================================================================
  wire [   VL_FP_W-1:0] calc_mul_y;
  wire [   VL_FP_W-1:0] calc_add_y;
  wire [   VL_FP_W-1:0] calc_cvt_y;
  wire [   VL_FP_W-1:0] calc_recip_y;
  wire [CALC_OUT_W-1:0] calc_int_y;

  vl_fp_mul u_mul (
      .clk (clk),
      .fp_a(calc_opnd_a),
      .fp_b(calc_opnd_b),
      .fp_y(calc_mul_y)
  );

  vl_fp_add u_add (
      .clk   (clk),
      .fp_a  (calc_opnd_a),
      .fp_b  (calc_opnd_b),
      .fp_sub(calc_opnd_sub),
      .fp_y  (calc_add_y)
  );

  vl_fp_from_int u_from_int (
      .clk   (clk),
      .fp_int(calc_opnd_int),
      .fp_y  (calc_cvt_y)
  );

  vl_fp_to_int u_to_int (
      .clk   (clk),
      .fp_a  (calc_opnd_a),
      .fp_int(calc_int_y)
  );

  vl_fp_recip u_recip (
      .clk (clk),
      .fp_a(calc_opnd_a),
      .fp_y(calc_recip_y)
  );

  // ===========================================================================
  // Results
  // ===========================================================================
  always @(*) begin
    case (calc_write_op)
      OP_FROM:        calc_result = calc_cvt_y;
      OP_MUL:         calc_result = calc_mul_y;
      OP_ADD, OP_SUB: calc_result = calc_add_y;
      default:        calc_result = calc_recip_y;
    endcase
  end

  always @(posedge clk) begin
    if (calc_write_reg) calc_reg[calc_write_dst[CALC_REG_AW-1:0]] <= calc_result;
  end

  // A compare takes the operand registers in the cycle after its issue.
  // Positive binary32 codes order like integers, which the compare relies on.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_taps      <= {CALC_NUM_TAPS * CALC_OUT_W{1'b0}};
      calc_gi_re     <= {CALC_OUT_W{1'b0}};
      calc_gi_im     <= {CALC_OUT_W{1'b0}};
      calc_gif_re    <= {CALC_OUT_W{1'b0}};
      calc_gif_im    <= {CALC_OUT_W{1'b0}};
      calc_step      <= {CALC_OUT_W{1'b0}};
      calc_corr_weak <= 1'b0;
      calc_gain_low  <= 1'b0;
      calc_gain_high <= 1'b0;
    end else if (calc_gi_take) begin
      calc_gi_re <= calc_gif_re;
      calc_gi_im <= calc_gif_im;
    end else if (calc_write && (calc_write_op == OP_TOINT)) begin
      case (calc_write_dst)
        D_TAP_M1: calc_taps[0*CALC_OUT_W+:CALC_OUT_W] <= calc_int_y;
        D_TAP_0:  calc_taps[1*CALC_OUT_W+:CALC_OUT_W] <= calc_int_y;
        D_TAP_1:  calc_taps[2*CALC_OUT_W+:CALC_OUT_W] <= calc_int_y;
        D_TAP_2:  calc_taps[3*CALC_OUT_W+:CALC_OUT_W] <= calc_int_y;
        D_GI_RE:  calc_gi_re <= calc_int_y;
        D_GI_IM:  calc_gi_im <= calc_int_y;
        D_STEP:   calc_step <= calc_int_y;
        D_GIF_RE: calc_gif_re <= calc_int_y;
        D_GIF_IM: calc_gif_im <= calc_int_y;
        default:  ;
      endcase
    end else if (calc_write && (calc_write_op == OP_LESS)) begin
      case (calc_write_dst)
        D_CORR_WEAK: calc_corr_weak <= (calc_opnd_a[VL_FP_W-2:0] < calc_opnd_b[VL_FP_W-2:0]);
        D_GAIN_LOW:  calc_gain_low <= (calc_opnd_a[VL_FP_W-2:0] < calc_opnd_b[VL_FP_W-2:0]);
        D_GAIN_HIGH: calc_gain_high <= (calc_opnd_a[VL_FP_W-2:0] < calc_opnd_b[VL_FP_W-2:0]);
        default:     ;
      endcase
    end
  end

  // gi against gi_f of the final y, one LSB allowed per component. The
  // flag is registered to keep the compare off the sequence logic. The
  // program ends one cycle after its last write, so the flag is updated on
  // the edge that raises calc_done.
  wire signed [CALC_OUT_W-1:0] calc_gi_re_w;
  wire signed [CALC_OUT_W-1:0] calc_gi_im_w;
  wire signed [CALC_OUT_W-1:0] calc_gif_re_w;
  wire signed [CALC_OUT_W-1:0] calc_gif_im_w;
  wire signed [  CALC_OUT_W:0] calc_gi_diff_re;
  wire signed [  CALC_OUT_W:0] calc_gi_diff_im;

  assign calc_gi_re_w = calc_gi_re;
  assign calc_gi_im_w = calc_gi_im;
  assign calc_gif_re_w = calc_gif_re;
  assign calc_gif_im_w = calc_gif_im;
  assign calc_gi_diff_re = calc_gif_re_w - calc_gi_re_w;
  assign calc_gi_diff_im = calc_gif_im_w - calc_gi_im_w;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_gi_miss <= 1'b0;
    end else begin
      calc_gi_miss <= (calc_gi_diff_re > 1) || (calc_gi_diff_re < -1) ||
          (calc_gi_diff_im > 1) || (calc_gi_diff_im < -1);
    end
  end

  assign calc_energy_fp = calc_reg[R_ENERGY[CALC_REG_AW-1:0]];
  assign calc_power_fp  = calc_reg[R_POWER[CALC_REG_AW-1:0]];

endmodule
