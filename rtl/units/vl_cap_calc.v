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

  // ===========================================================================
  // Programs
  // ===========================================================================
  localparam [2:0] CALC_PROG_CORR = 3'd0;
  localparam [2:0] CALC_PROG_TAPS = 3'd1;
  localparam [2:0] CALC_PROG_GAIN = 3'd2;
  localparam [2:0] CALC_PROG_POWER = 3'd3;
  localparam [2:0] CALC_PROG_STEP = 3'd4;

  localparam integer CALC_PC_W = 8;
  localparam [CALC_PC_W-1:0] CALC_ENTRY_CORR = 8'd0;
  localparam [CALC_PC_W-1:0] CALC_ENTRY_TAPS = 8'd13;
  localparam [CALC_PC_W-1:0] CALC_ENTRY_GAIN = 8'd34;
  localparam [CALC_PC_W-1:0] CALC_ENTRY_POWER = 8'd67;
  localparam [CALC_PC_W-1:0] CALC_ENTRY_STEP = 8'd83;

  // ---------------------------------------------------------------------------
  // Instruction fields: op, a, b, d
  // ---------------------------------------------------------------------------
  localparam integer CALC_OP_W = 3;
  localparam integer CALC_SRC_W = 5;
  localparam integer CALC_DST_W = 5;
  localparam integer CALC_INSN_W = CALC_OP_W + 2 * CALC_SRC_W + CALC_DST_W;

  localparam [CALC_OP_W-1:0] OP_END = 3'd0;
  localparam [CALC_OP_W-1:0] OP_FROM = 3'd1;  // d = float(integer operand a)
  localparam [CALC_OP_W-1:0] OP_MUL = 3'd2;
  localparam [CALC_OP_W-1:0] OP_ADD = 3'd3;
  localparam [CALC_OP_W-1:0] OP_SUB = 3'd4;
  localparam [CALC_OP_W-1:0] OP_RECIP = 3'd5;
  localparam [CALC_OP_W-1:0] OP_TOINT = 3'd6;  // integer result d = round(a)
  localparam [CALC_OP_W-1:0] OP_LESS = 3'd7;  // flag d = a < b, both positive

  // Registers 0 to 15, constants from 16
  localparam [CALC_SRC_W-1:0] R0 = 5'd0;
  localparam [CALC_SRC_W-1:0] R1 = 5'd1;
  localparam [CALC_SRC_W-1:0] R2 = 5'd2;
  localparam [CALC_SRC_W-1:0] R3 = 5'd3;
  localparam [CALC_SRC_W-1:0] R4 = 5'd4;
  localparam [CALC_SRC_W-1:0] R5 = 5'd5;
  localparam [CALC_SRC_W-1:0] R6 = 5'd6;
  localparam [CALC_SRC_W-1:0] R7 = 5'd7;
  localparam [CALC_SRC_W-1:0] R8 = 5'd8;
  localparam [CALC_SRC_W-1:0] R9 = 5'd9;
  localparam [CALC_SRC_W-1:0] R10 = 5'd10;
  localparam [CALC_SRC_W-1:0] R11 = 5'd11;
  localparam [CALC_SRC_W-1:0] R12 = 5'd12;
  localparam [CALC_SRC_W-1:0] R13 = 5'd13;
  localparam [CALC_SRC_W-1:0] R14 = 5'd14;
  localparam [CALC_SRC_W-1:0] K_ONE = 5'd16;
  localparam [CALC_SRC_W-1:0] K_TWO = 5'd17;
  localparam [CALC_SRC_W-1:0] K_MU_LSB = 5'd18;
  localparam [CALC_SRC_W-1:0] K_Q14 = 5'd19;
  localparam [CALC_SRC_W-1:0] K_NEG_Q14 = 5'd20;
  localparam [CALC_SRC_W-1:0] K_HALF_Q14 = 5'd21;
  localparam [CALC_SRC_W-1:0] K_NEG_HALF_Q14 = 5'd22;
  localparam [CALC_SRC_W-1:0] K_SIXTH_Q14 = 5'd23;
  localparam [CALC_SRC_W-1:0] K_NEG_SIXTH_Q14 = 5'd24;
  localparam [CALC_SRC_W-1:0] K_GAIN_SCALE = 5'd25;
  localparam [CALC_SRC_W-1:0] K_CORR_SCALE = 5'd26;
  localparam [CALC_SRC_W-1:0] K_NEG_STEP_SCALE = 5'd27;

  localparam [CALC_SRC_W-1:0] R_ENERGY = R6;
  localparam [CALC_SRC_W-1:0] R_POWER = R7;

  localparam integer CALC_NUM_REGS = 16;
  localparam integer CALC_REG_AW = 4;
  localparam [CALC_SRC_W-1:0] CALC_CONST_BASE = 5'd16;

  // Integer operands
  localparam [CALC_SRC_W-1:0] I_CORR_RE = 5'd0;
  localparam [CALC_SRC_W-1:0] I_CORR_IM = 5'd1;
  localparam [CALC_SRC_W-1:0] I_U_ENERGY = 5'd2;
  localparam [CALC_SRC_W-1:0] I_F_ENERGY = 5'd3;
  localparam [CALC_SRC_W-1:0] I_CORR_MIN = 5'd4;
  localparam [CALC_SRC_W-1:0] I_AG_RE = 5'd5;
  localparam [CALC_SRC_W-1:0] I_AG_IM = 5'd6;
  localparam [CALC_SRC_W-1:0] I_BG = 5'd7;
  localparam [CALC_SRC_W-1:0] I_GAIN_MIN = 5'd8;
  localparam [CALC_SRC_W-1:0] I_GAIN_MAX = 5'd9;
  localparam [CALC_SRC_W-1:0] I_MU = 5'd10;
  localparam [CALC_SRC_W-1:0] I_ENERGY = 5'd11;
  localparam [CALC_SRC_W-1:0] I_DD = 5'd12;
  localparam [CALC_SRC_W-1:0] I_GG = 5'd13;
  localparam [CALC_SRC_W-1:0] I_UD_RE = 5'd14;
  localparam [CALC_SRC_W-1:0] I_UD_IM = 5'd15;
  localparam [CALC_SRC_W-1:0] I_UG_RE = 5'd16;
  localparam [CALC_SRC_W-1:0] I_UG_IM = 5'd17;
  localparam [CALC_SRC_W-1:0] I_DG_RE = 5'd18;
  localparam [CALC_SRC_W-1:0] I_DG_IM = 5'd19;
  localparam [CALC_SRC_W-1:0] I_DY_RE = 5'd20;
  localparam [CALC_SRC_W-1:0] I_DY_IM = 5'd21;
  localparam [CALC_SRC_W-1:0] I_GY_RE = 5'd22;
  localparam [CALC_SRC_W-1:0] I_GY_IM = 5'd23;
  localparam [CALC_SRC_W-1:0] I_TAU = 5'd24;

  // Integer results and flags
  localparam [CALC_DST_W-1:0] D_TAP_M1 = 5'd0;
  localparam [CALC_DST_W-1:0] D_TAP_0 = 5'd1;
  localparam [CALC_DST_W-1:0] D_TAP_1 = 5'd2;
  localparam [CALC_DST_W-1:0] D_TAP_2 = 5'd3;
  localparam [CALC_DST_W-1:0] D_GI_RE = 5'd4;
  localparam [CALC_DST_W-1:0] D_GI_IM = 5'd5;
  localparam [CALC_DST_W-1:0] D_STEP = 5'd6;
  localparam [CALC_DST_W-1:0] D_GIF_RE = 5'd7;
  localparam [CALC_DST_W-1:0] D_GIF_IM = 5'd8;
  localparam [CALC_DST_W-1:0] D_CORR_WEAK = 5'd0;
  localparam [CALC_DST_W-1:0] D_GAIN_LOW = 5'd1;
  localparam [CALC_DST_W-1:0] D_GAIN_HIGH = 5'd2;

  localparam [CALC_SRC_W-1:0] NONE = 5'd0;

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

  // ---------------------------------------------------------------------------
  // Program store
  // ---------------------------------------------------------------------------
  // Rows stand in issue order, with independent terms interleaved to cover
  // the unit latencies. Every operation keeps its operands, their order and
  // its rounding, so each result is the one that row order gives.
  function [CALC_INSN_W-1:0] calc_rom;
    input [CALC_PC_W-1:0] pc;
    begin
      case (pc)
        // |c|^2 * 65536 < CORR_MIN * Bu * Ef
        8'd0:  calc_rom = {OP_FROM, I_CORR_RE, NONE, R0};
        8'd1:  calc_rom = {OP_FROM, I_CORR_IM, NONE, R1};
        8'd2:  calc_rom = {OP_FROM, I_U_ENERGY, NONE, R2};
        8'd3:  calc_rom = {OP_FROM, I_F_ENERGY, NONE, R3};
        8'd4:  calc_rom = {OP_MUL, R0, R0, R4};
        8'd5:  calc_rom = {OP_MUL, R1, R1, R0};
        8'd6:  calc_rom = {OP_MUL, R2, R3, R1};
        8'd7:  calc_rom = {OP_FROM, I_CORR_MIN, NONE, R2};
        8'd8:  calc_rom = {OP_ADD, R4, R0, R3};
        8'd9:  calc_rom = {OP_MUL, R1, R2, R0};
        8'd10: calc_rom = {OP_MUL, R3, K_CORR_SCALE, R1};
        8'd11: calc_rom = {OP_LESS, R1, R0, D_CORR_WEAK};
        8'd12: calc_rom = {OP_END, NONE, NONE, NONE};

        // Lagrange taps of mu, Q2.14
        8'd13: calc_rom = {OP_FROM, I_MU, NONE, R0};
        8'd14: calc_rom = {OP_MUL, R0, K_MU_LSB, R1};
        8'd15: calc_rom = {OP_ADD, R1, K_ONE, R0};
        8'd16: calc_rom = {OP_SUB, R1, K_ONE, R2};
        8'd17: calc_rom = {OP_SUB, R1, K_TWO, R3};
        8'd18: calc_rom = {OP_MUL, R0, R1, R6};
        8'd19: calc_rom = {OP_MUL, R0, R2, R5};
        8'd20: calc_rom = {OP_MUL, R1, R2, R4};
        8'd21: calc_rom = {OP_MUL, R6, R2, R0};
        8'd22: calc_rom = {OP_MUL, R5, R3, R1};
        8'd23: calc_rom = {OP_MUL, R4, R3, R2};
        8'd24: calc_rom = {OP_MUL, R6, R3, R7};
        8'd25: calc_rom = {OP_MUL, R0, K_SIXTH_Q14, R6};
        8'd26: calc_rom = {OP_MUL, R1, K_HALF_Q14, R5};
        8'd27: calc_rom = {OP_MUL, R2, K_NEG_SIXTH_Q14, R4};
        8'd28: calc_rom = {OP_MUL, R7, K_NEG_HALF_Q14, R0};
        8'd29: calc_rom = {OP_TOINT, R6, NONE, D_TAP_2};
        8'd30: calc_rom = {OP_TOINT, R5, NONE, D_TAP_0};
        8'd31: calc_rom = {OP_TOINT, R4, NONE, D_TAP_M1};
        8'd32: calc_rom = {OP_TOINT, R0, NONE, D_TAP_1};
        8'd33: calc_rom = {OP_END, NONE, NONE, NONE};

        // A = Ag - tau v2 is the gain product moved to the final delay.
        // gi = Bg * conj(A) / |A|^2, then |A| * 64 against GAIN_MIN and
        // GAIN_MAX times Bg, squared.
        8'd34: calc_rom = {OP_FROM, I_TAU, NONE, R3};
        8'd35: calc_rom = {OP_FROM, I_DY_RE, NONE, R4};
        8'd36: calc_rom = {OP_FROM, I_DY_IM, NONE, R0};
        8'd37: calc_rom = {OP_FROM, I_AG_RE, NONE, R1};
        8'd38: calc_rom = {OP_MUL, R3, K_MU_LSB, R2};  // tau
        8'd39: calc_rom = {OP_FROM, I_AG_IM, NONE, R3};
        8'd40: calc_rom = {OP_FROM, I_BG, NONE, R5};
        8'd41: calc_rom = {OP_MUL, R4, R2, R6};
        8'd42: calc_rom = {OP_MUL, R0, R2, R4};
        8'd43: calc_rom = {OP_FROM, I_GAIN_MIN, NONE, R0};
        8'd44: calc_rom = {OP_MUL, R5, R5, R2};  // Bg^2
        8'd45: calc_rom = {OP_FROM, I_GAIN_MAX, NONE, R7};
        8'd46: calc_rom = {OP_MUL, R0, R0, R8};
        8'd47: calc_rom = {OP_SUB, R1, R6, R0};  // Re A
        8'd48: calc_rom = {OP_SUB, R3, R4, R1};  // Im A
        8'd49: calc_rom = {OP_MUL, R7, R7, R6};
        8'd50: calc_rom = {OP_MUL, R8, R2, R3};
        8'd51: calc_rom = {OP_MUL, R0, R0, R4};
        8'd52: calc_rom = {OP_MUL, R1, R1, R7};
        8'd53: calc_rom = {OP_MUL, R6, R2, R8};
        8'd54: calc_rom = {OP_ADD, R4, R7, R2};  // |A|^2
        8'd55: calc_rom = {OP_RECIP, R2, NONE, R4};
        8'd56: calc_rom = {OP_MUL, R2, K_GAIN_SCALE, R6};
        8'd57: calc_rom = {OP_LESS, R6, R3, D_GAIN_LOW};
        8'd58: calc_rom = {OP_LESS, R8, R6, D_GAIN_HIGH};
        8'd59: calc_rom = {OP_MUL, R4, R5, R2};  // Bg / |A|^2
        8'd60: calc_rom = {OP_MUL, R2, K_Q14, R5};
        8'd61: calc_rom = {OP_MUL, R2, K_NEG_Q14, R3};
        8'd62: calc_rom = {OP_MUL, R5, R0, R2};
        8'd63: calc_rom = {OP_MUL, R3, R1, R5};
        8'd64: calc_rom = {OP_TOINT, R2, NONE, D_GI_RE};
        8'd65: calc_rom = {OP_TOINT, R5, NONE, D_GI_IM};
        8'd66: calc_rom = {OP_END, NONE, NONE, NONE};

        // E and P, exact integers to binary32, and gi_f = P conj(Ag) / |Ag|^2
        // of the final y in the order of gi
        8'd67: calc_rom = {OP_FROM, I_AG_RE, NONE, R0};
        8'd68: calc_rom = {OP_FROM, I_AG_IM, NONE, R1};
        8'd69: calc_rom = {OP_FROM, I_BG, NONE, R_POWER};
        8'd70: calc_rom = {OP_FROM, I_ENERGY, NONE, R_ENERGY};
        8'd71: calc_rom = {OP_MUL, R0, R0, R3};
        8'd72: calc_rom = {OP_MUL, R1, R1, R4};
        8'd73: calc_rom = {OP_ADD, R3, R4, R2};  // |Ag|^2
        8'd74: calc_rom = {OP_RECIP, R2, NONE, R4};
        8'd75: calc_rom = {OP_MUL, R4, R_POWER, R2};  // P / |Ag|^2
        8'd76: calc_rom = {OP_MUL, R2, K_Q14, R5};
        8'd77: calc_rom = {OP_MUL, R2, K_NEG_Q14, R3};
        8'd78: calc_rom = {OP_MUL, R5, R0, R2};
        8'd79: calc_rom = {OP_MUL, R3, R1, R5};
        8'd80: calc_rom = {OP_TOINT, R2, NONE, D_GIF_RE};
        8'd81: calc_rom = {OP_TOINT, R5, NONE, D_GIF_IM};
        8'd82: calc_rom = {OP_END, NONE, NONE, NONE};

        // Delay step of the fit y = G u + H du + K g with g eliminated first:
        //   q = 1/(Q+1), s11 = P - |b|^2 q, r = 1/(D - |c|^2 q + 1)
        //   w = v3 q, s = r (a - q b conj(c))
        //   w1 = v1 - b w, w2 = v2 - c w
        //   m = w1 - s w2, n = s11 r w2 - conj(s) w1
        //   step = -256 Re(n conj(m)) / |m|^2
        8'd83:   calc_rom = {OP_FROM, I_GG, NONE, R0};
        8'd84:   calc_rom = {OP_FROM, I_DG_IM, NONE, R4};
        8'd85:   calc_rom = {OP_FROM, I_DG_RE, NONE, R3};
        8'd86:   calc_rom = {OP_FROM, I_DD, NONE, R7};
        8'd87:   calc_rom = {OP_ADD, R0, K_ONE, R1};
        8'd88:   calc_rom = {OP_MUL, R4, R4, R0};
        8'd89:   calc_rom = {OP_MUL, R3, R3, R6};
        8'd90:   calc_rom = {OP_FROM, I_UG_IM, NONE, R2};
        8'd91:   calc_rom = {OP_RECIP, R1, NONE, R5};  // q
        8'd92:   calc_rom = {OP_FROM, I_UG_RE, NONE, R1};
        8'd93:   calc_rom = {OP_ADD, R6, R0, R8};
        8'd94:   calc_rom = {OP_MUL, R2, R3, R10};
        8'd95:   calc_rom = {OP_MUL, R2, R4, R0};
        8'd96:   calc_rom = {OP_MUL, R1, R3, R9};
        8'd97:   calc_rom = {OP_MUL, R1, R4, R11};
        8'd98:   calc_rom = {OP_FROM, I_GY_IM, NONE, R6};
        8'd99:   calc_rom = {OP_FROM, I_GY_RE, NONE, R12};
        8'd100:  calc_rom = {OP_ADD, R9, R0, R13};
        8'd101:  calc_rom = {OP_SUB, R10, R11, R0};
        8'd102:  calc_rom = {OP_FROM, I_UD_IM, NONE, R11};
        8'd103:  calc_rom = {OP_FROM, I_UD_RE, NONE, R9};
        8'd104:  calc_rom = {OP_MUL, R8, R5, R10};
        8'd105:  calc_rom = {OP_MUL, R6, R5, R8};  // Im w
        8'd106:  calc_rom = {OP_MUL, R12, R5, R6};  // Re w
        8'd107:  calc_rom = {OP_MUL, R13, R5, R12};
        8'd108:  calc_rom = {OP_MUL, R0, R5, R13};
        8'd109:  calc_rom = {OP_SUB, R7, R10, R0};
        8'd110:  calc_rom = {OP_MUL, R4, R8, R7};
        8'd111:  calc_rom = {OP_MUL, R4, R6, R10};
        8'd112:  calc_rom = {OP_MUL, R3, R8, R4};
        8'd113:  calc_rom = {OP_SUB, R9, R12, R14};
        8'd114:  calc_rom = {OP_MUL, R3, R6, R9};
        8'd115:  calc_rom = {OP_SUB, R11, R13, R3};
        8'd116:  calc_rom = {OP_ADD, R0, K_ONE, R11};
        8'd117:  calc_rom = {OP_MUL, R2, R8, R12};
        8'd118:  calc_rom = {OP_MUL, R2, R6, R13};
        8'd119:  calc_rom = {OP_ADD, R4, R10, R0};
        8'd120:  calc_rom = {OP_MUL, R1, R8, R4};
        8'd121:  calc_rom = {OP_SUB, R9, R7, R8};
        8'd122:  calc_rom = {OP_MUL, R1, R6, R7};
        8'd123:  calc_rom = {OP_RECIP, R11, NONE, R6};  // r
        8'd124:  calc_rom = {OP_MUL, R1, R1, R9};
        8'd125:  calc_rom = {OP_MUL, R2, R2, R1};
        8'd126:  calc_rom = {OP_FROM, I_DY_RE, NONE, R2};
        8'd127:  calc_rom = {OP_ADD, R4, R13, R10};
        8'd128:  calc_rom = {OP_FROM, I_DY_IM, NONE, R4};
        8'd129:  calc_rom = {OP_SUB, R2, R8, R11};  // Re w2
        8'd130:  calc_rom = {OP_FROM, I_AG_IM, NONE, R13};
        8'd131:  calc_rom = {OP_ADD, R9, R1, R2};
        8'd132:  calc_rom = {OP_SUB, R4, R0, R1};  // Im w2
        8'd133:  calc_rom = {OP_FROM, I_AG_RE, NONE, R0};
        8'd134:  calc_rom = {OP_SUB, R7, R12, R4};
        8'd135:  calc_rom = {OP_SUB, R13, R10, R12};  // Im w1
        8'd136:  calc_rom = {OP_FROM, I_BG, NONE, R7};
        8'd137:  calc_rom = {OP_MUL, R2, R5, R8};
        8'd138:  calc_rom = {OP_SUB, R0, R4, R2};  // Re w1
        8'd139:  calc_rom = {OP_SUB, R7, R8, R5};  // s11
        8'd140:  calc_rom = {OP_MUL, R3, R6, R10};  // Im s
        8'd141:  calc_rom = {OP_MUL, R14, R6, R9};  // Re s
        8'd142:  calc_rom = {OP_MUL, R5, R6, R0};  // s11 r
        8'd143:  calc_rom = {OP_MUL, R10, R1, R4};
        8'd144:  calc_rom = {OP_MUL, R9, R1, R3};
        8'd145:  calc_rom = {OP_MUL, R10, R11, R7};
        8'd146:  calc_rom = {OP_MUL, R9, R11, R5};
        8'd147:  calc_rom = {OP_MUL, R10, R12, R8};
        8'd148:  calc_rom = {OP_MUL, R9, R2, R6};
        8'd149:  calc_rom = {OP_MUL, R10, R2, R13};
        8'd150:  calc_rom = {OP_MUL, R9, R12, R10};
        8'd151:  calc_rom = {OP_MUL, R0, R11, R9};
        8'd152:  calc_rom = {OP_ADD, R3, R7, R11};
        8'd153:  calc_rom = {OP_SUB, R5, R4, R3};
        8'd154:  calc_rom = {OP_MUL, R0, R1, R4};
        8'd155:  calc_rom = {OP_ADD, R6, R8, R7};
        8'd156:  calc_rom = {OP_SUB, R10, R13, R8};
        8'd157:  calc_rom = {OP_SUB, R12, R11, R0};  // Im m
        8'd158:  calc_rom = {OP_SUB, R2, R3, R1};  // Re m
        8'd159:  calc_rom = {OP_SUB, R9, R7, R2};  // Re n
        8'd160:  calc_rom = {OP_SUB, R4, R8, R3};  // Im n
        8'd161:  calc_rom = {OP_MUL, R0, R0, R4};
        8'd162:  calc_rom = {OP_MUL, R1, R1, R5};
        8'd163:  calc_rom = {OP_MUL, R2, R1, R7};
        8'd164:  calc_rom = {OP_MUL, R3, R0, R8};
        8'd165:  calc_rom = {OP_ADD, R5, R4, R3};  // |m|^2
        8'd166:  calc_rom = {OP_ADD, R7, R8, R0};  // Re(n conj(m))
        8'd167:  calc_rom = {OP_RECIP, R3, NONE, R1};
        8'd168:  calc_rom = {OP_MUL, R0, R1, R7};
        8'd169:  calc_rom = {OP_MUL, R7, K_NEG_STEP_SCALE, R0};
        8'd170:  calc_rom = {OP_TOINT, R0, NONE, D_STEP};
        8'd171:  calc_rom = {OP_END, NONE, NONE, NONE};
        default: calc_rom = {OP_END, NONE, NONE, NONE};
      endcase
    end
  endfunction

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
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_state <= CALC_IDLE;
      calc_pc    <= {CALC_PC_W{1'b0}};
      calc_insn  <= {CALC_INSN_W{1'b0}};
      calc_done  <= 1'b0;
    end else begin
      calc_done <= 1'b0;
      if ((calc_state == CALC_IDLE) && calc_start) begin
        calc_state <= CALC_RUN;
        calc_insn  <= calc_rom(calc_entry(calc_prog));
        calc_pc    <= calc_entry(calc_prog) + 1'b1;
      end else if (calc_issue) begin
        calc_insn <= calc_rom(calc_pc);
        calc_pc   <= calc_pc + 1'b1;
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
