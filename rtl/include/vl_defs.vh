// ============================================================================
// vl_defs.vh : shared formats, widths and latencies
// ============================================================================
// Included inside a module body after its parameter list. Values that depend
// on the build parameters use NUM_CARRIERS, DPD_ORDER, DPD_MEMORY and
// CAP_DEPTH, which every including module declares.

// ---------------------------------------------------------------------------
// Sample formats
// ---------------------------------------------------------------------------
localparam integer VL_SAMPLE_W    = 16;  // I or Q, Q1.15
localparam integer VL_ADC_W       = 14;  // observation ADC I or Q
localparam integer VL_REMOVED_W   = 18;  // removed signal r, Q3.15
localparam integer VL_ANGLE_W     = 16;  // full circle = 2^16

// ---------------------------------------------------------------------------
// CORDIC
// ---------------------------------------------------------------------------
localparam integer VL_CORDIC_W    = 20;  // datapath, value x4 (two guard bits)
localparam integer VL_CORDIC_ITER = 16;
localparam integer VL_CORDIC_LAT  = 17;  // pre-rotation plus one per iteration
localparam integer VL_CORDIC_GAIN = 26981;  // round(K * 2^14), K = 1.6467602
localparam integer VL_CORDIC_INVG = 39797;  // round(2^16 / K)

// ---------------------------------------------------------------------------
// Crest-factor reduction
// ---------------------------------------------------------------------------
localparam integer VL_NUM_GEN     = 6;    // pulse generators per pass
localparam integer VL_GEN_W       = 3;
localparam integer VL_PULSE_LEN   = 255;  // taps, t = -127..127
localparam integer VL_PULSE_HALF  = 128;  // stored taps, t = 0..127
localparam integer VL_PULSE_AW    = 7;
localparam integer VL_PULSE_W     = 16;   // tap I or Q, Q2.14
localparam integer VL_PULSE_ONE   = 16384;
localparam integer VL_THRESH_W    = 16;   // magnitude, Q1.15 unsigned
localparam integer VL_WINDOW_W    = 4;    // 1..8
localparam integer VL_WINDOW_MAX  = 8;
localparam integer VL_PK_LAT      = 56;   // pass input to generator start
localparam integer VL_PASS_LAT    = 200;  // pass input to pass output
localparam integer VL_DRAIN_CYC   = 512;  // swap to first idle-bank write

// ---------------------------------------------------------------------------
// Carriers and pulse synthesis
// ---------------------------------------------------------------------------
localparam integer VL_MAX_CARRIERS = 8;
localparam integer VL_FREQ_W      = 32;   // NCO word, f = word * fs / 2^32
localparam integer VL_CLASS_W     = 2;
localparam integer VL_NUM_CLASS   = 4;
localparam integer VL_BUDGET_W    = 16;   // EVM budget, Q0.16
localparam integer VL_WEIGHT_W    = 16;   // carrier weight, Q2.14 unsigned
localparam integer VL_SINCOS_AW   = 10;   // 1,024-entry sine and cosine table
localparam integer VL_SINCOS_W    = 16;   // Q2.14

// ---------------------------------------------------------------------------
// Fair-share measurement and control
// ---------------------------------------------------------------------------
localparam integer VL_FSC_MIX_W    = 17;    // downmixed sample I or Q
localparam integer VL_FSC_CIC_N    = 3;     // integrator and comb stages
localparam integer VL_FSC_CIC_W    = 38;    // integrator width, modulo 2^38
localparam integer VL_FSC_DEC_MAX  = 7;     // log2 of the class-0 decimation
localparam integer VL_FSC_ACC_W    = 48;    // frame power sum
localparam integer VL_FSC_SETTLE   = 640;   // frame slots left out of the sums
localparam integer VL_FSC_DECIDE   = 2048;  // frame start to decision edge
localparam integer VL_FSC_STEP_W   = 8;     // WEIGHT_STEP, Q0.8
localparam integer VL_FSC_VALUE_W  = 25;    // weight times (256 + WEIGHT_STEP)

// ---------------------------------------------------------------------------
// Actuator
// ---------------------------------------------------------------------------
localparam integer VL_MAX_ORDER   = 9;
localparam integer VL_MAX_MEMORY  = 6;
localparam integer VL_COEF_W      = 16;   // I or Q
localparam integer VL_COEF_F1     = 14;   // fraction bits, order 1
localparam integer VL_COEF_FK     = 12;   // fraction bits, orders 2 and up
localparam integer VL_COEF_STRIDE = 8;    // window index = (k-1)*8 + m
localparam integer VL_COEF_AW     = 7;
localparam integer VL_ACC_GUARD   = 3;    // fraction bits kept below the LSB
localparam integer VL_BASIS_LAT   = 36;   // basis input to basis terms
localparam integer VL_ACT_LAT     = 80;   // actuator input to limiter output

// ---------------------------------------------------------------------------
// Capture and Newton engine
// ---------------------------------------------------------------------------
localparam integer VL_CAP_HIST     = 8;    // samples ahead of the processing range
localparam integer VL_CAP_RAW_PRE  = 40;   // raw samples ahead of the nominal partner
localparam integer VL_CAP_RAW_XTRA = 88;   // raw samples beyond CAP_DEPTH
localparam integer VL_CAP_LAGS     = 64;
localparam integer VL_CAP_CORR_LEN = 1024;
localparam integer VL_CAP_AW       = 14;   // capture memory address, up to 8,280 words
localparam integer VL_ACT_TO_DAC   = 81;   // actuator input to DAC port
localparam integer VL_CAP_LEAD     = 400;  // frame start edge to actuator input
localparam integer VL_GRAM_W       = 48;   // exact Gram and gradient component
localparam integer VL_NWT_COLS_MAX = VL_MAX_ORDER * VL_MAX_MEMORY;
localparam integer VL_NWT_TRI_AW   = 11;   // packed upper triangle address
localparam integer VL_NWT_MACS     = 16;
localparam integer VL_REASON_W     = 4;

// ---------------------------------------------------------------------------
// Floating point, binary32 with flush to zero
// ---------------------------------------------------------------------------
localparam integer VL_FP_W         = 32;
localparam integer VL_FP_ADD_LAT   = 6;
localparam integer VL_FP_MUL_LAT   = 6;
localparam integer VL_FP_CVT_LAT   = 3;    // 48-bit integer to binary32
localparam integer VL_FP_INT_LAT   = 3;    // binary32 to saturated 16-bit integer
localparam integer VL_FP_RECIP_LAT = 23;
localparam integer VL_FP_RSQRT_LAT = 31;

// ---------------------------------------------------------------------------
// Frames and top level
// ---------------------------------------------------------------------------
localparam integer VL_FRAME_CNT_W = 20;
localparam integer VL_FRAME_MIN   = 10;   // log2 of the frame length
localparam integer VL_FRAME_MAX   = 20;
localparam integer VL_FRAME_DEF   = 15;
localparam integer VL_TOP_LAT     = 1 + 2 * VL_PASS_LAT + VL_ACT_LAT;  // 481
localparam integer VL_CNT_W       = 32;   // event counter, bit 31 overflow
