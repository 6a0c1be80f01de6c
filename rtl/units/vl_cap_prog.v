// ============================================================================
// vl_cap_prog.v : program store of the capture sequencer
// ============================================================================
module vl_cap_prog (
    input  wire [ 7:0] prog_pc,
    output reg  [17:0] prog_insn
);

  `include "vl_cap_calc_defs.vh"

  // Rows stand in issue order, with independent terms interleaved to cover
  // the unit latencies. Every operation keeps its operands, their order and
  // its rounding, so each result is the one that row order gives.
  always @(*) begin
    case (prog_pc)
      // |c|^2 * 65536 < CORR_MIN * Bu * Ef
      8'd0:  prog_insn = {OP_FROM, I_CORR_RE, NONE, R0};
      8'd1:  prog_insn = {OP_FROM, I_CORR_IM, NONE, R1};
      8'd2:  prog_insn = {OP_FROM, I_U_ENERGY, NONE, R2};
      8'd3:  prog_insn = {OP_FROM, I_F_ENERGY, NONE, R3};
      8'd4:  prog_insn = {OP_MUL, R0, R0, R4};
      8'd5:  prog_insn = {OP_MUL, R1, R1, R0};
      8'd6:  prog_insn = {OP_MUL, R2, R3, R1};
      8'd7:  prog_insn = {OP_FROM, I_CORR_MIN, NONE, R2};
      8'd8:  prog_insn = {OP_ADD, R4, R0, R3};
      8'd9:  prog_insn = {OP_MUL, R1, R2, R0};
      8'd10: prog_insn = {OP_MUL, R3, K_CORR_SCALE, R1};
      8'd11: prog_insn = {OP_LESS, R1, R0, D_CORR_WEAK};
      8'd12: prog_insn = {OP_END, NONE, NONE, NONE};

      // Lagrange taps of mu, Q2.14
      8'd13: prog_insn = {OP_FROM, I_MU, NONE, R0};
      8'd14: prog_insn = {OP_MUL, R0, K_MU_LSB, R1};
      8'd15: prog_insn = {OP_ADD, R1, K_ONE, R0};
      8'd16: prog_insn = {OP_SUB, R1, K_ONE, R2};
      8'd17: prog_insn = {OP_SUB, R1, K_TWO, R3};
      8'd18: prog_insn = {OP_MUL, R0, R1, R6};
      8'd19: prog_insn = {OP_MUL, R0, R2, R5};
      8'd20: prog_insn = {OP_MUL, R1, R2, R4};
      8'd21: prog_insn = {OP_MUL, R6, R2, R0};
      8'd22: prog_insn = {OP_MUL, R5, R3, R1};
      8'd23: prog_insn = {OP_MUL, R4, R3, R2};
      8'd24: prog_insn = {OP_MUL, R6, R3, R7};
      8'd25: prog_insn = {OP_MUL, R0, K_SIXTH_Q14, R6};
      8'd26: prog_insn = {OP_MUL, R1, K_HALF_Q14, R5};
      8'd27: prog_insn = {OP_MUL, R2, K_NEG_SIXTH_Q14, R4};
      8'd28: prog_insn = {OP_MUL, R7, K_NEG_HALF_Q14, R0};
      8'd29: prog_insn = {OP_TOINT, R6, NONE, D_TAP_2};
      8'd30: prog_insn = {OP_TOINT, R5, NONE, D_TAP_0};
      8'd31: prog_insn = {OP_TOINT, R4, NONE, D_TAP_M1};
      8'd32: prog_insn = {OP_TOINT, R0, NONE, D_TAP_1};
      8'd33: prog_insn = {OP_END, NONE, NONE, NONE};

      // A = Ag - tau v2 is the gain product moved to the final delay.
      // gi = Bg * conj(A) / |A|^2, then |A| * 64 against GAIN_MIN and
      // GAIN_MAX times Bg, squared.
      8'd34: prog_insn = {OP_FROM, I_TAU, NONE, R3};
      8'd35: prog_insn = {OP_FROM, I_DY_RE, NONE, R4};
      8'd36: prog_insn = {OP_FROM, I_DY_IM, NONE, R0};
      8'd37: prog_insn = {OP_FROM, I_AG_RE, NONE, R1};
      8'd38: prog_insn = {OP_MUL, R3, K_MU_LSB, R2};  // tau
      8'd39: prog_insn = {OP_FROM, I_AG_IM, NONE, R3};
      8'd40: prog_insn = {OP_FROM, I_BG, NONE, R5};
      8'd41: prog_insn = {OP_MUL, R4, R2, R6};
      8'd42: prog_insn = {OP_MUL, R0, R2, R4};
      8'd43: prog_insn = {OP_FROM, I_GAIN_MIN, NONE, R0};
      8'd44: prog_insn = {OP_MUL, R5, R5, R2};  // Bg^2
      8'd45: prog_insn = {OP_FROM, I_GAIN_MAX, NONE, R7};
      8'd46: prog_insn = {OP_MUL, R0, R0, R8};
      8'd47: prog_insn = {OP_SUB, R1, R6, R0};  // Re A
      8'd48: prog_insn = {OP_SUB, R3, R4, R1};  // Im A
      8'd49: prog_insn = {OP_MUL, R7, R7, R6};
      8'd50: prog_insn = {OP_MUL, R8, R2, R3};
      8'd51: prog_insn = {OP_MUL, R0, R0, R4};
      8'd52: prog_insn = {OP_MUL, R1, R1, R7};
      8'd53: prog_insn = {OP_MUL, R6, R2, R8};
      8'd54: prog_insn = {OP_ADD, R4, R7, R2};  // |A|^2
      8'd55: prog_insn = {OP_RECIP, R2, NONE, R4};
      8'd56: prog_insn = {OP_MUL, R2, K_GAIN_SCALE, R6};
      8'd57: prog_insn = {OP_LESS, R6, R3, D_GAIN_LOW};
      8'd58: prog_insn = {OP_LESS, R8, R6, D_GAIN_HIGH};
      8'd59: prog_insn = {OP_MUL, R4, R5, R2};  // Bg / |A|^2
      8'd60: prog_insn = {OP_MUL, R2, K_Q14, R5};
      8'd61: prog_insn = {OP_MUL, R2, K_NEG_Q14, R3};
      8'd62: prog_insn = {OP_MUL, R5, R0, R2};
      8'd63: prog_insn = {OP_MUL, R3, R1, R5};
      8'd64: prog_insn = {OP_TOINT, R2, NONE, D_GI_RE};
      8'd65: prog_insn = {OP_TOINT, R5, NONE, D_GI_IM};
      8'd66: prog_insn = {OP_END, NONE, NONE, NONE};

      // E and P, exact integers to binary32, and gi_f = P conj(Ag) / |Ag|^2
      // of the final y in the order of gi
      8'd67: prog_insn = {OP_FROM, I_AG_RE, NONE, R0};
      8'd68: prog_insn = {OP_FROM, I_AG_IM, NONE, R1};
      8'd69: prog_insn = {OP_FROM, I_BG, NONE, R_POWER};
      8'd70: prog_insn = {OP_FROM, I_ENERGY, NONE, R_ENERGY};
      8'd71: prog_insn = {OP_MUL, R0, R0, R3};
      8'd72: prog_insn = {OP_MUL, R1, R1, R4};
      8'd73: prog_insn = {OP_ADD, R3, R4, R2};  // |Ag|^2
      8'd74: prog_insn = {OP_RECIP, R2, NONE, R4};
      8'd75: prog_insn = {OP_MUL, R4, R_POWER, R2};  // P / |Ag|^2
      8'd76: prog_insn = {OP_MUL, R2, K_Q14, R5};
      8'd77: prog_insn = {OP_MUL, R2, K_NEG_Q14, R3};
      8'd78: prog_insn = {OP_MUL, R5, R0, R2};
      8'd79: prog_insn = {OP_MUL, R3, R1, R5};
      8'd80: prog_insn = {OP_TOINT, R2, NONE, D_GIF_RE};
      8'd81: prog_insn = {OP_TOINT, R5, NONE, D_GIF_IM};
      8'd82: prog_insn = {OP_END, NONE, NONE, NONE};

      // Delay step of the fit y = G u + H du + K g with g eliminated first:
      //   q = 1/(Q+1), s11 = P - |b|^2 q, r = 1/(D - |c|^2 q + 1)
      //   w = v3 q, s = r (a - q b conj(c))
      //   w1 = v1 - b w, w2 = v2 - c w
      //   m = w1 - s w2, n = s11 r w2 - conj(s) w1
      //   step = -256 Re(n conj(m)) / |m|^2
      8'd83:   prog_insn = {OP_FROM, I_GG, NONE, R0};
      8'd84:   prog_insn = {OP_FROM, I_DG_IM, NONE, R4};
      8'd85:   prog_insn = {OP_FROM, I_DG_RE, NONE, R3};
      8'd86:   prog_insn = {OP_FROM, I_DD, NONE, R7};
      8'd87:   prog_insn = {OP_ADD, R0, K_ONE, R1};
      8'd88:   prog_insn = {OP_MUL, R4, R4, R0};
      8'd89:   prog_insn = {OP_MUL, R3, R3, R6};
      8'd90:   prog_insn = {OP_FROM, I_UG_IM, NONE, R2};
      8'd91:   prog_insn = {OP_RECIP, R1, NONE, R5};  // q
      8'd92:   prog_insn = {OP_FROM, I_UG_RE, NONE, R1};
      8'd93:   prog_insn = {OP_ADD, R6, R0, R8};
      8'd94:   prog_insn = {OP_MUL, R2, R3, R10};
      8'd95:   prog_insn = {OP_MUL, R2, R4, R0};
      8'd96:   prog_insn = {OP_MUL, R1, R3, R9};
      8'd97:   prog_insn = {OP_MUL, R1, R4, R11};
      8'd98:   prog_insn = {OP_FROM, I_GY_IM, NONE, R6};
      8'd99:   prog_insn = {OP_FROM, I_GY_RE, NONE, R12};
      8'd100:  prog_insn = {OP_ADD, R9, R0, R13};
      8'd101:  prog_insn = {OP_SUB, R10, R11, R0};
      8'd102:  prog_insn = {OP_FROM, I_UD_IM, NONE, R11};
      8'd103:  prog_insn = {OP_FROM, I_UD_RE, NONE, R9};
      8'd104:  prog_insn = {OP_MUL, R8, R5, R10};
      8'd105:  prog_insn = {OP_MUL, R6, R5, R8};  // Im w
      8'd106:  prog_insn = {OP_MUL, R12, R5, R6};  // Re w
      8'd107:  prog_insn = {OP_MUL, R13, R5, R12};
      8'd108:  prog_insn = {OP_MUL, R0, R5, R13};
      8'd109:  prog_insn = {OP_SUB, R7, R10, R0};
      8'd110:  prog_insn = {OP_MUL, R4, R8, R7};
      8'd111:  prog_insn = {OP_MUL, R4, R6, R10};
      8'd112:  prog_insn = {OP_MUL, R3, R8, R4};
      8'd113:  prog_insn = {OP_SUB, R9, R12, R14};
      8'd114:  prog_insn = {OP_MUL, R3, R6, R9};
      8'd115:  prog_insn = {OP_SUB, R11, R13, R3};
      8'd116:  prog_insn = {OP_ADD, R0, K_ONE, R11};
      8'd117:  prog_insn = {OP_MUL, R2, R8, R12};
      8'd118:  prog_insn = {OP_MUL, R2, R6, R13};
      8'd119:  prog_insn = {OP_ADD, R4, R10, R0};
      8'd120:  prog_insn = {OP_MUL, R1, R8, R4};
      8'd121:  prog_insn = {OP_SUB, R9, R7, R8};
      8'd122:  prog_insn = {OP_MUL, R1, R6, R7};
      8'd123:  prog_insn = {OP_RECIP, R11, NONE, R6};  // r
      8'd124:  prog_insn = {OP_MUL, R1, R1, R9};
      8'd125:  prog_insn = {OP_MUL, R2, R2, R1};
      8'd126:  prog_insn = {OP_FROM, I_DY_RE, NONE, R2};
      8'd127:  prog_insn = {OP_ADD, R4, R13, R10};
      8'd128:  prog_insn = {OP_FROM, I_DY_IM, NONE, R4};
      8'd129:  prog_insn = {OP_SUB, R2, R8, R11};  // Re w2
      8'd130:  prog_insn = {OP_FROM, I_AG_IM, NONE, R13};
      8'd131:  prog_insn = {OP_ADD, R9, R1, R2};
      8'd132:  prog_insn = {OP_SUB, R4, R0, R1};  // Im w2
      8'd133:  prog_insn = {OP_FROM, I_AG_RE, NONE, R0};
      8'd134:  prog_insn = {OP_SUB, R7, R12, R4};
      8'd135:  prog_insn = {OP_SUB, R13, R10, R12};  // Im w1
      8'd136:  prog_insn = {OP_FROM, I_BG, NONE, R7};
      8'd137:  prog_insn = {OP_MUL, R2, R5, R8};
      8'd138:  prog_insn = {OP_SUB, R0, R4, R2};  // Re w1
      8'd139:  prog_insn = {OP_SUB, R7, R8, R5};  // s11
      8'd140:  prog_insn = {OP_MUL, R3, R6, R10};  // Im s
      8'd141:  prog_insn = {OP_MUL, R14, R6, R9};  // Re s
      8'd142:  prog_insn = {OP_MUL, R5, R6, R0};  // s11 r
      8'd143:  prog_insn = {OP_MUL, R10, R1, R4};
      8'd144:  prog_insn = {OP_MUL, R9, R1, R3};
      8'd145:  prog_insn = {OP_MUL, R10, R11, R7};
      8'd146:  prog_insn = {OP_MUL, R9, R11, R5};
      8'd147:  prog_insn = {OP_MUL, R10, R12, R8};
      8'd148:  prog_insn = {OP_MUL, R9, R2, R6};
      8'd149:  prog_insn = {OP_MUL, R10, R2, R13};
      8'd150:  prog_insn = {OP_MUL, R9, R12, R10};
      8'd151:  prog_insn = {OP_MUL, R0, R11, R9};
      8'd152:  prog_insn = {OP_ADD, R3, R7, R11};
      8'd153:  prog_insn = {OP_SUB, R5, R4, R3};
      8'd154:  prog_insn = {OP_MUL, R0, R1, R4};
      8'd155:  prog_insn = {OP_ADD, R6, R8, R7};
      8'd156:  prog_insn = {OP_SUB, R10, R13, R8};
      8'd157:  prog_insn = {OP_SUB, R12, R11, R0};  // Im m
      8'd158:  prog_insn = {OP_SUB, R2, R3, R1};  // Re m
      8'd159:  prog_insn = {OP_SUB, R9, R7, R2};  // Re n
      8'd160:  prog_insn = {OP_SUB, R4, R8, R3};  // Im n
      8'd161:  prog_insn = {OP_MUL, R0, R0, R4};
      8'd162:  prog_insn = {OP_MUL, R1, R1, R5};
      8'd163:  prog_insn = {OP_MUL, R2, R1, R7};
      8'd164:  prog_insn = {OP_MUL, R3, R0, R8};
      8'd165:  prog_insn = {OP_ADD, R5, R4, R3};  // |m|^2
      8'd166:  prog_insn = {OP_ADD, R7, R8, R0};  // Re(n conj(m))
      8'd167:  prog_insn = {OP_RECIP, R3, NONE, R1};
      8'd168:  prog_insn = {OP_MUL, R0, R1, R7};
      8'd169:  prog_insn = {OP_MUL, R7, K_NEG_STEP_SCALE, R0};
      8'd170:  prog_insn = {OP_TOINT, R0, NONE, D_STEP};
      8'd171:  prog_insn = {OP_END, NONE, NONE, NONE};
      default: prog_insn = {OP_END, NONE, NONE, NONE};
    endcase
  end

endmodule
