"""Closed-loop runs of the calibration model against the analog TI-ADC model."""

from dataclasses import dataclass, field

import numpy as np

try:
    from . import analog, cal_model
except ImportError:
    import analog
    import cal_model

TONE_AMPLITUDE = 1825.0  # -1 dBFS
SMALL_RATE = 2.3e9
SMALL_LANES = 4
LARGE_RATE = 4.6e9
LARGE_LANES = 8

# Timing of one window turn, in core cycles
STATS_LATENCY = 8
UPDATE_LATENCY = 256
TRIM_HANDSHAKE = 40
TRIM_SETTLE = 256
LOCAL_LEAD = 40  # samples by which the local frame boundary leads the data marker


def blackman_harris(count):
    a0, a1, a2, a3 = cal_model.BLACKMAN_HARRIS
    x = np.arange(count) / count
    return a0 - a1 * np.cos(2 * np.pi * x) + a2 * np.cos(4 * np.pi * x) - a3 * np.cos(6 * np.pi * x)


def spur_frequencies(frequency, lanes, rate):
    """Interleave spur frequencies k fs/L and k fs/L +- fin, folded to 0..fs/2, without DC."""
    found = set()
    for k in range(1, lanes):
        for base in (k * rate / lanes, k * rate / lanes + frequency, k * rate / lanes - frequency):
            folded = base % rate
            found.add(min(folded, rate - folded))
    return sorted(found)


def spur_levels(samples, frequency, lanes, rate, guard=6):
    """Level in dBc of every interleave spur, from a Blackman-Harris windowed FFT of the output."""
    samples = np.asarray(samples, dtype=float)
    count = len(samples)
    spectrum = np.abs(np.fft.rfft((samples - samples.mean()) * blackman_harris(count))) ** 2

    def band_power(f):
        centre = int(round(f / rate * count))
        return spectrum[max(centre - guard, 1) : centre + guard + 1].sum()

    carrier = band_power(frequency)
    levels = {}
    for f in spur_frequencies(frequency, lanes, rate):
        if abs(f - frequency) < 2 * guard * rate / count:
            continue
        levels[f] = 10 * np.log10(band_power(f) / carrier + 1e-30)
    return levels


@dataclass
class Scenario:
    frequency: float
    frame: int = 8192
    seed: int = 1
    windows: int = 128
    amplitude: float = TONE_AMPLITUDE
    phase: float = 0.3
    noise: float = 0.5
    taper: bool = True
    clip_windows: tuple = ()  # (first, last) window numbers with the input at clip_amplitude
    clip_amplitude: float = 2600.0
    drift: float = 0.0  # skew drift of sub-ADC 1 in seconds per second
    idle_channels: tuple = ()  # channels with no tone, only noise and their offsets
    stopped_channels: tuple = ()  # channels that do not run from window stop_window on
    stop_window: int = 0
    stopped_enabled: bool = True  # stopped channels stay enabled (ADC reset) or are disabled
    track_windows: int = 0
    config: cal_model.CalConfig = field(default_factory=cal_model.CalConfig)
    offset_range: float = 32.0
    gain_range: float = 0.02
    skew_range: float = 2e-12
    extra_tones: tuple = ()  # (amplitude, frequency, phase) of further input tones
    lanes: int = SMALL_LANES  # sub-ADCs per channel
    rate: float = SMALL_RATE  # channel sample rate
    pair: bool = False  # one reference set over both channels in merged order
    skews: tuple = ()  # per channel, seconds, in place of random skews


class LoopRun:
    """Runs one group of two channels window by window.

    In pair mode the two channels sample in turn, so the group is modelled as one channel of 2L
    sub-ADCs at twice the rate, in the merged order A0 B0 A1 B1.
    """

    def __init__(self, scenario):
        self.scenario = scenario
        channels = 1 if scenario.pair else 2
        self.lanes = scenario.lanes * (2 if scenario.pair else 1)
        self.rate = scenario.rate * (2 if scenario.pair else 1)
        rng = np.random.default_rng(scenario.seed)
        self.adcs = []
        for channel in range(channels):
            offsets = rng.uniform(-scenario.offset_range, scenario.offset_range, self.lanes)
            gains = 1 + rng.uniform(-scenario.gain_range, scenario.gain_range, self.lanes)
            skews = rng.uniform(-scenario.skew_range, scenario.skew_range, self.lanes)
            if scenario.skews:
                skews = np.asarray(scenario.skews[channel], dtype=float)
            self.adcs.append(
                analog.TiAdc(
                    self.lanes,
                    self.rate,
                    [analog.Tone(scenario.amplitude, scenario.frequency, scenario.phase + channel)]
                    + [analog.Tone(a, f, p + channel) for a, f, p in scenario.extra_tones],
                    offsets=offsets,
                    gains=gains,
                    skews=skews,
                    noise=scenario.noise,
                    seed=scenario.seed * 10 + channel,
                )
            )
        self.base_skews = [adc.skews.copy() for adc in self.adcs]
        self.seq = cal_model.CalSequencer(scenario.config, self.lanes, sets=channels, pair=scenario.pair)
        self.seq.enable()
        for channel in scenario.idle_channels:
            self.adcs[channel].tones[0].amplitude = 0.0
        self.cycle = 0
        self.busy = 0
        self.track_start = None
        self.history = []

    def _samples(self, channel, start, count, amplitude):
        adc = self.adcs[channel]
        ref = self.seq.sets[channel]
        adc.trims = np.array(ref.trim, dtype=float) - self.scenario.config.trim_center
        adc.tones[0].amplitude = 0.0 if channel in self.scenario.idle_channels else amplitude
        adc.skews = self.base_skews[channel] + self._drift_at(start)
        first_word = start // self.lanes
        words = -(-(start + count) // self.lanes) - first_word
        adc.next_word = first_word
        codes, over = adc.words(words)
        skip = start - first_word * self.lanes
        codes = codes.reshape(-1)[skip : skip + count]
        over = over.reshape(-1)[skip : skip + count]
        y = cal_model.correct(codes, np.tile(ref.offset, words)[skip : skip + count], np.tile(ref.gain, words)[skip : skip + count])
        return y, over

    def _drift_at(self, sample):
        drift = np.zeros(self.lanes)
        drift[1] = self.scenario.drift * sample / self.rate
        return drift

    def _next_marker(self, sample):
        frame = self.scenario.frame * (2 if self.scenario.pair else 1)
        return -(-sample // frame) * frame

    def run_window(self):
        scenario = self.scenario
        config = scenario.config
        count = 1 << config.log2n
        kind = self.seq.next_kind()
        lag = self.seq.next_lag() if kind == cal_model.BANDWIDTH else 0
        start = self._next_marker(self.cycle * self.lanes)
        number = self.seq.windows
        clipping = scenario.clip_windows and scenario.clip_windows[0] <= number <= scenario.clip_windows[1]
        amplitude = scenario.clip_amplitude if clipping else scenario.amplitude

        for channel in range(len(self.adcs)):
            stopped = channel in scenario.stopped_channels and number >= scenario.stop_window
            self.seq.set_running(channel, not stopped, enabled=scenario.stopped_enabled or not stopped)

        stats = []
        for channel in range(len(self.adcs)):
            if not self.seq.running[channel]:
                stats.append(None)
                continue
            y, over = self._samples(channel, start, count * self.lanes + max(self.lanes, lag), amplitude)
            if not scenario.taper and kind != cal_model.QUAL:
                stats.append(untapered_stats(y, over, config.log2n, self.lanes, kind))
            else:
                stats.append(cal_model.window_stats(y, over, 0, config.log2n, self.lanes, kind, lag))
        result = self.seq.step(stats)

        # Window turn timing
        end = (start + count * self.lanes + max(self.lanes, lag) + self.lanes - 1) // self.lanes + STATS_LATENCY
        ready = end + (UPDATE_LATENCY if any(result.coefs_changed) else 0)
        self.busy += count + 1 + STATS_LATENCY + (UPDATE_LATENCY if kind != cal_model.QUAL else 0)
        if any(result.trims_changed):
            boundary = self._next_marker(ready * self.lanes + LOCAL_LEAD) - LOCAL_LEAD
            ready = max(ready, -(-boundary // self.lanes) + TRIM_HANDSHAKE + TRIM_SETTLE)
        ready += self.seq.tracking_gap()
        if self.seq.state == cal_model.TRACK and self.track_start is None:
            self.track_start = (ready, self.busy)
        self.cycle = ready
        self.history.append((number, kind, start, result))
        return result

    def measure(self, count=1 << 16, channels=(0, 1)):
        """Spur levels of the given channels with the present coefficients and trims."""
        start = self._next_marker(self.cycle * self.lanes)
        levels = []
        for channel in channels:
            if channel >= len(self.adcs):
                continue
            y, _ = self._samples(channel, start, count, self.scenario.amplitude)
            levels.append(spur_levels(y, self.scenario.frequency, self.lanes, self.rate))
        return levels

    def worst(self, count=1 << 16, channels=(0, 1)):
        return max(max(level.values()) for level in self.measure(count, channels))

    def duty(self):
        """Fraction of cycles with an enable high since TRACK began."""
        if self.track_start is None:
            return None
        cycles = self.cycle - self.track_start[0]
        return (self.busy - self.track_start[1]) / cycles if cycles > 0 else None


def untapered_stats(y, over, log2n, lanes, kind):
    """Rectangular-window statistics, kept only to compare against the taper."""
    count = 1 << log2n
    span = count * lanes
    y = np.asarray(y, dtype=np.int64)
    block = y[:span].reshape(count, lanes)
    other = block if kind == cal_model.SQUARES else y[1 : span + 1].reshape(count, lanes)
    return cal_model.WindowStats(
        kind=kind,
        log2n=log2n,
        ovr=[int(v) for v in np.asarray(over[:span]).reshape(count, lanes).sum(axis=0)],
        total=[int(v) for v in block.sum(axis=0)],
        product=[int(v) for v in (block * other).sum(axis=0)],
        square=[int(v) for v in (block * block).sum(axis=0)] if kind == cal_model.ADJACENT else [],
    )


def acquire(scenario):
    """Run scenario.windows windows from reset and return the run."""
    run = LoopRun(scenario)
    for _ in range(scenario.windows):
        run.run_window()
    return run


def track(scenario, checkpoints=4):
    """Acquire, then run scenario.track_windows more windows, measuring spurs at checkpoints."""
    run = acquire(scenario)
    worst = []
    per = max(scenario.track_windows // checkpoints, 1)
    for index in range(scenario.track_windows):
        run.run_window()
        if (index + 1) % per == 0:
            worst.append(run.worst())
    return run, worst


def steady(run, windows=16):
    """Worst spur after each of the next windows, as (worst, state of every window)."""
    worst, states = [], []
    for _ in range(windows):
        run.run_window()
        worst.append(run.worst())
        states.append(run.seq.state)
    return max(worst), states


