// ============================================================================
// vl_tb_adapt.svh : adaptation registers, spectra and stimulus
// ============================================================================

// ----------------------------------------------------------------------------
// Registers and fields
// ----------------------------------------------------------------------------
localparam bit [11:0] REG_STEP_BASE    = 12'h900;
localparam bit [11:0] STEP_STRIDE      = 12'h008;

localparam int        CTRL_STEP_ONLY   = 6;

localparam int        CNT_REJ_CLIP     = 4;
localparam int        CNT_REJ_GAP      = 5;
localparam int        CNT_REJ_UFLOW    = 6;
localparam int        CNT_REJ_BYPASS   = 7;
localparam int        CNT_REJ_CORR     = 8;
localparam int        CNT_REJ_GAIN     = 9;
localparam int        CNT_ACCEPT       = 11;
localparam int        CNT_ITER         = 12;
localparam int        CNT_SOLVE_FAIL   = 13;

localparam int        ST_CAP_REJECT    = 6;
localparam int        ST_REJ_LIMIT     = 7;
localparam int        ST_SOLVE_FAIL    = 8;
localparam int        ST_ROLLBACK      = 9;
localparam int        ST_ACCEPT        = 10;
localparam int        ST_ITER_DONE     = 11;

// STATE.ENGINE
localparam int        ENGINE_IDLE      = 0;
localparam int        ENGINE_WAIT      = 1;
localparam int        ENGINE_CAPTURE   = 2;
localparam int        ENGINE_ALIGN     = 3;
localparam int        ENGINE_GRAM      = 4;
localparam int        ENGINE_SOLVE     = 5;
localparam int        ENGINE_WRITE     = 6;
localparam int        ENGINE_REFERENCE = 7;
localparam int        ENGINE_EVALUATE  = 8;
localparam int        ENGINE_JUDGE     = 9;
localparam int        ENGINE_STATES    = 10;

// capture reject reasons
localparam int        REASON_NONE      = 0;
localparam int        REASON_CLIP      = 1;
localparam int        REASON_GAP       = 2;
localparam int        REASON_UFLOW     = 3;
localparam int        REASON_BYPASS    = 4;
localparam int        REASON_CORR      = 5;
localparam int        REASON_GAIN      = 6;

// ADP_STAT fields
localparam int        STAT_REASON      = 0;
localparam int        STAT_TRIAL_REASON = 4;
localparam int        STAT_ITERATIONS  = 8;
localparam int        STAT_HALVINGS    = 16;

// capture memories and geometry
localparam int        CAP_MEM_U        = 0;
localparam int        CAP_MEM_RAW      = 1;
localparam int        CAP_MEM_ALIGNED  = 2;
localparam int        CAP_HISTORY      = 8;
localparam int        CAP_RAW_EXTRA    = 88;
localparam int        CAP_RAW_LEAD     = 40;
localparam int        CAP_ACT_TO_DAC   = 81;
localparam int        CAP_FRAME_LEAD   = 400;

// register values
localparam int        MU_ONE           = 32768;
localparam int        MARGIN_ONE       = 65536;
localparam int        GINV_ONE         = 16384;
localparam int        DELAY_ONE        = 256;

// ----------------------------------------------------------------------------
// binary32
// ----------------------------------------------------------------------------
// Subnormals read as zero, as the engine flushes them
function automatic real from_binary32(bit [31:0] bits);
  int  exponent = int'(bits[30:23]);
  real value;
  if (exponent == 0) return 0.0;
  value = (1.0 + real'(bits[22:0]) / 8388608.0) * $pow(2.0, real'(exponent - 127));
  return bits[31] ? -value : value;
endfunction

function automatic real round_half_even(real value);
  real low = $floor(value);
  real rest = value - low;
  if (rest > 0.5) return low + 1.0;
  if (rest < 0.5) return low;
  return ($floor(low / 2.0) * 2.0 == low) ? low : low + 1.0;
endfunction

// Nearest binary32 value, ties to even, results below the normal range flushed
function automatic real round_binary32(real value);
  real magnitude = (value < 0.0) ? -value : value;
  int  exponent;
  real scaled;
  if (magnitude == 0.0) return 0.0;
  exponent = int'($floor($ln(magnitude) / $ln(2.0)));
  if ($pow(2.0, real'(exponent)) > magnitude) exponent--;
  if ($pow(2.0, real'(exponent + 1)) <= magnitude) exponent++;
  if (exponent < -126) return 0.0;
  scaled = round_half_even(magnitude * $pow(2.0, real'(23 - exponent)));
  magnitude = scaled * $pow(2.0, real'(exponent - 23));
  return (value < 0.0) ? -magnitude : magnitude;
endfunction

// ----------------------------------------------------------------------------
// Judgement of an evaluation pair
// ----------------------------------------------------------------------------
localparam int JUDGED_ACCEPT   = 0;
localparam int JUDGED_ROLLBACK = 1;
localparam int JUDGED_REPEAT   = 2;

function automatic string judged_name(int outcome);
  case (outcome)
    JUDGED_ACCEPT:   return "accept";
    JUDGED_ROLLBACK: return "rollback";
    default:         return "repeat";
  endcase
endfunction

// Products of two binary32 values are exact in a real, so rounding each one
// gives the binary32 result
function automatic real drive_power(real p, int order);
  real result = p;
  for (int step = 2; step < order; step++) result = round_binary32(result * p);
  return result;
endfunction

function automatic int judge_pair(bit [31:0] eref, bit [31:0] etrial, bit [31:0] pref,
                                  bit [31:0] ptrial, int margin, int order);
  real er = from_binary32(eref);
  real et = from_binary32(etrial);
  real pr = from_binary32(pref);
  real pt = from_binary32(ptrial);
  real change = round_binary32(pt - pr);
  real weight_ref = 1.0;
  real weight_trial = 1.0;
  real factor = 1.0 + real'(margin) / real'(MARGIN_ONE);
  real trial_side;
  real reference_side;
  if (change < 0.0) change = -change;
  if (change > round_binary32(pr / 8.0)) return JUDGED_REPEAT;
  if (pt < pr) begin
    int exponent = 0;
    while ($pow(2.0, real'(exponent + 1)) <= pr) exponent++;
    weight_ref = drive_power(pr * $pow(2.0, -real'(exponent)), order);
    weight_trial = drive_power(pt * $pow(2.0, -real'(exponent)), order);
  end
  trial_side = round_binary32(round_binary32(et * pr) * weight_ref);
  reference_side = round_binary32(round_binary32(round_binary32(factor * er) * pt) * weight_trial);
  return (trial_side > reference_side) ? JUDGED_ROLLBACK : JUDGED_ACCEPT;
endfunction

// ----------------------------------------------------------------------------
// Spectra
// ----------------------------------------------------------------------------
localparam int  WELCH_SEGMENT = 4096;
localparam real CARRIER_ROLLOFF = 0.1;

// In-place radix-2 transform, length a power of two
function automatic void fft(ref real re[], ref real im[], input bit inverse);
  int  length = re.size();
  int  j = 0;
  real sign = inverse ? 1.0 : -1.0;

  for (int i = 1; i < length; i++) begin
    int bit_value = length >> 1;
    while (j & bit_value) begin
      j ^= bit_value;
      bit_value >>= 1;
    end
    j |= bit_value;
    if (i < j) begin
      real swap_re = re[i];
      real swap_im = im[i];
      re[i] = re[j];
      im[i] = im[j];
      re[j] = swap_re;
      im[j] = swap_im;
    end
  end

  for (int span = 2; span <= length; span <<= 1) begin
    real angle = sign * 2.0 * PI / real'(span);
    for (int k = 0; k < span / 2; k++) begin
      real w_re = $cos(angle * real'(k));
      real w_im = $sin(angle * real'(k));
      for (int start = 0; start < length; start += span) begin
        int  top = start + k;
        int  bottom = top + span / 2;
        real t_re = re[bottom] * w_re - im[bottom] * w_im;
        real t_im = re[bottom] * w_im + im[bottom] * w_re;
        re[bottom] = re[top] - t_re;
        im[bottom] = im[top] - t_im;
        re[top] += t_re;
        im[top] += t_im;
      end
    end
  end
endfunction

// Welch estimate with a periodic Hann window and half-segment overlap, bins
// in the order of the transform
function automatic void welch_density(ref real sig_re[], ref real sig_im[],
                                      ref real density[]);
  int  length = sig_re.size();
  int  segments = 0;
  real seg_re[];
  real seg_im[];
  real window[];
  density = new[WELCH_SEGMENT];
  seg_re = new[WELCH_SEGMENT];
  seg_im = new[WELCH_SEGMENT];
  window = new[WELCH_SEGMENT];
  foreach (density[k]) density[k] = 0.0;
  foreach (window[n]) window[n] = 0.5 - 0.5 * $cos(2.0 * PI * real'(n) / real'(WELCH_SEGMENT));

  for (int first = 0; first + WELCH_SEGMENT <= length; first += WELCH_SEGMENT / 2) begin
    for (int n = 0; n < WELCH_SEGMENT; n++) begin
      seg_re[n] = sig_re[first+n] * window[n];
      seg_im[n] = sig_im[first+n] * window[n];
    end
    fft(seg_re, seg_im, 1'b0);
    foreach (density[k]) density[k] += seg_re[k] * seg_re[k] + seg_im[k] * seg_im[k];
    segments++;
  end
  if (segments > 0) foreach (density[k]) density[k] /= real'(segments);
endfunction

function automatic real bin_mhz(int bin);
  int signed_bin = (bin < WELCH_SEGMENT / 2) ? bin : bin - WELCH_SEGMENT;
  return real'(signed_bin) * SAMPLE_MHZ / real'(WELCH_SEGMENT);
endfunction

function automatic real band_power(ref real density[], input real centre, input real width);
  real total = 0.0;
  foreach (density[k]) begin
    real offset = bin_mhz(k) - centre;
    if (offset <= width / 2.0 && offset >= -width / 2.0) total += density[k];
  end
  return total;
endfunction

// Worse of the two adjacent channels against the main channel, in dB. The
// channels have the block's width and sit one width either side of it.
function automatic real acpr_db(ref real sig_re[], ref real sig_im[], input real centre,
                                input real width);
  real density[];
  real main_power;
  real lower;
  real upper;
  welch_density(sig_re, sig_im, density);
  main_power = band_power(density, centre, width);
  lower = band_power(density, centre - width, width);
  upper = band_power(density, centre + width, width);
  if (main_power <= 0.0) return 0.0;
  return 10.0 * $log10(((lower > upper) ? lower : upper) / main_power + 1.0e-30);
endfunction

// ----------------------------------------------------------------------------
// Periodic multi-carrier stimulus
// ----------------------------------------------------------------------------
localparam int STIMULUS_LENGTH = 8192;
localparam real PEAK_PROBABILITY = 1.0e-4;

function automatic real symbol_rate_mhz(int pulse_class);
  return SAMPLE_MHZ / (real'(halves_per_symbol(pulse_class)) / 2.0);
endfunction

// Root-raised-cosine amplitude of a carrier's spectrum at an offset
function automatic real rrc_amplitude(real offset, real rate);
  real distance = (offset < 0.0) ? -offset : offset;
  real inner = rate * (1.0 - CARRIER_ROLLOFF) / 2.0;
  real outer = rate * (1.0 + CARRIER_ROLLOFF) / 2.0;
  if (distance <= inner) return 1.0;
  if (distance >= outer) return 0.0;
  return $sqrt(0.5 * (1.0 + $cos(PI / (CARRIER_ROLLOFF * rate) * (distance - inner))));
endfunction

// Each carrier's root-raised-cosine spectrum on the bins of one period, with
// a random phase per bin. The stream is periodic in its length, so that the
// source can loop it without a step that would spread into the adjacent
// channels.
function automatic void band_stimulus(vl_carrier carriers[$], vl_rng rng, int length, real rms,
                                      ref shortint out_i[], ref shortint out_q[]);
  real spectrum_re[] = new[length];
  real spectrum_im[] = new[length];
  real power = 0.0;
  real gain;
  foreach (spectrum_re[k]) begin
    int  signed_bin = (k < length / 2) ? k : k - length;
    real mhz = real'(signed_bin) * SAMPLE_MHZ / real'(length);
    real amplitude = 0.0;
    real angle = 2.0 * PI * rng.uniform();
    foreach (carriers[c])
      amplitude += carriers[c].level
                   * rrc_amplitude(mhz - carriers[c].mhz, symbol_rate_mhz(carriers[c].pulse_class));
    spectrum_re[k] = amplitude * $cos(angle);
    spectrum_im[k] = amplitude * $sin(angle);
  end
  fft(spectrum_re, spectrum_im, 1'b1);
  foreach (spectrum_re[n]) power += spectrum_re[n] ** 2 + spectrum_im[n] ** 2;
  gain = rms * 32768.0 / $sqrt(power / real'(length) + 1.0e-30);
  out_i = new[length];
  out_q = new[length];
  foreach (out_i[n]) begin
    out_i[n] = saturate16(round_real(gain * spectrum_re[n]));
    out_q[n] = saturate16(round_real(gain * spectrum_im[n]));
  end
endfunction

// Amplitude (full scale 1.0) exceeded by the given fraction of samples
function automatic real peak_amplitude(ref shortint in_i[], ref shortint in_q[],
                                       input real probability);
  real magnitude[] = new[in_i.size()];
  int  rank;
  foreach (magnitude[n])
    magnitude[n] = $sqrt(real'(in_i[n]) ** 2 + real'(in_q[n]) ** 2) / 32768.0;
  magnitude.rsort();
  rank = int'($floor(probability * real'(in_i.size())));
  return magnitude[rank];
endfunction

// Main channel of a carrier block: from the lowest to the highest band edge
function automatic void carrier_block(vl_carrier carriers[$], output real centre,
                                      output real width);
  real low = 1.0e9;
  real high = -1.0e9;
  foreach (carriers[c]) begin
    real half = symbol_rate_mhz(carriers[c].pulse_class) * (1.0 + CARRIER_ROLLOFF) / 2.0;
    if (carriers[c].mhz - half < low) low = carriers[c].mhz - half;
    if (carriers[c].mhz + half > high) high = carriers[c].mhz + half;
  end
  centre = (low + high) / 2.0;
  width = high - low;
endfunction

// ----------------------------------------------------------------------------
// Adaptation test settings
// ----------------------------------------------------------------------------
// One frame per stimulus period, so that every capture records the same
// input. Captures of a band-limited signal at other offsets differ in power by
// several percent, beyond the MARGIN/4 that makes an evaluation pair repeat.
localparam int  ADAPT_FRAME_LOG2    = 13;
localparam real ADAPT_RMS           = 0.16;
localparam real LOW_DRIVE_PEAK      = 0.15;
localparam real PLANT_LATENCY       = 130.4;
localparam int  PLANT_DELAY_RESET   = 128;
localparam int  STATE_POLL          = 16;
localparam int  COUNTER_PASSES      = 8;        // reads of the counters until two agree
localparam int  ITER_SETTLE         = 800;      // edges for ITER and STATE to agree
localparam int  ACPR_WINDOW         = 16384;
localparam int  ITERATION_TIMEOUT   = 700000;   // cycles for one iteration
localparam int  START_TIMEOUT       = 20000;    // ADAPT_EN to the first engine state
localparam real ACPR_TARGET         = -45.0;
localparam real LOOP_ACPR_GAIN      = 2.0;      // dB better than identity after the short loop
localparam int  LOOP_OUTCOMES       = 2;
localparam int  TARGET_ITERATIONS   = 8;
localparam int  DRIFT_ITERATIONS    = 4;
localparam real DRIFT_DB            = 0.5;
localparam int  ITER_INTERVALS      = 3;
localparam int  FRAME_LOG2_DEFAULT  = 15;       // FRAME reset value
localparam int  SPAN_SPREAD         = 64;       // edges, state lengths of one pass count
localparam int  ITERATION_BUDGET    = 250000;
localparam int  FIRST_ITERATION_BUDGET = 295892;   // ADAPT_EN write to the first ITER advance
localparam int  ENABLE_AFTER_FRAME  = 1;        // edges from a frame start to the ADAPT_EN write
localparam real WHITE_RMS           = 0.16;
localparam int  WHITE_LENGTH        = 8192;     // samples, looped
localparam real DELAY_TOLERANCE     = 0.15;     // samples, ADP_DELAY against the plant
localparam real GAIN_TOLERANCE      = 0.15;     // relative, |G| against the receiver
localparam real PHASE_TOLERANCE     = 10.0;     // degrees
localparam int  RAW_OFFSET_SEARCH   = 3;
localparam int  QUIET_FRAMES        = 3;
localparam int  DISTURB_SLOTS       = 8;
localparam int  DISTURB_AT          = 1024;     // slots after the capture's frame start
localparam int  DISTURB_RAW         = 2000;     // edges into the raw window of a capture
localparam int  ROLLBACK_ROUNDS     = 3;
localparam int  GAP_CFR_THRESH      = 10813;    // 0.33 of full scale
localparam int  GAP_CFR_WINDOW      = 4;
localparam int  PULSE_REACH         = 128;      // a pulse reaches this many slots ahead of its peak
localparam int  FREEZE_CFR_THRESH   = 30000;    // above every peak, so CFR cancels nothing
localparam int  ADAPT_SLOTS         = 40000;    // least DAC records of a short adaptation test
localparam int  POWER_GUARD         = 8;        // a pair repeats beyond P_r/8
localparam real FRESH_RMS           = 0.16;
localparam int  FRESH_BLOCK         = 8192;     // stream samples made at a time
localparam int  FRESH_CFR_THRESH    = 11796;    // 0.36 of full scale, about 7 dB over the rms
localparam int  FRESH_CFR_WINDOW    = 4;
localparam int  FRESH_SHORT_ITERATIONS = 2;
localparam real NARROW_MHZ          = 28.8;     // 0.06 of the sample rate
localparam int  NARROW_SPAN         = 32;       // symbols each side, for a clean band edge
localparam int  COLLIDE_ENABLE_AT   = 1000;
localparam int  COLLIDE_FREEZE_AFTER = 2000;    // edges from the trial swap to the ADAPT_EN clear
