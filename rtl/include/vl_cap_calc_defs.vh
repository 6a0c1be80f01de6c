// ============================================================================
// vl_cap_calc_defs.vh : capture sequencer programs and instruction fields
// ============================================================================

// Included by the capture sequencer and its program store, which each use
// only part of these constants, so the unused-parameter lint is off across
// the file.

// verilator lint_off UNUSEDPARAM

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

// verilator lint_on UNUSEDPARAM
