// ============================================================================
// vl_tb_modulator.svh : multi-carrier QPSK and 16-QAM modulator
// ============================================================================

localparam real PI            = 3.141592653589793;
localparam real RRC_ROLLOFF   = 0.1;
localparam int  RRC_SPAN      = 8;     // symbols each side of the pulse centre
localparam int  NUM_CLASSES   = 4;
localparam int  CLASS0_HALVES = 200;   // half samples per symbol at 4.8 Msym/s
localparam real SAMPLE_MHZ    = 480.0;
localparam real STREAM_PEAK_PROBABILITY = 1.0e-4;

// Symbol rate of pulse class k is 4.8 * 2^k Msym/s
function automatic int halves_per_symbol(int pulse_class);
  return CLASS0_HALVES >> pulse_class;
endfunction

function automatic bit [31:0] freq_word(real mhz);
  return 32'(longint'(round_real(mhz / SAMPLE_MHZ * 65536.0)) * 65536);
endfunction

function automatic real rrc_value(real t);
  real beta = RRC_ROLLOFF;
  real edge_t = 1.0 / (4.0 * beta);
  real denominator;
  if (t < 1.0e-9 && t > -1.0e-9) return 1.0 - beta + 4.0 * beta / PI;
  if ((t - edge_t) * (t - edge_t) < 1.0e-18 || (t + edge_t) * (t + edge_t) < 1.0e-18)
    return beta / $sqrt(2.0) * ((1.0 + 2.0 / PI) * $sin(PI / (4.0 * beta))
                                + (1.0 - 2.0 / PI) * $cos(PI / (4.0 * beta)));
  denominator = PI * t * (1.0 - 16.0 * beta * beta * t * t);
  return ($sin(PI * t * (1.0 - beta)) + 4.0 * beta * t * $cos(PI * t * (1.0 + beta)))
         / denominator;
endfunction

// ----------------------------------------------------------------------------
// Carrier description
// ----------------------------------------------------------------------------
class vl_carrier;
  real mhz;
  int  pulse_class;
  bit  qam16;
  real level = 1.0;        // relative rms amplitude
  int  budget;             // EVM budget, Q0.16

  function new(real mhz, int pulse_class, bit qam16, int budget);
    this.mhz = mhz;
    this.pulse_class = pulse_class;
    this.qam16 = qam16;
    this.budget = budget;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Modulator
// ----------------------------------------------------------------------------
class vl_modulator;
  vl_carrier carriers[$];
  vl_rng     rng;
  real       pulse[NUM_CLASSES][];

  function new(vl_rng rng);
    this.rng = rng;
    for (int k = 0; k < NUM_CLASSES; k++) build_pulse(k);
  endfunction

  // Root-raised-cosine taps on a half-sample grid, so that 12.5 samples per
  // symbol at the fastest class still lands on the grid.
  function void build_pulse(int pulse_class);
    int halves = halves_per_symbol(pulse_class);
    int reach = RRC_SPAN * halves;
    pulse[pulse_class] = new[2 * reach + 1];
    for (int d = -reach; d <= reach; d++)
      pulse[pulse_class][d+reach] = rrc_value(real'(d) / real'(halves));
  endfunction

  function void add(vl_carrier carrier);
    carriers.push_back(carrier);
  endfunction

  function void symbol(bit qam16, output real re, output real im);
    if (qam16) begin
      re = real'(2 * rng.below(4) - 3) / $sqrt(10.0);
      im = real'(2 * rng.below(4) - 3) / $sqrt(10.0);
    end else begin
      re = (rng.below(2) != 0 ? 1.0 : -1.0) / $sqrt(2.0);
      im = (rng.below(2) != 0 ? 1.0 : -1.0) / $sqrt(2.0);
    end
  endfunction

  // Fill length samples with the sum of all carriers, scaled to rms (a
  // fraction of full scale), rounded and saturated to 16 bits.
  function void generate_samples(int length, real rms, ref shortint out_i[],
                                 ref shortint out_q[]);
    real sum_i[] = new[length];
    real sum_q[] = new[length];
    real base_i[] = new[length];
    real base_q[] = new[length];
    real power;
    real gain;
    out_i = new[length];
    out_q = new[length];
    foreach (sum_i[n]) begin
      sum_i[n] = 0.0;
      sum_q[n] = 0.0;
    end

    foreach (carriers[c]) begin
      int halves = halves_per_symbol(carriers[c].pulse_class);
      int reach = RRC_SPAN * halves;
      int symbols = (2 * length) / halves + 2 * RRC_SPAN + 2;
      real symbol_i[] = new[symbols];
      real symbol_q[] = new[symbols];
      real cycles = real'($signed(freq_word(carriers[c].mhz))) / 4294967296.0;
      real phase0 = rng.uniform();
      foreach (symbol_i[k]) symbol(carriers[c].qam16, symbol_i[k], symbol_q[k]);

      // pulse shaping, symbol k centred on half sample (k - RRC_SPAN) * halves
      power = 0.0;
      for (int n = 0; n < length; n++) begin
        int nearest = (2 * n) / halves + RRC_SPAN;
        base_i[n] = 0.0;
        base_q[n] = 0.0;
        for (int k = nearest - RRC_SPAN - 1; k <= nearest + RRC_SPAN + 1; k++) begin
          int offset;
          if (k < 0 || k >= symbols) continue;
          offset = 2 * n - (k - RRC_SPAN) * halves;
          if (offset < -reach || offset > reach) continue;
          base_i[n] += pulse[carriers[c].pulse_class][offset+reach] * symbol_i[k];
          base_q[n] += pulse[carriers[c].pulse_class][offset+reach] * symbol_q[k];
        end
        power += base_i[n] * base_i[n] + base_q[n] * base_q[n];
      end
      gain = carriers[c].level / $sqrt(power / real'(length) + 1.0e-30);

      // carrier NCO
      for (int n = 0; n < length; n++) begin
        real turns = phase0 + cycles * real'(n);
        real angle = 2.0 * PI * (turns - $floor(turns));
        real cos_a = $cos(angle);
        real sin_a = $sin(angle);
        sum_i[n] += gain * (base_i[n] * cos_a - base_q[n] * sin_a);
        sum_q[n] += gain * (base_i[n] * sin_a + base_q[n] * cos_a);
      end
    end

    // level and rounding
    power = 0.0;
    foreach (sum_i[n]) power += sum_i[n] * sum_i[n] + sum_q[n] * sum_q[n];
    gain = rms * 32768.0 / $sqrt(power / real'(length) + 1.0e-30);
    foreach (sum_i[n]) begin
      out_i[n] = saturate16(round_real(gain * sum_i[n]));
      out_q[n] = saturate16(round_real(gain * sum_q[n]));
    end
  endfunction
endclass

// ----------------------------------------------------------------------------
// Streaming modulator
// ----------------------------------------------------------------------------
// Fresh symbols for every sample, with no period. Carrier and total gains come
// from the pulse energy rather than from a measured block, so that every block
// has the same scale. Samples are made one block at a time and the last block
// is kept until the source has passed it.
class vl_stream;
  vl_carrier carriers[$];
  vl_rng     rng;
  real       pulse[NUM_CLASSES][];
  real       rms;
  int        span;
  int        history;      // symbols kept per carrier, a power of two
  longint    produced;

  real       carrier_gain[$];
  real       total_gain;
  real       turns[$];
  real       cycles[$];
  real       symbol_i[$];  // carrier c at c*history + (k mod history)
  real       symbol_q[$];
  longint    next_symbol[$];

  // last block, samples first .. first+block-1
  int        block = 1024;
  int        first;
  shortint   out_i[];
  shortint   out_q[];

  // scheduled changes, applied from sample change_at on
  int        change_carrier[$];
  longint    change_at[$];
  real       change_mhz[$];
  real       change_level[$];

  function new(vl_rng rng, real rms, int span = RRC_SPAN);
    this.rng = rng;
    this.rms = rms;
    this.span = span;
    history = 1;
    while (history < 2 * span + 8) history *= 2;
    for (int k = 0; k < NUM_CLASSES; k++) build_pulse(k);
  endfunction

  function void build_pulse(int pulse_class);
    int halves = halves_per_symbol(pulse_class);
    int reach = span * halves;
    pulse[pulse_class] = new[2 * reach + 1];
    for (int d = -reach; d <= reach; d++)
      pulse[pulse_class][d+reach] = rrc_value(real'(d) / real'(halves));
  endfunction

  // Mean power of a unit-power symbol stream through the pulse
  function real shaped_power(int pulse_class);
    int  halves = halves_per_symbol(pulse_class);
    int  reach = span * halves;
    real sum = 0.0;
    for (int n = 0; n < halves; n++) begin
      for (int k = -2 * span - 2; k <= 2 * span + 2; k++) begin
        int offset = 2 * n - k * halves;
        if (offset >= -reach && offset <= reach)
          sum += pulse[pulse_class][offset+reach] * pulse[pulse_class][offset+reach];
      end
    end
    return sum / real'(halves);
  endfunction

  // The level of a silent carrier is zero, and its symbols are still drawn
  function void add(vl_carrier carrier);
    carriers.push_back(carrier);
    carrier_gain.push_back(1.0 / $sqrt(shaped_power(carrier.pulse_class)));
    turns.push_back(rng.uniform());
    cycles.push_back(real'($signed(freq_word(carrier.mhz))) / 4294967296.0);
    for (int slot = 0; slot < history; slot++) begin
      symbol_i.push_back(0.0);
      symbol_q.push_back(0.0);
    end
    next_symbol.push_back(-2 * span - 2);
    update_total();
  endfunction

  // The total scale is fixed by the nominal levels given before the first
  // block, so that a carrier switched on or off later does not move the others
  function void update_total();
    real power = 0.0;
    if (produced != 0) return;
    foreach (carriers[c]) power += carriers[c].level * carriers[c].level;
    total_gain = rms * 32768.0 / $sqrt(power + 1.0e-30);
  endfunction

  function void set_nominal(real nominal_power);
    total_gain = rms * 32768.0 / $sqrt(nominal_power);
  endfunction

  function void schedule(int carrier, longint at, real mhz, real level);
    change_carrier.push_back(carrier);
    change_at.push_back(at);
    change_mhz.push_back(mhz);
    change_level.push_back(level);
  endfunction

  function void apply_changes(longint n);
    for (int index = 0; index < change_at.size(); index++) begin
      if (change_at[index] != n) continue;
      carriers[change_carrier[index]].mhz = change_mhz[index];
      carriers[change_carrier[index]].level = change_level[index];
      cycles[change_carrier[index]] =
          real'($signed(freq_word(change_mhz[index]))) / 4294967296.0;
    end
  endfunction

  function void symbol(bit qam16, output real re, output real im);
    if (qam16) begin
      re = real'(2 * rng.below(4) - 3) / $sqrt(10.0);
      im = real'(2 * rng.below(4) - 3) / $sqrt(10.0);
    end else begin
      re = (rng.below(2) != 0 ? 1.0 : -1.0) / $sqrt(2.0);
      im = (rng.below(2) != 0 ? 1.0 : -1.0) / $sqrt(2.0);
    end
  endfunction

  // The slot goes through a local, because an index holding a queue element
  // stops the Verilator build
  function void draw_symbols(int c, longint last);
    real    re;
    real    im;
    longint next;
    int     slot;
    while (next_symbol[c] <= last) begin
      next = next_symbol[c];
      slot = c * history + int'(next & longint'(history - 1));
      symbol(carriers[c].qam16, re, im);
      symbol_i[slot] = re;
      symbol_q[slot] = im;
      next_symbol[c] = next + 1;
    end
  endfunction

  // Symbol k is centred on half sample k * halves
  function void next_block(int length, ref shortint block_i[], ref shortint block_q[]);
    block_i = new[length];
    block_q = new[length];
    for (int index = 0; index < length; index++) begin
      longint n = produced + index;
      real    sum_i = 0.0;
      real    sum_q = 0.0;
      apply_changes(n);
      foreach (carriers[c]) begin
        int     halves = halves_per_symbol(carriers[c].pulse_class);
        int     reach = span * halves;
        longint first_symbol = (2 * n - reach) / halves - 1;
        longint last_symbol = (2 * n + reach) / halves;
        real    base_i = 0.0;
        real    base_q = 0.0;
        real    angle;
        real    gain;
        draw_symbols(c, last_symbol);
        for (longint k = first_symbol; k <= last_symbol; k++) begin
          int  offset = int'(2 * n - k * halves);
          int  slot = c * history + int'(k & (history - 1));
          real tap;
          if (offset < -reach || offset > reach) continue;
          tap = pulse[carriers[c].pulse_class][offset+reach];
          base_i += tap * symbol_i[slot];
          base_q += tap * symbol_q[slot];
        end
        angle = 2.0 * PI * turns[c];
        gain = carriers[c].level * carrier_gain[c];
        sum_i += gain * (base_i * $cos(angle) - base_q * $sin(angle));
        sum_q += gain * (base_i * $sin(angle) + base_q * $cos(angle));
        turns[c] += cycles[c];
        turns[c] -= $floor(turns[c]);
      end
      block_i[index] = saturate16(round_real(total_gain * sum_i));
      block_q[index] = saturate16(round_real(total_gain * sum_q));
    end
    produced += length;
  endfunction

  // Sample number position of the stream, made on demand. Positions only
  // move forward, past the last block one block at a time.
  function bit [31:0] sample(int position);
    while (position >= first + out_i.size()) begin
      first += out_i.size();
      next_block(block, out_i, out_q);
    end
    if (position < first) return '0;
    return {out_q[position-first], out_i[position-first]};
  endfunction

  // Magnitude exceeded with the given probability in the first block, which
  // is made here if no sample has been asked for yet
  function real first_block_peak(real probability);
    real magnitude[];
    int  rank;
    if (produced == 0) void'(sample(0));
    if (first != 0) return 0.0;
    magnitude = new[out_i.size()];
    foreach (magnitude[n])
      magnitude[n] = $sqrt(real'(out_i[n]) ** 2 + real'(out_q[n]) ** 2) / 32768.0;
    magnitude.rsort();
    rank = int'($floor(probability * real'(out_i.size())));
    return magnitude[rank];
  endfunction
endclass
