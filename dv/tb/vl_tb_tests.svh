// ============================================================================
// vl_tb_tests.svh : top-level tests
// ============================================================================

// ----------------------------------------------------------------------------
// Threshold edge and recommit stimulus
// ----------------------------------------------------------------------------
localparam int  THRESH_GAIN       = 26981;
localparam int  THRESH_SHIFT      = 12;
localparam int  CORDIC_STEPS      = 16;
localparam real CORDIC_SCALE      = 6.5870408;  // four times the CORDIC gain
localparam int  PULSE_SPAN        = 255;
localparam int  INJECT_LEAD       = 32;
localparam int  SEARCH_TRIES      = 400;
localparam int  SEARCH_REACH      = 4;
localparam int  EDGE_REPEATS      = 4;
localparam int  TIE_MEMBERS       = 3;
localparam int  TIE_LEVEL         = 19661;      // 0.6 of full scale
localparam int  FOLLOWER_LEVEL    = 22938;      // 0.7 of full scale
localparam int  FOLLOWER_FIRST    = 30;
localparam int  FOLLOWER_SPACING  = 20;
localparam int  GROUP_SPACING     = 600;
localparam int  THRESH_EDGE_SLOTS = 32000;
localparam int  RECOMMIT_SLOTS    = 30000;
localparam int  RECOMMIT_THRESH   = 8520;
localparam int  RECOMMIT_WINDOW   = 4;
localparam int  RECOMMIT_LEAD_MAX = 600;

// ----------------------------------------------------------------------------
// Counter collision
// ----------------------------------------------------------------------------
localparam int  COLLIDE_SLOTS     = 12000;
localparam int  COLLIDE_RUN       = 1400;     // underflow slots, the clear in the middle
localparam int  COUNT_LATENCY     = 300;      // event to counter, at most

// ----------------------------------------------------------------------------
// Rejections, power step and step halvings
// ----------------------------------------------------------------------------
// PLANT_DELAY 98 against the plant latency of 130.4 puts the correlation peak
// at lag 65.4, beyond the last lag of 63. GAIN_MIN is 1.0 in Q2.6, above the
// receiver gain of 0.71. The accepted capture before them is delayed 4
// samples more than the GAIN captures, and the receiver phase then turns, so
// that a rejected capture that wrote its own results would change both
// ADP_DELAY and ADP_GINV. In the trial phases, half the receiver gain lies
// below the reset GAIN_MIN of 0.5, and the latency and phase move between
// the capture kept and the one rejected. CAPTURE_INTERVAL 4 leaves more than a
// frame after a rejection or a trial swap for the plant to change before the
// next capture.
localparam int  REJECT_PLANT_DELAY = 98;
localparam int  REJECT_GAIN_MIN    = 64;
localparam int  KEPT_PLANT_DELAY   = 124;
localparam real REJECT_PHASE_TURN  = 40.0;    // degrees
localparam real REJECT_LATENCY     = 2.0;     // samples
localparam real REJECT_GAIN_SCALE  = 0.5;     // receiver gain 0.355, below the reset GAIN_MIN
localparam int  REJECT_INTERVAL    = 4;       // CAPTURE_INTERVAL of the trial phases
localparam int  REJECT_READS_AFTER = 4;
localparam real POWER_STEP_DB      = 3.0;
localparam int  POWER_STEP_LEAD    = 64;      // slots from the trial swap to the frame start
localparam int  HALVE_ROUNDS       = 10;
localparam int  HALVINGS_MAX       = 8;

// ----------------------------------------------------------------------------
// Full-scale actuator terms
// ----------------------------------------------------------------------------
localparam bit [31:0] FULL_SCALE_WORD  = 32'h8000_8000;  // I = Q = -32768
localparam int        FULL_SCALE_SLOTS = 4500;
localparam int        FULL_SCALE_HOLD  = 1200;           // slots a set stays in force
localparam int        ACT_INVG         = 39797;
localparam int        ACT_Q15_MAX      = 65535;

class vl_tests extends vl_env;

  function new(virtual vl_sys_if sys, virtual vl_axis_if axis, virtual vl_apb_if apb,
               int num_carriers, int dpd_order, int dpd_memory, int cap_depth,
               string test_name, int seed);
    super.new(sys, axis, apb, num_carriers, dpd_order, dpd_memory, cap_depth, test_name, seed);
  endfunction

  // ==========================================================================
  // Common steps
  // ==========================================================================
  // slots is the least number of DAC records the test will write
  task start_test(int slots);
    trace.param_int("slots", slots);
    if (!$test$plusargs("MAX_CYCLES=")) max_cycles = 3 * slots + 40000;
    release_reset(6);
  endtask

  task load_stream(int length, real rms);
    shortint stream_i[];
    shortint stream_q[];
    modulator.generate_samples(length, rms, stream_i, stream_q);
    source.load(stream_i, stream_q);
  endtask

  // Full-scale corner values every spacing samples, to reach saturation paths
  function void insert_corners(int spacing);
    shortint corner_i[8] = '{32767, -32768, 32767, -32768, 0, -32768, 32767, -1};
    shortint corner_q[8] = '{32767, -32768, -32768, 32767, -32768, 0, 1, 32767};
    for (int n = spacing; n < source.stream_i.size(); n += spacing) begin
      source.stream_i[n] = corner_i[(n/spacing)%8];
      source.stream_q[n] = corner_q[(n/spacing)%8];
    end
  endfunction

  task write_ctrl_bit(int index, bit value);
    bit [31:0] next = ctrl;
    next[index] = value;
    reg_write(REG_CTRL, next);
  endtask

  // The fair-share controller is disabled (FSC_EN clear) and its other
  // fields keep their reset values, so that the weights, threshold and pulse
  // bank stay exactly as committed and only FSC_EN keeps it quiet.
  task configure_cfr(int log2_frame, int thresh, int window, bit enable);
    reg_write(REG_FRAME, 32'(log2_frame));
    reg_write(REG_CFR_CFG, {12'h0, 4'(window), 16'(thresh)});
    reg_write(REG_FSC_CFG, FSC_CFG_RESET & ~(32'h1 << FSC_EN));
    cfr_cfg = {12'h0, 4'(window), 16'(thresh)};
    write_ctrl_bit(CTRL_CFR_EN, enable);
  endtask

  task write_carrier(int carrier, vl_carrier settings, bit enable);
    reg_write(carrier_addr(carrier, CAR_SH_FREQ), freq_word(settings.mhz));
    reg_write(carrier_addr(carrier, CAR_SH_CFG), sh_cfg_value(enable, settings.pulse_class));
    reg_write(carrier_addr(carrier, CAR_SH_BUDGET), 32'(settings.budget));
  endtask

  function bit any_carrier_enabled();
    for (int c = 0; c < num_carriers; c++) if (sh_cfg[c][0]) return 1'b1;
    return 1'b0;
  endfunction

  // Weights of a commit: kept while enabled, seeded from the shadow budgets
  // when newly enabled or when the kept weights sum to zero, then normalized
  function void commit_weights(output int weight[MAX_CARRIERS]);
    longint value[MAX_CARRIERS];
    longint budget_sum = 0;
    longint kept_sum = 0;
    longint total = 0;
    for (int c = 0; c < num_carriers; c++) begin
      if (!sh_cfg[c][0]) continue;
      budget_sum += longint'(sh_budget[c]);
      if (enabled_in_force[c]) kept_sum += weight_in_force[c];
    end
    for (int c = 0; c < MAX_CARRIERS; c++) begin
      value[c] = 0;
      if (c >= num_carriers || !sh_cfg[c][0]) continue;
      if (enabled_in_force[c] && kept_sum != 0) value[c] = weight_in_force[c];
      else if (budget_sum != 0) value[c] = (longint'(sh_budget[c]) * 16384) / budget_sum;
      total += value[c];
    end
    for (int c = 0; c < MAX_CARRIERS; c++)
      weight[c] = (total == 0) ? 0 : int'((value[c] * 16384) / total);
  endfunction

  function bit [31:0] expected_state();
    bit [31:0] value = '0;
    value[STATE_COMMIT_PEND] = commit_pending;
    value[STATE_PULSE_BANK] = 1'(pulse_bank);
    value[STATE_PULSE_VALID] = pulse_valid;
    value[STATE_COEF_ACTIVE] = 1'(coef_active);
    value[STATE_COEF_COMMIT] = 1'(coef_active);
    value[STATE_HOST_LOADED] = host_loaded[0];
    value[STATE_HOST_LOADED+1] = host_loaded[1];
    return value;
  endfunction

  // SYNTH_BUSY is left out because its timing is implementation-defined
  task check_state(string when);
    reg_check(REG_STATE, expected_state(), ~(32'h1 << STATE_SYNTH_BUSY), {"STATE ", when});
  endtask

  task check_cfr_in_force(string when);
    bit [31:0] expected = cfr_cfg;
    expected[EFF_ACTIVE] = ctrl[CTRL_CFR_EN] && pulse_valid;
    expected[EFF_BANK] = 1'(pulse_bank);
    expected[EFF_VALID] = pulse_valid;
    reg_check(REG_CFR_EFF, expected, '1, {"CFR_EFF ", when});
  endtask

  // --------------------------------------------------------------------------
  // Carrier commit
  // --------------------------------------------------------------------------
  // Polls by rewriting a shadow register with its own value until the write is
  // accepted. The applying frame start F lies after the last refused write,
  // because a write completing at edge F-1 is still refused.
  task commit(output int frame_start, input bit probe = 1'b0);
    int        command_edge;
    int        refused_edge;
    int        frame_length = 1 << frame_log2;
    int        give_up;
    bit        err;
    bit        new_valid = any_carrier_enabled();
    bit [31:0] old_freq = sh_freq[0];
    int        expected[MAX_CARRIERS];

    commit_weights(expected);
    reg_write(REG_CMD, 32'h1 << CMD_COMMIT);
    command_edge = master.done_edge;
    commit_pending = 1'b1;
    if (ctrl[CTRL_CFR_EN] && new_valid) monitor.exact_close(command_edge - 128);
    tb_note($sformatf("commit issued at edge %0d", command_edge));

    if (probe) begin
      reg_check(REG_STATE, 32'h1 << STATE_COMMIT_PEND, 32'h1 << STATE_COMMIT_PEND,
                "COMMIT_PEND after CMD.COMMIT");
      reg_write_refused(carrier_addr(0, CAR_SH_FREQ), ~old_freq, 4'hF, "shadow write while pending");
      reg_write_refused(carrier_addr(num_carriers - 1, CAR_SH_CFG), 32'h31, 4'hF,
                        "shadow write while pending");
      reg_write_refused(REG_CMD, 32'h1 << CMD_COMMIT, 4'hF, "COMMIT while pending");
      reg_check(carrier_addr(0, CAR_SH_FREQ), old_freq, '1, "shadow after refused write");
    end

    refused_edge = command_edge;
    give_up = command_edge + COMMIT_READY_SLOTS + 3 * frame_length;
    do begin
      run_slots(test_rng.range(12, 40));
      master.write(carrier_addr(0, CAR_SH_BUDGET), sh_budget[0], 4'hF, err);
      check_wait_states(carrier_addr(0, CAR_SH_BUDGET));
      if (err) begin
        refused_edge = master.done_edge;
        cover_hit("shadow write refused while COMMIT_PEND");
      end
      if (master.done_edge > give_up) begin
        tb_error($sformatf("commit issued at edge %0d not applied by edge %0d", command_edge,
                           master.done_edge));
        break;
      end
    end while (err);

    // a write judged in the cycle that ends at edge F-1 completes at F and is refused
    frame_start = ((refused_edge - 1 + frame_length) / frame_length) * frame_length;
    if (frame_start > master.done_edge)
      tb_error($sformatf("no frame start between refused write at %0d and accepted write at %0d",
                         refused_edge, master.done_edge));
    if (frame_start > command_edge + COMMIT_READY_SLOTS + frame_length)
      tb_error($sformatf("commit issued at edge %0d applied at frame start %0d, too late",
                         command_edge, frame_start));
    tb_note($sformatf("commit applied at frame start %0d", frame_start));
    cover_hit(new_valid ? "commit with carriers" : "commit with no carrier enabled");

    commit_pending = 1'b0;
    pulse_bank = 1 - pulse_bank;
    pulse_valid = new_valid;
    check_state("after commit");
    check_cfr_in_force("after commit");
    reg_check(REG_STATUS, 32'h1 << ST_COMMIT_DONE, 32'h1 << ST_COMMIT_DONE, "COMMIT_DONE");
    reg_write(REG_STATUS, 32'h1 << ST_COMMIT_DONE);
    for (int c = 0; c < num_carriers; c++) begin
      reg_check(carrier_addr(c, CAR_ACT_FREQ), sh_freq[c], '1, "ACT_FREQ");
      reg_check(carrier_addr(c, CAR_ACT_CFG), sh_cfg[c], '1, "ACT_CFG");
      reg_check(carrier_addr(c, CAR_ACT_BUDGET), sh_budget[c], '1, "ACT_BUDGET");
      reg_check(carrier_addr(c, CAR_WEIGHT), 32'(expected[c]), '1,
                enabled_in_force[c] && sh_cfg[c][0] ? "WEIGHT kept" : "WEIGHT seeded");
      if (enabled_in_force[c] && sh_cfg[c][0]) cover_hit("weight kept at a commit");
      enabled_in_force[c] = sh_cfg[c][0];
      weight_in_force[c] = expected[c];
    end
  endtask

  // --------------------------------------------------------------------------
  // Coefficients
  // --------------------------------------------------------------------------
  function void random_coefficients(ref bit [31:0] values[]);
    int re;
    int im;
    values = new[COEF_ROWS * COEF_STRIDE];
    foreach (values[index]) values[index] = '0;
    for (int k = 1; k <= dpd_order; k++) begin
      for (int m = 0; m < dpd_memory; m++) begin
        if (k == 1 && m == 0) begin
          re = 16384 + test_rng.range(-4000, 2000);
          im = test_rng.range(-2000, 2000);
        end else if (k == 1) begin
          re = test_rng.range(-1200, 1200);
          im = test_rng.range(-1200, 1200);
        end else begin
          re = test_rng.range(-700, 700);
          im = test_rng.range(-700, 700);
        end
        values[COEF_STRIDE*(k-1)+m] = {16'(im), 16'(re)};
      end
    end
  endfunction

  // Some entries go in as two half-word writes to exercise the strobes
  task load_bank(int bank, bit [31:0] values[]);
    int index;
    for (int k = 1; k <= dpd_order; k++) begin
      for (int m = 0; m < dpd_memory; m++) begin
        index = COEF_STRIDE * (k - 1) + m;
        if (test_rng.chance(250)) begin
          reg_write(coef_addr(bank, k, m), values[index], 4'b0011);
          reg_write(coef_addr(bank, k, m), values[index], 4'b1100);
        end else reg_write(coef_addr(bank, k, m), values[index]);
      end
    end
    host_loaded[bank] = 1'b1;
    cover_hit("coefficient bank loaded");
  endtask

  task check_bank(int bank);
    for (int k = 1; k <= dpd_order; k++) begin
      for (int m = 0; m < dpd_memory; m++)
        reg_check(coef_addr(bank, k, m), coef_bank[bank][COEF_STRIDE*(k-1)+m], '1,
                  $sformatf("coefficient bank %0d a[%0d][%0d]", bank, k, m));
    end
  endtask

  // Swap the idle, host-loaded bank in
  task host_swap(output int swap_edge);
    reg_write(REG_CMD, 32'h1 << CMD_SWAP);
    swap_edge = master.done_edge;
    coef_active = 1 - coef_active;
    monitor.exact_close(swap_edge - SWITCH_BEFORE);
    cover_hit("host swap");
  endtask

  // Load a random set into the idle bank, swap it in and check the result
  task install_random_set();
    bit [31:0] values[];
    int        idle = 1 - coef_active;
    int        swap_edge;
    random_coefficients(values);
    load_bank(idle, values);
    check_bank(idle);
    check_state("after bank load");
    host_swap(swap_edge);
    run_slots(DAC_OFFSET + 120);
    check_state("after host swap");
    reg_check(REG_STATUS, 32'h1 << ST_SWAP_DONE, 32'h1 << ST_SWAP_DONE, "SWAP_DONE");
    reg_write(REG_STATUS, 32'h1 << ST_SWAP_DONE);
    reg_write_refused(coef_addr(coef_active, 1, 0), 32'h0000_4000, 4'hF, "active bank");
  endtask

  task set_bypass(bit on);
    write_ctrl_bit(CTRL_DPD_BYPASS, on);
    if (on) monitor.exact_open(master.done_edge + SWITCH_AFTER + 1);
    else monitor.exact_close(master.done_edge - SWITCH_BEFORE);
    cover_hit(on ? "bypass on in traffic" : "bypass off in traffic");
  endtask

  // Adaptation runs only in a short window well inside a frame, so that no
  // capture is scheduled.
  task adapt_window_start();
    int frame_length = 1 << frame_log2;
    while ((edge_now() % frame_length) > frame_length - 400 || (edge_now() % frame_length) < 50)
      @(posedge sys.clk);
    write_ctrl_bit(CTRL_ADAPT_EN, 1'b1);
  endtask

  task adapt_window_end();
    bit [31:0] state;
    write_ctrl_bit(CTRL_ADAPT_EN, 1'b0);
    for (int poll = 0; poll < 64; poll++) begin
      reg_read(REG_STATE, state);
      if (state[STATE_ENGINE+:4] == 4'h0) return;
    end
    tb_error("adaptation engine not idle after ADAPT_EN cleared");
  endtask

  // --------------------------------------------------------------------------
  // Reset values
  // --------------------------------------------------------------------------
  task check_reset_values();
    int underflow_count = monitor.underflows(0, segment_edge + 1);
    bit [31:0] mask;
    bit [31:0] expected;
    foreach (reg_table.addr[index]) begin
      mask = '1;
      if (reg_table.addr[index] == REG_STATUS && underflow_count > 0) mask[ST_UNDERFLOW] = 1'b0;
      reg_check(reg_table.addr[index], reg_table.reset[index], mask,
                {reg_table.name[index], " reset value"});
    end
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      if (index != CNT_UNDERFLOW || underflow_count == 0)
        reg_check(counter_addr(index), '0, '1, "counter reset value");
    end
    for (int c = 0; c < num_carriers; c++) begin
      for (int offset = 0; offset < 8; offset++)
        reg_check(carrier_addr(c, 5'(4 * offset)), '0, '1, "carrier register reset value");
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int k = 1; k <= dpd_order; k++) begin
        for (int m = 0; m < dpd_memory; m++) begin
          expected = (bank == 0 && k == 1 && m == 0) ? COEF_IDENTITY : '0;
          reg_check(coef_addr(bank, k, m), expected, '1, "coefficient reset value");
        end
      end
    end
    cover_hit("reset values read");
  endtask

  // Read a counter once its events have been quiet long enough to be exact
  task check_counter(int index, int expected, string what);
    reg_check(counter_addr(index), 32'(expected), '1, what);
  endtask

  task read_cfr_counters();
    bit [31:0] unserved1;
    bit [31:0] unserved2;
    reg_read(counter_addr(CNT_UNSERVED1), unserved1);
    reg_read(counter_addr(CNT_UNSERVED2), unserved2);
    tb_note($sformatf("UNSERVED1 %0d UNSERVED2 %0d", unserved1, unserved2));
    if (unserved1 != 0) cover_hit("unserved peak in pass 1");
    if (unserved2 != 0) cover_hit("unserved peak in pass 2");
  endtask

  // ==========================================================================
  // Pass-1 peak search on the recorded input
  // ==========================================================================
  // Contexts in slot order. Slots before the first one have no active context.
  int        context_from[$];
  int        context_thresh[$];
  int        context_window[$];

  int        peak_slot[$];
  bit        peak_served[$];
  int        isolated_count[$];

  bit [31:0] head_sample[$];
  int        head_offset[$];

  function int cordic_magnitude(int sample_i, int sample_q);
    int x = 4 * sample_i;
    int y = 4 * sample_q;
    int x_next;
    if (x < 0) begin
      x = -x;
      y = -y;
    end
    for (int k = 0; k < CORDIC_STEPS; k++) begin
      if (y >= 0) begin
        x_next = x + (y >>> k);
        y = y - (x >>> k);
      end else begin
        x_next = x - (y >>> k);
        y = y + (x >>> k);
      end
      x = x_next;
    end
    return x;
  endfunction

  function int scaled_threshold(int thresh);
    return int'((longint'(thresh) * THRESH_GAIN) >>> THRESH_SHIFT);
  endfunction

  function void add_context(int from, int thresh, int window);
    context_from.push_back(from);
    context_thresh.push_back(thresh);
    context_window.push_back(window);
  endfunction

  function int context_at(int slot);
    int found = -1;
    foreach (context_from[index]) if (slot >= context_from[index]) found = index;
    return found;
  endfunction

  // Qualified peaks and their allocation to the six generators, plus the
  // isolated peaks at Tc-1, Tc and Tc+1 of each context
  function void predict_pass1();
    int magnitude[];
    int free_from[GENERATORS_PER_PASS];
    int context_index;
    int window;
    int level;
    int previous;
    bit peak;
    bit isolated;
    bit served;

    magnitude = new[monitor.slots];
    foreach (magnitude[slot])
      magnitude[slot] = cordic_magnitude(monitor.slot_i[slot], monitor.slot_q[slot]);
    foreach (free_from[gen]) free_from[gen] = 0;
    peak_slot.delete();
    peak_served.delete();
    isolated_count.delete();
    repeat (3 * context_from.size()) isolated_count.push_back(0);

    for (int n = 0; n + WINDOW_MAX < monitor.slots; n++) begin
      context_index = context_at(n);
      if (context_index < 0 || magnitude[n] == 0) continue;
      window = context_window[context_index];
      level = scaled_threshold(context_thresh[context_index]);

      peak = 1'b1;
      isolated = 1'b1;
      for (int k = 1; k <= window; k++) begin
        previous = (n >= k) ? magnitude[n-k] : 0;
        if (magnitude[n] <= previous) peak = 1'b0;
        if (magnitude[n] < magnitude[n+k]) peak = 1'b0;
        if (magnitude[n] == magnitude[n+k]) isolated = 1'b0;
      end
      if (!peak) continue;
      if (isolated && magnitude[n] >= level - 1 && magnitude[n] <= level + 1)
        isolated_count[3*context_index+magnitude[n]-level+1]++;
      if (magnitude[n] <= level) continue;

      served = 1'b0;
      foreach (free_from[gen]) begin
        if (n >= free_from[gen]) begin
          free_from[gen] = n + PULSE_SPAN;
          served = 1'b1;
          break;
        end
      end
      peak_slot.push_back(n);
      peak_served.push_back(served);
    end
  endfunction

  function int count_peaks(int from, int to, bit served_only);
    int count = 0;
    foreach (peak_slot[index]) begin
      if (peak_slot[index] >= from && peak_slot[index] < to && (peak_served[index] || !served_only))
        count++;
    end
    return count;
  endfunction

  // Compare UNSERVED1 with the peak search, once the source has been quiet
  task check_unserved_prediction();
    int unserved = count_peaks(0, OPEN_END, 1'b0) - count_peaks(0, OPEN_END, 1'b1);
    tb_note($sformatf("pass-1 peaks predicted: %0d qualified, %0d unserved",
                      peak_slot.size(), unserved));
    check_counter(CNT_UNSERVED1, unserved, "UNSERVED1 against the testbench peak search");
  endtask

  // --------------------------------------------------------------------------
  // Placed samples
  // --------------------------------------------------------------------------
  // Overwrites the stream ahead of the source. Offsets are exact slot
  // distances only while the source sends without gaps.
  function void inject(int offset, bit [31:0] sample);
    int index = (source.position + INJECT_LEAD + offset) % source.stream_i.size();
    source.stream_i[index] = shortint'(sample[15:0]);
    source.stream_q[index] = shortint'(sample[31:16]);
  endfunction

  function bit [31:0] polar_sample(real radius, real angle);
    shortint sample_i = saturate16(round_real(radius * $cos(angle)));
    shortint sample_q = saturate16(round_real(radius * $sin(angle)));
    return {sample_q, sample_i};
  endfunction

  // Adds samples of CORDIC magnitude target, each at a new random phase,
  // until found holds count samples
  function void find_samples(int target, int count, ref bit [31:0] found[$]);
    real       radius = real'(target) / CORDIC_SCALE;
    bit [31:0] centre;
    int        sample_i;
    int        sample_q;
    bit        hit;
    for (int attempt = 0; attempt < SEARCH_TRIES && found.size() < count; attempt++) begin
      centre = polar_sample(radius, 2.0 * PI * test_rng.uniform());
      hit = 1'b0;
      for (int di = -SEARCH_REACH; di <= SEARCH_REACH && !hit; di++) begin
        for (int dq = -SEARCH_REACH; dq <= SEARCH_REACH && !hit; dq++) begin
          sample_i = int'(shortint'(centre[15:0])) + di;
          sample_q = int'(shortint'(centre[31:16])) + dq;
          if (cordic_magnitude(sample_i, sample_q) == target) begin
            found.push_back({16'(sample_q), 16'(sample_i)});
            hit = 1'b1;
          end
        end
      end
    end
    if (found.size() < count)
      tb_error($sformatf("found %0d samples of CORDIC magnitude %0d, wanted %0d", found.size(),
                         target, count));
  endfunction

  // Each head is followed by one large peak per generator. A qualified head
  // peak then takes a generator and leaves the last follower unserved, so its
  // qualification shows at the output and in UNSERVED1 even when its excess
  // rounds to zero.
  task drive_group();
    foreach (head_sample[index]) inject(head_offset[index], head_sample[index]);
    for (int follower = 0; follower < GENERATORS_PER_PASS; follower++)
      inject(FOLLOWER_FIRST + FOLLOWER_SPACING * follower,
             polar_sample(real'(FOLLOWER_LEVEL), 2.0 * PI * test_rng.uniform()));
    head_sample.delete();
    head_offset.delete();
    run_slots(GROUP_SPACING);
  endtask

  task drive_single(bit [31:0] sample);
    head_sample.push_back(sample);
    head_offset.push_back(0);
    drive_group();
  endtask

  // Equal magnitudes spacing slots apart
  task drive_tie(bit [31:0] samples[TIE_MEMBERS], int members, int spacing, int window);
    for (int member = 0; member < members; member++) begin
      head_sample.push_back(samples[member]);
      head_offset.push_back(member * spacing);
    end
    drive_group();
    cover_hit(spacing <= window ? "tie inside the window" : "tie one slot outside the window");
  endtask

  // Isolated peaks at Tc-1, Tc and Tc+1, then ties at a large magnitude and
  // at Tc+1, inside the window and one slot outside it
  task drive_threshold_edge(int thresh, int window);
    int        level = scaled_threshold(thresh);
    bit [31:0] below[$];
    bit [31:0] at[$];
    bit [31:0] above[$];
    bit [31:0] high[$];
    bit [31:0] tie[TIE_MEMBERS];
    int        tie_level;

    find_samples(level - 1, EDGE_REPEATS, below);
    find_samples(level, EDGE_REPEATS, at);
    find_samples(level + 1, EDGE_REPEATS + TIE_MEMBERS, above);
    high.push_back(polar_sample(real'(TIE_LEVEL), 2.0 * PI * test_rng.uniform()));
    tie_level = cordic_magnitude(int'(shortint'(high[0][15:0])), int'(shortint'(high[0][31:16])));
    find_samples(tie_level, TIE_MEMBERS, high);
    if (below.size() < EDGE_REPEATS || at.size() < EDGE_REPEATS ||
        above.size() < EDGE_REPEATS + TIE_MEMBERS || high.size() < TIE_MEMBERS)
      return;

    for (int round = 0; round < EDGE_REPEATS; round++) begin
      drive_single(below[round]);
      drive_single(at[round]);
      drive_single(above[round]);
    end

    for (int kind = 0; kind < 2; kind++) begin
      foreach (tie[member]) tie[member] = (kind == 0) ? high[member] : above[EDGE_REPEATS+member];
      drive_tie(tie, 2, 1, window);
      drive_tie(tie, 2, window, window);
      drive_tie(tie, 2, window + 1, window);
      drive_tie(tie, TIE_MEMBERS, window, window);
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // --------------------------------------------------------------------------
  // passthrough: carriers disabled, bypass on, then off, then CFR enabled
  // --------------------------------------------------------------------------
  task test_passthrough();
    vl_carrier carrier;
    carrier = new(15.0, 1, 1'b0, 0);
    modulator.add(carrier);
    carrier = new(-30.0, 2, 1'b1, 0);
    modulator.add(carrier);
    load_stream(24000, 0.14);
    insert_corners(97);
    source.set_gaps(30, 4);
    start_test(20500);

    write_ctrl_bit(CTRL_DPD_BYPASS, 1'b1);
    cover_hit("bypass with all carriers disabled");
    run_until(7000);

    write_ctrl_bit(CTRL_DPD_BYPASS, 1'b0);
    cover_hit("identity coefficients with no valid pulse");
    run_until(13000);

    configure_cfr(10, 1000, 2, 1'b1);
    run_until(15500);
    check_cfr_in_force("with CFR_EN and no valid pulse");
    check_state("pass-through");
    run_until(20500);
    min_exact_outputs = 18000;
  endtask

  // --------------------------------------------------------------------------
  // cfr1: one carrier, threshold low enough for many peaks
  // --------------------------------------------------------------------------
  task test_cfr1();
    vl_carrier carrier;
    int        frame_start;
    carrier = new(20.0, 1, 1'b0, 3277);
    modulator.add(carrier);
    load_stream(36000, 0.2);
    source.set_gaps(10, 3);
    start_test(30000);

    configure_cfr(10, 8520, 4, 1'b1);
    write_carrier(0, carrier, 1'b1);
    commit(frame_start);
    monitor.count_above(frame_start + 256, 8520.0);
    run_until(30000);

    source.paused = 1'b1;
    run_slots(COUNT_SETTLE + 200);
    read_cfr_counters();
    source.paused = 1'b0;
    check_cfr_in_force("at the end");
    require_fewer_peaks = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // cfr8: eight carriers, QPSK and 16-QAM, 4.8 and 9.6 Msym/s
  // --------------------------------------------------------------------------
  task test_cfr8();
    real       mhz[8] = '{-45.0, -32.0, -22.0, -8.0, 4.0, 17.0, 28.0, 42.0};
    int        budget[8] = '{5243, 1966, 3277, 2621, 3932, 5243, 1966, 3277};
    vl_carrier carrier[8];
    int        frame_start;
    for (int c = 0; c < 8; c++) begin
      carrier[c] = new(mhz[c], (c % 2 == 0) ? 1 : 0, c % 3 == 0, budget[c]);
      modulator.add(carrier[c]);
    end
    load_stream(44000, 0.1);
    source.set_gaps(5, 2);
    start_test(38000);

    configure_cfr(10, 7340, 4, 1'b1);
    for (int c = 0; c < num_carriers && c < 8; c++) write_carrier(c, carrier[c], 1'b1);
    commit(frame_start, 1'b1);
    monitor.count_above(frame_start + 256, 7340.0);
    run_until(38000);

    source.paused = 1'b1;
    run_slots(COUNT_SETTLE + 200);
    read_cfr_counters();
    source.paused = 1'b0;
    require_fewer_peaks = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // cluster: bursts of nine isolated peaks against six generators per pass
  // --------------------------------------------------------------------------
  task test_cluster();
    vl_carrier carrier;
    int        frame_start;
    int        bursts = 0;
    int        excess;
    bit [31:0] unserved1;
    carrier = new(0.0, 3, 1'b0, 3277);
    modulator.add(carrier);
    load_stream(34000, 0.05);
    start_test(27000);

    configure_cfr(10, 9830, 4, 1'b1);
    write_carrier(0, carrier, 1'b1);
    commit(frame_start);
    source.cluster_level = 24576;
    source.start_clusters();
    run_until(27000);

    source.cluster_mode = 1'b0;
    source.paused = 1'b1;
    run_slots(COUNT_SETTLE + 200);
    foreach (source.cluster_last_edge[index]) begin
      if (source.cluster_first_edge[index] >= frame_start) bursts++;
    end
    excess = source.cluster_peaks - GENERATORS_PER_PASS;
    reg_read(counter_addr(CNT_UNSERVED1), unserved1);

    // one burst may straddle the commit and one may be cut short at the end
    if (unserved1 < excess * bursts || unserved1 > excess * (bursts + 2))
      tb_error($sformatf("UNSERVED1 %0d after %0d bursts of %0d peaks, expected %0d to %0d",
                         unserved1, bursts, source.cluster_peaks, excess * bursts,
                         excess * (bursts + 2)));
    read_cfr_counters();
    reg_check(REG_STATUS, 32'h1 << ST_UNSERVED, 32'h1 << ST_UNSERVED, "STATUS.UNSERVED");
    reg_write(counter_addr(CNT_UNSERVED1), 32'h0);
    check_counter(CNT_UNSERVED1, 0, "UNSERVED1 after clear");
    source.paused = 1'b0;
    cover_hit("generators exhausted");
  endtask

  // --------------------------------------------------------------------------
  // coef: host-loaded coefficient sets, refused writes and swaps
  // --------------------------------------------------------------------------
  task test_coef();
    vl_carrier carrier;
    int        swap_edge;
    carrier = new(-20.0, 2, 1'b1, 0);
    modulator.add(carrier);
    carrier = new(35.0, 1, 1'b0, 0);
    modulator.add(carrier);
    load_stream(30000, 0.15);
    source.set_gaps(20, 3);
    start_test(24500);

    run_until(1000);
    reg_write_refused(coef_addr(0, 1, 0), 32'h0000_2000, 4'hF, "active bank");
    reg_write_refused(coef_addr(0, dpd_order, dpd_memory - 1), 32'h0000_0100, 4'hF, "active bank");
    reg_write_refused(REG_CMD, 32'h1 << CMD_SWAP, 4'hF, "idle bank not host-loaded");
    check_bank(0);

    adapt_window_start();
    reg_write_refused(coef_addr(1, 1, 0), 32'h0000_2000, 4'hF, "ADAPT_EN set");
    reg_write_refused(REG_CMD, 32'h1 << CMD_SWAP, 4'hF, "ADAPT_EN set");
    adapt_window_end();
    check_bank(1);
    check_state("after refused writes");

    if (dpd_memory < COEF_STRIDE) begin
      reg_write_refused(coef_addr(1, 1, dpd_memory), 32'h0000_1000, 4'hF, "unmapped tap");
      reg_read_refused(coef_addr(1, 1, dpd_memory), "unmapped tap");
    end
    reg_write_refused(coef_addr(1, dpd_order + 1, 0), 32'h0000_1000, 4'hF, "unmapped order");
    reg_read_refused(coef_addr(0, dpd_order + 1, 0), "unmapped order");

    install_random_set();
    run_until(9000);
    install_random_set();
    check_bank(1 - coef_active);
    run_until(16000);
    install_random_set();
    run_until(22000);

    // the idle bank keeps its host-loaded flag, so it can be swapped back
    host_swap(swap_edge);
    run_slots(DAC_OFFSET + 120);
    check_state("after swapping back");
    run_until(24500);
  endtask

  // --------------------------------------------------------------------------
  // limiter: limit below the peaks, bypass in the middle
  // --------------------------------------------------------------------------
  // LIM_CLIP read after the settle and again after the hold, in DPD bypass
  task lim_clip_held(int settle, int hold, output bit [31:0] count);
    bit [31:0] later;
    run_slots(settle);
    reg_read(counter_addr(CNT_LIM_CLIP), count);
    run_slots(hold);
    reg_read(counter_addr(CNT_LIM_CLIP), later);
    if (later != count)
      tb_error($sformatf("LIM_CLIP moved from %0d to %0d in DPD bypass", count, later));
  endtask

  task test_limiter();
    real       mhz[4] = '{-40.0, -12.0, 10.0, 36.0};
    vl_carrier carrier;
    int        limit = 9830;
    real       level = real'(limit) * 1.001 + 4.0;
    bit [31:0] clips;
    for (int c = 0; c < 4; c++) begin
      carrier = new(mhz[c], c % 3, c % 2 == 1, 0);
      modulator.add(carrier);
    end
    load_stream(28000, 0.15);
    source.set_gaps(10, 2);
    start_test(23500);

    reg_write(REG_LIM_CFG, 32'(limit));
    write_ctrl_bit(CTRL_LIM_EN, 1'b1);
    monitor.exact_close(master.done_edge - SWITCH_BEFORE);
    monitor.bound_magnitude(master.done_edge + SWITCH_AFTER + 1, OPEN_END, level);
    run_until(9000);

    set_bypass(1'b1);
    monitor.bound_close(master.done_edge - SWITCH_BEFORE);
    lim_clip_held(2000, 2500, clips);
    if (clips == 0) tb_error("LIM_CLIP is zero with a limit below the peaks");
    cover_hit("limiter clip");

    set_bypass(1'b0);
    monitor.bound_magnitude(master.done_edge + SWITCH_AFTER + 1, OPEN_END, level);
    run_until(20000);

    write_ctrl_bit(CTRL_LIM_EN, 1'b0);
    monitor.bound_close(master.done_edge - SWITCH_BEFORE);
    monitor.exact_open(master.done_edge + SWITCH_AFTER + 1);
    run_until(21000);
    reg_check(REG_STATUS, 32'h1 << ST_LIM_CLIP, 32'h1 << ST_LIM_CLIP, "STATUS.LIM_CLIP");
    run_until(23500);
    min_bounded_outputs = 8000;
  endtask

  // --------------------------------------------------------------------------
  // bypass: DPD bypass toggled in traffic with a non-identity set
  // --------------------------------------------------------------------------
  task test_bypass();
    vl_carrier carrier;
    bit        on = 1'b0;
    carrier = new(-25.0, 2, 1'b0, 0);
    modulator.add(carrier);
    carrier = new(5.0, 0, 1'b1, 0);
    modulator.add(carrier);
    carrier = new(30.0, 1, 1'b1, 0);
    modulator.add(carrier);
    load_stream(34000, 0.15);
    source.set_gaps(30, 5);
    start_test(29000);

    install_random_set();
    run_until(5000);
    for (int toggle = 0; toggle < 6; toggle++) begin
      on = !on;
      set_bypass(on);
      run_slots(test_rng.range(3000, 4000));
    end
    run_until(29000);
    min_exact_outputs = 5000;
  endtask

  // --------------------------------------------------------------------------
  // bypass_lim: DPD bypass toggled with the limiter clipping a random set
  // --------------------------------------------------------------------------
  // The limit lies below both u and v often enough that nearly every stretch
  // of a few dozen slots holds a clip, so the output right after each bypass
  // switch tells the limiter setting apart as well as the bypass.
  task test_bypass_lim();
    real       mhz[4] = '{-38.0, -14.0, 12.0, 34.0};
    vl_carrier carrier;
    int        limit = 5898;  // 0.18 of full scale, 1.2 times the rms
    real       level = real'(limit) * 1.001 + 4.0;
    bit        on = 1'b0;
    bit [31:0] clips_before = '0;
    bit [31:0] clips;
    for (int c = 0; c < 4; c++) begin
      carrier = new(mhz[c], c % 3, c % 2 == 0, 0);
      modulator.add(carrier);
    end
    load_stream(34000, 0.15);
    source.set_gaps(10, 2);
    start_test(28000);

    install_random_set();
    reg_write(REG_LIM_CFG, 32'(limit));
    write_ctrl_bit(CTRL_LIM_EN, 1'b1);
    monitor.bound_magnitude(master.done_edge + SWITCH_AFTER + 1, OPEN_END, level);
    run_until(4000);

    for (int toggle = 0; toggle < 8; toggle++) begin
      on = !on;
      set_bypass(on);
      if (!on) begin
        monitor.bound_magnitude(master.done_edge + SWITCH_AFTER + 1, OPEN_END, level);
        run_slots(test_rng.range(2000, 2800));
        continue;
      end

      monitor.bound_close(master.done_edge - SWITCH_BEFORE);
      lim_clip_held(DAC_OFFSET + SWITCH_AFTER + COUNT_SETTLE, test_rng.range(1500, 2000), clips);
      if (clips <= clips_before)
        tb_error($sformatf("LIM_CLIP %0d after a limited stretch, %0d before it", clips,
                           clips_before));
      clips_before = clips;
    end
    run_until(28000);

    // exact count with the source paused
    source.paused = 1'b1;
    run_slots(DAC_OFFSET + COUNT_SETTLE + 200);
    reg_read(counter_addr(CNT_LIM_CLIP), clips);
    tb_note($sformatf("LIM_CLIP %0d", clips));
    if (clips <= clips_before)
      tb_error($sformatf("LIM_CLIP %0d after the last limited stretch, %0d before it", clips,
                         clips_before));
    else cover_hit("bypass toggled with the limiter clipping");
    reg_check(REG_STATUS, 32'h1 << ST_LIM_CLIP, 32'h1 << ST_LIM_CLIP, "STATUS.LIM_CLIP");
    source.paused = 1'b0;
    min_exact_outputs = 8000;
    min_bounded_outputs = 8000;
  endtask

  // --------------------------------------------------------------------------
  // act_full_scale: one term of full-scale products, a[2][0] then a[K][M-1]
  // --------------------------------------------------------------------------
  // Output of a constant input through the single coefficient a[order][*],
  // by the basis, product and sum rules of the interface specification,
  // sections 6.1 and 6.2
  function void single_term_output(shortint in_i, shortint in_q, int order, bit [31:0] coef,
                                   output shortint out_i, output shortint out_q);
    longint magnitude = ((longint'(cordic_magnitude(in_i, in_q)) >> 3) * ACT_INVG + 16384) >> 15;
    longint power;
    longint b_i = in_i;
    longint b_q = in_q;
    longint a_i = longint'(shortint'(coef[15:0]));
    longint a_q = longint'(shortint'(coef[31:16]));
    int     shift = (order == 1) ? 11 : 9;
    longint sum_i;
    longint sum_q;
    if (magnitude > ACT_Q15_MAX) magnitude = ACT_Q15_MAX;
    power = magnitude;
    for (int k = 2; k <= order; k++) begin
      b_i = saturate16((power * in_i + 16384) >>> 15);
      b_q = saturate16((power * in_q + 16384) >>> 15);
      power = (power * magnitude + 16384) >> 15;
      if (power > ACT_Q15_MAX) power = ACT_Q15_MAX;
    end
    sum_i = ((a_i * b_i) >>> shift) - ((a_q * b_q) >>> shift);
    sum_q = ((a_i * b_q) >>> shift) + ((a_q * b_i) >>> shift);
    out_i = saturate16((sum_i + 4) >>> 3);
    out_q = saturate16((sum_q + 4) >>> 3);
  endfunction

  // Loads the idle bank with FULL_SCALE_WORD at a[order][tap] and zeros
  // elsewhere, swaps it in and expects the predicted value from slot c + 21
  task full_scale_term(int order, int tap);
    bit [31:0] values[];
    int        idle = 1 - coef_active;
    int        swap_edge;
    shortint   in_i = shortint'(FULL_SCALE_WORD[15:0]);
    shortint   in_q = shortint'(FULL_SCALE_WORD[31:16]);
    shortint   out_i;
    shortint   out_q;
    values = new[COEF_ROWS * COEF_STRIDE];
    foreach (values[index]) values[index] = '0;
    values[COEF_STRIDE*(order-1)+tap] = FULL_SCALE_WORD;
    load_bank(idle, values);
    check_bank(idle);
    single_term_output(in_i, in_q, order, FULL_SCALE_WORD, out_i, out_q);
    tb_note($sformatf("a[%0d][%0d] = %08x alone: expected output (%0d, %0d)", order, tap,
                      FULL_SCALE_WORD, out_i, out_q));
    host_swap(swap_edge);
    monitor.value_close(swap_edge - SWITCH_BEFORE);
    monitor.value_open(swap_edge + SWITCH_AFTER + 1, out_i, out_q);
    run_slots(FULL_SCALE_HOLD);
    reg_check(REG_STATUS, 32'h1 << ST_SWAP_DONE, 32'h1 << ST_SWAP_DONE, "SWAP_DONE");
    reg_write(REG_STATUS, 32'h1 << ST_SWAP_DONE);
    cover_hit("full-scale products in one term");
  endtask

  task test_act_full_scale();
    shortint full_i[] = '{shortint'(FULL_SCALE_WORD[15:0])};
    shortint full_q[] = '{shortint'(FULL_SCALE_WORD[31:16])};
    source.load(full_i, full_q);
    start_test(FULL_SCALE_SLOTS);

    reg_write(REG_CTRL, 32'h1);
    full_scale_term(2, 0);
    full_scale_term(dpd_order, dpd_memory - 1);
    run_until(FULL_SCALE_SLOTS);
    if (monitor.valued_outputs < 2 * (FULL_SCALE_HOLD - DAC_OFFSET - SWITCH_AFTER))
      tb_error($sformatf("only %0d outputs checked against the predicted value",
                         monitor.valued_outputs));
  endtask

  // --------------------------------------------------------------------------
  // underflow: gaps, UNDERFLOW count, disabled input, collisions
  // --------------------------------------------------------------------------
  task test_underflow();
    vl_carrier carrier;
    int        clear_edge;
    bit [31:0] count;
    int        low;
    int        high;
    carrier = new(10.0, 1, 1'b1, 0);
    modulator.add(carrier);
    carrier = new(-35.0, 0, 1'b0, 0);
    modulator.add(carrier);
    load_stream(28000, 0.12);
    start_test(24000);

    // counted gaps
    source.set_gaps(60, 8);
    run_until(5000);
    source.set_gaps(0, 1);
    run_slots(COUNT_SETTLE + 100);
    count = 32'(monitor.underflows(0, segment_edge + 1));
    if (count < 100) tb_error($sformatf("only %0d underflow slots generated", count));
    check_counter(CNT_UNDERFLOW, int'(count), "UNDERFLOW after gaps");
    reg_check(REG_STATUS, 32'h1 << ST_UNDERFLOW, 32'h1 << ST_UNDERFLOW, "STATUS.UNDERFLOW");

    // clear, then invalid slots with CTRL.ENABLE low, which are not counted
    reg_write(counter_addr(CNT_UNDERFLOW), 32'h0);
    clear_edge = master.done_edge;
    check_counter(CNT_UNDERFLOW, 0, "UNDERFLOW after clear");
    reg_write(REG_STATUS, 32'h1 << ST_UNDERFLOW);
    reg_check(REG_STATUS, 32'h0, 32'h1 << ST_UNDERFLOW, "STATUS.UNDERFLOW after clear");
    write_ctrl_bit(CTRL_ENABLE, 1'b0);
    run_slots(2000);
    write_ctrl_bit(CTRL_ENABLE, 1'b1);
    run_slots(COUNT_SETTLE + 100);
    check_counter(CNT_UNDERFLOW, 0, "UNDERFLOW with CTRL.ENABLE clear");
    cover_hit("input disabled in traffic");

    // one long underflow run
    source.paused = 1'b1;
    run_slots(300);
    source.paused = 1'b0;
    run_slots(COUNT_SETTLE + 100);
    check_counter(CNT_UNDERFLOW, monitor.underflows(clear_edge + 1, segment_edge + 1),
                  "UNDERFLOW after a 300-slot run");

    // clears that meet a hardware event in every cycle
    source.paused = 1'b1;
    run_slots(400);
    reg_write(REG_STATUS, 32'h1 << ST_UNDERFLOW);
    reg_check(REG_STATUS, 32'h1 << ST_UNDERFLOW, 32'h1 << ST_UNDERFLOW,
              "STATUS.UNDERFLOW cleared while set every cycle");
    reg_write(counter_addr(CNT_UNDERFLOW), 32'h0);
    clear_edge = master.done_edge;
    run_slots(200);
    source.paused = 1'b0;
    run_slots(COUNT_SETTLE + 100);
    reg_read(counter_addr(CNT_UNDERFLOW), count);
    low = monitor.underflows(clear_edge + 1, segment_edge + 1);
    high = monitor.underflows(clear_edge - 300, segment_edge + 1);
    if (count < low || count > high || count == 0)
      tb_error($sformatf("UNDERFLOW %0d after a clear in a run of underflows, expected %0d to %0d",
                         count, low, high));
    cover_hit("counter clear during increments");

    source.set_gaps(20, 3);
    run_until(24000);
  endtask

  // --------------------------------------------------------------------------
  // cnt_collide: UNDERFLOW cleared in the middle of an underflow run
  // --------------------------------------------------------------------------
  // Every slot of the run increments the counter, so the clear meets an
  // increment whatever the counter latency. The count is then that of the
  // slots from clear_edge - L on, with L the latency, and never zero.
  task test_cnt_collide();
    vl_carrier carrier;
    int        run_first;
    int        run_last;
    int        clear_edge;
    int        low;
    int        high;
    bit [31:0] count;
    carrier = new(-12.0, 1, 1'b0, 0);
    modulator.add(carrier);
    load_stream(COLLIDE_SLOTS + 4000, 0.12);
    start_test(COLLIDE_SLOTS);
    run_until(2000);
    check_counter(CNT_UNDERFLOW, monitor.underflows(0, segment_edge + 1),
                  "UNDERFLOW before the run");

    // clear half way through the run
    source.paused = 1'b1;
    run_first = edge_now();
    run_slots(COLLIDE_RUN / 2);
    reg_write(counter_addr(CNT_UNDERFLOW), 32'h0);
    clear_edge = master.done_edge;
    run_slots(COLLIDE_RUN / 2);
    source.paused = 1'b0;
    run_last = edge_now();
    tb_note($sformatf("underflow run from edge %0d to %0d, counter cleared at edge %0d",
                      run_first, run_last, clear_edge));
    if (clear_edge - COUNT_LATENCY <= run_first || clear_edge >= run_last - 16)
      tb_error($sformatf("clear at edge %0d not inside the run by the counter latency",
                         clear_edge));

    // settle and read
    run_slots(COUNT_SETTLE + 100);
    reg_read(counter_addr(CNT_UNDERFLOW), count);
    low = monitor.underflows(clear_edge + 1, segment_edge + 1) + 1;
    high = monitor.underflows(clear_edge - COUNT_LATENCY, segment_edge + 1);
    tb_note($sformatf("UNDERFLOW %0d after the clear, %0d to %0d allowed", count, low, high));
    if (count[31]) tb_error($sformatf("UNDERFLOW %08x has its overflow bit set", count));
    if (int'(count[30:0]) < low || int'(count[30:0]) > high)
      tb_error($sformatf("UNDERFLOW %0d after a clear that met an increment, expected %0d to %0d",
                         count[30:0], low, high));
    else cover_hit("counter clear meets an increment");
    reg_check(REG_STATUS, 32'h1 << ST_UNDERFLOW, 32'h1 << ST_UNDERFLOW, "STATUS.UNDERFLOW");
    run_until(COLLIDE_SLOTS);
  endtask

  // --------------------------------------------------------------------------
  // regs: reset values, access types, strobes, pslverr, counters, STATUS
  // --------------------------------------------------------------------------
  function bit [31:0] expected_after_write(int index, bit [31:0] old, bit [31:0] data,
                                                     bit [3:0] strb);
    bit [31:0] value = merge_strobes(old, data, strb) & reg_table.mask[index];
    if (reg_table.addr[index] == REG_FRAME) begin
      if (value[4:0] < FRAME_LOG2_MIN) value[4:0] = FRAME_LOG2_MIN;
      if (value[4:0] > FRAME_LOG2_MAX) value[4:0] = FRAME_LOG2_MAX;
    end
    if (reg_table.addr[index] == REG_CFR_CFG) begin
      if (value[19:16] < WINDOW_MIN) value[19:16] = WINDOW_MIN;
      if (value[19:16] > WINDOW_MAX) value[19:16] = WINDOW_MAX;
    end
    return value;
  endfunction

  task test_regs();
    vl_carrier carrier;
    bit [31:0] value;
    bit [31:0] current[$];
    bit [31:0] data;
    bit [ 3:0] strb;
    bit [11:0] unmapped[$];
    carrier = new(8.0, 1, 1'b0, 0);
    modulator.add(carrier);
    load_stream(26000, 0.1);
    start_test(21000);

    // reset values and the ignored address bits
    check_reset_values();
    reg_check(REG_ID | 12'h3, ID_VALUE, '1, "ID at byte offset 3");
    reg_check(REG_BUILD | 12'h1, reg_table.reset[reg_table.find(REG_BUILD)], '1,
              "BUILD at byte offset 1");
    reg_check(REG_CMD, 32'h0, '1, "CMD reads zero");

    // read-only registers refuse writes and keep their value
    foreach (reg_table.addr[index]) begin
      if (reg_table.access[index] != ACCESS_RO) continue;
      reg_write_refused(reg_table.addr[index], ~reg_table.reset[index], 4'hF, "read-only");
      reg_check(reg_table.addr[index], reg_table.reset[index], '1,
                {reg_table.name[index], " after refused write"});
    end
    for (int c = 0; c < num_carriers; c++) begin
      for (int offset = 3; offset < 8; offset++)
        reg_write_refused(carrier_addr(c, 5'(4 * offset)), 32'hFFFF_FFFF, 4'hF, "read-only");
    end
    reg_write_refused(REG_CAP_DATA, 32'h1234_5678, 4'hF, "read-only");

    // read-write registers with masks, clamps and random strobes
    foreach (reg_table.addr[index]) current.push_back(reg_table.reset[index]);
    for (int round = 0; round < 4; round++) begin
      foreach (reg_table.addr[index]) begin
        if (reg_table.access[index] != ACCESS_RW || reg_table.addr[index] == REG_CTRL) continue;
        data = bus_rng.word();
        strb = (round < 2) ? 4'hF : 4'(test_rng.range(1, 15));

        // LAMBDA stays above its floor, whose read-back is not specified
        if (reg_table.addr[index] == REG_ADP_LAMBDA &&
            (merge_strobes(current[index], data, strb) & 32'h00FF_FFFF) < 32'h0000_8000) begin
          strb = 4'hF;
          data[15] = 1'b1;
        end
        reg_write(reg_table.addr[index], data, strb);
        current[index] = expected_after_write(index, current[index], data, strb);
        reg_check(reg_table.addr[index], current[index], '1, reg_table.name[index]);
      end
    end
    if (frame_log2 != int'(current[reg_table.find(REG_FRAME)][4:0]))
      tb_error("frame length copy out of step");

    // FSC_EN alone in byte 1 of FSC_CFG
    reg_write(REG_FSC_CFG, FSC_CFG_RESET);
    reg_write(REG_FSC_CFG, 32'h0000_FE00, 4'b0010);
    reg_check(REG_FSC_CFG, FSC_CFG_RESET & ~(32'h1 << FSC_EN), '1, "FSC_EN cleared");
    reg_write(REG_FSC_CFG, 32'hFFFF_FFFF, 4'b0010);
    reg_check(REG_FSC_CFG, FSC_CFG_RESET, '1, "FSC_EN set, bits 15:9 ignored");

    // strobes on CFR_CFG, one byte lane at a time
    reg_write(REG_CFR_CFG, 32'h0004_4000);
    reg_write(REG_CFR_CFG, 32'hABCD_1234, 4'b0001);
    reg_check(REG_CFR_CFG, 32'h0004_4034, '1, "CFR_CFG after byte 0");
    reg_write(REG_CFR_CFG, 32'hABCD_1234, 4'b0010);
    reg_check(REG_CFR_CFG, 32'h0004_1234, '1, "CFR_CFG after byte 1");
    reg_write(REG_CFR_CFG, 32'hABCD_1234, 4'b0100);
    reg_check(REG_CFR_CFG, 32'h0008_1234, '1, "CFR_CFG window clamped after byte 2");
    reg_write(REG_CFR_CFG, 32'hABC0_1234, 4'b0100);
    reg_check(REG_CFR_CFG, 32'h0001_1234, '1, "CFR_CFG window clamped to 1");
    reg_write(REG_CFR_CFG, 32'hFFFF_FFFF, 4'b1000);
    reg_write(REG_CFR_CFG, 32'hFFFF_FFFF, 4'b0000);
    reg_check(REG_CFR_CFG, 32'h0001_1234, '1, "CFR_CFG after unused byte and no strobes");
    cover_hit("byte strobes");

    // CTRL fields, with ADAPT_EN only in a short window
    reg_write(REG_LIM_CFG, 32'h0000_7FFF);
    for (int round = 0; round < 6; round++) begin
      value = {28'h0, 4'(test_rng.below(16))};
      reg_write(REG_CTRL, value);
      reg_check(REG_CTRL, value, '1, "CTRL");
    end
    reg_write(REG_CTRL, 32'h0000_0021);
    reg_check(REG_CTRL, 32'h0000_0021, '1, "CTRL.ADAPT_CONT");
    adapt_window_start();
    reg_check(REG_CTRL, 32'h0000_0031, '1, "CTRL.ADAPT_EN");
    adapt_window_end();
    reg_write(REG_CTRL, 32'h0000_0001);

    // shadow carrier registers
    for (int c = 0; c < num_carriers; c++) begin
      data = bus_rng.word();
      reg_write(carrier_addr(c, CAR_SH_FREQ), data);
      reg_check(carrier_addr(c, CAR_SH_FREQ), data, '1, "SH_FREQ");
      reg_write(carrier_addr(c, CAR_SH_CFG), 32'hFFFF_FFFF);
      reg_check(carrier_addr(c, CAR_SH_CFG), SH_CFG_MASK, '1, "SH_CFG");
      reg_write(carrier_addr(c, CAR_SH_CFG), 32'h0000_0020, 4'b0001);
      reg_check(carrier_addr(c, CAR_SH_CFG), 32'h0000_0020, '1, "SH_CFG with strobe");
      reg_write(carrier_addr(c, CAR_SH_BUDGET), 32'hFFFF_1234, 4'b1101);
      reg_check(carrier_addr(c, CAR_SH_BUDGET), 32'h0000_0034, '1, "SH_BUDGET with strobes");
      reg_check(carrier_addr(c, CAR_ACT_CFG), 32'h0, '1, "ACT_CFG before commit");
    end

    // capture address register
    reg_write(REG_CAP_ADDR, 32'hFFFD_0123);
    reg_check(REG_CAP_ADDR, 32'h0001_0123, '1, "CAP_ADDR");

    // counters clear on any write
    source.set_gaps(100, 4);
    run_slots(600);
    source.set_gaps(0, 1);
    run_slots(COUNT_SETTLE + 100);
    check_counter(CNT_UNDERFLOW, monitor.underflows(0, segment_edge + 1), "UNDERFLOW");
    reg_write(counter_addr(CNT_UNDERFLOW), 32'h0000_0000);
    check_counter(CNT_UNDERFLOW, 0, "UNDERFLOW after a write of zero");
    reg_write(counter_addr(CNT_RESTORE), 32'hFFFF_FFFF, 4'b1000);
    check_counter(CNT_RESTORE, 0, "RESTORE after a one-byte write");
    cover_hit("counter cleared");

    // STATUS and irq
    reg_write(REG_IRQ_EN, 32'h1 << ST_UNDERFLOW);
    run_slots(8);
    if (sys.irq !== 1'b1) tb_error("irq low with STATUS.UNDERFLOW and its enable set");
    reg_write(REG_STATUS, 32'h0);
    reg_check(REG_STATUS, 32'h1 << ST_UNDERFLOW, 32'h1 << ST_UNDERFLOW, "STATUS after writing 0");
    reg_write(REG_STATUS, 32'h1 << ST_UNDERFLOW);
    reg_check(REG_STATUS, 32'h0, '1, "STATUS after write-one-to-clear");
    run_slots(8);
    if (sys.irq !== 1'b0) tb_error("irq high after STATUS was cleared");
    reg_write(REG_IRQ_EN, 32'h0);
    cover_hit("irq raised and cleared");

    // unmapped addresses
    unmapped = '{12'h038, 12'h03C, 12'h070, 12'h07C, 12'h0BC, 12'h0FC, 12'h3FC, 12'h5FC,
                 12'h7FC, 12'h808, 12'h80C, 12'hA00, 12'hFFC};
    unmapped.push_back(carrier_addr(num_carriers, CAR_SH_FREQ));
    unmapped.push_back(coef_addr(0, dpd_order + 1, 0));
    unmapped.push_back(coef_addr(1, 1, COEF_STRIDE - 1));
    if (dpd_memory < COEF_STRIDE) unmapped.push_back(coef_addr(1, dpd_order, dpd_memory));
    foreach (unmapped[index]) begin
      reg_read_refused(unmapped[index], "unmapped");
      reg_write_refused(unmapped[index], 32'hFFFF_FFFF, 4'hF, "unmapped");
    end

    // commands refused as a whole, and a command with no strobes
    reg_write_refused(REG_CMD, (32'h1 << CMD_COMMIT) | (32'h1 << CMD_SWAP), 4'hF,
                      "COMMIT with a refused SWAP");
    check_state("after a refused command pair");
    reg_write(REG_CMD, 32'h1 << CMD_COMMIT, 4'b0010);
    check_state("after CMD.COMMIT without its strobe");

    // STATUS and counter clears that meet an event in the same cycle
    source.paused = 1'b1;
    run_slots(400);
    reg_write(REG_STATUS, 32'h1 << ST_UNDERFLOW);
    reg_check(REG_STATUS, 32'h1 << ST_UNDERFLOW, 32'h1 << ST_UNDERFLOW,
              "STATUS.UNDERFLOW cleared while set every cycle");
    source.paused = 1'b0;
    run_until(21000);
  endtask

  // --------------------------------------------------------------------------
  // commit: two-phase carrier commit, refusals while pending, disable all
  // --------------------------------------------------------------------------
  task test_commit();
    vl_carrier first;
    vl_carrier second;
    int        frame_start;
    first = new(-30.0, 2, 1'b0, 1966);
    second = new(25.0, 3, 1'b1, 3932);
    modulator.add(first);
    modulator.add(second);
    load_stream(40000, 0.15);
    start_test(33000);

    configure_cfr(10, 7000, 3, 1'b1);
    write_carrier(0, first, 1'b1);
    if (num_carriers > 1) write_carrier(1, second, 1'b1);
    for (int c = 0; c < num_carriers; c++) begin
      reg_check(carrier_addr(c, CAR_SH_FREQ), sh_freq[c], '1, "SH_FREQ");
      reg_check(carrier_addr(c, CAR_SH_BUDGET), sh_budget[c], '1, "SH_BUDGET");
      reg_check(carrier_addr(c, CAR_ACT_FREQ), '0, '1, "ACT_FREQ before commit");
      reg_check(carrier_addr(c, CAR_WEIGHT), '0, '1, "WEIGHT before commit");
    end
    commit(frame_start, 1'b1);
    run_slots(6000);

    // retune the second carrier, the first keeps its settings
    second.mhz = 35.0;
    if (num_carriers > 1) write_carrier(1, second, 1'b1);
    commit(frame_start, 1'b1);
    run_slots(5000);

    // every carrier disabled, so the new bank is invalid and CFR passes through
    for (int c = 0; c < num_carriers; c++) reg_write(carrier_addr(c, CAR_SH_CFG), 32'h0);
    commit(frame_start);
    monitor.exact_open(frame_start + 128);
    run_slots(6000);

    reg_write_refused(REG_CMD, (32'h1 << CMD_COMMIT) | (32'h1 << CMD_SWAP), 4'hF,
                      "COMMIT with a refused SWAP");
    check_state("after a refused command pair");
    reg_write(REG_CMD, 32'h1 << CMD_COMMIT, 4'b0010);
    check_state("after CMD.COMMIT without its strobe");
    run_until(33000);
    min_exact_outputs = 4000;
  endtask

  // --------------------------------------------------------------------------
  // reset_mid: resets in mid-commit, mid-traffic and mid-transfer
  // --------------------------------------------------------------------------
  task test_reset_mid();
    vl_carrier carrier;
    int        frame_start;
    carrier = new(-15.0, 2, 1'b1, 3000);
    modulator.add(carrier);
    carrier = new(22.0, 1, 1'b0, 0);
    modulator.add(carrier);
    load_stream(30000, 0.15);
    source.set_gaps(20, 3);
    start_test(18000);

    // reset while a commit is pending
    configure_cfr(10, 6000, 4, 1'b1);
    write_carrier(0, modulator.carriers[0], 1'b1);
    reg_write(REG_CMD, 32'h1 << CMD_COMMIT);
    run_slots(150);
    reg_check(REG_STATE, 32'h1 << STATE_COMMIT_PEND, 32'h1 << STATE_COMMIT_PEND, "COMMIT_PEND");
    source.set_gaps(0, 1);
    assert_reset();
    commit_pending = 1'b0;
    cover_hit("reset while a commit is pending");
    release_with_first_access(4, 1'b0, REG_ID, 32'h0, ID_VALUE);
    check_reset_values();
    source.set_gaps(20, 3);
    run_until(4000);

    // reset in mid-traffic with CFR active, and inside an APB transfer
    configure_cfr(10, 6000, 4, 1'b1);
    write_carrier(0, modulator.carriers[0], 1'b1);
    commit(frame_start);
    run_slots(4000);
    master.skip_idle = 1'b1;
    fork
      reg_write(REG_CFR_CFG, 32'h0003_2000);
    join_none
    assert_reset();
    cover_hit("reset inside an APB transfer");
    release_with_first_access(2, 1'b1, REG_CTRL, 32'h0000_0003, 32'h0);
    reg_check(REG_CTRL, 32'h0000_0003, '1, "CTRL written in the first cycle after reset");
    check_state("after reset in traffic");
    check_cfr_in_force("after reset in traffic");
    reg_check(carrier_addr(0, CAR_ACT_CFG), 32'h0, '1, "ACT_CFG after reset");
    reg_check(carrier_addr(0, CAR_SH_CFG), 32'h0, '1, "SH_CFG after reset");
    run_until(5000);

    // short reset pulse in mid-traffic
    reset_pulse(1);
    cover_hit("one-cycle reset in traffic");
    run_until(5000);
    min_exact_outputs = 10000;
  endtask

  // --------------------------------------------------------------------------
  // random_init: random flip-flop state before the first reset
  // --------------------------------------------------------------------------
  task test_random_init();
    vl_carrier carrier;
    int        frame_start;
    carrier = new(12.0, 1, 1'b1, 4000);
    modulator.add(carrier);
    carrier = new(-28.0, 2, 1'b0, 0);
    modulator.add(carrier);
    load_stream(34000, 0.15);
    start_test(29000);

    check_reset_values();
    check_state("after reset from a random state");
    source.set_gaps(30, 4);
    run_until(16000);

    configure_cfr(10, 7000, 4, 1'b1);
    write_carrier(0, modulator.carriers[0], 1'b1);
    commit(frame_start);
    install_random_set();
    run_until(29000);
    min_exact_outputs = 14000;
  endtask

  // --------------------------------------------------------------------------
  // params: short CFR and coefficient run on a non-default build
  // --------------------------------------------------------------------------
  task test_params();
    vl_carrier carrier;
    int        frame_start;
    carrier = new(-10.0, 1, 1'b0, 3277);
    modulator.add(carrier);
    load_stream(24000, 0.18);
    source.set_gaps(10, 2);
    start_test(19000);

    reg_check(REG_BUILD, build_value(num_carriers, dpd_order, dpd_memory, cap_depth), '1, "BUILD");
    check_bank(0);
    check_bank(1);
    reg_read_refused(coef_addr(0, dpd_order + 1, 0), "unmapped order");
    if (dpd_memory < COEF_STRIDE) reg_read_refused(coef_addr(1, 1, dpd_memory), "unmapped tap");
    if (num_carriers < MAX_CARRIERS)
      reg_read_refused(carrier_addr(num_carriers, CAR_SH_CFG), "unmapped carrier");

    configure_cfr(10, 8000, 3, 1'b1);
    write_carrier(0, carrier, 1'b1);
    commit(frame_start);
    run_slots(7000);
    install_random_set();
    run_until(19000);
  endtask

  // --------------------------------------------------------------------------
  // recommit: three commits, CFR on pulse bank 0, a commit before the drain
  // --------------------------------------------------------------------------
  task test_recommit();
    real       mhz[3] = '{-25.0, 8.0, 31.0};
    int        pulse_class[3] = '{1, 2, 0};
    int        budget[3] = '{3277, 1966, 5243};
    vl_carrier carrier[3];
    int        carriers = (num_carriers < 3) ? num_carriers : 3;
    int        first_frame;
    int        second_frame;
    int        third_frame;
    int        lead;
    int        last_old = -1;
    for (int c = 0; c < 3; c++) begin
      carrier[c] = new(mhz[c], pulse_class[c], c == 1, budget[c]);
      modulator.add(carrier[c]);
    end
    load_stream(RECOMMIT_SLOTS + 4000, 0.16);
    source.set_gaps(5, 2);
    start_test(RECOMMIT_SLOTS);

    // first set, into pulse bank 1
    configure_cfr(11, RECOMMIT_THRESH, RECOMMIT_WINDOW, 1'b1);
    for (int c = 0; c < carriers; c++) write_carrier(c, carrier[c], 1'b1);
    commit(first_frame, 1'b1);
    add_context(first_frame, RECOMMIT_THRESH, RECOMMIT_WINDOW);
    run_slots(5000);

    // retuned with new classes and budgets, last carrier disabled, into bank 0
    carrier[0].mhz = -18.0;
    carrier[0].pulse_class = 2;
    carrier[0].budget = 4588;
    carrier[1].mhz = 15.0;
    carrier[1].pulse_class = 3;
    carrier[1].budget = 2621;
    for (int c = 0; c < carriers && c < 2; c++) write_carrier(c, carrier[c], 1'b1);
    if (carriers > 2) write_carrier(2, carrier[2], 1'b0);
    commit(second_frame, 1'b1);
    if (pulse_bank != 0) tb_error("second commit did not put pulse bank 0 in force");

    // third set right after the swap, while pass-2 generators may still read bank 1
    carrier[2].mhz = 36.0;
    carrier[2].pulse_class = 3;
    carrier[2].budget = 3932;
    if (carriers > 2) write_carrier(2, carrier[2], 1'b1);
    carrier[0].mhz = -21.0;
    reg_write(carrier_addr(0, CAR_SH_FREQ), freq_word(carrier[0].mhz));
    lead = edge_now() - second_frame;
    tb_note($sformatf("third commit issued %0d slots after frame start %0d", lead, second_frame));
    if (lead > RECOMMIT_LEAD_MAX)
      tb_error($sformatf("third commit issued %0d slots after the swap, wanted at most %0d", lead,
                         RECOMMIT_LEAD_MAX));
    else cover_hit("commit while the old pulse bank drains");
    commit(third_frame);
    run_slots(5000);

    source.paused = 1'b1;
    run_slots(COUNT_SETTLE + 200);
    predict_pass1();
    tb_note($sformatf("pass-1 peaks served on bank 1: %0d, on bank 0: %0d, on bank 1 again: %0d",
                      count_peaks(first_frame, second_frame, 1'b1),
                      count_peaks(second_frame, third_frame, 1'b1),
                      count_peaks(third_frame, OPEN_END, 1'b1)));
    foreach (peak_slot[index]) if (peak_served[index] && peak_slot[index] < second_frame)
      last_old = peak_slot[index];
    tb_note($sformatf("last pass-1 peak served from bank 1 before the swap at slot %0d",
                      last_old));
    if (count_peaks(second_frame, third_frame, 1'b1) == 0)
      tb_error("no pass-1 peak was served while pulse bank 0 was in force");
    else cover_hit("peaks served from pulse bank 0");
    check_unserved_prediction();
    read_cfr_counters();
    source.paused = 1'b0;
    run_until(RECOMMIT_SLOTS);
  endtask

  // --------------------------------------------------------------------------
  // thresh_edge: peaks at Tc-1, Tc and Tc+1, ties, windows 1 and 8
  // --------------------------------------------------------------------------
  task test_thresh_edge();
    vl_carrier carrier;
    int        thresh[2];
    int        window[2] = '{WINDOW_MIN, WINDOW_MAX};
    int        frame_length = 1 << FRAME_LOG2_MIN;
    int        frame_start;
    int        change_frame;
    int        count;
    string     kinds[3] = '{"Tc-1", "Tc", "Tc+1"};
    carrier = new(12.0, 2, 1'b0, 3277);
    modulator.add(carrier);
    carrier = new(-30.0, 1, 1'b1, 0);
    modulator.add(carrier);
    load_stream(THRESH_EDGE_SLOTS + 4000, 0.03);
    start_test(THRESH_EDGE_SLOTS);
    thresh[0] = test_rng.range(8800, 10400);
    thresh[1] = test_rng.range(10800, 12400);

    // window 1
    configure_cfr(FRAME_LOG2_MIN, thresh[0], window[0], 1'b1);
    write_carrier(0, modulator.carriers[0], 1'b1);
    commit(frame_start);
    add_context(frame_start, thresh[0], window[0]);
    drive_threshold_edge(thresh[0], window[0]);

    // window 8 and a new threshold from the next frame start
    cfr_cfg = {12'h0, 4'(window[1]), 16'(thresh[1])};
    reg_write(REG_CFR_CFG, cfr_cfg);
    change_frame = ((master.done_edge + 1) / frame_length + 1) * frame_length;
    add_context(change_frame, thresh[1], window[1]);
    run_until(change_frame + 16);
    check_cfr_in_force("after the window change");
    drive_threshold_edge(thresh[1], window[1]);

    source.paused = 1'b1;
    run_slots(COUNT_SETTLE + 200);
    predict_pass1();
    foreach (context_from[index]) begin
      tb_note($sformatf({"window %0d threshold %0d (Tc %0d): isolated peaks driven at Tc-1 %0d, ",
                         "at Tc %0d, at Tc+1 %0d"}, context_window[index], context_thresh[index],
                        scaled_threshold(context_thresh[index]),
                        isolated_count[3*index], isolated_count[3*index+1],
                        isolated_count[3*index+2]));
      for (int kind = 0; kind < 3; kind++) begin
        count = isolated_count[3*index+kind];
        if (count < EDGE_REPEATS)
          tb_error($sformatf("window %0d: %0d isolated peaks at %s, expected at least %0d",
                             context_window[index], count, kinds[kind], EDGE_REPEATS));
        else cover_hit({"isolated peak at ", kinds[kind]});
      end
    end
    check_unserved_prediction();
    read_cfr_counters();
    source.paused = 1'b0;
    run_until(THRESH_EDGE_SLOTS);
  endtask

  `include "vl_tb_ctrl_tests.svh"
  `include "vl_tb_adapt_tests.svh"
  `include "vl_tb_fsc_tests.svh"
  `include "vl_tb_case_tests.svh"
  `include "vl_tb_soak_tests.svh"

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task run_test();
    case (test_name)
      "passthrough": test_passthrough();
      "cfr1":        test_cfr1();
      "cfr8":        test_cfr8();
      "cluster":     test_cluster();
      "coef":        test_coef();
      "limiter":     test_limiter();
      "bypass":      test_bypass();
      "bypass_lim":  test_bypass_lim();
      "act_full_scale": test_act_full_scale();
      "underflow":   test_underflow();
      "regs":        test_regs();
      "commit":      test_commit();
      "reset_mid":   test_reset_mid();
      "random_init": test_random_init();
      "params":      test_params();
      "recommit":    test_recommit();
      "thresh_edge": test_thresh_edge();
      "cnt_collide": test_cnt_collide();
      "reset_synth": test_reset_synth();
      "reset_adapt": test_reset_adapt();
      "irq_sources": test_irq_sources();
      "adapt_step":  test_adapt_step();
      "adapt_loop":  test_adapt_loop();
      "adapt_target": test_adapt_target();
      "iter_cycles": test_iter_cycles();
      "adapt_clip":  test_adapt_clip();
      "adapt_rollback": test_adapt_rollback();
      "adapt_mode":  test_adapt_mode();
      "adapt_host":  test_adapt_host();
      "adapt_uflow": test_adapt_uflow();
      "adapt_freeze": test_adapt_freeze();
      "adapt_gap":   test_adapt_gap();
      "adapt_build": test_adapt_build();
      "adapt_reject": test_adapt_reject();
      "adapt_power": test_adapt_power();
      "adapt_halve": test_adapt_halve();
      "fsc_share":   test_fsc_share();
      "fsc_enable":  test_fsc_enable();
      "fsc_silent":  test_fsc_silent();
      "fsc_cluster": test_fsc_cluster();
      "fsc_update_once": test_fsc_update_once();
      "fsc_sample_edge": test_fsc_sample_edge();
      "fsc_commit_edge": test_fsc_commit_edge();
      "fsc_discarded": test_fsc_discarded();
      "fsc_zero_weight": test_fsc_zero_weight();
      "fsc_offset_write": test_fsc_offset_write();
      "fsc_offset_hold": test_fsc_offset_hold();
      "fsc_retune":  test_fsc_retune();
      "fsc_build":   test_fsc_build();
      "fsc_papr":    test_fsc_papr();
      "adapt_fresh": test_adapt_fresh();
      "adapt_narrow": test_adapt_narrow();
      "adapt_restore": test_adapt_restore();
      "adapt_collide": test_adapt_collide();
      "adapt_release": test_adapt_release();
      "adapt_delay": test_adapt_delay();
      "adapt_solve": test_adapt_solve();
      "adapt_bypass": test_adapt_bypass();
      "adapt_capread": test_adapt_capread();
      "adapt_passes": test_adapt_passes();
      "adapt_sample": test_adapt_sample();
      "adapt_align": test_adapt_align();
      "adapt_cfg_edge": test_adapt_cfg_edge();
      "adapt_drain_edge": test_adapt_drain_edge();
      "adapt_gap_corr": test_adapt_gap_corr();
      "soak":        test_soak();
      default:       end_test({"unknown test ", test_name});
    endcase
  endtask

  task run();
    fork
      source.run();
    join_none
    run_test();
    finish_test();
  endtask
endclass
