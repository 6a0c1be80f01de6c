// ============================================================================
// vl_tb_ctrl_tests.svh : resets in mid-operation and interrupt sources
// ============================================================================

  localparam int        ST_CNT_OVF       = 12;
  localparam bit [31:0] STATUS_BITS      = 32'h0000_3FFF;
  localparam int        IRQ_SETTLE       = 8;
  localparam int        FAST_POLL_LIMIT  = 20000;    // back-to-back STATE reads, at most
  localparam int        STATUS_POLL      = 256;
  localparam int        SILENT_MHZ       = 50;       // no stimulus energy there
  localparam int        TIGHT_BUDGET     = 655;      // 1 % EVM, below the CFR noise at 0.33
  localparam int        CLIP_LIMIT       = 16;       // clips nearly every slot
  localparam int        COMMIT_LEAD_MAX  = 1000;     // slots into the frame for a timed commit
  localparam int        SYNTH_FRAME_LOG2 = 10;
  localparam int        SYNTH_THRESH     = 6000;
  localparam int        SYNTH_LOW_THRESH = 3000;
  localparam int        SYNTH_WINDOW     = 4;
  localparam int        SYNTH_SLOTS      = 60000;
  localparam int        PASS_FRAMES      = 4;
  localparam int        UPDATE_TIMEOUT   = 12;       // frames from a commit to UPDATE_PEND
  localparam int        ACCEPT_TRIES     = 3;

  // ==========================================================================
  // Reset in mid-operation
  // ==========================================================================
  // The engine watch describes the segment that the reset ended
  function void forget_engine();
    state_word = '0;
    engine = ENGINE_IDLE;
    state_edge = -1;
    candidate_due = 1'b0;
    outcome_due = 1'b0;
    gram_due = 1'b0;
    host_swap_edge = -1000000;
    trial_edge = -1000000;
    trial_start_edge = -1;
    mode_change_edge = -1;
    seen_accept = 0;
    seen_rollback = 0;
    seen_iter = 0;
    steps_ended = 0;
    steps_unsure = 0;
    seen_fail = 0;
    foreach (seen_reject[reason]) seen_reject[reason] = 0;
    outcomes = 0;
    last_stat = '0;
  endfunction

  // First access after release, one of a few that leave every reset value
  // in place, so that all of them can be read afterwards
  task release_with_probe(int variant);
    bit        write;
    bit [11:0] addr;
    bit [31:0] data = '0;
    bit [31:0] expected = '0;
    case (variant % 6)
      0: begin
        write = 1'b0;
        addr = REG_ID;
        expected = ID_VALUE;
      end
      1: begin
        write = 1'b0;
        addr = REG_STATE;
      end
      2: begin
        write = 1'b0;
        addr = counter_addr(CNT_RESTORE);
      end
      3: begin
        write = 1'b1;
        addr = REG_CTRL;
        data = 32'h0000_0001;
      end
      4: begin
        write = 1'b1;
        addr = counter_addr(CNT_RESTORE);
      end
      default: begin
        write = 1'b0;
        addr = REG_ADP_STAT;
      end
    endcase
    release_with_first_access(test_rng.range(1, 6), write, addr, data, expected);
  endtask

  task reset_in(string what, int variant);
    assert_reset();
    tb_note({"reset in ", what});
    cover_hit({"reset in ", what});
    release_with_probe(variant);
    forget_engine();
    check_reset_values();
  endtask

  // STATE read back to back, so that short states are not missed
  task fast_poll();
    master.skip_idle = 1'b1;
    poll_state();
  endtask

  // Polls until ENGINE shows the wanted state. The write state lasts about
  // one cycle per coefficient, so the solve is watched back to back.
  task reach_engine(int wanted, string what);
    int limit = edge_now() + 2 * ITERATION_TIMEOUT;
    int fast_reads = 0;
    bit solving = 1'b0;
    poll_state();
    while (engine != wanted && error_count == 0) begin
      if (edge_now() > limit) begin
        end_test($sformatf("%s: STATE.ENGINE %0d not seen by edge %0d, still %0d", what, wanted,
                           limit, engine));
        return;
      end
      if (wanted == ENGINE_WRITE && engine == ENGINE_SOLVE && fast_reads < FAST_POLL_LIMIT) begin
        solving = 1'b1;
        fast_reads++;
        fast_poll();
      end else begin
        run_slots(STATE_POLL);
        poll_state();
      end
      if (solving && engine != ENGINE_SOLVE && engine != ENGINE_WRITE) begin
        tb_error($sformatf("%s: engine went from the solve to state %0d, write state not seen",
                           what, engine));
        return;
      end
    end
  endtask

  // A restart after reset begins with a Gram capture, whatever ran before
  task expect_gram_capture(string what);
    int limit = edge_now() + 2 * ITERATION_TIMEOUT;
    poll_state();
    while (engine <= ENGINE_WAIT && edge_now() < limit && error_count == 0) begin
      run_slots(STATE_POLL);
      poll_state();
    end
    if (engine != ENGINE_CAPTURE || state_word[STATE_TRIAL])
      tb_error($sformatf("adaptation %s began with STATE %08x, expected a Gram capture", what,
                         state_word));
  endtask

  // After a reset the engine stays idle until ADAPT_EN is set again
  task expect_engine_quiet(int cycles, string what);
    int entries = 0;
    foreach (engine_entries[state]) entries += engine_entries[state];
    poll_for(cycles);
    foreach (engine_entries[state]) entries -= engine_entries[state];
    if (entries != 0 || engine != ENGINE_IDLE)
      tb_error($sformatf("engine left idle after the reset in %s with ADAPT_EN clear", what));
  endtask

  // --------------------------------------------------------------------------
  // reset_adapt: reset in every engine phase, then adaptation from scratch
  // --------------------------------------------------------------------------
  function string phase_name(int state);
    case (state)
      ENGINE_CAPTURE:  return "capture";
      ENGINE_ALIGN:    return "alignment";
      ENGINE_GRAM:     return "Gram build";
      ENGINE_SOLVE:    return "solve";
      ENGINE_WRITE:    return "candidate write";
      ENGINE_EVALUATE: return "evaluation pair";
      default:         return $sformatf("state %0d", state);
    endcase
  endfunction

  task test_reset_adapt();
    int        targets[6] = '{ENGINE_CAPTURE, ENGINE_ALIGN, ENGINE_GRAM, ENGINE_SOLVE,
                              ENGINE_WRITE, ENGINE_EVALUATE};
    string     phase;
    string     previous = "after power-up";
    int        value;
    bit [31:0] stat;
    adapt_setup(ADAPT_SLOTS, 6000000);
    run_until(1000);

    foreach (targets[index]) begin
      phase = phase_name(targets[index]);
      adapt_enable(1'b0);
      expect_gram_capture(previous);
      if (targets[index] == ENGINE_EVALUATE)
        wait_trial(1'b1, 2 * ITERATION_TIMEOUT, "reset_adapt trial");
      reach_engine(targets[index], phase);
      if (targets[index] == ENGINE_EVALUATE && !state_word[STATE_TRIAL])
        tb_error("evaluation capture without a trial");
      tb_note($sformatf("STATE %08x at edge %0d before the reset", state_word, state_edge));

      reset_in(phase, index);
      previous = {"after the reset in ", phase};
      reg_write(REG_FRAME, 32'(ADAPT_FRAME_LOG2));
      expect_engine_quiet(1 << frame_log2, phase);
    end

    // one judged iteration from the identity set, as after power-up
    adapt_enable(1'b0);
    expect_gram_capture(previous);
    wait_trial(1'b1, 2 * ITERATION_TIMEOUT, "reset_adapt last trial");
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "reset_adapt last judgement");
    read_outcome();
    reg_read(REG_ADP_STAT, stat);
    if (outcomes != 1) tb_error($sformatf("%0d trials judged in one iteration", outcomes));
    if (stat[STAT_HALVINGS+:4] != 4'(seen_rollback != 0))
      tb_error($sformatf("h is %0d after %0d rollbacks since the reset", stat[STAT_HALVINGS+:4],
                         seen_rollback));
    step_checkpoint("eval", 0, 0);
    expect_count(CNT_ITER, 1, "ITER after one iteration from reset");
    expect_count(CNT_RESTORE, 0, "RESTORE after one iteration from reset");
    read_count(CNT_SOLVE_FAIL, value);
    if (value != 0) tb_error($sformatf("SOLVE_FAIL %0d", value));
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "reset_adapt stop");
    cover_hit("adaptation from scratch after a reset");
  endtask

  // --------------------------------------------------------------------------
  // reset_synth: reset during pulse synthesis and while an update waits
  // --------------------------------------------------------------------------
  task write_synth_carriers();
    for (int c = 0; c < num_carriers && c < modulator.carriers.size(); c++)
      write_carrier(c, modulator.carriers[c], 1'b1);
  endtask

  // CFR enabled with a low threshold and no valid bank passes every slot
  // through, which the DAC monitor checks from the start of the segment
  task check_pass_through(string when);
    reg_write(REG_FRAME, 32'(SYNTH_FRAME_LOG2));
    cfr_cfg = {12'h0, 4'(SYNTH_WINDOW), 16'(SYNTH_LOW_THRESH)};
    reg_write(REG_CFR_CFG, cfr_cfg);
    write_ctrl_bit(CTRL_CFR_EN, 1'b1);
    run_slots(PASS_FRAMES << frame_log2);
    check_cfr_in_force(when);
    check_state(when);
  endtask

  task start_synth_commit(output int command_edge);
    cfr_cfg = {12'h0, 4'(SYNTH_WINDOW), 16'(SYNTH_THRESH)};
    reg_write(REG_CFR_CFG, cfr_cfg);
    write_synth_carriers();
    reg_write(REG_CMD, 32'h1 << CMD_COMMIT);
    command_edge = master.done_edge;
    commit_pending = 1'b1;
    monitor.exact_close(command_edge - PULSE_REACH);
  endtask

  // Back-to-back STATE reads until (STATE & mask) == wanted
  task wait_state_bits(bit [31:0] mask, bit [31:0] wanted, int timeout, string what);
    bit [31:0] value;
    int        limit = edge_now() + timeout;
    while (edge_now() < limit) begin
      master.skip_idle = 1'b1;
      reg_read(REG_STATE, value);
      if ((value & mask) == wanted) begin
        tb_note($sformatf("%s: STATE %08x at edge %0d", what, value, master.done_edge));
        return;
      end
      if (!value[STATE_COMMIT_PEND] && commit_pending) begin
        commit_pending = 1'b0;
        pulse_bank = 1 - pulse_bank;
        pulse_valid = any_carrier_enabled();
      end
    end
    tb_error($sformatf("%s: STATE & %08x never %08x by edge %0d", what, mask, wanted, limit));
  endtask

  // The source sends without gaps around a reset, so that UNDERFLOW and its
  // STATUS bit keep their reset values until they are read
  task reset_synth_in(string what, int variant);
    source.set_gaps(0, 1);
    reset_in(what, variant);
    source.set_gaps(10, 2);
  endtask

  task test_reset_synth();
    vl_carrier carrier;
    int        command_edge;
    int        frame_start;
    bit [31:0] busy = 32'h1 << STATE_SYNTH_BUSY;
    bit [31:0] update = 32'h1 << STATE_UPDATE_PEND;
    carrier = new(-15.0, 2, 1'b1, 3000);
    modulator.add(carrier);
    carrier = new(22.0, 1, 1'b0, 2000);
    modulator.add(carrier);
    load_stream(SYNTH_SLOTS + 8000, 0.15);
    source.set_gaps(10, 2);
    start_test(SYNTH_SLOTS);

    // commit synthesis
    reg_write(REG_FRAME, 32'(SYNTH_FRAME_LOG2));
    write_ctrl_bit(CTRL_CFR_EN, 1'b1);
    start_synth_commit(command_edge);
    wait_state_bits(busy | (32'h1 << STATE_COMMIT_PEND), busy | (32'h1 << STATE_COMMIT_PEND),
                    COMMIT_READY_SLOTS, "commit synthesis");
    reset_synth_in("a commit synthesis", 0);
    check_pass_through("after a reset in a commit synthesis");

    // weight update synthesis
    start_synth_commit(command_edge);
    wait_state_bits(update | busy, update | busy, UPDATE_TIMEOUT << frame_log2,
                    "update synthesis");
    reset_synth_in("an update synthesis", 1);
    check_pass_through("after a reset in an update synthesis");

    // update synthesized and waiting for its frame start
    start_synth_commit(command_edge);
    wait_state_bits(update | busy, update | busy, UPDATE_TIMEOUT << frame_log2,
                    "update synthesis before the wait");
    wait_state_bits(update | busy, update, 2 << frame_log2, "update waiting");
    reset_synth_in("an update wait", 3);
    check_pass_through("after a reset with an update waiting");

    // a new commit makes CFR active again, weights seeded from the budgets
    write_synth_carriers();
    reg_write(REG_FSC_CFG, 32'h0000_0000);
    reg_write(REG_FSC_THR, 32'h7FFF_0000);
    commit(frame_start, 1'b1);
    run_slots(PASS_FRAMES << frame_log2);
    check_cfr_in_force("after the commit that follows the resets");
    run_until(SYNTH_SLOTS);
    min_exact_outputs = 3 * (PASS_FRAMES << SYNTH_FRAME_LOG2);
  endtask

  // ==========================================================================
  // Interrupt sources
  // ==========================================================================
  task expect_irq(bit level, string what);
    run_slots(IRQ_SETTLE);
    if (sys.irq !== level)
      tb_error($sformatf("edge %0d: irq %b %s, expected %b", edge_now(), sys.irq, what, level));
  endtask

  task wait_status(int status_bit, int timeout, string name);
    bit [31:0] value;
    int        limit = edge_now() + timeout;
    forever begin
      reg_read(REG_STATUS, value);
      if (value[status_bit]) return;
      if (edge_now() > limit) begin
        tb_error($sformatf("STATUS.%s not set by edge %0d", name, limit));
        return;
      end
      if (ctrl[CTRL_ADAPT_EN]) poll_for(STATUS_POLL);
      else run_slots(STATUS_POLL);
    end
  endtask

  // The bit is set: irq follows its enable, and stays low when only the
  // bits that are clear are enabled
  task irq_on_set(int status_bit, string name);
    bit [31:0] value;
    bit [31:0] again;
    reg_check(REG_STATUS, 32'h1 << status_bit, 32'h1 << status_bit, {"STATUS.", name});
    reg_write(REG_IRQ_EN, 32'h0);
    expect_irq(1'b0, {"with IRQ_EN clear and ", name, " set"});
    reg_write(REG_IRQ_EN, 32'h1 << status_bit);
    expect_irq(1'b1, {"with ", name, " set and enabled"});

    reg_read(REG_STATUS, value);
    reg_write(REG_IRQ_EN, ~value & STATUS_BITS);
    run_slots(IRQ_SETTLE);
    if (sys.irq !== 1'b0) begin
      reg_read(REG_STATUS, again);
      if ((again & ~value & STATUS_BITS) == 0)
        tb_error($sformatf("irq high with STATUS %08x and only its clear bits enabled", value));
    end
    reg_write(REG_IRQ_EN, 32'h0);
    cover_hit({"irq raised: ", name});
  endtask

  // The event has stopped: write-one-to-clear drops the bit and irq
  task irq_on_clear(int status_bit, string name);
    reg_write(REG_IRQ_EN, 32'h1 << status_bit);
    expect_irq(1'b1, {"before ", name, " is cleared"});
    reg_write(REG_STATUS, 32'h0);
    reg_check(REG_STATUS, 32'h1 << status_bit, 32'h1 << status_bit,
              {"STATUS.", name, " after writing zero"});
    reg_write(REG_STATUS, 32'h1 << status_bit);
    reg_check(REG_STATUS, 32'h0, 32'h1 << status_bit, {"STATUS.", name, " after clear"});
    expect_irq(1'b0, {"after ", name, " was cleared"});
    reg_write(REG_IRQ_EN, 32'h0);
    cover_hit({"irq cleared: ", name});
  endtask

  // A write-one-to-clear that meets a set in the same cycle leaves the bit
  // set. The events below come every slot, so the clear meets one.
  task clear_meets_set(int status_bit, string name);
    reg_write(REG_STATUS, 32'h1 << status_bit);
    reg_check(REG_STATUS, 32'h1 << status_bit, 32'h1 << status_bit,
              {"STATUS.", name, " cleared while set every slot"});
    cover_hit({"clear meets a set: ", name});
  endtask

  // A commit issued early in a long frame applies at the next frame start F,
  // which sets COMMIT_DONE at edge F-1. A clear completing at F-1 meets it.
  task commit_done_collision();
    int frame_length = 1 << frame_log2;
    int command_edge;
    int apply_frame;
    while (edge_now() % frame_length > COMMIT_LEAD_MAX || edge_now() % frame_length < 16)
      @(posedge sys.clk);
    reg_write(REG_CMD, 32'h1 << CMD_COMMIT);
    command_edge = master.done_edge;
    commit_pending = 1'b1;
    apply_frame = (command_edge / frame_length + 1) * frame_length;
    monitor.exact_close(command_edge - PULSE_REACH);
    if (apply_frame - command_edge < COMMIT_READY_SLOTS + 64)
      tb_error($sformatf("commit at edge %0d too close to frame start %0d", command_edge,
                         apply_frame));

    // a transfer started right after edge e completes at edge e + 3
    run_until(apply_frame - 4);
    master.skip_idle = 1'b1;
    reg_write(REG_STATUS, 32'h1 << ST_COMMIT_DONE);
    if (master.done_edge != apply_frame - 1)
      tb_error($sformatf("COMMIT_DONE clear completed at edge %0d, wanted %0d", master.done_edge,
                         apply_frame - 1));
    reg_check(REG_STATUS, 32'h1 << ST_COMMIT_DONE, 32'h1 << ST_COMMIT_DONE,
              "STATUS.COMMIT_DONE after a clear at the edge that sets it");
    wait_state_bits(32'h1 << STATE_COMMIT_PEND, 32'h0, 64, "commit applied");
    commit_pending = 1'b0;
    pulse_bank = 1 - pulse_bank;
    pulse_valid = any_carrier_enabled();
    check_state("after the timed commit");
    cover_hit("clear meets a set: COMMIT_DONE at edge F-1");
  endtask

  // --------------------------------------------------------------------------
  // irq_sources: every STATUS bit that traffic can set
  // --------------------------------------------------------------------------
  task test_irq_sources();
    vl_carrier silent;
    int        frame_length;
    int        idle_bank;
    int        swap_edge;
    bit [31:0] values[];
    bit [31:0] value;
    adapt_setup(ADAPT_SLOTS, 6000000);
    frame_length = 1 << frame_log2;
    run_until(1000);
    reg_write(REG_STATUS, STATUS_BITS);

    // underflow
    source.paused = 1'b1;
    run_slots(32);
    source.paused = 1'b0;
    run_slots(COUNT_SETTLE);
    irq_on_set(ST_UNDERFLOW, "UNDERFLOW");
    source.paused = 1'b1;
    run_slots(400);
    clear_meets_set(ST_UNDERFLOW, "UNDERFLOW");
    source.paused = 1'b0;
    run_slots(COUNT_SETTLE);
    irq_on_clear(ST_UNDERFLOW, "UNDERFLOW");

    // limiter
    reg_write(REG_LIM_CFG, 32'(CLIP_LIMIT));
    write_ctrl_bit(CTRL_LIM_EN, 1'b1);
    monitor.exact_close(master.done_edge - SWITCH_BEFORE);
    run_slots(DAC_OFFSET + COUNT_SETTLE);
    irq_on_set(ST_LIM_CLIP, "LIM_CLIP");
    clear_meets_set(ST_LIM_CLIP, "LIM_CLIP");
    write_ctrl_bit(CTRL_LIM_EN, 1'b0);
    monitor.exact_open(master.done_edge + SWITCH_AFTER + 1);
    reg_write(REG_LIM_CFG, 32'h0000_7FFF);
    run_slots(DAC_OFFSET + COUNT_SETTLE);
    irq_on_clear(ST_LIM_CLIP, "LIM_CLIP");

    // commit, then the fair-share controller and unserved peaks. Budgets of
    // 1 % are exceeded at a threshold of 0.33, and the last carrier sits
    // where the stimulus has no energy.
    cfr_cfg = {12'h0, 4'(GAP_CFR_WINDOW), 16'(GAP_CFR_THRESH)};
    reg_write(REG_CFR_CFG, cfr_cfg);
    write_ctrl_bit(CTRL_CFR_EN, 1'b1);
    for (int c = 0; c < num_carriers && c < modulator.carriers.size(); c++) begin
      modulator.carriers[c].budget = TIGHT_BUDGET;
      write_carrier(c, modulator.carriers[c], 1'b1);
    end
    silent = new(real'(SILENT_MHZ), 0, 1'b0, 3277);
    if (num_carriers > modulator.carriers.size())
      write_carrier(modulator.carriers.size(), silent, 1'b1);
    commit_done_collision();
    irq_on_set(ST_COMMIT_DONE, "COMMIT_DONE");
    irq_on_clear(ST_COMMIT_DONE, "COMMIT_DONE");

    source.cluster_level = 24576;
    source.start_clusters();
    wait_status(ST_UNSERVED, 4 * frame_length, "UNSERVED");
    wait_status(ST_THR_RAISED, 8 * frame_length, "THR_RAISED");
    if (num_carriers > modulator.carriers.size())
      wait_status(ST_SILENT, 8 * frame_length, "SILENT");
    irq_on_set(ST_UNSERVED, "UNSERVED");
    irq_on_set(ST_THR_RAISED, "THR_RAISED");
    if (num_carriers > modulator.carriers.size()) irq_on_set(ST_SILENT, "SILENT");

    // with CFR off no frame is used, so no decision follows those in flight
    source.cluster_mode = 1'b0;
    write_ctrl_bit(CTRL_CFR_EN, 1'b0);
    run_slots(3 * frame_length);
    irq_on_clear(ST_UNSERVED, "UNSERVED");
    irq_on_clear(ST_THR_RAISED, "THR_RAISED");
    if (num_carriers > modulator.carriers.size()) irq_on_clear(ST_SILENT, "SILENT");

    // rejected captures, then a rolled back and an accepted trial
    reg_write(REG_ADP_SCHED, 32'h0001_0201);
    plant.receiver.overdrive = 1'b1;
    adapt_enable(1'b0);
    wait_status(ST_CAP_REJECT, 2 * frame_length + ITERATION_TIMEOUT / 4, "CAP_REJECT");
    irq_on_set(ST_CAP_REJECT, "CAP_REJECT");
    wait_status(ST_REJ_LIMIT, 3 * frame_length + ITERATION_TIMEOUT / 4, "REJ_LIMIT");
    irq_on_set(ST_REJ_LIMIT, "REJ_LIMIT");
    plant.receiver.overdrive = 1'b0;

    wait_trial(1'b1, 2 * ITERATION_TIMEOUT, "irq_sources trial");
    plant.receiver.noise_burst = 1'b1;
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "irq_sources judgement");
    plant.receiver.noise_burst = 1'b0;
    read_outcome();
    if (seen_rollback != 1) tb_error($sformatf("ROLLBACK %0d after a disturbed evaluation",
                                               seen_rollback));
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "irq_sources stop");
    irq_on_clear(ST_CAP_REJECT, "CAP_REJECT");
    irq_on_clear(ST_REJ_LIMIT, "REJ_LIMIT");
    irq_on_set(ST_ROLLBACK, "ROLLBACK");
    irq_on_set(ST_ITER_DONE, "ITER_DONE");
    irq_on_clear(ST_ROLLBACK, "ROLLBACK");
    irq_on_clear(ST_ITER_DONE, "ITER_DONE");

    for (int attempt = 0; attempt < ACCEPT_TRIES && seen_accept == 0 && error_count == 0;
         attempt++) begin
      adapt_enable(1'b0);
      wait_trial(1'b1, 2 * ITERATION_TIMEOUT, "irq_sources second trial");
      wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "irq_sources second judgement");
      read_outcome();
      adapt_disable();
      wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "irq_sources second stop");
    end
    if (seen_accept == 0) tb_error($sformatf("no trial accepted in %0d tries", ACCEPT_TRIES));
    else begin
      irq_on_set(ST_ACCEPT, "ACCEPT");
      irq_on_clear(ST_ACCEPT, "ACCEPT");
    end

    // host swap
    poll_state();
    idle_bank = 1 - int'(state_word[STATE_COEF_COMMIT]);
    random_coefficients(values);
    load_bank(idle_bank, values);
    check_bank(idle_bank);
    host_swap(swap_edge);
    host_swap_edge = swap_edge;
    poll_for(SWITCH_BEFORE + SWITCH_AFTER + 64);
    wait_status(ST_SWAP_DONE, 4 * STATUS_POLL, "SWAP_DONE");
    irq_on_set(ST_SWAP_DONE, "SWAP_DONE");
    irq_on_clear(ST_SWAP_DONE, "SWAP_DONE");

    // a failed solve and a counter overflow are out of reach here
    reg_read(REG_STATUS, value);
    if (value[ST_SOLVE_FAIL] || value[ST_CNT_OVF])
      tb_error($sformatf("STATUS %08x with SOLVE_FAIL or CNT_OVF set", value));
    if (sys.irq !== 1'b0) tb_error("irq high with IRQ_EN clear");
  endtask
