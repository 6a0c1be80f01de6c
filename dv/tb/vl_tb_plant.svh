// ============================================================================
// vl_tb_plant.svh : power amplifier and observation receiver models
// ============================================================================

// ----------------------------------------------------------------------------
// Amplifier
// ----------------------------------------------------------------------------
localparam int  PA_ORDERS          = 3;        // odd orders 1, 3 and 5
localparam int  PA_TAPS            = 3;        // memory depth
localparam real PA_COMPRESSION_DB  = 1.0;
localparam real PA_SEARCH_LIMIT    = 4.0;      // amplitude bound of the AM/AM search
localparam int  PA_SEARCH_STEPS    = 60;
localparam real THERMAL_SAMPLES    = 32768.0;  // time constant of the power average
localparam real THERMAL_GAIN_RE    = 0.10;     // gain change per unit of output power
localparam real THERMAL_GAIN_IM    = 0.05;

// Memory polynomial y = sum a[k][m] * z(n-m) * |z(n-m)|^(2k), orders 1, 3, 5.
// The input z is the DAC value times drive, so that the compression point
// sits at a chosen DAC level. The output is divided by drive again, which
// keeps the small-signal gain near one in DAC units.
class vl_amplifier;
  real coef_re [PA_ORDERS][PA_TAPS];
  real coef_im [PA_ORDERS][PA_TAPS];
  real drive = 1.0;
  real drift_db = 0.0;
  real thermal_power = 0.0;
  bit  thermal_on = 1'b1;

  real history_re[PA_TAPS];
  real history_im[PA_TAPS];

  // drift gain of the last drift_db seen, kept so that the power is taken
  // once per setting rather than once per sample
  real drift_gain = 1.0;
  real drift_gain_db = 0.0;

  function new();
    // order 1
    coef_re[0] = '{1.0, 0.04, -0.01};
    coef_im[0] = '{0.0, -0.03, 0.005};
    // order 3
    coef_re[1] = '{-0.15, 0.04, 0.0};
    coef_im[1] = '{-0.12, 0.03, -0.015};
    // order 5
    coef_re[2] = '{0.02, -0.006, 0.0};
    coef_im[2] = '{0.012, 0.0, 0.002};
    foreach (history_re[m]) begin
      history_re[m] = 0.0;
      history_im[m] = 0.0;
    end
  endfunction

  // Empty memory and a cold device
  function void restart();
    foreach (history_re[m]) begin
      history_re[m] = 0.0;
      history_im[m] = 0.0;
    end
    thermal_power = 0.0;
  endfunction

  // Unit gain without memory, compression or thermal drift
  function void make_linear();
    foreach (coef_re[k, m]) begin
      coef_re[k][m] = (k == 0 && m == 0) ? 1.0 : 0.0;
      coef_im[k][m] = 0.0;
    end
    thermal_on = 1'b0;
  endfunction

  // Static gain magnitude at input amplitude r, memory taps summed
  function real static_gain(real r);
    real sum_re = 0.0;
    real sum_im = 0.0;
    real power = 1.0;
    for (int k = 0; k < PA_ORDERS; k++) begin
      for (int m = 0; m < PA_TAPS; m++) begin
        sum_re += coef_re[k][m] * power;
        sum_im += coef_im[k][m] * power;
      end
      power *= r * r;
    end
    return $sqrt(sum_re * sum_re + sum_im * sum_im);
  endfunction

  // Input amplitude at which the static gain has fallen by db
  function real compression_amplitude(real db);
    real low = 0.0;
    real high = PA_SEARCH_LIMIT;
    real wanted = static_gain(0.0) * $pow(10.0, -db / 20.0);
    for (int step = 0; step < PA_SEARCH_STEPS; step++) begin
      real middle = 0.5 * (low + high);
      if (static_gain(middle) > wanted) low = middle;
      else high = middle;
    end
    return low;
  endfunction

  // Puts the compression point at a DAC peak level (full scale 1.0)
  function void set_peak_level(real peak);
    drive = compression_amplitude(PA_COMPRESSION_DB) / peak;
  endfunction

  function void step(real x_re, real x_im, output real y_re, output real y_im);
    real scale;
    real out_re = 0.0;
    real out_im = 0.0;
    real thermal_re;
    real thermal_im;
    real held_re;

    if (drift_db != drift_gain_db) begin
      drift_gain = $pow(10.0, drift_db / 20.0);
      drift_gain_db = drift_db;
    end
    scale = drive * drift_gain;

    for (int m = PA_TAPS - 1; m > 0; m--) begin
      history_re[m] = history_re[m-1];
      history_im[m] = history_im[m-1];
    end
    history_re[0] = x_re * scale;
    history_im[0] = x_im * scale;

    for (int m = 0; m < PA_TAPS; m++) begin
      real magnitude2 = history_re[m] * history_re[m] + history_im[m] * history_im[m];
      real envelope = 1.0;
      for (int k = 0; k < PA_ORDERS; k++) begin
        real term_re = coef_re[k][m] * envelope;
        real term_im = coef_im[k][m] * envelope;
        out_re += term_re * history_re[m] - term_im * history_im[m];
        out_im += term_re * history_im[m] + term_im * history_re[m];
        envelope *= magnitude2;
      end
    end

    // thermal memory
    if (thermal_on) begin
      thermal_power += (out_re * out_re + out_im * out_im - thermal_power) / THERMAL_SAMPLES;
      thermal_re = 1.0 - THERMAL_GAIN_RE * thermal_power;
      thermal_im = -THERMAL_GAIN_IM * thermal_power;
      held_re = out_re;
      out_re = held_re * thermal_re - out_im * thermal_im;
      out_im = held_re * thermal_im + out_im * thermal_re;
    end

    y_re = out_re / drive;
    y_im = out_im / drive;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Observation receiver
// ----------------------------------------------------------------------------
localparam int  RX_TAPS         = 24;       // windowed-sinc interpolator
localparam real RX_KAISER_BETA  = 8.0;
localparam int  RX_RING         = 1024;     // amplifier output history
localparam int  ADC_MAX         = 8191;
localparam int  ADC_MIN         = -8192;
localparam real ADC_SCALE       = 8192.0;   // full-scale 1.0 in 14-bit codes
localparam int  BESSEL_TERMS    = 40;

function automatic real bessel_i0(real x);
  real sum = 1.0;
  real term = 1.0;
  for (int k = 1; k < BESSEL_TERMS; k++) begin
    term *= (x / (2.0 * real'(k))) * (x / (2.0 * real'(k)));
    sum += term;
  end
  return sum;
endfunction

function automatic real sinc(real x);
  if (x < 1.0e-12 && x > -1.0e-12) return 1.0;
  return $sin(PI * x) / (PI * x);
endfunction

// Delays the amplifier output by a fractional number of samples, applies a
// complex gain, adds noise and quantizes to 14 bits with clipping. The
// latency counts from the D record of a DAC sample to the edge at which the
// block samples the matching ADC value.
class vl_receiver;
  vl_rng rng;

  real   latency;
  int    bulk_delay;
  real   fraction;
  real   taps[RX_TAPS];

  real   gain = 0.71;
  real   phase_deg = 35.0;
  real   noise_lsb = 1.5;
  real   overdrive_gain = 6.0;
  bit    overdrive;
  real   burst_noise_lsb = 300.0;
  bit    noise_burst;

  // adc_valid is low for edges gap_from to gap_to - 1
  int    gap_from = -1;
  int    gap_to = -1;

  real   ring_re[RX_RING];
  real   ring_im[RX_RING];
  int    position;
  int    clipped;

  // rotation of the last phase_deg seen, for the same reason as drift_gain
  real   rotation_deg = 0.0;
  real   rotation_cos = 1.0;
  real   rotation_sin = 0.0;

  function new(vl_rng rng);
    this.rng = rng;
    foreach (ring_re[index]) begin
      ring_re[index] = 0.0;
      ring_im[index] = 0.0;
    end
    set_latency(130.4);
  endfunction

  // The value driven after edge e is sampled at e + 1, and the interpolator
  // centre sits RX_TAPS/2 - 1 samples into its taps.
  function void set_latency(real samples);
    real window_arg;
    real offset;
    latency = samples;
    bulk_delay = int'($floor(samples)) - RX_TAPS / 2;
    fraction = samples - $floor(samples);
    for (int k = 0; k < RX_TAPS; k++) begin
      offset = real'(k) - real'(RX_TAPS / 2 - 1) - fraction;
      window_arg = 1.0 - (offset / real'(RX_TAPS / 2)) * (offset / real'(RX_TAPS / 2));
      if (window_arg < 0.0) window_arg = 0.0;
      taps[k] = sinc(offset) * bessel_i0(RX_KAISER_BETA * $sqrt(window_arg))
                / bessel_i0(RX_KAISER_BETA);
    end
  endfunction

  // Empty history, and the noise taken up again from a saved generator state
  function void restart(longint unsigned noise_state);
    foreach (ring_re[index]) begin
      ring_re[index] = 0.0;
      ring_im[index] = 0.0;
    end
    position = 0;
    rng.state = noise_state;
  endfunction

  function void push(real x_re, real x_im);
    position = (position + 1) % RX_RING;
    ring_re[position] = x_re;
    ring_im[position] = x_im;
  endfunction

  function real gaussian();
    real u1 = rng.uniform();
    real u2 = rng.uniform();
    if (u1 < 1.0e-300) u1 = 1.0e-300;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function int quantize(real value);
    int code = round_real(value);
    if (code >= ADC_MAX) begin
      clipped++;
      return ADC_MAX;
    end
    if (code <= ADC_MIN) begin
      clipped++;
      return ADC_MIN;
    end
    return code;
  endfunction

  // ADC value for the next edge, edge_num being that edge's number
  function void sample(int edge_num, output bit valid, output shortint adc_i,
                       output shortint adc_q);
    real acc_re = 0.0;
    real acc_im = 0.0;
    real scale = gain * ADC_SCALE * (overdrive ? overdrive_gain : 1.0);
    real rot_re;
    real rot_im;
    real sigma = noise_burst ? burst_noise_lsb : noise_lsb;
    int  index;

    if (phase_deg != rotation_deg) begin
      rotation_cos = $cos(phase_deg * PI / 180.0);
      rotation_sin = $sin(phase_deg * PI / 180.0);
      rotation_deg = phase_deg;
    end
    rot_re = scale * rotation_cos;
    rot_im = scale * rotation_sin;

    for (int k = 0; k < RX_TAPS; k++) begin
      index = (position - bulk_delay - k + 2 * RX_RING) % RX_RING;
      acc_re += taps[k] * ring_re[index];
      acc_im += taps[k] * ring_im[index];
    end

    valid = !(edge_num >= gap_from && edge_num < gap_to);
    if (!valid) begin
      adc_i = '0;
      adc_q = '0;
      return;
    end
    adc_i = shortint'(quantize(acc_re * rot_re - acc_im * rot_im + sigma * gaussian()));
    adc_q = shortint'(quantize(acc_re * rot_im + acc_im * rot_re + sigma * gaussian()));
  endfunction
endclass

// ----------------------------------------------------------------------------
// Plant: amplifier, receiver and the ADC history
// ----------------------------------------------------------------------------
localparam int ADC_VALID_BIT = 28;

class vl_plant;
  vl_amplifier amplifier;
  vl_receiver  receiver;

  bit          enabled;
  real         out_re;       // amplifier output of the last DAC sample
  real         out_im;
  real         peak_level;

  // ADC value sampled at each edge of the segment: valid, I and Q packed
  int          adc_history[];
  int          history_edges;

  function new(vl_rng rng);
    amplifier = new();
    receiver = new(rng);
  endfunction

  // One DAC sample in, the ADC value for the following edge out
  function void step(int edge_num, bit dac_valid, shortint dac_i, shortint dac_q,
                     output bit adc_valid, output shortint adc_i, output shortint adc_q);
    real in_re = dac_valid ? real'(dac_i) / 32768.0 : 0.0;
    real in_im = dac_valid ? real'(dac_q) / 32768.0 : 0.0;
    amplifier.step(in_re, in_im, out_re, out_im);
    receiver.push(out_re, out_im);
    receiver.sample(edge_num + 1, adc_valid, adc_i, adc_q);
    if (edge_num >= 0) note_adc(edge_num + 1, adc_valid, adc_i, adc_q);
  endfunction

  function void note_adc(int edge_num, bit valid, shortint adc_i, shortint adc_q);
    if (edge_num >= adc_history.size())
      adc_history = new[2 * edge_num + 1024] (adc_history);
    adc_history[edge_num] = (int'(valid) << ADC_VALID_BIT) | ((int'(adc_i) & 16'h3FFF) << 14)
                            | (int'(adc_q) & 16'h3FFF);
    if (edge_num >= history_edges) history_edges = edge_num + 1;
  endfunction

  // Raw capture word as the capture window returns it: sign-extended 14-bit I and Q
  function bit [31:0] adc_word(int edge_num, output bit valid);
    int packed_value;
    valid = 1'b0;
    if (edge_num < 0 || edge_num >= history_edges) return '0;
    packed_value = adc_history[edge_num];
    valid = packed_value[ADC_VALID_BIT];
    return {{2{packed_value[13]}}, packed_value[13:0], {2{packed_value[27]}}, packed_value[27:14]};
  endfunction

  function void start_segment();
    history_edges = 0;
  endfunction

  function void restart(longint unsigned noise_state);
    amplifier.restart();
    receiver.restart(noise_state);
  endfunction

  function void set_peak_level(real peak);
    peak_level = peak;
    amplifier.set_peak_level(peak);
  endfunction

  // Settings in the trace, so that a measurement can be related to them
  function void describe();
    tb_note($sformatf({"plant: amplifier 1 dB compression at DAC peak %0.4f (drive %0.4f), ",
                       "latency %0.2f samples, receiver gain %0.3f at %0.1f degrees, ",
                       "noise %0.2f LSB rms"}, peak_level, amplifier.drive, receiver.latency,
                      receiver.gain, receiver.phase_deg, receiver.noise_lsb));
  endfunction
endclass
