// ============================================================================
// vl_tb_adapt_tests.svh : adaptation tests, part of class vl_tests
// ============================================================================

  // ==========================================================================
  // Adaptation: stimulus and plant
  // ==========================================================================
  real       block_centre;
  real       block_width;
  bit [31:0] adp_cfg = 32'h0CCD_8000;
  int        plant_delay = PLANT_DELAY_RESET;

  // Four carriers at 9.6 Msym/s in a 55.6 MHz block, periodic stimulus. The
  // amplifier drive puts its 1 dB compression point at the 1e-4 peak of the
  // stimulus at ADAPT_RMS, whatever level the test then sends.
  task adapt_setup(int slots, int cycles, real peak = 0.0, real latency = PLANT_LATENCY,
                   bit narrow = 1'b0);
    real       mhz[4] = '{-22.5, -7.5, 7.5, 22.5};
    int        carriers = narrow ? 1 : 4;
    vl_carrier carrier;
    shortint   stream_i[];
    shortint   stream_q[];
    real       nominal_peak;
    real       rms = ADAPT_RMS;
    real       narrow_mhz = 0.0;
    int        narrow_class = 0;
    void'($value$plusargs("NARROW_MHZ=%f", narrow_mhz));
    void'($value$plusargs("NARROW_CLASS=%d", narrow_class));
    // One slow carrier at the centre makes neighbouring memory taps nearly
    // equal, so the Gram matrix is close to singular.
    for (int c = 0; c < carriers; c++) begin
      if (narrow) carrier = new(narrow_mhz, narrow_class, 1'b0, 3277);
      else carrier = new(mhz[c], 1, c % 2 == 1, 3277);
      modulator.add(carrier);
      trace.param($sformatf("carrier_%0d", c), $sformatf("%0.3f %0.3f", carrier.mhz,
                                                          symbol_rate_mhz(carrier.pulse_class)));
    end
    carrier_block(modulator.carriers, block_centre, block_width);

    band_stimulus(modulator.carriers, stimulus_rng, STIMULUS_LENGTH, rms, stream_i, stream_q);
    nominal_peak = peak_amplitude(stream_i, stream_q, PEAK_PROBABILITY);
    if (peak > 0.0) begin
      rms = ADAPT_RMS * peak / nominal_peak;
      band_stimulus(modulator.carriers, stimulus_rng, STIMULUS_LENGTH, rms, stream_i, stream_q);
    end
    source.load(stream_i, stream_q);
    plant.set_peak_level(nominal_peak);
    plant.receiver.set_latency(latency);
    plant.enabled = 1'b1;
    long_run = 1'b1;

    trace.param_int("slots", slots);
    if (!$test$plusargs("MAX_CYCLES=")) max_cycles = cycles;
    release_reset(6);
    plant.describe();
    tb_note($sformatf("stimulus rms %0.4f, 1e-4 peak %0.4f, block %0.2f MHz wide at %0.2f MHz",
                      rms, peak_amplitude(stream_i, stream_q, PEAK_PROBABILITY), block_width,
                      block_centre));
    reg_write(REG_FRAME, 32'(ADAPT_FRAME_LOG2));
    if (plant_delay != PLANT_DELAY_RESET) reg_write(REG_CAP_CFG, 32'(plant_delay));
  endtask

  function void figure(string name, string value);
    trace.comment({"figure ", name, " ", value});
    $display("tb: figure %s %s", name, value);
  endfunction

  function void trace_record(string text);
    if (trace.fd != 0) $fwrite(trace.fd, "%s\n", text);
  endfunction

  // Enabling adaptation with trials lets the output leave the identity set
  task adapt_enable(bit continuous, bit step_only = 1'b0);
    bit [31:0] next = ctrl;
    next[CTRL_ADAPT_EN] = 1'b1;
    next[CTRL_ADAPT_CONT] = continuous;
    next[CTRL_STEP_ONLY] = step_only;
    reg_write(REG_CTRL, next);
    if (!step_only) monitor.exact_close(master.done_edge - SWITCH_BEFORE);
  endtask

  // A mode change may roll a trial back without a judgement, so an outcome
  // after one in the same trial is not held to the judgement rule
  task adapt_disable();
    mode_change_edge = edge_now();
    write_ctrl_bit(CTRL_ADAPT_EN, 1'b0);
  endtask

  // ==========================================================================
  // Adaptation: engine watch
  // ==========================================================================
  bit [31:0] state_word;
  int        engine = ENGINE_IDLE;
  int        state_edge = -1;
  int        engine_time[ENGINE_STATES];
  int        engine_entries[ENGINE_STATES];
  int        engine_entry_edge;
  int        align_spans[$];
  int        capture_spans[$];
  bit        candidate_due;
  bit        outcome_due;
  bit        gram_due;
  bit        measure_on_gram;
  int        host_swap_edge = -1000000;
  int        trial_edge = -1000000;
  bit        window_scored = 1'b1;
  real       acpr_seen[string];

  // CFR state in force, read with STATE while watch_cfr is set
  bit        watch_cfr;
  bit [22:0] cfr_in_force;
  bit [22:0] cfr_held;
  bit        cfr_holding;
  int        cfr_changes;

  int        seen_accept;
  int        seen_rollback;
  int        seen_restore;
  bit        count_restores;
  int        evaluations_judged;
  bit        watch_evaluations = 1'b1;
  int        outcome_read_edge = -1;
  int        repeats_since;
  int        repeats_per_outcome[$];
  int        judged_pairs;
  int        seen_iter;
  int        steps_ended;
  int        steps_unsure;
  int        step_capture_edge = -1;
  int        seen_fail;
  int        seen_reject[REASON_GAIN+1];
  int        outcomes;
  int        mode_change_edge = -1;
  int        trial_start_edge = -1;
  bit [31:0] last_stat;
  real       nmse_reference[$];
  bit        outcome_accepted[$];

  // Reference and evaluation captures marked for the trace check, each by the
  // polls before and at its first sight
  bit        mark_captures;
  int        capture_before = -1;
  int        capture_seen = -1;
  int        capture_due = ENGINE_IDLE;
  int        due_before;
  int        due_seen;
  int        captures_marked;

  function void note_state(bit [31:0] value, int edge_num);
    int next = int'(value[STATE_ENGINE+:4]);
    bit trial = value[STATE_TRIAL];
    bit active = value[STATE_COEF_ACTIVE];
    bit committed = value[STATE_COEF_COMMIT];
    int span = (state_edge < 0) ? 0 : edge_num - state_edge;

    if (next >= ENGINE_STATES)
      tb_error($sformatf("edge %0d: STATE.ENGINE %0d undefined", edge_num, next));
    if (next == ENGINE_IDLE && trial)
      tb_error($sformatf("edge %0d: engine idle while a trial is active", edge_num));

    // the bank fields may lag TRIAL by a sample-boundary switch
    if (state_edge >= 0 && trial != state_word[STATE_TRIAL]) trial_edge = edge_num;
    if (trial && !state_word[STATE_TRIAL]) trial_start_edge = edge_num;
    if (edge_num - trial_edge > SWITCH_BEFORE + SWITCH_AFTER &&
        edge_num - host_swap_edge > SWITCH_BEFORE + SWITCH_AFTER) begin
      if (trial && active == committed)
        tb_error($sformatf("edge %0d: trial tagged but the committed bank %0d is active",
                           edge_num, committed));
      if (!trial && active != committed)
        tb_error($sformatf("edge %0d: bank %0d active, bank %0d committed, no trial", edge_num,
                           active, committed));
    end

    if (next == engine) engine_time[engine] += span;
    else begin
      if (engine == ENGINE_ALIGN) align_spans.push_back(edge_num - engine_entry_edge);
      if (engine == ENGINE_REFERENCE || engine == ENGINE_EVALUATE)
        capture_spans.push_back(edge_num - engine_entry_edge);
      engine_time[engine] += span / 2;
      engine_time[next] += span - span / 2;
      engine_entries[next]++;
      engine_entry_edge = edge_num;
      trace.comment($sformatf("engine %0d %0d", edge_num, next));
      if (mark_captures && (engine == ENGINE_REFERENCE || engine == ENGINE_EVALUATE)) begin
        capture_due = engine;
        due_before = capture_before;
        due_seen = capture_seen;
      end
      if (next == ENGINE_REFERENCE || next == ENGINE_EVALUATE) begin
        capture_before = state_edge;
        capture_seen = edge_num;
      end
      // a candidate has been written once the engine leaves the step, even
      // when a poll missed the short write state
      if (engine >= ENGINE_GRAM && engine <= ENGINE_WRITE && next != ENGINE_SOLVE &&
          next != ENGINE_WRITE) begin
        candidate_due = 1'b1;
        note_step_end();
      end
      // A rollback writes its kept step again, which a poll can miss, and
      // skips the Gram build, so the committed set is measured here instead.
      if ((engine == ENGINE_JUDGE || engine == ENGINE_EVALUATE) && next == ENGINE_WAIT)
        candidate_due = 1'b1;
      if ((engine == ENGINE_JUDGE || engine == ENGINE_EVALUATE) &&
          (next == ENGINE_WAIT || next == ENGINE_WRITE))
        gram_due = 1'b1;
      if (engine >= ENGINE_REFERENCE && next < ENGINE_REFERENCE) outcome_due = 1'b1;
      if (next == ENGINE_GRAM) gram_due = 1'b1;
      if (next == ENGINE_CAPTURE) step_capture_edge = state_edge;
    end
    engine = next;
    state_word = value;
    state_edge = edge_num;
    coef_active = active;
  endfunction

  // With STEP_ONLY set an iteration ends with its candidate write. A mode
  // change after the poll before its Gram capture may have abandoned the
  // step instead, so such an end may or may not have advanced ITER.
  function void note_step_end();
    if (!ctrl[CTRL_STEP_ONLY]) return;
    if (ctrl[CTRL_ADAPT_EN] && !ctrl[CTRL_DPD_BYPASS] && mode_change_edge < step_capture_edge)
      steps_ended++;
    else steps_unsure++;
  endfunction

  function void start_window(string name, int first);
    open_window(name, first, ACPR_WINDOW);
    window_scored = 1'b0;
  endfunction

  function void score_window();
    real acpr = acpr_db(window_re, window_im, block_centre, block_width);
    acpr_seen[window_name] = acpr;
    figure({"acpr ", window_name}, $sformatf("%0.2f dBc edges %0d to %0d", acpr, window_first,
                                             window_last));
    window_first = -1;
    window_last = -1;
    window_scored = 1'b1;
  endfunction

  task poll_state();
    bit [31:0] value;
    reg_read(REG_STATE, value);
    if (master.aborted) return;
    note_state(value, master.done_edge);
    if (watch_cfr) watch_cfr_state();
    if (capture_due != ENGINE_IDLE) mark_capture();
    if (candidate_due) begin
      candidate_due = 1'b0;
      read_bank(1 - int'(state_word[STATE_COEF_COMMIT]));
    end
    if (outcome_due) begin
      outcome_due = 1'b0;
      read_outcome();
    end

    // the committed set at the start of each Gram build or kept step, named
    // by the trials judged before it
    if (gram_due && measure_on_gram && window_scored)
      start_window($sformatf("trials%0d", outcomes), edge_now() + 8);
    gram_due = 1'b0;
    if (window_done && !window_scored) score_window();
  endtask

  // The threshold and pulse bank are held from the reference capture to the
  // end of the evaluation capture. Reads from the last one in state 7 through
  // state 8 must agree.
  // The results of a capture just ended, and a K record for the trace check
  task mark_capture();
    bit        reference = capture_due == ENGINE_REFERENCE;
    bit [31:0] energy;
    bit [31:0] power;
    bit [31:0] delay;
    capture_due = ENGINE_IDLE;
    reg_read(reference ? REG_ADP_EREF : REG_ADP_ETRIAL, energy);
    reg_read(reference ? REG_ADP_PREF : REG_ADP_PTRIAL, power);
    reg_read(REG_ADP_DELAY, delay);
    captures_marked++;
    figure($sformatf("capture%0d", captures_marked), $sformatf(
           "%s, seen from edge %0d, E %0.0f P %0.0f ADP_DELAY %0d/256",
           reference ? "reference" : "evaluation", due_seen, from_binary32(energy),
           from_binary32(power), shortint'(delay[15:0])));
    run_slots(2);
    trace_record($sformatf("K %0d %s %0d %0d", edge_now(), reference ? "reference" : "evaluation",
                           due_before, due_seen));
  endtask

  task watch_cfr_state();
    bit [31:0] value;
    reg_read(REG_CFR_EFF, value);
    if (value[22:0] != cfr_in_force) cfr_changes++;
    cfr_in_force = value[22:0];
    if (engine == ENGINE_REFERENCE) begin
      cfr_holding = 1'b1;
      cfr_held = cfr_in_force;
    end else if (engine == ENGINE_EVALUATE && cfr_holding) begin
      if (cfr_in_force != cfr_held) begin
        tb_error($sformatf("edge %0d: CFR_EFF %06x changed from %06x during an evaluation pair",
                           master.done_edge, cfr_in_force, cfr_held));
        cfr_held = cfr_in_force;
      end
    end else cfr_holding = 1'b0;
  endtask

  task poll_for(int cycles);
    int limit = edge_now() + cycles;
    while (edge_now() < limit) begin
      run_slots(STATE_POLL);
      poll_state();
    end
  endtask

  task wait_engine(int wanted, int timeout, string what);
    int limit = edge_now() + timeout;
    poll_state();
    while (engine != wanted) begin
      if (edge_now() > limit) begin
        end_test($sformatf("%s: STATE.ENGINE %0d not seen by edge %0d, still %0d", what, wanted,
                           limit, engine));
        return;
      end
      run_slots(STATE_POLL);
      poll_state();
    end
  endtask

  task wait_engine_left(int state, int timeout, string what);
    int limit = edge_now() + timeout;
    poll_state();
    while (engine == state) begin
      if (edge_now() > limit) begin
        end_test($sformatf("%s: STATE.ENGINE still %0d at edge %0d", what, state, limit));
        return;
      end
      run_slots(STATE_POLL);
      poll_state();
    end
  endtask

  task wait_trial(bit value, int timeout, string what);
    int limit = edge_now() + timeout;
    poll_state();
    while (state_word[STATE_TRIAL] != value) begin
      if (edge_now() > limit) begin
        end_test($sformatf("%s: STATE.TRIAL not %0d by edge %0d", what, value, limit));
        return;
      end
      run_slots(STATE_POLL);
      poll_state();
    end
  endtask

  task wait_outcomes(int count, int timeout, string what);
    int limit = edge_now() + timeout;
    while (outcomes < count) begin
      if (edge_now() > limit) begin
        end_test($sformatf("%s: %0d of %0d trials judged by edge %0d", what, outcomes, count,
                           limit));
        return;
      end
      run_slots(STATE_POLL);
      poll_state();
    end
  endtask

  task wait_window(string what);
    int limit = edge_now() + 2 * ACPR_WINDOW;
    while (!window_scored) begin
      if (edge_now() > limit) begin
        end_test($sformatf("%s: measurement window not complete", what));
        return;
      end
      run_slots(STATE_POLL);
      poll_state();
    end
  endtask

  task measure(string name, output real acpr);
    start_window(name, edge_now() + 8);
    wait_window(name);
    acpr = acpr_seen.exists(name) ? acpr_seen[name] : 0.0;
  endtask

  // ==========================================================================
  // Adaptation: counters and judgement
  // ==========================================================================
  task read_count(int index, output int value);
    bit [31:0] data;
    reg_read(counter_addr(index), data);
    value = int'(data[30:0]);
  endtask

  task read_outcome();
    int        accept;
    int        rollback;
    int        restore;
    int        iter;
    int        fails;
    int        rejects[REASON_GAIN+1];
    int        new_rejects = 0;
    bit [31:0] stat;
    bit [31:0] eref;
    bit [31:0] etrial;
    bit [31:0] pref;
    bit [31:0] ptrial;
    read_finished(accept, rollback, restore, iter, fails);
    for (int reason = REASON_CLIP; reason <= REASON_GAIN; reason++) begin
      read_count(CNT_REJ_CLIP + reason - REASON_CLIP, rejects[reason]);
      new_rejects += rejects[reason] - seen_reject[reason];
    end
    reg_read(REG_ADP_STAT, stat);
    reg_read(REG_ADP_EREF, eref);
    reg_read(REG_ADP_ETRIAL, etrial);
    reg_read(REG_ADP_PREF, pref);
    reg_read(REG_ADP_PTRIAL, ptrial);

    if (fails != seen_fail) tb_error($sformatf("SOLVE_FAIL rose to %0d", fails));
    check_iter(accept, rollback, restore, iter, fails);
    if (accept - seen_accept + rollback - seen_rollback + restore - seen_restore > 1)
      tb_note($sformatf("%0d accepts, %0d rollbacks and %0d restores between two polls",
                        accept - seen_accept, rollback - seen_rollback, restore - seen_restore));
    else if (accept != seen_accept || rollback != seen_rollback) begin
      if (new_rejects == 0 && stat[STAT_TRIAL_REASON+:4] == last_stat[STAT_TRIAL_REASON+:4] &&
          mode_change_edge < trial_start_edge)
        check_judgement(accept != seen_accept ? JUDGED_ACCEPT : JUDGED_ROLLBACK, eref, etrial,
                        pref, ptrial);
      report_outcome(accept != seen_accept, stat, eref, etrial, pref, ptrial);
    end else if (restore != seen_restore && mode_change_edge < outcome_read_edge &&
                 watch_evaluations &&
                 engine_entries[ENGINE_EVALUATE] - evaluations_judged - repeats_since <= 0) begin
      tb_error($sformatf("RESTORE rose to %0d with no mode change and no evaluation capture since the last outcome",
                         restore));
    end else if (restore != seen_restore && mode_change_edge < outcome_read_edge) begin
      check_judgement(JUDGED_REPEAT, eref, etrial, pref, ptrial);
      repeats_since++;
      figure($sformatf("repeat%0d", restore), $sformatf("P_r %g P_t %g after trial %0d",
                                                        from_binary32(pref), from_binary32(ptrial),
                                                        outcomes));
    end
    // every evaluation capture but the last of a trial belongs to a repeated
    // pair, which also checks RESTORE against the engine states seen
    if (accept != seen_accept || rollback != seen_rollback) begin
      int evaluations = engine_entries[ENGINE_EVALUATE] - evaluations_judged;
      evaluations_judged = engine_entries[ENGINE_EVALUATE];
      repeats_per_outcome.push_back(evaluations - 1);
      if (count_restores && watch_evaluations && mode_change_edge < 0 &&
          evaluations - 1 != repeats_since)
        tb_error($sformatf("%0d evaluation captures for one trial, but RESTORE counted %0d repeats",
                           evaluations, repeats_since));
      repeats_since = 0;
    end
    outcomes += accept - seen_accept + rollback - seen_rollback;
    seen_accept = accept;
    seen_rollback = rollback;
    seen_restore = restore;
    outcome_read_edge = edge_now();
    seen_iter = iter;
    seen_fail = fails;
    seen_reject = rejects;
    last_stat = stat;
  endtask

  // ITER advances at the edge of the ACCEPT, ROLLBACK or SOLVE_FAIL count it
  // goes with, but the reads are not atomic, so the counters are read until
  // two passes agree
  task read_finished(output int accept, output int rollback, output int restore, output int iter,
                     output int fails);
    int last[5];
    int now[5];
    bit same;
    for (int pass = 0; pass < COUNTER_PASSES; pass++) begin
      read_count(CNT_ACCEPT, now[0]);
      read_count(CNT_ROLLBACK, now[1]);
      if (count_restores) read_count(CNT_RESTORE, now[2]);
      else now[2] = seen_restore;
      read_count(CNT_ITER, now[3]);
      read_count(CNT_SOLVE_FAIL, now[4]);
      same = pass > 0;
      foreach (now[index]) if (now[index] != last[index]) same = 1'b0;
      if (same) break;
      if (pass == COUNTER_PASSES - 1)
        tb_note($sformatf("counters still moving after %0d passes", COUNTER_PASSES));
      last = now;
    end
    accept = now[0];
    rollback = now[1];
    restore = now[2];
    iter = now[3];
    fails = now[4];
  endtask

  // Every finishing event since the last outcome read advances ITER once: a
  // trial accepted or rolled back, a failed solve and a STEP_ONLY step. STATE
  // and ITER are not read at one edge, so a step end may show in one before
  // the other, and a difference is read again until ITER_SETTLE edges pass.
  task check_iter(inout int accept, inout int rollback, inout int restore, inout int iter,
                  inout int fails);
    int        deadline = edge_now() + ITER_SETTLE;
    int        least;
    int        most;
    bit [31:0] value;
    forever begin
      least = accept - seen_accept + rollback - seen_rollback + steps_ended;
      most = least + fails - seen_fail + steps_unsure;
      if (iter - seen_iter >= least && iter - seen_iter <= most) break;
      if (edge_now() > deadline) begin
        tb_error($sformatf({"ITER moved from %0d to %0d, but %0d accepts, %0d rollbacks, ",
                            "%0d failed solves and %0d STEP_ONLY steps (%0d more unsure) ",
                            "were seen"}, seen_iter, iter, accept - seen_accept,
                           rollback - seen_rollback, fails - seen_fail, steps_ended,
                           steps_unsure));
        break;
      end
      run_slots(STATE_POLL);
      reg_read(REG_STATE, value);
      note_state(value, master.done_edge);
      read_finished(accept, rollback, restore, iter, fails);
    end
    steps_ended = 0;
    steps_unsure = 0;
  endtask

  // Outcome against the judgement rule, worked in binary32 here and again by
  // the model from the J record and the reads before it
  function void check_judgement(int seen, bit [31:0] eref, bit [31:0] etrial, bit [31:0] pref,
                                bit [31:0] ptrial);
    int margin = int'(adp_cfg[31:16]);
    int expected = judge_pair(eref, etrial, pref, ptrial, margin, dpd_order);
    judged_pairs++;
    trace_record($sformatf("J %0d %s", edge_now(), judged_name(seen)));
    if (seen != expected)
      tb_error($sformatf({"pair judged %s, the rule gives %s: E_r %08x E_t %08x P_r %08x ",
                          "P_t %08x MARGIN %0d K %0d"}, judged_name(seen), judged_name(expected),
                         eref, etrial, pref, ptrial, margin, dpd_order));
  endfunction

  function real ratio_db(bit [31:0] energy, bit [31:0] power);
    real e = from_binary32(energy);
    real p = from_binary32(power);
    if (e <= 0.0 || p <= 0.0) return 0.0;
    return 10.0 * $log10(e / p);
  endfunction

  function void report_outcome(bit accepted, bit [31:0] stat, bit [31:0] eref, bit [31:0] etrial,
                               bit [31:0] pref, bit [31:0] ptrial);
    nmse_reference.push_back(ratio_db(eref, pref));
    outcome_accepted.push_back(accepted);
    figure($sformatf("trial%0d", outcomes + 1), $sformatf(
           "%s E_r/P_r %0.2f dB E_t/P_t %0.2f dB h %0d reasons %0d %0d",
           accepted ? "accept" : "rollback", ratio_db(eref, pref), ratio_db(etrial, ptrial),
           stat[STAT_HALVINGS+:4], stat[STAT_REASON+:4], stat[STAT_TRIAL_REASON+:4]));
  endfunction

  // ==========================================================================
  // Adaptation: readback
  // ==========================================================================
  bit [31:0] bank_seen[2][COEF_ROWS*COEF_STRIDE];
  bit [31:0] capture_u[];
  bit [31:0] capture_y[];
  bit [31:0] capture_raw[];
  bit [31:0] step_re[];
  bit [31:0] step_im[];

  task read_bank(int bank);
    for (int k = 1; k <= dpd_order; k++) begin
      for (int m = 0; m < dpd_memory; m++)
        reg_read(coef_addr(bank, k, m), bank_seen[bank][COEF_STRIDE*(k-1)+m]);
    end
  endtask

  // Dynamic array elements go through a local, as Verilator cannot take them
  // as task outputs
  task read_capture(int memory, int count, ref bit [31:0] words[]);
    bit [31:0] word;
    words = new[count];
    reg_write(REG_CAP_ADDR, {14'h0, 2'(memory), 16'h0});
    foreach (words[index]) begin
      reg_read(REG_CAP_DATA, word);
      words[index] = word;
    end
  endtask

  task read_step();
    bit        err;
    bit [31:0] word;
    int        columns = dpd_order * dpd_memory;
    bit [11:0] addr;
    step_re = new[columns];
    step_im = new[columns];
    for (int p = 0; p < columns; p++) begin
      addr = REG_STEP_BASE + STEP_STRIDE * 12'(p);
      master.read(addr, word, err);
      step_re[p] = word;
      if (err) tb_error($sformatf("step window read of delta[%0d] refused at %03x", p, addr));
      master.read(addr + 12'h4, word, err);
      step_im[p] = word;
      if (err)
        tb_error($sformatf("step window read of delta[%0d] refused at %03x", p, addr + 12'h4));
    end
  endtask

  // ADP_EREF, ADP_ETRIAL, ADP_PREF and ADP_PTRIAL in address order
  bit [31:0] kept_power[4];

  function bit [11:0] power_addr(int index);
    case (index)
      0:       return REG_ADP_EREF;
      1:       return REG_ADP_ETRIAL;
      2:       return REG_ADP_PREF;
      default: return REG_ADP_PTRIAL;
    endcase
  endfunction

  function string power_name(int index);
    case (index)
      0:       return "ADP_EREF";
      1:       return "ADP_ETRIAL";
      2:       return "ADP_PREF";
      default: return "ADP_PTRIAL";
    endcase
  endfunction

  task read_powers(output bit [31:0] words[4]);
    bit [31:0] word;
    for (int index = 0; index < 4; index++) begin
      reg_read(power_addr(index), word);
      words[index] = word;
    end
  endtask

  // Power registers against the values kept, from index first on
  task expect_powers(string what, int first = 0);
    bit [31:0] words[4];
    read_powers(words);
    for (int index = first; index < 4; index++)
      if (words[index] != kept_power[index])
        tb_error($sformatf("edge %0d: %s %08x in the %s phase, %08x kept", master.done_edge,
                           power_name(index), words[index], what, kept_power[index]));
  endtask

  // Reads everything the step reference needs while the engine is idle, then
  // marks the check point for the trace check. After STEP_ONLY the memories
  // hold the capture the step was solved from ("step"). After a judged trial
  // they hold its evaluation capture ("eval"), and the candidate is checked
  // against the bank it was built from with the h of its solve.
  task step_checkpoint(string kind, int base_bank = -1, int halvings = -1);
    bit [31:0] value;
    bit [31:0] ginv;
    bit [31:0] delay;
    bit [31:0] stat;
    int        size = cap_depth + CAP_HISTORY;
    poll_state();
    if (engine != ENGINE_IDLE)
      tb_error($sformatf("check point with the engine in state %0d", engine));
    reg_read(REG_ADP_STAT, stat);
    reg_read(REG_ADP_GINV, ginv);
    reg_read(REG_ADP_DELAY, delay);
    read_powers(kept_power);
    read_capture(CAP_MEM_U, size, capture_u);
    read_capture(CAP_MEM_ALIGNED, size, capture_y);
    read_capture(CAP_MEM_RAW, cap_depth + CAP_RAW_EXTRA, capture_raw);
    read_step();
    read_bank(0);
    read_bank(1);
    reg_read(REG_STATE, value);
    note_state(value, master.done_edge);
    run_slots(2);
    trace_record($sformatf("N %0d %s", edge_now(), kind));
    check_capture(ginv, delay);
    if (base_bank < 0) base_bank = int'(value[STATE_COEF_COMMIT]);
    if (halvings < 0) halvings = int'(stat[STAT_HALVINGS+:4]);
    check_candidate(base_bank, halvings);
  endtask

  int capture_offset = OPEN_END;
  int capture_frame = -1;

  // The u memory against the input slots (CFR inactive, so pass 2 passes
  // them through), the raw memory against the ADC samples the plant drove,
  // and the delay and gain against the plant's settings. The stimulus is
  // periodic, so u can match several frame starts, and the raw memory, which
  // carries noise, decides between them.
  function void check_capture(bit [31:0] ginv, bit [31:0] delay);
    int  frame_length = 1 << frame_log2;
    int  frames[$];
    int  frame = -1;
    int  offset_found = OPEN_END;
    int  base;
    bit  valid;

    if (!pulse_valid && edge_now() < MAX_EDGES) begin
      for (int start = 0; start + capture_u.size() <= monitor.slots; start += frame_length) begin
        bit same = 1'b1;
        foreach (capture_u[k]) begin
          if (capture_u[k] != {monitor.slot_q[start+k], monitor.slot_i[start+k]}) begin
            same = 1'b0;
            break;
          end
        end
        if (same) frames.push_front(start);
      end
      if (frames.size() == 0) tb_error("captured u matches the input slots from no frame start");
    end else begin
      for (int start = (edge_now() / frame_length) * frame_length; start >= 0;
           start -= frame_length)
        frames.push_back(start);
    end

    // raw memory against the ADC history, most recent frame start first
    foreach (frames[index]) begin
      for (int offset = -RAW_OFFSET_SEARCH; offset <= RAW_OFFSET_SEARCH; offset++) begin
        bit same = 1'b1;
        base = frames[index] + CAP_FRAME_LEAD + CAP_ACT_TO_DAC - CAP_RAW_LEAD + plant_delay +
               offset;
        foreach (capture_raw[j]) begin
          if (capture_raw[j] != plant.adc_word(base + j, valid)) begin
            same = 1'b0;
            break;
          end
        end
        if (same && offset_found == OPEN_END) begin
          offset_found = offset;
          frame = frames[index];
        end
      end
      if (offset_found != OPEN_END) break;
    end
    if (offset_found == OPEN_END) begin
      tb_error("raw feedback memory matches the ADC port at no frame start and offset searched");
      return;
    end
    figure("raw_offset", $sformatf("%0d edges after the nominal cycle, frame start %0d",
                                   offset_found, frame));
    capture_offset = offset_found;
    capture_frame = frame;
    check_results(ginv, delay, offset_found);
  endfunction

  // ADP_DELAY and ADP_GINV against the plant settings the capture saw, the
  // raw window starting offset edges after its nominal cycle
  function void check_results(bit [31:0] ginv, bit [31:0] delay, int offset);
    real gi_re = real'(shortint'(ginv[15:0])) / real'(GINV_ONE);
    real gi_im = real'(shortint'(ginv[31:16])) / real'(GINV_ONE);
    real gi_power = gi_re * gi_re + gi_im * gi_im;
    real gain;
    real phase;
    real delay_seen = real'(shortint'(delay[15:0])) / real'(DELAY_ONE);
    real delay_expected = 1.0 + plant.receiver.latency - real'(plant_delay) - real'(offset);

    figure("delay", $sformatf("ADP_DELAY %0.3f, plant %0.3f samples", delay_seen, delay_expected));
    if (delay_seen - delay_expected > DELAY_TOLERANCE ||
        delay_expected - delay_seen > DELAY_TOLERANCE)
      tb_error($sformatf("ADP_DELAY %0.3f samples, the plant delays by %0.3f", delay_seen,
                         delay_expected));

    if (gi_power == 0.0) begin
      tb_error("ADP_GINV is zero");
      return;
    end
    gain = 1.0 / $sqrt(gi_power);
    phase = -$atan2(gi_im, gi_re) * 180.0 / PI;
    figure("gain", $sformatf("|G| %0.4f at %0.2f degrees, receiver %0.4f at %0.2f degrees", gain,
                             phase, plant.receiver.gain, plant.receiver.phase_deg));
    if (gain > plant.receiver.gain * (1.0 + GAIN_TOLERANCE) ||
        gain < plant.receiver.gain * (1.0 - GAIN_TOLERANCE) ||
        phase - plant.receiver.phase_deg > PHASE_TOLERANCE ||
        plant.receiver.phase_deg - phase > PHASE_TOLERANCE)
      tb_error($sformatf("complex gain %0.4f at %0.2f degrees far from the plant's", gain, phase));
  endfunction

  // a_new = sat16(rne(a + mu_eff * delta * 2^F)), in binary32
  function void check_candidate(int committed, int halvings);
    if (step_re.size() != dpd_order * dpd_memory) return;
    check_bank_step(committed, halvings);
  endfunction

  function void check_bank_step(int committed, int halvings);
    int  wrong = 0;
    real mu_eff = real'(adp_cfg[15:0]) / real'(MU_ONE) * $pow(2.0, -real'(halvings));
    for (int k = 1; k <= dpd_order; k++) begin
      for (int m = 0; m < dpd_memory; m++) begin
        int        p = (k - 1) * dpd_memory + m;
        int        index = COEF_STRIDE * (k - 1) + m;
        real       scale = $pow(2.0, real'((k == 1) ? 14 : 12));
        bit [31:0] old = bank_seen[committed][index];
        bit [31:0] seen = bank_seen[1-committed][index];
        int        new_re = candidate_part(shortint'(old[15:0]), step_re[p], mu_eff, scale);
        int        new_im = candidate_part(shortint'(old[31:16]), step_im[p], mu_eff, scale);
        if (shortint'(seen[15:0]) != new_re || shortint'(seen[31:16]) != new_im) begin
          if (wrong < 4)
            tb_error($sformatf("candidate a[%0d][%0d] is (%0d, %0d), expected (%0d, %0d)", k, m,
                               shortint'(seen[15:0]), shortint'(seen[31:16]), new_re, new_im));
          wrong++;
        end
      end
    end
    figure("candidate", $sformatf("%0d of %0d coefficients differ from a + mu_eff*delta*2^F, h %0d",
                                  wrong, dpd_order * dpd_memory, halvings));
  endfunction

  function int candidate_part(shortint old, bit [31:0] delta_bits, real mu_eff, real scale);
    real product = round_binary32(mu_eff * from_binary32(delta_bits)) * scale;
    real sum = round_binary32(real'(old) + round_binary32(product));
    real whole = round_half_even(sum);
    if (whole > 32767.0) return 32767;
    if (whole < -32768.0) return -32768;
    return int'(whole);
  endfunction

  // Counter values against expectations, by name
  task expect_count(int index, int expected, string what);
    int value;
    read_count(index, value);
    if (value != expected) tb_error($sformatf("%s is %0d, expected %0d", what, value, expected));
  endtask

  task expect_status(int status_bit, bit expected, string what);
    bit [31:0] value;
    reg_read(REG_STATUS, value);
    if (value[status_bit] != expected)
      tb_error($sformatf("STATUS.%s is %0d, expected %0d", what, value[status_bit], expected));
  endtask

  // ==========================================================================
  // adapt_step: one Newton step at the default capture, checked offline
  // ==========================================================================
  task test_adapt_step();
    bit low = $test$plusargs("LOW_DRIVE");
    bit narrow = $test$plusargs("NARROW");
    adapt_setup(ADAPT_SLOTS, 1200000, low ? LOW_DRIVE_PEAK : 0.0, PLANT_LATENCY, narrow);
    run_until(1000);
    adapt_enable(1'b0, 1'b1);
    wait_engine_left(ENGINE_IDLE, START_TIMEOUT, "adapt_step start");
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_step");
    step_checkpoint("step");

    expect_count(CNT_ITER, 1, "ITER");
    expect_count(CNT_SOLVE_FAIL, 0, "SOLVE_FAIL");
    expect_count(CNT_ACCEPT, 0, "ACCEPT");
    expect_count(CNT_ROLLBACK, 0, "ROLLBACK");
    expect_status(ST_ITER_DONE, 1'b1, "ITER_DONE");
    if (state_word[STATE_COEF_COMMIT] != 1'b0 || state_word[STATE_HOST_LOADED+1] != 1'b0)
      tb_error($sformatf({"STATE %08x after a step: bank 0 must stay committed and bank 1 ",
                          "not host-loaded"}, state_word));
    if (bank_seen[0][0] != COEF_IDENTITY) tb_error("committed identity set changed by a step");

    // ADAPT_CONT clear, so the engine stays idle
    begin
      int entries = 0;
      foreach (engine_entries[state]) entries += engine_entries[state];
      poll_for(QUIET_FRAMES << frame_log2);
      foreach (engine_entries[state]) entries -= engine_entries[state];
      if (entries != 0) tb_error("engine left idle after a step with ADAPT_CONT clear");
    end
    cover_hit(narrow ? "step on a near-singular Gram matrix" :
              low ? "step at low drive" : "step at default drive");
    min_exact_outputs = 50000;
  endtask

  // ==========================================================================
  // adapt_loop: a few continuous iterations from identity
  // ==========================================================================
  task test_adapt_loop();
    real acpr_identity;
    real acpr_final;
    adapt_setup(ADAPT_SLOTS, 2500000);
    run_until(1000);
    measure("identity", acpr_identity);
    measure_on_gram = 1'b1;
    adapt_enable(1'b1);
    wait_outcomes(LOOP_OUTCOMES, LOOP_OUTCOMES * ITERATION_TIMEOUT, "adapt_loop");
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_loop stop");
    measure_on_gram = 1'b0;
    wait_window("adapt_loop");
    measure("final", acpr_final);
    trace_record($sformatf("T final acpr < identity"));

    if (seen_accept == 0) tb_error("no trial accepted in the short loop");
    if (acpr_final > acpr_identity - LOOP_ACPR_GAIN)
      tb_error($sformatf("ACPR %0.2f dBc after the loop, %0.2f dBc with the identity set",
                         acpr_final, acpr_identity));
    if (nmse_reference.size() >= 2 && outcome_accepted[0] && nmse_reference[$] >= nmse_reference[0])
      tb_error($sformatf("reference error power did not fall: %0.2f dB, then %0.2f dB",
                         nmse_reference[0], nmse_reference[$]));
    figure("acpr_gain", $sformatf("%0.2f dB over %0d trials", acpr_identity - acpr_final,
                                  outcomes));
    cover_hit("trial accepted");
  endtask

  // ==========================================================================
  // adapt_target: eight iterations to -45 dBc, then a 0.5 dB drift
  // ==========================================================================
  task test_adapt_target();
    real   acpr_identity;
    real   acpr_best = 0.0;
    real   acpr_drift;
    real   acpr_final;
    string best;
    string last = $sformatf("trials%0d", TARGET_ITERATIONS);
    adapt_setup(1000000, 9000000, 0.0, PLANT_LATENCY, $test$plusargs("NARROW"));
    run_until(1000);
    measure("identity", acpr_identity);
    measure_on_gram = 1'b1;
    adapt_enable(1'b1);
    while (outcomes < TARGET_ITERATIONS && error_count == 0) begin
      wait_outcomes(outcomes + 1, ITERATION_TIMEOUT, "adapt_target");
      wait_window("adapt_target");
    end

    // the set after the last trial, unless a Gram build already measured it
    measure_on_gram = 1'b0;
    if (!acpr_seen.exists(last)) measure(last, acpr_final);
    foreach (acpr_seen[name]) begin
      if (name != "identity" && acpr_seen[name] < acpr_best) begin
        acpr_best = acpr_seen[name];
        best = name;
      end
    end
    figure("acpr_best", $sformatf("%0.2f dBc in window %s, within %0d trials", acpr_best, best,
                                  outcomes));
    if (acpr_best > ACPR_TARGET)
      tb_error($sformatf("ACPR %0.2f dBc at best within %0d trials, target %0.1f dBc", acpr_best,
                         outcomes, ACPR_TARGET));
    if (best != "") trace_record($sformatf("T %s acpr <= %0.1f", best, ACPR_TARGET));

    plant.amplifier.drift_db = DRIFT_DB;
    tb_note($sformatf("amplifier gain drift of %0.1f dB", DRIFT_DB));
    measure("drift", acpr_drift);
    measure_on_gram = 1'b1;
    wait_outcomes(outcomes + DRIFT_ITERATIONS, DRIFT_ITERATIONS * ITERATION_TIMEOUT, "drift");
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_target stop");
    measure_on_gram = 1'b0;
    wait_window("adapt_target end");
    measure("final", acpr_final);
    trace_record($sformatf("T final acpr <= %0.1f", ACPR_TARGET));
    if (acpr_final > ACPR_TARGET)
      tb_error($sformatf("ACPR %0.2f dBc after the drift, target %0.1f dBc", acpr_final,
                         ACPR_TARGET));
  endtask

  // ==========================================================================
  // iter_cycles: edges between successive ITER advances, waits included
  // ==========================================================================
  // White Gaussian input looped every WHITE_LENGTH slots, so that every
  // capture records the same samples. CFR stays off. +BAND limits the noise
  // to that fraction of the sample rate, and +RMS sets its level in LSB.
  task white_setup(int slots, int cycles, real latency);
    shortint stream_i[];
    shortint stream_q[];
    real     peak;
    real     band = 1.0;
    real     rms = WHITE_RMS * 32768.0;
    void'($value$plusargs("BAND=%f", band));
    void'($value$plusargs("RMS=%f", rms));
    if (band < 1.0) load_band_noise(WHITE_LENGTH, band, rms, peak);
    else load_gaussian(WHITE_LENGTH, rms);
    stream_i = source.stream_i;
    stream_q = source.stream_q;
    peak = peak_amplitude(stream_i, stream_q, PEAK_PROBABILITY);
    plant.set_peak_level(peak);
    plant.receiver.set_latency(latency);
    plant.enabled = 1'b1;
    long_run = 1'b1;

    trace.param_int("slots", slots);
    if (!$test$plusargs("MAX_CYCLES=")) max_cycles = cycles;
    release_reset(6);
    plant.describe();
    tb_note($sformatf("Gaussian input, rms %0.4f, band %0.3f, 1e-4 peak %0.4f, period %0d",
                      rms / 32768.0, band, peak, WHITE_LENGTH));
    reg_write(REG_FRAME, 32'(FRAME_LOG2_DEFAULT));
  endtask

  // A read first times a transfer with no idle cycle, as in adapt_sample
  task adapt_enable_at(int target, bit continuous);
    int        called;
    int        lead;
    bit [31:0] value;
    run_until(target - 4 * STATE_POLL);
    called = edge_now();
    master.skip_idle = 1'b1;
    reg_read(REG_ID, value);
    lead = master.done_edge - called;
    run_until(target - lead);
    master.skip_idle = 1'b1;
    adapt_enable(continuous);
    if (master.done_edge != target)
      tb_error($sformatf("ADAPT_EN write completed at edge %0d, wanted %0d", master.done_edge,
                         target));
  endtask

  // The eight-carrier composite runs at the reset frame length, where each
  // capture waits longest for its frame start. +LATENCY moves the receiver
  // latency, which with +PLANT_DELAY sets the delay the alignment starts from.
  // +NARROW sends one carrier and +WHITE white Gaussian input instead.
  // +INTERVALS=0 ends the test at the first advance.
  task test_iter_cycles();
    vl_carrier carriers[$];
    int        intervals = ITER_INTERVALS;
    real       latency = PLANT_LATENCY;
    bit        narrow = $test$plusargs("NARROW");
    bit        white = $test$plusargs("WHITE");
    int        frame_length = 1 << FRAME_LOG2_DEFAULT;
    int        delay_setting;
    int        iter_seen;
    int        iter_now;
    int        advance_edge = -1;
    int        enable_edge;
    int        enable_frame;
    int        gram_frame = -1;
    int        first_advance;
    int        targets_missed = 0;
    int        deadline;
    int        measured = 0;
    int        longest = 0;
    longint    total = 0;
    int        aligns_seen = 0;
    int        captures_seen = 0;
    string     spans;
    real       narrow_mhz = NARROW_MHZ;
    int        narrow_class = 1;
    real       noise;
    void'($value$plusargs("INTERVALS=%d", intervals));
    void'($value$plusargs("LATENCY=%f", latency));
    void'($value$plusargs("NARROW_MHZ=%f", narrow_mhz));
    void'($value$plusargs("NARROW_CLASS=%d", narrow_class));
    if ($value$plusargs("PLANT_DELAY=%d", delay_setting)) plant_delay = delay_setting;
    if (narrow) begin
      vl_carrier carrier = new(narrow_mhz, narrow_class, 1'b0, 3277);
      carriers.push_back(carrier);
      fresh_setup(carriers, (intervals + 2) * ITERATION_BUDGET / 2,
                  (intervals + 2) * ITERATION_TIMEOUT, 0, NARROW_SPAN, FRAME_LOG2_DEFAULT, latency);
    end else if (white) begin
      white_setup((intervals + 2) * ITERATION_BUDGET / 2, (intervals + 2) * ITERATION_TIMEOUT,
                  latency);
    end else begin
      composite_carriers(carriers);
      fresh_setup(carriers, (intervals + 2) * ITERATION_BUDGET / 2,
                  (intervals + 2) * ITERATION_TIMEOUT, FRESH_CFR_THRESH, RRC_SPAN,
                  FRAME_LOG2_DEFAULT, latency);
    end
    if ($value$plusargs("RX_NOISE=%f", noise)) plant.receiver.noise_lsb = noise;
    if (plant_delay != PLANT_DELAY_RESET) reg_write(REG_CAP_CFG, 32'(plant_delay));

    // Runs that measure intervals settle for one frame first. The four-pass
    // captures of iter_cycles_passes depend on the frame starts this gives.
    if (intervals > 0) run_until(edge_now() + frame_length);

    // ADAPT_EN completes one edge after a frame start, too late for that
    // frame start, so the Gram capture waits a whole frame. With no interval
    // to measure the engine stops after its first iteration.
    enable_frame = ((edge_now() + 4 * STATE_POLL) / frame_length + 1) * frame_length;
    adapt_enable_at(enable_frame + ENABLE_AFTER_FRAME, intervals > 0);
    enable_edge = master.done_edge;
    read_count(CNT_ITER, iter_seen);
    foreach (engine_time[state]) engine_time[state] = 0;
    deadline = edge_now() + (intervals + 2) * ITERATION_TIMEOUT;

    // ITER is read after every STATE poll, so an advance is seen within one poll.
    // A late first advance still leaves the intervals to be judged.
    while ((advance_edge < 0 || measured < intervals) && error_count == targets_missed) begin
      if (edge_now() > deadline) begin
        if (advance_edge < 0) end_test($sformatf("iter_cycles: no ITER advance by edge %0d",
                                                 deadline));
        else end_test($sformatf("iter_cycles: %0d of %0d intervals by edge %0d", measured,
                                intervals, deadline));
        return;
      end
      run_slots(STATE_POLL);
      poll_state();
      if (gram_frame < 0 && engine == ENGINE_CAPTURE)
        gram_frame = ((engine_entry_edge + frame_length / 2) / frame_length) * frame_length;
      read_count(CNT_ITER, iter_now);
      if (iter_now == iter_seen) continue;
      if (iter_now != iter_seen + 1)
        tb_error($sformatf("ITER moved from %0d to %0d between two reads", iter_seen, iter_now));
      spans = " alignments";
      for (int index = aligns_seen; index < align_spans.size(); index++)
        spans = {spans, $sformatf(" %0d", align_spans[index])};
      spans = {spans, ", captures"};
      for (int index = captures_seen; index < capture_spans.size(); index++)
        spans = {spans, $sformatf(" %0d", capture_spans[index])};
      aligns_seen = align_spans.size();
      captures_seen = capture_spans.size();
      if (advance_edge < 0) begin
        first_advance = master.done_edge - enable_edge;
        figure("iter_first", $sformatf(
               "%0d edges from the ADAPT_EN write at frame start %0d + %0d, Gram capture of frame start %0d,%s",
               first_advance, enable_frame, ENABLE_AFTER_FRAME, gram_frame, spans));
        if (gram_frame == enable_frame)
          tb_error($sformatf("ADAPT_EN written at edge %0d took the capture of frame start %0d, so the wait measured is not the longest",
                             enable_edge, enable_frame));
        if (first_advance > FIRST_ITERATION_BUDGET) begin
          targets_missed++;
          tb_error($sformatf("target iter_first missed: %0d edges from the ADAPT_EN write to the first ITER advance, limit %0d",
                             first_advance, FIRST_ITERATION_BUDGET));
        end
        foreach (engine_time[state]) engine_time[state] = 0;
      end else begin
        int interval = master.done_edge - advance_edge;
        measured++;
        total += interval;
        if (interval > longest) longest = interval;
        figure($sformatf("iter_interval%0d", measured), $sformatf(
               "%0d edges, %0d trials judged,%s", interval, outcomes, spans));
        if (interval > ITERATION_BUDGET)
          tb_error($sformatf("%0d edges between ITER %0d and %0d, budget %0d", interval,
                             iter_seen, iter_now, ITERATION_BUDGET));
      end
      advance_edge = master.done_edge;
      iter_seen = iter_now;
    end

    for (int state = ENGINE_WAIT; state < ENGINE_STATES; state++)
      figure($sformatf("engine_state%0d", state), $sformatf("%0d cycles in %0d intervals",
                                                            engine_time[state], measured));
    if (measured > 0)
      figure("iter_cycles", $sformatf("%0d longest, %0d mean over %0d intervals, %0d pairs repeated",
                                      longest, int'(total / measured), measured, seen_restore));

    // Four passes on every capture show as alignments and captures of one length
    if ($test$plusargs("FOUR_PASSES")) begin
      equal_spans("alignment", align_spans);
      equal_spans("reference and evaluation capture", capture_spans);
    end
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "iter_cycles stop");
  endtask

  function void equal_spans(string what, int spans[$]);
    string name = what == "alignment" ? "alignment_spans" : "capture_spans";
    int shortest = spans.size() > 0 ? spans[0] : 0;
    int longest = shortest;
    foreach (spans[index]) begin
      if (spans[index] < shortest) shortest = spans[index];
      if (spans[index] > longest) longest = spans[index];
    end
    figure(name, $sformatf("%0d to %0d edges over %0d", shortest, longest, spans.size()));
    if (spans.size() == 0) tb_error($sformatf("no %s seen", what));
    else if (longest - shortest > SPAN_SPREAD)
      tb_error($sformatf("target %s missed: %s lengths from %0d to %0d edges, so not every capture took the same passes",
                         name, what, shortest, longest));
  endfunction

  // ==========================================================================
  // adapt_clip: clipped feedback with the committed set, then during a trial
  // ==========================================================================
  task test_adapt_clip();
    int limit;
    int rejects;
    int rollbacks;
    int iter;
    bit [31:0] stat;
    bit [31:0] sched;
    adapt_setup(ADAPT_SLOTS, 3000000);
    run_until(1000);
    reg_read(REG_ADP_SCHED, sched);
    limit = int'(sched[23:16]);
    reg_write(REG_IRQ_EN, 32'h1 << ST_REJ_LIMIT);

    // committed set: rejected and retried until the run passes REJECT_LIMIT
    plant.receiver.overdrive = 1'b1;
    adapt_enable(1'b1);
    rejects = 0;
    while (rejects <= limit && error_count == 0) begin
      int previous = rejects;
      int deadline = edge_now() + ITERATION_TIMEOUT;
      while (rejects == previous && edge_now() < deadline) begin
        poll_for(STATE_POLL * 4);
        read_count(CNT_REJ_CLIP, rejects);
      end
      if (rejects == previous) tb_error("clipped capture not rejected");
      reg_read(REG_ADP_STAT, stat);
      if (stat[STAT_REASON+:4] != REASON_CLIP)
        tb_error($sformatf("ADP_STAT reason %0d after a clipped capture", stat[STAT_REASON+:4]));
      if (rejects == limit) expect_status(ST_REJ_LIMIT, 1'b0, "REJ_LIMIT at the limit");
    end
    expect_status(ST_REJ_LIMIT, 1'b1, "REJ_LIMIT beyond the limit");
    expect_status(ST_CAP_REJECT, 1'b1, "CAP_REJECT");
    expect_count(CNT_ITER, 0, "ITER after Gram captures rejected beyond REJECT_LIMIT");
    expect_status(ST_ITER_DONE, 1'b0, "ITER_DONE after Gram captures rejected beyond REJECT_LIMIT");
    if (sys.irq !== 1'b1) tb_error("irq low with REJ_LIMIT and its enable set");
    plant.receiver.overdrive = 1'b0;
    cover_hit("consecutive rejections beyond REJECT_LIMIT");

    // during a trial: rejected evaluation, rolled back with both reasons
    wait_trial(1'b1, 2 * ITERATION_TIMEOUT, "adapt_clip trial");
    read_count(CNT_ROLLBACK, rollbacks);
    read_count(CNT_ITER, iter);
    plant.receiver.overdrive = 1'b1;
    wait_trial(1'b0, ITERATION_TIMEOUT, "adapt_clip rollback");
    plant.receiver.overdrive = 1'b0;
    poll_for(STATE_POLL * 8);
    expect_count(CNT_ROLLBACK, rollbacks + 1, "ROLLBACK after a clipped evaluation");
    expect_count(CNT_ITER, iter + 1, "ITER after a clipped evaluation");
    expect_status(ST_ITER_DONE, 1'b1, "ITER_DONE after a clipped evaluation");
    reg_read(REG_ADP_STAT, stat);
    if (stat[STAT_REASON+:4] != REASON_CLIP || stat[STAT_TRIAL_REASON+:4] != REASON_CLIP)
      tb_error($sformatf("ADP_STAT %08x after a clipped evaluation, expected both reasons CLIP",
                         stat));
    if (stat[STAT_HALVINGS+:4] != 1) tb_error($sformatf("h is %0d after one rollback",
                                                       stat[STAT_HALVINGS+:4]));
    cover_hit("clipped evaluation capture");
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_clip stop");
    reg_write(REG_IRQ_EN, 32'h0);
  endtask

  // ==========================================================================
  // adapt_rollback: forced rollbacks, step halving, then an acceptance
  // ==========================================================================
  // A noise burst on the evaluation capture raises E_t, so the trial fails.
  // Single iterations leave the engine idle after each judgement, so that the
  // step and the candidate of each can be read and checked against h.
  task test_adapt_rollback();
    bit [31:0] stat;
    int        committed;
    adapt_setup(ADAPT_SLOTS, 4000000);
    run_until(1000);
    for (int round = 0; round <= ROLLBACK_ROUNDS && error_count == 0; round++) begin
      bit forced = round < ROLLBACK_ROUNDS;
      committed = int'(state_word[STATE_COEF_COMMIT]);
      adapt_enable(1'b0);
      wait_trial(1'b1, 2 * ITERATION_TIMEOUT, "adapt_rollback trial");
      plant.receiver.noise_burst = forced;
      wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_rollback judgement");
      plant.receiver.noise_burst = 1'b0;
      read_outcome();
      reg_read(REG_ADP_STAT, stat);
      if (forced) begin
        if (seen_rollback != round + 1)
          tb_error($sformatf("ROLLBACK %0d after %0d forced failures", seen_rollback, round + 1));
        if (stat[STAT_HALVINGS+:4] != round + 1)
          tb_error($sformatf("h is %0d after %0d rollbacks", stat[STAT_HALVINGS+:4], round + 1));
        if (stat[STAT_ITERATIONS+:8] != round + 1)
          tb_error($sformatf("ADP_STAT iterations %0d after %0d rollbacks",
                             stat[STAT_ITERATIONS+:8], round + 1));
        expect_status(ST_ROLLBACK, 1'b1, "ROLLBACK");
      end else begin
        if (seen_accept != 1) tb_error("trial without a noise burst not accepted");
        if (stat[STAT_HALVINGS+:4] != 0 || stat[STAT_ITERATIONS+:8] != 0)
          tb_error($sformatf("ADP_STAT %08x after an acceptance, expected h and iterations 0",
                             stat));
      end

      // the step of this iteration was solved from the committed set with h = round
      step_checkpoint("eval", committed, round);
      adapt_disable();
      poll_for(STATE_POLL * 4);
    end
    cover_hit("repeated rollbacks");
  endtask

  // ==========================================================================
  // adapt_mode: bypass and ADAPT_EN cleared during an iteration
  // ==========================================================================
  task test_adapt_mode();
    int rejects;
    int captures;
    adapt_setup(ADAPT_SLOTS, 3500000);
    run_until(1000);

    // bypass with a trial active
    adapt_enable(1'b1);
    wait_trial(1'b1, 2 * ITERATION_TIMEOUT, "adapt_mode trial");
    mode_change_edge = edge_now();
    set_bypass(1'b1);
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "idle after bypass");
    if (state_word[STATE_TRIAL]) tb_error("trial still active after bypass");
    read_count(CNT_REJ_BYPASS, rejects);
    captures = capture_entries();
    poll_for((QUIET_FRAMES + 1) << frame_log2);
    if (engine != ENGINE_IDLE || capture_entries() != captures)
      tb_error("engine left idle while DPD bypass was on");
    expect_count(CNT_REJ_BYPASS, rejects, "REJ_BYPASS during bypass");
    cover_hit("bypass with a trial active");

    // resumes by itself, then ADAPT_EN cleared in the Gram build
    set_bypass(1'b0);
    wait_engine(ENGINE_GRAM, 2 * ITERATION_TIMEOUT, "adapt_mode resume");
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "idle after ADAPT_EN cleared");
    poll_for(QUIET_FRAMES << frame_log2);
    if (engine != ENGINE_IDLE) tb_error("engine left idle with ADAPT_EN clear");
    cover_hit("ADAPT_EN cleared in the Gram build");

    // ADAPT_EN cleared with a trial active
    adapt_enable(1'b1);
    wait_trial(1'b1, 2 * ITERATION_TIMEOUT, "adapt_mode second trial");
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "idle after ADAPT_EN cleared in a trial");
    if (state_word[STATE_TRIAL]) tb_error("trial still active after ADAPT_EN cleared");
    cover_hit("ADAPT_EN cleared with a trial active");
    figure("mode_rollbacks", $sformatf("ROLLBACK %0d, h %0d after two mode changes in a trial",
                                       seen_rollback, last_stat[STAT_HALVINGS+:4]));
  endtask

  // ==========================================================================
  // adapt_host: host writes and swaps against every bank state
  // ==========================================================================
  // wanted: 0 refused, 1 accepted, 2 either, but accepted only with the
  // engine idle at the next STATE read
  task host_write_probe(int bank, string why, int wanted = 0);
    bit        err;
    bit [31:0] value;
    bit [31:0] word = {16'h0, 16'(64 + test_rng.below(64))};
    master.write(coef_addr(bank, 1, 1), word, 4'hF, err);
    check_wait_states(coef_addr(bank, 1, 1));
    if (!err) begin
      note_write(coef_addr(bank, 1, 1), word, 4'hF);
      host_loaded[bank] = 1'b1;
      reg_read(REG_STATE, value);
      note_state(value, master.done_edge);
      if (wanted == 0 || engine != ENGINE_IDLE || value[STATE_COEF_COMMIT] == bank[0] ||
          ctrl[CTRL_ADAPT_EN])
        tb_error($sformatf("coefficient write to bank %0d accepted (%s), STATE %08x", bank, why,
                           value));
      else cover_hit({"write accepted: ", why});
    end else begin
      if (wanted == 1) tb_error($sformatf("coefficient write to bank %0d refused (%s)", bank, why));
      cover_hit({"write refused: ", why});
    end
  endtask

  task test_adapt_host();
    int        swap_edge;
    bit [31:0] value;
    adapt_setup(ADAPT_SLOTS, 3000000);
    run_until(1000);

    // an engine-written candidate is not host-loaded
    adapt_enable(1'b0, 1'b1);
    wait_engine_left(ENGINE_IDLE, START_TIMEOUT, "adapt_host step");
    host_write_probe(1, "engine running");
    reg_write_refused(REG_CMD, 32'h1 << CMD_SWAP, 4'hF, "engine running");
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_host step");
    read_bank(1);
    host_write_probe(1, "ADAPT_EN set");
    adapt_disable();
    poll_state();
    if (state_word[STATE_HOST_LOADED+:2] != 2'b00)
      tb_error($sformatf("HOST_LOADED %b after an engine write", state_word[STATE_HOST_LOADED+:2]));
    reg_write_refused(REG_CMD, 32'h1 << CMD_SWAP, 4'hF, "engine-written bank");
    host_write_probe(0, "committed bank");

    // one host word makes the candidate bank host-loaded and swappable
    reg_write(coef_addr(1, 1, 0), bank_seen[1][0]);
    host_loaded[1] = 1'b1;
    poll_state();
    if (state_word[STATE_HOST_LOADED+1] != 1'b1)
      tb_error("HOST_LOADED[1] clear after a host write");
    host_swap(swap_edge);
    host_swap_edge = swap_edge;
    poll_for(SWITCH_BEFORE + SWITCH_AFTER + 64);
    if (state_word[STATE_COEF_COMMIT] != 1'b1) tb_error("host swap did not commit bank 1");
    read_bank(1);

    // the engine's next write clears the flag of the bank it writes
    reg_write(coef_addr(0, 1, 0), COEF_IDENTITY);
    host_loaded[0] = 1'b1;
    adapt_enable(1'b0, 1'b1);
    wait_engine_left(ENGINE_IDLE, START_TIMEOUT, "adapt_host second step");
    host_write_probe(0, "ADAPT_EN set");
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_host second step");
    step_checkpoint("step");
    adapt_disable();
    poll_state();
    if (state_word[STATE_HOST_LOADED] != 1'b0)
      tb_error("HOST_LOADED[0] still set after the engine wrote bank 0");
    reg_write_refused(REG_CMD, 32'h1 << CMD_SWAP, 4'hF, "engine-written bank");

    // a full iteration, ADAPT_EN cleared in the Gram build while writes are tried
    adapt_enable(1'b1);
    wait_trial(1'b1, 2 * ITERATION_TIMEOUT, "adapt_host trial");
    host_write_probe(1 - int'(state_word[STATE_COEF_COMMIT]), "trial bank");
    host_write_probe(int'(state_word[STATE_COEF_COMMIT]), "committed bank");
    wait_engine(ENGINE_GRAM, 2 * ITERATION_TIMEOUT, "adapt_host Gram build");
    adapt_disable();
    for (int attempt = 0; attempt < 8; attempt++)
      host_write_probe(1 - int'(state_word[STATE_COEF_COMMIT]), "engine not yet idle", 2);
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_host stop");
    host_write_probe(1 - int'(state_word[STATE_COEF_COMMIT]), "idle bank", 1);
    read_bank(0);
    read_bank(1);
    reg_read(REG_STATE, value);
    note_state(value, master.done_edge);
    cover_hit("host write and swap against bank states");
  endtask

  // ==========================================================================
  // adapt_uflow: input underflow inside the evaluation capture
  // ==========================================================================
  task test_adapt_uflow();
    int        frame_length;
    int        rollbacks;
    int        rejects;
    bit [31:0] stat;
    adapt_setup(ADAPT_SLOTS, 3000000);
    frame_length = 1 << frame_log2;
    run_until(1000);
    adapt_enable(1'b1);
    wait_trial(1'b1, 2 * ITERATION_TIMEOUT, "adapt_uflow trial");
    read_count(CNT_ROLLBACK, rollbacks);
    read_count(CNT_REJ_UFLOW, rejects);

    // a short pause in every frame whose evaluation capture is seen running
    while (state_word[STATE_TRIAL] && error_count == 0) begin
      run_until(((edge_now() / frame_length) + 1) * frame_length + DISTURB_AT);
      poll_state();
      if (engine == ENGINE_EVALUATE) begin
        source.paused = 1'b1;
        run_slots(DISTURB_SLOTS);
        source.paused = 1'b0;
        cover_hit("underflow in an evaluation capture");
      end
    end
    wait_engine_left(ENGINE_JUDGE, ITERATION_TIMEOUT, "adapt_uflow judgement");
    poll_for(STATE_POLL * 8);
    expect_count(CNT_REJ_UFLOW, rejects + 1, "REJ_UFLOW");
    expect_count(CNT_ROLLBACK, rollbacks + 1, "ROLLBACK after a rejected evaluation");
    reg_read(REG_ADP_STAT, stat);
    if (stat[STAT_REASON+:4] != REASON_UFLOW || stat[STAT_TRIAL_REASON+:4] != REASON_UFLOW)
      tb_error($sformatf("ADP_STAT %08x after an underflow in the evaluation", stat));
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_uflow stop");
  endtask

  // ==========================================================================
  // adapt_freeze: carrier commit in the middle of a capture
  // ==========================================================================
  function int capture_entries();
    return engine_entries[ENGINE_CAPTURE] + engine_entries[ENGINE_REFERENCE] +
           engine_entries[ENGINE_EVALUATE];
  endfunction

  // The abandon latency is not specified, so only a new capture counts
  task test_adapt_freeze();
    int        frame_length;
    int        command_edge;
    int        apply_frame = -1;
    int        resume_edge;
    int        iter_before;
    int        iter_after;
    int        entries;
    int        deadline;
    bit [31:0] sched;
    int        freeze_frames;
    adapt_setup(ADAPT_SLOTS, 3000000);
    frame_length = 1 << frame_log2;
    reg_read(REG_ADP_SCHED, sched);
    freeze_frames = int'(sched[15:8]);
    run_until(1000);
    configure_cfr(frame_log2, FREEZE_CFR_THRESH, 4, 1'b1);
    for (int c = 0; c < num_carriers && c < modulator.carriers.size(); c++)
      write_carrier(c, modulator.carriers[c], 1'b1);
    adapt_enable(1'b1);
    wait_engine(ENGINE_CAPTURE, 2 * ITERATION_TIMEOUT, "adapt_freeze capture");
    read_count(CNT_ITER, iter_before);

    mode_change_edge = edge_now();
    reg_write(REG_CMD, 32'h1 << CMD_COMMIT);
    command_edge = master.done_edge;
    entries = capture_entries();
    commit_pending = 1'b1;
    cover_hit("carrier commit during a capture");

    // COMMIT_PEND clears at edge F-1 of the applying frame start F
    while (apply_frame < 0 && error_count == 0) begin
      run_slots(STATE_POLL);
      poll_state();
      if (!state_word[STATE_COMMIT_PEND])
        apply_frame = ((master.done_edge + 1) / frame_length) * frame_length;
      if (edge_now() - command_edge > COMMIT_READY_SLOTS + 2 * frame_length)
        end_test("carrier commit not applied");
    end
    commit_pending = 1'b0;
    pulse_bank = 1 - pulse_bank;
    pulse_valid = 1'b1;
    figure("freeze", $sformatf("commit at edge %0d applied at frame start %0d", command_edge,
                               apply_frame));

    deadline = edge_now() + (freeze_frames + 4) * frame_length + ITERATION_TIMEOUT / 4;
    while (capture_entries() == entries && edge_now() < deadline) begin
      run_slots(STATE_POLL);
      poll_state();
    end
    if (capture_entries() == entries) end_test("adaptation did not resume after the freeze");
    resume_edge = engine_entry_edge;
    figure("resume", $sformatf("state %0d at edge %0d, %0d frames after the swap", engine,
                               resume_edge, (resume_edge - apply_frame) / frame_length));
    if (resume_edge < apply_frame + freeze_frames * frame_length)
      tb_error($sformatf("capture at edge %0d before FREEZE_FRAMES %0d after frame start %0d",
                         resume_edge, freeze_frames, apply_frame));
    if (engine != ENGINE_CAPTURE)
      tb_error($sformatf("adaptation resumed in state %0d, not with a Gram capture", engine));
    read_count(CNT_ITER, iter_after);
    if (iter_after != iter_before) tb_error("the abandoned iteration was counted in ITER");
    wait_outcomes(1, 2 * ITERATION_TIMEOUT, "adapt_freeze iteration after the freeze");
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_freeze stop");
  endtask

  // ==========================================================================
  // adapt_gap: adc_valid gap during a reference capture
  // ==========================================================================
  // CFR runs with FSC_CFG and FSC_THR at their reset values, FSC_EN set, so
  // that the controller keeps moving weights or the threshold between holds
  task test_adapt_gap();
    int        frame_length;
    int        rejects;
    int        first;
    int        count;
    int        deadline;
    int        changes_released;
    bit [31:0] stat;
    adapt_setup(ADAPT_SLOTS, 3000000);
    frame_length = 1 << frame_log2;
    run_until(1000);
    cfr_cfg = {12'h0, 4'(GAP_CFR_WINDOW), 16'(GAP_CFR_THRESH)};
    reg_write(REG_CFR_CFG, cfr_cfg);
    write_ctrl_bit(CTRL_CFR_EN, 1'b1);
    for (int c = 0; c < num_carriers && c < modulator.carriers.size(); c++)
      write_carrier(c, modulator.carriers[c], 1'b1);
    reg_write(REG_CMD, 32'h1 << CMD_COMMIT);
    monitor.exact_close(master.done_edge - PULSE_REACH);
    commit_pending = 1'b1;
    poll_state();
    while (state_word[STATE_COMMIT_PEND] && error_count == 0) poll_for(STATE_POLL * 8);
    commit_pending = 1'b0;
    pulse_bank = 1 - pulse_bank;
    pulse_valid = 1'b1;
    watch_cfr = 1'b1;

    adapt_enable(1'b1);
    wait_engine(ENGINE_REFERENCE, 2 * ITERATION_TIMEOUT, "adapt_gap reference capture");
    read_count(CNT_REJ_GAP, rejects);

    // A gap DISTURB_RAW edges into the raw window of the current frame's
    // capture, placed only while the reference capture is seen running
    count = rejects;
    deadline = edge_now() + ITERATION_TIMEOUT;
    while (count == rejects && engine == ENGINE_REFERENCE && edge_now() < deadline) begin
      first = (edge_now() / frame_length) * frame_length + CAP_FRAME_LEAD + CAP_ACT_TO_DAC -
              CAP_RAW_LEAD + plant_delay + DISTURB_RAW;
      if (first < edge_now() + 2 * STATE_POLL) first += frame_length;
      run_until(first - 2 * STATE_POLL);
      poll_state();
      if (engine == ENGINE_REFERENCE) begin
        plant.receiver.gap_from = first;
        plant.receiver.gap_to = first + DISTURB_SLOTS;
      end
      run_until(first + cap_depth);
      poll_state();
      read_count(CNT_REJ_GAP, count);
    end
    if (count != rejects + 1)
      tb_error($sformatf("REJ_GAP %0d after a gap in a reference capture, expected %0d", count,
                         rejects + 1));
    reg_read(REG_ADP_STAT, stat);
    if (stat[STAT_REASON+:4] != REASON_GAP)
      tb_error($sformatf("ADP_STAT reason %0d after an adc_valid gap", stat[STAT_REASON+:4]));
    if (state_word[STATE_TRIAL]) tb_error("trial swapped in after a rejected reference capture");
    cover_hit("adc_valid gap in a reference capture");

    changes_released = cfr_changes;
    wait_engine(ENGINE_REFERENCE, 2 * ITERATION_TIMEOUT, "adapt_gap retry");
    changes_released = cfr_changes - changes_released;
    wait_outcomes(1, 2 * ITERATION_TIMEOUT, "adapt_gap judgement after the retry");
    if (engine_entries[ENGINE_EVALUATE] == 0) tb_error("no evaluation capture after the retry");
    figure("cfr_changes", $sformatf("%0d in all, %0d between the rejection and the retry",
                                    cfr_changes, changes_released));
    if (changes_released > 0) cover_hit("CFR changed while the hold was released");
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_gap stop");
  endtask

  // ==========================================================================
  // adapt_build: one checked step and one iteration on a non-default build
  // ==========================================================================
  task test_adapt_build();
    plant_delay = 100;
    adapt_setup(ADAPT_SLOTS, 3000000, 0.0, 117.7);
    reg_check(REG_BUILD, build_value(num_carriers, dpd_order, dpd_memory, cap_depth), '1, "BUILD");
    run_until(1000);
    adapt_enable(1'b0, 1'b1);
    wait_engine_left(ENGINE_IDLE, START_TIMEOUT, "adapt_build step");
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_build step");
    step_checkpoint("step");
    adapt_disable();
    poll_state();
    adapt_enable(1'b0);
    wait_outcomes(1, 2 * ITERATION_TIMEOUT, "adapt_build iteration");
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_build stop");
    adapt_disable();
    cover_hit("adaptation on a non-default build");
  endtask

  // ==========================================================================
  // adapt_reject: CORR and GAIN rejections of the Gram capture
  // ==========================================================================
  bit [31:0] kept_ginv;
  bit [31:0] kept_delay;
  int        kept_reads;

  // ADP_GINV and ADP_DELAY hold the results of the last accepted capture
  task read_kept(string what);
    bit [31:0] ginv;
    bit [31:0] delay;
    reg_read(REG_ADP_GINV, ginv);
    reg_read(REG_ADP_DELAY, delay);
    expect_powers(what);
    kept_reads++;
    if (ginv != kept_ginv || delay != kept_delay)
      tb_error($sformatf({"edge %0d: ADP_GINV %08x and ADP_DELAY %08x in the %s phase, ",
                          "%08x and %08x after the accepted capture"}, master.done_edge, ginv,
                         delay, what, kept_ginv, kept_delay));
  endtask

  // Captures are retried every permitted frame start, so a phase runs until
  // its counter moves and the counts are then compared by reason only. The
  // results are read at every poll and once more with the engine idle, and
  // the N record hands those reads to the model.
  task reject_phase(int reason, int counter, string what);
    int        start_count[REASON_GAIN+1];
    int        end_count[REASON_GAIN+1];
    int        deadline;
    int        gram_builds = engine_entries[ENGINE_GRAM];
    bit [31:0] stat;
    for (int index = REASON_CLIP; index <= REASON_GAIN; index++)
      read_count(CNT_REJ_CLIP + index - REASON_CLIP, start_count[index]);
    reg_write(REG_STATUS, 32'h1 << ST_CAP_REJECT);
    adapt_enable(1'b1);
    deadline = edge_now() + ITERATION_TIMEOUT;
    end_count = start_count;
    while (end_count[reason] == start_count[reason] && edge_now() < deadline &&
           error_count == 0) begin
      poll_for(STATE_POLL * 4);
      read_count(counter, end_count[reason]);
      read_kept(what);
    end
    if (end_count[reason] == start_count[reason])
      tb_error($sformatf("%s capture not rejected", what));
    reg_read(REG_ADP_STAT, stat);
    if (stat[STAT_REASON+:4] != reason)
      tb_error($sformatf("ADP_STAT reason %0d after a %s rejection, expected %0d",
                         stat[STAT_REASON+:4], what, reason));
    expect_status(ST_CAP_REJECT, 1'b1, "CAP_REJECT");
    if (state_word[STATE_TRIAL]) tb_error($sformatf("trial swapped in after a %s rejection", what));

    // a capture running at the clear is finished and may still be counted
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, {what, " stop"});
    for (int index = REASON_CLIP; index <= REASON_GAIN; index++)
      read_count(CNT_REJ_CLIP + index - REASON_CLIP, end_count[index]);
    for (int index = REASON_CLIP; index <= REASON_GAIN; index++)
      if (index != reason && end_count[index] != start_count[index])
        tb_error($sformatf("reject counter of reason %0d moved from %0d to %0d in the %s phase",
                           index, start_count[index], end_count[index], what));
    reg_read(REG_ADP_STAT, stat);
    if (stat[STAT_REASON+:4] != reason)
      tb_error($sformatf("ADP_STAT reason %0d after the %s phase", stat[STAT_REASON+:4], what));
    if (engine_entries[ENGINE_GRAM] != gram_builds)
      tb_error($sformatf("Gram build seen in the %s phase, so a capture was accepted", what));

    read_kept(what);
    run_slots(2);
    trace_record($sformatf("N %0d reject", edge_now()));
    figure($sformatf("rejections_%0d", reason),
           $sformatf("%0d %s rejections", end_count[reason] - start_count[reason], what));
    cover_hit({"capture rejected: ", what});
  endtask

  task test_adapt_reject();
    int        iter;
    bit [31:0] qual;
    bit [31:0] qual_reset;
    plant_delay = KEPT_PLANT_DELAY;
    adapt_setup(ADAPT_SLOTS, 3000000);
    run_until(1000);

    // accepted capture, then a step checked like adapt_step
    adapt_enable(1'b0, 1'b1);
    wait_engine_left(ENGINE_IDLE, START_TIMEOUT, "adapt_reject step");
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_reject step");
    step_checkpoint("step");
    adapt_disable();
    poll_state();
    reg_read(REG_ADP_GINV, kept_ginv);
    reg_read(REG_ADP_DELAY, kept_delay);
    read_count(CNT_ITER, iter);
    if (iter != 1) tb_error($sformatf("ITER %0d after one step", iter));

    plant.receiver.phase_deg += REJECT_PHASE_TURN;
    plant_delay = REJECT_PLANT_DELAY;
    reg_write(REG_CAP_CFG, 32'(plant_delay));
    tb_note($sformatf({"PLANT_DELAY %0d puts the correlation peak near lag %0.1f, receiver ",
                       "phase now %0.1f degrees"}, plant_delay,
                      1.0 + plant.receiver.latency - real'(plant_delay) + 32.0,
                      plant.receiver.phase_deg));

    // correlation peak beyond lag 63
    reject_phase(REASON_CORR, CNT_REJ_CORR, "CORR");

    // nominal delay, GAIN_MIN above the receiver gain
    plant_delay = PLANT_DELAY_RESET;
    reg_write(REG_CAP_CFG, 32'(plant_delay));
    reg_read(REG_CAP_QUAL, qual);
    qual_reset = qual;
    qual[23:16] = 8'(REJECT_GAIN_MIN);
    reg_write(REG_CAP_QUAL, qual);
    reject_phase(REASON_GAIN, CNT_REJ_GAIN, "GAIN");

    expect_count(CNT_ITER, 1, "ITER with every capture after the step rejected");
    figure("kept", $sformatf("ADP_GINV %08x and ADP_DELAY %08x over %0d reads", kept_ginv,
                             kept_delay, kept_reads));

    reg_write(REG_CAP_QUAL, qual_reset);
    reject_trial();
  endtask

  // ==========================================================================
  // adapt_reject: rejected reference and evaluation captures
  // ==========================================================================
  int reject_base[REASON_GAIN+1];

  // Results of an accepted capture that the engine goes on from, so that its
  // memories cannot be read. They are checked against the plant it saw, and
  // the held record hands them to the model as the values to keep. A Gram
  // capture leaves the power registers as they were, and an accepted
  // reference capture writes ADP_EREF and ADP_PREF.
  task read_held(string what);
    bit [31:0] words[4];
    bit        reference = what == "reference";
    reg_read(REG_ADP_GINV, kept_ginv);
    reg_read(REG_ADP_DELAY, kept_delay);
    if (reference) begin
      read_powers(words);
      kept_power[0] = words[0];
      kept_power[2] = words[2];
      expect_powers(what, 1);
    end else expect_powers(what);
    figure({"held ", what}, $sformatf("ADP_GINV %08x ADP_DELAY %08x E_r %08x P_r %08x",
                                      kept_ginv, kept_delay, kept_power[0], kept_power[2]));
    check_results(kept_ginv, kept_delay, capture_offset);
    run_slots(2);
    trace_record($sformatf("N %0d held %s", edge_now(), reference ? "reference" : "gram"));
  endtask

  task mark_rejects();
    for (int index = REASON_CLIP; index <= REASON_GAIN; index++)
      read_count(CNT_REJ_CLIP + index - REASON_CLIP, reject_base[index]);
  endtask

  // Captures rejected since mark_rejects, by GAIN only
  task gain_rejects(string what, output int added);
    int count;
    added = 0;
    for (int index = REASON_CLIP; index <= REASON_GAIN; index++) begin
      read_count(CNT_REJ_CLIP + index - REASON_CLIP, count);
      if (index == REASON_GAIN) added = count - reject_base[index];
      else if (count != reject_base[index])
        tb_error($sformatf("reject counter of reason %0d moved from %0d to %0d in the %s phase",
                           index, reject_base[index], count, what));
    end
  endtask

  // A rejection may reach its counter before or after the registers would
  // change, so the reads go on past the counter's latency.
  task wait_rejection(string what);
    int count = reject_base[REASON_GAIN];
    int deadline = edge_now() + ITERATION_TIMEOUT;
    while (count == reject_base[REASON_GAIN] && engine != ENGINE_IDLE &&
           edge_now() < deadline && error_count == 0) begin
      poll_for(STATE_POLL * 4);
      read_count(CNT_REJ_GAIN, count);
      read_kept(what);
    end
    if (count == reject_base[REASON_GAIN])
      tb_error($sformatf("%s capture not rejected", what));
    for (int index = 0; index < REJECT_READS_AFTER; index++) begin
      poll_for(STATE_POLL * 16);
      read_kept(what);
    end
  endtask

  // The receiver gain drops below GAIN_MIN for the captures to be rejected,
  // so that they are aligned in full before the rejection. Each capture also
  // sees the receiver phase turned by REJECT_PHASE_TURN and its latency moved
  // by REJECT_LATENCY against the capture kept.
  task reject_trial();
    int        rollbacks;
    int        accepts;
    int        restores;
    int        captures;
    int        builds;
    int        added;
    int        deadline;
    int        iter;
    int        committed;
    bit [31:0] stat_before;
    bit [31:0] stat;
    bit [31:0] sched;
    real       gain = plant.receiver.gain;

    reg_read(REG_ADP_SCHED, sched);
    sched[7:0] = 8'(REJECT_INTERVAL);
    reg_write(REG_ADP_SCHED, sched);
    reg_read(REG_ADP_STAT, stat_before);
    read_count(CNT_ROLLBACK, rollbacks);
    read_count(CNT_ACCEPT, accepts);
    read_count(CNT_RESTORE, restores);
    read_count(CNT_ITER, iter);
    adapt_enable(1'b0);

    // Gram capture accepted once its build is seen
    wait_engine(ENGINE_GRAM, 2 * ITERATION_TIMEOUT, "adapt_reject Gram build");
    poll_for(STATE_POLL * 8);
    read_held("Gram");
    captures = engine_entries[ENGINE_CAPTURE];
    builds = engine_entries[ENGINE_GRAM];
    mark_rejects();
    reg_write(REG_STATUS, (32'h1 << ST_CAP_REJECT) | (32'h1 << ST_REJ_LIMIT) |
                          (32'h1 << ST_ITER_DONE));
    plant.receiver.gain = gain * REJECT_GAIN_SCALE;
    plant.receiver.phase_deg -= REJECT_PHASE_TURN;
    plant.receiver.set_latency(plant.receiver.latency + REJECT_LATENCY);

    // reference capture rejected and to be retried
    wait_rejection("reference");
    gain_rejects("reference", added);
    if (added < 1) tb_error("REJ_GAIN did not move for the reference capture");
    reg_read(REG_ADP_STAT, stat);
    if (stat[STAT_REASON+:4] != REASON_GAIN)
      tb_error($sformatf("ADP_STAT reason %0d after a rejected reference capture, expected %0d",
                         stat[STAT_REASON+:4], REASON_GAIN));
    if (stat[STAT_TRIAL_REASON+:4] != stat_before[STAT_TRIAL_REASON+:4] ||
        stat[STAT_HALVINGS+:4] != stat_before[STAT_HALVINGS+:4])
      tb_error($sformatf("ADP_STAT %08x after a rejected reference capture, %08x before",
                         stat, stat_before));
    expect_status(ST_CAP_REJECT, 1'b1, "CAP_REJECT after a rejected reference capture");
    expect_count(CNT_ROLLBACK, rollbacks, "ROLLBACK after a rejected reference capture");
    expect_count(CNT_ACCEPT, accepts, "ACCEPT after a rejected reference capture");
    expect_count(CNT_RESTORE, restores, "RESTORE after a rejected reference capture");
    expect_count(CNT_ITER, iter, "ITER after a rejected reference capture");
    expect_status(ST_ITER_DONE, 1'b0, "ITER_DONE after a rejected reference capture");
    if (state_word[STATE_TRIAL]) tb_error("trial swapped in after a rejected reference capture");
    run_slots(2);
    trace_record($sformatf("N %0d reject", edge_now()));
    figure("rejections_reference", $sformatf("%0d", added));
    cover_hit("results kept through a rejected reference capture");

    // retried as a reference capture, accepted, and the trial swapped in
    plant.receiver.gain = gain;
    wait_trial(1'b1, 2 * ITERATION_TIMEOUT, "adapt_reject retried reference capture");
    if (engine_entries[ENGINE_CAPTURE] != captures || engine_entries[ENGINE_GRAM] != builds)
      tb_error("Gram capture or build after a rejected reference capture");
    read_held("reference");
    mark_rejects();
    reg_write(REG_STATUS, (32'h1 << ST_CAP_REJECT) | (32'h1 << ST_ROLLBACK));
    plant.receiver.gain = gain * REJECT_GAIN_SCALE;
    plant.receiver.phase_deg += REJECT_PHASE_TURN;
    plant.receiver.set_latency(plant.receiver.latency - REJECT_LATENCY);

    // evaluation capture rejected, so the trial is rolled back
    wait_rejection("evaluation");
    deadline = edge_now() + ITERATION_TIMEOUT;
    while (engine != ENGINE_IDLE && edge_now() < deadline && error_count == 0) begin
      poll_for(STATE_POLL * 4);
      read_kept("evaluation");
    end
    plant.receiver.gain = gain;
    if (engine != ENGINE_IDLE) tb_error("engine not idle after the rejected evaluation capture");
    gain_rejects("evaluation", added);
    if (added != 1)
      tb_error($sformatf("REJ_GAIN moved by %0d for one evaluation capture", added));
    reg_read(REG_ADP_STAT, stat);
    if (stat[STAT_REASON+:4] != REASON_GAIN || stat[STAT_TRIAL_REASON+:4] != REASON_GAIN)
      tb_error($sformatf({"ADP_STAT %08x after a rejected evaluation capture, expected both ",
                          "reasons %0d"}, stat, REASON_GAIN));
    if (stat[STAT_HALVINGS+:4] != stat_before[STAT_HALVINGS+:4] + 1)
      tb_error($sformatf("h is %0d after a failed evaluation, %0d before",
                         stat[STAT_HALVINGS+:4], stat_before[STAT_HALVINGS+:4]));
    expect_status(ST_CAP_REJECT, 1'b1, "CAP_REJECT after a rejected evaluation capture");
    expect_status(ST_ROLLBACK, 1'b1, "ROLLBACK after a rejected evaluation capture");
    expect_count(CNT_ROLLBACK, rollbacks + 1, "ROLLBACK after a rejected evaluation capture");
    expect_count(CNT_ACCEPT, accepts, "ACCEPT after a rejected evaluation capture");
    expect_count(CNT_RESTORE, restores, "RESTORE after a rejected evaluation capture");
    expect_count(CNT_ITER, iter + 1, "ITER after a rejected evaluation capture");
    expect_status(ST_ITER_DONE, 1'b1, "ITER_DONE after a rejected evaluation capture");
    expect_status(ST_REJ_LIMIT, 1'b0, "REJ_LIMIT after single rejections");
    read_kept("evaluation");
    run_slots(2);
    trace_record($sformatf("N %0d reject", edge_now()));
    cover_hit("results kept through a rejected evaluation capture");
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_reject stop");

    // one more iteration, undisturbed, keeps the trial reason of the failure
    read_outcome();
    committed = int'(state_word[STATE_COEF_COMMIT]);
    adapt_enable(1'b0);
    wait_outcomes(outcomes + 1, 2 * ITERATION_TIMEOUT, "adapt_reject judged trial");
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_reject judged trial");
    read_outcome();
    expect_count(CNT_ITER, iter + 2, "ITER after a judged trial");
    reg_read(REG_ADP_STAT, stat);
    if (stat[STAT_TRIAL_REASON+:4] != REASON_GAIN)
      tb_error($sformatf({"ADP_STAT trial reason %0d after a judged trial, %0d from the ",
                          "failed evaluation before it"}, stat[STAT_TRIAL_REASON+:4],
                         REASON_GAIN));
    if (seen_accept > accepts) begin
      figure("reason_kept", $sformatf("trial accepted, ADP_STAT %08x", stat));
      cover_hit("trial reason kept through an accepted trial");
    end else figure("reason_kept", $sformatf("trial rolled back, ADP_STAT %08x", stat));
    step_checkpoint("eval", committed, stat_before[STAT_HALVINGS+:4] + 1);
    adapt_disable();
    poll_for(STATE_POLL * 4);
  endtask

  // ==========================================================================
  // adapt_power: input power step between the captures of a pair
  // ==========================================================================
  // The stimulus drops by POWER_STEP_DB once the trial is swapped in, which
  // is after the reference capture and before the evaluation capture starts.
  task test_adapt_power();
    int        frame_length;
    int        change_edge;
    int        references;
    int        rollbacks;
    int        accepts;
    int        iter;
    int        deadline;
    real       scale = $pow(10.0, -POWER_STEP_DB / 20.0);
    real       pr;
    real       pt;
    bit [31:0] stat;
    bit [31:0] value;
    adapt_setup(ADAPT_SLOTS, 3000000);
    frame_length = 1 << frame_log2;
    run_until(1000);
    adapt_enable(1'b0);
    wait_trial(1'b1, 2 * ITERATION_TIMEOUT, "adapt_power trial");
    references = engine_entries[ENGINE_REFERENCE];
    read_count(CNT_ROLLBACK, rollbacks);
    read_count(CNT_ACCEPT, accepts);
    read_count(CNT_ITER, iter);
    expect_status(ST_ITER_DONE, 1'b0, "ITER_DONE before the first judgement");

    change_edge = edge_now();
    foreach (source.stream_i[n]) begin
      source.stream_i[n] = shortint'(round_real(real'(source.stream_i[n]) * scale));
      source.stream_q[n] = shortint'(round_real(real'(source.stream_q[n]) * scale));
    end
    tb_note($sformatf("stimulus down by %0.1f dB from edge %0d, %0d slots before a frame start",
                      POWER_STEP_DB, change_edge,
                      frame_length - change_edge % frame_length));
    if (frame_length - change_edge % frame_length < POWER_STEP_LEAD)
      tb_error($sformatf("trial swapped in at edge %0d, too close to the next frame start",
                         change_edge));

    // judged as a power change: trial ended, nothing counted, pair repeated
    deadline = edge_now() + ITERATION_TIMEOUT;
    while (engine_entries[ENGINE_REFERENCE] == references && engine != ENGINE_IDLE &&
           edge_now() < deadline && error_count == 0)
      poll_for(STATE_POLL);
    if (engine_entries[ENGINE_REFERENCE] == references)
      end_test($sformatf("no repeated reference capture after the power step, STATE.ENGINE %0d",
                         engine));
    expect_count(CNT_ROLLBACK, rollbacks, "ROLLBACK after a power change");
    expect_count(CNT_ACCEPT, accepts, "ACCEPT after a power change");
    expect_count(CNT_ITER, iter, "ITER after a power change");
    expect_status(ST_ITER_DONE, 1'b0, "ITER_DONE after a power change");
    reg_read(REG_ADP_STAT, stat);
    if (stat[STAT_HALVINGS+:4] != 0)
      tb_error($sformatf("h is %0d after a repeated pair", stat[STAT_HALVINGS+:4]));
    if (state_word[STATE_TRIAL]) tb_error("trial still active in the repeated reference capture");
    reg_read(REG_ADP_PREF, value);
    pr = from_binary32(value);
    reg_read(REG_ADP_PTRIAL, value);
    pt = from_binary32(value);
    figure("power_step", $sformatf("P_r %g P_t %g, ratio %0.2f dB", pr, pt,
                                   (pr > 0.0 && pt > 0.0) ? 10.0 * $log10(pt / pr) : 0.0));
    if (pr - pt <= pr / real'(POWER_GUARD))
      tb_error($sformatf("P_t %g against P_r %g does not show the power step", pt, pr));
    cover_hit("pair repeated after a power change");

    // the repeated pair is judged on equal powers
    wait_outcomes(1, 2 * ITERATION_TIMEOUT, "adapt_power repeated pair");
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_power stop");
    expect_count(CNT_ITER, iter + 1, "ITER after the repeated pair was judged");
    expect_status(ST_ITER_DONE, 1'b1, "ITER_DONE after the repeated pair was judged");
    if (engine_entries[ENGINE_EVALUATE] < 2)
      tb_error($sformatf("%0d evaluation captures seen, expected 2",
                         engine_entries[ENGINE_EVALUATE]));
    adapt_disable();
  endtask


  // ==========================================================================
  // adapt_halve: forced rollbacks past the cap of h
  // ==========================================================================
  // Coefficients of the candidate bank that a step with this h would not give
  function int candidate_changes(int committed, int halvings);
    int  changes = 0;
    real mu_eff = real'(adp_cfg[15:0]) / real'(MU_ONE) * $pow(2.0, -real'(halvings));
    for (int k = 1; k <= dpd_order; k++) begin
      for (int m = 0; m < dpd_memory; m++) begin
        int        p = (k - 1) * dpd_memory + m;
        int        index = COEF_STRIDE * (k - 1) + m;
        real       scale = $pow(2.0, real'((k == 1) ? 14 : 12));
        bit [31:0] old = bank_seen[committed][index];
        bit [31:0] seen = bank_seen[1-committed][index];
        int        new_re = candidate_part(shortint'(old[15:0]), step_re[p], mu_eff, scale);
        int        new_im = candidate_part(shortint'(old[31:16]), step_im[p], mu_eff, scale);
        if (shortint'(seen[15:0]) != new_re || shortint'(seen[31:16]) != new_im) changes++;
      end
    end
    return changes;
  endfunction

  // As in adapt_rollback, a noise burst on every evaluation capture forces the
  // rollbacks. The last candidate is solved with h at its cap.
  task test_adapt_halve();
    bit [31:0] stat;
    int        committed;
    int        expected;
    adapt_setup(ADAPT_SLOTS, 8000000);
    run_until(1000);
    for (int round = 0; round < HALVE_ROUNDS && error_count == 0; round++) begin
      committed = int'(state_word[STATE_COEF_COMMIT]);
      adapt_enable(1'b0);
      wait_trial(1'b1, 2 * ITERATION_TIMEOUT, "adapt_halve trial");
      plant.receiver.noise_burst = 1'b1;
      wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_halve judgement");
      plant.receiver.noise_burst = 1'b0;
      read_outcome();
      reg_read(REG_ADP_STAT, stat);
      expected = (round + 1 < HALVINGS_MAX) ? round + 1 : HALVINGS_MAX;
      if (seen_rollback != round + 1)
        tb_error($sformatf("ROLLBACK %0d after %0d forced failures", seen_rollback, round + 1));
      if (stat[STAT_HALVINGS+:4] != expected)
        tb_error($sformatf("h is %0d after %0d rollbacks, expected %0d", stat[STAT_HALVINGS+:4],
                           round + 1, expected));
      if (stat[STAT_ITERATIONS+:8] != round + 1)
        tb_error($sformatf("ADP_STAT iterations %0d after %0d rollbacks",
                           stat[STAT_ITERATIONS+:8], round + 1));
      if (round == HALVE_ROUNDS - 1) begin
        step_checkpoint("eval", committed, HALVINGS_MAX);
        figure("uncapped", $sformatf("%0d coefficients would differ with h %0d",
                                     candidate_changes(committed, HALVINGS_MAX + 1),
                                     HALVINGS_MAX + 1));
      end
      adapt_disable();
      poll_for(STATE_POLL * 4);
    end
    if (seen_accept != 0) tb_error($sformatf("ACCEPT %0d with every evaluation disturbed",
                                             seen_accept));
    cover_hit("step halvings at the cap");
  endtask

  // ==========================================================================
  // Fresh-symbol stimulus
  // ==========================================================================
  vl_stream        fresh;
  real             fresh_iteration_acpr[$];

  // The amplifier's 1 dB compression sits at the 1e-4 peak of the DAC signal,
  // taken as the CFR threshold when CFR runs and as the stream's own peak
  // otherwise.
  task fresh_setup(vl_carrier carriers[$], int slots, int cycles, int thresh = 0,
                   int span = RRC_SPAN, int frame_log2 = ADAPT_FRAME_LOG2,
                   real latency = PLANT_LATENCY, real rms = FRESH_RMS);
    real peak;
    real stream_peak;
    foreach (carriers[c]) begin
      modulator.add(carriers[c]);
      trace.param($sformatf("carrier_%0d", c), $sformatf("%0.3f %0.3f", carriers[c].mhz,
                                                          symbol_rate_mhz(carriers[c].pulse_class)));
    end
    carrier_block(modulator.carriers, block_centre, block_width);
    count_restores = 1'b1;
    fresh = new(stimulus_rng, rms, span);
    foreach (carriers[c]) fresh.add(carriers[c]);
    source.attach(fresh, FRESH_BLOCK);
    stream_peak = fresh.first_block_peak(STREAM_PEAK_PROBABILITY);
    peak = (thresh > 0) ? real'(thresh) / 32768.0 : stream_peak;
    plant.set_peak_level(peak);
    plant.receiver.set_latency(latency);
    plant.enabled = 1'b1;
    long_run = 1'b1;

    trace.param_int("slots", slots);
    if (!$test$plusargs("MAX_CYCLES=")) max_cycles = cycles;
    release_reset(6);
    plant.describe();
    tb_note($sformatf("fresh symbols, rms %0.4f, 1e-4 peak %0.4f, block %0.2f MHz wide at %0.2f MHz",
                      rms, stream_peak, block_width, block_centre));

    if (thresh > 0) begin
      configure_cfr(frame_log2, thresh, FRESH_CFR_WINDOW, 1'b1);
      foreach (carriers[c]) if (c < num_carriers) write_carrier(c, carriers[c], 1'b1);
      reg_write(REG_CMD, 32'h1 << CMD_COMMIT);
      monitor.exact_close(master.done_edge - PULSE_REACH);
      commit_pending = 1'b1;
      poll_state();
      while (state_word[STATE_COMMIT_PEND] && error_count == 0) poll_for(STATE_POLL * 8);
      commit_pending = 1'b0;
      pulse_bank = 1 - pulse_bank;
      pulse_valid = 1'b1;
    end else reg_write(REG_FRAME, 32'(frame_log2));
  endtask

  // Runs continuous iterations until the count of judged trials, or the ACPR
  // target once target_stop is set. Each Gram build measures the committed set
  // it starts from, named after the trials judged so far.
  task fresh_iterate(int count, bit target_stop, string what);
    string name;
    while (outcomes < count && error_count == 0) begin
      wait_outcomes(outcomes + 1, ITERATION_TIMEOUT, what);
      wait_window(what);
      name = $sformatf("trials%0d", outcomes);
      if (target_stop && acpr_seen.exists(name) && acpr_seen[name] <= ACPR_TARGET) break;
    end
    measure_on_gram = 1'b0;
    name = $sformatf("trials%0d", outcomes);
    if (!acpr_seen.exists(name)) begin
      real acpr;
      measure(name, acpr);
    end
    measure_on_gram = 1'b1;
  endtask

  // One line per judged trial: outcome, repeated pairs before it, ACPR after it
  function void report_iterations(string what);
    for (int index = 0; index < outcomes; index++) begin
      string name = $sformatf("trials%0d", index + 1);
      figure($sformatf("%s_iteration%0d", what, index + 1), $sformatf(
             "%s, %0d repeated pairs, ACPR %s", outcome_accepted.size() > index ?
             (outcome_accepted[index] ? "accept" : "rollback") : "?",
             repeats_per_outcome.size() > index ? repeats_per_outcome[index] : -1,
             acpr_seen.exists(name) ? $sformatf("%0.2f dBc", acpr_seen[name]) : "not measured"));
    end
  endfunction

  function real best_acpr(int last, output string best);
    real value = 0.0;
    best = "";
    for (int index = 1; index <= last; index++) begin
      string name = $sformatf("trials%0d", index);
      if (acpr_seen.exists(name) && acpr_seen[name] < value) begin
        value = acpr_seen[name];
        best = name;
      end
    end
    return value;
  endfunction

  // The estimate of a band-limited input itself, the floor of any output figure
  function real stream_acpr();
    real sig_re[] = new[fresh.out_i.size()];
    real sig_im[] = new[fresh.out_i.size()];
    foreach (sig_re[n]) begin
      sig_re[n] = real'(fresh.out_i[n]);
      sig_im[n] = real'(fresh.out_q[n]);
    end
    return acpr_db(sig_re, sig_im, block_centre, block_width);
  endfunction

  // Eight-carrier composite of the adaptation targets
  function void composite_carriers(ref vl_carrier carriers[$]);
    real mhz[8] = '{-40.0, -24.0, -15.0, -6.0, 5.0, 14.0, 23.0, 39.5};
    int  classes[8] = '{2, 1, 0, 1, 1, 0, 1, 2};
    for (int c = 0; c < 8; c++) begin
      vl_carrier carrier = new(mhz[c], classes[c], c % 3 != 0, 3277 + 655 * (c % 4));
      carriers.push_back(carrier);
    end
  endfunction

  // ==========================================================================
  // adapt_fresh: eight-carrier composite, fresh symbols, both CFR passes
  // ==========================================================================
  // The full run (+FULL) gives eight iterations for -45 dBc and then holds it
  // across a 0.5 dB drift. The short run checks the same mechanisms over two
  // trials and one more after the drift.
  task test_adapt_fresh();
    vl_carrier carriers[$];
    bit        full = $test$plusargs("FULL");
    int        iterations = full ? TARGET_ITERATIONS : FRESH_SHORT_ITERATIONS;
    int        after_drift = full ? DRIFT_ITERATIONS : 1;
    int        drift_outcomes;
    real       acpr_identity;
    real       acpr_best;
    real       acpr_drift;
    real       acpr_final;
    real       acpr_worst;
    string     best;
    string     worst;
    void'($value$plusargs("TRIALS=%d", iterations));
    composite_carriers(carriers);
    fresh_setup(carriers, full ? 1000000 : 300000, full ? 12000000 : 4000000, FRESH_CFR_THRESH);
    run_until(edge_now() + 4 * (1 << ADAPT_FRAME_LOG2));
    measure("identity", acpr_identity);
    measure_on_gram = 1'b1;
    adapt_enable(1'b1);
    fresh_iterate(iterations, 1'b0, "adapt_fresh");
    acpr_best = best_acpr(full ? TARGET_ITERATIONS : outcomes, best);
    figure("acpr_best", $sformatf("%0.2f dBc in window %s, identity %0.2f dBc, %0d trials, %0d pairs repeated",
                                  acpr_best, best, acpr_identity, outcomes, seen_restore));
    if (seen_accept == 0) tb_error("no trial accepted on the fresh-symbol composite");
    if (full && acpr_best > ACPR_TARGET)
      tb_error($sformatf("ACPR %0.2f dBc at best within %0d trials, target %0.1f dBc", acpr_best,
                         TARGET_ITERATIONS, ACPR_TARGET));
    if (!full && acpr_best > acpr_identity - LOOP_ACPR_GAIN)
      tb_error($sformatf("ACPR %0.2f dBc after %0d trials, %0.2f dBc with the identity set",
                         acpr_best, outcomes, acpr_identity));
    if (best != "")
      trace_record($sformatf("T %s acpr %s", best,
                             full ? $sformatf("<= %0.1f", ACPR_TARGET) : "< identity"));

    plant.amplifier.drift_db = DRIFT_DB;
    tb_note($sformatf("amplifier gain drift of %0.1f dB", DRIFT_DB));
    measure_on_gram = 1'b0;
    measure("drift", acpr_drift);
    measure_on_gram = 1'b1;
    drift_outcomes = outcomes;
    fresh_iterate(outcomes + after_drift, 1'b0, "adapt_fresh drift");

    // every window measured after the drift with the loop running
    acpr_worst = acpr_drift;
    worst = "drift";
    for (int index = drift_outcomes + 1; index <= outcomes; index++) begin
      string name = $sformatf("trials%0d", index);
      if (acpr_seen.exists(name) && acpr_seen[name] > acpr_worst) begin
        acpr_worst = acpr_seen[name];
        worst = name;
      end
    end
    figure("acpr_hold", $sformatf("%0.2f dBc at worst in window %s, from the drift to trial %0d",
                                  acpr_worst, worst, outcomes));
    if (full) begin
      trace_record($sformatf("T drift acpr <= %0.1f", ACPR_TARGET));
      for (int index = drift_outcomes + 1; index <= outcomes; index++)
        if (acpr_seen.exists($sformatf("trials%0d", index)))
          trace_record($sformatf("T trials%0d acpr <= %0.1f", index, ACPR_TARGET));
      if (acpr_worst > ACPR_TARGET)
        tb_error($sformatf("ACPR %0.2f dBc in window %s after the drift, target %0.1f dBc",
                           acpr_worst, worst, ACPR_TARGET));
    end
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_fresh stop");
    measure_on_gram = 1'b0;
    wait_window("adapt_fresh end");
    measure("final", acpr_final);
    report_iterations("adapt_fresh");
    figure("acpr_drift", $sformatf("%0.2f dBc at the drift, %0.2f dBc after %0d more trials",
                                   acpr_drift, acpr_final, after_drift));
    if (full) begin
      trace_record($sformatf("T final acpr <= %0.1f", ACPR_TARGET));
      if (acpr_final > ACPR_TARGET)
        tb_error($sformatf("ACPR %0.2f dBc after the drift, target %0.1f dBc", acpr_final,
                           ACPR_TARGET));
    end else if (acpr_final > acpr_identity - LOOP_ACPR_GAIN)
      tb_error($sformatf("ACPR %0.2f dBc after the drift, %0.2f dBc with the identity set",
                         acpr_final, acpr_identity));
    if (judged_pairs == 0) tb_error("no pair judged on the rule");
    cover_hit("adaptation on fresh symbols");
  endtask

  // ==========================================================================
  // adapt_narrow: one 9.6 Msym/s carrier at 28.8 MHz, fresh symbols
  // ==========================================================================
  task test_adapt_narrow();
    vl_carrier carriers[$];
    vl_carrier carrier = new(NARROW_MHZ, 1, 1'b0, 3277);
    real       acpr_identity;
    real       acpr_best;
    string     best;
    carriers.push_back(carrier);
    fresh_setup(carriers, 300000, 4500000, 0, NARROW_SPAN);
    run_until(edge_now() + 4 * (1 << ADAPT_FRAME_LOG2));
    measure("identity", acpr_identity);
    measure_on_gram = 1'b1;
    adapt_enable(1'b1);
    fresh_iterate(TARGET_ITERATIONS, 1'b1, "adapt_narrow");
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_narrow stop");
    measure_on_gram = 1'b0;
    acpr_best = best_acpr(outcomes, best);
    report_iterations("adapt_narrow");
    figure("stimulus_acpr", $sformatf("%0.2f dBc over the last block of the input stream",
                                      stream_acpr()));
    figure("acpr_best", $sformatf("%0.2f dBc in window %s, identity %0.2f dBc, %0d trials, %0d pairs repeated",
                                  acpr_best, best, acpr_identity, outcomes, seen_restore));
    if (acpr_best > ACPR_TARGET)
      tb_error($sformatf("carrier ACPR %0.2f dBc at best within %0d trials, target %0.1f dBc",
                         acpr_best, outcomes, ACPR_TARGET));
    if (best != "") trace_record($sformatf("T %s acpr <= %0.1f", best, ACPR_TARGET));
    if (judged_pairs == 0) tb_error("no pair judged on the rule");
    cover_hit("adaptation on a narrow off-centre carrier");
  endtask

  // ==========================================================================
  // adapt_restore: mode changes and a power step restore without a judgement
  // ==========================================================================
  task expect_restored(string what, int restores, int rollbacks, int halvings, int committed,
                       bit [31:0] committed_words[COEF_ROWS*COEF_STRIDE]);
    bit [31:0] stat;
    poll_for(STATE_POLL * 8);
    expect_count(CNT_RESTORE, restores + 1, {"RESTORE after ", what});
    expect_count(CNT_ROLLBACK, rollbacks, {"ROLLBACK after ", what});
    reg_read(REG_ADP_STAT, stat);
    if (stat[STAT_HALVINGS+:4] != halvings)
      tb_error($sformatf("h is %0d after %s, was %0d", stat[STAT_HALVINGS+:4], what, halvings));
    if (state_word[STATE_TRIAL]) tb_error({"trial still tagged after ", what});
    if (int'(state_word[STATE_COEF_COMMIT]) != committed)
      tb_error($sformatf("bank %0d committed after %s, was bank %0d",
                         state_word[STATE_COEF_COMMIT], what, committed));
    read_bank(committed);
    if (bank_seen[committed] != committed_words)
      tb_error({"committed set changed by ", what});
    cover_hit({"restore without a judgement: ", what});
  endtask

  task test_adapt_restore();
    int        restores;
    int        rollbacks;
    int        committed;
    bit [31:0] stat;
    bit [31:0] words[COEF_ROWS*COEF_STRIDE];
    bit [31:0] value;
    real       scale = $pow(10.0, -POWER_STEP_DB / 20.0);
    count_restores = 1'b1;
    adapt_setup(ADAPT_SLOTS, 9000000);
    run_until(1000);

    // one judged rollback first, so that h is not zero
    adapt_enable(1'b0);
    wait_trial(1'b1, 2 * ITERATION_TIMEOUT, "adapt_restore first trial");
    plant.receiver.noise_burst = 1'b1;
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_restore first judgement");
    plant.receiver.noise_burst = 1'b0;
    read_outcome();
    adapt_disable();
    poll_for(STATE_POLL * 4);
    reg_read(REG_ADP_STAT, stat);
    if (stat[STAT_HALVINGS+:4] != 1) tb_error($sformatf("h is %0d after a forced rollback",
                                                       stat[STAT_HALVINGS+:4]));
    expect_count(CNT_ROLLBACK, 1, "ROLLBACK after a judged rollback");
    expect_count(CNT_RESTORE, 0, "RESTORE after a judged rollback");

    // every case runs after a failure, so that each restore is reported
    for (int change = 0; change < 4; change++) begin
      string what;
      committed = int'(state_word[STATE_COEF_COMMIT]);
      read_bank(committed);
      words = bank_seen[committed];
      adapt_enable(1'b1);
      wait_trial(1'b1, 2 * ITERATION_TIMEOUT, "adapt_restore trial");
      read_count(CNT_RESTORE, restores);
      read_count(CNT_ROLLBACK, rollbacks);
      mode_change_edge = edge_now();
      case (change)
        0: begin
          what = "DPD bypass in a trial";
          set_bypass(1'b1);
          wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, what);
          expect_restored(what, restores, rollbacks, 1, committed, words);
          set_bypass(1'b0);
          adapt_disable();
        end
        1: begin
          what = "ADAPT_EN cleared in a trial";
          adapt_disable();
          wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, what);
          expect_restored(what, restores, rollbacks, 1, committed, words);
        end
        2: begin
          what = "carrier commit in a trial";
          write_carrier(0, modulator.carriers[0], 1'b1);
          reg_write(REG_CMD, 32'h1 << CMD_COMMIT);
          commit_pending = 1'b1;
          wait_trial(1'b0, ITERATION_TIMEOUT, what);
          expect_restored(what, restores, rollbacks, 1, committed, words);
          while (state_word[STATE_COMMIT_PEND] && error_count == 0) poll_for(STATE_POLL * 8);
          commit_pending = 1'b0;
          pulse_bank = 1 - pulse_bank;
          pulse_valid = 1'b1;
          adapt_disable();
          wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, {what, " stop"});
        end
        default: begin
          what = "power step in a pair";
          mode_change_edge = -1;
          foreach (source.stream_i[n]) begin
            source.stream_i[n] = shortint'(round_real(real'(source.stream_i[n]) * scale));
            source.stream_q[n] = shortint'(round_real(real'(source.stream_q[n]) * scale));
          end
          wait_trial(1'b0, ITERATION_TIMEOUT, what);
          expect_restored(what, restores, rollbacks, 1, committed, words);
          begin
            bit [31:0] eref;
            bit [31:0] etrial;
            reg_read(REG_ADP_EREF, eref);
            reg_read(REG_ADP_ETRIAL, etrial);
            reg_read(REG_ADP_PREF, value);
            reg_read(REG_ADP_PTRIAL, stat);
            check_judgement(JUDGED_REPEAT, eref, etrial, value, stat);
          end
          figure("restore_power", $sformatf("P_r %g P_t %g", from_binary32(value),
                                            from_binary32(stat)));
          adapt_disable();
          wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, {what, " stop"});
        end
      endcase
      poll_for(STATE_POLL * 4);
    end
    figure("restore_counts", $sformatf("RESTORE %0d ROLLBACK %0d", seen_restore, seen_rollback));
  endtask

  // ==========================================================================
  // adapt_collide: host requests judged in the cycle of an engine event
  // ==========================================================================
  // A probe iteration finds each engine event from back-to-back STATE reads.
  // Each case then resets the block, replays the same iteration with the same
  // register writes at the same edges, and lands the first access cycle of a
  // host request on each edge of the window in which the event must lie.
  // Alignment time depends on the captured data, so the source and the plant,
  // noise included, restart in every reset. A replay whose feedback differs
  // from the probe before the request is an error.
  localparam int EVENT_WRITE  = 0;
  localparam int EVENT_SWAP   = 1;
  localparam int EVENT_ACCEPT = 2;
  localparam int EVENT_ROLL   = 3;
  localparam int EVENT_FREEZE = 4;
  localparam int EVENTS       = 5;
  localparam int HOST_SWAP    = 0;
  localparam int HOST_COEF    = 1;
  localparam int HOST_COMMIT  = 2;
  localparam int HOSTS        = 3;
  localparam int RUN_TRIAL    = 0;
  localparam int RUN_ROLL     = 1;
  localparam int RUN_FREEZE   = 2;
  localparam int RUNS         = 3;

  int              collide_enable_edge;
  int              collide_event_edge[EVENTS];
  int              collide_freeze_lead;
  int              collide_call_lead;
  longint unsigned collide_noise_state;
  int              collide_feedback[RUNS][];

  function string event_name(int index);
    case (index)
      EVENT_WRITE:  return "candidate write";
      EVENT_SWAP:   return "trial swap";
      EVENT_ACCEPT: return "accept";
      EVENT_ROLL:   return "rollback";
      default:      return "freeze rollback";
    endcase
  endfunction

  function string host_name(int index);
    case (index)
      HOST_SWAP: return "CMD.SWAP";
      HOST_COEF: return "coefficient write";
      default:   return "CMD.COMMIT";
    endcase
  endfunction

  // Counters and watch state start again from reset
  function void collide_forget();
    engine = ENGINE_IDLE;
    state_word = '0;
    state_edge = -1;
    foreach (engine_entries[state]) engine_entries[state] = 0;
    candidate_due = 1'b0;
    outcome_due = 1'b0;
    gram_due = 1'b0;
    seen_accept = 0;
    seen_rollback = 0;
    seen_restore = 0;
    seen_iter = 0;
    steps_ended = 0;
    steps_unsure = 0;
    seen_fail = 0;
    foreach (seen_reject[reason]) seen_reject[reason] = 0;
    outcomes = 0;
    evaluations_judged = 0;
    repeats_since = 0;
    outcome_read_edge = -1;
    mode_change_edge = -1;
    trial_start_edge = -1;
    trial_edge = -1000000;
  endfunction

  function int probe_run(int event_index);
    case (event_index)
      EVENT_ROLL:   return RUN_ROLL;
      EVENT_FREEZE: return RUN_FREEZE;
      default:      return RUN_TRIAL;
    endcase
  endfunction

  // Reset, the same setup writes, and ADAPT_EN set for one iteration so that
  // the write completes at the same edge in every replay. Both banks are read
  // before each reset, so that the trace check knows every set the engine
  // swapped in. The stimulus restarts while rst_n is low, so that the first
  // sample after reset is sample 0 in every run.
  task collide_start(bit first);
    read_bank(0);
    read_bank(1);
    assert_reset();
    if (first) collide_noise_state = plant.receiver.rng.state;
    source.position = 0;
    plant.restart(collide_noise_state);
    release_reset(4);
    collide_forget();
    master.idle_max = 0;
    master.skip_idle = 1'b1;
    reg_write(REG_FRAME, 32'(ADAPT_FRAME_LOG2));
    if (plant_delay != PLANT_DELAY_RESET) reg_write(REG_CAP_CFG, 32'(plant_delay));
    write_carrier(0, modulator.carriers[0], 1'b1);
    if (first) begin
      bit [31:0] word;
      bit        err;
      int        called;
      run_until(COLLIDE_ENABLE_AT - 40);
      called = edge_now();
      master.skip_idle = 1'b1;
      master.read(REG_ID, word, err);
      collide_call_lead = master.done_edge - called;
    end
    run_until(COLLIDE_ENABLE_AT - 3);
    master.skip_idle = 1'b1;
    adapt_enable(1'b0);
    if (first) collide_enable_edge = master.done_edge;
    else if (master.done_edge != collide_enable_edge)
      tb_error($sformatf("ADAPT_EN set at edge %0d in a replay, %0d in the probe",
                         master.done_edge, collide_enable_edge));
  endtask

  // Feedback of this run as the ADC gave it, edge 0 having no sample
  function void keep_feedback(int run);
    collide_feedback[run] = new[plant.history_edges];
    for (int index = 1; index < plant.history_edges; index++)
      collide_feedback[run][index] = plant.adc_history[index];
  endfunction

  function void compare_feedback(int run, int last_edge, string what);
    for (int index = 1; index <= last_edge; index++) begin
      if (index >= plant.history_edges || index >= collide_feedback[run].size()) begin
        tb_error($sformatf("%s: feedback up to edge %0d not recorded", what, last_edge));
        return;
      end
      if (plant.adc_history[index] != collide_feedback[run][index]) begin
        tb_error($sformatf("%s: feedback at edge %0d differs from the probe (%08x, %08x)", what,
                           index, plant.adc_history[index], collide_feedback[run][index]));
        return;
      end
    end
  endfunction

  // Back-to-back STATE reads until the condition holds; returns the completing
  // edge of the first read that shows it
  task dense_until(int field, int value, int timeout, string what, output int seen_edge);
    bit [31:0] word;
    bit        err;
    int        limit = edge_now() + timeout;
    seen_edge = -1;
    while (edge_now() < limit && error_count == 0) begin
      master.skip_idle = 1'b1;
      master.read(REG_STATE, word, err);
      note_state(word, master.done_edge);
      if ((field == STATE_ENGINE && int'(word[STATE_ENGINE+:4]) == value) ||
          (field == STATE_TRIAL && int'(word[STATE_TRIAL]) == value)) begin
        seen_edge = master.done_edge;
        return;
      end
    end
    end_test($sformatf("%s not seen by edge %0d", what, limit));
  endtask

  // A read completing at c samples the state of an edge from c-3 to c-1, and
  // the reads come every three edges, so the event lies in c-5 .. c-1
  task collide_probe();
    int seen;
    collide_start(1'b1);
    dense_until(STATE_ENGINE, ENGINE_WRITE, 2 * ITERATION_TIMEOUT, "candidate write", seen);
    collide_event_edge[EVENT_WRITE] = seen;
    dense_until(STATE_TRIAL, 1, ITERATION_TIMEOUT, "trial swap", seen);
    collide_event_edge[EVENT_SWAP] = seen;
    dense_until(STATE_TRIAL, 0, ITERATION_TIMEOUT, "accept", seen);
    collide_event_edge[EVENT_ACCEPT] = seen;
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "probe end");
    read_outcome();
    if (seen_accept != 1) tb_error("probe trial not accepted, so the accept case cannot be placed");
    keep_feedback(RUN_TRIAL);

    // the forced rollback and the freeze rollback share the swap edge
    collide_start(1'b0);
    run_until(collide_event_edge[EVENT_SWAP] + 8);
    plant.receiver.noise_burst = 1'b1;
    dense_until(STATE_TRIAL, 0, ITERATION_TIMEOUT, "rollback", seen);
    plant.receiver.noise_burst = 1'b0;
    collide_event_edge[EVENT_ROLL] = seen;
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "probe rollback end");
    read_outcome();
    if (seen_rollback != 1) tb_error("noise burst did not roll the probe trial back");
    keep_feedback(RUN_ROLL);
    compare_feedback(RUN_TRIAL, collide_event_edge[EVENT_SWAP] + 6, "rollback probe");

    collide_start(1'b0);
    run_until(collide_event_edge[EVENT_SWAP] + COLLIDE_FREEZE_AFTER - 3);
    master.skip_idle = 1'b1;
    adapt_disable();
    collide_freeze_lead = master.done_edge;
    dense_until(STATE_TRIAL, 0, ITERATION_TIMEOUT, "freeze rollback", seen);
    collide_event_edge[EVENT_FREEZE] = seen;
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "probe freeze end");
    keep_feedback(RUN_FREEZE);
    compare_feedback(RUN_TRIAL, collide_freeze_lead - 2, "freeze probe");
    foreach (collide_event_edge[index])
      figure($sformatf("collide_event%0d", index), $sformatf("%s seen in STATE at edge %0d",
             event_name(index), collide_event_edge[index]));
  endtask

  // A transfer started with no idle cycle completes collide_call_lead edges
  // after the call, and its first access cycle ends one edge earlier
  task host_request(int host, int first_access, output bit err);
    bit [11:0] addr;
    bit [31:0] data;
    run_until(first_access + 1 - collide_call_lead);
    case (host)
      HOST_SWAP: begin
        addr = REG_CMD;
        data = 32'h1 << CMD_SWAP;
      end
      HOST_COEF: begin
        addr = coef_addr(1 - int'(state_word[STATE_COEF_COMMIT]), 1, 1);
        data = 32'h0000_0123;
      end
      default: begin
        addr = REG_CMD;
        data = 32'h1 << CMD_COMMIT;
      end
    endcase
    master.skip_idle = 1'b1;
    master.write(addr, data, 4'hF, err);
    if (master.done_edge - 1 != first_access)
      tb_error($sformatf("%s first access cycle ended at edge %0d, wanted %0d", host_name(host),
                         master.done_edge - 1, first_access));
    if (!err) note_write(addr, data, 4'hF);
  endtask

  // Outcome of one replay: counter steps, h, and whether the committed set moved
  task collide_case(int event_index, int host, int first_access, output int outcome);
    bit        err;
    bit [31:0] stat;
    bit [31:0] words[COEF_ROWS*COEF_STRIDE];
    int        committed;
    int        restore;
    int        halvings;
    bit        moved;
    collide_start(1'b0);
    committed = int'(state_word[STATE_COEF_COMMIT]);
    read_bank(committed);
    words = bank_seen[committed];
    if (event_index == EVENT_ROLL) begin
      run_until(collide_event_edge[EVENT_SWAP] + 8);
      plant.receiver.noise_burst = 1'b1;
    end
    // the trial set is read while in use, as a host write may follow it
    if (event_index == EVENT_FREEZE) begin
      run_until(collide_event_edge[EVENT_SWAP] + COLLIDE_FREEZE_AFTER / 2);
      read_bank(1);
      run_until(collide_event_edge[EVENT_SWAP] + COLLIDE_FREEZE_AFTER - 3);
      master.skip_idle = 1'b1;
      adapt_disable();
      if (master.done_edge != collide_freeze_lead)
        tb_error($sformatf("ADAPT_EN cleared at edge %0d, %0d in the probe", master.done_edge,
                           collide_freeze_lead));
    end
    if (host == HOST_COMMIT) mode_change_edge = first_access;
    host_request(host, first_access, err);
    plant.receiver.noise_burst = 1'b0;
    compare_feedback(probe_run(event_index), first_access - 2,
                     $sformatf("%s at edge %0d", host_name(host), first_access));
    if (host == HOST_COMMIT) commit_pending = !err;

    // an outcome right after the request may pass between two polls
    wait_engine(ENGINE_IDLE, 2 * ITERATION_TIMEOUT, "collide case end");
    if (ctrl[CTRL_ADAPT_EN]) adapt_disable();
    poll_for(STATE_POLL * 8);
    read_outcome();
    read_count(CNT_RESTORE, restore);
    reg_read(REG_ADP_STAT, stat);
    halvings = int'(stat[STAT_HALVINGS+:4]);
    moved = int'(state_word[STATE_COEF_COMMIT]) != committed;
    read_bank(int'(state_word[STATE_COEF_COMMIT]));
    if (bank_seen[int'(state_word[STATE_COEF_COMMIT])] != words) moved = 1'b1;
    while (state_word[STATE_COMMIT_PEND] && error_count == 0) poll_for(STATE_POLL * 8);
    commit_pending = 1'b0;

    // outcome code: err, accept, rollback, restore, moved, h
    outcome = (int'(err) << 20) | (seen_accept << 16) | (seen_rollback << 12) | (restore << 8) |
              (int'(moved) << 4) | halvings;
    figure($sformatf("collide %s at %s", host_name(host), event_name(event_index)),
           $sformatf("first access ends at edge %0d (STATE edge %0d): pslverr %0d ACCEPT %0d ROLLBACK %0d RESTORE %0d h %0d committed set %s",
                     first_access, collide_event_edge[event_index], err, seen_accept,
                     seen_rollback, restore, halvings, moved ? "moved" : "kept"));
  endtask

  // Outcomes the rule allows before and after the event, as the codes of
  // collide_case. The event wins only when it is strictly earlier.
  function void collide_rule(int event_index, int host, output int prior, output int later);
    int refused = 1 << 20;
    int accepted_set = (1 << 16) | (1 << 4);
    int rolled = (1 << 12) | 1;
    int restored = 1 << 8;
    if (host != HOST_COMMIT) begin
      case (event_index)
        EVENT_ACCEPT: prior = refused | accepted_set;
        EVENT_ROLL:   prior = refused | rolled;
        EVENT_FREEZE: prior = refused | restored;
        default:      prior = refused | accepted_set;
      endcase
      later = prior;

      // the engine may report idle once the freeze rollback is done, and a
      // write to the bank that held the trial is then allowed
      if (event_index == EVENT_FREEZE && host == HOST_COEF) later = restored;
      return;
    end
    case (event_index)
      EVENT_WRITE: begin
        prior = 0;
        later = 0;
      end
      EVENT_SWAP: begin
        prior = 0;
        later = restored;
      end
      EVENT_ACCEPT: begin
        prior = restored;
        later = accepted_set;
      end
      EVENT_ROLL: begin
        prior = restored;
        later = rolled;
      end
      default: begin
        prior = restored;
        later = restored;
      end
    endcase
  endfunction

  task test_adapt_collide();
    int first_offset = $test$plusargs("WIDE") ? -7 : -6;
    int last_offset = $test$plusargs("WIDE") ? 1 : 0;
    // replays are not polled through the evaluation capture
    count_restores = 1'b1;
    watch_evaluations = 1'b0;
    adapt_setup(ADAPT_SLOTS, 60000000);
    collide_probe();
    for (int event_index = 0; event_index < EVENTS && error_count == 0; event_index++) begin
      for (int host = 0; host < HOSTS && error_count == 0; host++) begin
        int  prior;
        int  later;
        bit  flipped = 1'b0;
        int  flip_at = 1;
        collide_rule(event_index, host, prior, later);
        for (int offset = first_offset; offset <= last_offset && error_count == 0; offset++) begin
          int outcome;

          // the freeze rollback follows the ADAPT_EN write within a transfer,
          // so a request can first be judged two edges after that write
          if (event_index == EVENT_FREEZE &&
              collide_event_edge[event_index] + offset < collide_freeze_lead + 2)
            continue;
          collide_case(event_index, host, collide_event_edge[event_index] + offset, outcome);
          if (outcome == later && (flipped || outcome != prior)) begin
            if (!flipped) flip_at = offset;
            flipped = 1'b1;
          end else if (outcome != prior || flipped)
            tb_error($sformatf({"%s judged at edge %0d, offset %0d from the %s seen in STATE: ",
                                "outcome %06x, the rule gives %06x before the event and %06x ",
                                "after it"}, host_name(host),
                               collide_event_edge[event_index] + offset, offset,
                               event_name(event_index), outcome, prior, later));
        end
        if (prior != later && !flipped)
          tb_note($sformatf("%s against the %s: the event edge was not passed", host_name(host),
                            event_name(event_index)));
        figure($sformatf("collide_rule %s at %s", host_name(host), event_name(event_index)),
               prior == later ? "one outcome on every edge" :
               $sformatf("event outcome from offset %0d", flip_at));
        cover_hit({"collision: ", host_name(host), " with ", event_name(event_index)});
      end
    end
    read_bank(0);
    read_bank(1);
  endtask

  // ==========================================================================
  // adapt_align: the error power of every capture at its fitted delay
  // ==========================================================================
  // A linear amplifier leaves noise and misalignment in E. The trace check
  // rebuilds each reference and evaluation capture from the actuator input
  // and the recorded feedback port, and compares E with the error power where
  // the fit step of the delay is zero. +NARROW sends one carrier instead of
  // four, at a random offset or at +NARROW_MHZ.
  localparam int        ALIGN_FRAME_LOG2 = 10;
  localparam bit [31:0] ALIGN_FSC_CFG    = 32'h0100_0008;   // controller off
  localparam int        ALIGN_OUTCOMES   = 3;
  localparam real       ALIGN_RMS_LSB    = 5000.0;
  localparam real       ALIGN_NOISE_LSB  = 0.6;
  localparam real       ALIGN_PHASE_SPAN = 170.0;           // degrees either side of zero
  localparam int        ALIGN_LATENCY_LOW  = 129;
  localparam int        ALIGN_LATENCY_HIGH = 132;
  localparam real       ALIGN_NARROW_LOW   = 0.01;          // of the sample rate
  localparam real       ALIGN_NARROW_HIGH  = 0.06;
  localparam real       ALIGN_NARROW_RMS_LOW = 2500.0;

  task align_checkpoint();
    bit [31:0] value;
    bit [31:0] ginv;
    bit [31:0] delay;
    int        size = cap_depth + CAP_HISTORY;
    reg_read(REG_ADP_GINV, ginv);
    reg_read(REG_ADP_DELAY, delay);
    read_powers(kept_power);
    read_capture(CAP_MEM_U, size, capture_u);
    read_capture(CAP_MEM_ALIGNED, size, capture_y);
    read_capture(CAP_MEM_RAW, cap_depth + CAP_RAW_EXTRA, capture_raw);
    reg_read(REG_STATE, value);
    note_state(value, master.done_edge);
    run_slots(2);
    trace_record($sformatf("N %0d eval", edge_now()));
    check_capture(ginv, delay);
  endtask

  task test_adapt_align();
    bit        narrow = $test$plusargs("NARROW");
    real       wide_mhz[4] = '{-28.8, -9.6, 9.6, 28.8};
    vl_carrier carriers[$];
    vl_carrier carrier;
    real       rms = ALIGN_RMS_LSB / 32768.0;
    real       latency;
    int        gram_captures;
    int        reference_captures;
    int        evaluation_captures;
    bit        capturing;
    if (narrow) begin
      real offset = ALIGN_NARROW_LOW + (ALIGN_NARROW_HIGH - ALIGN_NARROW_LOW) * test_rng.uniform();
      real mhz;
      if (test_rng.chance(500)) offset = -offset;
      mhz = offset * SAMPLE_MHZ;
      void'($value$plusargs("NARROW_MHZ=%f", mhz));
      carrier = new(mhz, 1, 1'b0, 3277);
      carriers.push_back(carrier);
      rms = (ALIGN_NARROW_RMS_LOW + (ALIGN_RMS_LSB - ALIGN_NARROW_RMS_LOW) * test_rng.uniform())
            / 32768.0;
    end else begin
      foreach (wide_mhz[c]) begin
        carrier = new(wide_mhz[c], 1, c % 2 == 1, 3277);
        carriers.push_back(carrier);
      end
    end
    latency = real'(test_rng.range(ALIGN_LATENCY_LOW, ALIGN_LATENCY_HIGH)) + test_rng.uniform();
    record_feedback = 1'b1;
    fresh_setup(carriers, 300000, 4000000, 0, narrow ? NARROW_SPAN : RRC_SPAN, ALIGN_FRAME_LOG2,
                latency, rms);
    plant.amplifier.make_linear();
    plant.receiver.phase_deg = ALIGN_PHASE_SPAN * (2.0 * test_rng.uniform() - 1.0);
    plant.receiver.noise_lsb = ALIGN_NOISE_LSB;
    tb_note($sformatf({"plant: linear amplifier, latency %0.2f samples, receiver gain %0.3f ",
                       "at %0.1f degrees, noise %0.2f LSB rms"}, plant.receiver.latency,
                      plant.receiver.gain, plant.receiver.phase_deg, plant.receiver.noise_lsb));
    reg_write(REG_FSC_CFG, ALIGN_FSC_CFG);
    run_until(edge_now() + 4 * (1 << ALIGN_FRAME_LOG2));

    mark_captures = 1'b1;
    adapt_enable(1'b1);
    wait_outcomes(ALIGN_OUTCOMES, (ALIGN_OUTCOMES + 1) * ITERATION_TIMEOUT, "adapt_align");
    gram_captures = engine_entries[ENGINE_CAPTURE];
    reference_captures = engine_entries[ENGINE_REFERENCE];
    evaluation_captures = engine_entries[ENGINE_EVALUATE];
    capturing = engine == ENGINE_CAPTURE || engine == ENGINE_ALIGN ||
                engine == ENGINE_REFERENCE || engine == ENGINE_EVALUATE;
    mark_captures = 1'b0;
    capture_due = ENGINE_IDLE;
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_align stop");

    // the last evaluation capture is read through the capture window unless
    // a later capture may have written the memories before the stop
    if (!capturing && gram_captures == engine_entries[ENGINE_CAPTURE] &&
        reference_captures == engine_entries[ENGINE_REFERENCE] &&
        evaluation_captures == engine_entries[ENGINE_EVALUATE])
      align_checkpoint();
    else tb_note("a capture started after the last outcome, so the memories are not read");
    report_iterations("adapt_align");
    figure("captures_marked", $sformatf("%0d reference and evaluation captures, %0d trials",
                                        captures_marked, outcomes));
    if (captures_marked < 2 * outcomes)
      tb_error($sformatf("%0d captures marked for %0d trials", captures_marked, outcomes));
    if (judged_pairs == 0) tb_error("no pair judged on the rule");
  endtask
