# =============================================================================
# targets.py : measurement windows and targets of a trace
# =============================================================================

import numpy as np

import cfr_figures
import measure
from chain import DAC_DELAY

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
FULL_SCALE = 32768.0
MAX_PLANT_LAG = 2048
CCDF_LEVEL = 1e-4
# Shortest window for a channel power: four Welch segments, seven with overlap.
MIN_SPECTRUM = 4 * measure.SEGMENT
UNITS = {"acpr": "dBc", "acpr_alt": "dBc", "acpr_carrier": "dBc", "papr": "dB", "evm": "%"}


class Unavailable(Exception):
    pass


class WindowResult:
    def __init__(self):
        self.lines = []
        self.faults = []
        self.uncovered = []


def carrier_layout(params):
    """(centre in Hz, symbol rate in sym/s) of every P carrier_c record, by carrier number."""
    layout = []
    for key, text in params.items():
        if not key.startswith("carrier_"):
            continue
        try:
            number = int(key[len("carrier_"):])
            centre, rate = (float(field) for field in text.split())
        except ValueError:
            raise Unavailable("record P %s %s is not 'P carrier_c MHz Msym/s'"
                              % (key, text)) from None
        layout.append((number, centre * 1e6, rate * 1e6))
    return [(centre, rate) for _, centre, rate in sorted(layout)]


class Window:
    def __init__(self, window, segment, evaluation, carriers):
        self.window = window
        self.segment = segment
        self.evaluation = evaluation
        self.carriers = carriers
        self.values = {}
        self.notes = {}

    def plant(self):
        segment, window = self.segment, self.window
        keep = (segment.plant_edge >= window.first) & (segment.plant_edge <= window.last)
        wanted = window.last - window.first + 1
        if keep.sum() != wanted:
            raise Unavailable("window %s has %d of its %d Y records"
                              % (window.name, int(keep.sum()), wanted))
        return segment.plant[keep]

    def metric(self, name):
        if name not in self.values and cfr_figures.handles(name):
            try:
                self.values[name] = self.figures.metric(name)
            except cfr_figures.Unavailable as error:
                raise Unavailable(str(error)) from None
            self.notes[name] = self.figures.notes.get(name, "")
        if name not in self.values:
            if name not in UNITS:
                raise Unavailable("unknown metric %s" % name)
            getattr(self, "measure_" + name)()
        return self.values[name]

    def spectrum_input(self):
        if not self.carriers:
            raise Unavailable("no P carrier_c records, so no channel layout")
        plant = self.plant()
        if len(plant) < MIN_SPECTRUM:
            raise Unavailable("window %s is shorter than %d samples, too short for a spectrum"
                              % (self.window.name, MIN_SPECTRUM))
        return plant

    def measure_acpr(self):
        plant = self.spectrum_input()
        centre, width = measure.block_channel(self.carriers)
        note = "block of %.2f MHz at %.2f MHz" % (width / 1e6, centre / 1e6)
        for name, distance in (("acpr", 1), ("acpr_alt", 2)):
            value = measure.block_acpr(plant, measure.SAMPLE_RATE, self.carriers, distance)
            self.values[name] = value
            self.notes[name] = note if value is not None else "beyond half the sample rate"

    def measure_acpr_alt(self):
        self.measure_acpr()

    def measure_acpr_carrier(self):
        plant = self.spectrum_input()
        results = measure.carrier_channels(plant, measure.SAMPLE_RATE, self.carriers)
        worst = measure.worst_channel(results, 1)
        self.values["acpr_carrier"] = None if worst is None else worst.dbc
        self.notes["acpr_carrier"] = ("every such channel overlaps a carrier" if worst is None
                                      else worst.describe())

    def measure_papr(self):
        segment, window = self.segment, self.window
        last = min(window.last + 1, len(segment.dac_valid))
        edges = np.arange(window.first, last)
        live = segment.dac_valid[edges]
        if not measure.enough_for_ccdf(int(live.sum()), CCDF_LEVEL):
            raise Unavailable("window %s has %d valid DAC samples, too few for the 1e-4 CCDF"
                              % (window.name, int(live.sum())))
        samples = (segment.dac_i[edges][live] + 1j * segment.dac_q[edges][live]) / FULL_SCALE
        self.values["papr"] = measure.papr_db(samples, CCDF_LEVEL)
        self.notes["papr"] = "DAC output at 1e-4"

    def measure_evm(self):
        output = self.plant()
        pass2 = self.evaluation.pass2
        first = self.window.first - DAC_DELAY - MAX_PLANT_LAG
        last = self.window.last - DAC_DELAY + 1
        u = (pass2.out_i + 1j * pass2.out_q) / FULL_SCALE
        slots = np.arange(first, last)
        inside = (slots >= 0) & (slots < len(u))
        reference = np.zeros(len(slots), dtype=np.complex128)
        reference[inside] = u[slots[inside]]
        found = measure.aligned_evm(reference, output, MAX_PLANT_LAG)
        self.values["evm"] = found.evm_percent
        self.notes["evm"] = "against the actuator input, plant delay %.2f samples" % found.lag


def show(value, name):
    units = UNITS.get(name) or cfr_figures.unit(name)
    return "n/a" if value is None else "%.2f %s" % (value, units)


def check_windows(segment, params, evaluation):
    result = WindowResult()
    if not segment.windows and not segment.targets:
        return result
    try:
        carriers = carrier_layout(params)
    except Unavailable as error:
        result.uncovered.append((0, str(error)))
        carriers = []
    windows = {}
    for window in segment.windows:
        windows[window.name] = Window(window, segment, evaluation, carriers)
    for window in windows.values():
        window.figures = cfr_figures.Figures(window, params, windows)
    for name, window in windows.items():
        shown = []
        for metric in list(UNITS) + cfr_figures.metric_names(params, window):
            try:
                value = window.metric(metric)
            except Unavailable:
                continue
            shown.append("%s %s (%s)" % (metric, show(value, metric), window.notes[metric]))
        result.lines.append("MEASURE segment %d window %s edges %d..%d: %s"
                            % (segment.index, name, window.window.first, window.window.last,
                               "; ".join(shown) if shown else "nothing measurable"))
    for target in segment.targets:
        check_target(segment, target, windows, result)
    return result


def check_target(segment, target, windows, result):
    text = "T %s %s %s %s" % (target.window, target.metric, target.op, target.limit)
    try:
        if target.window not in windows:
            raise Unavailable("no M record names window %s" % target.window)
        value = windows[target.window].metric(target.metric)
        try:
            limit = float(target.limit)
        except ValueError:
            if target.limit not in windows:
                raise Unavailable("limit %s is neither a number nor a window"
                                  % target.limit) from None
            limit = windows[target.limit].metric(target.metric)
        if value is None or limit is None:
            raise Unavailable("%s is not measurable in this layout" % target.metric)
    except Unavailable as error:
        result.uncovered.append((0, "target %s on trace line %d: %s" % (text, target.line, error)))
        return
    met = value < limit if target.op == "<" else value <= limit
    result.lines.append("TARGET segment %d %s: %s against %s, %s"
                        % (segment.index, text, show(value, target.metric),
                           show(limit, target.metric), "met" if met else "MISSED"))
    if not met:
        result.faults.append((0, "target %s missed" % text))
