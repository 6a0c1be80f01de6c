// ============================================================================
// vl_tb_case_tests.svh : hold release, delay limits and solve cases
// ============================================================================

  // ==========================================================================
  // Cases: constants
  // ==========================================================================
  localparam int  RELEASE_INTERVAL     = 4;       // CAPTURE_INTERVAL, frames
  localparam int  RELEASE_SMALL_BUDGET = 655;     // 1 %, so that every carrier is over budget
  localparam int  RELEASE_LARGE_BUDGET = 13107;   // 20 %, so that none is
  localparam int  RELEASE_THR_STEP     = 32;
  localparam real RELEASE_RETUNE_MHZ   = 1.5;     // move of carrier 0 by the commit
  localparam int  RELEASE_MARGIN       = 8;       // edges between a poll and a frame start
  localparam int  STATE_UPDATE_FLAG    = 10;      // STATE.UPDATE_PEND
  localparam int  RELEASE_GRAM_SLACK   = 64;      // engine state seen ahead of its frame start

  localparam int  LIMIT_ATTEMPTS       = 24;      // stimuli tried for each limit
  localparam int  LIMIT_UPPER_DELAY[2] = '{98, 97};     // d of 32.4 and 33.4
  localparam int  LIMIT_LOWER_DELAY[2] = '{163, 164};   // d of -32.6 and -33.6
  localparam int  LIMIT_UPPER_WORD     = 8191;    // 8191/256, Q8.8
  localparam int  LIMIT_LOWER_WORD     = -8192;   // -8192/256
  localparam int  LIMIT_Y_TOLERANCE    = 2;       // LSB, aligned y against the cubic
  localparam int  CAP_NOMINAL_LAG      = 40;      // raw index of the nominal partner

  // Two amplitudes of a real symbol stream make every order of one tap a
  // combination of two columns, the most singular Gram matrix a capture that
  // aligns can give. The integer latency keeps the white stream's alignment
  // exact, and the amplifier is driven lightly so that its gain stays near one.
  localparam real SOLVE_HIGH           = 0.35;
  localparam real SOLVE_LOW            = 0.12;
  localparam real SOLVE_LATENCY        = 130.0;
  localparam real SOLVE_DRIVE_PEAK     = 0.7;     // compression point, well above both levels

  // ==========================================================================
  // adapt_release: CFR changes while a rejected reference capture has
  // released the hold
  // ==========================================================================
  int release_gap_frame;

  // An adc_valid gap in the reference capture of the current frame, placed
  // only while that capture is seen running
  task release_reject_reference();
    int frame_length = 1 << frame_log2;
    int rejects;
    int count;
    int first;
    int deadline;
    wait_engine(ENGINE_REFERENCE, 2 * ITERATION_TIMEOUT, "adapt_release reference capture");
    read_count(CNT_REJ_GAP, rejects);
    count = rejects;
    deadline = edge_now() + ITERATION_TIMEOUT;
    while (count == rejects && engine == ENGINE_REFERENCE && edge_now() < deadline &&
           error_count == 0) begin
      first = (edge_now() / frame_length) * frame_length + CAP_FRAME_LEAD + CAP_ACT_TO_DAC -
              CAP_RAW_LEAD + plant_delay + DISTURB_RAW;
      if (first < edge_now() + 2 * STATE_POLL) first += frame_length;
      run_until(first - 2 * STATE_POLL);
      poll_state();
      if (engine == ENGINE_REFERENCE) begin
        plant.receiver.gap_from = first;
        plant.receiver.gap_to = first + DISTURB_SLOTS;
        release_gap_frame = (first / frame_length) * frame_length;
      end
      run_until(first + cap_depth);
      poll_state();
      read_count(CNT_REJ_GAP, count);
    end
    if (count != rejects + 1) begin
      end_test($sformatf("REJ_GAP %0d after a gap in a reference capture, expected %0d", count,
                         rejects + 1));
      return;
    end
    if (state_word[STATE_TRIAL]) tb_error("trial swapped in after a rejected reference capture");
  endtask

  task read_weights(output int weight[MAX_CARRIERS]);
    bit [31:0] value;
    for (int c = 0; c < MAX_CARRIERS; c++) begin
      weight[c] = 0;
      if (c >= num_carriers) continue;
      reg_read(carrier_addr(c, CAR_WEIGHT), value);
      weight[c] = int'(value[15:0]);
    end
  endtask

  task test_adapt_release();
    string     what = "raise";
    int        frame_length;
    int        budget;
    int        carriers;
    int        rejected_edge;
    int        retry_edge = -1;
    int        retry_frame;
    int        change_frame = -1;
    int        changes = 0;
    int        previous_edge;
    int        gram_edge = -1;
    int        restores;
    int        weight_before[MAX_CARRIERS];
    int        weight_after[MAX_CARRIERS];
    bit [22:0] previous_eff;
    bit [22:0] eff_before;
    bit [22:0] eff_after;
    bit        pending;
    vl_carrier setting[$];
    vl_carrier moved;
    void'($value$plusargs("RELEASE=%s", what));
    if (what != "raise" && what != "weight" && what != "commit") begin
      end_test({"unknown +RELEASE=", what});
      return;
    end
    count_restores = 1'b1;
    adapt_setup(ADAPT_SLOTS, 4000000);
    frame_length = 1 << frame_log2;
    carriers = (num_carriers < modulator.carriers.size()) ? num_carriers :
               modulator.carriers.size();
    run_until(1000);

    // CFR on the four carriers, controller on except for the commit case
    budget = (what == "raise") ? RELEASE_SMALL_BUDGET : RELEASE_LARGE_BUDGET;
    cfr_cfg = {12'h0, 4'(GAP_CFR_WINDOW), 16'(GAP_CFR_THRESH)};
    reg_write(REG_CFR_CFG, cfr_cfg);
    if (what == "commit") reg_write(REG_FSC_CFG, FSC_CFG_RESET & ~(32'h1 << FSC_EN));
    reg_write(REG_FSC_THR, {16'h7FFF, 16'(RELEASE_THR_STEP)});
    reg_write(REG_ADP_SCHED, {8'h0, 8'h04, 8'h02, 8'(RELEASE_INTERVAL)});
    write_ctrl_bit(CTRL_CFR_EN, 1'b1);
    for (int c = 0; c < carriers; c++) begin
      vl_carrier copy = new(modulator.carriers[c].mhz, modulator.carriers[c].pulse_class,
                            modulator.carriers[c].qam16, budget);
      setting.push_back(copy);
      write_carrier(c, copy, 1'b1);
    end
    reg_write(REG_CMD, 32'h1 << CMD_COMMIT);
    monitor.exact_close(master.done_edge - PULSE_REACH);
    commit_pending = 1'b1;
    poll_state();
    while (state_word[STATE_COMMIT_PEND] && error_count == 0) poll_for(STATE_POLL * 8);
    commit_pending = 1'b0;
    pulse_bank = 1 - pulse_bank;
    pulse_valid = 1'b1;
    watch_cfr = 1'b1;

    // reference capture rejected, then the interval up to the retry
    adapt_enable(1'b1);
    release_reject_reference();
    if (error_count != 0) return;
    rejected_edge = master.done_edge;
    read_outcome();
    read_count(CNT_RESTORE, restores);
    read_weights(weight_before);
    poll_state();
    pending = state_word[STATE_UPDATE_FLAG];
    eff_before = cfr_in_force;
    previous_eff = cfr_in_force;
    previous_edge = master.done_edge;
    cover_hit("reference capture rejected for a gap");
    figure("release", $sformatf("reference capture of frame %0d rejected by edge %0d, UPDATE_PEND %0d",
                                release_gap_frame, rejected_edge, pending));

    if (what == "commit") begin
      moved = new(setting[0].mhz + RELEASE_RETUNE_MHZ, setting[0].pulse_class, setting[0].qam16,
                  setting[0].budget);
      write_carrier(0, moved, 1'b1);
      mode_change_edge = edge_now();
      reg_write(REG_CMD, 32'h1 << CMD_COMMIT);
      commit_pending = 1'b1;
    end

    // Polls until the retry of the reference capture, or for the commit case
    // until the first capture after the freeze
    while (error_count == 0 &&
           edge_now() < rejected_edge + (RELEASE_INTERVAL + 8) * frame_length) begin
      run_slots(STATE_POLL);
      poll_state();
      if (cfr_in_force != previous_eff) begin
        int frame = ((master.done_edge + RELEASE_MARGIN) / frame_length) * frame_length;
        changes++;
        if (frame <= previous_edge - RELEASE_MARGIN)
          tb_error($sformatf("CFR_EFF changed from %06x to %06x between edges %0d and %0d, with no frame start between",
                             previous_eff, cfr_in_force, previous_edge, master.done_edge));
        if (change_frame < 0) begin
          change_frame = frame;
          eff_after = cfr_in_force;
          read_weights(weight_after);
        end
        figure($sformatf("cfr_change%0d", changes), $sformatf(
               "CFR_EFF %06x to %06x at frame start %0d, engine %0d", previous_eff, cfr_in_force,
               frame, engine));
      end
      previous_eff = cfr_in_force;
      previous_edge = master.done_edge;
      if (commit_pending && !state_word[STATE_COMMIT_PEND]) begin
        commit_pending = 1'b0;
        pulse_bank = 1 - pulse_bank;
      end
      if (what != "commit" && engine == ENGINE_REFERENCE) begin
        retry_edge = engine_entry_edge;
        break;
      end
      if (what == "commit" && engine == ENGINE_REFERENCE)
        tb_error($sformatf("edge %0d: reference capture retried after a carrier commit",
                           master.done_edge));
      if (what == "commit" && engine == ENGINE_CAPTURE) begin
        gram_edge = engine_entry_edge;
        break;
      end
    end
    if (error_count != 0) return;

    // the change against the released interval
    if (change_frame < 0) begin
      tb_error($sformatf("no CFR change between the rejection at edge %0d and edge %0d",
                         rejected_edge, edge_now()));
      return;
    end
    if (what == "commit") retry_frame = release_gap_frame + RELEASE_INTERVAL * frame_length;
    else begin
      if (retry_edge < 0) begin
        tb_error("reference capture not retried");
        return;
      end
      retry_frame = ((retry_edge + frame_length / 2) / frame_length) * frame_length;
      if (retry_frame != release_gap_frame + RELEASE_INTERVAL * frame_length)
        tb_error($sformatf("reference capture retried at frame start %0d, %0d frames after the rejected one, CAPTURE_INTERVAL %0d",
                           retry_frame, (retry_frame - release_gap_frame) / frame_length,
                           RELEASE_INTERVAL));
    end
    figure("released", $sformatf("rejection by edge %0d, retry frame start %0d, change at %0d",
                                 rejected_edge, retry_frame, change_frame));
    if (change_frame <= rejected_edge - RELEASE_MARGIN || change_frame >= retry_frame)
      tb_error($sformatf("CFR change at frame start %0d, outside the released interval from edge %0d to frame start %0d",
                         change_frame, rejected_edge, retry_frame));
    else begin
      cover_hit("CFR changed while the hold was released");
      cover_hit({"CFR change inside the released interval: ", what});
    end

    // the first change is the one the case asks for
    case (what)
      "raise": begin
        if (int'(eff_after[15:0]) != int'(eff_before[15:0]) + RELEASE_THR_STEP)
          tb_error($sformatf("threshold in force %0d after %0d, expected a raise by %0d",
                             eff_after[15:0], eff_before[15:0], RELEASE_THR_STEP));
        // a raise also steps the weights, each by one factor at most
        for (int c = 0; c < carriers; c++) begin
          real widest = real'(256 + FSC_CFG_RESET[7:0]) / real'(256 - FSC_CFG_RESET[7:0]);
          real ratio;
          if ((weight_after[c] == 0) != (weight_before[c] == 0))
            tb_error($sformatf("WEIGHT %0d moved from %0d to %0d across a threshold raise", c,
                               weight_before[c], weight_after[c]));
          else if (weight_before[c] >= 256) begin
            ratio = real'(weight_after[c]) / real'(weight_before[c]);
            if (ratio > widest * 1.01 || ratio < 0.99 / widest)
              tb_error($sformatf("WEIGHT %0d moved from %0d to %0d in one raise", c,
                                 weight_before[c], weight_after[c]));
          end
        end
      end
      "weight": begin
        bit moved_weight = 1'b0;
        if (eff_after[15:0] != eff_before[15:0])
          tb_error($sformatf("threshold in force moved from %0d to %0d across a weight update",
                             eff_before[15:0], eff_after[15:0]));
        for (int c = 0; c < carriers; c++)
          if (weight_after[c] != weight_before[c]) moved_weight = 1'b1;
        if (!moved_weight) tb_error("no WEIGHT moved across the weight update");
      end
      default: begin
        bit [31:0] value;
        expect_status(ST_COMMIT_DONE, 1'b1, "COMMIT_DONE");
        reg_read(carrier_addr(0, CAR_ACT_FREQ), value);
        if (value != freq_word(moved.mhz))
          tb_error($sformatf("ACT_FREQ of carrier 0 is %08x after the commit, expected %08x",
                             value, freq_word(moved.mhz)));
        if (gram_edge < 0) tb_error("no Gram capture after the freeze");
        else if (gram_edge + RELEASE_GRAM_SLACK < change_frame + 2 * frame_length)
          tb_error($sformatf("Gram capture at edge %0d, before FREEZE_FRAMES after the swap at %0d",
                             gram_edge, change_frame));
        expect_count(CNT_RESTORE, restores, "RESTORE with no trial active at the commit");
      end
    endcase
    if (eff_after[21] == eff_before[21])
      tb_error($sformatf("pulse bank in force still %0d after the change", eff_after[21]));

    // the retried pair, or the next iteration after a commit, is judged on the rule
    wait_outcomes(1, 3 * ITERATION_TIMEOUT, "adapt_release judgement");
    if (engine_entries[ENGINE_EVALUATE] == 0) tb_error("no evaluation capture after the release");
    if (judged_pairs == 0) tb_error("no pair judged on the rule after the release");
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_release stop");
  endtask

  // ==========================================================================
  // adapt_delay: the delay estimate at both ends of its range
  // ==========================================================================
  // The flat correlation peak of one narrow carrier can put l* inside the lag
  // range while the plant delays beyond it, and the fitted steps then carry d
  // to its saturation. Stimuli are drawn until a capture at each limit is
  // accepted. Every rejection must be for the correlation.
  task limit_capture(int side, int attempt, output bit accepted);
    int        iter_before;
    int        iter;
    int        corr_before;
    int        corr;
    int        other_before;
    int        other;
    int        value;
    int        deadline;
    bit [31:0] stat;
    accepted = 1'b0;
    read_count(CNT_ITER, iter_before);
    read_count(CNT_REJ_CORR, corr_before);
    other_before = 0;
    for (int index = CNT_REJ_CLIP; index <= CNT_REJ_GAIN; index++) begin
      read_count(index, value);
      if (index != CNT_REJ_CORR) other_before += value;
    end
    adapt_enable(1'b0, 1'b1);
    deadline = edge_now() + ITERATION_TIMEOUT;
    iter = iter_before;
    corr = corr_before;
    while (iter == iter_before && corr == corr_before && edge_now() < deadline &&
           error_count == 0) begin
      poll_for(STATE_POLL * 16);
      read_count(CNT_ITER, iter);
      read_count(CNT_REJ_CORR, corr);
    end
    other = 0;
    for (int index = CNT_REJ_CLIP; index <= CNT_REJ_GAIN; index++) begin
      read_count(index, value);
      if (index != CNT_REJ_CORR) other += value;
    end
    if (other != other_before)
      tb_error($sformatf("capture at PLANT_DELAY %0d rejected for a reason other than CORR",
                         plant_delay));
    if (iter == iter_before && corr == corr_before) begin
      end_test($sformatf("no step and no rejection at PLANT_DELAY %0d", plant_delay));
      return;
    end
    if (corr != corr_before) begin
      reg_read(REG_ADP_STAT, stat);
      if (stat[STAT_REASON+:4] != REASON_CORR)
        tb_error($sformatf("ADP_STAT reason %0d after a CORR rejection", stat[STAT_REASON+:4]));
      figure($sformatf("limit%0d_attempt%0d", side, attempt),
             $sformatf("PLANT_DELAY %0d, rejected for the correlation", plant_delay));
      adapt_disable();
      wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_delay stop");
      return;
    end
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_delay step");
    accepted = 1'b1;
  endtask

  // Aligned y against the cubic of section 7.2 worked from the raw memory at
  // the reported d, in real arithmetic
  function int aligned_error(int delay_word, output int worst_index);
    real d = real'(delay_word) / real'(DELAY_ONE);
    int  i0 = int'($floor(d));
    real mu = d - real'(i0);
    real h[4];
    int  worst = 0;
    h[0] = -mu * (mu - 1.0) * (mu - 2.0) / 6.0;
    h[1] = (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0;
    h[2] = -(mu + 1.0) * mu * (mu - 2.0) / 2.0;
    h[3] = (mu + 1.0) * mu * (mu - 1.0) / 6.0;
    worst_index = -1;
    foreach (capture_y[n]) begin
      real sum_re = 0.0;
      real sum_im = 0.0;
      int  error_re;
      int  error_im;
      for (int k = -1; k <= 2; k++) begin
        int index = n + CAP_NOMINAL_LAG + i0 + k;
        if (index < 0 || index >= capture_raw.size()) return 65536;
        sum_re += h[k+1] * real'(shortint'(capture_raw[index][15:0]));
        sum_im += h[k+1] * real'(shortint'(capture_raw[index][31:16]));
      end
      error_re = int'(shortint'(capture_y[n][15:0])) - int'(saturate16(round_real(4.0 * sum_re)));
      error_im = int'(shortint'(capture_y[n][31:16])) - int'(saturate16(round_real(4.0 * sum_im)));
      if (error_re < 0) error_re = -error_re;
      if (error_im < 0) error_im = -error_im;
      if (error_re > worst || error_im > worst) begin
        worst = (error_re > error_im) ? error_re : error_im;
        worst_index = n;
      end
    end
    return worst;
  endfunction

  // Reads for the model's step check and the checks at the limit. The plant
  // delays beyond the range, so the delay check of the other tests does not
  // apply.
  task limit_checkpoint(int side);
    bit [31:0] value;
    bit [31:0] ginv;
    bit [31:0] delay;
    bit [31:0] stat;
    int        size = cap_depth + CAP_HISTORY;
    int        expected = (side == 0) ? LIMIT_UPPER_WORD : LIMIT_LOWER_WORD;
    int        worst;
    int        worst_index;
    real       gi_re;
    real       gi_im;
    poll_state();
    reg_read(REG_ADP_STAT, stat);
    reg_read(REG_ADP_GINV, ginv);
    reg_read(REG_ADP_DELAY, delay);
    read_capture(CAP_MEM_U, size, capture_u);
    read_capture(CAP_MEM_ALIGNED, size, capture_y);
    read_capture(CAP_MEM_RAW, cap_depth + CAP_RAW_EXTRA, capture_raw);
    read_step();
    read_bank(0);
    read_bank(1);
    reg_read(REG_STATE, value);
    note_state(value, master.done_edge);
    run_slots(2);
    trace_record($sformatf("N %0d step", edge_now()));
    check_candidate(int'(value[STATE_COEF_COMMIT]), int'(stat[STAT_HALVINGS+:4]));

    figure($sformatf("limit%0d", side), $sformatf("ADP_DELAY %04x (%0.4f), plant %0.1f samples",
                                                  delay[15:0], real'(shortint'(delay[15:0])) /
                                                  real'(DELAY_ONE), plant.receiver.latency -
                                                  real'(plant_delay)));
    if (delay[31:16] != 16'h0) tb_error($sformatf("ADP_DELAY unused bits %04x", delay[31:16]));
    if (int'(shortint'(delay[15:0])) != expected)
      tb_error($sformatf("ADP_DELAY %0d/256 with the plant beyond the range, expected %0d/256",
                         shortint'(delay[15:0]), expected));
    gi_re = real'(shortint'(ginv[15:0])) / real'(GINV_ONE);
    gi_im = real'(shortint'(ginv[31:16])) / real'(GINV_ONE);
    if (gi_re == 0.0 && gi_im == 0.0) tb_error("ADP_GINV is zero");

    worst = aligned_error(int'(shortint'(delay[15:0])), worst_index);
    figure($sformatf("limit%0d_aligned", side),
           $sformatf("largest error of aligned y %0d LSB at index %0d", worst, worst_index));
    if (worst > LIMIT_Y_TOLERANCE)
      tb_error($sformatf("aligned y differs by %0d LSB from the cubic at d %0d/256 (index %0d)",
                         worst, shortint'(delay[15:0]), worst_index));
  endtask

  task test_adapt_delay();
    shortint stream_i[];
    shortint stream_q[];
    bit      accepted;
    int      attempts[2];
    adapt_setup(ADAPT_SLOTS, 12000000, 0.0, PLANT_LATENCY, 1'b1);
    run_until(1000);
    for (int side = 0; side < 2 && error_count == 0; side++) begin
      accepted = 1'b0;
      for (int attempt = 0; attempt < LIMIT_ATTEMPTS && !accepted && error_count == 0;
           attempt++) begin
        if (attempt > 0 || side > 0) begin
          band_stimulus(modulator.carriers, stimulus_rng, STIMULUS_LENGTH, ADAPT_RMS, stream_i,
                        stream_q);
          source.load(stream_i, stream_q);
        end
        plant_delay = (side == 0) ? LIMIT_UPPER_DELAY[attempt%2] : LIMIT_LOWER_DELAY[attempt%2];
        reg_write(REG_CAP_CFG, 32'(plant_delay));
        run_slots(1 << frame_log2);
        limit_capture(side, attempt, accepted);
        attempts[side] = attempt + 1;
      end
      if (error_count != 0) return;
      if (!accepted) begin
        tb_error($sformatf("no capture accepted in %0d stimuli with the plant beyond the %s limit",
                           LIMIT_ATTEMPTS, (side == 0) ? "upper" : "lower"));
        continue;
      end
      limit_checkpoint(side);
      cover_hit((side == 0) ? "delay at its upper limit" : "delay at its lower limit");
      adapt_disable();
      wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_delay stop");
    end
    figure("limit_attempts", $sformatf("%0d stimuli for the upper limit, %0d for the lower",
                                       attempts[0], attempts[1]));
    expect_count(CNT_SOLVE_FAIL, 0, "SOLVE_FAIL");
  endtask

  // ==========================================================================
  // adapt_solve: the solve on a rank-deficient Gram matrix
  // ==========================================================================
  // With LAMBDA at its floor every pivot of the regularized system is at
  // least lambda, so the specification expects no failed solve here. The
  // test tries the most singular Gram matrix an accepted capture gives.
  task test_adapt_solve();
    shortint stream_i[];
    shortint stream_q[];
    int      iter;
    int      fails;
    adapt_setup(ADAPT_SLOTS, 3000000, 0.0, SOLVE_LATENCY);
    stream_i = new[STIMULUS_LENGTH];
    stream_q = new[STIMULUS_LENGTH];
    foreach (stream_i[n]) begin
      real level = (stimulus_rng.below(2) != 0) ? SOLVE_HIGH : SOLVE_LOW;
      if (stimulus_rng.below(2) != 0) level = -level;
      stream_i[n] = saturate16(round_real(level * 32768.0));
      stream_q[n] = 0;
    end
    source.load(stream_i, stream_q);
    plant.set_peak_level(SOLVE_DRIVE_PEAK);
    reg_write(REG_ADP_LAMBDA, 32'h0);
    run_until(2 * (1 << frame_log2));

    adapt_enable(1'b0, 1'b1);
    wait_engine_left(ENGINE_IDLE, START_TIMEOUT, "adapt_solve step");
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_solve step");
    read_count(CNT_ITER, iter);
    read_count(CNT_SOLVE_FAIL, fails);
    figure("solve", $sformatf("ITER %0d, SOLVE_FAIL %0d, LAMBDA 0 (floor 2^-9)", iter, fails));
    if (fails != 0) begin
      tb_error($sformatf("SOLVE_FAIL %0d with every pivot at least lambda", fails));
      cover_hit("failed solve");
    end
    if (iter != 1) tb_error($sformatf("ITER %0d after one step", iter));
    expect_status(ST_SOLVE_FAIL, 1'b0, "SOLVE_FAIL");
    expect_status(ST_ITER_DONE, 1'b1, "ITER_DONE");
    step_checkpoint("step");
    cover_hit("step on a rank-deficient Gram matrix");
    adapt_disable();
  endtask

  // ==========================================================================
  // adapt_bypass: bypassed slots inside a capture
  // ==========================================================================
  localparam int  BYPASS_AT            = 2048;    // slots into the capture at the bypass write
  localparam int  BYPASS_CLEAR_LEAD[4] = '{16, 8, 4, 2};   // edges before the frame start

  task read_rejects(output int count[REASON_GAIN+1]);
    for (int reason = REASON_CLIP; reason <= REASON_GAIN; reason++)
      read_count(CNT_REJ_CLIP + reason - REASON_CLIP, count[reason]);
  endtask

  // Only REJ_BYPASS may move between the two reads
  function void other_rejects(int earlier[REASON_GAIN+1], int later[REASON_GAIN+1], string what);
    for (int reason = REASON_CLIP; reason <= REASON_GAIN; reason++)
      if (reason != REASON_BYPASS && later[reason] != earlier[reason])
        tb_error($sformatf("%s: reject counter of reason %0d moved from %0d to %0d", what, reason,
                           earlier[reason], later[reason]));
  endfunction

  // Entering bypass in the middle of a running capture of the given state. The
  // capture is finished, rejected and counted, and its result discarded.
  task bypass_inside(int capture_state, string what, output int rejected);
    int        frame_length = 1 << frame_log2;
    int        target;
    int        earlier[REASON_GAIN+1];
    int        later[REASON_GAIN+1];
    bit [31:0] stat;
    wait_engine(capture_state, 2 * ITERATION_TIMEOUT, {what, " capture"});
    if (error_count != 0) return;
    read_rejects(earlier);
    reg_write(REG_STATUS, 32'h1 << ST_CAP_REJECT);
    target = (edge_now() / frame_length) * frame_length + BYPASS_AT;
    if (edge_now() >= target) target += frame_length;
    run_until(target);
    poll_state();
    if (engine != capture_state) begin
      end_test($sformatf("%s: engine in state %0d at slot %0d of the capture", what, engine,
                         BYPASS_AT));
      return;
    end
    mode_change_edge = edge_now();
    set_bypass(1'b1);
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, {what, " idle after bypass"});
    poll_for(STATE_POLL * 64);
    read_rejects(later);
    rejected = later[REASON_BYPASS] - earlier[REASON_BYPASS];
    if (rejected != 1)
      tb_error($sformatf("%s: REJ_BYPASS moved from %0d to %0d, expected one rejection", what,
                         earlier[REASON_BYPASS], later[REASON_BYPASS]));
    other_rejects(earlier, later, what);
    reg_read(REG_ADP_STAT, stat);
    if (stat[STAT_REASON+:4] != REASON_BYPASS)
      tb_error($sformatf("%s: ADP_STAT reason %0d, expected %0d", what, stat[STAT_REASON+:4],
                         REASON_BYPASS));
    expect_status(ST_CAP_REJECT, 1'b1, {what, " CAP_REJECT"});
    if (state_word[STATE_TRIAL]) tb_error($sformatf("%s: trial active in bypass", what));
  endtask

  // Bypass cleared a few edges before a frame start. The switch slot may lie
  // up to 20 slots after the write, and the sequencer may take that frame
  // start or a later one, so the capture may or may not hold a bypassed slot.
  // When it does, it must be rejected for BYPASS and retried one frame later.
  task bypass_clear_before_start(output bit rejected);
    int        frame_length = 1 << frame_log2;
    int        start;
    int        earlier[REASON_GAIN+1];
    int        later[REASON_GAIN+1];
    int        iter_before;
    int        iter_after;
    int        lead;
    int        taken;
    bit [31:0] stat;
    rejected = 1'b0;
    foreach (BYPASS_CLEAR_LEAD[attempt]) begin
      if (rejected || error_count != 0) break;
      read_rejects(earlier);
      read_count(CNT_ITER, iter_before);
      reg_write(REG_STATUS, 32'h1 << ST_CAP_REJECT);
      start = (edge_now() / frame_length + 2) * frame_length;

      // the CTRL write completes at edge start - lead
      run_until(start - BYPASS_CLEAR_LEAD[attempt] - 2);
      master.skip_idle = 1'b1;
      set_bypass(1'b0);
      lead = start - master.done_edge;
      wait_engine(ENGINE_CAPTURE, 2 * frame_length, "capture after the bypass clear");
      if (error_count != 0) return;
      taken = engine_entry_edge / frame_length * frame_length;
      wait_engine_left(ENGINE_CAPTURE, 2 * frame_length, "capture after the bypass clear");
      poll_for(STATE_POLL * 64);
      read_rejects(later);
      other_rejects(earlier, later, "capture after the bypass clear");
      if (later[REASON_BYPASS] == earlier[REASON_BYPASS]) begin
        figure($sformatf("bypass_lead%0d", lead),
               $sformatf("capture at frame start %0d accepted, next frame start %0d", taken,
                         start));
        if (engine == ENGINE_IDLE || engine == ENGINE_WAIT)
          tb_error($sformatf("engine in state %0d after an accepted Gram capture", engine));
      end else begin
        rejected = 1'b1;
        figure($sformatf("bypass_lead%0d", lead),
               $sformatf("capture at frame start %0d rejected for BYPASS", taken));
        if (later[REASON_BYPASS] != earlier[REASON_BYPASS] + 1)
          tb_error($sformatf("REJ_BYPASS moved by %0d for one capture",
                             later[REASON_BYPASS] - earlier[REASON_BYPASS]));
        reg_read(REG_ADP_STAT, stat);
        if (stat[STAT_REASON+:4] != REASON_BYPASS)
          tb_error($sformatf("ADP_STAT reason %0d after a BYPASS rejection",
                             stat[STAT_REASON+:4]));
        expect_status(ST_CAP_REJECT, 1'b1, "CAP_REJECT after the bypass clear");

        // retried at the next permitted frame start, without a solve
        wait_engine(ENGINE_CAPTURE, 2 * frame_length, "retry after a BYPASS rejection");
        if (error_count != 0) return;
        if (engine_entry_edge / frame_length * frame_length != taken + frame_length)
          tb_error($sformatf("retry entered capture at edge %0d, expected frame start %0d",
                             engine_entry_edge, taken + frame_length));
        read_count(CNT_ITER, iter_after);
        if (iter_after != iter_before) tb_error("ITER moved over a rejected Gram capture");
      end

      // back into bypass for the next lead
      if (!rejected) begin
        mode_change_edge = edge_now();
        set_bypass(1'b1);
        wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "idle between bypass clears");
      end
    end
  endtask

  task test_adapt_bypass();
    int rejected;
    bit retried;
    int restores;
    int rollbacks;
    int accepts;
    int iter;
    int halvings;
    bit [31:0] stat;
    adapt_setup(ADAPT_SLOTS, 5000000);
    run_until(1000);

    // Gram capture, no trial
    adapt_enable(1'b1);
    read_count(CNT_ITER, iter);
    bypass_inside(ENGINE_CAPTURE, "Gram", rejected);
    if (error_count != 0) return;
    expect_count(CNT_ITER, iter, "ITER after a Gram capture ended by bypass");
    cover_hit("bypass inside a Gram capture");

    // clear just ahead of a frame start
    bypass_clear_before_start(retried);
    if (error_count != 0) return;
    if (!retried) begin
      tb_note("no lead put a bypassed slot into the capture, as the switch slot allows");
      set_bypass(1'b0);
    end

    // evaluation capture with a trial active
    wait_trial(1'b1, 2 * ITERATION_TIMEOUT, "adapt_bypass trial");
    if (error_count != 0) return;
    read_count(CNT_RESTORE, restores);
    read_count(CNT_ROLLBACK, rollbacks);
    read_count(CNT_ACCEPT, accepts);
    reg_read(REG_ADP_STAT, stat);
    halvings = int'(stat[STAT_HALVINGS+:4]);
    bypass_inside(ENGINE_EVALUATE, "evaluation", rejected);
    if (error_count != 0) return;
    expect_count(CNT_RESTORE, restores + 1, "RESTORE after bypass in a trial");
    expect_count(CNT_ROLLBACK, rollbacks, "ROLLBACK after bypass in a trial");
    expect_count(CNT_ACCEPT, accepts, "ACCEPT after bypass in a trial");
    reg_read(REG_ADP_STAT, stat);
    if (int'(stat[STAT_HALVINGS+:4]) != halvings)
      tb_error($sformatf("h moved from %0d to %0d by a mode change", halvings,
                         stat[STAT_HALVINGS+:4]));
    cover_hit("bypass inside an evaluation capture");
  endtask

  // ==========================================================================
  // adapt_capread: back-to-back capture window reads
  // ==========================================================================
  localparam int  CAPREAD_WAIT_MAX     = 4;       // wait states allowed on CAP_DATA
  localparam int  CAPREAD_REFUSED_MAX  = 400000;  // refused reads before the engine is idle
  localparam int  CAPREAD_BEYOND       = 2;       // reads past the end of a memory

  int capread_waits[CAPREAD_WAIT_MAX+2];

  // One CAP_DATA read started in the cycle after the previous transfer ends
  task capread_one(output bit [31:0] word, output bit err);
    master.skip_idle = 1'b1;
    master.read(REG_CAP_DATA, word, err);
    if (master.wait_states < 1 || master.wait_states > CAPREAD_WAIT_MAX)
      tb_error($sformatf("edge %0d: CAP_DATA read took %0d wait states, allowed 1 to %0d",
                         master.done_edge, master.wait_states, CAPREAD_WAIT_MAX));
    capread_waits[(master.wait_states > CAPREAD_WAIT_MAX) ? CAPREAD_WAIT_MAX + 1 :
                  master.wait_states]++;
  endtask

  task capread_burst(int memory, int first, int count, ref bit [31:0] words[]);
    bit        err;
    bit [31:0] word;
    words = new[count];
    reg_write(REG_CAP_ADDR, {14'h0, 2'(memory), 16'(first)});
    foreach (words[index]) begin
      capread_one(word, err);
      if (err) tb_error($sformatf("edge %0d: CAP_DATA read refused with the engine idle",
                                  master.done_edge));
      words[index] = word;
    end
  endtask

  function void capread_compare(string what, bit [31:0] burst[], bit [31:0] checked[],
                                int first);
    int wrong = 0;
    foreach (burst[index]) begin
      bit [31:0] expected = (first + index < checked.size()) ? checked[first + index] : 32'h0;
      if (burst[index] !== expected) begin
        if (wrong < 8)
          tb_error($sformatf("%s back-to-back read of index %0d gave %08x, the checked memory %08x",
                             what, first + index, burst[index], expected));
        wrong++;
      end
    end
    if (wrong > 8) tb_error($sformatf("%s: %0d back-to-back reads differ", what, wrong));
  endfunction

  task test_adapt_capread();
    int        size = cap_depth + CAP_HISTORY;
    int        raw_size = cap_depth + CAP_RAW_EXTRA;
    int        refused = 0;
    int        first_edge;
    int        busy_state;
    bit        err = 1'b1;
    bit [31:0] word;
    bit [31:0] burst_u[];
    bit [31:0] burst_y[];
    bit [31:0] burst_raw[];
    bit [31:0] beyond[];
    bit [31:0] unmapped[];
    adapt_setup(ADAPT_SLOTS, 1500000);
    run_until(1000);

    // reads from the solve on, until the first one accepted
    adapt_enable(1'b0, 1'b1);
    wait_engine(ENGINE_SOLVE, ITERATION_TIMEOUT, "adapt_capread solve");
    if (error_count != 0) return;
    busy_state = engine;
    reg_write(REG_CAP_ADDR, {14'h0, 2'(CAP_MEM_U), 16'h0});
    burst_u = new[size + CAPREAD_BEYOND];
    while (err && refused < CAPREAD_REFUSED_MAX && error_count == 0) begin
      capread_one(word, err);
      if (err) refused++;
    end
    if (err) begin
      end_test($sformatf("%0d CAP_DATA reads refused after the solve started", refused));
      return;
    end
    first_edge = master.done_edge;
    burst_u[0] = word;

    // the index stays at 0 over refused reads and then moves once per read
    for (int index = 1; index < size + CAPREAD_BEYOND; index++) begin
      capread_one(word, err);
      if (err) tb_error($sformatf("edge %0d: CAP_DATA read %0d refused after an accepted one",
                                  master.done_edge, index));
      burst_u[index] = word;
    end
    poll_state();
    if (engine != ENGINE_IDLE)
      tb_error($sformatf("engine in state %0d after CAP_DATA reads were accepted", engine));
    if (refused == 0)
      tb_error($sformatf("CAP_DATA read accepted with the engine in state %0d", busy_state));
    figure("capread_first", $sformatf("first accepted read completed at edge %0d after %0d refused",
                                      first_edge, refused));
    cover_hit("CAP_DATA read back-to-back as the engine turns idle");

    // the other memories, past their ends, and select 3
    capread_burst(CAP_MEM_ALIGNED, 0, size + CAPREAD_BEYOND, burst_y);
    capread_burst(CAP_MEM_RAW, 0, raw_size + CAPREAD_BEYOND, burst_raw);
    capread_burst(CAP_MEM_U, size - CAPREAD_BEYOND, 2 * CAPREAD_BEYOND, beyond);
    capread_burst(3, 0, CAPREAD_BEYOND, unmapped);

    // memories checked against the stimulus and the plant
    step_checkpoint("step");
    capread_compare("u", burst_u, capture_u, 0);
    capread_compare("aligned", burst_y, capture_y, 0);
    capread_compare("raw", burst_raw, capture_raw, 0);
    capread_compare("u end", beyond, capture_u, size - CAPREAD_BEYOND);
    foreach (unmapped[index])
      if (unmapped[index] != 32'h0)
        tb_error($sformatf("memory select 3 read %08x", unmapped[index]));

    figure("capread_waits", $sformatf("CAP_DATA reads with 1, 2, 3, 4 wait states: %0d %0d %0d %0d",
                                      capread_waits[1], capread_waits[2], capread_waits[3],
                                      capread_waits[4]));
    if (capread_waits[2] + capread_waits[3] + capread_waits[4] != 0)
      cover_hit("CAP_DATA read with memory wait states");
    else tb_note("every CAP_DATA read completed after one wait state");
  endtask

  // ==========================================================================
  // adapt_passes: four interpolation passes and the downward step clamp
  // ==========================================================================
  localparam int  PASSES_ATTEMPTS      = 12;      // stimuli tried
  localparam int  PASSES_PLANT_DELAY   = 159;     // d of -28.6 with the raw offset
  localparam int  PASSES_FLAT_LEVEL    = 655;     // 0.02 of full scale, I only
  localparam int  PASSES_FLAT_LENGTH   = 1400;    // slots from the frame start
  localparam int  PASSES_FLAT_MARGIN   = 100;     // slots before it, for the load timing
  localparam int  PASSES_FLAT_CHECKED  = 1100;    // u samples the coarse search reaches
  localparam real PASSES_TONE_MHZ      = 2.0;
  localparam real PASSES_TONE_LEVEL    = 0.25;    // of full scale
  localparam int  PASSES_REFERENCE_UNITS = 4;     // 1/256 sample, binary32 against real
  // The specification leaves the precision of the coarse magnitudes open, so
  // the reference decides l* only when its peak stands clear of every other lag
  localparam real PASSES_DECISIVE_PEAK = 1.0e-3;
  localparam int  PASSES_MAX           = 4;
  localparam int  PASSES_STEP_LIMIT    = 4096;    // |t| clamp, 1/256 sample
  localparam int  PASSES_STEP_SETTLED  = 4;
  localparam int  PASSES_COARSE_LAGS   = 64;
  localparam int  PASSES_COARSE_SPAN   = 1024;

  int  passes_seen;
  bit  passes_clamped_down;
  real passes_peak_margin;
  int  passes_steps[PASSES_MAX];
  int  passes_words[PASSES_MAX];

  function automatic real word_re(bit [31:0] word);
    return real'(shortint'(word[15:0]));
  endfunction

  function automatic real word_im(bit [31:0] word);
    return real'(shortint'(word[31:16]));
  endfunction

  // Alignment of section 7.2 from the u and raw memories, in real arithmetic.
  // It gives the pass count and steps only, because a binary32 evaluation of
  // an ill-conditioned fit may differ from it by more than one unit.
  function void passes_reference(output int final_word);
    int  size = capture_u.size();
    int  last = size - 1;
    int  peak = 0;
    real magnitude[PASSES_COARSE_LAGS];
    real fraction;
    int  word;
    real du_re[];
    real du_im[];
    real g_re[];
    real g_im[];
    du_re = new[size];
    du_im = new[size];
    g_re = new[size];
    g_im = new[size];

    // coarse lag and fractional delay
    for (int l = 0; l < PASSES_COARSE_LAGS; l++) begin
      real sum_re = 0.0;
      real sum_im = 0.0;
      for (int n = CAP_HISTORY; n < CAP_HISTORY + PASSES_COARSE_SPAN; n++) begin
        real ur = word_re(capture_u[n]);
        real ui = word_im(capture_u[n]);
        real fr = word_re(capture_raw[n+8+l]);
        real fi = word_im(capture_raw[n+8+l]);
        sum_re += ur * fr + ui * fi;
        sum_im += ur * fi - ui * fr;
      end
      magnitude[l] = $sqrt(sum_re * sum_re + sum_im * sum_im);
      if (magnitude[l] > magnitude[peak]) peak = l;
    end
    passes_peak_margin = 1.0;
    for (int l = 0; l < PASSES_COARSE_LAGS; l++)
      if (l != peak && magnitude[peak] > 0.0 &&
          (magnitude[peak] - magnitude[l]) / magnitude[peak] < passes_peak_margin)
        passes_peak_margin = (magnitude[peak] - magnitude[l]) / magnitude[peak];
    final_word = 0;
    passes_seen = 0;
    passes_clamped_down = 1'b0;
    if (peak == 0 || peak == PASSES_COARSE_LAGS - 1) return;
    fraction = (magnitude[peak-1] - magnitude[peak+1]) /
               (2.0 * (magnitude[peak-1] - 2.0 * magnitude[peak] + magnitude[peak+1]));
    if (fraction > 0.5) fraction = 0.5;
    if (fraction < -0.5) fraction = -0.5;
    word = round_real(real'(peak - 32 + fraction) * real'(DELAY_ONE));

    // regressors
    foreach (capture_u[n]) begin
      longint ur = longint'(shortint'(capture_u[n][15:0]));
      longint ui = longint'(shortint'(capture_u[n][31:16]));
      longint p = (ur * ur + ui * ui) >>> 14;
      if (p > 32767) p = 32767;
      g_re[n] = real'((p * ur) >>> 15);
      g_im[n] = real'((p * ui) >>> 15);
      if (n == 0 || n == last) begin
        du_re[n] = 0.0;
        du_im[n] = 0.0;
      end else begin
        du_re[n] = real'((longint'(shortint'(capture_u[n+1][15:0])) -
                          longint'(shortint'(capture_u[n-1][15:0]))) >>> 1);
        du_im[n] = real'((longint'(shortint'(capture_u[n+1][31:16])) -
                          longint'(shortint'(capture_u[n-1][31:16]))) >>> 1);
      end
    end

    for (int pass = 0; pass < PASSES_MAX; pass++) begin
      real d = real'(word) / real'(DELAY_ONE);
      int  i0 = int'($floor(d));
      real mu = d - real'(i0);
      real h[4];
      real sp = 0.0, sd = 0.0, sq = 0.0;
      real a_re = 0.0, a_im = 0.0, b_re = 0.0, b_im = 0.0, c_re = 0.0, c_im = 0.0;
      real ag_re = 0.0, ag_im = 0.0, v2_re = 0.0, v2_im = 0.0, v3_re = 0.0, v3_im = 0.0;
      real q, r, s_re, s_im, w1_re, w1_im, w2_re, w2_im, m_re, m_im, n_re, n_im, x_re, x_im;
      real scale;
      int  step;
      h[0] = -mu * (mu - 1.0) * (mu - 2.0) / 6.0;
      h[1] = (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0;
      h[2] = -(mu + 1.0) * mu * (mu - 2.0) / 2.0;
      h[3] = (mu + 1.0) * mu * (mu - 1.0) / 6.0;
      passes_words[pass] = word;
      passes_seen = pass + 1;
      for (int n = CAP_HISTORY; n < size; n++) begin
        real yr = 0.0;
        real yi = 0.0;
        real ur = word_re(capture_u[n]);
        real ui = word_im(capture_u[n]);
        for (int k = -1; k <= 2; k++) begin
          int index = n + CAP_NOMINAL_LAG + i0 + k;
          if (index >= 0 && index < capture_raw.size()) begin
            yr += h[k+1] * word_re(capture_raw[index]);
            yi += h[k+1] * word_im(capture_raw[index]);
          end
        end
        yr = real'(saturate16(round_real(4.0 * yr)));
        yi = real'(saturate16(round_real(4.0 * yi)));
        sp += ur * ur + ui * ui;
        sd += du_re[n] * du_re[n] + du_im[n] * du_im[n];
        sq += g_re[n] * g_re[n] + g_im[n] * g_im[n];
        a_re += ur * du_re[n] + ui * du_im[n];
        a_im += ur * du_im[n] - ui * du_re[n];
        b_re += ur * g_re[n] + ui * g_im[n];
        b_im += ur * g_im[n] - ui * g_re[n];
        c_re += du_re[n] * g_re[n] + du_im[n] * g_im[n];
        c_im += du_re[n] * g_im[n] - du_im[n] * g_re[n];
        ag_re += ur * yr + ui * yi;
        ag_im += ur * yi - ui * yr;
        v2_re += du_re[n] * yr + du_im[n] * yi;
        v2_im += du_re[n] * yi - du_im[n] * yr;
        v3_re += g_re[n] * yr + g_im[n] * yi;
        v3_im += g_re[n] * yi - g_im[n] * yr;
      end

      // fit with g eliminated first, n/m being H/G
      q = 1.0 / (sq + 1.0);
      r = 1.0 / (sd - (c_re * c_re + c_im * c_im) * q + 1.0);
      // s = r * (a - q*b*conj(c))
      s_re = r * (a_re - q * (b_re * c_re + b_im * c_im));
      s_im = r * (a_im - q * (b_im * c_re - b_re * c_im));
      w1_re = ag_re - q * (b_re * v3_re - b_im * v3_im);
      w1_im = ag_im - q * (b_re * v3_im + b_im * v3_re);
      w2_re = v2_re - q * (c_re * v3_re - c_im * v3_im);
      w2_im = v2_im - q * (c_re * v3_im + c_im * v3_re);
      m_re = w1_re - (s_re * w2_re - s_im * w2_im);
      m_im = w1_im - (s_re * w2_im + s_im * w2_re);
      scale = r * (sp - (b_re * b_re + b_im * b_im) * q);
      // n = scale*w2 - conj(s)*w1
      n_re = scale * w2_re - (s_re * w1_re + s_im * w1_im);
      n_im = scale * w2_im - (s_re * w1_im - s_im * w1_re);
      x_re = n_re * m_re + n_im * m_im;
      if (m_re * m_re + m_im * m_im == 0.0) break;
      step = round_real(-256.0 * x_re / (m_re * m_re + m_im * m_im));
      if (step > 32767) step = 32767;
      if (step < -32768) step = -32768;
      passes_steps[pass] = step;
      if (pass == PASSES_MAX - 1 || (step <= PASSES_STEP_SETTLED && step >= -PASSES_STEP_SETTLED))
        break;
      if (step < -PASSES_STEP_LIMIT) begin
        step = -PASSES_STEP_LIMIT;
        passes_clamped_down = 1'b1;
      end
      if (step > PASSES_STEP_LIMIT) step = PASSES_STEP_LIMIT;
      word += step;
      if (word > LIMIT_UPPER_WORD) word = LIMIT_UPPER_WORD;
      if (word < LIMIT_LOWER_WORD) word = LIMIT_LOWER_WORD;
    end
    final_word = word;
  endfunction

  // Reads for the model's step check, then ADP_DELAY against the reference
  // and against the plant
  task passes_checkpoint(int attempt);
    bit [31:0] value;
    bit [31:0] ginv;
    bit [31:0] delay;
    bit [31:0] stat;
    int        size = cap_depth + CAP_HISTORY;
    int        final_word;
    int        offset = OPEN_END;
    int        frame_length = 1 << frame_log2;
    int        frame = (edge_now() / frame_length) * frame_length;
    int        seen;
    real       expected;
    real       start_error;
    real       final_error;
    string     steps = "";
    bit        valid;
    poll_state();
    reg_read(REG_ADP_STAT, stat);
    reg_read(REG_ADP_GINV, ginv);
    reg_read(REG_ADP_DELAY, delay);
    read_capture(CAP_MEM_U, size, capture_u);
    read_capture(CAP_MEM_ALIGNED, size, capture_y);
    read_capture(CAP_MEM_RAW, cap_depth + CAP_RAW_EXTRA, capture_raw);
    read_step();
    read_bank(0);
    read_bank(1);
    reg_read(REG_STATE, value);
    note_state(value, master.done_edge);
    run_slots(2);
    trace_record($sformatf("N %0d step", edge_now()));
    check_candidate(int'(value[STATE_COEF_COMMIT]), int'(stat[STAT_HALVINGS+:4]));

    // flat prefix in u, and the frame start and offset of the raw memory
    for (int n = 0; n < PASSES_FLAT_CHECKED; n++)
      if (capture_u[n] != {16'h0, 16'(PASSES_FLAT_LEVEL)}) begin
        tb_error($sformatf("captured u[%0d] %08x outside the flat prefix", n, capture_u[n]));
        return;
      end
    for (int start = frame; start >= 0 && offset == OPEN_END; start -= frame_length)
      for (int shift = -RAW_OFFSET_SEARCH; shift <= RAW_OFFSET_SEARCH; shift++) begin
        int base = start + CAP_FRAME_LEAD + CAP_ACT_TO_DAC - CAP_RAW_LEAD + plant_delay + shift;
        bit same = 1'b1;
        foreach (capture_raw[j])
          if (capture_raw[j] != plant.adc_word(base + j, valid)) begin
            same = 1'b0;
            break;
          end
        if (same && offset == OPEN_END) offset = shift;
      end
    if (offset == OPEN_END) begin
      tb_error("raw feedback memory matches the ADC port at no frame start and offset searched");
      return;
    end

    passes_reference(final_word);
    seen = int'(shortint'(delay[15:0]));
    expected = 1.0 + plant.receiver.latency - real'(plant_delay) - real'(offset);
    for (int pass = 0; pass < passes_seen; pass++)
      steps = {steps, $sformatf(" %0d%s%0d", passes_words[pass],
                                (passes_steps[pass] < 0) ? "" : "+", passes_steps[pass])};
    figure($sformatf("passes_attempt%0d", attempt), $sformatf(
           "ADP_DELAY %0d/256, reference %0d/256 after %0d passes:%s, plant %0.3f samples, peak margin %0.1e",
           seen, final_word, passes_seen, steps, expected, passes_peak_margin));
    if (passes_peak_margin < PASSES_DECISIVE_PEAK)
      tb_note($sformatf("coarse peak within %0.1e of the next lag, so l* is not decided",
                        passes_peak_margin));
    else if (seen - final_word > PASSES_REFERENCE_UNITS ||
             final_word - seen > PASSES_REFERENCE_UNITS)
      tb_error($sformatf("ADP_DELAY %0d/256, the alignment rule gives %0d/256", seen,
                         final_word));

    // the fourth pass takes no step, so only a settled capture meets the plant
    start_error = real'(passes_words[0]) / real'(DELAY_ONE) - expected;
    final_error = real'(seen) / real'(DELAY_ONE) - expected;
    if (passes_seen < PASSES_MAX) begin
      if (final_error > DELAY_TOLERANCE || final_error < -DELAY_TOLERANCE)
        tb_error($sformatf("ADP_DELAY %0.3f samples after %0d passes, the plant delays by %0.3f",
                           real'(seen) / real'(DELAY_ONE), passes_seen, expected));
    end else if ((final_error < 0.0 ? -final_error : final_error) >=
                 (start_error < 0.0 ? -start_error : start_error)) begin
      tb_error($sformatf("ADP_DELAY %0.3f samples after four passes from %0.3f, no nearer the plant's %0.3f",
                         real'(seen) / real'(DELAY_ONE),
                         real'(passes_words[0]) / real'(DELAY_ONE), expected));
    end
  endtask

  // A flat prefix over the coarse correlation puts the correlation peak at any
  // lag. A slow real tone follows, which the fit of y = G*u + H*du follows
  // exactly, so the fitted steps stay large and accurate far from the delay.
  task passes_stimulus();
    shortint stream_i[];
    shortint stream_q[];
    int      length = STIMULUS_LENGTH;
    int      origin = edge_now() + 1;
    real     start_phase = 2.0 * PI * stimulus_rng.uniform();
    stream_i = new[length];
    stream_q = new[length];
    for (int offset = -PASSES_FLAT_MARGIN; offset < length - PASSES_FLAT_MARGIN; offset++) begin
      int  index = ((offset - origin) % length + length) % length;
      real phase = 2.0 * PI * PASSES_TONE_MHZ / SAMPLE_MHZ * real'(offset - PASSES_FLAT_LENGTH) +
                   start_phase;
      stream_i[index] = (offset < PASSES_FLAT_LENGTH) ? shortint'(PASSES_FLAT_LEVEL) :
                        saturate16(round_real(PASSES_TONE_LEVEL * 32768.0 * $cos(phase)));
      stream_q[index] = 16'sd0;
    end
    source.load(stream_i, stream_q);
  endtask

  task test_adapt_passes();
    bit four_passes = 1'b0;
    bit clamped = 1'b0;
    adapt_setup(ADAPT_SLOTS, 12000000, 0.0, PLANT_LATENCY, 1'b1);
    plant_delay = PASSES_PLANT_DELAY;
    reg_write(REG_CAP_CFG, 32'(plant_delay));
    run_until(1000);
    for (int attempt = 0; attempt < PASSES_ATTEMPTS && !(four_passes && clamped) &&
         error_count == 0; attempt++) begin
      passes_stimulus();
      run_slots(1 << frame_log2);
      adapt_enable(1'b0, 1'b1);
      wait_engine_left(ENGINE_IDLE, START_TIMEOUT, "adapt_passes step");
      wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_passes step");
      if (error_count != 0) return;
      passes_checkpoint(attempt);
      if (passes_seen == PASSES_MAX) four_passes = 1'b1;
      if (passes_clamped_down) clamped = 1'b1;
      adapt_disable();
      wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_passes stop");
    end
    if (!four_passes) tb_error("no capture of the stimuli tried needed four passes");
    if (!clamped) tb_error("no capture of the stimuli tried clamped a step downward");
    if (four_passes) cover_hit("capture with four interpolation passes");
    if (clamped) cover_hit("delay step clamped downward");
  endtask

  // ==========================================================================
  // adapt_sample: CAP_QUAL written on either side of its sampling edge
  // ==========================================================================
  localparam int CAP_SAMPLE_EDGE = 401;     // CAP_CFG and CAP_QUAL sampled at edge F + 401

  // Frame start of the capture in progress, from the edge its state was first
  // seen. The state may show a little ahead of the frame start, so the edge
  // is rounded to the nearest frame start.
  function int capture_frame_start();
    int frame_length = 1 << frame_log2;
    return ((engine_entry_edge + frame_length / 2) / frame_length) * frame_length;
  endfunction

  // Edges from a call with no idle cycle to the end of its transfer, read
  // with one transfer as in adapt_collide
  task measure_call_lead(output int lead);
    int        called = edge_now();
    bit [31:0] value;
    master.skip_idle = 1'b1;
    reg_read(REG_ID, value);
    lead = master.done_edge - called;
  endtask

  // One transfer with no idle cycle that must complete at edge target
  task transfer_at(bit write, bit [11:0] addr, bit [31:0] data, int target, int lead,
                   string what, output bit [31:0] value);
    value = data;
    run_until(target - lead);
    master.skip_idle = 1'b1;
    if (write) reg_write(addr, data);
    else reg_read(addr, value);
    if (master.done_edge != target)
      tb_error($sformatf("%s: %s of %03x completed at edge %0d, wanted %0d", what,
                         write ? "write" : "read", addr, master.done_edge, target));
  endtask

  // One STEP_ONLY iteration enabled half a frame before frame start F, and a
  // CAP_QUAL write that completes at edge F + CAP_SAMPLE_EDGE + offset
  task qual_write_at(bit [31:0] qual, int offset, string what, output int frame);
    int        frame_length = 1 << frame_log2;
    int        target;
    int        lead;
    int        written;
    bit [31:0] value;
    frame = (edge_now() / frame_length + 2) * frame_length;
    target = frame + CAP_SAMPLE_EDGE + offset;
    run_until(frame - frame_length / 2);
    adapt_enable(1'b0, 1'b1);
    run_until(frame - frame_length / 4);
    measure_call_lead(lead);
    transfer_at(1'b1, REG_CAP_QUAL, qual, target, lead, what, value);
    written = master.done_edge;
    poll_state();
    figure({"sample ", what}, $sformatf("CAP_QUAL %08x written at edge %0d, frame start %0d + %0d",
                                        qual, written, frame, written - frame));
    if (engine != ENGINE_CAPTURE || capture_frame_start() != frame)
      tb_error($sformatf({"%s: engine in state %0d, first seen at edge %0d, after the write, ",
                          "so no capture of frame start %0d is in progress"}, what, engine,
                         engine_entry_edge, frame));
  endtask

  // Waits for the first GAIN rejection after the count given
  task wait_gain_reject(int earlier, string what);
    int count = earlier;
    int deadline = edge_now() + ITERATION_TIMEOUT;
    while (count == earlier && edge_now() < deadline && error_count == 0) begin
      poll_for(STATE_POLL * 4);
      read_count(CNT_REJ_GAIN, count);
    end
    if (count == earlier) end_test($sformatf("%s: capture not rejected", what));
  endtask

  // The receiver gain of 0.71 passes the reset GAIN_MIN of 0.5 and fails
  // REJECT_GAIN_MIN. A write that completes at edge F + 400 decides the
  // capture of frame start F, and one at F + 401 only the next capture.
  task test_adapt_sample();
    int        frame;
    int        gain_rejects;
    int        other_before;
    int        other;
    int        iter;
    int        value;
    bit [31:0] qual_reset;
    bit [31:0] qual_high;
    bit [31:0] stat;
    adapt_setup(ADAPT_SLOTS, 2500000);
    run_until(1000);
    reg_read(REG_CAP_QUAL, qual_reset);
    qual_high = qual_reset;
    qual_high[23:16] = 8'(REJECT_GAIN_MIN);
    other_before = 0;
    for (int index = CNT_REJ_CLIP; index <= CNT_REJ_GAIN; index++) begin
      read_count(index, value);
      if (index != CNT_REJ_GAIN) other_before += value;
    end

    // GAIN_MIN raised at F + 400: that capture is rejected
    read_count(CNT_REJ_GAIN, gain_rejects);
    read_count(CNT_ITER, iter);
    qual_write_at(qual_high, -1, "raise at F+400", frame);
    wait_gain_reject(gain_rejects, "capture with GAIN_MIN raised at F+400");
    if (error_count != 0) return;
    expect_count(CNT_REJ_GAIN, gain_rejects + 1, "REJ_GAIN after the capture of the raise");
    expect_count(CNT_ITER, iter, "ITER after a rejected Gram capture");
    if (engine_entries[ENGINE_GRAM] != 0) tb_error("Gram build after a raise at F+400");
    reg_read(REG_ADP_STAT, stat);
    if (stat[STAT_REASON+:4] != REASON_GAIN)
      tb_error($sformatf("ADP_STAT reason %0d after the capture of the raise", stat[STAT_REASON+:4]));
    cover_hit("capture setting written at F+400");

    // the retry may be running and is discarded, but still counted
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_sample stop");
    poll_for(STATE_POLL * 64);
    read_count(CNT_REJ_GAIN, gain_rejects);
    read_count(CNT_ITER, iter);

    // GAIN_MIN restored at F + 401: that capture is still rejected, the next
    // one is accepted and solved
    qual_write_at(qual_reset, 0, "restore at F+401", frame);
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_sample step");
    if (error_count != 0) return;
    step_checkpoint("step");
    expect_count(CNT_REJ_GAIN, gain_rejects + 1, "REJ_GAIN after the capture of the restore");
    expect_count(CNT_ITER, iter + 1, "ITER after the step");
    figure("sample_step", $sformatf("step solved from the capture of frame start %0d, restore before %0d",
                                    capture_frame, frame));
    if (capture_frame <= frame)
      tb_error($sformatf("step solved from the capture of frame start %0d, not after %0d",
                         capture_frame, frame));
    cover_hit("capture setting written at F+401");
    adapt_disable();
    poll_state();

    other = 0;
    for (int index = CNT_REJ_CLIP; index <= CNT_REJ_GAIN; index++) begin
      read_count(index, value);
      if (index != CNT_REJ_GAIN) other += value;
    end
    if (other != other_before) tb_error("captures rejected for a reason other than GAIN");
  endtask

  // ==========================================================================
  // adapt_cfg_edge: PLANT_DELAY written at its sampling edge, seen in STATE
  // ==========================================================================
  localparam int  EDGE_FRAME_LOG2    = 10;
  localparam int  EDGE_NOISE_LENGTH  = 8192;    // samples, looped
  localparam real EDGE_NOISE_BAND    = 0.2;     // of the sample rate, centred on zero
  localparam real EDGE_NOISE_RMS     = 3000.0;  // LSB
  localparam int  EDGE_MAX_CYCLES    = 800000;
  localparam int  EDGE_TAKEN         = 1;       // port value taken at the edge ending its cycle
  localparam int  EDGE_READ_SAMPLE   = 2;       // first access cycle starts two edges before the end
  localparam int  EDGE_READ_SPACING  = 3;       // edges between back-to-back reads
  localparam int  EDGE_POLL_READS    = 16;      // reads each side of the expected change
  localparam int  EDGE_PHASES        = 2;
  localparam int  EDGE_RAW_ENDS      = 4;       // raw samples read at each end of the memory
  localparam int  EDGE_CASES         = 4;
  localparam int  EDGE_NO_WRITE      = -1;
  localparam int  EDGE_UNSEEN        = -1000000;

  localparam int  EDGE_DELAY_MIN     = 0;
  localparam int  EDGE_DELAY_MAX     = 1023;    // PLANT_DELAY is CAP_CFG[9:0]

  // With the receiver latency of 130.4 the delays 116, 128 and 140 give d of
  // 14.4, 2.4 and -9.6, inside the lag range.
  localparam int  EDGE_WRITTEN[EDGE_CASES]  = '{140, 116, 140, EDGE_NO_WRITE};
  localparam int  EDGE_WRITE_AT[EDGE_CASES] = '{400, 400, 401, 400};   // edges after F

  // Ends of the field, which give d of 130.4 and -892.6, outside the lag range
  localparam int  EDGE_ENDS_WRITTEN[EDGE_CASES]  = '{EDGE_DELAY_MIN, EDGE_DELAY_MAX,
                                                     EDGE_DELAY_MAX, EDGE_DELAY_MIN};
  localparam int  EDGE_ENDS_WRITE_AT[EDGE_CASES] = '{400, 400, 401, 401};

  int edge_written[EDGE_CASES]  = EDGE_WRITTEN;
  int edge_write_at[EDGE_CASES] = EDGE_WRITE_AT;

  function string cfg_edge_name(int index);
    if (edge_written[index] == EDGE_NO_WRITE) return "no CAP_CFG write";
    return $sformatf("CAP_CFG %0d at F+%0d", edge_written[index], edge_write_at[index]);
  endfunction

  // A write completing before the sampling edge F + 401 applies to the capture
  function int cfg_edge_used(int index);
    if (edge_written[index] != EDGE_NO_WRITE && edge_write_at[index] < CAP_SAMPLE_EDGE)
      return edge_written[index];
    return PLANT_DELAY_RESET;
  endfunction

  // The delay the capture must not use, to tell the raw samples apart
  function int cfg_edge_other(int index);
    if (cfg_edge_used(index) != PLANT_DELAY_RESET) return PLANT_DELAY_RESET;
    if (edge_written[index] != EDGE_NO_WRITE) return edge_written[index];
    return edge_written[0];
  endfunction

  // u[0] enters the actuator in the cycle from edge F + 400, and f[j] is the
  // ADC value of the cycle 81 + PLANT_DELAY - 40 + j cycles later, which the
  // block takes at the edge that ends that cycle.
  function int raw_taken_edge(int frame, int delay, int index);
    return frame + CAP_FRAME_LEAD + CAP_ACT_TO_DAC - CAP_RAW_LEAD + delay + EDGE_TAKEN + index;
  endfunction

  // Complex Gaussian noise of length samples built bin by bin, so that the
  // loop has no step, within a two-sided width of band times the sample rate
  function void load_band_noise(int length, real band, real rms, output real peak);
    real     spectrum_re[];
    real     spectrum_im[];
    shortint noise_i[];
    shortint noise_q[];
    real     power = 0.0;
    real     gain;
    real     radius;
    real     angle;
    real     draw;
    int      signed_bin;
    spectrum_re = new[length];
    spectrum_im = new[length];
    noise_i = new[length];
    noise_q = new[length];
    foreach (spectrum_re[k]) begin
      signed_bin = (k < length / 2) ? k : k - length;
      if (signed_bin < 0) signed_bin = -signed_bin;
      draw = stimulus_rng.uniform();
      if (draw < 1.0e-300) draw = 1.0e-300;
      radius = $sqrt(-2.0 * $ln(draw));
      angle = 2.0 * PI * stimulus_rng.uniform();
      if (2.0 * real'(signed_bin) > band * real'(length)) radius = 0.0;
      spectrum_re[k] = radius * $cos(angle);
      spectrum_im[k] = radius * $sin(angle);
    end
    fft(spectrum_re, spectrum_im, 1'b1);
    foreach (spectrum_re[n]) power += spectrum_re[n] ** 2 + spectrum_im[n] ** 2;
    gain = rms / $sqrt(power / real'(length) + 1.0e-30);
    foreach (noise_i[n]) begin
      noise_i[n] = saturate16(round_real(gain * spectrum_re[n]));
      noise_q[n] = saturate16(round_real(gain * spectrum_im[n]));
    end
    source.load(noise_i, noise_q);
    peak = peak_amplitude(noise_i, noise_q, PEAK_PROBABILITY);
  endfunction

  task cfg_edge_setup();
    real peak;
    load_band_noise(EDGE_NOISE_LENGTH, EDGE_NOISE_BAND, EDGE_NOISE_RMS, peak);
    plant.set_peak_level(peak);
    plant.receiver.set_latency(PLANT_LATENCY);
    plant.enabled = 1'b1;
    long_run = 1'b1;
    trace.param_int("slots", ADAPT_SLOTS);
    if (!$test$plusargs("MAX_CYCLES=")) max_cycles = EDGE_MAX_CYCLES;
    release_reset(6);
    plant.describe();
    tb_note($sformatf("band noise %0.0f LSB rms over %0.2f of the sample rate, 1e-4 peak %0.4f",
                      EDGE_NOISE_RMS, EDGE_NOISE_BAND, peak));
  endtask

  // Every case starts from reset, so CAP_CFG is back at 128 and no earlier
  // capture sets the capture interval
  task cfg_edge_segment(bit first);
    if (!first) begin
      assert_reset();
      release_reset(6);
      forget_engine();
    end
    reg_write(REG_FRAME, 32'(EDGE_FRAME_LOG2));
    reg_write(REG_CAP_CFG, 32'(PLANT_DELAY_RESET));
  endtask

  // Raw memory ends against the ADC values taken at the edges of the delay
  // the capture must use, and unlike those of the other delay
  task cfg_edge_raw(string what, int frame, int used, int other);
    int        raw_size = cap_depth + CAP_RAW_EXTRA;
    int        first[2] = '{0, raw_size - EDGE_RAW_ENDS};
    int        wrong = 0;
    int        alike = 0;
    int        index;
    bit        valid;
    bit [31:0] expected;
    bit [31:0] words[];
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, {what, " stop"});
    for (int end_index = 0; end_index < 2; end_index++) begin
      capread_burst(CAP_MEM_RAW, first[end_index], EDGE_RAW_ENDS, words);
      foreach (words[offset]) begin
        index = first[end_index] + offset;
        expected = plant.adc_word(raw_taken_edge(frame, used, index), valid);
        if (words[offset] != expected) begin
          wrong++;
          tb_error($sformatf("%s: raw f[%0d] %08x, ADC value taken at edge F+%0d %08x", what,
                             index, words[offset], raw_taken_edge(frame, used, index) - frame,
                             expected));
        end
        if (words[offset] == plant.adc_word(raw_taken_edge(frame, other, index), valid)) alike++;
      end
    end
    if (alike == 2 * EDGE_RAW_ENDS)
      tb_error($sformatf("%s: raw samples equal at PLANT_DELAY %0d and %0d, so they tell nothing",
                         what, used, other));
    if (wrong == 0)
      figure({"cfg_edge raw ", what}, $sformatf(
             "f[0..%0d] and f[%0d..%0d] taken from edge F+%0d, PLANT_DELAY %0d",
             EDGE_RAW_ENDS - 1, raw_size - EDGE_RAW_ENDS, raw_size - 1,
             raw_taken_edge(frame, used, 0) - frame, used));
  endtask

  // One capture with the case's write, and STATE read back to back around the
  // change from 2 to 3. Phase 0 places a read on the cycle that must first
  // show 3, and phase 1 one on the cycle before it. The change lies after
  // edge F + low and at or before edge F + high.
  task cfg_edge_case(int index, int phase, output int low, output int high);
    int        frame_length = 1 << frame_log2;
    int        used = cfg_edge_used(index);
    int        other = cfg_edge_other(index);
    int        frame;
    int        lead;
    int        target;
    int        change;
    int        first_done;
    int        state;
    bit        placed = 1'b1;
    bit [31:0] value;
    string     what = $sformatf("%s, phase %0d", cfg_edge_name(index), phase);
    low = EDGE_UNSEEN;
    high = EDGE_UNSEEN;
    frame = (edge_now() / frame_length + 2) * frame_length;
    run_until(frame - frame_length / 2);
    adapt_enable(1'b1);
    run_until(frame - frame_length / 4);
    measure_call_lead(lead);

    // STATE, the CAP_CFG write or a read of it, STATE
    target = frame + edge_write_at[index];
    transfer_at(1'b0, REG_STATE, '0, target - EDGE_READ_SPACING, lead, what, value);
    note_state(value, master.done_edge);
    if (int'(value[STATE_ENGINE+:4]) != ENGINE_WAIT)
      tb_error($sformatf("%s: STATE.ENGINE %0d at edge F+%0d, expected 1 before the capture",
                         what, value[STATE_ENGINE+:4], master.done_edge - EDGE_READ_SAMPLE - frame));
    if (edge_written[index] == EDGE_NO_WRITE) begin
      transfer_at(1'b0, REG_CAP_CFG, '0, target, lead, what, value);
      if (value != 32'(PLANT_DELAY_RESET))
        tb_error($sformatf("%s: CAP_CFG reads %08x, written %08x", what, value,
                           PLANT_DELAY_RESET));
    end else begin
      transfer_at(1'b1, REG_CAP_CFG, 32'(edge_written[index]), target, lead, what, value);
      if (master.done_edge == target) begin
        cover_hit($sformatf("PLANT_DELAY written at F+%0d", edge_write_at[index]));
        if (edge_written[index] == EDGE_DELAY_MIN || edge_written[index] == EDGE_DELAY_MAX)
          cover_hit($sformatf("PLANT_DELAY %0d written at F+%0d", edge_written[index],
                              edge_write_at[index]));
      end
    end
    transfer_at(1'b0, REG_STATE, '0, target + EDGE_READ_SPACING, lead, what, value);
    note_state(value, master.done_edge);
    if (int'(value[STATE_ENGINE+:4]) != ENGINE_CAPTURE)
      tb_error($sformatf("%s: STATE.ENGINE %0d at edge F+%0d, expected 2 from edge F+%0d", what,
                         value[STATE_ENGINE+:4], master.done_edge - EDGE_READ_SAMPLE - frame,
                         CAP_FRAME_LEAD));

    // STATE shows 3 from the cycle after the last raw sample, which starts at
    // the edge that takes that sample
    change = raw_taken_edge(0, used, cap_depth + CAP_RAW_EXTRA - 1);
    first_done = frame + change + EDGE_READ_SAMPLE - phase - EDGE_READ_SPACING * EDGE_POLL_READS;
    for (int read = 0; read <= 2 * EDGE_POLL_READS && placed; read++) begin
      transfer_at(1'b0, REG_STATE, '0, first_done + EDGE_READ_SPACING * read, lead, what, value);
      placed = master.done_edge == first_done + EDGE_READ_SPACING * read;
      note_state(value, master.done_edge);
      state = int'(value[STATE_ENGINE+:4]);
      if (state == ENGINE_CAPTURE) low = master.done_edge - EDGE_READ_SAMPLE - frame;
      else begin
        if (state == ENGINE_ALIGN) high = master.done_edge - EDGE_READ_SAMPLE - frame;
        else
          tb_error($sformatf("%s: STATE.ENGINE %0d at edge F+%0d during the capture", what, state,
                             master.done_edge - EDGE_READ_SAMPLE - frame));
        break;
      end
    end

    figure($sformatf("cfg_edge %s", what), $sformatf(
           "PLANT_DELAY %0d, last raw sample f[%0d] taken at edge F+%0d, STATE 2 up to edge F+%0d, 3 from edge F+%0d",
           used, cap_depth + CAP_RAW_EXTRA - 1, change, low, high));
    if (!placed) return;
    if (low == EDGE_UNSEEN && high != EDGE_UNSEEN)
      tb_error($sformatf("%s: STATE.ENGINE already 3 at edge F+%0d, the last raw sample of PLANT_DELAY %0d is taken at edge F+%0d",
                         what, high, used, change));
    else if (high == EDGE_UNSEEN)
      tb_error($sformatf("%s: STATE.ENGINE still 2 at edge F+%0d, the last raw sample of PLANT_DELAY %0d is taken at edge F+%0d",
                         what, low, used, change));
    else if (low >= change || high < change)
      tb_error($sformatf("%s: STATE.ENGINE 2 at edge F+%0d and 3 at edge F+%0d, the last raw sample of PLANT_DELAY %0d is taken at edge F+%0d",
                         what, low, high, used, change));
    if (phase == 0) cfg_edge_raw(what, frame, used, other);
  endtask

  task test_adapt_cfg_edge();
    int low[EDGE_PHASES];
    int high[EDGE_PHASES];
    int latest_two;
    int earliest_three;
    if ($test$plusargs("DELAY_ENDS")) begin
      edge_written = EDGE_ENDS_WRITTEN;
      edge_write_at = EDGE_ENDS_WRITE_AT;
    end
    cfg_edge_setup();
    for (int index = 0; index < EDGE_CASES; index++) begin
      for (int phase = 0; phase < EDGE_PHASES; phase++) begin
        cfg_edge_segment(index == 0 && phase == 0);
        cfg_edge_case(index, phase, low[phase], high[phase]);
      end

      // both phases together
      latest_two = EDGE_UNSEEN;
      earliest_three = EDGE_UNSEEN;
      for (int phase = 0; phase < EDGE_PHASES; phase++) begin
        if (low[phase] != EDGE_UNSEEN && (latest_two == EDGE_UNSEEN || low[phase] > latest_two))
          latest_two = low[phase];
        if (high[phase] != EDGE_UNSEEN &&
            (earliest_three == EDGE_UNSEEN || high[phase] < earliest_three))
          earliest_three = high[phase];
      end
      figure($sformatf("cfg_edge %s", cfg_edge_name(index)), $sformatf(
             "STATE.ENGINE 3 from an edge after F+%0d and at or before F+%0d, due at F+%0d",
             latest_two, earliest_three,
             raw_taken_edge(0, cfg_edge_used(index), cap_depth + CAP_RAW_EXTRA - 1)));
    end
  endtask

  // ==========================================================================
  // adapt_drain_edge: mode change first seen at the end of recording
  // ==========================================================================
  localparam int DRAIN_MAX_CYCLES = 1200000;
  localparam int DRAIN_POLL_READS = 8;       // reads each side of the CTRL write
  localparam int DRAIN_ADAPT_OFF  = 0;
  localparam int DRAIN_BYPASS_ON  = 1;
  localparam int DRAIN_KINDS      = 2;
  localparam int DRAIN_OFFSETS    = 4;

  // Edges from the edge that takes the last raw sample to the edge that
  // completes the CTRL write. The sequencer first sees the new value at the
  // edge after the write.
  localparam int DRAIN_WRITE_AT[DRAIN_OFFSETS] = '{-2, -1, 0, 1};

  // Cover name of a case, with E the edge that takes the last raw sample
  function string drain_case_name(int kind, int offset);
    int    seen = DRAIN_WRITE_AT[offset] + EDGE_TAKEN;
    string change = "ADAPT_EN cleared";
    string edge_name = "E";
    if (kind == DRAIN_BYPASS_ON) change = "bypass entered";
    if (seen > 0) edge_name = $sformatf("E+%0d", seen);
    if (seen < 0) edge_name = $sformatf("E-%0d", -seen);
    return $sformatf("%s, first seen at %s", change, edge_name);
  endfunction

  // One STATE read near edge E. Reads of cycles before E must show the
  // capture, the first read from E on the alignment, and later ones the
  // alignment or idle.
  task drain_state(bit [31:0] value, int frame, int change, string what, inout int low,
                   inout int high, inout int first_state);
    int sampled = master.done_edge - EDGE_READ_SAMPLE - frame;
    int state = int'(value[STATE_ENGINE+:4]);
    note_state(value, master.done_edge);
    if (sampled < change) begin
      low = sampled;
      if (state != ENGINE_CAPTURE)
        tb_error($sformatf("%s: STATE.ENGINE %0d at edge F+%0d, expected 2 until the last raw sample at F+%0d",
                           what, state, sampled, change));
    end else if (high == EDGE_UNSEEN) begin
      high = sampled;
      first_state = state;
      if (state != ENGINE_ALIGN)
        tb_error($sformatf("%s: STATE.ENGINE %0d at edge F+%0d, expected 3 from the last raw sample at F+%0d",
                           what, state, sampled, change));
    end else if (state != ENGINE_ALIGN && state != ENGINE_IDLE)
      tb_error($sformatf("%s: STATE.ENGINE %0d at edge F+%0d, expected 3 or idle after the mode change",
                         what, state, sampled));
  endtask

  // Gram and discarded captures leave the results registers at reset
  task drain_result(bit [11:0] addr, string register, string what);
    bit [31:0] value;
    reg_read(addr, value);
    if (value != 0)
      tb_error($sformatf("%s: %s %08x after a discarded Gram capture, expected its reset value 0",
                         what, register, value));
  endtask

  // One STEP_ONLY Gram capture of frame start F and a CTRL write placed
  // against edge E. STATE is read back to back up to the write and from
  // the write on. Phase 1 moves the reads after the write by one edge, so
  // the two runs of a case together read both cycles that follow it.
  task drain_edge_case(int kind, int offset, int phase);
    int        frame_length = 1 << frame_log2;
    int        last_raw = cap_depth + CAP_RAW_EXTRA - 1;
    int        entries[ENGINE_STATES];
    int        rejects[REASON_GAIN+1];
    int        frame;
    int        lead;
    int        change;
    int        written;
    int        first_done;
    int        low = EDGE_UNSEEN;
    int        high = EDGE_UNSEEN;
    int        first_state = EDGE_UNSEEN;
    bit [31:0] next;
    bit [31:0] value;
    bit [31:0] stat;
    bit [31:0] ginv;
    bit [31:0] delay;
    string     name = drain_case_name(kind, offset);
    string     what = $sformatf("%s, phase %0d", name, phase);

    frame = (edge_now() / frame_length + 2) * frame_length;
    run_until(frame - frame_length / 2);
    adapt_enable(1'b0, 1'b1);
    run_until(frame - frame_length / 4);
    measure_call_lead(lead);
    change = raw_taken_edge(0, PLANT_DELAY_RESET, last_raw);
    written = frame + change + DRAIN_WRITE_AT[offset];

    // STATE up to the write
    first_done = written - EDGE_READ_SPACING * DRAIN_POLL_READS;
    for (int read = 0; read < DRAIN_POLL_READS; read++) begin
      transfer_at(1'b0, REG_STATE, '0, first_done + EDGE_READ_SPACING * read, lead, what, value);
      drain_state(value, frame, change, what, low, high, first_state);
    end

    // mode change
    next = ctrl;
    if (kind == DRAIN_ADAPT_OFF) next[CTRL_ADAPT_EN] = 1'b0;
    else next[CTRL_DPD_BYPASS] = 1'b1;
    mode_change_edge = written;
    transfer_at(1'b1, REG_CTRL, next, written, lead, what, value);
    if (master.done_edge == written) cover_hit(name);

    // STATE from the write on
    first_done = written + EDGE_READ_SPACING + phase;
    for (int read = 0; read < DRAIN_POLL_READS; read++) begin
      transfer_at(1'b0, REG_STATE, '0, first_done + EDGE_READ_SPACING * read, lead, what, value);
      drain_state(value, frame, change, what, low, high, first_state);
    end
    figure($sformatf("drain_edge %s", what), $sformatf(
           "CTRL written at edge F+%0d, last raw sample taken at edge F+%0d, STATE 2 up to edge F+%0d, %0d at edge F+%0d",
           written - frame, change, low, first_state, high));

    // the alignment completes, then idle with no Newton step
    entries = engine_entries;
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, {what, " drain"});
    if (engine != ENGINE_IDLE) return;
    figure($sformatf("drain_edge %s drain", what), $sformatf(
           "idle first read at edge F+%0d, %0d edges after the last raw sample",
           engine_entry_edge - frame, engine_entry_edge - frame - change));
    poll_for(QUIET_FRAMES << frame_log2);
    if (engine != ENGINE_IDLE)
      tb_error($sformatf("%s: STATE.ENGINE %0d after the drain, expected idle", what, engine));
    for (int index = 0; index < ENGINE_STATES; index++)
      if (index != ENGINE_IDLE && engine_entries[index] != entries[index])
        tb_error($sformatf("%s: STATE.ENGINE %0d entered after the mode change", what, index));
    if (state_word[STATE_TRIAL] || state_word[STATE_COEF_ACTIVE] || state_word[STATE_COEF_COMMIT])
      tb_error($sformatf("%s: STATE %08x, expected bank 0 active and committed with no trial",
                         what, state_word));

    // The iteration is abandoned with no trial active, so nothing finishes
    // and nothing is restored
    expect_count(CNT_ITER, 0, {what, ": ITER"});
    expect_count(CNT_ACCEPT, 0, {what, ": ACCEPT"});
    expect_count(CNT_ROLLBACK, 0, {what, ": ROLLBACK"});
    expect_count(CNT_RESTORE, 0, {what, ": RESTORE"});
    expect_count(CNT_SOLVE_FAIL, 0, {what, ": SOLVE_FAIL"});
    expect_count(CNT_REJ_BYPASS, 0, {what, ": REJ_BYPASS"});
    expect_status(ST_ITER_DONE, 1'b0, "ITER_DONE");
    expect_status(ST_ACCEPT, 1'b0, "ACCEPT");
    expect_status(ST_ROLLBACK, 1'b0, "ROLLBACK");
    expect_status(ST_SOLVE_FAIL, 1'b0, "SOLVE_FAIL");
    reg_read(REG_ADP_STAT, stat);
    if (stat[STAT_HALVINGS+:4] != 0)
      tb_error($sformatf("%s: h is %0d with no rollback", what, stat[STAT_HALVINGS+:4]));
    drain_result(REG_ADP_EREF, "ADP_EREF", what);
    drain_result(REG_ADP_ETRIAL, "ADP_ETRIAL", what);
    drain_result(REG_ADP_PREF, "ADP_PREF", what);
    drain_result(REG_ADP_PTRIAL, "ADP_PTRIAL", what);

    // no candidate written into bank 1, which reset left at zero
    for (int order = 1; order <= dpd_order; order++)
      for (int tap = 0; tap < dpd_memory; tap++) begin
        reg_read(coef_addr(1, order, tap), value);
        if (value != 0)
          tb_error($sformatf("%s: bank 1 a[%0d][%0d] %08x, expected 0 with no Newton step", what,
                             order, tap, value));
      end

    // gain and delay of the discarded capture, recorded only
    for (int reason = REASON_CLIP; reason <= REASON_GAIN; reason++)
      read_count(CNT_REJ_CLIP + reason - REASON_CLIP, rejects[reason]);
    reg_read(REG_ADP_GINV, ginv);
    reg_read(REG_ADP_DELAY, delay);
    figure($sformatf("drain_edge %s results", what), $sformatf(
           "ADP_STAT %08x, ADP_GINV %08x, ADP_DELAY %0d/256, rejections CLIP %0d GAP %0d UFLOW %0d CORR %0d GAIN %0d",
           stat, ginv, shortint'(delay[15:0]), rejects[REASON_CLIP], rejects[REASON_GAP],
           rejects[REASON_UFLOW], rejects[REASON_CORR], rejects[REASON_GAIN]));

    // the capture ran to its last raw sample
    if (phase == 0) cfg_edge_raw(what, frame, PLANT_DELAY_RESET, EDGE_WRITTEN[0]);
  endtask

  task test_adapt_drain_edge();
    bit first = 1'b1;
    cfg_edge_setup();
    if (!$test$plusargs("MAX_CYCLES=")) max_cycles = DRAIN_MAX_CYCLES;
    for (int kind = 0; kind < DRAIN_KINDS; kind++)
      for (int offset = 0; offset < DRAIN_OFFSETS; offset++)
        for (int phase = 0; phase < EDGE_PHASES; phase++) begin
          if (finished) return;
          cfg_edge_segment(first);
          first = 1'b0;
          drain_edge_case(kind, offset, phase);
        end
  endtask

  // ==========================================================================
  // adapt_gap_corr: late gap and late clipping with the peak at the lag edge
  // ==========================================================================
  localparam int  LATE_FRAME_LOG2      = 10;
  localparam int  LATE_SLOTS           = 15000;
  localparam int  LATE_CYCLES          = 600000;
  localparam int  LATE_CLIP_LIMIT      = 1;
  localparam real LATE_OVERDRIVE       = 40.0;    // receiver gain factor, so every sample clips
  localparam int  LATE_FIRST           = 82;      // first disturbed raw index, less CAP_DEPTH
  localparam int  LATE_BEYOND          = 8;       // disturbed edges after the raw window
  localparam int  LATE_LEAD            = 64;      // edges from the last poll to the overdrive
  localparam int  LATE_CORR_REACH      = 1102;    // last raw index the coarse sums read
  localparam int  LATE_LEAVE_SLACK     = 2;       // edges, a STATE read against the state change
  localparam int  LATE_MATCH_SAMPLES   = 64;      // raw words read back to place the captures
  localparam int  LATE_CAPTURES        = 4;
  localparam int  LATE_DISTURBANCE[LATE_CAPTURES] = '{REASON_GAP, REASON_NONE, REASON_CLIP,
                                                      REASON_NONE};
  localparam int  LATE_PLANNED[LATE_CAPTURES] = '{REASON_GAP, REASON_CORR, REASON_CLIP,
                                                  REASON_CORR};

  int        late_entries;
  int        late_counts[REASON_GAIN+1];
  int        late_frame[LATE_CAPTURES];
  int        late_seen[LATE_CAPTURES];
  int        late_left[LATE_CAPTURES];
  int        late_corr_min;
  bit [31:0] late_raw[];

  // ADC edge of f[0] of the capture of a frame start, before the raw offset
  function int late_raw_start(int frame);
    return frame + CAP_FRAME_LEAD + CAP_ACT_TO_DAC - CAP_RAW_LEAD + plant_delay;
  endfunction

  // Coarse correlation of section 7.2, step 1, from the input slots and the
  // ADC history, with f[0] at edge first
  function void late_correlation(int frame, int first, output int peak, output real margin,
                                 output real ratio);
    real magnitude[PASSES_COARSE_LAGS];
    real energy_u = 0.0;
    real energy_f = 0.0;
    bit  valid;
    peak = 0;
    for (int l = 0; l < PASSES_COARSE_LAGS; l++) begin
      real sum_re = 0.0;
      real sum_im = 0.0;
      for (int n = CAP_HISTORY; n < CAP_HISTORY + PASSES_COARSE_SPAN; n++) begin
        real       ur = real'(monitor.slot_i[frame+n]);
        real       ui = real'(monitor.slot_q[frame+n]);
        bit [31:0] word = plant.adc_word(first + n + 8 + l, valid);
        sum_re += ur * word_re(word) + ui * word_im(word);
        sum_im += ur * word_im(word) - ui * word_re(word);
      end
      magnitude[l] = $sqrt(sum_re * sum_re + sum_im * sum_im);
      if (magnitude[l] > magnitude[peak]) peak = l;
    end
    margin = 1.0;
    for (int l = 0; l < PASSES_COARSE_LAGS; l++)
      if (l != peak && magnitude[peak] > 0.0 &&
          (magnitude[peak] - magnitude[l]) / magnitude[peak] < margin)
        margin = (magnitude[peak] - magnitude[l]) / magnitude[peak];
    for (int n = CAP_HISTORY; n < CAP_HISTORY + PASSES_COARSE_SPAN; n++) begin
      bit [31:0] word = plant.adc_word(first + n + 8 + peak, valid);
      energy_u += real'(monitor.slot_i[frame+n]) ** 2 + real'(monitor.slot_q[frame+n]) ** 2;
      energy_f += word_re(word) ** 2 + word_im(word) ** 2;
    end
    ratio = (energy_u * energy_f > 0.0) ? magnitude[peak] ** 2 / (energy_u * energy_f) : 0.0;
  endfunction

  // Reason a capture must report: the lowest of CLIP, GAP and CORR that
  // applies to its raw window, f[0] at edge first. UFLOW and BYPASS cannot
  // apply, because the input has no gap and DPD bypass stays clear.
  function int late_expected(int index, int first, output bit corr, output bit decided,
                            output string detail);
    int  invalid = 0;
    int  clipped = 0;
    int  earliest = OPEN_END;
    int  peak;
    real margin;
    real ratio;
    real limit = real'(late_corr_min) / 65536.0;
    bit  valid;

    for (int j = 0; j < cap_depth + CAP_RAW_EXTRA; j++) begin
      bit [31:0] word = plant.adc_word(first + j, valid);
      shortint   adc_i = shortint'(word[15:0]);
      shortint   adc_q = shortint'(word[31:16]);
      bit        clip = valid && (adc_i == ADC_MAX || adc_i == ADC_MIN || adc_q == ADC_MAX ||
                                  adc_q == ADC_MIN);
      if (!valid) invalid++;
      if (clip) clipped++;
      if ((!valid || clip) && earliest == OPEN_END) earliest = j;
    end

    late_correlation(late_frame[index], first, peak, margin, ratio);
    corr = peak == 0 || peak == PASSES_COARSE_LAGS - 1 || ratio < limit;
    decided = margin >= PASSES_DECISIVE_PEAK &&
              (ratio - limit > PASSES_DECISIVE_PEAK * limit ||
               limit - ratio > PASSES_DECISIVE_PEAK * limit);
    detail = $sformatf({"%0d invalid and %0d clipped raw samples from index %0d, peak at lag ",
                        "%0d by %0.4f, |c|^2 ratio %0.3f"}, invalid, clipped,
                       earliest == OPEN_END ? -1 : earliest, peak, margin, ratio);
    if (earliest != OPEN_END && earliest <= LATE_CORR_REACH) decided = 1'b0;
    if (clipped > LATE_CLIP_LIMIT) return REASON_CLIP;
    if (invalid > 0) return REASON_GAP;
    if (corr) return REASON_CORR;
    return REASON_NONE;
  endfunction

  // The next Gram capture, with a gap or clipping from raw index
  // CAP_DEPTH + LATE_FIRST past the end of its window, or undisturbed. The
  // engine is polled until it leaves the capture, to show when it did.
  task late_capture(int index);
    int    frame_length = 1 << frame_log2;
    int    kind = LATE_DISTURBANCE[index];
    int    deadline = edge_now() + ITERATION_TIMEOUT;
    int    first;
    int    last;
    int    disturb;
    string what = $sformatf("adapt_gap_corr capture %0d", index);

    poll_state();
    while (engine != ENGINE_CAPTURE || engine_entries[ENGINE_CAPTURE] == late_entries) begin
      if (edge_now() > deadline) begin
        end_test($sformatf("%s: no capture by edge %0d", what, deadline));
        return;
      end
      run_slots(STATE_POLL);
      poll_state();
    end
    late_entries = engine_entries[ENGINE_CAPTURE];
    late_frame[index] = ((engine_entry_edge - CAP_FRAME_LEAD) / frame_length) * frame_length;
    first = late_raw_start(late_frame[index]);
    last = first + cap_depth + CAP_RAW_EXTRA - 1;
    disturb = first + cap_depth + LATE_FIRST;
    if (edge_now() + LATE_LEAD >= disturb) begin
      end_test($sformatf("%s: seen at edge %0d, too late for the disturbance at edge %0d", what,
                         edge_now(), disturb));
      return;
    end
    if (kind == REASON_GAP) begin
      plant.receiver.gap_from = disturb;
      plant.receiver.gap_to = last + 1 + LATE_BEYOND;
    end

    while (engine == ENGINE_CAPTURE && edge_now() < deadline) begin
      if (kind == REASON_CLIP && !plant.receiver.overdrive && edge_now() >= disturb - LATE_LEAD)
      begin
        run_until(disturb - 1);
        plant.receiver.overdrive = 1'b1;
      end
      run_slots(STATE_POLL);
      poll_state();
    end
    late_left[index] = engine_entry_edge;
    run_until(last + 1 + LATE_BEYOND);
    plant.receiver.overdrive = 1'b0;
    plant.receiver.gap_from = -1;
    plant.receiver.gap_to = -1;
  endtask

  // One rejection counted, by exactly one reason, with no Gram build and no
  // ITER advance, and the results of no accepted capture written
  task late_rejection(int index);
    int        later[REASON_GAIN+1];
    int        moved = 0;
    int        reason = REASON_NONE;
    int        deadline = edge_now() + ITERATION_TIMEOUT;
    bit [31:0] stat;
    string     what = $sformatf("adapt_gap_corr capture %0d", index);

    while (moved == 0 && edge_now() < deadline && error_count == 0) begin
      poll_for(STATE_POLL * 4);
      read_rejects(later);
      moved = 0;
      for (int r = REASON_CLIP; r <= REASON_GAIN; r++) moved += later[r] - late_counts[r];
    end
    if (moved == 0) begin
      end_test($sformatf("%s: not rejected", what));
      return;
    end

    // a second counter would move within the counter latency
    poll_for(COUNT_LATENCY);
    read_rejects(later);
    for (int r = REASON_CLIP; r <= REASON_GAIN; r++) begin
      if (later[r] == late_counts[r]) continue;
      if (later[r] == late_counts[r] + 1 && reason == REASON_NONE) reason = r;
      else tb_error($sformatf("%s: reject counter of reason %0d moved from %0d to %0d", what, r,
                              late_counts[r], later[r]));
    end
    late_seen[index] = reason;
    reg_read(REG_ADP_STAT, stat);
    if (stat[STAT_REASON+:4] != reason)
      tb_error($sformatf("%s: ADP_STAT reason %0d, the counter of reason %0d moved", what,
                         stat[STAT_REASON+:4], reason));
    expect_status(ST_CAP_REJECT, 1'b1, {what, " CAP_REJECT"});
    expect_count(CNT_ITER, 0, {what, " ITER"});
    expect_status(ST_ITER_DONE, 1'b0, {what, " ITER_DONE"});
    if (engine_entries[ENGINE_GRAM] != 0) tb_error($sformatf("%s: Gram build seen", what));
    if (state_word[STATE_TRIAL]) tb_error($sformatf("%s: trial swapped in", what));
    read_kept(what);
    late_counts = later;
    reg_write(REG_STATUS, 32'h1 << ST_CAP_REJECT);
  endtask

  // The raw memory still holds the last capture, which gives the offset of
  // every raw window against the ADC history
  task late_offset(output int offset);
    int frame_length = 1 << frame_log2;
    int frame;
    bit valid;
    offset = OPEN_END;
    read_capture(CAP_MEM_RAW, LATE_MATCH_SAMPLES, late_raw);
    for (frame = (edge_now() / frame_length) * frame_length;
         frame >= late_frame[0] && offset == OPEN_END; frame -= frame_length) begin
      for (int shift = -RAW_OFFSET_SEARCH; shift <= RAW_OFFSET_SEARCH; shift++) begin
        bit same = 1'b1;
        foreach (late_raw[j])
          if (late_raw[j] != plant.adc_word(late_raw_start(frame) + shift + j, valid)) begin
            same = 1'b0;
            break;
          end
        if (same) begin
          offset = shift;
          figure("raw_offset", $sformatf("%0d edges after the nominal cycle, frame start %0d",
                                         shift, frame));
          break;
        end
      end
    end
  endtask

  // CAP_CFG sets PLANT_DELAY 98, which puts the correlation peak beyond lag
  // 63, and CLIP_LIMIT. Four Gram captures in turn: a gap over the last raw
  // samples, none, clipping over them, none. Every disturbed sample lies past
  // the last one the coarse correlation reads.
  task test_adapt_gap_corr();
    int        later[REASON_GAIN+1];
    int        offset;
    int        expected;
    int        last;
    bit        corr;
    bit        decided;
    bit [31:0] qual;
    string     detail;
    plant_delay = REJECT_PLANT_DELAY;
    adapt_setup(LATE_SLOTS, LATE_CYCLES);
    reg_write(REG_FRAME, 32'(LATE_FRAME_LOG2));
    reg_write(REG_CAP_CFG, {16'(LATE_CLIP_LIMIT), 16'(plant_delay)});
    reg_read(REG_CAP_QUAL, qual);
    late_corr_min = int'(qual[15:0]);
    plant.receiver.overdrive_gain = LATE_OVERDRIVE;
    run_until(1000);

    read_rejects(late_counts);
    late_entries = engine_entries[ENGINE_CAPTURE];
    adapt_enable(1'b0, 1'b1);
    for (int index = 0; index < LATE_CAPTURES && error_count == 0; index++) begin
      late_capture(index);
      late_rejection(index);
    end
    if (error_count != 0) return;

    // a capture running at the clear is finished and may add a CORR rejection
    adapt_disable();
    wait_engine(ENGINE_IDLE, ITERATION_TIMEOUT, "adapt_gap_corr stop");
    poll_for(COUNT_LATENCY);
    read_rejects(later);
    for (int r = REASON_CLIP; r <= REASON_GAIN; r++)
      if (r != REASON_CORR && later[r] != late_counts[r])
        tb_error($sformatf("reject counter of reason %0d moved from %0d to %0d at the stop", r,
                           late_counts[r], later[r]));
    expect_count(CNT_ITER, 0, "ITER after the stop");
    if (engine_entries[ENGINE_GRAM] != 0) tb_error("Gram build seen after the stop");
    read_kept("stop");
    run_slots(2);
    trace_record($sformatf("N %0d reject", edge_now()));

    // each capture against the reason its raw window and input give
    late_offset(offset);
    if (offset == OPEN_END) begin
      end_test("raw memory matches the ADC history at no frame start and offset searched");
      return;
    end
    for (int index = 0; index < LATE_CAPTURES; index++) begin
      expected = late_expected(index, late_raw_start(late_frame[index]) + offset, corr, decided,
                               detail);
      last = late_raw_start(late_frame[index]) + offset + cap_depth + CAP_RAW_EXTRA - 1;
      figure($sformatf("late%0d", index), $sformatf(
             {"frame start %0d, %s, reason %0d seen, %0d expected, state 2 left by edge %0d, ",
              "last raw edge %0d"}, late_frame[index], detail, late_seen[index], expected,
             late_left[index], last));
      if (!corr || !decided || expected != LATE_PLANNED[index]) begin
        end_test($sformatf("capture %0d: stimulus gives reason %0d%s%s, planned %0d: %s", index,
                           expected, corr ? "" : " without CORR", decided ? "" : " (not decided)",
                           LATE_PLANNED[index], detail));
        return;
      end
      if (late_seen[index] != expected)
        tb_error($sformatf("capture %0d of frame start %0d rejected for reason %0d, expected %0d: %s",
                           index, late_frame[index], late_seen[index], expected, detail));
      if (late_left[index] < last - LATE_LEAVE_SLACK)
        tb_error($sformatf("capture %0d left state 2 by edge %0d, before its last raw sample at %0d",
                           index, late_left[index], last));
    end
    if (late_seen[0] == REASON_GAP) cover_hit("late gap with the peak at the lag edge");
    if (late_seen[2] == REASON_CLIP) cover_hit("late clipping with the peak at the lag edge");
  endtask
