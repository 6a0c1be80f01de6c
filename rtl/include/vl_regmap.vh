// ============================================================================
// vl_regmap.vh : APB register addresses, fields and reset values
// ============================================================================

// ---------------------------------------------------------------------------
// Global registers
// ---------------------------------------------------------------------------
localparam [11:0] VL_ADDR_ID         = 12'h000;
localparam [11:0] VL_ADDR_BUILD      = 12'h004;
localparam [11:0] VL_ADDR_CTRL       = 12'h008;
localparam [11:0] VL_ADDR_CMD        = 12'h00C;
localparam [11:0] VL_ADDR_FRAME      = 12'h010;
localparam [11:0] VL_ADDR_CFR_CFG    = 12'h014;
localparam [11:0] VL_ADDR_CFR_EFF    = 12'h018;
localparam [11:0] VL_ADDR_LIM_CFG    = 12'h01C;
localparam [11:0] VL_ADDR_STATUS     = 12'h020;
localparam [11:0] VL_ADDR_IRQ_EN     = 12'h024;
localparam [11:0] VL_ADDR_STATE      = 12'h028;
localparam [11:0] VL_ADDR_FSC_CFG    = 12'h02C;
localparam [11:0] VL_ADDR_FSC_THR    = 12'h030;
localparam [11:0] VL_ADDR_FSC_GUARD  = 12'h034;
localparam [11:0] VL_ADDR_ADP_CFG    = 12'h040;
localparam [11:0] VL_ADDR_ADP_LAMBDA = 12'h044;
localparam [11:0] VL_ADDR_ADP_SCHED  = 12'h048;
localparam [11:0] VL_ADDR_CAP_CFG    = 12'h04C;
localparam [11:0] VL_ADDR_CAP_QUAL   = 12'h050;
localparam [11:0] VL_ADDR_ADP_STAT   = 12'h054;
localparam [11:0] VL_ADDR_ADP_EREF   = 12'h058;
localparam [11:0] VL_ADDR_ADP_ETRIAL = 12'h05C;
localparam [11:0] VL_ADDR_ADP_GINV   = 12'h060;
localparam [11:0] VL_ADDR_ADP_PREF   = 12'h064;
localparam [11:0] VL_ADDR_ADP_PTRIAL = 12'h068;
localparam [11:0] VL_ADDR_ADP_DELAY  = 12'h06C;

localparam [31:0] VL_ID_VALUE        = 32'h564C_4450;

// ---------------------------------------------------------------------------
// Event counters
// ---------------------------------------------------------------------------
localparam [11:0] VL_ADDR_CNT_BASE   = 12'h080;
localparam integer VL_NUM_CNT        = 15;
localparam integer VL_CNT_UNDERFLOW  = 0;
localparam integer VL_CNT_UNSERVED1  = 1;
localparam integer VL_CNT_UNSERVED2  = 2;
localparam integer VL_CNT_LIM_CLIP   = 3;
localparam integer VL_CNT_REJ_CLIP   = 4;
localparam integer VL_CNT_REJ_GAP    = 5;
localparam integer VL_CNT_REJ_UFLOW  = 6;
localparam integer VL_CNT_REJ_BYPASS = 7;
localparam integer VL_CNT_REJ_CORR   = 8;
localparam integer VL_CNT_REJ_GAIN   = 9;
localparam integer VL_CNT_ROLLBACK   = 10;
localparam integer VL_CNT_ACCEPT     = 11;
localparam integer VL_CNT_ITER       = 12;
localparam integer VL_CNT_SOLVE_FAIL = 13;
localparam integer VL_CNT_RESTORE    = 14;

// ---------------------------------------------------------------------------
// Per-carrier registers, base + 0x20 * carrier
// ---------------------------------------------------------------------------
localparam [11:0] VL_ADDR_CAR_BASE   = 12'h100;
localparam [11:0] VL_CAR_STRIDE      = 12'h020;
localparam [4:0]  VL_CAR_SH_FREQ     = 5'h00;
localparam [4:0]  VL_CAR_SH_CFG      = 5'h04;
localparam [4:0]  VL_CAR_SH_BUDGET   = 5'h08;
localparam [4:0]  VL_CAR_ACT_FREQ    = 5'h0C;
localparam [4:0]  VL_CAR_ACT_CFG     = 5'h10;
localparam [4:0]  VL_CAR_ACT_BUDGET  = 5'h14;
localparam [4:0]  VL_CAR_WEIGHT      = 5'h18;
localparam [4:0]  VL_CAR_SHARE       = 5'h1C;

// ---------------------------------------------------------------------------
// Windows
// ---------------------------------------------------------------------------
localparam [11:0] VL_ADDR_COEF_BANK0 = 12'h400;
localparam [11:0] VL_ADDR_COEF_BANK1 = 12'h600;
localparam [11:0] VL_ADDR_CAP_ADDR   = 12'h800;
localparam [11:0] VL_ADDR_CAP_DATA   = 12'h804;
localparam [11:0] VL_ADDR_STEP_BASE  = 12'h900;

localparam integer VL_CAPADDR_MEM_SHIFT = 16;
localparam integer VL_CAPMEM_U          = 0;
localparam integer VL_CAPMEM_RAW        = 1;
localparam integer VL_CAPMEM_ALIGNED    = 2;

// ---------------------------------------------------------------------------
// CTRL fields and reset
// ---------------------------------------------------------------------------
localparam integer VL_CTRL_ENABLE    = 0;
localparam integer VL_CTRL_CFR_EN    = 1;
localparam integer VL_CTRL_BYPASS    = 2;
localparam integer VL_CTRL_LIM_EN    = 3;
localparam integer VL_CTRL_ADAPT_EN  = 4;
localparam integer VL_CTRL_ADAPT_CONT = 5;
localparam integer VL_CTRL_STEP_ONLY = 6;
localparam [31:0] VL_CTRL_RESET      = 32'h0000_0001;

// ---------------------------------------------------------------------------
// FSC_CFG fields
// ---------------------------------------------------------------------------
localparam integer VL_FSC_CFG_EN     = 8;

// ---------------------------------------------------------------------------
// CMD fields
// ---------------------------------------------------------------------------
localparam integer VL_CMD_COMMIT     = 0;
localparam integer VL_CMD_SWAP       = 1;

// ---------------------------------------------------------------------------
// STATUS bits
// ---------------------------------------------------------------------------
localparam integer VL_ST_UNDERFLOW   = 0;
localparam integer VL_ST_UNSERVED    = 1;
localparam integer VL_ST_LIM_CLIP    = 2;
localparam integer VL_ST_COMMIT_DONE = 3;
localparam integer VL_ST_THR_RAISED  = 4;
localparam integer VL_ST_SILENT      = 5;
localparam integer VL_ST_CAP_REJECT  = 6;
localparam integer VL_ST_REJ_LIMIT   = 7;
localparam integer VL_ST_SOLVE_FAIL  = 8;
localparam integer VL_ST_ROLLBACK    = 9;
localparam integer VL_ST_ACCEPT      = 10;
localparam integer VL_ST_ITER_DONE   = 11;
localparam integer VL_ST_CNT_OVF     = 12;
localparam integer VL_ST_SWAP_DONE   = 13;
localparam integer VL_NUM_STATUS     = 14;

// ---------------------------------------------------------------------------
// STATE fields
// ---------------------------------------------------------------------------
localparam integer VL_STATE_COMMIT_PEND = 0;
localparam integer VL_STATE_SYNTH_BUSY  = 1;
localparam integer VL_STATE_PULSE_BANK  = 2;
localparam integer VL_STATE_PULSE_VALID = 3;
localparam integer VL_STATE_COEF_ACTIVE = 4;
localparam integer VL_STATE_COEF_COMMIT = 5;
localparam integer VL_STATE_TRIAL       = 6;
localparam integer VL_STATE_HOST_LOADED = 8;   // two bits, one per bank
localparam integer VL_STATE_UPDATE_PEND = 10;
localparam integer VL_STATE_ENGINE      = 12;  // four bits

// ---------------------------------------------------------------------------
// STATE.ENGINE values
// ---------------------------------------------------------------------------
localparam [3:0] VL_ENGINE_IDLE    = 4'd0;
localparam [3:0] VL_ENGINE_WAIT    = 4'd1;
localparam [3:0] VL_ENGINE_CAPTURE = 4'd2;
localparam [3:0] VL_ENGINE_ALIGN   = 4'd3;
localparam [3:0] VL_ENGINE_GRAM    = 4'd4;
localparam [3:0] VL_ENGINE_SOLVE   = 4'd5;
localparam [3:0] VL_ENGINE_WRITE   = 4'd6;
localparam [3:0] VL_ENGINE_REF     = 4'd7;
localparam [3:0] VL_ENGINE_EVAL    = 4'd8;
localparam [3:0] VL_ENGINE_JUDGE   = 4'd9;

// ---------------------------------------------------------------------------
// Adaptation fields and capture reject reasons
// ---------------------------------------------------------------------------
localparam integer VL_MARGIN_SHIFT        = 16;  // ADP_CFG
localparam integer VL_FREEZE_FRAMES_SHIFT = 8;   // ADP_SCHED
localparam integer VL_REJECT_LIMIT_SHIFT  = 16;
localparam integer VL_TRIAL_REASON_SHIFT  = 4;   // ADP_STAT
localparam integer VL_ITERATIONS_SHIFT    = 8;
localparam integer VL_HALVINGS_SHIFT      = 16;

localparam [3:0] VL_REASON_CLIP    = 4'd1;
localparam [3:0] VL_REASON_GAP     = 4'd2;
localparam [3:0] VL_REASON_UFLOW   = 4'd3;
localparam [3:0] VL_REASON_BYPASS  = 4'd4;
localparam [3:0] VL_REASON_CORR    = 4'd5;
localparam [3:0] VL_REASON_GAIN    = 4'd6;

// ---------------------------------------------------------------------------
// Other reset values
// ---------------------------------------------------------------------------
localparam [15:0] VL_THRESH_RESET    = 16'h4000;
localparam [3:0]  VL_WINDOW_RESET    = 4'd4;
localparam [15:0] VL_LIMIT_RESET     = 16'h7FFF;
localparam [4:0]  VL_FRAME_RESET     = 5'd15;
localparam [15:0] VL_RAISE_RESET     = 16'hCB59;
localparam [15:0] VL_LOWER_RESET     = 16'h8FF6;
