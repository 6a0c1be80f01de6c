// ============================================================================
// vl_reg.v : APB4 register file and carrier shadow banks
// ============================================================================
module vl_reg #(
    parameter integer NUM_CARRIERS = 8,
    parameter integer DPD_ORDER    = 7,
    parameter integer DPD_MEMORY   = 4,
    parameter integer CAP_DEPTH    = 4096
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output reg         pready,
    output reg  [31:0] prdata,
    output reg         pslverr,

    // global configuration
    output wire        reg_enable,
    output wire        reg_cfr_en,
    output wire        reg_dpd_bypass,
    output wire        reg_lim_en,
    output wire        reg_adapt_en,
    output wire        reg_adapt_cont,
    output wire        reg_step_only,
    output wire [ 4:0] reg_frame_log2,
    output wire [15:0] reg_threshold,
    output wire [ 3:0] reg_window,
    output wire [15:0] reg_lim_level,
    output wire [31:0] reg_fsc_cfg,
    output wire [31:0] reg_fsc_thr,
    output wire [31:0] reg_fsc_guard,
    output wire [31:0] reg_adp_cfg,
    output wire [23:0] reg_adp_lambda,
    output wire [31:0] reg_adp_sched,
    output wire [31:0] reg_cap_cfg,
    output wire [31:0] reg_cap_qual,
    output wire [13:0] reg_irq_en,

    // carrier shadow and active banks
    output wire [NUM_CARRIERS*32-1:0] reg_sh_freq,
    output wire [ NUM_CARRIERS*2-1:0] reg_sh_class,
    output wire [NUM_CARRIERS*16-1:0] reg_sh_budget,
    output wire [   NUM_CARRIERS-1:0] reg_sh_enable,
    output wire [NUM_CARRIERS*32-1:0] reg_act_freq,
    output wire [ NUM_CARRIERS*2-1:0] reg_act_class,
    output wire [NUM_CARRIERS*16-1:0] reg_act_budget,
    output wire [   NUM_CARRIERS-1:0] reg_act_enable,

    // commands and clears, one-cycle pulses
    output reg        reg_cmd_commit,
    output reg        reg_cmd_swap,
    output reg [13:0] reg_status_clr,
    output reg [14:0] reg_cnt_clr,

    // coefficient window
    output reg         reg_coef_wr_en,
    output reg         reg_coef_wr_bank,
    output reg  [ 6:0] reg_coef_wr_index,
    output reg  [31:0] reg_coef_wr_data,
    output reg         reg_coef_rd_bank,
    output reg  [ 6:0] reg_coef_rd_index,
    input  wire [31:0] act_coef_rd_data,

    // capture window
    output wire        reg_cap_rd_en,
    output wire [ 1:0] reg_cap_rd_mem,
    output wire [15:0] reg_cap_rd_index,
    input  wire        cap_rd_valid,
    input  wire [31:0] cap_rd_data,

    // step window, data one cycle later
    output reg  [ 5:0] reg_step_rd_index,
    output reg         reg_step_rd_imag,
    input  wire [31:0] nwt_step_rd_data,

    // sequencer state
    input wire             seq_commit_apply,
    input wire             seq_commit_pending,
    input wire             seq_swap_ok,
    input wire [      1:0] seq_coef_wr_ok,
    input wire [     13:0] seq_status,
    input wire [15*32-1:0] seq_cnt,
    input wire             seq_coef_bank,
    input wire             seq_coef_committed,
    input wire             seq_trial,
    input wire [      1:0] seq_host_loaded,
    input wire [      3:0] seq_engine_state,

    // adaptation results
    input wire [31:0] seq_adp_stat,
    input wire [31:0] seq_eref,
    input wire [31:0] seq_etrial,
    input wire [31:0] seq_pref,
    input wire [31:0] seq_ptrial,
    input wire [31:0] cap_ginv,
    input wire [15:0] cap_delay,

    // fair-share controller state
    input wire                       fsc_synth_busy,
    input wire                       fsc_bank_sel,
    input wire                       fsc_bank_valid,
    input wire                       fsc_ctx_tag,
    input wire [                1:0] fsc_ctx_active,
    input wire [               31:0] fsc_ctx_thresh,
    input wire [                7:0] fsc_ctx_window,
    input wire                       fsc_update_pend,
    input wire [NUM_CARRIERS*32-1:0] fsc_share,
    input wire [NUM_CARRIERS*16-1:0] fsc_weight
);

  `include "vl_defs.vh"
  `include "vl_regmap.vh"

  // ==========================================================================
  // Layout constants
  // ==========================================================================
  localparam integer REG_WORD_W = 32;
  localparam integer REG_BYTE_W = 8;
  localparam integer REG_NUM_BYTES = REG_WORD_W / REG_BYTE_W;
  localparam integer REG_ADDR_W = 12;
  localparam integer REG_WORD_LSB = 2;
  localparam integer REG_FRAME_W = 5;
  localparam integer REG_LIMIT_W = 16;
  localparam integer REG_LAMBDA_W = 24;
  localparam integer REG_ENGINE_W = 4;
  localparam integer REG_NUM_BANKS = 2;

  // field positions not shared with other units
  localparam integer REG_WINDOW_LSB = 16;
  localparam integer REG_EFF_ACTIVE = 20;
  localparam integer REG_EFF_BANK = 21;
  localparam integer REG_EFF_VALID = 22;
  localparam integer REG_CFG_ENABLE = 0;
  localparam integer REG_CFG_CLASS_LSB = 4;
  localparam integer REG_BUILD_CAR = 0;
  localparam integer REG_BUILD_ORDER = 4;
  localparam integer REG_BUILD_MEMORY = 8;
  localparam integer REG_BUILD_CAP = 12;
  localparam integer REG_CAP_LOG2 = $clog2(CAP_DEPTH);
  localparam integer REG_DELAY_W = 16;
  localparam integer REG_CAP_INDEX_W = 16;
  localparam integer REG_CAP_MEM_W = 2;
  localparam integer REG_STEP_P_W = 6;
  localparam integer REG_STEP_LSB = 3;  // eight bytes per step entry
  localparam integer REG_STEP_IMAG = 2;
  localparam integer REG_STEP_COLS = DPD_ORDER * DPD_MEMORY;

  // address windows
  localparam integer REG_CNT_BYTES = VL_NUM_CNT * REG_NUM_BYTES;
  localparam integer REG_CNT_SEL_W = $clog2(VL_NUM_CNT);
  localparam integer REG_CAR_LSB = $clog2(VL_CAR_STRIDE);
  localparam integer REG_CAR_BYTES = NUM_CARRIERS << REG_CAR_LSB;
  localparam integer REG_CAR_SEL_W = $clog2(VL_MAX_CARRIERS);
  localparam integer REG_COEF_M_W = $clog2(VL_COEF_STRIDE);
  localparam integer REG_COEF_K_W = VL_COEF_AW - REG_COEF_M_W;

  localparam [REG_ADDR_W-1:0] REG_CNT_SPAN = REG_CNT_BYTES[REG_ADDR_W-1:0];
  localparam [REG_ADDR_W-1:0] REG_CAR_SPAN = REG_CAR_BYTES[REG_ADDR_W-1:0];
  localparam [REG_ADDR_W-1:0] REG_BANK_SPAN = VL_ADDR_COEF_BANK1 - VL_ADDR_COEF_BANK0;
  localparam [REG_ADDR_W-1:0] REG_COEF_END = VL_ADDR_COEF_BANK1 + REG_BANK_SPAN;
  localparam [REG_ADDR_W-1:0] REG_STEP_SPAN = (1 << (REG_STEP_P_W + REG_STEP_LSB));
  localparam [REG_STEP_P_W-1:0] REG_STEP_END = REG_STEP_COLS[REG_STEP_P_W-1:0];
  localparam integer REG_BANK_LSB = $clog2(REG_BANK_SPAN);
  localparam [REG_COEF_K_W-1:0] REG_ORDER_END = DPD_ORDER[REG_COEF_K_W-1:0];
  localparam [REG_COEF_M_W-1:0] REG_MEMORY_END = DPD_MEMORY[REG_COEF_M_W-1:0];

  // writable bits
  localparam [REG_WORD_W-1:0] REG_CTRL_MASK = 32'h0000_007F;
  localparam [REG_WORD_W-1:0] REG_LIM_CFG_MASK = 32'h0000_FFFF;
  localparam [REG_WORD_W-1:0] REG_IRQ_EN_MASK = 32'h0000_3FFF;
  localparam [REG_WORD_W-1:0] REG_FSC_CFG_MASK = 32'hFFFF_01FF;
  localparam [REG_WORD_W-1:0] REG_FSC_THR_MASK = 32'hFFFF_FFFF;
  localparam [REG_WORD_W-1:0] REG_FSC_GUARD_MASK = 32'hFFFF_FFFF;
  localparam [REG_WORD_W-1:0] REG_ADP_CFG_MASK = 32'hFFFF_FFFF;
  localparam [REG_WORD_W-1:0] REG_LAMBDA_MASK = 32'h00FF_FFFF;
  localparam [REG_WORD_W-1:0] REG_SCHED_MASK = 32'h00FF_FFFF;
  localparam [REG_WORD_W-1:0] REG_CAP_CFG_MASK = 32'hFFFF_03FF;
  localparam [REG_WORD_W-1:0] REG_CAP_QUAL_MASK = 32'hFFFF_FFFF;
  localparam [REG_WORD_W-1:0] REG_CAP_ADDR_MASK = 32'h0003_FFFF;

  // reset values
  localparam [REG_WORD_W-1:0] REG_FRAME_RESET = {27'd0, VL_FRAME_RESET};
  localparam [REG_WORD_W-1:0] REG_CFR_CFG_RESET = {12'd0, VL_WINDOW_RESET, VL_THRESH_RESET};
  localparam [REG_WORD_W-1:0] REG_LIM_CFG_RESET = {16'd0, VL_LIMIT_RESET};
  localparam [REG_WORD_W-1:0] REG_FSC_CFG_RESET = 32'h0100_0108;
  localparam [REG_WORD_W-1:0] REG_FSC_THR_RESET = 32'h7FFF_0100;
  localparam [REG_WORD_W-1:0] REG_FSC_GUARD_RESET = {VL_LOWER_RESET, VL_RAISE_RESET};
  localparam [REG_WORD_W-1:0] REG_ADP_CFG_RESET = 32'h0CCD_8000;
  localparam [REG_WORD_W-1:0] REG_LAMBDA_RESET = 32'h0000_8000;
  localparam [REG_WORD_W-1:0] REG_SCHED_RESET = 32'h0004_0201;
  localparam [REG_WORD_W-1:0] REG_CAP_CFG_RESET = 32'h0000_0080;
  localparam [REG_WORD_W-1:0] REG_CAP_QUAL_RESET = 32'h8020_8000;

  localparam [REG_WORD_W-1:0] REG_BUILD_VALUE =
      (NUM_CARRIERS << REG_BUILD_CAR) | (DPD_ORDER << REG_BUILD_ORDER) |
      (DPD_MEMORY << REG_BUILD_MEMORY) | (REG_CAP_LOG2 << REG_BUILD_CAP);

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function [REG_WORD_W-1:0] merge_strobed;
    input [REG_WORD_W-1:0] current;
    input [REG_WORD_W-1:0] data;
    input [REG_NUM_BYTES-1:0] strobe;
    integer byte_index;
    begin
      merge_strobed = current;
      for (byte_index = 0; byte_index < REG_NUM_BYTES; byte_index = byte_index + 1) begin
        if (strobe[byte_index]) begin
          merge_strobed[byte_index*REG_BYTE_W+:REG_BYTE_W] = data[byte_index*REG_BYTE_W+:REG_BYTE_W];
        end
      end
    end
  endfunction

  function [REG_FRAME_W-1:0] clamp_frame;
    input [REG_FRAME_W-1:0] value;
    begin
      if (value < VL_FRAME_MIN[REG_FRAME_W-1:0]) clamp_frame = VL_FRAME_MIN[REG_FRAME_W-1:0];
      else if (value > VL_FRAME_MAX[REG_FRAME_W-1:0]) clamp_frame = VL_FRAME_MAX[REG_FRAME_W-1:0];
      else clamp_frame = value;
    end
  endfunction

  function [VL_WINDOW_W-1:0] clamp_window;
    input [VL_WINDOW_W-1:0] value;
    begin
      if (value == {VL_WINDOW_W{1'b0}}) clamp_window = {{(VL_WINDOW_W - 1) {1'b0}}, 1'b1};
      else if (value > VL_WINDOW_MAX[VL_WINDOW_W-1:0])
        clamp_window = VL_WINDOW_MAX[VL_WINDOW_W-1:0];
      else clamp_window = value;
    end
  endfunction

  // ==========================================================================
  // Address decode
  // ==========================================================================
  // The access cycles decode the address, data and strobes registered in
  // the setup cycle, so that refusable writes are judged from registers and
  // not from the ports. The registers have no reset, because a transfer set
  // up in the last cycle of a reset must still find its address.
  reg  [REG_ADDR_W-1:0] reg_addr;
  reg  [REG_WORD_W-1:0] reg_pwdata;
  reg  [           3:0] reg_pstrb;
  wire [REG_ADDR_W-1:0] reg_setup_addr = {paddr[REG_ADDR_W-1:REG_WORD_LSB], {REG_WORD_LSB{1'b0}}};

  always @(posedge clk) begin
    if (psel & ~penable) begin
      reg_addr   <= reg_setup_addr;
      reg_pwdata <= pwdata;
      reg_pstrb  <= pstrb;
    end
  end

  wire [REG_ADDR_W-1:0] reg_cnt_offset = reg_addr - VL_ADDR_CNT_BASE;
  wire [REG_ADDR_W-1:0] reg_car_offset = reg_addr - VL_ADDR_CAR_BASE;
  wire [REG_ADDR_W-1:0] reg_coef_offset = reg_addr - VL_ADDR_COEF_BANK0;
  wire [REG_ADDR_W-1:0] reg_step_offset = reg_addr - VL_ADDR_STEP_BASE;

  wire reg_in_cnt = (reg_addr >= VL_ADDR_CNT_BASE) && (reg_cnt_offset < REG_CNT_SPAN);
  wire reg_in_car = (reg_addr >= VL_ADDR_CAR_BASE) && (reg_car_offset < REG_CAR_SPAN);
  wire reg_in_coef = (reg_addr >= VL_ADDR_COEF_BANK0) && (reg_addr < REG_COEF_END);
  wire reg_in_step = (reg_addr >= VL_ADDR_STEP_BASE) && (reg_step_offset < REG_STEP_SPAN);

  wire [REG_CNT_SEL_W-1:0] reg_cnt_sel = reg_cnt_offset[REG_WORD_LSB+:REG_CNT_SEL_W];
  wire [REG_CAR_SEL_W-1:0] reg_car_sel = reg_car_offset[REG_CAR_LSB+:REG_CAR_SEL_W];
  wire [REG_CAR_LSB-1:0] reg_car_field = reg_car_offset[REG_CAR_LSB-1:0];
  wire reg_coef_bank = reg_coef_offset[REG_BANK_LSB];
  wire [VL_COEF_AW-1:0] reg_coef_index = reg_coef_offset[REG_WORD_LSB+:VL_COEF_AW];
  wire [REG_COEF_K_W-1:0] reg_coef_k = reg_coef_index[REG_COEF_M_W+:REG_COEF_K_W];
  wire [REG_COEF_M_W-1:0] reg_coef_m = reg_coef_index[REG_COEF_M_W-1:0];
  wire reg_coef_mapped = reg_in_coef && (reg_coef_k < REG_ORDER_END) && (reg_coef_m < REG_MEMORY_END);
  wire [REG_STEP_P_W-1:0] reg_step_p = reg_step_offset[REG_STEP_LSB+:REG_STEP_P_W];
  wire reg_step_mapped = reg_in_step && (reg_step_p < REG_STEP_END);

  wire reg_sel_ctrl = (reg_addr == VL_ADDR_CTRL);
  wire reg_sel_cmd = (reg_addr == VL_ADDR_CMD);
  wire reg_sel_frame = (reg_addr == VL_ADDR_FRAME);
  wire reg_sel_cfr_cfg = (reg_addr == VL_ADDR_CFR_CFG);
  wire reg_sel_lim_cfg = (reg_addr == VL_ADDR_LIM_CFG);
  wire reg_sel_status = (reg_addr == VL_ADDR_STATUS);
  wire reg_sel_irq_en = (reg_addr == VL_ADDR_IRQ_EN);
  wire reg_sel_fsc_cfg = (reg_addr == VL_ADDR_FSC_CFG);
  wire reg_sel_fsc_thr = (reg_addr == VL_ADDR_FSC_THR);
  wire reg_sel_fsc_guard = (reg_addr == VL_ADDR_FSC_GUARD);
  wire reg_sel_adp_cfg = (reg_addr == VL_ADDR_ADP_CFG);
  wire reg_sel_lambda = (reg_addr == VL_ADDR_ADP_LAMBDA);
  wire reg_sel_sched = (reg_addr == VL_ADDR_ADP_SCHED);
  wire reg_sel_cap_cfg = (reg_addr == VL_ADDR_CAP_CFG);
  wire reg_sel_cap_qual = (reg_addr == VL_ADDR_CAP_QUAL);
  wire reg_sel_cap_addr = (reg_addr == VL_ADDR_CAP_ADDR);
  wire reg_sel_cap_data = (reg_addr == VL_ADDR_CAP_DATA);
  wire reg_sel_shadow = reg_in_car && ((reg_car_field == VL_CAR_SH_FREQ) ||
                                       (reg_car_field == VL_CAR_SH_CFG) ||
                                       (reg_car_field == VL_CAR_SH_BUDGET));

  // The read ports follow paddr without a register so that the coefficient
  // or step is back in the first access cycle.
  wire [REG_ADDR_W-1:0] reg_setup_coef = reg_setup_addr - VL_ADDR_COEF_BANK0;
  wire [REG_ADDR_W-1:0] reg_setup_step = reg_setup_addr - VL_ADDR_STEP_BASE;
  wire reg_setup_cap_data = (reg_setup_addr == VL_ADDR_CAP_DATA);

  always @* begin
    reg_coef_rd_bank  = reg_setup_coef[REG_BANK_LSB];
    reg_coef_rd_index = reg_setup_coef[REG_WORD_LSB+:VL_COEF_AW];
    reg_step_rd_index = reg_setup_step[REG_STEP_LSB+:REG_STEP_P_W];
    reg_step_rd_imag  = reg_setup_step[REG_STEP_IMAG];
  end

  // ==========================================================================
  // Global registers
  // ==========================================================================
  reg  [REG_WORD_W-1:0] reg_ctrl_q;
  reg  [REG_WORD_W-1:0] reg_frame_q;
  reg  [REG_WORD_W-1:0] reg_cfr_cfg_q;
  reg  [REG_WORD_W-1:0] reg_lim_cfg_q;
  reg  [REG_WORD_W-1:0] reg_irq_en_q;
  reg  [REG_WORD_W-1:0] reg_fsc_cfg_q;
  reg  [REG_WORD_W-1:0] reg_fsc_thr_q;
  reg  [REG_WORD_W-1:0] reg_fsc_guard_q;
  reg  [REG_WORD_W-1:0] reg_adp_cfg_q;
  reg  [REG_WORD_W-1:0] reg_lambda_q;
  reg  [REG_WORD_W-1:0] reg_sched_q;
  reg  [REG_WORD_W-1:0] reg_cap_cfg_q;
  reg  [REG_WORD_W-1:0] reg_cap_qual_q;
  reg  [REG_WORD_W-1:0] reg_cap_addr_q;

  reg  [REG_WORD_W-1:0] reg_rd_value;
  wire [REG_WORD_W-1:0] reg_merged = merge_strobed(reg_rd_value, reg_pwdata, reg_pstrb);
  wire                  reg_wr_go = psel & penable & pready & pwrite & ~pslverr;
  wire                  reg_wr_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ctrl_q      <= VL_CTRL_RESET;
      reg_frame_q     <= REG_FRAME_RESET;
      reg_cfr_cfg_q   <= REG_CFR_CFG_RESET;
      reg_lim_cfg_q   <= REG_LIM_CFG_RESET;
      reg_irq_en_q    <= {REG_WORD_W{1'b0}};
      reg_fsc_cfg_q   <= REG_FSC_CFG_RESET;
      reg_fsc_thr_q   <= REG_FSC_THR_RESET;
      reg_fsc_guard_q <= REG_FSC_GUARD_RESET;
      reg_adp_cfg_q   <= REG_ADP_CFG_RESET;
      reg_lambda_q    <= REG_LAMBDA_RESET;
      reg_sched_q     <= REG_SCHED_RESET;
      reg_cap_cfg_q   <= REG_CAP_CFG_RESET;
      reg_cap_qual_q  <= REG_CAP_QUAL_RESET;
    end else if (reg_wr_go) begin
      if (reg_sel_ctrl) reg_ctrl_q <= reg_merged & REG_CTRL_MASK;
      if (reg_sel_frame) begin
        reg_frame_q <= {
          {(REG_WORD_W - REG_FRAME_W) {1'b0}}, clamp_frame(reg_merged[REG_FRAME_W-1:0])
        };
      end
      if (reg_sel_cfr_cfg) begin
        reg_cfr_cfg_q <= {
          {(REG_WORD_W - REG_WINDOW_LSB - VL_WINDOW_W) {1'b0}},
          clamp_window(reg_merged[REG_WINDOW_LSB+:VL_WINDOW_W]),
          reg_merged[VL_THRESH_W-1:0]
        };
      end
      if (reg_sel_lim_cfg) reg_lim_cfg_q <= reg_merged & REG_LIM_CFG_MASK;
      if (reg_sel_irq_en) reg_irq_en_q <= reg_merged & REG_IRQ_EN_MASK;
      if (reg_sel_fsc_cfg) reg_fsc_cfg_q <= reg_merged & REG_FSC_CFG_MASK;
      if (reg_sel_fsc_thr) reg_fsc_thr_q <= reg_merged & REG_FSC_THR_MASK;
      if (reg_sel_fsc_guard) reg_fsc_guard_q <= reg_merged & REG_FSC_GUARD_MASK;
      if (reg_sel_adp_cfg) reg_adp_cfg_q <= reg_merged & REG_ADP_CFG_MASK;
      if (reg_sel_lambda) reg_lambda_q <= reg_merged & REG_LAMBDA_MASK;
      if (reg_sel_sched) reg_sched_q <= reg_merged & REG_SCHED_MASK;
      if (reg_sel_cap_cfg) reg_cap_cfg_q <= reg_merged & REG_CAP_CFG_MASK;
      if (reg_sel_cap_qual) reg_cap_qual_q <= reg_merged & REG_CAP_QUAL_MASK;
    end
  end

  assign reg_enable     = reg_ctrl_q[VL_CTRL_ENABLE];
  assign reg_cfr_en     = reg_ctrl_q[VL_CTRL_CFR_EN];
  assign reg_dpd_bypass = reg_ctrl_q[VL_CTRL_BYPASS];
  assign reg_lim_en     = reg_ctrl_q[VL_CTRL_LIM_EN];
  assign reg_adapt_en   = reg_ctrl_q[VL_CTRL_ADAPT_EN];
  assign reg_adapt_cont = reg_ctrl_q[VL_CTRL_ADAPT_CONT];
  assign reg_step_only  = reg_ctrl_q[VL_CTRL_STEP_ONLY];
  assign reg_frame_log2 = reg_frame_q[REG_FRAME_W-1:0];
  assign reg_threshold  = reg_cfr_cfg_q[VL_THRESH_W-1:0];
  assign reg_window     = reg_cfr_cfg_q[REG_WINDOW_LSB+:VL_WINDOW_W];
  assign reg_lim_level  = reg_lim_cfg_q[REG_LIMIT_W-1:0];
  assign reg_irq_en     = reg_irq_en_q[VL_NUM_STATUS-1:0];
  assign reg_fsc_cfg    = reg_fsc_cfg_q;
  assign reg_fsc_thr    = reg_fsc_thr_q;
  assign reg_fsc_guard  = reg_fsc_guard_q;
  assign reg_adp_cfg    = reg_adp_cfg_q;
  assign reg_adp_lambda = reg_lambda_q[REG_LAMBDA_W-1:0];
  assign reg_adp_sched  = reg_sched_q;
  assign reg_cap_cfg    = reg_cap_cfg_q;
  assign reg_cap_qual   = reg_cap_qual_q;

  // ==========================================================================
  // Carrier shadow and active registers
  // ==========================================================================
  genvar car;
  generate
    for (car = 0; car < NUM_CARRIERS; car = car + 1) begin : g_car
      reg  [  VL_FREQ_W-1:0] reg_sh_freq_q;
      reg  [ VL_CLASS_W-1:0] reg_sh_class_q;
      reg  [VL_BUDGET_W-1:0] reg_sh_budget_q;
      reg                    reg_sh_enable_q;
      reg  [  VL_FREQ_W-1:0] reg_act_freq_q;
      reg  [ VL_CLASS_W-1:0] reg_act_class_q;
      reg  [VL_BUDGET_W-1:0] reg_act_budget_q;
      reg                    reg_act_enable_q;
      wire                   reg_wr_car = reg_wr_ok && reg_in_car && (reg_car_sel == car);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_sh_freq_q    <= {VL_FREQ_W{1'b0}};
          reg_sh_class_q   <= {VL_CLASS_W{1'b0}};
          reg_sh_budget_q  <= {VL_BUDGET_W{1'b0}};
          reg_sh_enable_q  <= 1'b0;
          reg_act_freq_q   <= {VL_FREQ_W{1'b0}};
          reg_act_class_q  <= {VL_CLASS_W{1'b0}};
          reg_act_budget_q <= {VL_BUDGET_W{1'b0}};
          reg_act_enable_q <= 1'b0;
        end else begin
          if (reg_wr_car && (reg_car_field == VL_CAR_SH_FREQ)) begin
            reg_sh_freq_q <= reg_merged[VL_FREQ_W-1:0];
          end
          if (reg_wr_car && (reg_car_field == VL_CAR_SH_CFG)) begin
            reg_sh_class_q  <= reg_merged[REG_CFG_CLASS_LSB+:VL_CLASS_W];
            reg_sh_enable_q <= reg_merged[REG_CFG_ENABLE];
          end
          if (reg_wr_car && (reg_car_field == VL_CAR_SH_BUDGET)) begin
            reg_sh_budget_q <= reg_merged[VL_BUDGET_W-1:0];
          end
          if (seq_commit_apply) begin
            reg_act_freq_q   <= reg_sh_freq_q;
            reg_act_class_q  <= reg_sh_class_q;
            reg_act_budget_q <= reg_sh_budget_q;
            reg_act_enable_q <= reg_sh_enable_q;
          end
        end
      end

      assign reg_sh_freq[car*VL_FREQ_W+:VL_FREQ_W]        = reg_sh_freq_q;
      assign reg_sh_class[car*VL_CLASS_W+:VL_CLASS_W]     = reg_sh_class_q;
      assign reg_sh_budget[car*VL_BUDGET_W+:VL_BUDGET_W]  = reg_sh_budget_q;
      assign reg_sh_enable[car]                           = reg_sh_enable_q;
      assign reg_act_freq[car*VL_FREQ_W+:VL_FREQ_W]       = reg_act_freq_q;
      assign reg_act_class[car*VL_CLASS_W+:VL_CLASS_W]    = reg_act_class_q;
      assign reg_act_budget[car*VL_BUDGET_W+:VL_BUDGET_W] = reg_act_budget_q;
      assign reg_act_enable[car]                          = reg_act_enable_q;
    end
  endgenerate

  // ==========================================================================
  // Read data and access checks
  // ==========================================================================
  reg     [REG_WORD_W-1:0] reg_state_word;
  reg     [REG_WORD_W-1:0] reg_eff_word;
  reg     [REG_WORD_W-1:0] reg_car_word;
  reg                      reg_hit;
  reg                      reg_read_only;
  integer                  car_index;
  integer                  cnt_index;

  // STATE and CFR_EFF
  always @* begin
    reg_state_word = {REG_WORD_W{1'b0}};
    reg_state_word[VL_STATE_COMMIT_PEND] = seq_commit_pending;
    reg_state_word[VL_STATE_SYNTH_BUSY] = fsc_synth_busy;
    reg_state_word[VL_STATE_PULSE_BANK] = fsc_bank_sel;
    reg_state_word[VL_STATE_PULSE_VALID] = fsc_bank_valid;
    reg_state_word[VL_STATE_COEF_ACTIVE] = seq_coef_bank;
    reg_state_word[VL_STATE_COEF_COMMIT] = seq_coef_committed;
    reg_state_word[VL_STATE_TRIAL] = seq_trial;
    reg_state_word[VL_STATE_HOST_LOADED+:REG_NUM_BANKS] = seq_host_loaded;
    reg_state_word[VL_STATE_UPDATE_PEND] = fsc_update_pend;
    reg_state_word[VL_STATE_ENGINE+:REG_ENGINE_W] = seq_engine_state;

    reg_eff_word = {REG_WORD_W{1'b0}};
    reg_eff_word[VL_THRESH_W-1:0] = fsc_ctx_tag ? fsc_ctx_thresh[VL_THRESH_W+:VL_THRESH_W] :
        fsc_ctx_thresh[VL_THRESH_W-1:0];
    reg_eff_word[REG_WINDOW_LSB+:VL_WINDOW_W] = fsc_ctx_tag ? fsc_ctx_window[VL_WINDOW_W+:VL_WINDOW_W] :
        fsc_ctx_window[VL_WINDOW_W-1:0];
    reg_eff_word[REG_EFF_ACTIVE] = fsc_ctx_active[fsc_ctx_tag];
    reg_eff_word[REG_EFF_BANK] = fsc_bank_sel;
    reg_eff_word[REG_EFF_VALID] = fsc_bank_valid;
  end

  // carrier word
  always @* begin
    reg_car_word = {REG_WORD_W{1'b0}};
    for (car_index = 0; car_index < NUM_CARRIERS; car_index = car_index + 1) begin
      if (reg_car_sel == car_index[REG_CAR_SEL_W-1:0]) begin
        case (reg_car_field)
          VL_CAR_SH_FREQ: reg_car_word[VL_FREQ_W-1:0] = reg_sh_freq[car_index*VL_FREQ_W+:VL_FREQ_W];
          VL_CAR_SH_CFG: begin
            reg_car_word[REG_CFG_ENABLE] = reg_sh_enable[car_index];
            reg_car_word[REG_CFG_CLASS_LSB+:VL_CLASS_W] = reg_sh_class[car_index*VL_CLASS_W+:VL_CLASS_W];
          end
          VL_CAR_SH_BUDGET:
          reg_car_word[VL_BUDGET_W-1:0] = reg_sh_budget[car_index*VL_BUDGET_W+:VL_BUDGET_W];
          VL_CAR_ACT_FREQ:
          reg_car_word[VL_FREQ_W-1:0] = reg_act_freq[car_index*VL_FREQ_W+:VL_FREQ_W];
          VL_CAR_ACT_CFG: begin
            reg_car_word[REG_CFG_ENABLE] = reg_act_enable[car_index];
            reg_car_word[REG_CFG_CLASS_LSB+:VL_CLASS_W] = reg_act_class[car_index*VL_CLASS_W+:VL_CLASS_W];
          end
          VL_CAR_ACT_BUDGET:
          reg_car_word[VL_BUDGET_W-1:0] = reg_act_budget[car_index*VL_BUDGET_W+:VL_BUDGET_W];
          VL_CAR_WEIGHT:
          reg_car_word[VL_WEIGHT_W-1:0] = fsc_weight[car_index*VL_WEIGHT_W+:VL_WEIGHT_W];
          VL_CAR_SHARE: reg_car_word = fsc_share[car_index*REG_WORD_W+:REG_WORD_W];
          default: reg_car_word = {REG_WORD_W{1'b0}};
        endcase
      end
    end
  end

  always @* begin
    reg_hit       = 1'b1;
    reg_read_only = 1'b0;
    reg_rd_value  = {REG_WORD_W{1'b0}};
    if (reg_in_cnt) begin
      for (cnt_index = 0; cnt_index < VL_NUM_CNT; cnt_index = cnt_index + 1) begin
        if (reg_cnt_sel == cnt_index[REG_CNT_SEL_W-1:0])
          reg_rd_value = seq_cnt[cnt_index*VL_CNT_W+:VL_CNT_W];
      end
    end else if (reg_in_car) begin
      reg_rd_value  = reg_car_word;
      reg_read_only = ~reg_sel_shadow;
    end else if (reg_in_coef) begin
      reg_hit      = reg_coef_mapped;
      reg_rd_value = act_coef_rd_data;
    end else if (reg_in_step) begin
      reg_hit       = reg_step_mapped;
      reg_read_only = 1'b1;
      reg_rd_value  = nwt_step_rd_data;
    end else begin
      case (reg_addr)
        VL_ADDR_ID: begin
          reg_rd_value  = VL_ID_VALUE;
          reg_read_only = 1'b1;
        end
        VL_ADDR_BUILD: begin
          reg_rd_value  = REG_BUILD_VALUE;
          reg_read_only = 1'b1;
        end
        VL_ADDR_CTRL: reg_rd_value = reg_ctrl_q;
        VL_ADDR_CMD: reg_rd_value = {REG_WORD_W{1'b0}};
        VL_ADDR_FRAME: reg_rd_value = reg_frame_q;
        VL_ADDR_CFR_CFG: reg_rd_value = reg_cfr_cfg_q;
        VL_ADDR_CFR_EFF: begin
          reg_rd_value  = reg_eff_word;
          reg_read_only = 1'b1;
        end
        VL_ADDR_LIM_CFG: reg_rd_value = reg_lim_cfg_q;
        VL_ADDR_STATUS: reg_rd_value[VL_NUM_STATUS-1:0] = seq_status;
        VL_ADDR_IRQ_EN: reg_rd_value = reg_irq_en_q;
        VL_ADDR_STATE: begin
          reg_rd_value  = reg_state_word;
          reg_read_only = 1'b1;
        end
        VL_ADDR_FSC_CFG: reg_rd_value = reg_fsc_cfg_q;
        VL_ADDR_FSC_THR: reg_rd_value = reg_fsc_thr_q;
        VL_ADDR_FSC_GUARD: reg_rd_value = reg_fsc_guard_q;
        VL_ADDR_ADP_CFG: reg_rd_value = reg_adp_cfg_q;
        VL_ADDR_ADP_LAMBDA: reg_rd_value = reg_lambda_q;
        VL_ADDR_ADP_SCHED: reg_rd_value = reg_sched_q;
        VL_ADDR_CAP_CFG: reg_rd_value = reg_cap_cfg_q;
        VL_ADDR_CAP_QUAL: reg_rd_value = reg_cap_qual_q;
        VL_ADDR_ADP_STAT: begin
          reg_rd_value  = seq_adp_stat;
          reg_read_only = 1'b1;
        end
        VL_ADDR_ADP_EREF: begin
          reg_rd_value  = seq_eref;
          reg_read_only = 1'b1;
        end
        VL_ADDR_ADP_ETRIAL: begin
          reg_rd_value  = seq_etrial;
          reg_read_only = 1'b1;
        end
        VL_ADDR_ADP_GINV: begin
          reg_rd_value  = cap_ginv;
          reg_read_only = 1'b1;
        end
        VL_ADDR_ADP_PREF: begin
          reg_rd_value  = seq_pref;
          reg_read_only = 1'b1;
        end
        VL_ADDR_ADP_PTRIAL: begin
          reg_rd_value  = seq_ptrial;
          reg_read_only = 1'b1;
        end
        VL_ADDR_ADP_DELAY: begin
          reg_rd_value[REG_DELAY_W-1:0] = cap_delay;
          reg_read_only = 1'b1;
        end
        VL_ADDR_CAP_ADDR: reg_rd_value = reg_cap_addr_q;
        VL_ADDR_CAP_DATA: reg_read_only = 1'b1;
        default: reg_hit = 1'b0;
      endcase
    end
  end

  // ==========================================================================
  // APB access
  // ==========================================================================
  wire [REG_WORD_W-1:0] reg_strobe_mask;
  genvar lane;
  generate
    for (lane = 0; lane < REG_NUM_BYTES; lane = lane + 1) begin : g_lane
      assign reg_strobe_mask[lane*REG_BYTE_W+:REG_BYTE_W] = {REG_BYTE_W{reg_pstrb[lane]}};
    end
  endgenerate

  wire [REG_WORD_W-1:0] reg_wr_ones = reg_pwdata & reg_strobe_mask;
  wire reg_engine_idle = (seq_engine_state == VL_ENGINE_IDLE);

  reg reg_cap_wait;
  reg reg_cap_got;
  reg [REG_WORD_W-1:0] reg_cap_data_q;

  // A CAP_DATA read goes out in the setup cycle, because the capture unit
  // takes up to three cycles to answer and the transfer may wait four.
  assign reg_cap_rd_en    = psel & ~penable & ~pwrite & reg_setup_cap_data & reg_engine_idle;
  assign reg_cap_rd_mem   = reg_cap_addr_q[VL_CAPADDR_MEM_SHIFT+:REG_CAP_MEM_W];
  assign reg_cap_rd_index = reg_cap_addr_q[REG_CAP_INDEX_W-1:0];

  wire reg_access = psel & penable & ~pready;
  wire reg_first_cycle = reg_access & ~reg_cap_wait;
  wire reg_cap_ready = reg_access & reg_cap_wait & (reg_cap_got | cap_rd_valid);

  // Commands, shadow and coefficient writes are judged on the sequencer
  // state of the first access cycle and act at the edge that ends it, since
  // the engine may change that state by the completing edge.
  wire reg_commit_req = reg_wr_ones[VL_CMD_COMMIT];
  wire reg_swap_req = reg_wr_ones[VL_CMD_SWAP];
  wire reg_cmd_refused = (reg_commit_req & seq_commit_pending) | (reg_swap_req & ~seq_swap_ok);

  // A CAP_DATA read that reaches the one-wait-state path was refused at setup.
  wire reg_rd_refused = reg_sel_cap_data | (reg_in_step & ~reg_engine_idle);

  wire reg_error = ~reg_hit | (~pwrite & reg_rd_refused) |
      (pwrite & (reg_read_only | (reg_sel_shadow & seq_commit_pending) |
                 (reg_sel_cmd & reg_cmd_refused) |
                 (reg_in_coef & ~seq_coef_wr_ok[reg_coef_bank])));

  assign reg_wr_ok = reg_first_cycle & pwrite & ~reg_error;

  always @* begin
    reg_cmd_commit    = reg_wr_ok & reg_sel_cmd & reg_commit_req;
    reg_cmd_swap      = reg_wr_ok & reg_sel_cmd & reg_swap_req;
    reg_coef_wr_en    = reg_wr_ok & reg_in_coef;
    reg_coef_wr_bank  = reg_coef_bank;
    reg_coef_wr_index = reg_coef_index;
    reg_coef_wr_data  = reg_merged;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready         <= 1'b0;
      pslverr        <= 1'b0;
      prdata         <= {REG_WORD_W{1'b0}};
      reg_status_clr <= {VL_NUM_STATUS{1'b0}};
      reg_cnt_clr    <= {VL_NUM_CNT{1'b0}};
    end else begin
      pready  <= reg_first_cycle | reg_cap_ready;
      pslverr <= reg_first_cycle & reg_error;
      if (reg_cap_ready) prdata <= reg_cap_got ? reg_cap_data_q : cap_rd_data;
      else if (reg_first_cycle & ~pwrite & ~reg_error) prdata <= reg_rd_value;
      else prdata <= {REG_WORD_W{1'b0}};

      reg_status_clr <= (reg_wr_ok & reg_sel_status) ? reg_wr_ones[VL_NUM_STATUS-1:0] :
                                                       {VL_NUM_STATUS{1'b0}};
      reg_cnt_clr    <= (reg_wr_ok & reg_in_cnt) ?
          ({{(VL_NUM_CNT - 1) {1'b0}}, 1'b1} << reg_cnt_sel) : {VL_NUM_CNT{1'b0}};
    end
  end

  // ==========================================================================
  // Capture window
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_cap_addr_q <= {REG_WORD_W{1'b0}};
      reg_cap_wait   <= 1'b0;
      reg_cap_got    <= 1'b0;
    end else begin
      if (reg_wr_go && reg_sel_cap_addr) begin
        reg_cap_addr_q <= reg_merged & REG_CAP_ADDR_MASK;
      end else if (reg_cap_ready) begin
        reg_cap_addr_q[REG_CAP_INDEX_W-1:0] <= reg_cap_addr_q[REG_CAP_INDEX_W-1:0] + 1'b1;
      end

      if (reg_cap_rd_en) reg_cap_wait <= 1'b1;
      else if (reg_cap_ready) reg_cap_wait <= 1'b0;

      if (reg_cap_ready) reg_cap_got <= 1'b0;
      else if ((reg_cap_rd_en | reg_cap_wait) & cap_rd_valid) reg_cap_got <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if ((reg_cap_rd_en | reg_cap_wait) & cap_rd_valid & ~reg_cap_got) reg_cap_data_q <= cap_rd_data;
  end

  // pprot and the byte offset are ignored by the map
  // verilator lint_off UNUSEDSIGNAL
  wire reg_unused = &{1'b0, pprot, paddr[REG_WORD_LSB-1:0]};
  // verilator lint_on UNUSEDSIGNAL
endmodule
