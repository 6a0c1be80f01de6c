// ============================================================================
// vl_tb_modulator.svh : multi-carrier QPSK and 16-QAM modulator
// ============================================================================

localparam real PI            = 3.141592653589793;
localparam real RRC_ROLLOFF   = 0.1;
localparam int  RRC_SPAN      = 8;     // symbols each side of the pulse centre
localparam int  NUM_CLASSES   = 4;
localparam int  CLASS0_HALVES = 200;   // half samples per symbol at 4.8 Msym/s
localparam real SAMPLE_MHZ    = 480.0;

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
