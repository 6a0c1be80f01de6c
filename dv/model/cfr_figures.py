# =============================================================================
# cfr_figures.py : CFR noise, carrier EVM and share figures of a window
# =============================================================================

import re

import numpy as np

import measure
from chain import DAC_DELAY

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
FULL_SCALE = 32768.0
BUDGET_ONE = 65536.0
SHARE_ONE = 65536.0
CARRIER_BASE = 0x100
CARRIER_STRIDE = 0x20
SHARE_OFFSET = 0x1C
CCDF_LEVEL = 1e-4
PAPR_TARGET_DB = 7.0
# A spectrum needs four Welch segments, as the other spectrum metrics do.
MIN_SPECTRUM = 4 * measure.SEGMENT

CARRIER_UNITS = {
    "cfr_evm": "%",
    "cfr_share": "dB",
    "cfr_evm_shift": "dB",
    "share_track": "dB",
}
WINDOW_UNITS = {
    "cfr_oob": "dBc",
    "ccdf7_z": "sigma",
}
CARRIER_METRIC = re.compile(r"^(%s)_(\d+)$" % "|".join(CARRIER_UNITS))


class Unavailable(Exception):
    pass


def unit(name):
    if name in WINDOW_UNITS:
        return WINDOW_UNITS[name]
    found = CARRIER_METRIC.match(name)
    return CARRIER_UNITS[found.group(1)] if found else None


def handles(name):
    return unit(name) is not None


# -----------------------------------------------------------------------------
# Trace parameters
# -----------------------------------------------------------------------------
def parse_layout(text):
    """'MHz:Msym MHz:Msym ...' as (centre in Hz, symbol rate in sym/s) per carrier."""
    layout = []
    for field in text.split():
        try:
            centre, rate = (float(part) for part in field.split(":"))
        except ValueError:
            raise Unavailable("layout entry '%s' is not MHz:Msym" % field) from None
        layout.append((centre * 1e6, rate * 1e6))
    return layout


def budgets(params):
    """EVM budget (fraction) of every carrier with a P budget_c record."""
    found = {}
    for key, text in params.items():
        if not key.startswith("budget_"):
            continue
        try:
            found[int(key[len("budget_"):])] = int(text) / BUDGET_ONE
        except ValueError:
            raise Unavailable("record P %s %s is not 'P budget_c Q0.16'" % (key, text)) from None
    return found


# -----------------------------------------------------------------------------
# Signals of a segment: CFR input, DAC output and matched-filter outputs
# -----------------------------------------------------------------------------
class Signals:
    def __init__(self, segment):
        self.segment = segment
        slots = segment.slots
        self.x = (segment.in_i + 1j * segment.in_q) / FULL_SCALE
        self.x_valid = segment.valid.copy()
        count = max(0, min(slots, len(segment.dac_valid) - DAC_DELAY))
        self.u = np.zeros(slots, dtype=np.complex128)
        self.u_valid = np.zeros(slots, dtype=bool)
        if count:
            self.u[:count] = (segment.dac_i[DAC_DELAY:DAC_DELAY + count]
                              + 1j * segment.dac_q[DAC_DELAY:DAC_DELAY + count]) / FULL_SCALE
            self.u_valid[:count] = segment.dac_valid[DAC_DELAY:DAC_DELAY + count]
        self.filtered = {}

    def matched(self, centre, rate):
        """Per-slot power of the wanted signal and of the CFR error after the carrier's filter."""
        key = (centre, rate)
        if key not in self.filtered:
            from scipy.signal import fftconvolve

            mix = np.exp(-2j * np.pi * centre / measure.SAMPLE_RATE * np.arange(len(self.x)))
            taps = measure.rrc_taps(measure.ROLLOFF, measure.SAMPLE_RATE / rate)
            wanted = fftconvolve(self.x * mix, taps, mode="same")
            error = fftconvolve((self.u - self.x) * mix, taps, mode="same")
            self.filtered[key] = (np.abs(wanted) ** 2, np.abs(error) ** 2, len(taps))
        return self.filtered[key]


def signals(segment):
    if not hasattr(segment, "cfr_figures_signals"):
        segment.cfr_figures_signals = Signals(segment)
    return segment.cfr_figures_signals


# -----------------------------------------------------------------------------
# Window figures
# -----------------------------------------------------------------------------
class Figures:
    """Figures of one measurement window, named in DAC edges like every window."""

    def __init__(self, window, params, windows):
        self.window = window
        self.params = params
        self.windows = windows
        self.values = {}
        self.notes = {}
        self.first = window.window.first - DAC_DELAY
        self.last = window.window.last - DAC_DELAY + 1

    def layout(self):
        text = self.params.get("layout_" + self.window.window.name)
        layout = parse_layout(text) if text is not None else list(self.window.carriers)
        if not layout:
            raise Unavailable("no P carrier_c or layout records, so no channel layout")
        return layout

    def span(self, reach=0):
        data = signals(self.window.segment)
        if self.first - reach < 0 or self.last + reach > len(data.x):
            raise Unavailable("window %s runs outside the recorded slots"
                              % self.window.window.name)
        piece = slice(self.first, self.last)
        if not data.x_valid[piece].all() or not data.u_valid[piece].all():
            raise Unavailable("window %s holds invalid slots" % self.window.window.name)
        return data, piece

    def powers(self, carrier):
        layout = self.layout()
        if carrier >= len(layout):
            raise Unavailable("carrier %d is not in the layout" % carrier)
        centre, rate = layout[carrier]
        data = signals(self.window.segment)
        wanted, error, reach = data.matched(centre, rate)
        _, piece = self.span(reach)
        # The unit-energy filter gains the samples per symbol in band, which
        # is taken out so that carriers of every width count per slot
        per_slot = rate / measure.SAMPLE_RATE
        return float(wanted[piece].mean()) * per_slot, float(error[piece].mean()) * per_slot

    def carrier_evm(self, carrier):
        signal, noise = self.powers(carrier)
        if signal <= 0.0:
            raise Unavailable("carrier %d has no signal in window %s"
                              % (carrier, self.window.window.name))
        return np.sqrt(noise / signal)

    def metric(self, name):
        if name in self.values:
            return self.values[name]
        if name == "cfr_oob":
            value = self.out_of_band()
        elif name == "ccdf7_z":
            value = self.ccdf_excess()
        else:
            found = CARRIER_METRIC.match(name)
            if not found:
                raise Unavailable("unknown metric %s" % name)
            family, carrier = found.group(1), int(found.group(2))
            value = getattr(self, family)(carrier)
        self.values[name] = value
        return value

    # -------------------------------------------------------------------------
    # Metrics
    # -------------------------------------------------------------------------
    def cfr_evm(self, carrier):
        self.notes["cfr_evm_%d" % carrier] = "matched filter, DAC output against the input"
        return 100.0 * self.carrier_evm(carrier)

    def cfr_share(self, carrier):
        """Distance of the carrier's EVM from the EVM its budget share gives, in dB.

        Every live carrier's EVM is the same fraction of its budget at the
        fair share, so the share EVM is B_c * sqrt(sum E_j / sum S_j*B_j^2)
        over the carriers with a budget record.
        """
        budget = budgets(self.params)
        if carrier not in budget:
            raise Unavailable("carrier %d has no P budget record" % carrier)
        noise_sum = allowance = 0.0
        for other, limit in sorted(budget.items()):
            signal, noise = self.powers(other)
            noise_sum += noise
            allowance += signal * limit * limit
        signal, noise = self.powers(carrier)
        share = noise_sum / allowance * signal * budget[carrier] ** 2
        self.notes["cfr_share_%d" % carrier] = "|EVM against the share EVM|"
        return abs(10.0 * np.log10(noise / share))

    def cfr_evm_shift(self, carrier):
        key = "reference_" + self.window.window.name
        other = self.params.get(key)
        if other is None or other not in self.windows:
            raise Unavailable("window %s has no P %s record naming a window"
                              % (self.window.window.name, key))
        reference = self.windows[other].figures.carrier_evm(carrier)
        self.notes["cfr_evm_shift_%d" % carrier] = "|EVM against window %s|" % other
        return abs(20.0 * np.log10(self.carrier_evm(carrier) / reference))

    def share_reading(self, carrier):
        """First SHARE estimate of the carrier read after the window's M record."""
        address = CARRIER_BASE + CARRIER_STRIDE * carrier + SHARE_OFFSET
        line = self.window.window.line
        reads = [record for record in self.window.segment.apb
                 if not record.write and record.addr == address and record.line > line
                 and not record.err]
        if not reads:
            raise Unavailable("no SHARE read of carrier %d after window %s"
                              % (carrier, self.window.window.name))
        estimate = (reads[0].data >> 16) / SHARE_ONE
        if estimate == 0.0:
            raise Unavailable("SHARE of carrier %d reads no estimate after window %s"
                              % (carrier, self.window.window.name))
        return estimate

    def share_track(self, carrier):
        """SHARE estimates against the matched-filter EVM of the frames they measured.

        A frame window (named frame...) is placed by the test once the frame
        is known to be used, and its estimate is the next SHARE read. Any
        other window takes every frame window inside it and compares the
        power means, because a single frame of a few thousand slots scatters
        by about 0.5 dB rms on its own.
        """
        name = self.window.window.name
        if name.startswith("frame"):
            estimate = self.share_reading(carrier)
            measured = self.carrier_evm(carrier)
            self.notes["share_track_%d" % carrier] = (
                "SHARE %.3f %% against %.3f %%" % (100.0 * estimate, 100.0 * measured))
            return abs(20.0 * np.log10(estimate / measured))
        frames = [other for other in self.windows.values()
                  if other.window.name.startswith("frame")
                  and other.window.first >= self.window.window.first
                  and other.window.last <= self.window.window.last]
        if not frames:
            raise Unavailable("window %s holds no frame window" % name)
        estimates = [other.figures.share_reading(carrier) ** 2 for other in frames]
        measured = [other.figures.carrier_evm(carrier) ** 2 for other in frames]
        self.notes["share_track_%d" % carrier] = (
            "%d frames, SHARE %.3f %% against %.3f %% rms" % (
                len(frames), 100.0 * np.sqrt(np.mean(estimates)),
                100.0 * np.sqrt(np.mean(measured))))
        return abs(10.0 * np.log10(np.mean(estimates) / np.mean(measured)))

    def out_of_band(self):
        data, piece = self.span()
        if self.last - self.first < MIN_SPECTRUM:
            raise Unavailable("window %s is shorter than %d samples, too short for a spectrum"
                              % (self.window.window.name, MIN_SPECTRUM))
        if not np.any(data.u[piece] != data.x[piece]):
            raise Unavailable("window %s: CFR removed nothing, so the removed signal has no spectrum"
                              % self.window.window.name)
        layout = self.layout()
        self.notes["cfr_oob"] = "removed signal outside %d carriers" % len(layout)
        return measure.out_of_band_dbc(data.x[piece], data.u[piece], measure.SAMPLE_RATE, layout)

    def ccdf_excess(self):
        """Exceedances of the 7.0 dB level above the 1e-4 expectation, in standard deviations.

        With n samples the count above the level that the true 1e-4 point
        sits at is binomial, so a count more than two standard deviations
        above n * 1e-4 shows the point above 7.0 dB at 97.7 % confidence.
        """
        segment, window = self.window.segment, self.window.window
        edges = np.arange(window.first, min(window.last + 1, len(segment.dac_valid)))
        live = segment.dac_valid[edges]
        count = int(live.sum())
        if count * CCDF_LEVEL < 10:
            raise Unavailable("window %s has %d valid DAC samples, too few for the 1e-4 CCDF"
                              % (window.name, count))
        samples = (segment.dac_i[edges][live] + 1j * segment.dac_q[edges][live]) / FULL_SCALE
        power = np.abs(samples) ** 2
        above = int((power > power.mean() * 10.0 ** (PAPR_TARGET_DB / 10.0)).sum())
        expected = count * CCDF_LEVEL
        self.notes["ccdf7_z"] = "%d of %d samples above %.1f dB, %.1f expected at 1e-4" % (
            above, count, PAPR_TARGET_DB, expected)
        return (above - expected) / np.sqrt(expected * (1.0 - CCDF_LEVEL))


def metric_names(params, window):
    """Metrics worth showing for a window: every carrier of its layout, and the window's own."""
    names = list(WINDOW_UNITS)
    try:
        count = len(window.figures.layout())
        limits = sorted(budgets(params))
    except Unavailable:
        return names
    names.extend("cfr_evm_%d" % carrier for carrier in range(count))
    names.extend("cfr_share_%d" % carrier for carrier in limits)
    if "reference_" + window.window.name in params:
        names.extend("cfr_evm_shift_%d" % carrier for carrier in range(count))
    names.extend("share_track_%d" % carrier for carrier in limits)
    return names
