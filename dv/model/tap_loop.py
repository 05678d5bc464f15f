"""Bandwidth loop of the calibration model in closed loop, and expected taps for the top-level tests.

Expected taps come in two ways. From window statistics, which is exact: build a CalSequencer with
the group's active registers (CalConfig with tap_en set), the coefficients and trims that the
corrections hold as ENABLE rises and the committed manual TAP values, and for every counted
window call window_taps() with the corrected samples each set saw. From the analog stimulus,
which follows the same rules on the model's own window timing and so matches the design only in
its figures: stimulus_run() runs copies of the testbench's analog channels.

    seq = cal_model.CalSequencer(cal_model.CalConfig(tap_en=True), lanes, taps=manual_taps)
    seq.enable()
    kind, lag = seq.next_kind(), seq.next_lag()       # what the next window must hold
    taps = window_taps(seq, [samples_0, samples_1])  # taps of each set after that window

    run = stimulus_run(drive.channels, cal_model.CalConfig(tap_en=True), windows=256)
    run.trace[-1].taps                               # taps of each set after the last window
"""

import copy
import dataclasses
from dataclasses import dataclass

import numpy as np

try:
    from . import bandwidth, bandwidth_estimate, bandwidth_study, cal_model
except ImportError:
    import bandwidth
    import bandwidth_estimate
    import bandwidth_study
    import cal_model


@dataclass
class TraceEntry:
    number: int
    kind: str
    lag: int
    state: int
    gear_tap: list
    taps: list
    events: set
    gap: int


class TapLoopRun(bandwidth_study.BandwidthRun):
    """The calibration study on front ends with their own bandwidths and the loop in the sequencer.

    study.loop.enabled sets CAL_CTRL.TAP_EN, and its gears and clamp go to CAL_GEAR_TAP and
    CAL_TAP_CTRL unless a config is given. Every window counts towards study.windows, bandwidth
    windows included. The taps in the correction are always those of the sequencer's sets.
    """

    def __init__(self, study, config=None):
        super().__init__(study)
        if config is None:
            loop = study.loop
            config = cal_model.CalConfig(tap_en=loop.enabled, gear_tap=loop.gears, tap_clamp=loop.clamp)
        self.configure(config)
        self.trace = []

    def configure(self, config):
        """New active registers, read from the next window on."""
        self.scenario.config = config
        self.seq.config = config

    def _samples(self, channel, start, count, amplitude):
        self.taps[channel] = np.asarray(self.seq.sets[channel].tap, dtype=np.int64)
        return super()._samples(channel, start, count, amplitude)

    def run_window(self):
        lag = self.seq.next_lag() if self.seq.next_kind() == cal_model.BANDWIDTH else 0
        result = super().run_window()
        self.trace.append(
            TraceEntry(
                self.seq.windows - 1,
                result.kind,
                lag,
                self.seq.state,
                [ref.gear[cal_model.TAP] for ref in self.seq.sets],
                [list(ref.tap) for ref in self.seq.sets],
                set(result.events),
                self.seq.tracking_gap(),
            )
        )
        return result

    def run(self, windows=None):
        for _ in range(self.study.windows if windows is None else windows):
            self.run_window()
            self.total_windows += 1
        return self

    def images(self, count=1 << 16):
        for channel, ref in enumerate(self.seq.sets):
            self.taps[channel] = np.asarray(ref.tap, dtype=np.int64)
        return super().images(count)


def window_taps(seq, samples, ovr=None, starts=None):
    """Step seq by one window from the corrected samples of each set and return every set's taps.

    samples holds one array per set in sample order, or None for a set that did not take part.
    Each array starts at the window's first sample (or at starts[r]) and runs at least lanes
    samples past the window, or lag samples for a bandwidth window. ovr defaults to no overrange.
    """
    kind = seq.next_kind()
    lag = seq.next_lag() if kind == cal_model.BANDWIDTH else 0
    stats = []
    for index, values in enumerate(samples):
        if values is None:
            stats.append(None)
            continue
        flags = np.zeros(len(values), dtype=np.int64) if ovr is None or ovr[index] is None else ovr[index]
        start = 0 if starts is None else starts[index]
        stats.append(cal_model.window_stats(values, flags, start, seq.config.log2n, seq.lanes, kind, lag))
    seq.step(stats)
    return [list(ref.tap) for ref in seq.sets]


def stimulus_run(channels, config, windows, frame=8192, tones=None, seed=1):
    """TapLoopRun of one group on copies of the given analog.TiAdc channels (two, with bandwidths).

    tones lists the input as fractions of the channel rate for images(), taken from the channels'
    own tones when not given. The copies start at word 0, and the channels passed in are left alone.
    """
    lanes, rate = channels[0].lanes, channels[0].sample_rate
    fractions = tuple(tone.frequency / rate for tone in channels[0].tones) if tones is None else tuple(tones)
    study = bandwidth_study.BandwidthScenario(tones=fractions, lanes=lanes, rate=rate, windows=windows, seed=seed)
    run = TapLoopRun(study, dataclasses.replace(config))
    run.scenario.frame = frame
    run.scenario.amplitude = channels[0].tones[0].amplitude
    run.adcs = [copy.deepcopy(adc) for adc in channels]
    for adc in run.adcs:
        adc.next_word = 0
    run.base_skews = [adc.skews.copy() for adc in run.adcs]
    return run.run()


def ideal_taps(run):
    """kappa u_k of every sub-ADC of each channel in codes, mean taken out."""
    nominal = bandwidth.TARGET_CORNER[0] * run.rate
    codes = [bandwidth_estimate.TAP_PER_BANDWIDTH * (1 << bandwidth.TAP_FRAC) * (adc.bandwidths / nominal - 1) for adc in run.adcs]
    return [np.round(c - c.mean()) for c in codes]
