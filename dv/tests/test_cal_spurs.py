"""Calibration spur target and bit-exact loop check at the top level, small build."""

import copy
import os
import time

import cocotb
import numpy as np

from harness.analog_drive import TRIM_CENTER, AnalogDrive, CalBench, STATE_HOLD, cal_ctrl, tone_channels
from harness.env import Env
from model import cal_model as cm
from model import cal_study as cs
from model import rsl_model as rm

BUILDS = ("small",)
TIMEOUT = 1500

LONG = os.environ.get("RSL_LONG") == "1"

FS = 575e6 * 4
LANES = 4
WINDOW_LOG2 = 10
WINDOWS = 128
SPUR_TARGET = -75.0
CAPTURE_SAMPLES = 1 << 16

# Qualifier bands are +-0.00125 fs around k fs/8 on this build
BAND = 0.00125
CI_TONES = (0.02, 5 / 24, 0.48)
LONG_TONES = (0.02, 1 / 24, 5 / 24, 1228.5 / 4096, 0.3131, 0.4413, 0.46, 0.48, 0.125 + BAND + 0.0026, 0.375 - BAND - 0.0026)
LONG_SEEDS = (1, 2)

# A window turn takes about 1650 cycles at F = 1024
WINDOW_CYCLES = 2600

# Gap after a window while every reference set is frozen, (16 - 1) * (2^10 + 512) cycles
TRACK_GAP = 15 * 1536

# Frames of 8192 samples leave each window turn one marker to start at, so the replay has no choices to make
LOOP_FRAME = 8192

# CAL_WINDOWS counts a window within this many cycles of its last beat passing the tap
COUNT_LATENCY = 1200


def outside_bands(tone):
    nearest = round(tone * 8) / 8
    return abs(tone - nearest) > 2 * BAND


async def bench_for(dut, frequency, seed, frame):
    channels = tone_channels(2, LANES, frequency * FS, seed)
    env = Env(dut, seed, analog=channels)
    drive = AnalogDrive(env, channels)
    await drive.start()
    bench = CalBench(env, drive)
    await bench.wait_stream()
    if frame != rm.DEFAULT_FRAME:
        await env.align_stop(frame, max(frame, rm.DEFAULT_MFRAME))
        await env.cycles(64)
        await bench.wait_stream()
    return env, drive, bench


async def hold_and_settle(bench, frame):
    """Set HOLD so that the measurement sees fixed coefficients, and wait for an offered set or trim load."""
    await bench.commit(cal_ctrl(hold=True))
    hold_cycle = bench.env.cycle()
    await bench.env.cycles(2 * frame // LANES + 600)
    state = await bench.status()
    assert state["state"] == STATE_HOLD, f"CAL_STATUS.STATE {state['state']} after HOLD, expected {STATE_HOLD}"
    return hold_cycle


async def measure(bench, frequency):
    """Worst interleave spur over the group's channels, with COEF_ACTIVE and TRIM_ACTIVE fixed around it."""
    before = await bench.snapshot()
    samples = await bench.capture(CAPTURE_SAMPLES // LANES)
    after = await bench.snapshot()
    for name, first, last in zip(("COEF_ACTIVE", "TRIM_ACTIVE"), before, after):
        changed = [key for key in first if first[key][1] != last[key][1]]
        assert not changed, f"{name} changed during the capture in HOLD: {changed}"
    levels = {}
    for c, values in samples.items():
        levels[c] = cs.spur_levels(values, frequency * FS, LANES, FS)
    worst = max(max(level.values()) for level in levels.values())
    return worst, levels, before


def describe(levels):
    parts = []
    for c, level in levels.items():
        f, value = max(level.items(), key=lambda item: item[1])
        parts.append(f"ch{c} {value:.1f} dBc at {f / FS:.4f} fs")
    return ", ".join(parts)


async def acquire_case(dut, frequency, seed, clip=None, loop_check=False, frame=rm.DEFAULT_FRAME):
    """One ACQUIRE run of WINDOWS windows, then the spur measurement. Returns the worst spur."""
    assert outside_bands(frequency), f"tone {frequency} fs lies within two band widths of an exclusion"
    started = time.monotonic()
    env, drive, bench = await bench_for(dut, frequency, seed, frame)
    try:
        return await acquire_run(dut, env, drive, bench, frequency, seed, started, clip, loop_check, frame)
    finally:
        drive.stop()


async def acquire_run(dut, env, drive, bench, frequency, seed, started, clip, loop_check, frame):
    if loop_check:
        drive.start_capture()
    enabled = await bench.commit(cal_ctrl())

    async def clipping(windows):
        # Overdrive both channels by 3 dB while the given windows run
        if clip is None:
            return
        level = clip[2] if clip[0] <= windows < clip[1] else cs.TONE_AMPLITUDE
        if drive.channels[0].tones[0].amplitude != level:
            for adc in drive.channels:
                adc.tones[0].amplitude = level
            drive.recompute()
            dut._log.info(f"tone amplitude {level:.0f} LSB from window {windows}")

    limit = WINDOWS * (WINDOW_CYCLES + 2 * frame // LANES)
    if clip is not None:
        # Frozen windows in ACQUIRE wait the tracking interval
        limit += (clip[1] - clip[0]) * TRACK_GAP
    await bench.run_windows(WINDOWS, on_window=clipping, snapshots=loop_check, cycle_limit=limit)
    windows = bench.windows
    hold_cycle = await hold_and_settle(bench, frame)
    unstable = drive.trim_errors()
    assert not unstable, "trim_code changed while trim_load was high: " + "; ".join(unstable[:4])
    if loop_check:
        drive.stop_capture()
        replay = LoopReplay(drive, bench, enabled, hold_cycle)
    worst, levels, _ = await measure(bench, frequency)
    label = f"{'long' if LONG else 'ci'} run, tone {frequency:.5f} fs, seed {seed}, F {frame}" + (", clipping" if clip else "")
    dut._log.info(
        f"RESULT cal_spurs {label}: worst spur {worst:.1f} dBc after {windows} windows "
        f"({env.cycle() - enabled} cycles from ENABLE, {time.monotonic() - started:.0f} s) [{describe(levels)}]"
    )
    if loop_check:
        replay.run()
        dut._log.info(f"RESULT cal_loop {label}: {replay.summary()}")
    return worst, label


# Bit-exact replay of the loops from the captured stream


# Offset and gain around the least-squares estimate, nearest first
NEIGHBOURS = sorted(((dg, do) for dg in range(-2, 3) for do in range(-2, 3)), key=lambda d: abs(d[0]) + abs(d[1]))


class ChannelTrace:
    """One channel's captured stream, mapped to the words that were presented."""

    def __init__(self, drive, channel):
        cycles, samples, user = drive.beats(channel)
        if len(cycles) == 0:
            raise AssertionError(f"channel {channel}: no beats captured")
        if np.any(np.diff(cycles) != 1):
            gap = int(np.flatnonzero(np.diff(cycles) != 1)[0])
            raise AssertionError(f"channel {channel}: stream gap after cycle {cycles[gap]}")
        word = drive.locate(channel, samples)
        if word is None:
            raise AssertionError(f"channel {channel}: the first captured beat matches no presented word at unity coefficients")
        codes, ovr = drive.played(channel, word, len(cycles))
        self.channel = channel
        self.cycles = cycles
        self.y = samples.reshape(-1)
        self.x = codes.astype(np.int64).reshape(-1)
        self.ovr = ovr.reshape(-1).astype(np.int64)

        # Frame markers as sample positions, and the cycle in which each reached TDATA
        lane = (user >> rm.TUSER_LANE_LSB) & 0xF
        beats = np.flatnonzero(user & rm.TUSER_SOF)
        self.markers = beats * LANES + lane[beats]
        self.marker_cycles = cycles[beats]
        self.sets = [self.solve(m) for m in range(len(self.markers) - 1)]

    def solve(self, index):
        """Offsets and gains that turn the frame's codes into its TDATA samples exactly, or None."""
        first, last = self.markers[index], self.markers[index + 1]
        offsets, gains = [], []
        for k in range(LANES):
            position = np.arange(first, last)
            position = position[position % LANES == k]
            x, y = self.x[position], self.y[position]
            found = None
            inside = np.abs(y) < 32000
            if inside.sum() >= 8:
                slope, intercept = np.polyfit(4 * x[inside], y[inside], 1)
                g0 = int(round(slope * 4096))
                o0 = int(round(-intercept * 4096 / g0)) if g0 else 0
                for dg, do in NEIGHBOURS:
                    g, o = g0 + dg, o0 + do
                    if -512 <= o <= 511 and 0 <= g <= 65535 and np.array_equal(cm.correct(x, o, g), y):
                        found = (o, g)
                        break
            if found is None:
                return None
            offsets.append(found[0])
            gains.append(found[1])
        return tuple(offsets), tuple(gains)


class LoopReplay:
    """Feeds cal_model the windows that the window start rules allow, checking every outcome.

    The windows start at markers, and the only freedom the rules leave is a later start when a set was
    offered that the stream cannot show. The search takes the earliest allowed marker first and backs up
    when a later outcome disagrees.
    """

    SPAN = 4  # later markers tried per window
    BUDGET = 20000  # window evaluations

    def __init__(self, drive, bench, enable_cycle, hold_cycle):
        self.drive = drive
        self.bench = bench
        self.enable_cycle = enable_cycle
        self.hold_cycle = hold_cycle
        self.traces = [self.trace(drive, c) for c in bench.channels]
        self.frame_samples = int(np.median(np.diff(self.traces[0].markers)))
        self.window_samples = (1 << WINDOW_LOG2) * LANES
        self.config = cm.CalConfig(log2n=WINDOW_LOG2)
        self.loads = [[r for r in drive.acknowledged(c) if r["release"] is not None] for c in bench.channels]
        self.idle_loads = []
        for loads in self.loads:
            codes = [TRIM_CENTER] * LANES
            for record in loads:
                record["changes"] = record["codes"] != codes
                codes = record["codes"]
                if not record["changes"]:
                    self.idle_loads.append(record["load"])
        self.evaluations = 0
        self.failed = set()
        self.late_starts = 0
        self.best = (0, [])
        self.content = (0, "")
        self.path = []

    # Observations

    def trace(self, drive, channel):
        return ChannelTrace(drive, channel)

    def initial(self, trace, index):
        found = trace.sets[index]
        if found is None:
            raise AssertionError(f"channel {trace.channel}: first frame does not match any offset and gain")
        return found

    def window_sets(self, trace, index):
        """Sets of the frames a window starting at marker index covers, with the following sample."""
        count = (self.window_samples + LANES + self.frame_samples - 1) // self.frame_samples
        return trace.sets[index : index + count] if index + count <= len(trace.sets) else None

    # Search

    def run(self):
        seq = cm.CalSequencer(self.config, LANES, sets=2)
        first = []
        for r, trace in enumerate(self.traces):
            # Calibration starts from the active set and the last trims loaded
            enable_frame = int(np.searchsorted(trace.marker_cycles, self.enable_cycle - 2))
            offsets, gains = self.initial(trace, enable_frame)
            seq.sets[r].offset, seq.sets[r].gain = list(offsets), list(gains)
            first.append(self.settled(trace, enable_frame, self.enable_cycle))
        seq.enable()
        self.windows = 0
        ok = self.search(seq, first, [0, 0], 0)
        if not ok:
            depth, reasons = self.best
            message = f"loop replay: no window sequence matches the RTL beyond window {depth}: " + "; ".join(reasons)
            if self.content[1]:
                message += f" (deepest mismatch of a set or trim: {self.content[1]})"
            raise AssertionError(message)
        if self.windows < self.bench.windows - 1:
            raise AssertionError(f"loop replay covered {self.windows} windows, CAL_WINDOWS read {self.bench.windows}")
        self.check_frames(first)
        self.check_snapshots()

    def check_frames(self, first):
        """Every frame up to the hold carries the model's sets, in the model's order, between windows as well."""
        errors = []
        frame_cycles = self.frame_samples // LANES
        for r, trace in enumerate(self.traces):
            initial = trace.sets[first[r]] if first[r] < len(trace.sets) else None
            model = dedupe([initial] + [step[3][r] for step in self.path])
            last = int(np.searchsorted(trace.marker_cycles, self.hold_cycle - frame_cycles))
            frames = trace.sets[first[r] : min(last, len(trace.sets))]
            missing = [first[r] + i for i, found in enumerate(frames) if found is None]
            if missing:
                errors.append(f"channel {trace.channel}: frames {missing[:5]} match no offset and gain")
                continue
            seen = dedupe(frames)
            if seen != model and seen != model[:-1]:
                errors.append(f"channel {trace.channel}: {len(seen)} distinct sets in the stream, {len(model)} in the model")
        assert not errors, "loop replay: " + "; ".join(errors)

    def settled(self, trace, index, since):
        """First marker from index on that lies 256 cycles past the fall of trim_ack, for every load since a cycle.

        A load that changes no code does not hold the window back. The commit that sets ENABLE loads the
        manual trims once more, and the first windows run through that load.
        """
        while index < len(trace.markers):
            tap = trace.marker_cycles[index] - 1
            waiting = [
                rec
                for loads in self.loads
                for rec in loads
                if rec["changes"] and since - 600 <= rec["load"] <= tap and tap < rec["release"] + 256 - 2
            ]
            if not waiting:
                return index
            index += 1
        return index

    def fail(self, depth, reason, timing=False):
        """Keep the reasons of the deepest failures for the report."""
        if not timing and depth >= self.content[0]:
            self.content = (depth, reason)
        if depth > self.best[0]:
            self.best = (depth, [reason])
        elif depth == self.best[0] and len(self.best[1]) < 4:
            self.best[1].append(reason)
        return False

    def search(self, seq, earliest, load_index, depth):
        key = (depth, tuple(earliest), tuple(load_index), state_key(seq))
        if key in self.failed:
            return False
        if self.explore(seq, earliest, load_index, depth):
            return True
        self.failed.add(key)
        return False

    def explore(self, seq, earliest, load_index, depth):
        self.evaluations += 1
        if self.evaluations > self.BUDGET:
            raise AssertionError(f"loop replay: search budget exhausted at window {depth}; deepest failures {self.best}")
        kind = seq.next_kind()

        # Candidate markers per channel
        candidates, truncated = [], False
        for r, trace in enumerate(self.traces):
            options = []
            for index in range(earliest[r], min(earliest[r] + self.SPAN, len(trace.markers))):
                end_cycle = trace.marker_cycles[index] + (self.window_samples + LANES) // LANES
                end_sample = trace.markers[index] + self.window_samples + LANES
                if end_cycle >= self.hold_cycle or end_sample > trace.markers[-1]:
                    truncated = True
                    break
                options.append(index)
            if not options:
                self.windows = max(self.windows, depth)
                return True
            candidates.append(options)

        for pair in ordered_pairs(candidates):
            ends = [trace.marker_cycles[index] + (self.window_samples + LANES) // LANES for trace, index in zip(self.traces, pair)]
            reason = self.counted(depth, max(ends))
            if reason:
                self.fail(depth, reason, timing=True)
                continue
            stats = []
            for r, (trace, index) in enumerate(zip(self.traces, pair)):
                sets = self.window_sets(trace, index)
                expected = (tuple(seq.sets[r].offset), tuple(seq.sets[r].gain))
                if sets is None or any(s != expected for s in sets):
                    reason = f"window {depth} ({kind}) channel {trace.channel} at marker {index}: frames carry {sets and sets[0]}, model {expected}"
                    break
                start = int(trace.markers[index])
                stats.append(cm.window_stats(trace.y, trace.ovr, start, WINDOW_LOG2, LANES, kind))
            if reason:
                self.fail(depth, reason)
                continue

            trial = clone(seq)
            before_trims = [list(ref.trim) for ref in seq.sets]
            trial.step(stats)
            outcome = self.follow(trial, pair, before_trims, load_index, depth)
            if not outcome:
                continue
            following, loads = outcome
            if pair[0] > earliest[0] or pair[1] > earliest[1]:
                self.late_starts += 1
            self.path.append((depth, kind, pair, [(tuple(ref.offset), tuple(ref.gain)) for ref in trial.sets]))
            if self.search(trial, following, loads, depth + 1):
                return True
            self.path.pop()
            if pair[0] > earliest[0] or pair[1] > earliest[1]:
                self.late_starts -= 1

        # The window may have started after the end of the capture
        if truncated and depth >= self.bench.windows - 1:
            self.windows = max(self.windows, depth)
            return True
        return False

    def counted(self, depth, end):
        """Reason against a window that ends in a given cycle, from the CAL_WINDOWS polls."""
        before = [cycle for cycle, value in self.bench.polls if value <= depth]
        after = [cycle for cycle, value in self.bench.polls if value > depth]
        if after and end > after[0] + 2:
            return f"window {depth} would end in cycle {end}, after CAL_WINDOWS read {depth + 1} in cycle {after[0]}"
        if after and before and end < before[-1] - COUNT_LATENCY:
            return f"window {depth} would end in cycle {end}, more than {COUNT_LATENCY} cycles before CAL_WINDOWS read {depth} in cycle {before[-1]}"
        return ""

    @staticmethod
    def model_set(ref):
        return tuple(ref.offset), tuple(ref.gain)

    def follow(self, trial, pair, before_trims, load_index, depth):
        """Earliest markers of the next window, and the trim loads used, or False on a mismatch."""
        following, loads = [], list(load_index)
        for r, (trace, index) in enumerate(zip(self.traces, pair)):
            ref = trial.sets[r]
            end = int(trace.markers[index]) + self.window_samples + LANES
            next_index = int(np.searchsorted(trace.markers, end))
            model_set = self.model_set(ref)

            # A changed set must be the next set in the stream, and the window waits for it
            if trace.sets[index] != model_set:
                change = next_index
                while change < len(trace.sets) and trace.sets[change] == trace.sets[index]:
                    change += 1
                if change < len(trace.sets) and trace.marker_cycles[change] < self.hold_cycle:
                    if trace.sets[change] != model_set:
                        return self.fail(depth, f"window {depth} channel {trace.channel}: RTL set {trace.sets[change]}, model {model_set}")
                    next_index = change

            # New trims must be the next load that differs
            end_cycle = trace.marker_cycles[index] + (self.window_samples + LANES) // LANES
            if ref.trim != before_trims[r]:
                pending = [(i, rec) for i, rec in enumerate(self.loads[r]) if i >= loads[r] and rec["codes"] != before_trims[r]]
                if pending:
                    i, record = pending[0]
                    if record["codes"] != ref.trim:
                        return self.fail(depth, f"window {depth} channel {trace.channel}: trims loaded {record['codes']}, model {ref.trim}")
                    loads[r] = i + 1
                elif end_cycle < self.hold_cycle - 1500:
                    return self.fail(depth, f"window {depth} channel {trace.channel}: model trims {ref.trim} were never loaded")

            # Every load that changed a code since this window started delays the next one
            next_index = self.settled(trace, next_index, trace.marker_cycles[index])

            # Tracking rate
            gap = trial.tracking_gap()
            while gap and next_index < len(trace.markers) and trace.marker_cycles[next_index] < trace.marker_cycles[index] + 1024 + gap:
                next_index += 1
            following.append(next_index)
        return following, loads

    # Register reads against the model timeline

    def check_snapshots(self):
        """COEF_ACTIVE and TRIM_ACTIVE reads against the sets and trims the replay accepted."""
        errors, compared, skipped = [], 0, 0
        for windows, coefs, trims in self.bench.snapshots:
            for (c, k), (cycle, value) in coefs.items():
                r = self.bench.channels.index(c)
                trace = self.traces[r]
                # COEF_ACTIVE changes about five cycles before its marker reaches TDATA
                index = int(np.searchsorted(trace.marker_cycles, cycle + 5, side="right")) - 1
                near = np.min(np.abs(trace.marker_cycles - (cycle + 5))) <= 4
                if index < 0 or index >= len(trace.sets) or near or trace.sets[index] is None:
                    skipped += 1
                    continue
                expected = (trace.sets[index][0][k], trace.sets[index][1][k])
                compared += 1
                if tuple(value) != expected:
                    errors.append(f"COEF_ACTIVE[{c}][{k}] read {value} in cycle {cycle}, frame carries {expected}")
            for (c, k), (cycle, value) in trims.items():
                r = self.bench.channels.index(c)
                acked = [rec for rec in self.loads[r] if rec["ack"] + 4 <= cycle]
                if any(abs(rec["ack"] + 3 - cycle) <= 3 for rec in self.loads[r]):
                    skipped += 1
                    continue
                expected = acked[-1]["codes"][k] if acked else 128
                compared += 1
                if value != expected:
                    errors.append(f"TRIM_ACTIVE[{c}][{k}] read {value} in cycle {cycle}, last acknowledged {expected}")
        self.register_reads = (compared, skipped)
        assert not errors, "\n".join(errors[:12])

    def summary(self):
        changes = sum(
            1 for trace in self.traces for a, b in zip(trace.sets, trace.sets[1:]) if a != b and a is not None and b is not None
        )
        loads = sum(len(x) for x in self.loads)
        return (
            f"{self.windows} windows replayed bit-exact ({changes} coefficient swaps, {loads} trim loads, "
            f"{self.late_starts} starts later than the earliest allowed marker, {self.evaluations} evaluations, "
            f"trim loads that change no code in cycles {self.idle_loads}); "
            f"register reads compared {self.register_reads[0]}, skipped near a change {self.register_reads[1]}"
        )


def dedupe(items):
    result = []
    for item in items:
        if not result or result[-1] != item:
            result.append(item)
    return result


def clone(seq):
    """Copy of a sequencer deep enough for one trial step. Window statistics are never changed, so they are shared."""
    trial = copy.copy(seq)
    trial.sets = []
    for ref in seq.sets:
        twin = copy.copy(ref)
        twin.offset, twin.gain, twin.trim = list(ref.offset), list(ref.gain), list(ref.trim)
        twin.gear = dict(ref.gear)
        twin.last_sign = {q: list(v) for q, v in ref.last_sign.items()}
        twin.reversals = {q: list(v) for q, v in ref.reversals.items()}
        twin.skew_sum = list(ref.skew_sum)
        trial.sets.append(twin)
    return trial


def state_key(seq):
    """Everything of the model that can change a later outcome."""
    parts = [seq.state, seq.slot, seq.frozen]
    for ref in seq.sets:
        parts += [tuple(ref.offset), tuple(ref.gain), tuple(ref.trim), tuple(ref.gear.values()), ref.verdict, ref.overloaded]
        parts += [tuple(tuple(v) for v in ref.last_sign.values()), tuple(tuple(v) for v in ref.reversals.values())]
        parts += [tuple(ref.skew_sum), ref.skew_count]
        parts += [tuple(ref.stop_direction), tuple(ref.stop_left), tuple(ref.stop_hold)]
        parts += [None if ref.squares is None else (tuple(ref.squares.total), tuple(ref.squares.product))]
    return tuple(parts)


def ordered_pairs(candidates):
    """Marker pairs, the earliest first, and among equally late ones those that delay both channels alike."""
    a, b = candidates
    pairs = [(i, j) for i in a for j in b]
    return sorted(pairs, key=lambda p: (max(p[0] - a[0], p[1] - b[0]), abs((p[0] - a[0]) - (p[1] - b[0]))))


# Tests


@cocotb.test(timeout_time=5, timeout_unit="ms")
@cocotb.parametrize(tone=LONG_TONES if LONG else CI_TONES)
async def test_spur_target(dut, tone):
    """Worst interleave spur after 128 windows, one tone per test, on one seed or with RSL_LONG=1 on two."""
    results = [await acquire_case(dut, tone, seed) for seed in (LONG_SEEDS if LONG else (1,))]
    failed = [f"{label}: {worst:.1f} dBc" for worst, label in results if worst > SPUR_TARGET]
    assert not failed, f"spur target {SPUR_TARGET} dBc missed: " + "; ".join(failed)


@cocotb.test(timeout_time=10 if LONG else 5, timeout_unit="ms")
async def test_loop_bit_exact(dut):
    """Coefficients, trims and register reads against cal_model fed with the RTL's own corrected samples."""
    tones = (1 / 24, 0.48) if LONG else (1 / 24,)
    results = []
    for tone in tones:
        results.append(await acquire_case(dut, tone, 3, loop_check=True, frame=LOOP_FRAME))
    failed = [f"{label}: {worst:.1f} dBc" for worst, label in results if worst > SPUR_TARGET]
    assert not failed, f"spur target {SPUR_TARGET} dBc missed: " + "; ".join(failed)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_spur_clipping(dut):
    """Clipping at +3 dBFS in windows 10 to 19 of the acquisition, then the spur target."""
    worst, label = await acquire_case(dut, 0.3131, 4, clip=(10, 20, 2600.0))
    assert worst <= SPUR_TARGET, f"{label}: worst spur {worst:.1f} dBc, target {SPUR_TARGET} dBc"


