// ============================================================================
// vl_reg_chk.sv : bound assertions for the APB register file
// ============================================================================
module vl_reg_chk #(
    parameter int NUM_CARRIERS = 8,
    parameter int DPD_ORDER    = 7,
    parameter int DPD_MEMORY   = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       psel,
    input logic                       penable,
    input logic                       pwrite,
    input logic [               11:0] paddr,
    input logic [               31:0] pwdata,
    input logic [                3:0] pstrb,
    input logic                       pready,
    input logic [               31:0] prdata,
    input logic                       pslverr,
    input logic                       reg_enable,
    input logic                       reg_cfr_en,
    input logic                       reg_dpd_bypass,
    input logic                       reg_lim_en,
    input logic                       reg_adapt_en,
    input logic                       reg_adapt_cont,
    input logic                       reg_step_only,
    input logic [                4:0] reg_frame_log2,
    input logic [               15:0] reg_threshold,
    input logic [                3:0] reg_window,
    input logic [               15:0] reg_lim_level,
    input logic [               31:0] reg_fsc_cfg,
    input logic [               31:0] reg_fsc_thr,
    input logic [               31:0] reg_adp_cfg,
    input logic [               23:0] reg_adp_lambda,
    input logic [               31:0] reg_adp_sched,
    input logic [               31:0] reg_cap_cfg,
    input logic [               31:0] reg_cap_qual,
    input logic [               13:0] reg_irq_en,
    input logic [NUM_CARRIERS*32-1:0] reg_sh_freq,
    input logic [ NUM_CARRIERS*2-1:0] reg_sh_class,
    input logic [NUM_CARRIERS*16-1:0] reg_sh_budget,
    input logic [   NUM_CARRIERS-1:0] reg_sh_enable,
    input logic [NUM_CARRIERS*32-1:0] reg_act_freq,
    input logic [ NUM_CARRIERS*2-1:0] reg_act_class,
    input logic [NUM_CARRIERS*16-1:0] reg_act_budget,
    input logic [   NUM_CARRIERS-1:0] reg_act_enable,
    input logic                       reg_cmd_commit,
    input logic                       reg_cmd_swap,
    input logic [               13:0] reg_status_clr,
    input logic [               14:0] reg_cnt_clr,
    input logic                       reg_coef_wr_en,
    input logic                       reg_coef_wr_bank,
    input logic                       seq_commit_apply,
    input logic                       seq_commit_pending,
    input logic                       seq_swap_ok,
    input logic [                1:0] seq_coef_wr_ok,
    input logic [                3:0] seq_engine_state,
    input logic                       reg_cap_rd_en,
    input logic [               15:0] reg_cap_rd_index,
    input logic                       reg_cap_wait,
    input logic                       reg_in_step
);

  `include "vl_defs.vh"
  `include "vl_regmap.vh"

  localparam int CHK_CAR_W = VL_FREQ_W + VL_CLASS_W + VL_BUDGET_W + 1;
  localparam int CHK_CTRL_BITS = 7;
  localparam int CHK_CAP_MAX_WAIT = 4;
  localparam logic [9:0] CHK_CAP_DATA_WORD = VL_ADDR_CAP_DATA[11:2];
  localparam int CHK_FRAME_W = 5;
  localparam int CHK_WORD_W = 32;
  localparam int CHK_WORD_REGS = 6;
  localparam int CHK_LAMBDA_W = 24;
  localparam int CHK_GLOBAL_W = CHK_CTRL_BITS + CHK_FRAME_W + 2 * VL_THRESH_W + VL_WINDOW_W +
      CHK_WORD_REGS * CHK_WORD_W + CHK_LAMBDA_W + VL_NUM_STATUS;

  wire chk_access = psel && penable;

  wire chk_first = chk_access && !pready && !reg_cap_wait;
  wire chk_early = reg_cmd_commit || reg_cmd_swap || reg_coef_wr_en;
  wire chk_late = (|reg_status_clr) || (|reg_cnt_clr);

  // writes judged in the first access cycle
  wire [11:0] chk_addr = {paddr[11:2], 2'b00};
  wire [11:0] chk_car_offset = chk_addr - VL_ADDR_CAR_BASE;
  wire [11:0] chk_coef_offset = chk_addr - VL_ADDR_COEF_BANK0;
  wire chk_sel_cmd = chk_addr == VL_ADDR_CMD;
  wire chk_sel_shadow = chk_addr >= VL_ADDR_CAR_BASE &&
      int'(chk_car_offset) < NUM_CARRIERS * int'(VL_CAR_STRIDE) &&
      (chk_car_offset[4:0] == VL_CAR_SH_FREQ || chk_car_offset[4:0] == VL_CAR_SH_CFG ||
       chk_car_offset[4:0] == VL_CAR_SH_BUDGET);
  wire chk_coef_bank = chk_coef_offset[9];
  wire chk_sel_coef = chk_addr >= VL_ADDR_COEF_BANK0 && chk_addr < VL_ADDR_COEF_BANK1 + 12'h200 &&
      int'(chk_coef_offset[8:5]) < DPD_ORDER && int'(chk_coef_offset[4:2]) < DPD_MEMORY;
  wire chk_commit_req = pstrb[0] && pwdata[VL_CMD_COMMIT];
  wire chk_swap_req = pstrb[0] && pwdata[VL_CMD_SWAP];
  wire chk_cmd_ok = !(chk_commit_req && seq_commit_pending) && !(chk_swap_req && !seq_swap_ok);

  wire [NUM_CARRIERS*CHK_CAR_W-1:0] chk_shadow = {
    reg_sh_freq, reg_sh_class, reg_sh_budget, reg_sh_enable
  };
  wire [CHK_GLOBAL_W-1:0] chk_global = {
    reg_enable,
    reg_cfr_en,
    reg_dpd_bypass,
    reg_lim_en,
    reg_adapt_en,
    reg_adapt_cont,
    reg_step_only,
    reg_frame_log2,
    reg_threshold,
    reg_window,
    reg_lim_level,
    reg_fsc_cfg,
    reg_fsc_thr,
    reg_adp_cfg,
    reg_adp_lambda,
    reg_adp_sched,
    reg_cap_cfg,
    reg_cap_qual,
    reg_irq_en
  };
  wire [NUM_CARRIERS*CHK_CAR_W-1:0] chk_active = {
    reg_act_freq, reg_act_class, reg_act_budget, reg_act_enable
  };

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic chk_first_prev;
  logic chk_wait_prev;
  logic chk_early_prev;
  logic chk_step_read_ok;
  logic [NUM_CARRIERS*CHK_CAR_W-1:0] chk_shadow_prev;
  logic [NUM_CARRIERS*CHK_CAR_W-1:0] chk_active_prev;
  logic [CHK_GLOBAL_W-1:0] chk_global_prev;

  always_ff @(posedge clk) begin
    chk_first_prev  <= chk_access && !pready && !reg_cap_wait;
    chk_wait_prev   <= chk_access && !pready && reg_cap_wait;
    chk_early_prev  <= chk_early;
    chk_shadow_prev <= chk_shadow;
    chk_active_prev <= chk_active;
    chk_global_prev <= chk_global;
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // From the second edge of a reset, because a run from random state starts
  // with reset already low and its flip-flops only clear at the first edge.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready && !pslverr && prdata == '0)
  else $error("APB outputs active during reset");

  // ---------------------------------------------------------------------------
  // APB handshake
  // ---------------------------------------------------------------------------
  a_first_access_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_access && !pready && !reg_cap_wait |=> pready)
  else $error("pready missing in the second access cycle");

  a_ready_in_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready |-> chk_access && (chk_first_prev || chk_wait_prev))
  else $error("pready outside the second access cycle or a capture read");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("pslverr outside the completing cycle");

  a_rdata_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(pready && !pwrite) |-> prdata == '0)
  else $error("prdata nonzero outside the completing cycle of a read");

  // ---------------------------------------------------------------------------
  // Refused transfers
  // ---------------------------------------------------------------------------
  a_error_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> !chk_late && !chk_early_prev)
  else $error("a refused transfer issued a command, clear or coefficient write");

  a_error_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && pslverr |-> chk_shadow == chk_shadow_prev ##1
      chk_shadow == chk_shadow_prev && chk_global == chk_global_prev)
  else $error("a refused transfer changed a register");

  a_late_effect_on_accepted_write :
  assert property (@(posedge clk) disable iff (!rst_n) chk_late |-> pready && pwrite && !pslverr)
  else $error("clear outside the completing cycle of an accepted write");

  a_early_effect_when_judged :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_early |-> chk_first && pwrite ##1 pready && !pslverr)
  else $error("command or coefficient write outside the first cycle of an accepted write");

  a_pulses_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_early |=> !chk_early) and (chk_late |=> !chk_late))
  else $error("command or clear held for more than one cycle");

  // ---------------------------------------------------------------------------
  // Decisions on the state of the judging cycle
  // ---------------------------------------------------------------------------
  // Each of these writes is decided on the sequencer state of its first
  // access cycle and acts at the edge that ends it, so the decision, the
  // effect and pslverr in the completing cycle always agree.
  a_cmd_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_first && pwrite && chk_sel_cmd |->
      reg_cmd_commit == (chk_cmd_ok && chk_commit_req) &&
      reg_cmd_swap == (chk_cmd_ok && chk_swap_req) ##1 pslverr == !$past(
      chk_cmd_ok
  ))
  else $error("CMD not decided on the state of its first access cycle");

  a_coef_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_first && pwrite && chk_sel_coef |->
      reg_coef_wr_en == seq_coef_wr_ok[chk_coef_bank] && reg_coef_wr_bank == chk_coef_bank ##1
      pslverr == !$past(
      seq_coef_wr_ok[chk_coef_bank]
  ))
  else $error("coefficient write not decided on the state of its first access cycle");

  a_shadow_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_first && pwrite && chk_sel_shadow |=> pslverr == $past(
      seq_commit_pending
  ))
  else $error("shadow write not decided on COMMIT_PEND of its first access cycle");

  a_shadow_changes_when_judged :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(chk_first && pwrite && chk_sel_shadow && !seq_commit_pending) |=>
      chk_shadow == chk_shadow_prev)
  else $error("shadow register changed other than at the edge of an accepted shadow write");

  // ---------------------------------------------------------------------------
  // Commit and banks
  // ---------------------------------------------------------------------------
  a_shadow_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_commit_pending |=> chk_shadow == chk_shadow_prev)
  else $error("shadow register written while a commit is pending");

  a_commit_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) reg_cmd_commit |-> !seq_commit_pending)
  else $error("commit issued while one is pending");

  a_active_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_commit_apply |=> chk_active == chk_shadow_prev)
  else $error("active carrier registers differ from the shadow after a commit");

  a_active_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_commit_apply |=> chk_active == chk_active_prev)
  else $error("active carrier register changed without a commit");

  a_coef_write_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_coef_wr_en |-> seq_coef_wr_ok[reg_coef_wr_bank])
  else $error("coefficient write forwarded to a bank that may not be written");

  a_swap_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) reg_cmd_swap |-> seq_swap_ok)
  else $error("swap issued while not allowed");

  // ---------------------------------------------------------------------------
  // Capture and step windows
  // ---------------------------------------------------------------------------
  wire chk_cap_data = paddr[11:2] == CHK_CAP_DATA_WORD;

  a_cap_read_at_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_cap_rd_en |-> psel && !penable && !pwrite && chk_cap_data &&
      seq_engine_state == VL_ENGINE_IDLE)
  else $error("capture read issued outside the setup of an idle-engine CAP_DATA read");

  a_cap_read_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_cap_rd_en |-> ##[2:CHK_CAP_MAX_WAIT+1] pready)
  else $error("CAP_DATA read took more than four wait states");

  a_cap_read_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) reg_cap_wait && pready |-> !pslverr)
  else $error("issued capture read completed with an error");

  a_cap_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_access && !pready && chk_cap_data && !pwrite && !reg_cap_wait |=> pslverr)
  else $error("CAP_DATA read refused at setup completed without an error");

  a_cap_index_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_cap_wait && pready |=> reg_cap_rd_index == $past(
      reg_cap_rd_index
  ) + 1'b1)
  else $error("capture index did not advance after a CAP_DATA read");

  always_ff @(posedge clk) begin
    chk_step_read_ok <= chk_access && !pready && !pwrite && reg_in_step &&
        seq_engine_state == VL_ENGINE_IDLE;
  end

  a_step_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && !pwrite && !pslverr && reg_in_step |-> chk_step_read_ok)
  else $error("step window read accepted while the engine was busy");

  // ---------------------------------------------------------------------------
  // Clamped fields
  // ---------------------------------------------------------------------------
  a_frame_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(reg_frame_log2) >= VL_FRAME_MIN && int'(reg_frame_log2) <= VL_FRAME_MAX)
  else $error("FRAME_LOG2 outside its range");

  a_window_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_window != '0 && int'(reg_window) <= VL_WINDOW_MAX)
  else $error("WINDOW outside its range");

endmodule
