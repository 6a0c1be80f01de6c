// ============================================================================
// vl_tb_soak_tests.svh : long soak with mixed traffic and host requests
// ============================================================================

  // ==========================================================================
  // Soak: settings
  // ==========================================================================
  localparam int SOAK_SAMPLES       = 2000000;  // accepted input samples, at least
  localparam int SOAK_CYCLES        = 6000000;
  localparam int SOAK_RESETS        = 2;
  localparam int SOAK_LEAD          = 3000;     // unchanged slots after each reset
  localparam int SOAK_SPACING_MIN   = 1000;
  localparam int SOAK_SPACING_MAX   = 30000;
  localparam int SOAK_STALL_MAX     = 600;
  localparam int SOAK_DISABLE_MAX   = 1500;
  localparam int SOAK_CLUSTER_MAX   = 8000;
  localparam int SOAK_BYPASS_MAX    = 20000;
  localparam int SOAK_THRESH_MIN    = 8192;     // 0.25 of full scale
  localparam int SOAK_THRESH_MAX    = 14746;    // 0.45 of full scale
  localparam int SOAK_LIMIT_MIN     = 9000;
  localparam int SOAK_BUDGET_MIN    = 1966;     // 3 % EVM
  localparam int SOAK_BUDGET_MAX    = 5243;     // 8 % EVM
  localparam int APB_WAIT_MAX       = 4;        // CAP_DATA, the longest transfer
  localparam int READY_WAIT_MAX     = 2;        // edges from a CTRL.ENABLE write to its slot
  localparam int DECIDE_GUARD       = 16;       // edges kept between FSC_CFG writes and decisions

  typedef enum int {
    SOAK_GAPS,
    SOAK_STALL,
    SOAK_CLUSTERS,
    SOAK_DISABLE,
    SOAK_BYPASS,
    SOAK_LIMITER,
    SOAK_THRESHOLD,
    SOAK_CFR_ENABLE,
    SOAK_COMMIT,
    SOAK_HOST_SET,
    SOAK_ADAPT,
    SOAK_STATUS,
    SOAK_UNDERFLOW,
    SOAK_IRQ,
    SOAK_FAIR_SHARE,
    SOAK_KINDS
  } soak_event_e;

  bit [31:0] soak_limit;
  bit [31:0] soak_irq_en;
  int        soak_drawn[SOAK_KINDS];
  int        soak_resets;
  bit        soak_fsc_on;
  bit        soak_fsc_used;
  int        soak_underflows;
  int        soak_underflows_cleared;
  bit [31:0] soak_counts[NUM_COUNTERS];
  int        soak_trials;
  int        soak_engine_stops;

  // kinds still to come once each
  soak_event_e soak_order[$];

  // watchdog runs, current and longest
  int        soak_dac_idle;
  int        soak_input_idle;
  int        soak_ready_low;
  int        soak_apb_wait;
  int        soak_longest_dac_idle;
  int        soak_longest_ready_low;
  int        soak_longest_apb_wait;

  // ==========================================================================
  // Soak: cycle watchdog
  // ==========================================================================
  // The DAC port may idle only as long as the input slots it presents were
  // invalid. s_axis_tready may be low only while CTRL.ENABLE is clear or in
  // the two edges after it is set. pready must come within the longest wait.
  task soak_watchdog();
    int edge_num;
    int slot;
    bit slot_valid;
    forever begin
      @(posedge sys.clk);
      if (finished) return;
      edge_num = apb.edge_num;
      if (!sys.in_segment || edge_num < 0) begin
        soak_dac_idle = 0;
        soak_input_idle = 0;
        soak_ready_low = 0;
        soak_apb_wait = 0;
        continue;
      end

      if (axis.tready === 1'b1 && axis.tvalid !== 1'b1) soak_underflows++;

      slot = edge_num - DAC_OFFSET;
      slot_valid = (slot >= 0) ? long_valid[slot%LONG_RING] : 1'b0;
      soak_input_idle = slot_valid ? 0 : soak_input_idle + 1;
      soak_dac_idle = (sys.dac_valid === 1'b1) ? 0 : soak_dac_idle + 1;
      if (soak_dac_idle > soak_longest_dac_idle) soak_longest_dac_idle = soak_dac_idle;
      if (soak_dac_idle > soak_input_idle)
        end_test($sformatf("edge %0d: dac_valid low for %0d cycles after %0d invalid input slots",
                           edge_num, soak_dac_idle, soak_input_idle));

      soak_ready_low = (ctrl[CTRL_ENABLE] && axis.tready !== 1'b1) ? soak_ready_low + 1 : 0;
      if (soak_ready_low > soak_longest_ready_low) soak_longest_ready_low = soak_ready_low;
      if (soak_ready_low > READY_WAIT_MAX)
        end_test($sformatf("edge %0d: s_axis_tready low for %0d cycles with CTRL.ENABLE set",
                           edge_num, soak_ready_low));

      soak_apb_wait = (apb.psel && apb.penable && apb.pready !== 1'b1) ? soak_apb_wait + 1 : 0;
      if (soak_apb_wait > soak_longest_apb_wait) soak_longest_apb_wait = soak_apb_wait;
      if (soak_apb_wait > APB_WAIT_MAX)
        end_test($sformatf("edge %0d: pready low for %0d access cycles at %03x", edge_num,
                           soak_apb_wait, apb.paddr));
    end
  endtask

  // ==========================================================================
  // Soak: helpers
  // ==========================================================================
  function bit soak_adapting();
    return ctrl[CTRL_ADAPT_EN] || engine != ENGINE_IDLE;
  endfunction

  // While the engine may run, every wait polls STATE, so that each candidate
  // bank is read back before it can reach the DAC port.
  task soak_wait(int slots);
    if (soak_adapting()) poll_for(slots);
    else run_slots(slots);
  endtask

  // Register settings of a new segment, then pass-through slots
  task soak_configure();
    soak_limit = 32'h0000_7FFF;
    soak_irq_en = '0;
    soak_underflows_cleared = soak_underflows - monitor.underflows(0, segment_edge + 1);
    foreach (soak_counts[index]) soak_counts[index] = '0;
    soak_fsc_on = 1'b0;
    soak_fsc_used = 1'b0;
    reg_write(REG_FRAME, 32'(ADAPT_FRAME_LOG2));
    configure_cfr(ADAPT_FRAME_LOG2, test_rng.range(SOAK_THRESH_MIN, SOAK_THRESH_MAX),
                  test_rng.range(WINDOW_MIN, WINDOW_MAX), 1'b1);
    run_until(SOAK_LEAD + SWITCH_BEFORE);
    monitor.exact_close(edge_now() - SWITCH_BEFORE);
    min_exact_outputs += SOAK_LEAD / 2;
  endtask

  // A carrier near a stimulus carrier, or retuned away from it
  function vl_carrier soak_carrier();
    real mhz[8] = '{-22.5, -7.5, 7.5, 22.5, -40.0, -15.0, 15.0, 40.0};
    vl_carrier settings;
    settings = new(mhz[test_rng.below(8)], test_rng.below(4), 1'b0,
                   test_rng.range(SOAK_BUDGET_MIN, SOAK_BUDGET_MAX));
    return settings;
  endfunction

  // ==========================================================================
  // Soak: events
  // ==========================================================================
  task soak_gaps();
    if (test_rng.chance(500)) begin
      source.set_gaps(0, 1);
      cover_hit("soak input burst without gaps");
    end else source.set_gaps(test_rng.range(1, 80), test_rng.range(1, 16));
  endtask

  task soak_stall();
    source.paused = 1'b1;
    soak_wait(test_rng.range(16, SOAK_STALL_MAX));
    source.paused = 1'b0;
  endtask

  task soak_clusters();
    source.cluster_level = test_rng.range(16384, 26000);
    source.start_clusters();
    soak_wait(test_rng.range(2000, SOAK_CLUSTER_MAX));
    source.cluster_mode = 1'b0;
  endtask

  task soak_disable();
    write_ctrl_bit(CTRL_ENABLE, 1'b0);
    soak_wait(test_rng.range(50, SOAK_DISABLE_MAX));
    write_ctrl_bit(CTRL_ENABLE, 1'b1);
    cover_hit("input disabled in traffic");
  endtask

  // Bypass is left on for a bounded time, because adaptation does not run
  // in it
  task soak_bypass();
    if (soak_adapting()) mode_change_edge = edge_now();
    write_ctrl_bit(CTRL_DPD_BYPASS, 1'b1);
    cover_hit("bypass on in traffic");
    soak_wait(test_rng.range(2000, SOAK_BYPASS_MAX));
    write_ctrl_bit(CTRL_DPD_BYPASS, 1'b0);
    cover_hit("bypass off in traffic");
  endtask

  task soak_limiter();
    soak_limit = 32'(test_rng.range(SOAK_LIMIT_MIN, 32767));
    reg_write(REG_LIM_CFG, soak_limit);
    write_ctrl_bit(CTRL_LIM_EN, test_rng.chance(500));
  endtask

  task soak_threshold();
    cfr_cfg = {12'h0, 4'(test_rng.range(WINDOW_MIN, WINDOW_MAX)),
               16'(test_rng.range(SOAK_THRESH_MIN, SOAK_THRESH_MAX))};
    reg_write(REG_CFR_CFG, cfr_cfg);
  endtask

  task soak_cfr_enable();
    write_ctrl_bit(CTRL_CFR_EN, !ctrl[CTRL_CFR_EN]);
  endtask

  // Without the engine and the fair-share controller the commit step of the
  // other tests checks it in full. With the engine running the commit is a
  // mode change, and COMMIT_PEND is watched through the STATE polls. Weight
  // updates stop at the command, so the weights it keeps are read after it.
  task soak_commit();
    int        frame_start;
    int        command_edge;
    int        expected[MAX_CARRIERS];
    bit        new_valid;
    vl_carrier settings;
    for (int c = 0; c < num_carriers; c++) begin
      if (!test_rng.chance(500)) continue;
      settings = soak_carrier();
      write_carrier(c, settings, test_rng.chance(700));
    end
    if (!soak_adapting() && !soak_fsc_used) begin
      commit(frame_start);
      return;
    end

    new_valid = any_carrier_enabled();
    if (soak_adapting()) mode_change_edge = edge_now();
    reg_write(REG_CMD, 32'h1 << CMD_COMMIT);
    command_edge = master.done_edge;
    commit_pending = 1'b1;
    if (soak_fsc_used) soak_read_weights();
    commit_weights(expected);
    soak_poll_state();
    while (state_word[STATE_COMMIT_PEND] && !finished) begin
      if (edge_now() - command_edge > COMMIT_READY_SLOTS + 2 * (1 << frame_log2)) begin
        end_test($sformatf("commit issued at edge %0d not applied by edge %0d", command_edge,
                           edge_now()));
        return;
      end
      soak_wait(STATE_POLL);
      soak_poll_state();
    end
    commit_pending = 1'b0;
    pulse_bank = 1 - pulse_bank;
    pulse_valid = new_valid;
    if (soak_adapting()) cover_hit("soak commit while adapting");
    reg_check(REG_STATUS, 32'h1 << ST_COMMIT_DONE, 32'h1 << ST_COMMIT_DONE, "COMMIT_DONE");
    reg_write(REG_STATUS, 32'h1 << ST_COMMIT_DONE);
    for (int c = 0; c < num_carriers; c++) begin
      reg_check(carrier_addr(c, CAR_ACT_FREQ), sh_freq[c], '1, "ACT_FREQ");
      reg_check(carrier_addr(c, CAR_ACT_CFG), sh_cfg[c], '1, "ACT_CFG");
      reg_check(carrier_addr(c, CAR_ACT_BUDGET), sh_budget[c], '1, "ACT_BUDGET");
      reg_check(carrier_addr(c, CAR_WEIGHT), 32'(expected[c]), '1, "WEIGHT");
      enabled_in_force[c] = sh_cfg[c][0];
      weight_in_force[c] = expected[c];
    end
  endtask

  // Host sets go in only while the engine is idle. With ADAPT_EN set both
  // the write and the swap must be refused. Outside the trial phase the
  // engine is then stopped, always the first time and then at random, and
  // the set loaded over the banks it wrote.
  task soak_host_set(bit keep_engine = 1'b0);
    if (ctrl[CTRL_ADAPT_EN]) begin
      reg_write_refused(coef_addr(test_rng.below(2), 1 + test_rng.below(dpd_order),
                                  test_rng.below(dpd_memory)), test_rng.word(), 4'hF,
                        "ADAPT_EN set");
      reg_write_refused(REG_CMD, 32'h1 << CMD_SWAP, 4'hF, "ADAPT_EN set");
      if (keep_engine) return;
      if (!test_rng.chance(500) && soak_engine_stops > 0) return;
      soak_engine_stops++;
      soak_adapt();
      if (finished) return;
      cover_hit("soak host set after the engine stopped");
    end
    install_random_set();
  endtask

  // ADAPT_EN set with continuous iterations, or cleared. The engine must
  // report idle within one capture and one Newton step of the clear.
  task soak_adapt();
    if (!ctrl[CTRL_ADAPT_EN]) begin
      adapt_enable(1'b1);
      cover_hit("soak adaptation started");
      soak_trial_phase();
      return;
    end
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "soak adaptation stop");
    if (finished) return;
    if (state_word[STATE_TRIAL]) tb_error("trial still active after ADAPT_EN cleared");
    coef_active = int'(state_word[STATE_COEF_COMMIT]);
    host_loaded[0] = state_word[STATE_HOST_LOADED];
    host_loaded[1] = state_word[STATE_HOST_LOADED+1];
    cover_hit("soak adaptation stopped");
  endtask

  // Registers whose values the testbench holds, STATE while the engine is
  // idle, every counter and STATUS with the interrupt level
  task soak_status();
    bit [31:0] value;
    int        carrier = test_rng.below(num_carriers);
    reg_check(REG_ID, ID_VALUE, '1, "ID");
    reg_check(REG_BUILD, build_value(num_carriers, dpd_order, dpd_memory, cap_depth), '1,
              "BUILD");
    reg_check(REG_CTRL, ctrl, '1, "CTRL");
    reg_check(REG_FRAME, 32'(frame_log2), '1, "FRAME");
    reg_check(REG_CFR_CFG, cfr_cfg, '1, "CFR_CFG");
    reg_check(REG_LIM_CFG, soak_limit, '1, "LIM_CFG");
    reg_check(REG_IRQ_EN, soak_irq_en, '1, "IRQ_EN");
    reg_check(carrier_addr(carrier, CAR_SH_FREQ), sh_freq[carrier], '1, "SH_FREQ");
    reg_check(carrier_addr(carrier, CAR_SH_CFG), sh_cfg[carrier], '1, "SH_CFG");
    reg_check(carrier_addr(carrier, CAR_SH_BUDGET), sh_budget[carrier], '1, "SH_BUDGET");
    reg_check(carrier_addr(carrier, CAR_ACT_CFG), 32'(enabled_in_force[carrier]), 32'h1,
              "ACT_CFG.ENABLE");
    if (soak_adapting()) poll_state();
    else if (soak_fsc_on)
      reg_check(REG_STATE, expected_state(), ~((32'h1 << STATE_SYNTH_BUSY) |
                (32'h1 << STATE_UPDATE_PEND) | (32'h1 << STATE_PULSE_BANK)), "STATE in the soak");
    else check_state("in the soak");
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      reg_read(counter_addr(index), value);
      if (value[31])
        tb_error($sformatf("edge %0d: counter %03x overflow bit set at %08x", master.done_edge,
                           counter_addr(index), value));
      if (index != CNT_UNDERFLOW && value[30:0] < soak_counts[index][30:0])
        tb_error($sformatf("edge %0d: counter %03x fell from %0d to %0d with no clear",
                           master.done_edge, counter_addr(index), soak_counts[index][30:0],
                           value[30:0]));
      soak_counts[index] = value;
    end
    reg_read(REG_CFR_EFF, value);

    reg_read(REG_STATUS, value);
    if ((value & soak_irq_en) != 0) begin
      run_slots(IRQ_SETTLE);
      if (sys.irq !== 1'b1)
        tb_error($sformatf("edge %0d: irq %b with STATUS %08x and IRQ_EN %08x", edge_now(),
                           sys.irq, value, soak_irq_en));
    end
    reg_write(REG_STATUS, value & test_rng.word());
  endtask

  // UNDERFLOW against the slots recorded since its last clear, read after a
  // gap-free settle, then cleared
  task soak_underflow();
    int per_mille = source.gap_per_mille;
    int longest = source.gap_max;
    source.set_gaps(0, 1);
    source.paused = 1'b0;
    soak_wait(COUNT_SETTLE + 100);
    check_counter(CNT_UNDERFLOW, soak_underflows - soak_underflows_cleared,
                  "UNDERFLOW since its last clear");
    reg_write(counter_addr(CNT_UNDERFLOW), 32'h0);
    soak_underflows_cleared = soak_underflows;
    check_counter(CNT_UNDERFLOW, 0, "UNDERFLOW after clear");
    cover_hit("counter cleared");
    source.set_gaps(per_mille, longest);
  endtask

  task soak_irq();
    bit [31:0] value;
    soak_irq_en = test_rng.word() & STATUS_BITS;
    reg_write(REG_IRQ_EN, soak_irq_en);
    reg_read(REG_STATUS, value);
    run_slots(IRQ_SETTLE);
    if ((value & soak_irq_en) != 0 && sys.irq !== 1'b1)
      tb_error($sformatf("edge %0d: irq %b with STATUS %08x and IRQ_EN %08x", edge_now(),
                         sys.irq, value, soak_irq_en));
  endtask

  // An iteration takes about 250,000 cycles and any mode change abandons it,
  // so after each start the input runs without gaps and only requests that
  // leave the iteration running are drawn, until a trial has been judged.
  task soak_trial_phase();
    soak_event_e quiet[6] = '{SOAK_STATUS, SOAK_IRQ, SOAK_THRESHOLD, SOAK_CFR_ENABLE, SOAK_LIMITER,
                              SOAK_HOST_SET};
    soak_event_e kind;
    int          judged = outcomes;
    int          limit = edge_now() + 2 * ITERATION_TIMEOUT;
    source.set_gaps(0, 1);
    while (outcomes == judged && !finished) begin
      if (edge_now() > limit) begin
        end_test($sformatf("no trial judged by edge %0d after ADAPT_EN was set, engine state %0d",
                           limit, engine));
        return;
      end
      kind = quiet[test_rng.below(6)];
      if (kind == SOAK_HOST_SET) begin
        soak_drawn[kind]++;
        soak_host_set(1'b1);
      end else soak_event(kind);
      soak_wait(test_rng.range(SOAK_SPACING_MIN, SOAK_SPACING_MAX));
    end
    cover_hit("soak trial judged");
  endtask

  // --------------------------------------------------------------------------
  // Fair-share controller
  // --------------------------------------------------------------------------
  // STATE through the engine watch while the engine may run
  task soak_poll_state();
    if (soak_adapting()) poll_state();
    else reg_read(REG_STATE, state_word);
  endtask

  task soak_read_weights();
    bit [31:0] value;
    for (int c = 0; c < num_carriers; c++) begin
      reg_read(carrier_addr(c, CAR_WEIGHT), value);
      weight_in_force[c] = int'(value[15:0]);
    end
  endtask

  // A write at a decision edge may be seen by either decision, so FSC_CFG is
  // written well away from them
  task soak_fsc_write(bit enable);
    int frame_length = 1 << frame_log2;
    while ((edge_now() + DECIDE_GUARD) % frame_length > FSC_DECIDE - DECIDE_GUARD &&
           (edge_now() + DECIDE_GUARD) % frame_length < FSC_DECIDE + 3 * DECIDE_GUARD)
      @(posedge sys.clk);
    reg_write(REG_FSC_CFG, {FSC_CFG_RESET[31:16], 7'h0, enable,
                            enable ? 8'(test_rng.range(4, 32)) : FSC_CFG_RESET[7:0]});
  endtask

  // The controller runs for a few frames with other requests in between,
  // then stops. Once its last update has applied, the weights, pulse bank
  // and validity in force are read back, and a commit keeps those weights.
  task soak_fair_share();
    soak_event_e mixed[7] = '{SOAK_STATUS, SOAK_THRESHOLD, SOAK_CFR_ENABLE, SOAK_COMMIT,
                              SOAK_GAPS, SOAK_STALL, SOAK_CLUSTERS};
    int          frame_length = 1 << frame_log2;
    int          limit;
    soak_fsc_used = 1'b1;
    soak_fsc_on = 1'b1;
    soak_fsc_write(1'b1);
    repeat (test_rng.range(2, 5)) begin
      soak_wait(test_rng.range(frame_length, 3 * frame_length));
      soak_event(mixed[test_rng.below(7)]);
    end
    soak_fsc_write(1'b0);

    limit = edge_now() + 4 * frame_length + ITERATION_TIMEOUT;
    soak_wait(DECIDE_GUARD);
    soak_poll_state();
    while (state_word[STATE_UPDATE_PEND] && !finished) begin
      if (edge_now() > limit) begin
        end_test($sformatf("weight update still pending at edge %0d, FSC_EN cleared", limit));
        return;
      end
      soak_wait(STATE_POLL);
      soak_poll_state();
    end
    soak_fsc_on = 1'b0;
    pulse_bank = int'(state_word[STATE_PULSE_BANK]);
    pulse_valid = state_word[STATE_PULSE_VALID];
    soak_read_weights();
    cover_hit("soak fair-share controller stopped");
  endtask

  task soak_event(soak_event_e kind);
    soak_drawn[kind]++;
    case (kind)
      SOAK_GAPS:       soak_gaps();
      SOAK_STALL:      soak_stall();
      SOAK_CLUSTERS:   soak_clusters();
      SOAK_DISABLE:    soak_disable();
      SOAK_BYPASS:     soak_bypass();
      SOAK_LIMITER:    soak_limiter();
      SOAK_THRESHOLD:  soak_threshold();
      SOAK_CFR_ENABLE: soak_cfr_enable();
      SOAK_COMMIT:     soak_commit();
      SOAK_HOST_SET:   soak_host_set();
      SOAK_ADAPT:      soak_adapt();
      SOAK_STATUS:     soak_status();
      SOAK_UNDERFLOW:  soak_underflow();
      SOAK_FAIR_SHARE: soak_fair_share();
      default:         soak_irq();
    endcase
  endtask

  // Reset in traffic, whatever the engine is doing, with a transfer in the
  // first cycle after it. The input runs without gaps until the reset values
  // have been read, so that UNDERFLOW reads zero.
  task soak_reset();
    int per_mille = source.gap_per_mille;
    int longest = source.gap_max;
    source.set_gaps(0, 1);
    soak_trials += outcomes;
    if (test_rng.chance(500)) begin
      master.skip_idle = 1'b1;
      fork
        reg_write(REG_CFR_CFG, {12'h0, 4'(WINDOW_MAX), 16'(SOAK_THRESH_MAX)});
      join_none
      cover_hit("reset inside an APB transfer");
    end
    assert_reset();
    cover_hit("reset in traffic");
    release_with_probe(test_rng.below(6));
    forget_engine();
    check_reset_values();
    soak_resets++;
    source.set_gaps(per_mille, longest);
    soak_configure();
  endtask

  // Every kind once, in random order, ahead of the random draws
  function void soak_every_kind();
    soak_event_e kind;
    int          first = soak_order.size();
    for (int k = 0; k < SOAK_KINDS; k++) soak_order.push_back(soak_event_e'(k));
    for (int k = SOAK_KINDS - 1; k > 0; k--) begin
      int other = test_rng.below(k + 1);
      kind = soak_order[first+k];
      soak_order[first+k] = soak_order[first+other];
      soak_order[first+other] = kind;
    end
  endfunction

  // ==========================================================================
  // soak: every event kind once, then random draws, with resets between
  // ==========================================================================
  task test_soak();
    soak_event_e kind;
    int          reset_at[$];
    adapt_setup(SOAK_SAMPLES, SOAK_CYCLES);
    fork
      soak_watchdog();
    join_none
    soak_configure();
    for (int r = 0; r < SOAK_RESETS; r++)
      reset_at.push_back(test_rng.range(SOAK_SAMPLES / 5, 4 * SOAK_SAMPLES / 5));
    reset_at.sort();

    soak_every_kind();

    while ((source.accepted < SOAK_SAMPLES || soak_order.size() > 0 || reset_at.size() > 0) &&
           !finished) begin
      if (reset_at.size() > 0 && source.accepted >= reset_at[0] && soak_order.size() == 0) begin
        void'(reset_at.pop_front());
        soak_reset();
        soak_every_kind();
      end
      if (soak_order.size() > 0) kind = soak_order.pop_front();
      else kind = soak_event_e'(test_rng.below(SOAK_KINDS));
      soak_event(kind);
      soak_wait(test_rng.range(SOAK_SPACING_MIN, SOAK_SPACING_MAX));
    end
    if (finished) return;

    // quiet end: engine stopped, every count exact
    if (ctrl[CTRL_ADAPT_EN]) soak_adapt();
    source.cluster_mode = 1'b0;
    soak_underflow();
    soak_status();

    for (int k = 0; k < SOAK_KINDS; k++) begin
      kind = soak_event_e'(k);
      figure($sformatf("soak_%s", kind.name()), $sformatf("%0d", soak_drawn[k]));
    end
    soak_trials += outcomes;
    figure("soak_samples", $sformatf("%0d accepted, %0d resets, %0d captures, %0d trials judged",
                                     source.accepted, soak_resets, capture_entries(),
                                     soak_trials));
    figure("soak_longest", $sformatf("DAC idle %0d, tready low with ENABLE %0d, APB wait %0d",
                                     soak_longest_dac_idle, soak_longest_ready_low,
                                     soak_longest_apb_wait));
    if (soak_resets != SOAK_RESETS)
      tb_error($sformatf("%0d resets in the soak, planned %0d", soak_resets, SOAK_RESETS));
    if (capture_entries() == 0) tb_error("the adaptation engine never started a capture");
    foreach (soak_drawn[k])
      if (soak_drawn[k] == 0) tb_error($sformatf("soak event %0d never drawn", k));
  endtask
