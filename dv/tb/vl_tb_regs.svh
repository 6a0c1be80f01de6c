// ============================================================================
// vl_tb_regs.svh : register addresses, fields and reset values
// ============================================================================

// ----------------------------------------------------------------------------
// Global registers
// ----------------------------------------------------------------------------
localparam bit [11:0] REG_ID         = 12'h000;
localparam bit [11:0] REG_BUILD      = 12'h004;
localparam bit [11:0] REG_CTRL       = 12'h008;
localparam bit [11:0] REG_CMD        = 12'h00C;
localparam bit [11:0] REG_FRAME      = 12'h010;
localparam bit [11:0] REG_CFR_CFG    = 12'h014;
localparam bit [11:0] REG_CFR_EFF    = 12'h018;
localparam bit [11:0] REG_LIM_CFG    = 12'h01C;
localparam bit [11:0] REG_STATUS     = 12'h020;
localparam bit [11:0] REG_IRQ_EN     = 12'h024;
localparam bit [11:0] REG_STATE      = 12'h028;
localparam bit [11:0] REG_FSC_CFG    = 12'h02C;
localparam bit [11:0] REG_FSC_THR    = 12'h030;
localparam bit [11:0] REG_FSC_GUARD  = 12'h034;
localparam bit [11:0] REG_ADP_CFG    = 12'h040;
localparam bit [11:0] REG_ADP_LAMBDA = 12'h044;
localparam bit [11:0] REG_ADP_SCHED  = 12'h048;
localparam bit [11:0] REG_CAP_CFG    = 12'h04C;
localparam bit [11:0] REG_CAP_QUAL   = 12'h050;
localparam bit [11:0] REG_ADP_STAT   = 12'h054;
localparam bit [11:0] REG_ADP_EREF   = 12'h058;
localparam bit [11:0] REG_ADP_ETRIAL = 12'h05C;
localparam bit [11:0] REG_ADP_GINV   = 12'h060;
localparam bit [11:0] REG_ADP_PREF   = 12'h064;
localparam bit [11:0] REG_ADP_PTRIAL = 12'h068;
localparam bit [11:0] REG_ADP_DELAY  = 12'h06C;
localparam bit [11:0] REG_CAP_ADDR   = 12'h800;
localparam bit [11:0] REG_CAP_DATA   = 12'h804;

localparam bit [31:0] ID_VALUE       = 32'h564C_4450;

// ----------------------------------------------------------------------------
// Event counters
// ----------------------------------------------------------------------------
localparam bit [11:0] REG_CNT_BASE   = 12'h080;
localparam int        NUM_COUNTERS   = 15;
localparam int        CNT_UNDERFLOW  = 0;
localparam int        CNT_UNSERVED1  = 1;
localparam int        CNT_UNSERVED2  = 2;
localparam int        CNT_LIM_CLIP   = 3;
localparam int        CNT_ROLLBACK   = 10;
localparam int        CNT_RESTORE    = 14;
localparam bit [31:0] CNT_OVERFLOW   = 32'h8000_0000;

// A counter read is exact once its events have stopped for 800 cycles
localparam int        COUNT_SETTLE   = 800;

// ----------------------------------------------------------------------------
// Carrier registers, base + 0x20 * carrier
// ----------------------------------------------------------------------------
localparam bit [11:0] REG_CAR_BASE   = 12'h100;
localparam bit [11:0] CAR_STRIDE     = 12'h020;
localparam bit [ 4:0] CAR_SH_FREQ    = 5'h00;
localparam bit [ 4:0] CAR_SH_CFG     = 5'h04;
localparam bit [ 4:0] CAR_SH_BUDGET  = 5'h08;
localparam bit [ 4:0] CAR_ACT_FREQ   = 5'h0C;
localparam bit [ 4:0] CAR_ACT_CFG    = 5'h10;
localparam bit [ 4:0] CAR_ACT_BUDGET = 5'h14;
localparam bit [ 4:0] CAR_WEIGHT     = 5'h18;
localparam bit [ 4:0] CAR_SHARE      = 5'h1C;
localparam int        MAX_CARRIERS   = 8;

// ----------------------------------------------------------------------------
// Coefficient window
// ----------------------------------------------------------------------------
localparam bit [11:0] REG_COEF_BASE  = 12'h400;
localparam bit [11:0] COEF_BANK_SPAN = 12'h200;
localparam int        COEF_STRIDE    = 8;
localparam int        COEF_ROWS      = 16;
localparam bit [31:0] COEF_IDENTITY  = 32'h0000_4000;

// ----------------------------------------------------------------------------
// Fields
// ----------------------------------------------------------------------------
localparam int        CTRL_ENABLE     = 0;
localparam int        CTRL_CFR_EN     = 1;
localparam int        CTRL_DPD_BYPASS = 2;
localparam int        CTRL_LIM_EN     = 3;
localparam int        CTRL_ADAPT_EN   = 4;
localparam int        CTRL_ADAPT_CONT = 5;

localparam int        FSC_EN          = 8;
localparam bit [31:0] FSC_CFG_RESET   = 32'h0100_0108;
localparam bit [31:0] FSC_CFG_MASK    = 32'hFFFF_01FF;

localparam int        CMD_COMMIT      = 0;
localparam int        CMD_SWAP        = 1;

localparam int        ST_UNDERFLOW    = 0;
localparam int        ST_UNSERVED     = 1;
localparam int        ST_LIM_CLIP     = 2;
localparam int        ST_COMMIT_DONE  = 3;
localparam int        ST_THR_RAISED   = 4;
localparam int        ST_SILENT       = 5;
localparam int        ST_SWAP_DONE    = 13;
localparam int        NUM_STATUS      = 14;

localparam int        STATE_COMMIT_PEND = 0;
localparam int        STATE_SYNTH_BUSY  = 1;
localparam int        STATE_PULSE_BANK  = 2;
localparam int        STATE_PULSE_VALID = 3;
localparam int        STATE_COEF_ACTIVE = 4;
localparam int        STATE_COEF_COMMIT = 5;
localparam int        STATE_TRIAL       = 6;
localparam int        STATE_HOST_LOADED = 8;
localparam int        STATE_UPDATE_PEND = 10;
localparam int        STATE_ENGINE      = 12;

localparam int        EFF_ACTIVE      = 20;
localparam int        EFF_BANK        = 21;
localparam int        EFF_VALID       = 22;

localparam int        FRAME_LOG2_MIN  = 10;
localparam int        FRAME_LOG2_MAX  = 20;
localparam int        WINDOW_MIN      = 1;
localparam int        WINDOW_MAX      = 8;

localparam int        GENERATORS_PER_PASS = 6;

// Pulse synthesis ends within 3,072 slots of CMD.COMMIT
localparam int        COMMIT_READY_SLOTS = 3072;

// A sample-boundary change applies at a slot from c - 420 to c + 20
localparam int        SWITCH_BEFORE   = 420;
localparam int        SWITCH_AFTER    = 20;

// ----------------------------------------------------------------------------
// Access types
// ----------------------------------------------------------------------------
typedef enum {
  ACCESS_RW,
  ACCESS_RO,
  ACCESS_WO,
  ACCESS_W1C,
  ACCESS_RC
} access_e;

function automatic bit [11:0] carrier_addr(int carrier, bit [4:0] offset);
  return REG_CAR_BASE + CAR_STRIDE * 12'(carrier) + 12'(offset);
endfunction

function automatic bit [11:0] coef_addr(int bank, int order, int tap);
  return REG_COEF_BASE + COEF_BANK_SPAN * 12'(bank) + 12'(4 * (COEF_STRIDE * (order - 1) + tap));
endfunction

function automatic bit [11:0] counter_addr(int index);
  return REG_CNT_BASE + 12'(4 * index);
endfunction

function automatic bit [31:0] build_value(int carriers, int order, int memory, int depth);
  return {16'h0, 4'($clog2(depth)), 4'(memory), 4'(order), 4'(carriers)};
endfunction

// ----------------------------------------------------------------------------
// Global register table: address, access, reset value and writable bits
// ----------------------------------------------------------------------------
class vl_reg_table;
  bit [11:0] addr  [$];
  string     name  [$];
  access_e   access[$];
  bit [31:0] reset [$];
  bit [31:0] mask  [$];

  function void add(bit [11:0] a, string n, access_e acc, bit [31:0] rst, bit [31:0] m);
    addr.push_back(a);
    name.push_back(n);
    access.push_back(acc);
    reset.push_back(rst);
    mask.push_back(m);
  endfunction

  function new(bit [31:0] build);
    add(REG_ID, "ID", ACCESS_RO, ID_VALUE, 32'h0);
    add(REG_BUILD, "BUILD", ACCESS_RO, build, 32'h0);
    add(REG_CTRL, "CTRL", ACCESS_RW, 32'h0000_0001, 32'h0000_007F);
    add(REG_CMD, "CMD", ACCESS_WO, 32'h0, 32'h0);
    add(REG_FRAME, "FRAME", ACCESS_RW, 32'h0000_000F, 32'h0000_001F);
    add(REG_CFR_CFG, "CFR_CFG", ACCESS_RW, 32'h0004_4000, 32'h000F_FFFF);
    add(REG_CFR_EFF, "CFR_EFF", ACCESS_RO, 32'h0004_4000, 32'h0);
    add(REG_LIM_CFG, "LIM_CFG", ACCESS_RW, 32'h0000_7FFF, 32'h0000_FFFF);
    add(REG_STATUS, "STATUS", ACCESS_W1C, 32'h0, 32'h0000_3FFF);
    add(REG_IRQ_EN, "IRQ_EN", ACCESS_RW, 32'h0, 32'h0000_3FFF);
    add(REG_STATE, "STATE", ACCESS_RO, 32'h0, 32'h0);
    add(REG_FSC_CFG, "FSC_CFG", ACCESS_RW, FSC_CFG_RESET, FSC_CFG_MASK);
    add(REG_FSC_THR, "FSC_THR", ACCESS_RW, 32'h7FFF_0100, 32'hFFFF_FFFF);
    add(REG_FSC_GUARD, "FSC_GUARD", ACCESS_RW, 32'h8FF6_CB59, 32'hFFFF_FFFF);
    add(REG_ADP_CFG, "ADP_CFG", ACCESS_RW, 32'h0CCD_8000, 32'hFFFF_FFFF);
    add(REG_ADP_LAMBDA, "ADP_LAMBDA", ACCESS_RW, 32'h0000_8000, 32'h00FF_FFFF);
    add(REG_ADP_SCHED, "ADP_SCHED", ACCESS_RW, 32'h0004_0201, 32'h00FF_FFFF);
    add(REG_CAP_CFG, "CAP_CFG", ACCESS_RW, 32'h0000_0080, 32'hFFFF_03FF);
    add(REG_CAP_QUAL, "CAP_QUAL", ACCESS_RW, 32'h8020_8000, 32'hFFFF_FFFF);
    add(REG_ADP_STAT, "ADP_STAT", ACCESS_RO, 32'h0, 32'h0);
    add(REG_ADP_EREF, "ADP_EREF", ACCESS_RO, 32'h0, 32'h0);
    add(REG_ADP_ETRIAL, "ADP_ETRIAL", ACCESS_RO, 32'h0, 32'h0);
    add(REG_ADP_GINV, "ADP_GINV", ACCESS_RO, 32'h0, 32'h0);
    add(REG_ADP_PREF, "ADP_PREF", ACCESS_RO, 32'h0, 32'h0);
    add(REG_ADP_PTRIAL, "ADP_PTRIAL", ACCESS_RO, 32'h0, 32'h0);
    add(REG_ADP_DELAY, "ADP_DELAY", ACCESS_RO, 32'h0, 32'h0);
  endfunction

  function int find(bit [11:0] a);
    foreach (addr[index]) if (addr[index] == a) return index;
    return -1;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Carrier register fields
// ----------------------------------------------------------------------------
localparam bit [31:0] SH_CFG_MASK    = 32'h0000_0031;
localparam bit [31:0] SH_BUDGET_MASK = 32'h0000_FFFF;

function automatic bit [31:0] sh_cfg_value(bit enable, int pulse_class);
  return {26'h0, 2'(pulse_class), 3'h0, enable};
endfunction
