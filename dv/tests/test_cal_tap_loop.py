"""Bandwidth loop at the top level, against the requirement's targets and the calibration specification."""

import copy
import os
import time

import cocotb
import numpy as np

from harness.analog_drive import (
    CAL_GEAR_TAP,
    CAL_IRQ_TAP_RANGE,
    CAL_REVERSALS,
    CAL_TAP_CTRL,
    CAL_WINDOWS,
    CTRL_OFFSET_EN,
    STATE_HOLD,
    STATE_TRACK,
    AnalogDrive,
    CalBench,
    EnableCounter,
    cal_ctrl,
    front_ends,
    multi_tone_channels,
    resolve,
    tap_ctrl,
    tone_channels,
)
from harness.env import Env
from harness.pair_drive import PairDrive
from model import align_model as am
from model import bandwidth
from model import cal_model as cm
from model import cal_study as cs
from model import rsl_model as rm
from test_cal_spurs import LOOP_FRAME, NEIGHBOURS, WINDOW_LOG2, ChannelTrace, LoopReplay, dedupe, hold_and_settle, ordered_pairs
from test_cal_track import DRIFT, DUTY_LIMIT, TRACK_TARGET, enable_handles, wait_for_track
from test_pair_cal import lock as pair_lock
from test_tap import SYSREF_PERIOD, align_config, lock, ramp_runs, wait_locked_again

BUILDS = ("small", "large")
TIMEOUT = 3600

LONG = os.environ.get("RSL_LONG") == "1"
SMALL = os.environ.get("RSL_BUILD", "small") == "small"

LANES = 4 if SMALL else 8
FS = 575e6 * LANES
GROUP = 0
IMAGE_TARGET = -75.0
CAPTURE_SAMPLES = 1 << 16

# The target set is not alias-free for eight sub-ADCs, so the large build has its own
LARGE_TONES = (0.0891, 0.1945, 0.2914, 0.2983, 0.3955, 0.4702)
TARGET_TONES = bandwidth.MULTI_TONES if SMALL else LARGE_TONES
SINGLE_TONES = (0.02, 5 / 24, 0.48)
SPREAD_TONES = (0.2475, 0.26)

# A run of 256 windows takes about two minutes on the small build and five on the large one. CI
# leaves the large build's runs and the loop-off figures to RSL_LONG=1.
PATTERNS = {"alternate": "alternating", "random": "random"}
TARGET_PATTERNS = ("alternate", "random")

# A window turn takes about 1650 cycles at F = 1024
WINDOW_CYCLES = 2600

# Tracking gap with the loop on, (16 - 1) * (2^10 + 1536) cycles
TRACK_GAP = 15 * 2560
ACQUIRE_LIMIT = 420 * WINDOW_CYCLES
TRACK_WINDOWS = 64 if LONG else 8

# Windows before the ramp, enough for the loop to step (its first numerator comes in window 44)
RAMP_WINDOWS = 72

# CAL_REVERSALS with SHIFT 4, CONVERGE 255 and SKEW_AVERAGE 2. No set converges within 256 windows,
# so a run stays in ACQUIRE and no window waits the tracking gap.
NO_CONVERGENCE = 0x02FF04

# Frames of 1024 samples, so a set offered in a count cycle is active within this many cycles
FRAME_CYCLES = rm.DEFAULT_FRAME // LANES
TAKE_MARGIN = 64


def outside_bands(tone, lanes=LANES, margin=2.0):
    """Clear of the qualifier bands, +-1% of fs/(2L) around every multiple of fs/(2L), by margin band widths."""
    spacing = 1 / (2 * lanes)
    return abs(tone - round(tone / spacing) * spacing) > margin * 0.01 * spacing


def tone_images(samples, fractions, lanes=LANES, rate=FS, offsets=False):
    """Worst interleave image of every tone in dBc.

    Offset spurs at k fs/L and images that land on another tone are left out unless offsets is set,
    which keeps every spur of a single tone.
    """
    samples = np.asarray(samples, dtype=float)
    count = len(samples)
    tones = np.array(fractions) * rate
    guard = 12 * rate / count
    folded = np.array([(k * rate / lanes) % rate for k in range(lanes)])
    offset_spurs = np.minimum(folded, rate - folded)
    worst = np.full(len(tones), -200.0)
    for index, frequency in enumerate(tones):
        for spur, level in cs.spur_levels(samples, frequency, lanes, rate).items():
            if not offsets and (np.abs(offset_spurs - spur).min() < guard or np.abs(tones - spur).min() < guard):
                continue
            worst[index] = max(worst[index], level)
    return worst


def signed_taps(words):
    return [rm.tap_field(word) for word in words]


class LoopBench:
    """rsl_top with the group's channels on a set of tones through mismatched front ends."""

    def __init__(self, dut, tones, seed=1, pattern="alternating", pattern_seed=1, gain_range=0.02, skew_range=2e-12, drive=AnalogDrive):
        self.dut = dut
        self.tones = tuple(tones)
        self.seed = seed
        self.pattern = pattern
        self.pattern_seed = pattern_seed
        num_ch = len(dut.adc_rst_n)
        widths = None if pattern is None else front_ends(num_ch, LANES, pattern, pattern_seed)
        ranges = {"gain_range": gain_range, "skew_range": skew_range, "bandwidths": widths}
        if len(self.tones) == 1:
            self.channels = tone_channels(num_ch, LANES, self.tones[0] * FS, seed, **ranges)
        else:
            self.channels = multi_tone_channels(num_ch, LANES, self.tones, seed, **ranges)
        self.env = Env(dut, seed, analog=self.channels)
        self.drive = drive(self.env, self.channels)
        self.bench = CalBench(self.env, self.drive, GROUP)
        self.tap_reads = []  # (cycle, windows, taps of the group's channels)
        self.started = time.monotonic()

    async def start(self, frame=rm.DEFAULT_FRAME, reversals=None):
        await self.drive.start()
        await self.bench.wait_stream()
        if reversals is not None:
            await self.env.write(self.addr(CAL_REVERSALS), reversals)
        if frame != rm.DEFAULT_FRAME:
            await self.env.align_stop(frame, max(frame, rm.DEFAULT_MFRAME))
            await self.env.cycles(64)
            await self.bench.wait_stream()
        await self.env.write(rm.REG_CAL_IRQ_STATUS, 0xFF << (8 * GROUP))

    def stop(self):
        self.drive.stop()

    def addr(self, offset):
        return self.bench.addr(offset)

    async def taps(self):
        words = []
        for c in self.bench.channels:
            for k in range(LANES):
                words.append(await self.env.read(rm.coef_addr(rm.REG_TAP_ACTIVE, c, k)))
        return signed_taps(words)

    async def write_taps(self, taps):
        for index, c in enumerate(self.bench.channels):
            for k in range(LANES):
                await self.env.write(rm.coef_addr(rm.REG_TAP, c, k), rm.tap_word(int(taps[index * LANES + k])))

    async def record_taps(self, windows=None):
        cycle = self.env.cycle()
        self.tap_reads.append((cycle, windows, await self.taps()))

    async def tap_range(self):
        return (await self.env.read(rm.REG_CAL_IRQ_STATUS)) >> (8 * GROUP + CAL_IRQ_TAP_RANGE) & 1

    async def run(self, windows, on_window=None, frame=rm.DEFAULT_FRAME, **kwargs):
        async def record(count):
            await self.record_taps(count)
            if on_window is not None:
                await on_window(count)

        limit = windows * (WINDOW_CYCLES + 2 * frame // LANES)
        await self.bench.run_windows(windows, on_window=record, cycle_limit=limit, **kwargs)

    async def measure(self, frame=rm.DEFAULT_FRAME, offsets=False):
        """HOLD, then the worst image of every tone over the group's channels with fixed coefficients."""
        await hold_and_settle(self.bench, frame)
        before = await self.bench.snapshot()
        taps_before = await self.taps()
        samples = await self.bench.capture(CAPTURE_SAMPLES // LANES)
        after = await self.bench.snapshot()
        taps_after = await self.taps()
        for name, first, last in zip(("COEF_ACTIVE", "TRIM_ACTIVE"), before, after):
            changed = [key for key in first if first[key][1] != last[key][1]]
            assert not changed, f"{name} changed during the capture in HOLD: {changed}"
        assert taps_before == taps_after, f"TAP_ACTIVE changed during the capture in HOLD: {taps_before} then {taps_after}"
        images = np.max([tone_images(values, self.tones, offsets=offsets) for values in samples.values()], axis=0)
        return images, taps_after

    def label(self, loop):
        pattern = "no front end" if self.pattern is None else f"{self.pattern}" + (f" {self.pattern_seed}" if self.pattern == "random" else "")
        tones = ", ".join(f"{f:.4f}" for f in self.tones)
        return f"{'small' if SMALL else 'large'} build, tones {tones} fs, {pattern}, seed {self.seed}, loop {'on' if loop else 'off'}"


async def acquire(dut, tones, loop, windows, pattern="alternating", pattern_seed=1, seed=1, offsets=False, reversals=None):
    """One run from the requirement's starting errors, then the images. Returns (worst per tone, taps, label)."""
    bench = LoopBench(dut, tones, seed, pattern, pattern_seed)
    try:
        await bench.start(reversals=reversals)
        await bench.bench.commit(cal_ctrl(tap=loop))
        enabled = bench.env.cycle()
        await bench.run(windows)
        state = await bench.bench.status()
        images, taps = await bench.measure(offsets=offsets)
    finally:
        bench.stop()
    label = bench.label(loop)
    dut._log.info(
        f"RESULT cal_tap_loop {label}: worst image {images.max():.1f} dBc after {windows} windows "
        f"(per tone {', '.join(f'{v:.1f}' for v in images)}), TAP_ACTIVE {taps}, CAL_STATUS before HOLD {state}, "
        f"{bench.env.cycle() - enabled} cycles, {time.monotonic() - bench.started:.0f} s"
    )
    return images, taps, label


# Replays against the model


class TapTrace(ChannelTrace):
    """ChannelTrace whose frames may carry taps as well, found among candidates together with the offsets and gains.

    With with_taps set, every frame's set is (offsets, gains, taps), otherwise (offsets, gains) and
    the taps go to frame_taps.
    """

    def __init__(self, drive, channel, candidates, with_taps=False):
        self.candidates = [list(dict.fromkeys(int(t) for t in lane)) for lane in candidates]
        self.with_taps = with_taps
        self.differences = None
        self.frame_taps = []
        super().__init__(drive, channel)

    def solve(self, index):
        if self.differences is None:
            self.differences = bandwidth.second_difference(self.x)
        first, last = self.markers[index], self.markers[index + 1]
        offsets, gains, taps = [], [], []
        for k in range(LANES):
            position = np.arange(first, last)
            position = position[position % LANES == k]
            found = self.fit(self.x[position], self.y[position], self.differences[position], k)
            if found is None:
                self.frame_taps.append(None)
                return None
            offsets.append(found[0])
            gains.append(found[1])
            taps.append(found[2])

            # The tap found last is the likeliest for the next frame
            self.candidates[k].remove(found[2])
            self.candidates[k].insert(0, found[2])
        self.frame_taps.append(tuple(taps))
        return (tuple(offsets), tuple(gains)) + ((tuple(taps),) if self.with_taps else ())

    def fit(self, x, y, d, lane):
        inside = np.abs(y) < 32000
        if inside.sum() < 8:
            return None
        for tap in self.candidates[lane]:
            slope, intercept = np.polyfit(4 * x[inside] + tap * d[inside] / (1 << 16), y[inside], 1)
            g0 = int(round(slope * 4096))
            o0 = int(round(-intercept * 4096 / g0)) if g0 else 0
            for dg, do in NEIGHBOURS:
                g, o = g0 + dg, o0 + do
                if not (-512 <= o <= 511 and 0 <= g <= 65535):
                    continue
                h = int(bandwidth.folded_tap(g, tap))
                z = np.clip(((((4 * x - o) * g) << 2) + h * d + (1 << 13)) >> 14, cm.OUT_MIN, cm.OUT_MAX)
                if np.array_equal(z, y):
                    return o, g, tap
        return None


class TapLoopReplay(LoopReplay):
    def __init__(self, drive, bench, enable_cycle, hold_cycle, manual):
        self.manual = manual
        super().__init__(drive, bench, enable_cycle, hold_cycle)

    def trace(self, drive, channel):
        return TapTrace(drive, channel, [[t, 0] for t in self.manual[self.bench.channels.index(channel)]])

    def tap_errors(self):
        """Frames up to the hold carry zero taps until the first calibrated set and the manual taps from then on."""
        errors = []
        frame_cycles = self.frame_samples // LANES
        for trace in self.traces:
            last = int(np.searchsorted(trace.marker_cycles, self.hold_cycle - frame_cycles))
            seen = [t for t in trace.frame_taps[:last] if t is not None]
            manual = tuple(self.manual[self.bench.channels.index(trace.channel)])
            zero = (0,) * LANES
            switched = [i for i, t in enumerate(seen) if t == manual]
            if not switched:
                errors.append(f"channel {trace.channel}: no frame carries the manual taps {manual}")
                continue
            wrong = [t for t in seen[: switched[0]] if t != zero] + [t for t in seen[switched[0] :] if t != manual]
            if wrong:
                errors.append(f"channel {trace.channel}: frames carry taps {wrong[:3]}, expected zero and then {manual}")
        return errors


class LoopOnReplay(LoopReplay):
    """LoopReplay with the bandwidth loop on, its windows, lags and taps against cal_model.

    The taps of each frame are looked for among the values that TAP_ACTIVE read. Every trial
    sequencer is a deep copy, because the bandwidth rule keeps state of its own.
    """

    # A bandwidth window's processing may run up to 1,024 cycles longer
    LATENCY = 1200 + 1024

    def __init__(self, drive, bench, enable_cycle, hold_cycle, config, manual, reads):
        self.manual = manual
        self.reads = reads
        super().__init__(drive, bench, enable_cycle, hold_cycle)
        self.config = config

    def trace(self, drive, channel):
        index = self.bench.channels.index(channel)
        seen = [[taps[index * LANES + k] for _, _, taps in self.reads] for k in range(LANES)]
        return TapTrace(drive, channel, [[self.manual[index][k], 0] + seen[k] for k in range(LANES)], with_taps=True)

    @staticmethod
    def model_set(ref):
        return tuple(ref.offset), tuple(ref.gain), tuple(ref.tap)

    def run(self):
        starts, first = [], []
        for r, trace in enumerate(self.traces):
            enable_frame = int(np.searchsorted(trace.marker_cycles, self.enable_cycle - 2))
            found = trace.sets[enable_frame] if enable_frame < len(trace.sets) else None
            if found is None:
                raise AssertionError(f"channel {trace.channel}: the frame at ENABLE matches no offset, gain and tap")
            starts.append(found)
            first.append(self.settled(trace, enable_frame, self.enable_cycle))
        seq = cm.CalSequencer(self.config, LANES, sets=2, offsets=[s[0] for s in starts], gains=[s[1] for s in starts])
        seq.enable(taps=self.manual)
        self.windows = 0
        if not self.search(seq, first, [0, 0], 0):
            depth, reasons = self.best
            message = f"loop replay: no window sequence matches the RTL beyond window {depth}: " + "; ".join(reasons)
            if self.content[1]:
                message += f" (deepest mismatch of a set or trim: {self.content[1]})"
            raise AssertionError(message)
        if self.windows < self.bench.windows - 1:
            raise AssertionError(f"loop replay covered {self.windows} windows, CAL_WINDOWS read {self.bench.windows}")
        self.check_frames(first)
        self.check_snapshots()

    def search(self, seq, earliest, load_index, depth):
        # No memo of failed states here, because state_key() does not cover the rule's state
        return self.explore(seq, earliest, load_index, depth)

    def counted(self, depth, end):
        before = [cycle for cycle, value in self.bench.polls if value <= depth]
        after = [cycle for cycle, value in self.bench.polls if value > depth]
        if after and end > after[0] + 2:
            return f"window {depth} would end in cycle {end}, after CAL_WINDOWS read {depth + 1} in cycle {after[0]}"
        if after and before and end < before[-1] - self.LATENCY:
            return f"window {depth} would end in cycle {end}, more than {self.LATENCY} cycles before CAL_WINDOWS read {depth} in cycle {before[-1]}"
        return ""

    def explore(self, seq, earliest, load_index, depth):
        self.evaluations += 1
        if self.evaluations > self.BUDGET:
            raise AssertionError(f"loop replay: search budget exhausted at window {depth}; deepest failures {self.best}")
        kind = seq.next_kind()
        lag = seq.next_lag() if kind == cm.BANDWIDTH else 0
        reach = max(LANES, lag)

        candidates, truncated = [], False
        for trace, start in zip(self.traces, earliest):
            options = []
            for index in range(start, min(start + self.SPAN, len(trace.markers))):
                end_cycle = trace.marker_cycles[index] + (self.window_samples + reach + LANES - 1) // LANES
                if end_cycle >= self.hold_cycle or trace.markers[index] + self.window_samples + reach > trace.markers[-1]:
                    truncated = True
                    break
                options.append(index)
            if not options:
                self.windows = max(self.windows, depth)
                return True
            candidates.append(options)

        for pair in ordered_pairs(candidates):
            ends = [trace.marker_cycles[index] + (self.window_samples + reach + LANES - 1) // LANES for trace, index in zip(self.traces, pair)]
            reason = self.counted(depth, max(ends))
            if reason:
                self.fail(depth, reason, timing=True)
                continue
            stats = []
            for r, (trace, index) in enumerate(zip(self.traces, pair)):
                sets = self.window_sets(trace, index)
                expected = self.model_set(seq.sets[r])
                if sets is None or any(s != expected for s in sets):
                    reason = f"window {depth} ({kind}{f' lag {lag}' if lag else ''}) channel {trace.channel} at marker {index}: frames carry {sets and sets[0]}, model {expected}"
                    break
                stats.append(cm.window_stats(trace.y, trace.ovr, int(trace.markers[index]), WINDOW_LOG2, LANES, kind, lag))
            if reason:
                self.fail(depth, reason)
                continue

            trial = copy.deepcopy(seq)
            before_trims = [list(ref.trim) for ref in seq.sets]
            trial.step(stats)
            outcome = self.follow(trial, pair, before_trims, load_index, depth)
            if not outcome:
                continue
            following, loads = outcome
            late = pair[0] > earliest[0] or pair[1] > earliest[1]
            self.late_starts += late
            self.path.append((depth, kind, pair, [self.model_set(ref) for ref in trial.sets]))
            if self.search(trial, following, loads, depth + 1):
                return True
            self.path.pop()
            self.late_starts -= late

        if truncated and depth >= self.bench.windows - 1:
            self.windows = max(self.windows, depth)
            return True
        return False

    def tap_read_errors(self):
        """TAP_ACTIVE reads against the taps of the frame that was active when each read started."""
        errors = []
        for cycle, _, taps in self.reads:
            for r, trace in enumerate(self.traces):
                index = int(np.searchsorted(trace.marker_cycles, cycle + 5, side="right")) - 1
                if index < 0 or index >= len(trace.frame_taps) or np.min(np.abs(trace.marker_cycles - (cycle + 5))) <= 4:
                    continue
                frame = trace.frame_taps[index]
                read = tuple(taps[r * LANES : (r + 1) * LANES])
                if frame is not None and frame != read:
                    errors.append(f"TAP_ACTIVE of channel {trace.channel} read {read} in cycle {cycle}, frame carries {frame}")
        return errors


@cocotb.test(timeout_time=10, timeout_unit="ms", skip=not SMALL)
async def test_loop_off_matches_the_model(dut):
    """TAP_EN clear: every calibrated set carries the manual taps, and the loops match cal_model bit for bit."""
    tones = TARGET_TONES
    bench = LoopBench(dut, tones, seed=3)
    manual = [[(-31 if k % 2 == 0 else 31) + 3 * c for k in range(LANES)] for c in range(2)]
    errors = []
    try:
        await bench.start(frame=LOOP_FRAME)
        await bench.write_taps([t for taps in manual for t in taps])
        bench.drive.start_capture()
        enabled = await bench.bench.commit(cal_ctrl())
        await bench.run(128, frame=LOOP_FRAME, snapshots=True)
        state = await bench.bench.status()
        hold_cycle = await hold_and_settle(bench.bench, LOOP_FRAME)
        bench.drive.stop_capture()
        final = await bench.taps()
    finally:
        bench.stop()

    # TAP_ACTIVE reads zero until the first calibrated set and the manual taps from then on
    expected = [t for taps in manual for t in taps]
    reads = [taps for _, _, taps in bench.tap_reads]
    first = next((i for i, taps in enumerate(reads) if taps == expected), None)
    if first is None:
        errors.append(f"TAP_ACTIVE never read the manual taps {expected}, last read {final}")
    else:
        wrong = [r for r in reads[:first] if any(r)] + [r for r in reads[first:] if r != expected]
        if wrong:
            errors.append(f"TAP_ACTIVE read {wrong[:3]}, expected zero and then {expected}")
    if final != expected:
        errors.append(f"TAP_ACTIVE {final} in HOLD, expected the manual taps {expected}")
    if state["gear_tap"]:
        errors.append(f"CAL_STATUS.GEAR_TAP {state['gear_tap']} with TAP_EN clear, expected 0")

    replay = TapLoopReplay(bench.drive, bench.bench, enabled, hold_cycle, manual)
    replay.run()
    errors += replay.tap_errors()
    dut._log.info(f"RESULT cal_tap_loop loop off against cal_model, {bench.label(False)}: {replay.summary()}")
    assert not errors, "\n".join(errors)


@cocotb.test(timeout_time=10, timeout_unit="ms", skip=not SMALL)
async def test_loop_on_matches_the_model(dut):
    """The loop on with the offsets alone: every window, lag, set, trim and TAP_ACTIVE read against cal_model bit for bit."""
    bench = fast_bench(dut, 3)
    config = cm.CalConfig(log2n=WINDOW_LOG2, gain_en=False, skew_en=False, rev_converge=255, tap_en=True)

    # The capture is found by its unity-corrected head, so the run starts from zero taps
    manual = [[0] * LANES for _ in range(2)]
    try:
        await bench.start(frame=LOOP_FRAME, reversals=NO_CONVERGENCE)
        bench.drive.start_capture()
        enabled = await bench.bench.commit(FAST_LOOP)
        await bench.run(128, frame=LOOP_FRAME, snapshots=True)
        hold_cycle = await hold_and_settle(bench.bench, LOOP_FRAME)
        bench.drive.stop_capture()
    finally:
        bench.stop()

    replay = LoopOnReplay(bench.drive, bench.bench, enabled, hold_cycle, config, manual, bench.tap_reads)
    replay.run()
    errors = replay.tap_read_errors()
    changes = [len(dedupe([t for t in trace.frame_taps if t is not None])) - 1 for trace in replay.traces]
    if not any(changes):
        errors.append("test setup: the taps never moved in 128 windows")
    dut._log.info(f"RESULT cal_tap_loop loop on against cal_model, {bench.label(True)}: {replay.summary()}, tap changes per channel {changes}")
    assert not errors, "\n".join(errors[:12])


# Targets


def check_tone_set():
    assert all(outside_bands(f) for f in TARGET_TONES) and bandwidth.alias_free(TARGET_TONES, LANES), "tone set not clear of the bands or not alias-free"


@cocotb.test(timeout_time=20, timeout_unit="ms", skip=not (SMALL or LONG))
@cocotb.parametrize(pattern=TARGET_PATTERNS)
async def test_multi_tone_target(dut, pattern):
    """Every image of every tone at -75 dBc or lower after 256 windows of ACQUIRE with the loop on."""
    check_tone_set()
    images, taps, label = await acquire(dut, TARGET_TONES, True, 256, PATTERNS[pattern], reversals=NO_CONVERGENCE)
    assert images.max() <= IMAGE_TARGET, f"{label}: worst image {images.max():.1f} dBc, target {IMAGE_TARGET} dBc, taps {taps}"


@cocotb.test(timeout_time=20, timeout_unit="ms", skip=not LONG)
@cocotb.parametrize(pattern=TARGET_PATTERNS)
async def test_multi_tone_loop_off(dut, pattern):
    """The same runs with the loop off, for the figures beside the target. Only a run that does not complete fails."""
    check_tone_set()
    await acquire(dut, TARGET_TONES, False, 256, PATTERNS[pattern], reversals=NO_CONVERGENCE)


@cocotb.test(timeout_time=20, timeout_unit="ms", skip=not SMALL)
@cocotb.parametrize(tone=SINGLE_TONES)
async def test_single_tone_with_the_loop(dut, tone):
    """One tone through the mismatched front ends with the loop on: every spur at -75 dBc or lower within 128 windows."""
    assert outside_bands(tone)
    images, taps, label = await acquire(dut, (tone,), True, 128, offsets=True)
    assert images.max() <= IMAGE_TARGET, f"{label}: worst spur {images.max():.1f} dBc after 128 windows, target {IMAGE_TARGET} dBc, taps {taps}"


@cocotb.test(timeout_time=60 if LONG else 30, timeout_unit="ms", skip=not SMALL)
@cocotb.parametrize(tone=SPREAD_TONES)
async def test_one_tone_holds_the_taps_in_track(dut, tone):
    """One tone near fs/4 with the loop on from ENABLE: TRACK is reached and the spread gate keeps TAP_ACTIVE within two steps of gear 3."""
    assert outside_bands(tone, margin=1.5)
    bench = LoopBench(dut, (tone,), seed=5)
    errors = []
    try:
        await bench.start()
        step = (await bench.env.read(bench.addr(CAL_GEAR_TAP))) >> 24 & 0xFF
        await bench.bench.commit(cal_ctrl(tap=True))
        await bench.run(1)
        start = bench.tap_reads[-1][2]
        await wait_for_track(bench.bench, ACQUIRE_LIMIT)
        acquired = await bench.env.read(bench.addr(CAL_WINDOWS))
        bench.bench.windows = acquired
        await bench.bench.run_windows(
            acquired + TRACK_WINDOWS,
            poll=1024,
            stall_limit=3 * TRACK_GAP,
            on_window=bench.record_taps,
            cycle_limit=(TRACK_WINDOWS + 2) * (TRACK_GAP + WINDOW_CYCLES),
        )
        state = await bench.bench.status()
    finally:
        bench.stop()

    moved = max((abs(a - b) for _, _, taps in bench.tap_reads for a, b in zip(taps, start)), default=0)
    if moved > 2 * step:
        errors.append(f"TAP_ACTIVE moved {moved} codes from {start}, limit {2 * step}: {[t for _, _, t in bench.tap_reads][-3:]}")
    if state["state"] != STATE_TRACK:
        errors.append(f"left TRACK with the loop on: CAL_STATUS {state}")
    dut._log.info(
        f"RESULT cal_tap_loop one tone {tone:.4f} fs: TRACK after {acquired} windows, TAP_ACTIVE moved {moved} codes "
        f"up to {TRACK_WINDOWS} windows of TRACK, CAL_STATUS {state}"
    )
    assert not errors, "\n".join(errors)


# Clamp, pair mode and cut-offs

# Only the offsets and the taps run in these tests. A disabled gain or skew loop counts as at its last
# gear, so the loop is due from the first adjacent window, and the front ends carry no gain or skew error.
FAST_LOOP = cal_ctrl(quantities=CTRL_OFFSET_EN, tap=True)


def fast_bench(dut, seed):
    return LoopBench(dut, TARGET_TONES, seed, gain_range=0.0, skew_range=0.0)


@cocotb.test(timeout_time=20, timeout_unit="ms", skip=not SMALL)
async def test_tap_clamp(dut):
    """CLAMP = 4: TAP_ACTIVE never leaves -4..4, a tap reaches the clamp and CAL_IRQ_TAP_RANGE rises. CLAMP lowered to 2 then pulls every tap in."""
    clamp, lowered = 4, 2
    bench = fast_bench(dut, 7)
    errors = []
    try:
        await bench.start(reversals=NO_CONVERGENCE)
        await bench.env.write(bench.addr(CAL_TAP_CTRL), tap_ctrl(clamp=clamp))
        await bench.bench.commit(FAST_LOOP)
        await bench.run(120)
        raised = await bench.tap_range()
        first_phase = len(bench.tap_reads)

        # A lowered clamp takes effect at the next window start and pulls the taps in at the next step
        await bench.env.write(rm.REG_CAL_IRQ_STATUS, 1 << (8 * GROUP + CAL_IRQ_TAP_RANGE))
        await bench.env.write(bench.addr(CAL_TAP_CTRL), tap_ctrl(clamp=lowered))
        await bench.bench.commit(FAST_LOOP)
        await bench.run(bench.bench.windows + 40)
        raised_again = await bench.tap_range()
    finally:
        bench.stop()

    reads = [taps for _, _, taps in bench.tap_reads[:first_phase]]
    outside = [(w, taps) for _, w, taps in bench.tap_reads[:first_phase] if max(map(abs, taps)) > clamp]
    if outside:
        errors.append(f"TAP_ACTIVE outside +-{clamp}: {outside[:3]} (windows, taps)")
    if not any(abs(t) == clamp for taps in reads for t in taps):
        errors.append(f"no tap reached the clamp in 120 windows, last TAP_ACTIVE {reads[-1] if reads else None}")
    if not raised:
        errors.append("CAL_IRQ_TAP_RANGE not raised")
    last = bench.tap_reads[-1][2]
    if max(map(abs, last)) > lowered:
        errors.append(f"TAP_ACTIVE {last} 40 windows after CLAMP was lowered to {lowered}")
    if reads and max(map(abs, reads[-1])) > lowered and not raised_again:
        errors.append(f"CAL_IRQ_TAP_RANGE not raised when CLAMP {lowered} pulled in the taps {reads[-1]}")
    dut._log.info(f"RESULT cal_tap_loop clamp {clamp}: TAP_ACTIVE {reads[-1] if reads else None}, TAP_RANGE {raised}; clamp {lowered}: TAP_ACTIVE {last}, TAP_RANGE {raised_again}")
    assert not errors, "\n".join(errors)


PAIR_TONES = bandwidth.MULTI_TONES  # fractions of the merged rate


@cocotb.test(timeout_time=30, timeout_unit="ms", skip=SMALL)
async def test_pair_mode_ignores_the_loop(dut):
    """Pair mode with TAP_EN set and the loop otherwise due: TAP_ACTIVE keeps the manual taps."""
    assert all(outside_bands(f, 2 * LANES) for f in PAIR_TONES)
    num_ch = len(dut.adc_rst_n)
    channels = multi_tone_channels(num_ch, LANES, [2 * f for f in PAIR_TONES], 9, gain_range=0.0, skew_range=0.0, bandwidths=front_ends(num_ch, LANES, "alternating"))
    env = Env(dut, 9, analog=channels)
    drive = PairDrive(env, channels)
    bench = CalBench(env, drive, GROUP)
    manual = [(-40 if k % 2 else 40) + c for c in bench.channels for k in range(LANES)]
    reads = []

    async def record(windows):
        taps = []
        for c in bench.channels:
            for k in range(LANES):
                taps.append(rm.tap_field(await env.read(rm.coef_addr(rm.REG_TAP_ACTIVE, c, k))))
        reads.append((windows, taps))

    try:
        await drive.start()
        await bench.wait_stream()
        drive.start_sysref(env.cycle() + 40)
        config = am.AlignConfig(lanes=LANES, pair_mode=1 << GROUP)
        await pair_lock(env, drive, config)
        await env.write(bench.addr(CAL_REVERSALS), NO_CONVERGENCE)
        for index, c in enumerate(bench.channels):
            for k in range(LANES):
                await env.write(rm.coef_addr(rm.REG_TAP, c, k), rm.tap_word(manual[index * LANES + k]))
        await bench.commit(cal_ctrl(enable=False))
        await env.cycles(2 * config.frame // LANES + 100)
        await env.write(rm.REG_CAL_IRQ_STATUS, 0xFF << (8 * GROUP))
        await bench.commit(FAST_LOOP)
        await bench.run_windows(64, on_window=record, cycle_limit=64 * (WINDOW_CYCLES + 2 * config.frame // LANES))
        raised = (await env.read(rm.REG_CAL_IRQ_STATUS)) >> (8 * GROUP + CAL_IRQ_TAP_RANGE) & 1
        state = await bench.status()
    finally:
        drive.stop()

    wrong = [(w, taps) for w, taps in reads if taps != manual]
    errors = []
    if not reads:
        errors.append("no window counted")
    if wrong:
        errors.append(f"TAP_ACTIVE left the manual taps {manual} in pair mode: {wrong[:3]} (windows, taps)")
    if raised:
        errors.append("CAL_IRQ_TAP_RANGE raised in pair mode")
    if state["gear_tap"]:
        errors.append(f"CAL_STATUS.GEAR_TAP {state['gear_tap']} in pair mode, expected 0")
    dut._log.info(f"RESULT cal_tap_loop pair mode: {len(reads)} windows read, TAP_ACTIVE {reads[-1] if reads else None}")
    assert not errors, "\n".join(errors)


async def moving_taps(bench, limit=120):
    """Run the fast loop until TAP_ACTIVE leaves its starting value, and a window more."""
    await bench.bench.commit(FAST_LOOP)
    start = None
    for windows in range(1, limit + 1):
        await bench.run(windows)
        taps = bench.tap_reads[-1][2]
        start = taps if start is None else start
        if taps != start:
            await bench.run(windows + 1)
            return windows
    raise AssertionError(f"TAP_ACTIVE stayed at {start} for {limit} windows with the loop due")


async def watch(bench, cycles, poll=48):
    """CAL_WINDOWS and TAP_ACTIVE, each read with the cycle it started in, for a number of cycles."""
    env = bench.env
    end = env.cycle() + cycles
    records = []
    while env.cycle() < end:
        cycle = env.cycle()
        windows = await env.read(bench.addr(CAL_WINDOWS))
        records.append((cycle, windows, await bench.taps()))
        await env.cycles(poll)
    return records


@cocotb.test(timeout_time=20, timeout_unit="ms", skip=not SMALL)
async def test_hold_stops_the_taps(dut):
    """HOLD in mid-run with the loop stepping: at most the window already in is counted, and no tap changes after its set is taken."""
    bench = fast_bench(dut, 11)
    try:
        await bench.start(reversals=NO_CONVERGENCE)
        moved_at = await moving_taps(bench)
        boundary = await bench.bench.commit(cal_ctrl(quantities=CTRL_OFFSET_EN, tap=True, hold=True))
        seen = boundary + 1
        records = await watch(bench, 12000)
        state = await bench.bench.status()
    finally:
        bench.stop()

    errors = []
    counts = sorted({w for _, w, _ in records})
    if len(counts) > 2 or counts[-1] - counts[0] > 1:
        errors.append(f"CAL_WINDOWS read {counts} after HOLD was seen in cycle {seen}, at most one more window may be counted")
    last_count = next(c for c, w, _ in records if w == counts[-1]) if len(counts) > 1 else seen
    cut = last_count + FRAME_CYCLES + TAKE_MARGIN
    late = [(c, taps) for (c, _, taps), (_, _, before) in zip(records[1:], records) if c > cut and taps != before]
    if late:
        errors.append(f"TAP_ACTIVE changed in cycle {late[0][0]} to {late[0][1]}, HOLD seen in cycle {seen}, last window counted by cycle {last_count}")
    if state["state"] != STATE_HOLD:
        errors.append(f"CAL_STATUS {state} after HOLD")
    dut._log.info(f"RESULT cal_tap_loop HOLD: taps moving from window {moved_at}, CAL_WINDOWS {counts} after HOLD, TAP_ACTIVE {records[-1][2]}")
    assert not errors, "\n".join(errors)


@cocotb.test(timeout_time=20, timeout_unit="ms", skip=not SMALL)
async def test_enable_fall_stops_the_taps(dut):
    """ENABLE cleared in mid-run with the loop stepping: no window counted after the cut-off, and TAP_ACTIVE takes the manual taps for good."""
    bench = fast_bench(dut, 12)
    manual = [5 + 3 * i for i in range(2 * LANES)]
    try:
        await bench.start(reversals=NO_CONVERGENCE)
        moved_at = await moving_taps(bench)
        await bench.write_taps(manual)
        boundary = await bench.bench.commit(cal_ctrl(enable=False, quantities=CTRL_OFFSET_EN, tap=True))
        seen = boundary + 1
        records = await watch(bench, 12000)
        state = await bench.bench.status()
    finally:
        bench.stop()

    errors = []
    counts = sorted({w for _, w, _ in records})
    if len(counts) > 1:
        errors.append(f"CAL_WINDOWS read {counts} from cycle {records[0][0]}, ENABLE seen clear in cycle {seen}")
    cut = seen + 2 * FRAME_CYCLES + TAKE_MARGIN
    wrong = [(c, taps) for c, _, taps in records if c > cut and taps != manual]
    if wrong:
        errors.append(f"TAP_ACTIVE {wrong[0][1]} in cycle {wrong[0][0]}, expected the manual taps {manual} from cycle {cut}")
    if state["state"] != 0:
        errors.append(f"CAL_STATUS {state} after ENABLE fell")
    dut._log.info(f"RESULT cal_tap_loop ENABLE fall: taps moving from window {moved_at}, CAL_WINDOWS {counts}, TAP_ACTIVE {records[-1][2]}")
    assert not errors, "\n".join(errors)


# Ramp and power


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_ramp_with_the_loop(dut):
    """Ramp with the loop stepping and odd taps through a lock, a relock and an ADC reset, every beat checked."""
    bench = LoopBench(dut, TARGET_TONES, 13, gain_range=0.0, skew_range=0.0, drive=lambda env, channels: PairDrive(env, channels, period=SYSREF_PERIOD))
    env, drive = bench.env, bench.drive
    lanes, num_ch = env.num_lanes, env.num_ch

    # Odd taps at unity gain give odd h, and gear 0 steps of 8 keep them odd, so any wrong
    # neighbour shows in the ramp
    manual = [(31 + 2 * k) * (-1) ** (k + c) for c in range(2) for k in range(lanes)]
    try:
        await bench.start(reversals=NO_CONVERGENCE)
        await bench.write_taps(manual)
        await bench.bench.commit(cal_ctrl(enable=False))
        await env.cycles(2 * FRAME_CYCLES)
        await bench.bench.commit(FAST_LOOP)
        await bench.run(RAMP_WINDOWS)
        before = await bench.taps()
        await env.write(rm.REG_DP_CTRL, (1 << num_ch) - 1)
        boundary = await env.commit()
        await env.until(boundary + 2 * FRAME_CYCLES)

        drive.start_capture()
        drive.start_sysref(env.cycle() + 40)
        config = align_config(lanes)
        await lock(env, drive, config)
        await env.cycles(600)
        relock = await env.command(rm.CMD_RELOCK)
        relocked = await wait_locked_again(env, 40 * config.period // lanes)
        await env.cycles(600)

        everything = (1 << num_ch) - 1
        dut.adc_rst_n.value = everything & ~1
        await env.cycles(40)
        dut.adc_rst_n.value = everything
        await env.cycles(600)
        drive.stop_capture()
        status = await env.read(rm.REG_CH_IRQ_STATUS)
        windows = await env.read(bench.addr(CAL_WINDOWS))
        after = await bench.taps()
    finally:
        bench.stop()

    errors = []
    if not relocked:
        errors.append(f"no lock after the RELOCK in cycle {relock.cycle}")
    if not status >> rm.CH_IRQ_LOST & 1:
        errors.append(f"test setup: no CH_IRQ_LOST on channel 0 after its ADC reset, CH_IRQ_STATUS 0x{status:08X}")
    if not any(before):
        errors.append(f"test setup: TAP_ACTIVE {before} before the ramp, expected nonzero taps")
    for c in range(num_ch):
        cycles, samples, users = drive.beats(c)
        found, runs = ramp_runs(cycles, samples & 0xFFFF, users, lanes, config.period)
        errors += [f"channel {c} {text}" for text in found]
        wanted = 3 + (c == 0)
        if len(runs) < wanted:
            errors.append(f"channel {c}: {len(runs)} runs, expected at least {wanted} (free, lock, relock{', ADC reset' if c == 0 else ''})")
    dut._log.info(f"RESULT cal_tap_loop ramp: TAP_ACTIVE {manual} committed, {before} after {RAMP_WINDOWS} windows, {after} after {windows} windows")
    assert not errors, "\n".join(errors[:20])


TRACK_SOURCES = {"tone": (0.3131,), "target": TARGET_TONES}

# Two turns of the four-window rotation in CI
DRIFT_WINDOWS = 40 if LONG else 8

# The rule engine's busy span on its bus to the sequencer, or the same net at the engine's port
RULE_BUSY = ("g_group[0].rule_bus.busy", "g_group[0].u_cal_bandwidth.busy")


def loop_enable_handles(dut):
    names, handles = enable_handles(dut)
    for name in RULE_BUSY:
        try:
            handles.append(resolve(dut, name))
        except (AttributeError, IndexError, KeyError):
            continue
        return names + [name], handles
    raise AssertionError(f"rule engine busy not found below rsl_top as any of {RULE_BUSY}")


def start_drift(drive):
    """Sub-ADC 1 of every channel drifts from the skews that the loops have trimmed out by now."""
    now = drive.next_word * LANES / FS
    for c in range(len(drive.channels)):
        drive.skew_drift[c][1] = DRIFT
        drive.base_skews[c][1] -= DRIFT * now
    drive.recompute()
    return now


@cocotb.test(timeout_time=60 if LONG else 30, timeout_unit="ms", skip=not SMALL)
@cocotb.parametrize(source=tuple(TRACK_SOURCES))
async def test_track_power_with_the_loop(dut, source):
    """Loop on from ENABLE: TRACK is reached, the six enables are high at most one cycle in 16 there, and spurs stay at -72 dBc or lower under the slow skew drift."""
    tones = TRACK_SOURCES[source]
    assert all(outside_bands(f) for f in tones)
    bench = LoopBench(dut, tones, seed=5)
    drive = bench.drive
    names, handles = loop_enable_handles(dut)
    try:
        await bench.start()
        await bench.bench.commit(cal_ctrl(tap=True))
        enabled = bench.env.cycle()
        state = await wait_for_track(bench.bench, 640 * WINDOW_CYCLES)
        track_cycle = bench.env.cycle()
        acquired = await bench.env.read(bench.addr(CAL_WINDOWS))
        drift_start = start_drift(drive)

        counter = EnableCounter(bench.env, handles)
        counter.start()
        bench.bench.windows = acquired
        await bench.bench.run_windows(acquired + DRIFT_WINDOWS, poll=1024, stall_limit=3 * TRACK_GAP, on_window=bench.record_taps)
        samples = await bench.bench.capture(CAPTURE_SAMPLES // LANES)
        end_cycle = bench.env.cycle()
        final = await bench.bench.status()
    finally:
        bench.stop()

    # Duty over whole tracking intervals, from the first statistics enable rise to the last
    rises = counter.rises(0, track_cycle, end_cycle)
    first, last = (rises[0], rises[-1]) if len(rises) >= 3 else (track_cycle, end_cycle)
    duty = counter.high_cycles(first, last) / (last - first)
    each = [counter.high_cycles(first, last, [i]) / (last - first) for i in range(len(handles))]
    busy_spans = [span for span in counter.intervals[-1] if first <= span[0] < last]

    # One tone keeps every spur, as test_cal_track does. The target input leaves out the offset spurs
    # at k fs/L, as test_multi_tone_target does, because they are read against one tone of seven.
    single = len(tones) == 1
    images = np.max([tone_images(values, tones, offsets=single) for values in samples.values()], axis=0)
    worst = images.max()
    drift_codes = DRIFT * (drive.next_word * LANES / FS - drift_start) / 25e-15

    errors = []
    if duty > DUTY_LIMIT:
        errors.append(f"enables high {100 * duty:.2f}% of cycles in TRACK, limit {100 * DUTY_LIMIT:.2f}%")
    if not busy_spans:
        errors.append(f"{names[-1]} never high over {DRIFT_WINDOWS} windows of TRACK with the loop on")
    if worst > TRACK_TARGET:
        errors.append(f"worst spur {worst:.1f} dBc in TRACK under drift, target {TRACK_TARGET} dBc")
    if final["state"] != STATE_TRACK:
        errors.append(f"left TRACK under drift: CAL_STATUS {final}")
    errors += drive.trim_errors()[:4]
    dut._log.info(
        f"RESULT cal_tap_loop track power, {bench.label(True)}, {'long' if LONG else 'ci'} run: TRACK after {acquired} windows "
        f"({track_cycle - enabled} cycles), CAL_STATUS {state}; worst spur {worst:.1f} dBc after {DRIFT_WINDOWS} windows of TRACK "
        f"(per tone {', '.join(f'{v:.1f}' for v in images)}), drift {drift_codes:.1f} codes; "
        f"duty {100 * duty:.2f}% over {max(len(rises) - 1, 0)} intervals ("
        + ", ".join(f"{name} {100 * value:.2f}%" for name, value in zip(names, each))
        + f"), rule engine busy {len(busy_spans)} times, longest {max((b - a for a, b in busy_spans), default=0)} cycles; "
        f"TAP_ACTIVE {bench.tap_reads[-1][2] if bench.tap_reads else None}, CAL_STATUS {final}, {time.monotonic() - bench.started:.0f} s"
    )
    assert not errors, "\n".join(errors)
