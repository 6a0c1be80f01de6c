// ============================================================================
// vl_reg_bits_tb.sv : register bits stored and returned by vl_reg
// ============================================================================

`include "vl_tb_build.svh"

module vl_reg_bits_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int NUM_CARRIERS = `TB_NUM_CARRIERS;
  localparam int DPD_ORDER = `TB_DPD_ORDER;
  localparam int DPD_MEMORY = `TB_DPD_MEMORY;
  localparam int CAP_DEPTH = `TB_CAP_DEPTH;

  localparam int TB_WORDS = 1024;
  localparam int TB_WAIT_LIMIT = 16;

  // ---------------------------------------------------------------------------
  // Clock and unit under test
  // ---------------------------------------------------------------------------
  `include "vl_unit_tb.svh"

  logic rst_n = 1'b0;

  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  logic        reg_cmd_commit;
  logic        reg_cmd_swap;
  logic [13:0] reg_status_clr;
  logic [14:0] reg_cnt_clr;

  // Every input of the unit takes the level, so a read returns every bit that
  // a source can set. The capture data is always valid, because a CAP_DATA
  // read with the engine idle waits for it. The coefficients come from a
  // store that the write port fills, as the actuator banks do, so that a
  // coefficient read shows what was written.
  logic        level = 1'b0;

  logic        reg_coef_wr_en;
  logic        reg_coef_wr_bank;
  logic [ 6:0] reg_coef_wr_index;
  logic [31:0] reg_coef_wr_data;
  logic        reg_coef_rd_bank;
  logic [ 6:0] reg_coef_rd_index;
  logic [31:0] coef_read;

  vl_reg #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .DPD_ORDER   (DPD_ORDER),
      .DPD_MEMORY  (DPD_MEMORY),
      .CAP_DEPTH   (CAP_DEPTH)
  ) u_reg (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (3'b000),
      .pready            (pready),
      .prdata            (prdata),
      .pslverr           (pslverr),
      .reg_enable        (),
      .reg_cfr_en        (),
      .reg_dpd_bypass    (),
      .reg_lim_en        (),
      .reg_adapt_en      (),
      .reg_adapt_cont    (),
      .reg_step_only     (),
      .reg_frame_log2    (),
      .reg_threshold     (),
      .reg_window        (),
      .reg_lim_level     (),
      .reg_fsc_cfg       (),
      .reg_fsc_thr       (),
      .reg_fsc_guard     (),
      .reg_adp_cfg       (),
      .reg_adp_lambda    (),
      .reg_adp_sched     (),
      .reg_cap_cfg       (),
      .reg_cap_qual      (),
      .reg_irq_en        (),
      .reg_sh_freq       (),
      .reg_sh_class      (),
      .reg_sh_budget     (),
      .reg_sh_enable     (),
      .reg_act_freq      (),
      .reg_act_class     (),
      .reg_act_budget    (),
      .reg_act_enable    (),
      .reg_cmd_commit    (reg_cmd_commit),
      .reg_cmd_swap      (reg_cmd_swap),
      .reg_status_clr    (reg_status_clr),
      .reg_cnt_clr       (reg_cnt_clr),
      .reg_coef_wr_en    (reg_coef_wr_en),
      .reg_coef_wr_bank  (reg_coef_wr_bank),
      .reg_coef_wr_index (reg_coef_wr_index),
      .reg_coef_wr_data  (reg_coef_wr_data),
      .reg_coef_rd_bank  (reg_coef_rd_bank),
      .reg_coef_rd_index (reg_coef_rd_index),
      .act_coef_rd_data  (coef_read),
      .reg_cap_rd_en     (),
      .reg_cap_rd_mem    (),
      .reg_cap_rd_index  (),
      .cap_rd_valid      (1'b1),
      .cap_rd_data       ({32{level}}),
      .reg_step_rd_index (),
      .reg_step_rd_imag  (),
      .nwt_step_rd_data  ({32{level}}),
      .seq_commit_apply  (level),
      .seq_commit_pending(level),
      .seq_swap_ok       (level),
      .seq_coef_wr_ok    ({2{level}}),
      .seq_status        ({14{level}}),
      .seq_cnt           ({(15 * 32) {level}}),
      .seq_coef_bank     (level),
      .seq_coef_committed(level),
      .seq_trial         (level),
      .seq_host_loaded   ({2{level}}),
      .seq_engine_state  ({4{level}}),
      .seq_adp_stat      ({32{level}}),
      .seq_eref          ({32{level}}),
      .seq_etrial        ({32{level}}),
      .seq_pref          ({32{level}}),
      .seq_ptrial        ({32{level}}),
      .cap_ginv          ({32{level}}),
      .cap_delay         ({16{level}}),
      .fsc_synth_busy    (level),
      .fsc_bank_sel      (level),
      .fsc_bank_valid    (level),
      .fsc_ctx_tag       (level),
      .fsc_ctx_active    ({2{level}}),
      .fsc_ctx_thresh    ({32{level}}),
      .fsc_ctx_window    ({8{level}}),
      .fsc_update_pend   (level),
      .fsc_share         ({(NUM_CARRIERS * 32) {level}}),
      .fsc_weight        ({(NUM_CARRIERS * 16) {level}})
  );

  // ---------------------------------------------------------------------------
  // Coefficient store
  // ---------------------------------------------------------------------------
  bit [31:0] coef_store[256];

  always @(posedge clk) begin
    if (reg_coef_wr_en) coef_store[{reg_coef_wr_bank, reg_coef_wr_index}] <= reg_coef_wr_data;
    coef_read <= coef_store[{reg_coef_rd_bank, reg_coef_rd_index}];
  end

  // ---------------------------------------------------------------------------
  // Command and clear pulses
  // ---------------------------------------------------------------------------
  logic        pulsed;
  logic [13:0] status_cleared;
  logic [14:0] counter_cleared;

  always @(posedge clk) begin
    if (reg_cmd_commit || reg_cmd_swap || (|reg_status_clr) || (|reg_cnt_clr)) pulsed <= 1'b1;
    if (|reg_status_clr) status_cleared <= status_cleared | reg_status_clr;
    if (|reg_cnt_clr) counter_cleared <= counter_cleared | reg_cnt_clr;
  end

  // ---------------------------------------------------------------------------
  // APB transfer without idle cycles
  // ---------------------------------------------------------------------------
  task automatic transfer(input bit write, input bit [11:0] addr, input bit [31:0] data,
                          output bit [31:0] rdata, output bit err);
    int waits = 0;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? 4'hF : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      waits++;
      if (waits > TB_WAIT_LIMIT) $fatal(1, "no pready at address %03h", addr);
    end while (pready !== 1'b1);
    rdata = prdata;
    err   = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sweep
  // ---------------------------------------------------------------------------
  // Each word is written with all zeros, every single one, every single zero
  // and all ones, and read after each write. Single bits find the bits of a
  // field that is clamped on write. A bit counts as acting when its write
  // alone gives a command or clear pulse. A word is mapped when any of its
  // transfers completes without pslverr.
  //
  // For the access types each word also logs whether a write completed, the
  // bits whose read changed between the writes of one phase, the status bits
  // cleared where written one and elsewhere, the counters cleared, and
  // whether a completed write cleared no counter.
  bit [31:0] read_bits[TB_WORDS];
  bit [31:0] act_bits [TB_WORDS];
  bit        mapped   [TB_WORDS];
  bit        accepted [TB_WORDS];
  bit [31:0] varied   [TB_WORDS];
  bit [31:0] cleared  [TB_WORDS];
  bit [31:0] stray    [TB_WORDS];
  bit [14:0] counter  [TB_WORDS];
  bit        missed   [TB_WORDS];

  task automatic sweep();
    bit [31:0] patterns[$];
    bit [31:0] rdata;
    bit        err;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      patterns.push_back(32'd1 << bit_index);
      patterns.push_back(~(32'd1 << bit_index));
    end
    patterns.push_front(32'h0000_0000);
    patterns.push_back(32'hFFFF_FFFF);

    for (int word = 0; word < TB_WORDS; word++) begin
      bit [11:0] addr = 12'(word * 4);
      bit [31:0] read_all = '1;
      bit [31:0] read_any = '0;
      foreach (patterns[index]) begin
        bit [31:0] written;

        @(posedge clk);
        pulsed          <= 1'b0;
        status_cleared  <= '0;
        counter_cleared <= '0;
        transfer(1'b1, addr, patterns[index], rdata, err);
        mapped[word] |= !err;
        accepted[word] |= !err;
        @(posedge clk);
        if (pulsed && $countones(patterns[index]) == 1) act_bits[word] |= patterns[index];

        // a refused write must clear nothing
        written = err ? '0 : patterns[index];
        cleared[word] |= 32'(status_cleared) & written;
        stray[word] |= 32'(status_cleared) & ~written;
        counter[word] |= counter_cleared;
        missed[word] |= !err && (counter_cleared == '0);

        transfer(1'b0, addr, '0, rdata, err);
        mapped[word] |= !err;
        if (!err) begin
          read_bits[word] |= rdata;
          read_all &= rdata;
          read_any |= rdata;
        end
      end
      varied[word] |= read_any & ~read_all;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // inputs low, then high
    sweep();
    level <= 1'b1;
    repeat (2) @(posedge clk);
    sweep();

    $display("parameter NUM_CARRIERS %0d", NUM_CARRIERS);
    $display("parameter DPD_ORDER %0d", DPD_ORDER);
    $display("parameter DPD_MEMORY %0d", DPD_MEMORY);
    $display("parameter CAP_DEPTH %0d", CAP_DEPTH);
    for (int word = 0; word < TB_WORDS; word++) begin
      $display("word %03h mapped %0d read %08h act %08h", word * 4, mapped[word], read_bits[word],
               act_bits[word]);
      $display(
          "access %03h accepted %0d varied %08h cleared %08h stray %08h counter %04h missed %0d",
          word * 4, accepted[word], varied[word], cleared[word], stray[word], counter[word],
          missed[word]);
    end
    $display("sweep done, %0d words", TB_WORDS);
    $finish;
  end
endmodule
