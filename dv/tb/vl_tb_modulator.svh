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
localparam int STREAM_HISTORY = 64;    // symbols kept per carrier, a power of two

// Fresh symbols for every sample, in blocks of any length, with no period.
// Carrier and total gains come from the pulse energy rather than from a
// measured block, so that every block has the same scale.
class vl_stream;
  vl_carrier carriers[$];
  vl_rng     rng;
  real       pulse[NUM_CLASSES][];
  real       rms;
  longint    produced;

  real       carrier_gain[$];
  real       total_gain;
  real       turns[$];
  real       cycles[$];
  real       symbol_i[$][STREAM_HISTORY];
  real       symbol_q[$][STREAM_HISTORY];
  longint    next_symbol[$];

  // scheduled changes, applied from sample change_at on
  int        change_carrier[$];
  longint    change_at[$];
  real       change_mhz[$];
  real       change_level[$];

  function new(vl_rng rng, real rms);
    this.rng = rng;
    this.rms = rms;
    for (int k = 0; k < NUM_CLASSES; k++) build_pulse(k);
  endfunction

  function void build_pulse(int pulse_class);
    int halves = halves_per_symbol(pulse_class);
    int reach = RRC_SPAN * halves;
    pulse[pulse_class] = new[2 * reach + 1];
    for (int d = -reach; d <= reach; d++)
      pulse[pulse_class][d+reach] = rrc_value(real'(d) / real'(halves));
  endfunction

  // Mean power of a unit-power symbol stream through the pulse
  function real shaped_power(int pulse_class);
    int  halves = halves_per_symbol(pulse_class);
    int  reach = RRC_SPAN * halves;
    real sum = 0.0;
    for (int n = 0; n < halves; n++) begin
      for (int k = -2 * RRC_SPAN - 2; k <= 2 * RRC_SPAN + 2; k++) begin
        int offset = 2 * n - k * halves;
        if (offset >= -reach && offset <= reach)
          sum += pulse[pulse_class][offset+reach] * pulse[pulse_class][offset+reach];
      end
    end
    return sum / real'(halves);
  endfunction

  // The level of a silent carrier is zero, and its symbols are still drawn
  function void add(vl_carrier carrier);
    real unused_i[STREAM_HISTORY];
    real unused_q[STREAM_HISTORY];
    carriers.push_back(carrier);
    carrier_gain.push_back(1.0 / $sqrt(shaped_power(carrier.pulse_class)));
    turns.push_back(rng.uniform());
    cycles.push_back(real'($signed(freq_word(carrier.mhz))) / 4294967296.0);
    symbol_i.push_back(unused_i);
    symbol_q.push_back(unused_q);
    next_symbol.push_back(-2 * RRC_SPAN - 2);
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

  function void draw_symbols(int c, longint last);
    real re;
    real im;
    while (next_symbol[c] <= last) begin
      symbol(carriers[c].qam16, re, im);
      symbol_i[c][int'(next_symbol[c] & (STREAM_HISTORY - 1))] = re;
      symbol_q[c][int'(next_symbol[c] & (STREAM_HISTORY - 1))] = im;
      next_symbol[c]++;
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

  // Symbol k is centred on half sample k * halves
  function void next_block(int length, ref shortint out_i[], ref shortint out_q[]);
    out_i = new[length];
    out_q = new[length];
    for (int index = 0; index < length; index++) begin
      longint n = produced + index;
      real    sum_i = 0.0;
      real    sum_q = 0.0;
      apply_changes(n);
      foreach (carriers[c]) begin
        int     halves = halves_per_symbol(carriers[c].pulse_class);
        int     reach = RRC_SPAN * halves;
        longint first = (2 * n - reach) / halves - 1;
        longint last = (2 * n + reach) / halves;
        real    base_i = 0.0;
        real    base_q = 0.0;
        real    angle;
        real    gain;
        draw_symbols(c, last);
        for (longint k = first; k <= last; k++) begin
          int  offset = int'(2 * n - k * halves);
          int  slot = int'(k & (STREAM_HISTORY - 1));
          real tap;
          if (offset < -reach || offset > reach) continue;
          tap = pulse[carriers[c].pulse_class][offset+reach];
          base_i += tap * symbol_i[c][slot];
          base_q += tap * symbol_q[c][slot];
        end
        angle = 2.0 * PI * turns[c];
        gain = carriers[c].level * carrier_gain[c];
        sum_i += gain * (base_i * $cos(angle) - base_q * $sin(angle));
        sum_q += gain * (base_i * $sin(angle) + base_q * $cos(angle));
        turns[c] += cycles[c];
        turns[c] -= $floor(turns[c]);
      end
      out_i[index] = saturate16(round_real(total_gain * sum_i));
      out_q[index] = saturate16(round_real(total_gain * sum_q));
    end
    produced += length;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Endless modulator
// ----------------------------------------------------------------------------
// Draws fresh symbols for as long as samples are asked for, so that no stretch
// of the stream repeats. Samples are made one block at a time and kept until
// the source has passed them. The level is fixed by the first block.
class vl_symbol_stream;
  vl_carrier carriers[$];
  vl_rng     rng;
  real       pulse[NUM_CLASSES][];
  real       symbol_i[][$];
  real       symbol_q[][$];
  int        symbol_first[];
  real       carrier_gain[];
  real       phase0[];
  real       gain;
  real       scale = 1.0;
  int        block = 8192;
  int        first;
  shortint   out_i[];
  shortint   out_q[];
  real       peak;
  int        span;

  function new(vl_rng rng, vl_carrier carriers[$], real rms, int span = RRC_SPAN);
    real power = 0.0;
    real sum_i[];
    real sum_q[];
    this.rng = rng;
    this.carriers = carriers;
    this.span = span;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      int halves = halves_per_symbol(k);
      int reach = span * halves;
      pulse[k] = new[2 * reach + 1];
      for (int d = -reach; d <= reach; d++) pulse[k][d+reach] = rrc_value(real'(d) / real'(halves));
    end
    symbol_i = new[carriers.size()];
    symbol_q = new[carriers.size()];
    symbol_first = new[carriers.size()];
    carrier_gain = new[carriers.size()];
    phase0 = new[carriers.size()];
    foreach (carriers[c]) begin
      symbol_first[c] = 0;
      carrier_gain[c] = 1.0;
      phase0[c] = rng.uniform();
    end

    // level from the first block: each carrier to its own level, then the sum to rms
    foreach (carriers[c]) begin
      real carrier_power = 0.0;
      make_carrier(c, 0, block, sum_i, sum_q, 1'b1);
      foreach (sum_i[n]) carrier_power += sum_i[n] ** 2 + sum_q[n] ** 2;
      carrier_gain[c] = carriers[c].level / $sqrt(carrier_power / real'(block) + 1.0e-30);
    end
    mix(0, block, sum_i, sum_q);
    foreach (sum_i[n]) power += sum_i[n] ** 2 + sum_q[n] ** 2;
    gain = rms * 32768.0 / $sqrt(power / real'(block) + 1.0e-30);
    first = 0;
    quantize(sum_i, sum_q);
    peak = block_peak(STREAM_PEAK_PROBABILITY);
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

  // Carrier c over samples start .. start+length-1, symbol k centred on half
  // sample (k - span) * halves. Symbols behind the block are dropped.
  function void make_carrier(int c, int start, int length, ref real out_re[], ref real out_im[],
                             input bit keep);
    int  pulse_class = carriers[c].pulse_class;
    int  halves = halves_per_symbol(pulse_class);
    int  reach = span * halves;
    int  last_symbol = (2 * (start + length)) / halves + 2 * span + 2;
    real cycles = real'($signed(freq_word(carriers[c].mhz))) / 4294967296.0;
    out_re = new[length];
    out_im = new[length];
    while (symbol_first[c] + symbol_i[c].size() <= last_symbol) begin
      real re;
      real im;
      symbol(carriers[c].qam16, re, im);
      symbol_i[c].push_back(re);
      symbol_q[c].push_back(im);
    end

    for (int n = 0; n < length; n++) begin
      int  sample = start + n;
      int  nearest = (2 * sample) / halves + span;
      real base_i = 0.0;
      real base_q = 0.0;
      real turns = phase0[c] + cycles * real'(sample);
      real angle = 2.0 * PI * (turns - $floor(turns));
      for (int k = nearest - span - 1; k <= nearest + span + 1; k++) begin
        int offset = 2 * sample - (k - span) * halves;
        if (k < symbol_first[c] || offset < -reach || offset > reach) continue;
        base_i += pulse[pulse_class][offset+reach] * symbol_i[c][k-symbol_first[c]];
        base_q += pulse[pulse_class][offset+reach] * symbol_q[c][k-symbol_first[c]];
      end
      out_re[n] = carrier_gain[c] * (base_i * $cos(angle) - base_q * $sin(angle));
      out_im[n] = carrier_gain[c] * (base_i * $sin(angle) + base_q * $cos(angle));
    end

    if (!keep) begin
      int oldest = (2 * (start + length)) / halves - 2;
      while (symbol_first[c] < oldest && symbol_i[c].size() > 0) begin
        void'(symbol_i[c].pop_front());
        void'(symbol_q[c].pop_front());
        symbol_first[c]++;
      end
    end
  endfunction

  function void mix(int start, int length, ref real sum_i[], ref real sum_q[]);
    real part_i[];
    real part_q[];
    sum_i = new[length];
    sum_q = new[length];
    foreach (sum_i[n]) begin
      sum_i[n] = 0.0;
      sum_q[n] = 0.0;
    end
    foreach (carriers[c]) begin
      make_carrier(c, start, length, part_i, part_q, 1'b0);
      foreach (sum_i[n]) begin
        sum_i[n] += part_i[n];
        sum_q[n] += part_q[n];
      end
    end
  endfunction

  function void quantize(ref real sum_i[], ref real sum_q[]);
    out_i = new[sum_i.size()];
    out_q = new[sum_i.size()];
    foreach (sum_i[n]) begin
      out_i[n] = saturate16(round_real(scale * gain * sum_i[n]));
      out_q[n] = saturate16(round_real(scale * gain * sum_q[n]));
    end
  endfunction

  function real block_peak(real probability);
    real magnitude[] = new[out_i.size()];
    int  rank;
    foreach (magnitude[n])
      magnitude[n] = $sqrt(real'(out_i[n]) ** 2 + real'(out_q[n]) ** 2) / 32768.0;
    magnitude.rsort();
    rank = int'($floor(probability * real'(out_i.size())));
    return magnitude[rank];
  endfunction

  // Sample number position of the stream, made on demand. Positions only
  // move forward, one block at a time.
  function bit [31:0] sample(int position);
    while (position >= first + out_i.size()) begin
      real sum_i[];
      real sum_q[];
      int  start = first + out_i.size();
      mix(start, block, sum_i, sum_q);
      first = start;
      quantize(sum_i, sum_q);
    end
    if (position < first) return '0;
    return {out_q[position-first], out_i[position-first]};
  endfunction
endclass
