// ============================================================================
// vl_fsc_ctl_defs.vh : fair-share control formats, phases and operations
// ============================================================================
// Included by the fair-share control unit and its submodules after
// vl_defs.vh. NUM_CARRIERS is declared by every including module. Each of
// the three uses only part of these constants, so the unused-parameter lint
// is off across the file.

// verilator lint_off UNUSEDPARAM

// ---------------------------------------------------------------------------
// Sizes
// ---------------------------------------------------------------------------
localparam integer CTL_FP_W   = VL_FP_W;
localparam integer CTL_FRAC_W = 23;
localparam integer CTL_EXP_W  = 8;
localparam integer CTL_MAG_W  = CTL_FP_W - 1;
localparam integer CTL_ACC_W  = VL_FSC_ACC_W;
localparam integer CTL_HALF_W = 16;  // one Q0.16 field of SHARE
localparam integer CTL_IDX_W  = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
localparam integer CTL_PART_W = 2;

localparam [CTL_PART_W-1:0] CTL_PART_ZERO  = 2'd0;
localparam [CTL_PART_W-1:0] CTL_PART_ONE   = 2'd1;
localparam [CTL_PART_W-1:0] CTL_PART_TWO   = 2'd2;
localparam [CTL_PART_W-1:0] CTL_PART_THREE = 2'd3;
localparam [CTL_FP_W-1:0] CTL_FP_ZERO      = {CTL_FP_W{1'b0}};
localparam [CTL_EXP_W-1:0] CTL_EXP_ZERO    = {CTL_EXP_W{1'b0}};

// ---------------------------------------------------------------------------
// States and operations
// ---------------------------------------------------------------------------
localparam integer CTL_ST_W           = 4;
localparam [CTL_ST_W-1:0] ST_IDLE     = 4'd0;
localparam [CTL_ST_W-1:0] ST_CONVERT  = 4'd1;  // S, N, b and the floor
localparam [CTL_ST_W-1:0] ST_WINDOW   = 4'd2;  // Sw and Nw
localparam [CTL_ST_W-1:0] ST_FRACTION = 4'd3;  // r and l
localparam [CTL_ST_W-1:0] ST_SCALE    = 4'd4;  // N = N*Kc, Q = S*b, same for the window
localparam [CTL_ST_W-1:0] ST_ALLOW    = 4'd5;  // Q = Q*b, Qw = Qw*b
localparam [CTL_ST_W-1:0] ST_LEVEL    = 4'd6;  // R = Qw*r, L = Qw*l, same for the frame
localparam [CTL_ST_W-1:0] ST_JUDGE    = 4'd7;  // silent, over R, margin
localparam [CTL_ST_W-1:0] ST_SUM      = 4'd8;  // SQ and SN
localparam [CTL_ST_W-1:0] ST_INVERT   = 4'd9;  // 1/N and 1/SN
localparam [CTL_ST_W-1:0] ST_PRODUCT  = 4'd10;  // share tests and ratios
localparam [CTL_ST_W-1:0] ST_ROOT     = 4'd11;  // sqrt(N/S)
localparam [CTL_ST_W-1:0] ST_FINISH   = 4'd12;

localparam integer CVT_OP_W             = 3;
localparam [CVT_OP_W-1:0] CVT_SIG       = 3'd0;
localparam [CVT_OP_W-1:0] CVT_NOISE     = 3'd1;
localparam [CVT_OP_W-1:0] CVT_BUDGET    = 3'd2;
localparam [CVT_OP_W-1:0] CVT_FLOOR     = 3'd3;
localparam [CVT_OP_W-1:0] CVT_RAISE     = 3'd4;
localparam [CVT_OP_W-1:0] CVT_LOWER     = 3'd5;
localparam [CVT_OP_W-1:0] CVT_SIG_WIN   = 3'd6;
localparam [CVT_OP_W-1:0] CVT_NOISE_WIN = 3'd7;

localparam integer MUL_OP_W               = 4;
localparam [MUL_OP_W-1:0] MUL_NOISE       = 4'd0;  // N*Kc
localparam [MUL_OP_W-1:0] MUL_PART        = 4'd1;  // S*b
localparam [MUL_OP_W-1:0] MUL_ALLOW       = 4'd2;  // (S*b)*b
localparam [MUL_OP_W-1:0] MUL_LEFT        = 4'd3;  // N*SQ
localparam [MUL_OP_W-1:0] MUL_RIGHT       = 4'd4;  // SN*Q
localparam [MUL_OP_W-1:0] MUL_SHARE       = 4'd5;  // N*(1/SN)
localparam [MUL_OP_W-1:0] MUL_RATIO       = 4'd6;  // S*(1/N)
localparam [MUL_OP_W-1:0] MUL_RAISE       = 4'd7;  // Qw*r
localparam [MUL_OP_W-1:0] MUL_LOWER       = 4'd8;  // Qw*l
localparam [MUL_OP_W-1:0] MUL_NOISE_WIN   = 4'd9;  // Nw*Kc
localparam [MUL_OP_W-1:0] MUL_PART_WIN    = 4'd10;  // Sw*b
localparam [MUL_OP_W-1:0] MUL_ALLOW_WIN   = 4'd11;  // (Sw*b)*b
localparam [MUL_OP_W-1:0] MUL_RAISE_FRAME = 4'd12;  // Q*r
localparam [MUL_OP_W-1:0] MUL_LOWER_FRAME = 4'd13;  // Q*l

localparam ADD_ALLOW   = 1'b0;
localparam ADD_NOISE   = 1'b1;
localparam RECIP_NOISE = 1'b0;
localparam RECIP_SUM   = 1'b1;

// verilator lint_on UNUSEDPARAM
