// ============================================================================
// vl_tb_fsc_tests.svh : fair-share controller tests, part of class vl_tests
// ============================================================================

  // ==========================================================================
  // Fair sharing: constants
  // ==========================================================================
  localparam int  FSC_FRAME_LOG2    = 12;
  localparam int  FSC_LONG_LOG2     = 13;
  localparam int  FSC_BLOCK         = 1024;     // stream samples generated at a time
  localparam int  FSC_DECIDE        = 2048;     // frame start to decision edge
  localparam int  FSC_SETTLE        = 640;      // frame slots left out of the sums
  localparam int  FSC_POLL          = 48;       // slots between polls
  localparam int  FSC_WEIGHT_ONE    = 16384;
  localparam int  FSC_STEP          = 8;        // WEIGHT_STEP, Q0.8
  localparam int  FSC_FLOOR         = 256;      // SIGNAL_FLOOR
  localparam int  FSC_SHARE_ONE     = 65536;
  localparam int  FSC_SHARE_LSB     = 2;        // SHARE error allowed against exact values
  localparam int  FSC_SETTLED       = 6;        // used frames judged at the end of a run
  localparam int  FSC_TRACKED       = 12;       // used frames of the SHARE tracking figure
  localparam real FSC_SHARE_DB      = 1.0;      // EVM against its share, requirement
  localparam real FSC_TRACK_DB      = 0.5;      // SHARE against the matched filter
  localparam real FSC_PAPR_DB       = 7.0;
  localparam real FSC_OOB_DBC       = -60.0;
  localparam real FSC_SHIFT_DB      = 1.0;      // other carriers across a retune
  localparam int  FSC_CCDF_MIN      = 1000000;  // samples for the 1e-4 point of the long run
  localparam real FSC_CCDF_SIGMA    = 2.0;      // allowance of the shortened run
  localparam int  FSC_TAIL          = 128;      // a pulse reaches this far from its peak
  localparam int  FSC_OOB_SLOTS     = 16384;    // four Welch segments

  // Eight carriers of two widths, QPSK and 16-QAM, budgets from 3 % to 8 %
  localparam real FSC_MHZ[8]        = '{-52.0, -38.0, -22.0, -2.0, 12.0, 29.0, 46.0, 60.0};
  localparam int  FSC_CLASS[8]      = '{1, 1, 2, 1, 1, 2, 1, 1};
  localparam bit  FSC_QAM16[8]      = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1};
  localparam int  FSC_BUDGET[8]     = '{1966, 5243, 2621, 3932, 3277, 4588, 2294, 3932};

  // ==========================================================================
  // Fair sharing: state seen over APB
  // ==========================================================================
  vl_stream  fsc_stream;
  vl_carrier fsc_carrier[$];
  int        fsc_weight[MAX_CARRIERS];
  bit        fsc_in_force[MAX_CARRIERS];
  int        fsc_frame_length;
  int        fsc_thresh;
  int        fsc_thr_step;
  int        fsc_thr_max;
  int        fsc_weight_step;

  // watch of STATE, CFR_EFF and WEIGHT
  bit [31:0] fsc_state;
  bit [31:0] fsc_eff;
  int        fsc_poll_first = -1;
  int        fsc_poll_last = -1;
  int        fsc_decisions;
  int        fsc_applies;
  int        fsc_last_decision = -1;
  int        fsc_prev_decision = -1;
  int        fsc_last_apply = -1;
  int        fsc_raises;
  int        fsc_update_step;
  int        fsc_frame_records;
  bit        fsc_record_frames;
  bit        fsc_watching;

  // WEIGHT_STEP a test expects at one decision, where it differs
  int        fsc_step_decision = -1;
  int        fsc_step_planned;

  // SHARE of each used frame, in order
  int        fsc_share_frame[$];
  bit [31:0] fsc_share_value[$][MAX_CARRIERS];

  // ==========================================================================
  // Setup
  // ==========================================================================
  function int fsc_carriers();
    return (num_carriers < fsc_carrier.size()) ? num_carriers : fsc_carrier.size();
  endfunction

  function real fsc_rate_mhz(int pulse_class);
    return 4.8 * real'(1 << pulse_class);
  endfunction

  // Carriers join the stream and the trace layout. A carrier with no budget
  // record is left out of the share figures of the check.
  function void fsc_add(real mhz, int pulse_class, bit qam16, int budget, real level = 1.0,
                        bit in_share = 1'b1);
    vl_carrier carrier = new(mhz, pulse_class, qam16, budget);
    int        index = fsc_carrier.size();
    carrier.level = level;
    fsc_carrier.push_back(carrier);
    fsc_stream.add(carrier);
    trace.param($sformatf("carrier_%0d", index), $sformatf("%0.3f %0.3f", mhz,
                                                            fsc_rate_mhz(pulse_class)));
    if (in_share) trace.param_int($sformatf("budget_%0d", index), budget);
  endfunction

  function void fsc_add_standard(int count, real rms);
    fsc_stream = new(stimulus_rng, rms);
    for (int c = 0; c < count && c < 8; c++)
      fsc_add(FSC_MHZ[c], FSC_CLASS[c], FSC_QAM16[c], FSC_BUDGET[c]);
  endfunction

  task fsc_start(int slots);
    source.attach(fsc_stream, FSC_BLOCK);
    long_run = 1'b1;
    for (int c = 0; c < MAX_CARRIERS; c++) begin
      fsc_weight[c] = 0;
      fsc_in_force[c] = 1'b0;
    end
    start_test(slots);
  endtask

  task fsc_configure(int log2_frame, int thresh, int window, int weight_step, int thr_step,
                     int thr_max, int floor_level = FSC_FLOOR);
    fsc_frame_length = 1 << log2_frame;
    fsc_weight_step = weight_step;
    fsc_update_step = weight_step;
    fsc_thresh = thresh;
    fsc_thr_step = thr_step;
    fsc_thr_max = thr_max;
    reg_write(REG_FRAME, 32'(log2_frame));
    cfr_cfg = {12'h0, 4'(window), 16'(thresh)};
    reg_write(REG_CFR_CFG, cfr_cfg);
    reg_write(REG_FSC_CFG, {16'(floor_level), 7'h0, 1'b1, 8'(weight_step)});
    reg_write(REG_FSC_THR, {16'(thr_max), 16'(thr_step)});
    write_ctrl_bit(CTRL_CFR_EN, 1'b1);
  endtask

  task fsc_write_carrier(int c, bit enable);
    write_carrier(c, fsc_carrier[c], enable);
  endtask

  function int fsc_next_frame(int edge_num);
    return (edge_num / fsc_frame_length + 1) * fsc_frame_length;
  endfunction

  // Wait until the given number of slots after a frame start
  task fsc_wait_offset(int offset);
    while (edge_now() % fsc_frame_length != offset) @(posedge sys.clk);
  endtask

  // ==========================================================================
  // Weights at a commit
  // ==========================================================================
  // Normalization of the interface specification, section 5.1
  function void fsc_normalize(longint value[MAX_CARRIERS], output int weight[MAX_CARRIERS]);
    longint total = 0;
    for (int c = 0; c < MAX_CARRIERS; c++) total += value[c];
    for (int c = 0; c < MAX_CARRIERS; c++)
      weight[c] = (total == 0) ? 0 : int'((value[c] * FSC_WEIGHT_ONE) / total);
  endfunction

  function void fsc_commit_weights(output int weight[MAX_CARRIERS]);
    longint value[MAX_CARRIERS];
    longint budget_sum = 0;
    longint kept_sum = 0;
    for (int c = 0; c < num_carriers; c++) begin
      if (!sh_cfg[c][0]) continue;
      budget_sum += sh_budget[c][15:0];
      if (fsc_in_force[c]) kept_sum += fsc_weight[c];
    end
    for (int c = 0; c < MAX_CARRIERS; c++) begin
      value[c] = 0;
      if (c >= num_carriers || !sh_cfg[c][0]) continue;
      if (fsc_in_force[c] && kept_sum != 0) value[c] = fsc_weight[c];
      else if (budget_sum != 0) value[c] = (longint'(sh_budget[c][15:0]) * FSC_WEIGHT_ONE) / budget_sum;
    end
    fsc_normalize(value, weight);
  endfunction

  task fsc_read_weights(output int weight[MAX_CARRIERS]);
    bit [31:0] data;
    for (int c = 0; c < MAX_CARRIERS; c++) weight[c] = 0;
    for (int c = 0; c < num_carriers; c++) begin
      reg_read(carrier_addr(c, CAR_WEIGHT), data);
      weight[c] = int'(data[15:0]);
    end
  endtask

  // ==========================================================================
  // Carrier commit with the controller running
  // ==========================================================================
  // The command is given early in a frame, when no update can apply before the
  // next frame start, so that the weights read after it are those in force.
  // It then applies at the next frame start unless the pulse takes longer than
  // the specification allows. A decided update is discarded by the command.
  task fsc_commit(output int frame_start, input bit expect_discard = 1'b0);
    int        command_edge;
    int        applied;
    int        expected[MAX_CARRIERS];
    bit        new_valid = any_carrier_enabled();
    bit        old_bank;
    bit        pend_before;
    bit [31:0] state;
    bit [31:0] eff;

    reg_read(REG_STATE, state);
    pend_before = state[STATE_UPDATE_PEND];
    reg_read(REG_CFR_EFF, eff);
    old_bank = eff[EFF_BANK];
    if (expect_discard && !pend_before)
      tb_error($sformatf("edge %0d: no update pending before the commit", master.done_edge));

    reg_write(REG_CMD, 32'h1 << CMD_COMMIT);
    command_edge = master.done_edge;
    commit_pending = 1'b1;
    if (new_valid) monitor.exact_close(command_edge - FSC_TAIL);
    fsc_read_weights(fsc_weight);
    fsc_commit_weights(expected);
    tb_note($sformatf("commit issued at edge %0d, UPDATE_PEND %0d before it", command_edge,
                      pend_before));

    fsc_commit_wait(command_edge, command_edge + COMMIT_READY_SLOTS + 2 * fsc_frame_length, "",
                    applied);
    if (applied < 0) return;
    frame_start = applied;
    if (frame_start != fsc_next_frame(command_edge))
      tb_error($sformatf("commit issued at edge %0d applied at frame start %0d, expected %0d",
                         command_edge, frame_start, fsc_next_frame(command_edge)));
    if (pend_before) cover_hit("commit discards a pending update");
    tb_note($sformatf("commit applied at frame start %0d", frame_start));

    // registers, weights and bank in force
    fsc_commit_readback("", 1'b0, expected, eff);
    if (eff[EFF_BANK] == old_bank)
      tb_error($sformatf("pulse bank %0d still in force after the commit", old_bank));
    if (eff[EFF_VALID] != new_valid || eff[EFF_ACTIVE] != new_valid)
      tb_error($sformatf("CFR_EFF %08x after a commit with %0s carrier enabled", eff,
                         new_valid ? "a" : "no"));
    fsc_check_threshold(eff, "after the commit");
    pulse_bank = eff[EFF_BANK];
    pulse_valid = new_valid;
    fsc_commit_record(frame_start, eff, state);
    if (state[STATE_PULSE_VALID] != new_valid || state[STATE_PULSE_BANK] != eff[EFF_BANK])
      tb_error($sformatf("STATE %08x disagrees with CFR_EFF %08x after the commit", state, eff));
    if (state[STATE_UPDATE_PEND])
      tb_error($sformatf("edge %0d: UPDATE_PEND set right after the commit applied",
                         master.done_edge));
    if (!new_valid) monitor.exact_open(frame_start + FSC_TAIL);
  endtask

  // ==========================================================================
  // Commit steps after the command write
  // ==========================================================================
  // The plain commit above and the parts of fsc_commit_edge share these. A
  // part names itself in what, and also checks and clears STATUS.THR_RAISED.
  // A plain commit passes an empty what and counts the weight covers.

  // Polls STATE until the commit issued at command_edge applies, no later
  // than edge limit. Returns the frame start it applied at, or -1 after an
  // abort or a time-out.
  task fsc_commit_wait(int command_edge, int limit, string what, output int frame_start);
    int        apply_edge = -1;
    bit [31:0] state;

    frame_start = -1;
    while (apply_edge < 0) begin
      reg_read(REG_STATE, state);
      if (master.aborted) return;
      if (state[STATE_COMMIT_PEND] && state[STATE_UPDATE_PEND])
        tb_error($sformatf("edge %0d: UPDATE_PEND set while a commit is pending",
                           master.done_edge));
      if (!state[STATE_COMMIT_PEND]) apply_edge = master.done_edge;
      else if (master.done_edge > limit) begin
        tb_error($sformatf("%scommit issued at edge %0d not applied by edge %0d",
                           what == "" ? "" : {what, ": "}, command_edge, master.done_edge));
        return;
      end else run_slots(test_rng.range(8, 24));
    end
    frame_start = (apply_edge / fsc_frame_length) * fsc_frame_length;
    commit_pending = 1'b0;
  endtask

  // STATUS, active carrier registers and weights after the commit applied,
  // and CFR_EFF for the caller to check
  task fsc_commit_readback(string what, bit raised, int expected[MAX_CARRIERS],
                           output bit [31:0] eff);
    int seen[MAX_CARRIERS];
    bit plain = (what == "");

    reg_check(REG_STATUS, 32'h1 << ST_COMMIT_DONE, 32'h1 << ST_COMMIT_DONE, "COMMIT_DONE");
    if (plain) begin
      reg_write(REG_STATUS, 32'h1 << ST_COMMIT_DONE);
    end else begin
      reg_check(REG_STATUS, 32'(raised) << ST_THR_RAISED, 32'h1 << ST_THR_RAISED,
                {"THR_RAISED ", what});
      reg_write(REG_STATUS, (32'h1 << ST_COMMIT_DONE) | (32'h1 << ST_THR_RAISED));
    end

    fsc_read_weights(seen);
    for (int c = 0; c < num_carriers; c++) begin
      reg_check(carrier_addr(c, CAR_ACT_FREQ), sh_freq[c], '1, "ACT_FREQ");
      reg_check(carrier_addr(c, CAR_ACT_CFG), sh_cfg[c], '1, "ACT_CFG");
      reg_check(carrier_addr(c, CAR_ACT_BUDGET), sh_budget[c], '1, "ACT_BUDGET");
      if (seen[c] != expected[c]) begin
        if (plain)
          tb_error($sformatf("carrier %0d WEIGHT %0d after the commit, expected %0d (was %0d, %s)",
                             c, seen[c], expected[c], fsc_weight[c],
                             !sh_cfg[c][0] ? "disabled" :
                             fsc_in_force[c] ? "kept" : "seeded"));
        else
          tb_error($sformatf("%s: carrier %0d WEIGHT %0d after the commit, expected %0d", what,
                             c, seen[c], expected[c]));
      end else if (plain && sh_cfg[c][0]) begin
        cover_hit(fsc_in_force[c] ? "weight kept at a commit" : "weight seeded at a commit");
      end
      fsc_in_force[c] = sh_cfg[c][0];
      fsc_weight[c] = seen[c];
    end
    reg_read(REG_CFR_EFF, eff);
  endtask

  // STATE after the commit applied, and the state that the polls start from
  task fsc_commit_record(int frame_start, bit [31:0] eff, output bit [31:0] state);
    reg_read(REG_STATE, state);
    fsc_eff = eff;
    fsc_state = state;
    fsc_last_apply = frame_start;
    fsc_poll_first = edge_now();
    fsc_poll_last = edge_now();
  endtask

  // The threshold in force is THRESH plus a whole number of steps, at most THR_MAX
  function void fsc_check_threshold(bit [31:0] eff, string when);
    int in_force = int'(eff[15:0]);
    int offset = in_force - fsc_thresh;
    if (eff[19:16] != cfr_cfg[19:16])
      tb_error($sformatf("CFR_EFF window %0d %s, expected %0d", eff[19:16], when, cfr_cfg[19:16]));
    if (offset < 0 || (fsc_thr_step == 0 && offset != 0) ||
        (fsc_thr_step != 0 && offset % fsc_thr_step != 0) || (offset > 0 && in_force > fsc_thr_max))
      tb_error($sformatf("threshold in force %0d %s, THRESH %0d THR_STEP %0d THR_MAX %0d",
                         in_force, when, fsc_thresh, fsc_thr_step, fsc_thr_max));
  endfunction

  // ==========================================================================
  // Update watch
  // ==========================================================================
  // Every change seen between two polls belongs to the one frame start that
  // lies between them, because polls are far closer than a frame.
  function int fsc_frame_between(int from, int to, string what);
    int frame = (to / fsc_frame_length) * fsc_frame_length;
    if (frame <= from - 3) begin
      tb_error($sformatf("%s between edges %0d and %0d, where no frame starts", what, from, to));
      return -1;
    end
    return frame;
  endfunction

  function int fsc_decision_between(int from, int to);
    int decision = ((to - FSC_DECIDE) / fsc_frame_length) * fsc_frame_length + FSC_DECIDE;
    if (decision <= from - 3 || to < FSC_DECIDE) begin
      tb_error($sformatf("UPDATE_PEND rose between edges %0d and %0d, away from a decision edge",
                         from, to));
      return -1;
    end
    return decision;
  endfunction

  // One poll: STATE, CFR_EFF and every WEIGHT. A poll that straddles a frame
  // start is dropped, because its reads would mix two frames.
  task fsc_poll();
    bit [31:0] state;
    bit [31:0] eff;
    int        weight[MAX_CARRIERS];
    int        first;
    int        decision;
    int        frame;
    bit        flipped;
    bit        moved = 1'b0;

    first = edge_now();
    reg_read(REG_STATE, state);
    reg_read(REG_CFR_EFF, eff);
    fsc_read_weights(weight);
    if (master.aborted) return;
    if ((first - 3) / fsc_frame_length != master.done_edge / fsc_frame_length) return;

    if (fsc_poll_last >= 0) begin
      flipped = eff[EFF_BANK] != fsc_eff[EFF_BANK];
      for (int c = 0; c < num_carriers; c++) if (weight[c] != fsc_weight[c]) moved = 1'b1;

      // decision
      if (state[STATE_UPDATE_PEND] && !fsc_state[STATE_UPDATE_PEND]) begin
        decision = fsc_decision_between(fsc_poll_first, master.done_edge);
        if (decision >= 0) fsc_decided(decision);
      end

      // apply at a frame start, together with the bank and the threshold
      if (fsc_state[STATE_UPDATE_PEND] && !state[STATE_UPDATE_PEND] && !flipped)
        tb_error($sformatf("edge %0d: UPDATE_PEND cleared with no pulse bank swap",
                           master.done_edge));
      if (flipped || moved || eff[15:0] != fsc_eff[15:0]) begin
        frame = fsc_frame_between(fsc_poll_first, master.done_edge,
                                  "weights, threshold or pulse bank changed");
        if (!flipped)
          tb_error($sformatf("frame start %0d: weights or threshold changed with no bank swap",
                             frame));
        else if (frame >= 0) fsc_applied(frame, weight, eff);
      end
      fsc_check_threshold(eff, $sformatf("at edge %0d", master.done_edge));
    end
    fsc_state = state;
    fsc_eff = eff;
    pulse_bank = eff[EFF_BANK];
    for (int c = 0; c < MAX_CARRIERS; c++) fsc_weight[c] = weight[c];
    fsc_poll_first = first;
    fsc_poll_last = master.done_edge;
  endtask

  // The frame ending at the decision's frame start was used
  task fsc_decided(int decision);
    int frame = decision - FSC_DECIDE - fsc_frame_length;
    fsc_decisions++;
    if (fsc_last_apply >= 0 && frame < fsc_last_apply)
      tb_error($sformatf({"update decided at edge %0d from frame %0d, which began before the ",
                          "last update applied at frame start %0d"}, decision, frame,
                         fsc_last_apply));
    if (fsc_last_decision >= 0 && fsc_last_apply < fsc_last_decision)
      tb_error($sformatf("update decided at edge %0d while the one decided at %0d was waiting",
                         decision, fsc_last_decision));
    fsc_prev_decision = fsc_last_decision;
    fsc_last_decision = decision;
    fsc_update_step = (decision == fsc_step_decision) ? fsc_step_planned : fsc_weight_step;
    if (fsc_record_frames) fsc_record_share(frame);
    cover_hit("weight update decided");
  endtask

  task fsc_applied(int frame, int weight[MAX_CARRIERS], bit [31:0] eff);
    int  sum = 0;
    int  live = 0;
    real ratio;
    real farthest = 1.0;
    real widest = real'(256 + fsc_update_step) / real'(256 - fsc_update_step);
    real narrow = real'(256 + fsc_weight_step) / real'(256 - fsc_weight_step);
    fsc_applies++;
    if (fsc_last_decision < 0 || frame < fsc_last_decision - FSC_DECIDE + 2 * FSC_DECIDE)
      tb_error($sformatf("update applied at frame start %0d, decision at edge %0d", frame,
                         fsc_last_decision));
    if (fsc_last_apply >= 0 && fsc_frame_length >= 2 * FSC_DECIDE &&
        frame - fsc_last_apply < 2 * fsc_frame_length)
      tb_error($sformatf("updates applied at frame starts %0d and %0d, less than two frames apart",
                         fsc_last_apply, frame));
    fsc_last_apply = frame;

    // every update moves each weight by one step factor at most
    for (int c = 0; c < num_carriers; c++) begin
      sum += weight[c];
      if (weight[c] != 0) live++;
      if ((weight[c] == 0) != (fsc_weight[c] == 0))
        tb_error($sformatf("frame start %0d: carrier %0d weight %0d -> %0d by an update", frame, c,
                           fsc_weight[c], weight[c]));
      if (fsc_weight[c] >= 256 && weight[c] != 0) begin
        ratio = real'(weight[c]) / real'(fsc_weight[c]);
        if (ratio > farthest) farthest = ratio;
        if (1.0 / ratio > farthest) farthest = 1.0 / ratio;
        if (ratio > widest * 1.01 || ratio < 0.99 / widest)
          tb_error($sformatf("frame start %0d: carrier %0d weight %0d -> %0d in one step", frame,
                             c, fsc_weight[c], weight[c]));
      end
    end

    // a wider step than configured must show in the weights
    if (fsc_update_step > fsc_weight_step && farthest <= narrow * 1.01)
      tb_error($sformatf("frame start %0d: weights moved by %0.3f at most, WEIGHT_STEP %0d taken",
                         frame, farthest, fsc_update_step));
    if (live != 0 && (sum > FSC_WEIGHT_ONE || sum <= FSC_WEIGHT_ONE - live))
      tb_error($sformatf("frame start %0d: weights sum to %0d", frame, sum));
    if (int'(eff[15:0]) > int'(fsc_eff[15:0])) begin
      fsc_raises++;
      cover_hit("threshold raised");
      if (int'(eff[15:0]) - int'(fsc_eff[15:0]) != fsc_thr_step)
        tb_error($sformatf("frame start %0d: threshold %0d -> %0d, THR_STEP %0d", frame,
                           fsc_eff[15:0], eff[15:0], fsc_thr_step));
    end else if (int'(eff[15:0]) < int'(fsc_eff[15:0])) cover_hit("threshold lowered");
  endtask

  // A window on the frame's counted slots, then the SHARE of every carrier
  task fsc_record_share(int frame);
    bit [31:0] share[MAX_CARRIERS];
    trace_record($sformatf("M frame%0d %0d %0d", fsc_frame_records,
                           frame + FSC_SETTLE + DAC_OFFSET, frame + fsc_frame_length - 1 + DAC_OFFSET));
    fsc_frame_records++;
    for (int c = 0; c < MAX_CARRIERS; c++) share[c] = '0;
    for (int c = 0; c < fsc_carriers(); c++) reg_read(carrier_addr(c, CAR_SHARE), share[c]);
    fsc_share_frame.push_back(frame);
    fsc_share_value.push_back(share);
  endtask

  task fsc_watch(int until_edge);
    while (edge_now() < until_edge && !finished) begin
      fsc_poll();
      run_slots(FSC_POLL);
    end
  endtask

  // ==========================================================================
  // SHARE figures
  // ==========================================================================
  function real fsc_share_evm(bit [31:0] share);
    return real'(share[31:16]) / real'(FSC_SHARE_ONE);
  endfunction

  function real fsc_share_part(bit [31:0] share);
    return real'(share[15:0]) / real'(FSC_SHARE_ONE);
  endfunction

  // EVM of each live carrier against the EVM its budget share gives, in dB,
  // from one frame's SHARE values: with p the measured share and e the EVM,
  // the share EVM of carrier c is B_c / sqrt(sum p_j * B_j^2 / e_j^2).
  function real fsc_share_deviation(bit [31:0] share[MAX_CARRIERS], int carrier, bit live[]);
    real allowance = 0.0;
    real budget;
    for (int c = 0; c < live.size(); c++) begin
      if (!live[c]) continue;
      budget = real'(sh_budget[c][15:0]) / 65536.0;
      allowance += fsc_share_part(share[c]) * budget * budget /
                   (fsc_share_evm(share[c]) * fsc_share_evm(share[c]));
    end
    budget = real'(sh_budget[carrier][15:0]) / 65536.0;
    return 20.0 * $log10(fsc_share_evm(share[carrier]) * $sqrt(allowance) / budget);
  endfunction

  // Over the last used frames: shares that add up, every estimate within its
  // budget, and each carrier's mean distance from its share within 1 dB
  task fsc_check_shares(int frames, bit live[], string window, bit judge = 1'b1);
    int  count = fsc_share_value.size();
    int  tracked;
    int  total;
    real deviation[MAX_CARRIERS];
    real evm_sum[MAX_CARRIERS];
    real budget;
    if (count < frames) begin
      tb_error($sformatf("only %0d used frames seen, %0d needed", count, frames));
      return;
    end
    for (int c = 0; c < MAX_CARRIERS; c++) begin
      deviation[c] = 0.0;
      evm_sum[c] = 0.0;
    end
    for (int index = count - frames; index < count; index++) begin
      total = 0;
      for (int c = 0; c < live.size(); c++) begin
        if (!live[c]) begin
          if (fsc_share_value[index][c] != 0)
            tb_error($sformatf("frame %0d: SHARE of carrier %0d %08x, expected zero",
                               fsc_share_frame[index], c, fsc_share_value[index][c]));
          continue;
        end
        if (fsc_share_value[index][c][31:16] == 0 || fsc_share_value[index][c][15:0] == 0) begin
          tb_error($sformatf("frame %0d: SHARE of live carrier %0d %08x",
                             fsc_share_frame[index], c, fsc_share_value[index][c]));
          return;
        end
        total += int'(fsc_share_value[index][c][15:0]);
      end
      if (total > FSC_SHARE_ONE + FSC_SHARE_LSB * live.size() ||
          total < FSC_SHARE_ONE - (FSC_SHARE_LSB + 1) * live.size())
        tb_error($sformatf("frame %0d: measured shares add up to %0d", fsc_share_frame[index],
                           total));
      for (int c = 0; c < live.size(); c++) begin
        if (!live[c]) continue;
        deviation[c] += fsc_share_deviation(fsc_share_value[index], c, live) / real'(frames);
        evm_sum[c] += fsc_share_evm(fsc_share_value[index][c]) / real'(frames);
      end
    end
    for (int c = 0; c < live.size(); c++) begin
      if (!live[c]) continue;
      budget = real'(sh_budget[c][15:0]) / 65536.0;
      figure($sformatf("share carrier %0d", c),
             $sformatf("estimated EVM %0.2f %% against budget %0.2f %%, %0.2f dB from its share",
                       100.0 * evm_sum[c], 100.0 * budget, deviation[c]));
      if (!judge) continue;
      if (evm_sum[c] > budget)
        tb_error($sformatf("carrier %0d estimated EVM %0.2f %% above its budget %0.2f %%", c,
                           100.0 * evm_sum[c], 100.0 * budget));
      if (deviation[c] > FSC_SHARE_DB || deviation[c] < -FSC_SHARE_DB)
        tb_error($sformatf("carrier %0d estimated EVM %0.2f dB from its share", c,
                           deviation[c]));
    end

    // The check measures the same frames with matched filters. A single
    // frame scatters by about 0.5 dB rms between the SHARE estimate and the
    // matched filter, so the tracking figure takes up to twelve frames.
    tracked = (count < FSC_TRACKED) ? count : FSC_TRACKED;
    trace_record($sformatf("M %s_track %0d %0d", window,
                           fsc_share_frame[count-tracked] + FSC_SETTLE + DAC_OFFSET,
                           fsc_share_frame[count-1] + fsc_frame_length - 1 + DAC_OFFSET));
    trace_record($sformatf("M %s %0d %0d", window,
                           fsc_share_frame[count-frames] + FSC_SETTLE + DAC_OFFSET,
                           fsc_share_frame[count-1] + fsc_frame_length - 1 + DAC_OFFSET));
    for (int c = 0; c < live.size(); c++) begin
      if (!live[c]) continue;
      trace_record($sformatf("T %s_track share_track_%0d <= %0.1f", window, c, FSC_TRACK_DB));
      if (!judge) continue;
      trace_record($sformatf("T %s cfr_evm_%0d <= %0.3f", window, c,
                             100.0 * real'(sh_budget[c][15:0]) / 65536.0));
      trace_record($sformatf("T %s cfr_share_%0d <= %0.1f", window, c, FSC_SHARE_DB));
    end
  endtask

  function void fsc_live_all(output bit live[]);
    live = new[fsc_carriers()];
    foreach (live[c]) live[c] = 1'b1;
  endfunction

  // ==========================================================================
  // fsc_share: convergence of two carrier widths to their budget shares
  // ==========================================================================
  localparam int  SHARE_SLOTS       = 270000;
  localparam real SHARE_RMS         = 0.2;
  localparam int  SHARE_THRESH      = 13300;    // about 6.2 dB above the rms level
  localparam int  SHARE_UPDATES     = 18;

  task test_fsc_share();
    int frame_start;
    bit live[];
    fsc_stream = new(stimulus_rng, SHARE_RMS);
    fsc_add(-40.0, 1, 1'b0, 1966);
    fsc_add(-12.0, 2, 1'b1, 5243);
    fsc_add(15.0, 1, 1'b1, 3277);
    fsc_add(42.0, 2, 1'b0, 2621);
    fsc_start(SHARE_SLOTS);

    fsc_configure(FSC_FRAME_LOG2, SHARE_THRESH, 4, FSC_STEP, 64, SHARE_THRESH + 4096);
    for (int c = 0; c < fsc_carriers(); c++) fsc_write_carrier(c, 1'b1);
    fsc_wait_offset(100);
    fsc_commit(frame_start);
    fsc_record_frames = 1'b1;
    fsc_watch(SHARE_SLOTS - 2 * fsc_frame_length);
    figure("fsc_share", $sformatf("%0d updates decided, %0d applied, %0d threshold raises",
                                  fsc_decisions, fsc_applies, fsc_raises));
    if (fsc_decisions < SHARE_UPDATES)
      tb_error($sformatf("%0d updates decided, expected at least %0d", fsc_decisions,
                         SHARE_UPDATES));
    fsc_live_all(live);
    fsc_check_shares(FSC_SETTLED, live, "shares");
    run_until(SHARE_SLOTS);
  endtask

  // ==========================================================================
  // fsc_enable: carriers enabled one by one from reset, then all disabled
  // ==========================================================================
  localparam int ENABLE_FRAMES = 3;             // frames between commits

  task test_fsc_enable();
    int frame_start;
    int count;
    int slots;
    fsc_add_standard(MAX_CARRIERS, 0.18);
    count = fsc_carriers();
    slots = (count + 4) * (ENABLE_FRAMES + 1) * (1 << FSC_FRAME_LOG2) + 20000;
    fsc_start(slots);
    fsc_configure(FSC_FRAME_LOG2, 11000, 4, FSC_STEP, 64, 16000);
    run_until(fsc_next_frame(edge_now()) + 16);
    check_cfr_in_force("before any commit");

    // one more carrier at each commit, each seeded from its budget
    for (int c = 0; c < count; c++) begin
      fsc_write_carrier(c, 1'b1);
      fsc_wait_offset(100);
      fsc_commit(frame_start);
      run_slots(ENABLE_FRAMES * fsc_frame_length);
      if (count == 1) begin
        fsc_read_weights(fsc_weight);
        if (fsc_weight[0] != FSC_WEIGHT_ONE)
          tb_error($sformatf("single carrier weight %0d after updates, expected %0d",
                             fsc_weight[0], FSC_WEIGHT_ONE));
      end
    end

    // every carrier disabled: the bank is invalid and CFR passes the input
    for (int c = 0; c < count; c++) fsc_write_carrier(c, 1'b0);
    fsc_wait_offset(100);
    fsc_commit(frame_start);
    cover_hit("commit with no carrier enabled");
    run_slots(ENABLE_FRAMES * fsc_frame_length);
    reg_check(REG_STATE, 32'h0, (32'h1 << STATE_UPDATE_PEND) | (32'h1 << STATE_PULSE_VALID),
              "STATE with every carrier disabled");
    reg_check(REG_CFR_EFF, 32'h0, (32'h1 << EFF_ACTIVE) | (32'h1 << EFF_VALID),
              "CFR_EFF with every carrier disabled");

    // enabled again after being disabled, seeded again
    fsc_write_carrier(count - 1, 1'b1);
    if (count > 1) fsc_write_carrier(0, 1'b1);
    fsc_wait_offset(100);
    fsc_commit(frame_start);
    run_slots(ENABLE_FRAMES * fsc_frame_length);
    min_exact_outputs = 2 * fsc_frame_length;
    run_until(slots);
  endtask

  // ==========================================================================
  // fsc_silent: an enabled carrier with no signal, which arrives later
  // ==========================================================================
  localparam int SILENT_SLOTS = 150000;
  localparam int SILENT_ARRIVAL = 100000;

  task test_fsc_silent();
    int        frame_start;
    int        arrival;
    bit        live[];
    bit [31:0] status;
    bit [31:0] share;
    fsc_stream = new(stimulus_rng, 0.2);
    fsc_add(-30.0, 1, 1'b0, 2621);
    fsc_add(0.0, 2, 1'b1, 4588);
    fsc_add(30.0, 1, 1'b1, 3277, 0.0, 1'b0);
    fsc_stream.set_nominal(3.0);
    fsc_start(SILENT_SLOTS);
    if (fsc_carriers() < 3) begin
      end_test("fsc_silent needs three carriers");
      return;
    end

    fsc_configure(FSC_FRAME_LOG2, 10500, 4, FSC_STEP, 64, 16000);
    for (int c = 0; c < 3; c++) fsc_write_carrier(c, 1'b1);
    fsc_wait_offset(100);
    fsc_commit(frame_start);
    fsc_record_frames = 1'b1;
    arrival = fsc_next_frame(SILENT_ARRIVAL);
    fsc_stream.schedule(2, arrival, fsc_carrier[2].mhz, 1.0);
    fsc_watch(arrival);

    // silent: flagged, no share, the threshold in force stays at THRESH
    reg_read(REG_STATUS, status);
    if (!status[ST_SILENT]) tb_error("STATUS.SILENT not set for the silent carrier");
    if (status[ST_THR_RAISED]) tb_error("threshold raised while a carrier was silent");
    if (int'(fsc_eff[15:0]) != fsc_thresh)
      tb_error($sformatf("threshold in force %0d with a silent carrier, THRESH %0d",
                         fsc_eff[15:0], fsc_thresh));
    if (!fsc_eff[EFF_ACTIVE]) tb_error("CFR inactive with a silent carrier");
    if (fsc_weight[2] == 0) tb_error("silent carrier weight reached zero");
    live = new[3];
    live = '{1'b1, 1'b1, 1'b0};
    fsc_check_shares(FSC_SETTLED, live, "shares");
    if (fsc_raises != 0) tb_error($sformatf("%0d threshold raises with a silent carrier",
                                            fsc_raises));
    cover_hit("silent carrier left out");

    // signal arrives: live again once its frames are measured
    reg_write(REG_STATUS, 32'h1 << ST_SILENT);
    fsc_watch(arrival + 3 * fsc_frame_length + FSC_DECIDE + 200);
    reg_write(REG_STATUS, 32'h1 << ST_SILENT);
    fsc_watch(SILENT_SLOTS - fsc_frame_length);
    reg_read(REG_STATUS, status);
    if (status[ST_SILENT]) tb_error("STATUS.SILENT set again after the signal arrived");
    reg_read(carrier_addr(2, CAR_SHARE), share);
    if (share[31:16] == 0) tb_error("no EVM estimate for the carrier after its signal arrived");
    figure("fsc_silent", $sformatf("%0d updates, SHARE of the late carrier %08x", fsc_decisions,
                                   share));
    run_until(SILENT_SLOTS);
  endtask

  // ==========================================================================
  // fsc_cluster: bursts that exhaust the generators raise the threshold
  // ==========================================================================
  localparam int CLUSTER_SLOTS = 90000;
  localparam int CLUSTER_THRESH = 9830;
  localparam int CLUSTER_STEP = 512;
  localparam int CLUSTER_MAX = 12400;

  task test_fsc_cluster();
    int        frame_start;
    int        bursts = 0;
    int        excess;
    bit [31:0] unserved1;
    bit [31:0] status;
    fsc_stream = new(stimulus_rng, 0.05);
    fsc_add(-20.0, 2, 1'b0, 1966);
    fsc_add(20.0, 3, 1'b1, 2621);
    fsc_start(CLUSTER_SLOTS);

    fsc_configure(FSC_FRAME_LOG2, CLUSTER_THRESH, 4, FSC_STEP, CLUSTER_STEP, CLUSTER_MAX);
    for (int c = 0; c < fsc_carriers(); c++) fsc_write_carrier(c, 1'b1);
    fsc_wait_offset(100);
    fsc_commit(frame_start);
    source.cluster_level = 24576;
    source.start_clusters();
    fsc_watch(CLUSTER_SLOTS - 3 * fsc_frame_length);
    source.cluster_mode = 1'b0;
    source.paused = 1'b1;
    run_slots(COUNT_SETTLE + 200);

    // Every qualified peak served once or counted once. The first burst
    // loses its first peak, because the sample on the bus when the bursts
    // start is an ordinary one, and the last may be cut short.
    foreach (source.cluster_last_edge[index])
      if (source.cluster_last_edge[index] >= frame_start) bursts++;
    excess = source.cluster_peaks - GENERATORS_PER_PASS;
    reg_read(counter_addr(CNT_UNSERVED1), unserved1);
    if (unserved1 < excess * bursts - 1 || unserved1 > excess * (bursts + 1))
      tb_error($sformatf("UNSERVED1 %0d after %0d bursts of %0d peaks, expected %0d to %0d",
                         unserved1, bursts, source.cluster_peaks, excess * bursts - 1,
                         excess * (bursts + 1)));
    read_cfr_counters();

    // the threshold rose by whole steps and stopped below THR_MAX
    reg_read(REG_STATUS, status);
    if (!status[ST_THR_RAISED]) tb_error("STATUS.THR_RAISED not set by the bursts");
    if (!status[ST_UNSERVED]) tb_error("STATUS.UNSERVED not set by the bursts");
    if (fsc_raises == 0) tb_error("no threshold raise seen");
    if (int'(fsc_eff[15:0]) + CLUSTER_STEP <= CLUSTER_MAX)
      tb_error($sformatf("threshold in force %0d, still a step below THR_MAX %0d",
                         fsc_eff[15:0], CLUSTER_MAX));
    figure("fsc_cluster", $sformatf("%0d bursts, UNSERVED1 %0d, %0d raises to %0d", bursts,
                                    unserved1, fsc_raises, fsc_eff[15:0]));
    cover_hit("generators exhausted under threshold control");
    source.paused = 1'b0;
    run_until(CLUSTER_SLOTS);
  endtask

  // ==========================================================================
  // fsc_update_once: each update judged by a frame under the one before it
  // ==========================================================================
  localparam int ONCE_SLOTS = 200000;

  task test_fsc_update_once();
    int frame_start;
    fsc_add_standard(4, 0.2);
    fsc_start(ONCE_SLOTS);
    fsc_configure(FSC_LONG_LOG2, 11500, 4, 16, 64, 14000);
    for (int c = 0; c < fsc_carriers(); c++) fsc_write_carrier(c, 1'b1);
    fsc_wait_offset(100);
    fsc_commit(frame_start);
    fsc_watch(ONCE_SLOTS - fsc_frame_length);
    figure("fsc_update_once", $sformatf("%0d updates decided, %0d applied over %0d frames",
                                        fsc_decisions, fsc_applies,
                                        (ONCE_SLOTS - frame_start) / fsc_frame_length));
    if (fsc_applies < 4) tb_error($sformatf("only %0d updates applied", fsc_applies));
    run_until(ONCE_SLOTS);
  endtask

  // ==========================================================================
  // fsc_sample_edge: settings sampled at the frame start that ends the frame
  // ==========================================================================
  // Budgets at full scale leave every carrier far below its raise level and
  // inside its lower level, so only a RAISE of zero raises the threshold. A
  // SIGNAL_FLOOR of 0xFFFF lies about 8 dB above the measured signal of each
  // carrier, and the floor of 256 about 15 dB below it.
  localparam int        EDGE_LOG2      = 11;
  localparam int        EDGE_FRAMES    = 47;
  localparam real       EDGE_RMS       = 0.15;
  localparam int        EDGE_THRESH    = 10000;    // about 6.2 dB above the rms level
  localparam int        EDGE_THR_STEP  = 64;
  localparam int        EDGE_THR_MAX   = 16000;
  localparam int        EDGE_THR_LEAP  = 'h2000;   // one step passes THR_MAX
  localparam int        EDGE_BUDGET    = 'hFFFF;
  localparam int        EDGE_LEAD      = 300;      // polls stop this far before a timed write
  localparam int        EDGE_RESTORE   = 100;      // settings restored after the decision
  localparam int        EDGE_READ      = 200;      // results read after the decision
  localparam int        EDGE_GUARD_SET = 8;        // RAISE of zero this far ahead of F'
  localparam bit [31:0] EDGE_CFG       = {16'(FSC_FLOOR), 7'h0, 1'b1, 8'(FSC_STEP)};
  localparam bit [31:0] EDGE_CFG_FLOOR = {16'hFFFF, 7'h0, 1'b1, 8'(FSC_STEP)};
  localparam bit [31:0] EDGE_CFG_OFF   = {16'(FSC_FLOOR), 7'h0, 1'b0, 8'(FSC_STEP)};
  localparam bit [31:0] EDGE_CFG_STEP  = {16'(FSC_FLOOR), 7'h0, 1'b1, 8'(8 * FSC_STEP)};
  localparam bit [31:0] EDGE_THR       = {16'(EDGE_THR_MAX), 16'(EDGE_THR_STEP)};
  localparam bit [31:0] EDGE_THR_WIDE  = {16'(EDGE_THR_MAX), 16'(2 * EDGE_THR_STEP)};
  localparam bit [31:0] EDGE_THR_SHUT  = {16'(EDGE_THRESH), 16'(EDGE_THR_STEP)};
  localparam bit [31:0] EDGE_THR_FAR   = {16'(EDGE_THR_MAX), 16'(EDGE_THR_LEAP)};
  localparam bit [31:0] EDGE_GUARD     = 32'h8FF6_CB59;
  localparam bit [31:0] EDGE_GUARD_LOW = 32'h8FF6_0000;

  // outcome of the decision on frame F
  typedef enum int {
    EDGE_DECIDED,
    EDGE_SILENT,
    EDGE_UNUSED
  } edge_outcome_e;

  // writes waiting for their edge, in edge order
  bit [11:0] fsc_plan_addr[$];
  bit [31:0] fsc_plan_data[$];
  int        fsc_plan_edge[$];
  string     fsc_plan_name[$];

  function void fsc_plan(bit [11:0] addr, bit [31:0] data, int at_edge, string name = "");
    fsc_plan_addr.push_back(addr);
    fsc_plan_data.push_back(data);
    fsc_plan_edge.push_back(at_edge);
    fsc_plan_name.push_back(name);
  endfunction

  // A transfer started right after edge e completes at edge e + 3
  task fsc_write_at(bit [11:0] addr, bit [31:0] data, int at_edge, string name);
    if (edge_now() > at_edge - 3) begin
      tb_error($sformatf("edge %0d: too late for the write of %03x at edge %0d", edge_now(),
                         addr, at_edge));
      return;
    end
    run_until(at_edge - 3);
    master.skip_idle = 1'b1;
    reg_write(addr, data);
    if (master.done_edge != at_edge)
      tb_error($sformatf("write of %03x completed at edge %0d, wanted %0d", addr,
                         master.done_edge, at_edge));
    else if (name != "") cover_hit(name);
  endtask

  // The planned writes, then the outcome of frame F at its decision edge. A
  // decided update leaves UPDATE_PEND set and SILENT clear. With every
  // carrier silent nothing is decided, SILENT is set and every SHARE reads
  // zero. An unused frame decides nothing and sets no SILENT. The update
  // must take the given WEIGHT_STEP. The check judges the values themselves.
  task fsc_edge_step(int frame, edge_outcome_e outcome, bit raised, string what,
                     int weight_step = FSC_STEP);
    int        decision = frame + fsc_frame_length + FSC_DECIDE;
    bit        decided = outcome == EDGE_DECIDED;
    bit        silent = outcome == EDGE_SILENT;
    bit [31:0] state;
    bit [31:0] status;
    bit [31:0] share;

    fsc_step_decision = decision;
    fsc_step_planned = weight_step;
    foreach (fsc_plan_edge[index]) begin
      fsc_watch(fsc_plan_edge[index] - EDGE_LEAD);
      fsc_write_at(fsc_plan_addr[index], fsc_plan_data[index], fsc_plan_edge[index],
                   fsc_plan_name[index]);
    end
    fsc_plan_addr.delete();
    fsc_plan_data.delete();
    fsc_plan_edge.delete();
    fsc_plan_name.delete();
    fsc_watch(decision + EDGE_READ);

    // decision and status
    if (decided && fsc_last_decision != decision)
      tb_error($sformatf("%s: no update decided from frame %0d at edge %0d", what, frame,
                         decision));
    if (!decided && fsc_last_decision == decision)
      tb_error($sformatf("%s: update decided from frame %0d, which %s", what, frame,
                         silent ? "has every carrier silent" : "is not used"));
    reg_read(REG_STATE, state);
    if (state[STATE_UPDATE_PEND] != decided)
      tb_error($sformatf("%s: STATE.UPDATE_PEND %0d after the decision on frame %0d", what,
                         state[STATE_UPDATE_PEND], frame));
    reg_read(REG_STATUS, status);
    if (status[ST_SILENT] != silent)
      tb_error($sformatf("%s: STATUS.SILENT %0d after the decision on frame %0d", what,
                         status[ST_SILENT], frame));
    if (status[ST_THR_RAISED] != raised)
      tb_error($sformatf("%s: STATUS.THR_RAISED %0d after the decision on frame %0d, expected %0d",
                         what, status[ST_THR_RAISED], frame, raised));
    for (int c = 0; c < fsc_carriers(); c++) begin
      reg_read(carrier_addr(c, CAR_SHARE), share);
      if (silent && share != 0)
        tb_error($sformatf("%s: SHARE of silent carrier %0d %08x", what, c, share));
    end
    reg_write(REG_STATUS, (32'h1 << ST_SILENT) | (32'h1 << ST_THR_RAISED));
    tb_note($sformatf("%s: frame %0d judged at edge %0d, STATE %08x, STATUS %08x", what, frame,
                      decision, state, status));
  endtask

  task test_fsc_sample_edge();
    int frame;
    int ends;
    int slots = EDGE_FRAMES << EDGE_LOG2;
    fsc_stream = new(stimulus_rng, EDGE_RMS);
    fsc_add(-30.0, 1, 1'b0, EDGE_BUDGET);
    fsc_add(0.0, 2, 1'b1, EDGE_BUDGET);
    fsc_add(30.0, 1, 1'b1, EDGE_BUDGET);
    fsc_start(slots);
    if (fsc_carriers() < 3) begin
      end_test("fsc_sample_edge needs three carriers");
      return;
    end

    fsc_configure(EDGE_LOG2, EDGE_THRESH, 4, FSC_STEP, EDGE_THR_STEP, EDGE_THR_MAX);
    for (int c = 0; c < 3; c++) fsc_write_carrier(c, 1'b1);
    fsc_wait_offset(100);
    fsc_commit(frame);
    fsc_edge_step(frame, EDGE_DECIDED, 1'b0, "first frame");

    // floor above every carrier from F' and from F'+1 on
    frame += 3 * fsc_frame_length;
    ends = frame + fsc_frame_length;
    fsc_plan(REG_FSC_CFG, EDGE_CFG_FLOOR, ends, "SIGNAL_FLOOR written at F'");
    fsc_plan(REG_FSC_CFG, EDGE_CFG, ends + FSC_DECIDE + EDGE_RESTORE);
    fsc_edge_step(frame, EDGE_DECIDED, 1'b0, "floor at F'");

    frame += 3 * fsc_frame_length;
    ends = frame + fsc_frame_length;
    fsc_plan(REG_FSC_CFG, EDGE_CFG_FLOOR, ends + 1, "SIGNAL_FLOOR written at F'+1");
    fsc_plan(REG_FSC_CFG, EDGE_CFG, ends + FSC_DECIDE + EDGE_RESTORE);
    fsc_edge_step(frame, EDGE_DECIDED, 1'b0, "floor at F'+1");

    // floor at F'-1, restored inside the evaluation: every carrier silent,
    // so no update waits and the next frame is used as well
    frame += 3 * fsc_frame_length;
    ends = frame + fsc_frame_length;
    fsc_plan(REG_FSC_CFG, EDGE_CFG_FLOOR, ends - 1, "SIGNAL_FLOOR written at F'-1");
    fsc_plan(REG_FSC_CFG, EDGE_CFG, ends + 2);
    fsc_edge_step(frame, EDGE_SILENT, 1'b0, "floor at F'-1");

    frame += fsc_frame_length;
    fsc_edge_step(frame, EDGE_DECIDED, 1'b0, "frame after the silent one");

    // RAISE of zero at F'-1, with THR_STEP changed and the guard restored
    // inside the evaluation
    frame += 3 * fsc_frame_length;
    ends = frame + fsc_frame_length;
    fsc_plan(REG_FSC_GUARD, EDGE_GUARD_LOW, ends - 1, "FSC_GUARD written at F'-1");
    fsc_plan(REG_FSC_THR, EDGE_THR_WIDE, ends + 2, "FSC_THR written inside the evaluation");
    fsc_plan(REG_FSC_GUARD, EDGE_GUARD, ends + 5);
    fsc_plan(REG_FSC_THR, EDGE_THR, ends + FSC_DECIDE + EDGE_RESTORE);
    fsc_edge_step(frame, EDGE_DECIDED, 1'b1, "guard at F'-1");

    // RAISE of zero from F' and from F'+1 on
    frame += 3 * fsc_frame_length;
    ends = frame + fsc_frame_length;
    fsc_plan(REG_FSC_GUARD, EDGE_GUARD_LOW, ends, "FSC_GUARD written at F'");
    fsc_plan(REG_FSC_GUARD, EDGE_GUARD, ends + FSC_DECIDE + EDGE_RESTORE);
    fsc_edge_step(frame, EDGE_DECIDED, 1'b0, "guard at F'");

    frame += 3 * fsc_frame_length;
    ends = frame + fsc_frame_length;
    fsc_plan(REG_FSC_GUARD, EDGE_GUARD_LOW, ends + 1, "FSC_GUARD written at F'+1");
    fsc_plan(REG_FSC_GUARD, EDGE_GUARD, ends + FSC_DECIDE + EDGE_RESTORE);
    fsc_edge_step(frame, EDGE_DECIDED, 1'b0, "guard at F'+1");

    // FSC_EN cleared, then a wider WEIGHT_STEP, each inside the evaluation
    frame += 3 * fsc_frame_length;
    ends = frame + fsc_frame_length;
    fsc_plan(REG_FSC_CFG, EDGE_CFG_OFF, ends + 1, "FSC_EN cleared inside the evaluation");
    fsc_plan(REG_FSC_CFG, EDGE_CFG, ends + FSC_DECIDE + EDGE_RESTORE);
    fsc_edge_step(frame, EDGE_DECIDED, 1'b0, "FSC_EN at F'+1");

    frame += 3 * fsc_frame_length;
    ends = frame + fsc_frame_length;
    fsc_plan(REG_FSC_CFG, EDGE_CFG_STEP, ends + 1, "WEIGHT_STEP written inside the evaluation");
    fsc_plan(REG_FSC_CFG, EDGE_CFG, ends + FSC_DECIDE + EDGE_RESTORE);
    fsc_edge_step(frame, EDGE_DECIDED, 1'b0, "WEIGHT_STEP at F'+1");

    // FSC_EN cleared at F'-1 and kept clear past the decision, so the next
    // frame is not used either
    frame += 3 * fsc_frame_length;
    ends = frame + fsc_frame_length;
    fsc_plan(REG_FSC_CFG, EDGE_CFG_OFF, ends - 1, "FSC_EN cleared at F'-1");
    fsc_plan(REG_FSC_CFG, EDGE_CFG, ends + FSC_DECIDE + EDGE_RESTORE);
    fsc_edge_step(frame, EDGE_UNUSED, 1'b0, "FSC_EN at F'-1");

    frame += 2 * fsc_frame_length;
    ends = frame + fsc_frame_length;
    fsc_plan(REG_FSC_CFG, EDGE_CFG_OFF, ends, "FSC_EN cleared at F'");
    fsc_plan(REG_FSC_CFG, EDGE_CFG, ends + FSC_DECIDE + EDGE_RESTORE);
    fsc_edge_step(frame, EDGE_DECIDED, 1'b0, "FSC_EN at F'");

    // WEIGHT_STEP of 64 at F'-1, restored inside the evaluation, then at F'
    frame += 3 * fsc_frame_length;
    ends = frame + fsc_frame_length;
    fsc_plan(REG_FSC_CFG, EDGE_CFG_STEP, ends - 1, "WEIGHT_STEP written at F'-1");
    fsc_plan(REG_FSC_CFG, EDGE_CFG, ends + 2);
    fsc_edge_step(frame, EDGE_DECIDED, 1'b0, "WEIGHT_STEP at F'-1", 8 * FSC_STEP);

    frame += 3 * fsc_frame_length;
    ends = frame + fsc_frame_length;
    fsc_plan(REG_FSC_CFG, EDGE_CFG_STEP, ends, "WEIGHT_STEP written at F'");
    fsc_plan(REG_FSC_CFG, EDGE_CFG, ends + FSC_DECIDE + EDGE_RESTORE);
    fsc_edge_step(frame, EDGE_DECIDED, 1'b0, "WEIGHT_STEP at F'");

    // With a RAISE of zero already in force, THR_MAX at THRESH written at
    // F'-1 must stop the raise, and a THR_STEP that passes THR_MAX written
    // at F' must not
    frame += 3 * fsc_frame_length;
    ends = frame + fsc_frame_length;
    fsc_plan(REG_FSC_GUARD, EDGE_GUARD_LOW, ends - EDGE_GUARD_SET);
    fsc_plan(REG_FSC_THR, EDGE_THR_SHUT, ends - 1, "FSC_THR written at F'-1");
    fsc_plan(REG_FSC_GUARD, EDGE_GUARD, ends + 2);
    fsc_plan(REG_FSC_THR, EDGE_THR, ends + 5);
    fsc_edge_step(frame, EDGE_DECIDED, 1'b0, "THR_MAX at F'-1");

    frame += 3 * fsc_frame_length;
    ends = frame + fsc_frame_length;
    fsc_plan(REG_FSC_GUARD, EDGE_GUARD_LOW, ends - EDGE_GUARD_SET);
    fsc_plan(REG_FSC_THR, EDGE_THR_FAR, ends, "FSC_THR written at F'");
    fsc_plan(REG_FSC_GUARD, EDGE_GUARD, ends + FSC_DECIDE + EDGE_RESTORE);
    fsc_plan(REG_FSC_THR, EDGE_THR, ends + FSC_DECIDE + EDGE_RESTORE + 3);
    fsc_edge_step(frame, EDGE_DECIDED, 1'b1, "THR_STEP at F'");

    // the last update applied and polled
    frame += 3 * fsc_frame_length;
    if (frame + 4 * FSC_POLL > slots)
      tb_error($sformatf("run of %0d slots ends before the last update is polled at %0d", slots,
                         frame));
    fsc_watch(frame + 4 * FSC_POLL);
    figure("fsc_sample_edge", $sformatf("%0d updates decided, %0d applied, %0d raises",
                                        fsc_decisions, fsc_applies, fsc_raises));
    if (fsc_raises != 2) tb_error($sformatf("%0d threshold raises, expected 2", fsc_raises));
    run_until(slots);
  endtask

  // ==========================================================================
  // fsc_commit_edge: carrier commits at the edges of a raising update
  // ==========================================================================
  // A RAISE of zero is held for the whole run with budgets at full scale, so
  // every used frame raises the threshold. Each part recommits the same
  // carriers with the command placed at one edge of the update decided from
  // the frame that starts where the previous commit applied. Every part's
  // update is discarded, so the threshold in force stays at THRESH until the
  // update decided after the last commit applies.
  localparam int COMMIT_EDGE_LOG2   = 12;
  localparam int COMMIT_EDGE_FRAMES = 30;
  localparam int COMMIT_EDGE_SETTLE = 8;        // command to the first read

  // First frame start that can apply the update decided from frame
  function int fsc_update_start(int frame);
    return fsc_next_frame(frame + fsc_frame_length + 2 * FSC_DECIDE - 1);
  endfunction

  // A commit whose command completes at command_edge, with the update decided
  // at edge decision either applied first or discarded. The weights read
  // after the command are those in force. The SHARE reads show the check
  // whether the frame before the decision was used.
  task fsc_commit_at(int command_edge, int decision, bit update_applies, bit raised,
                     string what, output int frame_start);
    int        expected[MAX_CARRIERS];
    int        kept[MAX_CARRIERS];
    int        applied;
    int        raises = update_applies ? 1 : 0;
    int        bank = update_applies ? 1 - pulse_bank : pulse_bank;
    bit [31:0] state;
    bit [31:0] eff;
    bit [31:0] status;
    bit [31:0] share;

    for (int c = 0; c < MAX_CARRIERS; c++) kept[c] = fsc_weight[c];
    fsc_watch(command_edge - EDGE_LEAD);
    if (command_edge - EDGE_LEAD > decision && fsc_last_decision != decision)
      tb_error($sformatf("%s: no update decided at edge %0d", what, decision));
    fsc_write_at(REG_CMD, 32'h1 << CMD_COMMIT, command_edge, {"CMD.COMMIT ", what});
    commit_pending = 1'b1;
    tb_note($sformatf("%s: commit issued at edge %0d", what, command_edge));

    // update applied or discarded
    run_slots(COMMIT_EDGE_SETTLE);
    reg_read(REG_STATUS, status);
    reg_read(REG_STATE, state);
    reg_read(REG_CFR_EFF, eff);
    fsc_read_weights(fsc_weight);
    for (int c = 0; c < fsc_carriers(); c++) reg_read(carrier_addr(c, CAR_SHARE), share);
    if (status[ST_THR_RAISED] != raised)
      tb_error($sformatf("%s: STATUS.THR_RAISED %0d after the command, expected %0d", what,
                         status[ST_THR_RAISED], raised));
    if (state[STATE_UPDATE_PEND])
      tb_error($sformatf("%s: STATE.UPDATE_PEND set after the command", what));
    if (eff[EFF_BANK] != bank)
      tb_error($sformatf("%s: pulse bank %0d in force after the command, expected %0d", what,
                         eff[EFF_BANK], bank));
    fsc_raises += raises;
    if (int'(eff[15:0]) != fsc_thresh + fsc_raises * fsc_thr_step)
      tb_error($sformatf("%s: threshold in force %0d after the command, expected %0d", what,
                         eff[15:0], fsc_thresh + fsc_raises * fsc_thr_step));
    if (!update_applies)
      for (int c = 0; c < num_carriers; c++)
        if (fsc_weight[c] != kept[c])
          tb_error($sformatf("%s: carrier %0d WEIGHT %0d after a discarded update, was %0d",
                             what, c, fsc_weight[c], kept[c]));
    pulse_bank = bank;
    fsc_commit_weights(expected);

    // commit applied at a later frame start, within its bound
    run_slots(test_rng.range(8, 24));
    fsc_commit_wait(command_edge, command_edge + COMMIT_READY_SLOTS + fsc_frame_length, what,
                    applied);
    if (applied < 0) return;
    frame_start = applied;
    if (frame_start <= command_edge)
      tb_error($sformatf("%s: commit issued at edge %0d applied at frame start %0d", what,
                         command_edge, frame_start));
    tb_note($sformatf("%s: commit applied at frame start %0d", what, frame_start));

    // registers, weights, bank and threshold in force
    fsc_commit_readback(what, raised, expected, eff);
    if (eff[EFF_BANK] == pulse_bank || !eff[EFF_VALID] || !eff[EFF_ACTIVE])
      tb_error($sformatf("%s: CFR_EFF %08x after the commit, bank %0d expected", what, eff,
                         1 - pulse_bank));
    if (int'(eff[15:0]) != fsc_thresh + fsc_raises * fsc_thr_step)
      tb_error($sformatf("%s: threshold in force %0d after the commit, expected %0d", what,
                         eff[15:0], fsc_thresh + fsc_raises * fsc_thr_step));
    pulse_bank = 1 - pulse_bank;
    fsc_commit_record(frame_start, eff, state);
    if (state[STATE_UPDATE_PEND])
      tb_error($sformatf("%s: UPDATE_PEND set right after the commit applied", what));
  endtask

  task test_fsc_commit_edge();
    int frame;
    int decision;
    int update_start;
    int slots = COMMIT_EDGE_FRAMES << COMMIT_EDGE_LOG2;
    fsc_stream = new(stimulus_rng, EDGE_RMS);
    fsc_add(-30.0, 1, 1'b0, EDGE_BUDGET);
    fsc_add(0.0, 2, 1'b1, EDGE_BUDGET);
    fsc_add(30.0, 1, 1'b1, EDGE_BUDGET);
    fsc_start(slots);
    if (fsc_carriers() < 3) begin
      end_test("fsc_commit_edge needs three carriers");
      return;
    end

    fsc_configure(COMMIT_EDGE_LOG2, EDGE_THRESH, 4, FSC_STEP, EDGE_THR_STEP, EDGE_THR_MAX);
    reg_write(REG_FSC_GUARD, EDGE_GUARD_LOW);
    for (int c = 0; c < 3; c++) fsc_write_carrier(c, 1'b1);
    fsc_wait_offset(100);
    fsc_commit(frame);

    // one edge before the edge that applies the update
    decision = frame + fsc_frame_length + FSC_DECIDE;
    update_start = fsc_update_start(frame);
    fsc_commit_at(update_start - 2, decision, 1'b0, 1'b1, "one edge before the apply edge",
                  frame);

    // one to four edges after the raising decision
    for (int late = 1; late <= 4; late++) begin
      decision = frame + fsc_frame_length + FSC_DECIDE;
      fsc_commit_at(decision + late, decision, 1'b0, late == 4,
                    $sformatf("%0d edge%s after the decision", late, late == 1 ? "" : "s"),
                    frame);
    end

    // at the apply edge
    decision = frame + fsc_frame_length + FSC_DECIDE;
    update_start = fsc_update_start(frame);
    fsc_commit_at(update_start - 1, decision, 1'b0, 1'b1, "at the apply edge", frame);

    // the update after the last commit raises, and the polls judge it
    update_start = fsc_update_start(frame);
    if (update_start + 4 * FSC_POLL > slots)
      tb_error($sformatf("run of %0d slots ends before the last update is polled at %0d", slots,
                         update_start));
    fsc_watch(update_start + 4 * FSC_POLL);
    figure("fsc_commit_edge", $sformatf("%0d updates decided, %0d raises, threshold in force %0d",
                                        fsc_decisions, fsc_raises, fsc_eff[15:0]));
    if (int'(fsc_eff[15:0]) != fsc_thresh + fsc_thr_step)
      tb_error($sformatf("threshold in force %0d at the end, expected %0d", fsc_eff[15:0],
                         fsc_thresh + fsc_thr_step));
    run_until(slots);
  endtask

  // ==========================================================================
  // fsc_discarded: a discarded update keeps its frame in the window
  // ==========================================================================
  // Three quiet frames, at a threshold that no peak reaches, fill the window
  // history with signal and no noise. A loud frame at a lower threshold then
  // decides a raise that a commit discards after its decision edge. The frame
  // measured from the commit on, at the normal threshold, is about twice its
  // raise level on its own. Its window is far over the level with the loud
  // frame in the history, and would be about half of it with the three quiet
  // frames instead, so only the loud frame raises the threshold.
  localparam int  HIST_LOG2     = 12;
  localparam int  HIST_FRAMES   = 13;
  localparam real HIST_RMS      = 0.15;
  localparam int  HIST_QUIET    = 'hFFFF;
  localparam int  HIST_LOUD     = 8000;
  localparam int  HIST_THRESH   = 10000;
  localparam int  HIST_BUDGET   = 3440;     // 5.25 %, with the reset FSC_GUARD
  localparam int  HIST_THR_STEP = 64;
  localparam int  HIST_THR_MAX  = 16000;
  localparam int  HIST_FILL     = 3;        // quiet updates
  localparam int  HIST_WRITE    = 100;      // threshold write after F'
  localparam int  HIST_LATE     = 100;      // commit after the loud decision

  // A threshold written after F' is loaded at the frame start after it, so
  // the frame that ends at F' keeps its context and stays used
  task fsc_history_thresh(int frame, int level);
    cfr_cfg[15:0] = 16'(level);
    fsc_write_at(REG_CFR_CFG, cfr_cfg, frame + fsc_frame_length + HIST_WRITE, "");
  endtask

  // STATE, STATUS and every SHARE after the decision on frame
  task fsc_history_decided(int frame, bit raised, string what);
    int        decision = frame + fsc_frame_length + FSC_DECIDE;
    bit [31:0] state;
    bit [31:0] status;
    bit [31:0] share;
    run_until(decision + EDGE_READ);
    reg_read(REG_STATE, state);
    reg_read(REG_STATUS, status);
    for (int c = 0; c < fsc_carriers(); c++) reg_read(carrier_addr(c, CAR_SHARE), share);
    if (!state[STATE_UPDATE_PEND])
      tb_error($sformatf("%s: no update decided from frame %0d at edge %0d", what, frame,
                         decision));
    if (status[ST_THR_RAISED] != raised)
      tb_error($sformatf("%s: STATUS.THR_RAISED %0d after the decision on frame %0d, expected %0d",
                         what, status[ST_THR_RAISED], frame, raised));
    reg_write(REG_STATUS, 32'h1 << ST_THR_RAISED);
    tb_note($sformatf("%s: frame %0d judged at edge %0d, STATUS %08x", what, frame, decision,
                      status));
  endtask

  // Bank, threshold and weights in force after the swap at frame start
  task fsc_history_swapped(int frame, int level, string what);
    bit [31:0] eff;
    run_until(frame + FSC_POLL);
    reg_read(REG_CFR_EFF, eff);
    fsc_read_weights(fsc_weight);
    if (int'(eff[15:0]) != level || int'(eff[EFF_BANK]) == pulse_bank || !eff[EFF_ACTIVE])
      tb_error($sformatf("%s: CFR_EFF %08x from frame start %0d, expected threshold %0d, bank %0d",
                         what, eff, frame, level, 1 - pulse_bank));
    pulse_bank = eff[EFF_BANK];
  endtask

  task test_fsc_discarded();
    int        frame;
    int        command_edge;
    int        apply_edge = -1;
    int        slots = HIST_FRAMES << HIST_LOG2;
    bit [31:0] state;
    bit [31:0] status;
    fsc_stream = new(stimulus_rng, HIST_RMS);
    fsc_add(-30.0, 1, 1'b0, HIST_BUDGET);
    fsc_add(0.0, 2, 1'b1, HIST_BUDGET);
    fsc_add(30.0, 1, 1'b1, HIST_BUDGET);
    fsc_start(slots);
    if (fsc_carriers() < 3) begin
      end_test("fsc_discarded needs three carriers");
      return;
    end

    fsc_configure(HIST_LOG2, HIST_QUIET, 4, FSC_STEP, HIST_THR_STEP, HIST_THR_MAX);
    for (int c = 0; c < 3; c++) fsc_write_carrier(c, 1'b1);
    fsc_wait_offset(100);
    fsc_commit(frame);

    // quiet frames, each update applied two frames on
    for (int update = 0; update < HIST_FILL; update++) begin
      if (update == HIST_FILL - 1) fsc_history_thresh(frame, HIST_LOUD);
      fsc_history_decided(frame, 1'b0, "quiet frame");
      frame += 2 * fsc_frame_length;
      fsc_history_swapped(frame, update == HIST_FILL - 1 ? HIST_LOUD : HIST_QUIET,
                          "quiet update");
    end

    // loud frame, its raise discarded by a commit after the decision edge
    fsc_history_thresh(frame, HIST_THRESH);
    command_edge = frame + fsc_frame_length + FSC_DECIDE + HIST_LATE;
    fsc_write_at(REG_CMD, 32'h1 << CMD_COMMIT, command_edge, "");
    commit_pending = 1'b1;
    while (apply_edge < 0) begin
      run_slots(test_rng.range(8, 24));
      reg_read(REG_STATE, state);
      if (master.aborted) return;
      if (state[STATE_UPDATE_PEND])
        tb_error($sformatf("edge %0d: UPDATE_PEND set while a commit is pending",
                           master.done_edge));
      if (!state[STATE_COMMIT_PEND]) apply_edge = master.done_edge;
      else if (master.done_edge > command_edge + COMMIT_READY_SLOTS + fsc_frame_length) begin
        tb_error($sformatf("commit issued at edge %0d not applied by edge %0d", command_edge,
                           master.done_edge));
        return;
      end
    end
    commit_pending = 1'b0;
    frame = (apply_edge / fsc_frame_length) * fsc_frame_length;
    tb_note($sformatf("commit issued at edge %0d applied at frame start %0d", command_edge,
                      frame));
    reg_read(REG_STATUS, status);
    if (!status[ST_COMMIT_DONE] || !status[ST_THR_RAISED])
      tb_error($sformatf("STATUS %08x after the commit that discarded a raise", status));
    reg_write(REG_STATUS, (32'h1 << ST_COMMIT_DONE) | (32'h1 << ST_THR_RAISED));
    fsc_history_swapped(frame, HIST_THRESH, "commit");

    // the first frame under the commit raises through the loud frame alone
    fsc_history_decided(frame, 1'b1, "frame after the commit");
    frame += 2 * fsc_frame_length;
    fsc_history_swapped(frame, HIST_THRESH + HIST_THR_STEP, "raising update");
    figure("fsc_discarded", $sformatf("threshold in force %0d from frame start %0d",
                                      HIST_THRESH + HIST_THR_STEP, frame));
    run_until(slots);
  endtask

  // ==========================================================================
  // fsc_retune: one carrier retuned mid-capture and mid-frame
  // ==========================================================================
  // The command is given 2,200 slots into a frame of 8,192, while a Gram
  // capture runs and an update is pending. The pulse is ready within 3,072
  // slots, so the commit applies at the next frame start, where the stream
  // moves the carrier too.
  localparam int  RETUNE_SLOTS   = 200000;
  localparam int  RETUNE_OFFSET  = 2200;
  localparam int  RETUNE_CARRIER = 1;
  localparam real RETUNE_MHZ     = 33.0;

  task test_fsc_retune();
    int        frame_start;
    int        change;
    int        deadline;
    int        committed;
    int        period;
    int        next_decision;
    bit [31:0] state;
    bit [31:0] coefficients[COEF_ROWS*COEF_STRIDE];
    bit [31:0] data;
    string     layout;
    fsc_stream = new(stimulus_rng, 0.18);
    fsc_add(-40.0, 1, 1'b0, 1966);
    fsc_add(-12.0, 2, 1'b1, 5243);
    fsc_add(8.0, 1, 1'b1, 3277);
    fsc_add(55.0, 2, 1'b0, 2621);
    plant.set_peak_level(0.6);
    plant.receiver.set_latency(PLANT_LATENCY);
    plant.enabled = 1'b1;
    fsc_start(RETUNE_SLOTS);
    if (fsc_carriers() < 4) begin
      end_test("fsc_retune needs four carriers");
      return;
    end

    fsc_configure(FSC_LONG_LOG2, 11000, 4, FSC_STEP, 64, 14000);
    for (int c = 0; c < 4; c++) fsc_write_carrier(c, 1'b1);
    fsc_wait_offset(100);
    fsc_commit(frame_start);
    fsc_watch(frame_start + 8 * fsc_frame_length);

    // Two decisions give the update period, so the next decision frame is
    // known and adaptation is started in the frame before it
    deadline = edge_now() + 12 * fsc_frame_length;
    while (fsc_prev_decision < 0 && edge_now() < deadline) fsc_watch(edge_now() + FSC_POLL);
    if (fsc_prev_decision < 0) begin
      end_test("fsc_retune saw no two updates to time the retune");
      return;
    end
    period = fsc_last_decision - fsc_prev_decision;
    next_decision = fsc_last_decision + period;
    while (next_decision - FSC_DECIDE - fsc_frame_length < edge_now()) next_decision += period;
    fsc_watch(next_decision - FSC_DECIDE - fsc_frame_length + 3 * FSC_DECIDE);
    adapt_enable(1'b1);
    fsc_watch(next_decision - FSC_DECIDE + RETUNE_OFFSET - 40);
    change = fsc_next_frame(edge_now());

    // committed set before the command
    reg_read(REG_STATE, state);
    committed = int'(state[STATE_COEF_COMMIT]);
    if (state[STATE_ENGINE+:4] != ENGINE_CAPTURE)
      tb_error($sformatf("engine in state %0d at the retune, expected a capture",
                         state[STATE_ENGINE+:4]));
    else cover_hit("retune during a capture");
    for (int k = 1; k <= dpd_order; k++)
      for (int m = 0; m < dpd_memory; m++)
        reg_read(coef_addr(committed, k, m), coefficients[COEF_STRIDE*(k-1)+m]);

    fsc_carrier[RETUNE_CARRIER].mhz = RETUNE_MHZ;
    reg_write(carrier_addr(RETUNE_CARRIER, CAR_SH_FREQ), freq_word(RETUNE_MHZ));
    fsc_stream.schedule(RETUNE_CARRIER, change, RETUNE_MHZ, 1.0);
    fsc_commit(frame_start, 1'b1);
    if (frame_start != change) tb_error("the retune did not apply where the stream moved");

    // committed coefficients kept, adaptation frozen, then stopped
    reg_read(REG_STATE, state);
    if (int'(state[STATE_COEF_COMMIT]) != committed || state[STATE_TRIAL])
      tb_error($sformatf("STATE %08x after the retune, committed bank was %0d", state,
                         committed));
    for (int k = 1; k <= dpd_order; k++)
      for (int m = 0; m < dpd_memory; m++) begin
        reg_read(coef_addr(committed, k, m), data);
        if (data != coefficients[COEF_STRIDE*(k-1)+m])
          tb_error($sformatf("committed a[%0d][%0d] %08x after the retune, was %08x", k, m, data,
                             coefficients[COEF_STRIDE*(k-1)+m]));
      end
    adapt_disable();
    fsc_watch(change + FSC_TAIL + FSC_OOB_SLOTS + 2 * fsc_frame_length);

    // the check measures both sides, leaving out the pulses that straddle the change
    layout = "";
    for (int c = 0; c < 4; c++)
      layout = {layout, $sformatf("%0.3f:%0.3f ", c == RETUNE_CARRIER ? RETUNE_MHZ : fsc_carrier[c].mhz,
                                  fsc_rate_mhz(fsc_carrier[c].pulse_class))};
    trace.param("layout_after", layout);
    trace.param("reference_after", "before");
    trace_record($sformatf("M before %0d %0d", change - FSC_TAIL - FSC_OOB_SLOTS + DAC_OFFSET,
                           change - FSC_TAIL - 1 + DAC_OFFSET));
    trace_record($sformatf("M after %0d %0d", change + FSC_TAIL + DAC_OFFSET,
                           change + FSC_TAIL + FSC_OOB_SLOTS - 1 + DAC_OFFSET));
    trace_record($sformatf("T before cfr_oob <= %0.1f", FSC_OOB_DBC));
    trace_record($sformatf("T after cfr_oob <= %0.1f", FSC_OOB_DBC));
    for (int c = 0; c < 4; c++)
      if (c != RETUNE_CARRIER)
        trace_record($sformatf("T after cfr_evm_shift_%0d <= %0.1f", c, FSC_SHIFT_DB));
    run_until(RETUNE_SLOTS);
  endtask

  // ==========================================================================
  // fsc_zero_weight: a kept carrier of weight zero given a budget
  // ==========================================================================
  // The first commit enables carrier 0 with no budget, so its weight is
  // zero. The second gives it a budget while it stays enabled, and the kept
  // weights then sum to zero, so the carrier is seeded from its budget.
  localparam int        ZERO_WEIGHT_SLOTS  = 14000;
  localparam int        ZERO_WEIGHT_GAP    = 2000;      // cycles between the commits
  localparam real       ZERO_WEIGHT_RMS    = 5000.0;    // LSB, white Gaussian
  localparam int        ZERO_WEIGHT_LENGTH = 16384;     // samples, looped
  localparam bit [31:0] ZERO_WEIGHT_FREQ   = 32'h0100_0000;
  localparam int        ZERO_WEIGHT_THRESH = 32'h2800;    // about twice the rms
  localparam int        ZERO_WEIGHT_BUDGET = 32'h1000;

  function void load_gaussian(int length, real rms);
    shortint noise_i[];
    shortint noise_q[];
    real     sigma = rms / $sqrt(2.0);
    real     u1;
    real     u2;
    noise_i = new[length];
    noise_q = new[length];
    foreach (noise_i[n]) begin
      u1 = stimulus_rng.uniform();
      u2 = stimulus_rng.uniform();
      if (u1 < 1.0e-300) u1 = 1.0e-300;
      noise_i[n] = saturate16(round_real(sigma * $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2)));
      noise_q[n] = saturate16(round_real(sigma * $sqrt(-2.0 * $ln(u1)) * $sin(2.0 * PI * u2)));
    end
    source.load(noise_i, noise_q);
  endfunction

  task test_fsc_zero_weight();
    int frame_start;
    load_gaussian(ZERO_WEIGHT_LENGTH, ZERO_WEIGHT_RMS);
    start_test(ZERO_WEIGHT_SLOTS);

    configure_cfr(FRAME_LOG2_MIN, ZERO_WEIGHT_THRESH, 4, 1'b1);
    reg_write(carrier_addr(0, CAR_SH_FREQ), ZERO_WEIGHT_FREQ);
    reg_write(carrier_addr(0, CAR_SH_CFG), sh_cfg_value(1'b1, 1));
    reg_write(carrier_addr(0, CAR_SH_BUDGET), 32'h0);
    commit(frame_start);
    if (weight_in_force[0] != 0)
      tb_error($sformatf("carrier 0 weight %0d predicted with no budget, expected 0",
                         weight_in_force[0]));

    run_slots(ZERO_WEIGHT_GAP);
    reg_write(carrier_addr(0, CAR_SH_BUDGET), 32'(ZERO_WEIGHT_BUDGET));
    commit(frame_start);
    if (weight_in_force[0] != FSC_WEIGHT_ONE)
      tb_error($sformatf("carrier 0 weight %0d predicted after its budget was set, expected %0d",
                         weight_in_force[0], FSC_WEIGHT_ONE));
    else cover_hit("kept weights of zero seeded from the budgets");
    run_until(ZERO_WEIGHT_SLOTS);
  endtask

  // ==========================================================================
  // fsc_offset_write: THRESH and THR_MAX written under a raised threshold
  // ==========================================================================
  // Budgets of 0.1 % put every carrier far over its raise level, so each
  // used frame raises the threshold by THR_STEP. Right after an update has
  // applied an offset O, THRESH is written as 0x8000 - O/2, so that
  // THRESH + O lies above THR_MAX and below 0xFFFF. The frame of the write is
  // not used, because the next one has another threshold in force, so O
  // stays until the next frame start at least. After THRESH is restored and
  // the threshold has risen again, THR_MAX is written below THRESH + O.
  localparam int  OFFSET_SLOTS    = 21000;
  localparam real OFFSET_RMS      = 0.3;
  localparam int  OFFSET_BUDGET   = 32'h0040;
  localparam int  OFFSET_THRESH   = 32'h3000;
  localparam int  OFFSET_WINDOW   = 4;
  localparam int  OFFSET_STEP     = 32'h1000;
  localparam int  OFFSET_MAX      = 32'h7FFF;
  localparam int  OFFSET_MIN      = 32'h1000;   // least offset O of a case
  localparam int  OFFSET_LATEST   = 400;        // slots into the frame of the write
  localparam int  OFFSET_LOWERED  = 32'h0800;   // THR_MAX below THRESH + O by this

  // Polls CFR_EFF until an update swaps the pulse bank with an offset of at
  // least OFFSET_MIN in force, and returns in the frame it applied in
  task offset_wait_raised(int limit, string what, output int offset);
    bit [31:0] last;
    bit [31:0] eff;
    offset = -1;
    reg_read(REG_CFR_EFF, last);
    while (edge_now() < limit && !finished) begin
      run_slots(FSC_POLL);
      reg_read(REG_CFR_EFF, eff);
      if (eff[EFF_BANK] != last[EFF_BANK] && edge_now() % fsc_frame_length < OFFSET_LATEST &&
          int'(eff[15:0]) - int'(cfr_cfg[15:0]) >= OFFSET_MIN) begin
        offset = int'(eff[15:0]) - int'(cfr_cfg[15:0]);
        tb_note($sformatf("%s: offset %0d in force from frame start %0d", what, offset,
                          (edge_now() / fsc_frame_length) * fsc_frame_length));
        return;
      end
      last = eff;
    end
    tb_error($sformatf("%s: no raise to an offset of %0d or more by edge %0d", what, OFFSET_MIN,
                       edge_now()));
  endtask

  // CFR_EFF from the frame start that first samples a write completed at
  // edge done, with THRESH and O as the threshold rule gives them
  task offset_check_in_force(int done, int thresh, int offset, string what);
    int        apply_frame = fsc_next_frame(done + 1);
    int        expected = thresh + offset;
    bit [31:0] eff;
    if (expected > 32'hFFFF) expected = 32'hFFFF;
    run_until(apply_frame + 16);
    reg_read(REG_CFR_EFF, eff);
    tb_note($sformatf("%s: CFR_EFF %08x from frame start %0d, THRESH %0d, offset %0d", what, eff,
                      apply_frame, thresh, offset));
    if (int'(eff[15:0]) != expected || eff[19:16] != 4'(OFFSET_WINDOW) || !eff[EFF_ACTIVE])
      tb_error($sformatf("%s: CFR_EFF %08x from frame start %0d, expected threshold %0d window %0d",
                         what, eff, apply_frame, expected, OFFSET_WINDOW));
  endtask

  task test_fsc_offset_write();
    int frame_start;
    int offset;
    int thresh;
    int thr_max;
    fsc_stream = new(stimulus_rng, OFFSET_RMS);
    fsc_add(-30.0, 1, 1'b0, OFFSET_BUDGET);
    fsc_add(0.0, 1, 1'b1, OFFSET_BUDGET);
    fsc_add(30.0, 1, 1'b0, OFFSET_BUDGET);
    fsc_start(OFFSET_SLOTS);
    if (fsc_carriers() < 3) begin
      end_test("fsc_offset_write needs three carriers");
      return;
    end

    fsc_configure(FRAME_LOG2_MIN, OFFSET_THRESH, OFFSET_WINDOW, FSC_STEP, OFFSET_STEP,
                  OFFSET_MAX);
    for (int c = 0; c < 3; c++) fsc_write_carrier(c, 1'b1);
    commit(frame_start);

    // THRESH + O above THR_MAX
    offset_wait_raised(OFFSET_SLOTS / 2, "before the THRESH write", offset);
    if (offset < 0) return;
    thresh = 32'h8000 - offset / 2;
    cfr_cfg = {12'h0, 4'(OFFSET_WINDOW), 16'(thresh)};
    reg_write(REG_CFR_CFG, cfr_cfg);
    cover_hit("THRESH written with THRESH + O above THR_MAX");
    offset_check_in_force(master.done_edge, thresh, offset, "THRESH above THR_MAX - O");

    // THRESH restored, then THR_MAX below THRESH + O
    cfr_cfg = {12'h0, 4'(OFFSET_WINDOW), 16'(OFFSET_THRESH)};
    reg_write(REG_CFR_CFG, cfr_cfg);
    offset_check_in_force(master.done_edge, OFFSET_THRESH, offset, "THRESH restored");
    offset_wait_raised(OFFSET_SLOTS - 4 * fsc_frame_length, "before the THR_MAX write", offset);
    if (offset < 0) return;
    thr_max = OFFSET_THRESH + offset - OFFSET_LOWERED;
    reg_write(REG_FSC_THR, {16'(thr_max), 16'(OFFSET_STEP)});
    cover_hit("THR_MAX written below THRESH + O");
    offset_check_in_force(master.done_edge, OFFSET_THRESH, offset, "THR_MAX below THRESH + O");
    run_until(OFFSET_SLOTS);
  endtask

  // ==========================================================================
  // fsc_offset_hold: THRESH written while an evaluation pair holds the CFR state
  // ==========================================================================
  // Budgets of 0.1 % make every used frame raise the threshold. FSC_EN is
  // cleared once the first raise has applied an offset O, and one iteration
  // of the adaptation loop is started. In the first held frame THRESH is
  // written to 0x7000, so that THRESH + O lies above THR_MAX. FSC_EN is set
  // again for one frame start F', chosen from the length of the reference
  // capture so that F' is held and the decision at F' + 2048 comes after the
  // hold. That decision must raise on the held threshold, and CFR_EFF must
  // read THRESH + O from the first frame start after the hold and
  // THRESH + O + THR_STEP from the one that applies the raise.
  localparam int HOLD_SLOTS      = 100000;
  localparam int HOLD_THRESH     = 32'h1800;
  localparam int HOLD_WINDOW     = 4;
  localparam int HOLD_STEP       = 32'h1000;
  localparam int HOLD_MAX        = 32'h7FFF;
  localparam int HOLD_THRESH_NEW = 32'h7000;
  localparam int HOLD_BUDGET     = 32'h0040;
  localparam int HOLD_INTERVAL   = 16;         // CAPTURE_INTERVAL, two stimulus periods
  localparam int HOLD_ENTRY_LEAD = 200;        // a capture state shows from about F + 401
  localparam int HOLD_SETTLE     = 16;         // edges after a frame start before a read
  localparam int HOLD_RAISED_LAG = 8;          // decision edge to THR_RAISED, with the read

  // The frame start of a capture whose state was first seen at edge entry
  function int hold_capture_frame(int entry);
    return ((entry - HOLD_ENTRY_LEAD) / fsc_frame_length) * fsc_frame_length;
  endfunction

  // Reads CFR_EFF between two frame starts, settled after the first of them
  task hold_read_eff(int from, string what, output bit [31:0] eff);
    run_until(from);
    reg_read(REG_CFR_EFF, eff);
    if ((from - 3) / fsc_frame_length != master.done_edge / fsc_frame_length)
      tb_error($sformatf("%s: CFR_EFF read from edge %0d to %0d, across a frame start", what, from,
                         master.done_edge));
  endtask

  task hold_expect_eff(int from, int thresh, int offset, bit bank, string what);
    bit [31:0] eff;
    int        expected = thresh + offset;
    if (expected > 32'hFFFF) expected = 32'hFFFF;
    hold_read_eff(from, what, eff);
    tb_note($sformatf("%s: CFR_EFF %08x at edge %0d, THRESH %04x, offset %04x", what, eff,
                      master.done_edge, thresh, offset));
    if (int'(eff[15:0]) != expected || eff[19:16] != 4'(HOLD_WINDOW) || !eff[EFF_ACTIVE] ||
        eff[EFF_BANK] != bank)
      tb_error($sformatf("%s: CFR_EFF %08x, expected threshold %04x window %0d bank %0d active",
                         what, eff, expected, HOLD_WINDOW, bank));
  endtask

  task test_fsc_offset_hold();
    int        carriers;
    int        commit_frame;
    int        offset;
    int        reference_frame;
    int        reference_length;
    int        evaluation_frame;
    int        held_start;
    int        decision;
    int        enable_edge;
    int        thresh_edge;
    int        held_seen = -1;
    int        hold_left = -1;
    int        pending_edge = -1;
    int        last_held = -1;
    int        after_frame;
    int        apply_frame;
    bit        bank;
    bit [31:0] eff;
    bit [31:0] cfg;
    bit [31:0] status;
    string     missing = "";

    adapt_setup(HOLD_SLOTS, 4 * HOLD_SLOTS);
    fsc_configure(FRAME_LOG2_MIN, HOLD_THRESH, HOLD_WINDOW, FSC_STEP, HOLD_STEP, HOLD_MAX);
    reg_write(REG_ADP_SCHED, {8'h0, 8'h04, 8'h02, 8'(HOLD_INTERVAL)});
    carriers = (num_carriers < modulator.carriers.size()) ? num_carriers :
               modulator.carriers.size();
    for (int c = 0; c < carriers; c++) begin
      vl_carrier copy = new(modulator.carriers[c].mhz, modulator.carriers[c].pulse_class,
                            modulator.carriers[c].qam16, HOLD_BUDGET);
      write_carrier(c, copy, 1'b1);
    end
    commit(commit_frame);

    // first raise, then the controller off
    do begin
      run_slots(FSC_POLL);
      reg_read(REG_CFR_EFF, eff);
    end while (eff[15:0] == 16'(HOLD_THRESH) && edge_now() < commit_frame + 8 * fsc_frame_length);
    reg_write(REG_FSC_CFG, FSC_CFG_RESET & ~(32'h1 << FSC_EN));
    offset = int'(eff[15:0]) - HOLD_THRESH;
    bank = eff[EFF_BANK];
    if (offset <= 0) begin
      end_test($sformatf("fsc_offset_hold not reached: no raise by edge %0d", edge_now()));
      return;
    end
    if (offset != HOLD_STEP)
      tb_error($sformatf("threshold in force %04x after the first raise, THRESH %04x THR_STEP %04x",
                         eff[15:0], HOLD_THRESH, HOLD_STEP));
    tb_note($sformatf("offset %04x in force, FSC_EN cleared at edge %0d", offset,
                      master.done_edge));

    // THRESH written in the first held frame
    watch_cfr = 1'b1;
    adapt_enable(1'b0);
    wait_engine(ENGINE_REFERENCE, ITERATION_TIMEOUT, "fsc_offset_hold reference capture");
    if (finished) return;
    reference_frame = hold_capture_frame(engine_entry_edge);
    cfr_cfg = {12'h0, 4'(HOLD_WINDOW), 16'(HOLD_THRESH_NEW)};
    reg_write(REG_CFR_CFG, cfr_cfg);
    thresh_edge = master.done_edge;
    reg_write(REG_STATUS, 32'h1 << ST_THR_RAISED);
    if (thresh_edge >= reference_frame + fsc_frame_length - 1)
      tb_error($sformatf("THRESH write completed at edge %0d, after the first held frame start %0d",
                         thresh_edge, reference_frame + fsc_frame_length));
    hold_expect_eff(reference_frame + fsc_frame_length + HOLD_SETTLE, HOLD_THRESH, offset, bank,
                    "first frame start after the THRESH write");
    reg_check(REG_CFR_CFG, cfr_cfg, '1, "CFR_CFG after the THRESH write");

    // F' from the length of the reference capture
    wait_engine_left(ENGINE_REFERENCE, ITERATION_TIMEOUT, "fsc_offset_hold reference capture");
    reference_length = engine_entry_edge - reference_frame;
    wait_engine(ENGINE_EVALUATE, ITERATION_TIMEOUT, "fsc_offset_hold evaluation capture");
    if (finished) return;
    evaluation_frame = hold_capture_frame(engine_entry_edge);
    held_start = ((evaluation_frame + reference_length - fsc_frame_length / 2) /
                  fsc_frame_length) * fsc_frame_length;
    decision = held_start + FSC_DECIDE;
    tb_note($sformatf({"reference capture from frame start %0d for %0d edges, evaluation capture ",
                       "from %0d, FSC_EN for frame start %0d"}, reference_frame, reference_length,
                      evaluation_frame, held_start));

    // FSC_EN set for F' alone
    if (held_start - fsc_frame_length <= edge_now()) begin
      tb_error($sformatf("fsc_offset_hold not reached: F' %0d chosen at edge %0d, too late",
                         held_start, edge_now()));
      return;
    end
    poll_for(held_start - fsc_frame_length + HOLD_SETTLE - edge_now());
    reg_read(REG_STATE, status);
    if (status[STATE_UPDATE_PEND]) tb_error("UPDATE_PEND set before FSC_EN is set in the hold");
    reg_write(REG_FSC_CFG, FSC_CFG_RESET);
    enable_edge = master.done_edge;
    if (enable_edge >= held_start - 1)
      tb_error($sformatf("FSC_EN write completed at edge %0d, not before F' %0d", enable_edge,
                         held_start));
    poll_for(held_start + HOLD_SETTLE - edge_now());
    reg_write(REG_FSC_CFG, FSC_CFG_RESET & ~(32'h1 << FSC_EN));
    hold_expect_eff(held_start + HOLD_SETTLE + 40, HOLD_THRESH, offset, bank,
                    "held frame start F'");
    poll_state();
    if (engine == ENGINE_EVALUATE) held_seen = master.done_edge;

    // the decision, after the hold
    while (edge_now() < decision + HOLD_RAISED_LAG + 2 * STATE_POLL && !finished) begin
      run_slots(STATE_POLL);
      poll_state();
      if (engine == ENGINE_EVALUATE || engine == ENGINE_REFERENCE) last_held = master.done_edge;
      else if (hold_left < 0) begin
        hold_left = master.done_edge;
        tb_note($sformatf({"fsc_offset_hold set up: THRESH %04x written at edge %0d in the hold ",
                           "from frame start %0d, FSC_EN set at edge %0d for F' %0d, hold left ",
                           "by edge %0d, decision due at edge %0d on THRESH %04x + O %04x"},
                          HOLD_THRESH_NEW, thresh_edge, reference_frame, enable_edge, held_start,
                          hold_left, decision, HOLD_THRESH, offset));
      end
      if (state_word[STATE_UPDATE_PEND] && pending_edge < 0) pending_edge = master.done_edge;
    end
    reg_read(REG_STATUS, status);

    if (held_seen < 0) missing = "F' not seen inside the evaluation capture";
    else if (hold_left < 0 || hold_left >= decision)
      missing = $sformatf("hold not left before the decision edge %0d", decision);
    else if (pending_edge < 0) missing = $sformatf("no update decided by edge %0d", edge_now());
    else if (!status[ST_THR_RAISED]) missing = "the decision did not raise the threshold";
    if (missing != "") begin
      tb_error({"fsc_offset_hold not reached: ", missing});
      return;
    end
    if (pending_edge < decision)
      tb_error($sformatf("UPDATE_PEND seen at edge %0d, before the decision edge %0d",
                         pending_edge, decision));
    tb_note($sformatf("fsc_offset_hold reached: raise decided at edge %0d, UPDATE_PEND seen at %0d",
                      decision, pending_edge));
    cover_hit("raise decided after a hold on the held threshold");

    // THRESH + O after the hold, THRESH + O + THR_STEP from the raise
    reg_read(REG_CFR_CFG, cfg);
    after_frame = (edge_now() / fsc_frame_length) * fsc_frame_length;
    if (after_frame <= last_held) after_frame += fsc_frame_length;
    hold_expect_eff(after_frame + HOLD_SETTLE, int'(cfg[15:0]), offset, bank, "after the hold");
    apply_frame = held_start + 2 * FSC_DECIDE;
    poll_for(apply_frame - 4 * STATE_POLL - edge_now());
    if (engine == ENGINE_REFERENCE || engine == ENGINE_EVALUATE)
      tb_error($sformatf("edge %0d: engine %0d holds the CFR state before frame start %0d",
                         master.done_edge, engine, apply_frame));
    hold_expect_eff(apply_frame - 2 * STATE_POLL, int'(cfg[15:0]), offset, bank,
                    "before the raise applies");
    hold_expect_eff(apply_frame + HOLD_SETTLE, int'(cfg[15:0]), offset + HOLD_STEP, !bank,
                    "raise applied");
    reg_read(REG_STATE, status);
    if (status[STATE_UPDATE_PEND])
      tb_error($sformatf("UPDATE_PEND set after frame start %0d", apply_frame));
    run_until(HOLD_SLOTS);
  endtask

  // ==========================================================================
  // fsc_build: short fair-share run on any carrier count
  // ==========================================================================
  localparam int BUILD_SLOTS = 100000;

  task test_fsc_build();
    int frame_start;
    bit live[];
    fsc_add_standard(num_carriers, 0.18);
    fsc_start(BUILD_SLOTS);
    fsc_configure(FSC_FRAME_LOG2, (fsc_carriers() == 1) ? 8000 : 11000, 4, 16, 64, 14000);
    for (int c = 0; c < fsc_carriers(); c++) fsc_write_carrier(c, 1'b1);
    fsc_wait_offset(100);
    fsc_commit(frame_start);
    fsc_record_frames = 1'b1;
    fsc_watch(BUILD_SLOTS - 2 * fsc_frame_length);
    figure("fsc_build", $sformatf("%0d carriers, %0d updates", fsc_carriers(), fsc_decisions));
    if (fsc_decisions < 6) tb_error($sformatf("only %0d updates decided", fsc_decisions));
    fsc_live_all(live);
    fsc_check_shares(FSC_SETTLED, live, "shares", 1'b0);
    if (fsc_carriers() == 1 && fsc_weight[0] != FSC_WEIGHT_ONE)
      tb_error($sformatf("single carrier weight %0d", fsc_weight[0]));
    run_until(BUILD_SLOTS);
  endtask

  // ==========================================================================
  // fsc_papr: the CFR targets on eight carriers
  // ==========================================================================
  // The controller converges first, then a window of MEASURE_SLOTS samples
  // is measured by the check. The long run holds over a million samples for
  // the 1e-4 point. The shortened run judges the count above 7.0 dB against
  // the binomial spread of the 1e-4 expectation instead.
  localparam int  PAPR_CONVERGE  = 200000;
  localparam int  PAPR_MEASURE   = 196608;
  localparam real PAPR_RMS       = 0.15;
  localparam int  PAPR_THRESH    = 10300;

  // Mixed layout (+MIXED): three widths, class 0 among them, QPSK and
  // 16-QAM, budgets from 3 % to 8 %
  localparam real PAPR_MHZ[8]    = '{-52.0, -38.0, -22.0, -2.0, 12.0, 29.0, 46.0, 60.0};
  localparam int  PAPR_CLASS[8]  = '{1, 1, 2, 1, 0, 2, 1, 1};
  localparam bit  PAPR_QAM16[8]  = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0};
  localparam int  PAPR_BUDGET[8] = '{3277, 5243, 2621, 3932, 1966, 4588, 2294, 3932};

  task test_fsc_papr();
    int frame_start;
    int measure_slots = PAPR_MEASURE;
    int first;
    int slots;
    bit live[];
    void'($value$plusargs("MEASURE_SLOTS=%d", measure_slots));
    if ($test$plusargs("MIXED")) begin
      fsc_stream = new(stimulus_rng, PAPR_RMS);
      for (int c = 0; c < MAX_CARRIERS; c++)
        fsc_add(PAPR_MHZ[c], PAPR_CLASS[c], PAPR_QAM16[c], PAPR_BUDGET[c]);
    end else begin
      fsc_add_standard(MAX_CARRIERS, PAPR_RMS);
    end
    slots = PAPR_CONVERGE + measure_slots + 8 * (1 << FSC_FRAME_LOG2);
    fsc_start(slots);
    if (fsc_carriers() < 8) begin
      end_test("fsc_papr needs eight carriers");
      return;
    end

    fsc_configure(FSC_FRAME_LOG2, PAPR_THRESH, 4, FSC_STEP, 64, 16000);
    for (int c = 0; c < 8; c++) fsc_write_carrier(c, 1'b1);
    fsc_wait_offset(100);
    fsc_commit(frame_start);
    fsc_watch(frame_start + PAPR_CONVERGE);

    first = fsc_next_frame(edge_now());
    fsc_record_frames = 1'b1;
    fsc_watch(first + measure_slots + fsc_frame_length);
    figure("fsc_papr", $sformatf("%0d updates, %0d raises, threshold in force %0d, %0d samples measured",
                                 fsc_decisions, fsc_raises, fsc_eff[15:0], measure_slots));
    fsc_live_all(live);
    fsc_check_shares(FSC_SETTLED, live, "shares");

    trace_record($sformatf("M measure %0d %0d", first + DAC_OFFSET,
                           first + measure_slots - 1 + DAC_OFFSET));
    if (measure_slots >= FSC_CCDF_MIN) trace_record($sformatf("T measure papr <= %0.1f", FSC_PAPR_DB));
    else trace_record($sformatf("T measure ccdf7_z <= %0.1f", FSC_CCDF_SIGMA));
    trace_record($sformatf("T measure cfr_oob <= %0.1f", FSC_OOB_DBC));
    for (int c = 0; c < 8; c++) begin
      trace_record($sformatf("T measure cfr_evm_%0d <= %0.3f", c,
                             100.0 * real'(sh_budget[c][15:0]) / 65536.0));
      trace_record($sformatf("T measure cfr_share_%0d <= %0.1f", c, FSC_SHARE_DB));
    end
    run_until(slots);
  endtask
