"""Closed-loop prototype of the lag-2 bandwidth loop on top of the calibration study."""

import math
from dataclasses import dataclass, field

import numpy as np

try:
    from . import bandwidth, cal_model, cal_study
except ImportError:
    import bandwidth
    import cal_model
    import cal_study


@dataclass
class TapLoop:
    enabled: bool = True
    gears: tuple = (8, 4, 2, 1)
    shift: int = 4  # settle events per sub-ADC before a gear shift
    spread_threshold: float = 1 / 16
    clamp: int = 512
    direction: int = 1  # s_k rises while TILT_k is above the set mean


@dataclass
class BandwidthScenario:
    tones: tuple = bandwidth.MULTI_TONES
    pattern: str = "alternating"
    corner: tuple = bandwidth.TARGET_CORNER
    windows: int = 256  # every window, lag-2 windows included
    seed: int = 1
    loop: TapLoop = field(default_factory=TapLoop)
    lanes: int = cal_study.SMALL_LANES
    rate: float = cal_study.SMALL_RATE
    pair: bool = False  # tones are then fractions of the merged rate


class BandwidthRun(cal_study.LoopRun):
    """The calibration study with the tap in the correction and a lag-2 window after each adjacent one.

    The prototype takes rho1 for the spread gate from the lag-2 window's own samples, where the
    RTL would take it from the adjacent window.
    """

    def __init__(self, study):
        amplitude = bandwidth.PEAK / len(study.tones)
        rate = study.rate * (2 if study.pair else 1)
        scenario = cal_study.Scenario(
            frequency=study.tones[0] * rate,
            amplitude=amplitude,
            extra_tones=tuple((amplitude, f * rate, 0.7 * index) for index, f in enumerate(study.tones[1:], 1)),
            seed=study.seed,
            windows=study.windows,
            lanes=study.lanes,
            rate=study.rate,
            pair=study.pair,
        )
        super().__init__(scenario)
        self.study = study
        patterns = [bandwidth.bandwidth_pattern(study.pattern, study.lanes, study.rate, study.corner, study.seed * 10 + channel) for channel in range(2)]
        if study.pair:
            # Each channel keeps its own front ends, taken in the merged order A0 B0 A1 B1
            patterns = [np.stack(patterns, axis=1).reshape(-1)]
        for adc, bandwidths in zip(self.adcs, patterns):
            adc.bandwidths = bandwidths
        self.taps = [np.zeros(self.lanes, dtype=np.int64) for _ in self.adcs]
        self.gear = [0] * len(self.adcs)
        self.last_sign = [np.zeros(self.lanes, dtype=np.int64) for _ in self.adcs]
        self.settles = [np.zeros(self.lanes, dtype=np.int64) for _ in self.adcs]
        self.spreads = []
        self.total_windows = 0

    def _samples(self, channel, start, count, amplitude):
        adc = self.adcs[channel]
        ref = self.seq.sets[channel]
        adc.trims = np.array(ref.trim, dtype=float) - self.scenario.config.trim_center
        adc.tones[0].amplitude = amplitude
        adc.skews = self.base_skews[channel] + self._drift_at(start)

        # One sample either side, so every returned sample has both neighbours
        first = start - 1
        first_word = first // self.lanes
        words = -(-(first + count + 2) // self.lanes) - first_word
        adc.next_word = first_word
        codes, over = adc.words(words)
        skip = first - first_word * self.lanes
        codes = codes.reshape(-1)[skip : skip + count + 2]
        over = over.reshape(-1)[skip : skip + count + 2]
        lane = (first + np.arange(count + 2)) % self.lanes
        y = bandwidth.correct_tap(codes, np.asarray(ref.offset)[lane], np.asarray(ref.gain)[lane], self.taps[channel][lane])
        return y[1:-1], over[1:-1]

    def lag2_window(self):
        log2n = self.scenario.config.log2n
        count = 1 << log2n
        start = self._next_marker(self.cycle * self.lanes)
        for channel, ref in enumerate(self.seq.sets):
            if not self.seq.running[channel]:
                continue
            y, over = self._samples(channel, start, count * self.lanes + self.lanes, self.scenario.amplitude)
            stats, _, _ = self.gated_stats(ref, y, over)
            if stats is not None:
                self.update_taps(channel, stats)
        self.cycle += count + cal_study.STATS_LATENCY + cal_study.UPDATE_LATENCY
        self.total_windows += 1

    def gated_stats(self, ref, y, over):
        """The lag-2 window's statistics with rho1 and rho2, or None when the verdict or the spread gate stops the update."""
        log2n = self.scenario.config.log2n
        stats = bandwidth.lag2_stats(y, over, 0, log2n, self.lanes)
        adjacent = cal_model.window_stats(y, over, 0, log2n, self.lanes, cal_model.ADJACENT)
        rho1 = sum(adjacent.product) / sum(adjacent.square)
        rho2 = sum(stats.product) / sum(stats.square)
        spread = rho2 - 2 * rho1**2 + 1
        self.spreads.append(spread)
        if ref.verdict != 0 or ref.window_reasons or sum(stats.ovr) > self.scenario.config.qual_ovr:
            return None, rho1, rho2
        if spread <= self.study.loop.spread_threshold:
            return None, rho1, rho2
        return stats, rho1, rho2

    def update_taps(self, channel, stats):
        n = self.lanes
        shift = max(sum(stats.square).bit_length() - 16, 0)
        p = sum(stats.square) >> shift
        c = sum(stats.product) >> shift
        spacing = [2 * p * stats.product[j] - c * (stats.square[j] + stats.square[(j + 2) % n]) for j in range(n)]
        tilt = [spacing[(k - 2) % n] + spacing[k] for k in range(n)]
        self.step_taps(channel, tilt)

    def step_taps(self, channel, values):
        """One sign-sign step of every s_k, up while its value is above the set mean."""
        loop = self.study.loop
        n = self.lanes
        step = loop.gears[self.gear[channel]]
        # fsum rounds once, so the signs do not depend on how this Python sums floats
        total = math.fsum(values)
        signs = np.array([cal_model.sign(n * value - total) for value in values]) * loop.direction
        taps = self.taps[channel] + step * signs
        common = int(taps.sum())
        if abs(common) >= n * step:
            taps -= step * cal_model.sign(common)
        self.taps[channel] = np.clip(taps, -loop.clamp, loop.clamp)

        # Gear shift on settle events, as for the other quantities
        last = self.last_sign[channel]
        settled = (signs == 0) | ((last != 0) & (signs != last))
        self.settles[channel] += settled
        self.last_sign[channel] = np.where(signs != 0, signs, last)
        if self.gear[channel] < len(loop.gears) - 1 and self.settles[channel].min() >= loop.shift:
            self.gear[channel] += 1
            self.settles[channel][:] = 0

    def run(self):
        while self.total_windows < self.study.windows:
            result = self.run_window()
            self.total_windows += 1
            if result.kind == cal_model.ADJACENT and self.study.loop.enabled and self.total_windows < self.study.windows:
                self.lag2_window()
        return self

    def images(self, count=1 << 16):
        """Worst interleave image of every tone in dBc, over both channels."""
        start = self._next_marker(self.cycle * self.lanes)
        worst = np.full(len(self.study.tones), -200.0)
        tones = np.array(self.study.tones) * self.rate
        guard = 12 * self.rate / count
        folded = [(k * self.rate / self.lanes) % self.rate for k in range(self.lanes)]
        offsets = np.array([min(f, self.rate - f) for f in folded])
        for channel in range(len(self.adcs)):
            y, _ = self._samples(channel, start, count, self.scenario.amplitude)
            for index, frequency in enumerate(tones):
                levels = cal_study.spur_levels(y, frequency, self.lanes, self.rate)
                for spur, level in levels.items():
                    # Offset spurs and images that land on another tone are not counted
                    if np.abs(offsets - spur).min() < guard or np.abs(tones - spur).min() < guard:
                        continue
                    worst[index] = max(worst[index], level)
        return worst
