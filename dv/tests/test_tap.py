"""Tap corrector on the top level, against the reference model."""

import os

import cocotb
import numpy as np

from harness.analog_drive import AnalogDrive, CalBench, cal_ctrl, tone_channels
from harness.env import Env
from harness.pair_drive import PairDrive, align
from model import align_model as am
from model import bandwidth
from model import rsl_model as rm
from test_datapath import SWAP_DELAY, StreamCheck, commit_clear_of_boundary, now_ps, released_stream

BUILDS = ("small", "large")
TIMEOUT = 900

# Pair mode exists in the large build only
SMALL = os.environ.get("RSL_BUILD") == "small"

TAP_MIN = -2048
TAP_MAX = 2047
GAIN_MAX = 65535

# Enough for any restart, relock or divider reset to show its first beats
SETTLE_CYCLES = 600

# Clear of every qualifier band of both builds
CAL_TONE = 0.2087

# The core sees an ADC reset through the running flop and a two-flop synchronizer within this
STOP_SEEN_CYCLES = 6

# SYSREF period of the runs through alignment, in samples
SYSREF_PERIOD = 2048


class RandomCodes:
    """Uniform random codes with a share of overrange bits, for Env and the analog drives."""

    def __init__(self, lanes, seed, span=2048, ovr_rate=0.0):
        self.lanes = lanes
        self.span = span
        self.ovr_rate = ovr_rate
        self.rng = np.random.default_rng(seed)
        self.sample_rate = 575e6 * lanes
        self.skews = np.zeros(lanes)
        self.trims = np.zeros(lanes)
        self.tones = []
        self.first_sample = 0
        self.delay = 0.0
        self.next_word = 0

    def words(self, count):
        self.next_word += count
        codes = np.clip(self.rng.integers(-self.span, self.span, (count, self.lanes)), -2048, 2047)
        return codes, self.rng.random((count, self.lanes)) < self.ovr_rate


def random_sources(env, span=2048, ovr_rate=0.0):
    return [RandomCodes(env.num_lanes, env.seed * 10 + c, span, ovr_rate) for c in range(env.num_ch)]


def random_set(env, gains=(14000, 19000), taps=(TAP_MIN, TAP_MAX + 1)):
    shape = (env.num_ch, env.num_lanes)
    offsets = env.rng.integers(-512, 512, shape)
    return offsets, env.rng.integers(*gains, shape), env.rng.integers(*taps, shape)


def odd_h_set(env, sign=None):
    """Gains and taps whose h is odd on every lane, so the unshifted ramp product shows every nonzero d_r.

    With g = 65535, h is 4s, so the gain is drawn as well.
    """
    shape = (env.num_ch, env.num_lanes)
    gains = np.empty(shape, dtype=np.int64)
    taps = np.empty(shape, dtype=np.int64)
    for c in range(env.num_ch):
        for k in range(env.num_lanes):
            while True:
                gain, tap = int(env.rng.integers(40000, GAIN_MAX + 1)), int(env.rng.integers(1024, 2048))
                tap = -tap if (sign if sign is not None else env.rng.choice([-1, 1])) < 0 else tap
                if int(bandwidth.folded_tap(gain, tap)) % 2:
                    break
            gains[c, k], taps[c, k] = gain, tap
    return gains, taps


async def write_set(env, offsets, gains, taps):
    for c in range(env.num_ch):
        for k in range(env.num_lanes):
            await env.write(rm.coef_addr(rm.REG_COEF, c, k), rm.coef_word(int(offsets[c, k]), int(gains[c, k])))
            await env.write(rm.coef_addr(rm.REG_TAP, c, k), rm.tap_word(int(taps[c, k])))


def frame_cycles_of(env):
    return env.frame_len // env.num_lanes


async def read_taps(env, base=rm.REG_TAP_ACTIVE):
    return np.array([[await env.read(rm.coef_addr(base, c, k)) for k in range(env.num_lanes)] for c in range(env.num_ch)])


class TapCheck(StreamCheck):
    """StreamCheck with tap terms. The model runs one beat past the end so that lane L-1 of the last beat has its neighbour."""

    def first_word(self, t0, candidates):
        env, lanes = self.env, self.env.num_lanes
        head = rm.unpack_lanes(env.monitor.beats[self.channel][t0][0], lanes)
        for word in candidates[:96]:
            codes, ovr = env.adc.stream(self.channel, word, 2)
            beats = rm.free_mode_beats(codes, ovr, lanes, self.frame, self.mframe)
            y, _ = rm.corrected_beats(beats, lanes, [], self.initial)
            if list(y[0]) == head:
                return word
        return None

    def resolve_swaps(self, beats, commits, t0):
        marks = [int(m) for m in np.flatnonzero(beats.mark)]
        swaps = []
        for boundary, offsets, gains, taps in commits:
            after = [m for m in marks if t0 + m >= boundary + SWAP_DELAY]
            if after:
                swaps.append(rm.Swap(after[0], offsets[self.channel], gains[self.channel], taps[self.channel]))
        return swaps

    def locate(self, last_cycle):
        """Find the head beat and its word, and read the words of the beats up to last_cycle."""
        env, channel = self.env, self.channel
        t0 = self.restart_cycle()
        if t0 is None or t0 > last_cycle:
            self.errors.append(f"channel {channel}: no beat after cycle {env.local(self.start_cycle)}")
            return False
        word = self.first_word(t0, env.adc.presented[channel].written_after(self.start_time))
        if word is None:
            self.errors.append(f"channel {channel}: head beat at cycle {env.local(t0)} matches no word presented after the start")
            return False
        self.t0, self.word, self.last = t0, word, last_cycle
        self.count = last_cycle - t0 + 1
        self.codes, self.ovr = env.adc.stream(channel, word, self.count + 1)
        return True

    def predict(self, commits=(), ramp_span=None):
        ramp = np.zeros(self.count + 1, dtype=bool)
        if ramp_span is not None:
            ramp[ramp_span[0] : ramp_span[1]] = True
        lanes = self.env.num_lanes
        self.beats = rm.free_mode_beats(self.codes, self.ovr, lanes, self.frame, self.mframe, ramp=ramp)
        self.swaps = self.resolve_swaps(self.beats, commits, self.t0)
        self.y, self.tuser = rm.corrected_beats(self.beats, lanes, self.swaps, self.initial)
        return self.y

    def run(self, last_cycle, commits=(), ramp_span=None):
        if not self.locate(last_cycle):
            return self.errors
        channel, t0 = self.channel, self.t0
        self.predict(commits, ramp_span)
        self.trace = rm.framer_trace(range(t0, t0 + self.count), lambda c: self.env.monitor.tready(channel, c), t0, last_cycle)
        self.compare(self.y, self.tuser, self.trace, t0, last_cycle)
        return self.errors


def ramp_runs(cycles, lanes_of_beats, users, lanes, period):
    """Split one port's ramp beats into runs at TVALID gaps and check each run.

    Inside a run every sample must be the one before it plus one (mod 4096), the index must move
    on by L per beat and OVR must stay clear. Returns (errors, runs as (first cycle, last cycle,
    first value)).
    """
    errors, runs = [], []
    cycles = np.asarray(cycles, dtype=np.int64)
    breaks = np.flatnonzero(np.diff(cycles) != 1) + 1
    for first, end in zip(np.concatenate([[0], breaks]), np.concatenate([breaks, [len(cycles)]])):
        if end <= first:
            continue
        values = np.asarray(lanes_of_beats[first:end], dtype=np.int64).reshape(-1)
        position = np.arange(len(values))
        anchor = int(np.bincount((values - position) % 4096, minlength=4096).argmax())
        wrong = np.flatnonzero(values != (anchor + position) % 4096)
        where = f"run from cycle {cycles[first]}"
        if len(wrong):
            beat, lane = divmod(int(wrong[0]), lanes)
            errors.append(
                f"{where}: {len(wrong)} samples off the ramp, first beat {beat} (cycle {cycles[first + beat]}) lane {lane} "
                f"{values[wrong[0]]}, expected {(anchor + wrong[0]) % 4096}, run lanes {list(values[max(0, wrong[0] - 2) : wrong[0] + 3])}"
            )
        index = np.asarray(users[first:end], dtype=np.int64) & rm.TUSER_INDEX_MASK
        steps = np.flatnonzero(np.diff(index) % period != lanes)
        if len(steps):
            errors.append(f"{where}: INDEX {index[steps[0]]} then {index[steps[0] + 1]} at cycle {cycles[first + steps[0] + 1]}")
        over = np.flatnonzero(np.asarray(users[first:end], dtype=np.int64) & rm.TUSER_OVR)
        if len(over):
            errors.append(f"{where}: TUSER.OVR on a ramp beat at cycle {cycles[first + over[0]]}")
        runs.append((int(cycles[first]), int(cycles[end - 1]), anchor))
    return errors, runs


def monitor_beats(env, channel, first, last):
    cycles = env.monitor.valid_cycles(channel, first, last)
    data = [env.monitor.beats[channel][c] for c in cycles]
    lanes = [rm.unpack_lanes(tdata, env.num_lanes, signed_values=False) for tdata, _ in data]
    return cycles, lanes, [tuser for _, tuser in data]


def restarted_from_zero(runs, after, within=SETTLE_CYCLES):
    """The first run that starts after a cycle, which a flush or ADC reset restarts at ramp value 0."""
    later = [run for run in runs if after < run[0] <= after + within]
    if not later:
        return f"no run starts within {within} cycles of cycle {after}"
    if later[0][2] != 0:
        return f"run from cycle {later[0][0]} starts at ramp value {later[0][2]}, expected 0 after the restart in cycle {after}"
    return None


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_tap_gain_step(dut):
    """Manual commits that swap between low and high gains with nonzero taps, at markers on every lane."""
    env = Env(dut, seed=41)
    env.analog = random_sources(env, span=900)
    await env.start(adc_released=True)
    await env.cycles(100)
    lanes = env.num_lanes
    frame = 37 * lanes + 3
    mframe = frame * lanes * 2
    response = await env.align_stop(frame, mframe)
    stop_cycle, stop_time = response.cycle, now_ps()
    frame_cycles = frame // lanes
    await env.cycles(frame_cycles)

    commits = []
    for index in range(8):
        gains = (5000, 9000) if index % 2 else (28000, 33000)
        taps = (TAP_MIN, 0) if index % 4 < 2 else (1, TAP_MAX + 1)
        offsets, gains, taps = random_set(env, gains, taps)
        await write_set(env, offsets, gains, taps)
        boundary = await commit_clear_of_boundary(env)
        commits.append((boundary, offsets.copy(), gains.copy(), taps.copy()))
        await env.until(boundary + 2)
        await env.cycles(int(env.rng.integers(0, frame_cycles)))
    await env.cycles(2 * frame_cycles)
    last = env.cycle() - 1

    errors, swap_lanes = [], set()
    for c in range(env.num_ch):
        check = TapCheck(env, c, stop_cycle + 1, stop_time, frame, mframe)
        errors += check.run(last, commits)
        if not check.errors:
            swap_lanes |= {int(check.beats.mark_lane[swap.beat]) for swap in check.swaps}
            if len(check.swaps) != len(commits):
                errors.append(f"test setup: channel {c} saw {len(check.swaps)} swaps of {len(commits)} commits")
    if not errors and len(swap_lanes - {0}) < 2:
        errors.append(f"test setup: swaps fell on lanes {sorted(swap_lanes)} only")
    dut._log.info(f"swaps at marker lanes {sorted(swap_lanes)}")
    assert not errors, f"F = {frame}\n" + "\n".join(errors[:20])


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_tap_after_zero_stretch(dut):
    """Nonzero taps committed after long stretches with every tap zero, exact from the first sample that uses them."""
    env = Env(dut, seed=42)
    env.analog = random_sources(env)
    await env.start(adc_released=False)
    frame_cycles = env.frame_len // env.num_lanes
    start_cycle, start_time = await released_stream(env, frame_cycles)
    shape = (env.num_ch, env.num_lanes)
    zero = np.zeros(shape, dtype=np.int64)

    # Zero, one lane per channel, zero again, then every lane
    one_lane = zero.copy()
    for c in range(env.num_ch):
        one_lane[c, int(env.rng.integers(0, env.num_lanes))] = int(env.rng.choice([TAP_MIN, TAP_MAX]))
    offsets, gains, every_lane = random_set(env)
    steps = [(zero, 3000), (one_lane, 400), (zero, 4000), (every_lane, 400)]

    commits = []
    for taps, wait in steps:
        await write_set(env, offsets, gains, taps)
        boundary = await commit_clear_of_boundary(env)
        commits.append((boundary, offsets, gains, taps.copy()))
        await env.until(boundary + 2)
        await env.cycles(wait)
    last = env.cycle() - 1

    errors = []
    for c in range(env.num_ch):
        check = TapCheck(env, c, start_cycle, start_time)
        errors += check.run(last, commits)
        if not check.errors and len(check.swaps) != len(commits):
            errors.append(f"test setup: channel {c} saw {len(check.swaps)} swaps of {len(commits)} commits")
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_tap_enable_at_swap_edge(dut):
    """Taps turned on, off and on again with the markers 5 to 8 cycles after the copy cycle."""
    env = Env(dut, seed=49)
    env.analog = random_sources(env)
    await env.start(adc_released=True)
    await env.cycles(100)
    lanes = env.num_lanes

    # Distance from the local frame origin to the head beat after an ALIGN_STOP flush
    response = await env.align_stop(64 * lanes, 64 * lanes * 32)
    await env.cycles(80)
    distance = StreamCheck(env, 0, response.cycle + 1, now_ps()).restart_cycle() - env.frame_origin

    offsets, gains, taps = random_set(env)
    zero = np.zeros_like(taps)
    errors, seen, active = [], set(), (offsets, gains, zero)
    await write_set(env, *active)
    boundary = await env.commit()
    await env.until(boundary + 2)
    for target in (5, 6, 7, 8):
        cycles = distance - target
        if cycles <= target + 2:
            errors.append(f"test setup: head beat only {distance} cycles after the frame origin")
            break
        frame, mframe = cycles * lanes, cycles * lanes * 32
        response = await env.align_stop(frame, mframe)
        stop_cycle, stop_time = response.cycle, now_ps()
        await env.cycles(1500)
        commits = []
        for step in (taps, zero, -1 - taps):
            await write_set(env, offsets, gains, step)
            boundary = await env.commit()
            commits.append((boundary, offsets, gains, step.copy()))
            await env.until(boundary + 3 * cycles + 10)
        last = env.cycle() - 1
        for c in range(env.num_ch):
            initial = tuple(part[c] for part in active)
            check = TapCheck(env, c, stop_cycle + 1, stop_time, frame, mframe, initial=initial)
            errors += check.run(last, commits)
            if not check.errors:
                seen |= {(check.t0 + swap.beat - boundary) % cycles for swap, (boundary, *_) in zip(check.swaps, commits)}
        active = (offsets, gains, -1 - taps)
    if not errors and not ({5, 6} & seen and {7, 8} & seen):
        errors.append(f"test setup: markers came {sorted(seen)} cycles after the copy cycle, not on both sides of {SWAP_DELAY}")
    dut._log.info(f"markers came {sorted(seen)} cycles after the copy cycle")
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_tap_single_lanes(dut):
    """Nonzero s on lane 0 only and on lane L-1 only, then swaps from nonzero to zero s at markers inside beats."""
    env = Env(dut, seed=53)
    env.analog = random_sources(env)
    await env.start(adc_released=True)
    await env.cycles(100)
    lanes = env.num_lanes
    frame = 37 * lanes + 3
    mframe = frame * lanes * 2
    response = await env.align_stop(frame, mframe)
    stop_cycle, stop_time = response.cycle, now_ps()
    frame_cycles = frame // lanes

    offsets, gains, full = random_set(env, taps=(1, TAP_MAX + 1))
    zero = np.zeros_like(full)
    first_only, last_only = zero.copy(), zero.copy()
    first_only[:, 0] = full[:, 0]
    last_only[:, -1] = -full[:, -1]
    commits = []
    for taps in [first_only, last_only] + [full, zero] * 3:
        await write_set(env, offsets, gains, taps)
        boundary = await commit_clear_of_boundary(env)
        commits.append((boundary, offsets, gains, taps.copy()))
        await env.until(boundary + 2)
        await env.cycles(int(env.rng.integers(frame_cycles, 3 * frame_cycles)))
    last = env.cycle() - 1

    errors, inside = [], 0
    for c in range(env.num_ch):
        check = TapCheck(env, c, stop_cycle + 1, stop_time, frame, mframe)
        errors += check.run(last, commits)
        if check.errors:
            continue
        if len(check.swaps) != len(commits):
            errors.append(f"test setup: channel {c} saw {len(check.swaps)} swaps of {len(commits)} commits")
            continue
        inside += sum(1 for swap, commit in zip(check.swaps, commits) if not commit[3].any() and check.beats.mark_lane[swap.beat] > 0)
    if not errors and not inside:
        errors.append("test setup: no swap to zero taps fell inside a beat")
    dut._log.info(f"{inside} swaps to zero taps at markers inside a beat")
    assert not errors, "\n".join(errors[:20])


async def calibration_bench(dut, seed):
    """Both channels on a tone of the calibration tests, with the calibration bench around them."""
    lanes = len(dut.adc_ovr) // len(dut.adc_rst_n)
    num_ch = len(dut.adc_rst_n)
    channels = tone_channels(num_ch, lanes, CAL_TONE * 575e6 * lanes, seed)
    env = Env(dut, seed, analog=channels)
    drive = AnalogDrive(env, channels)
    await drive.start()
    return lanes, num_ch, env, drive, CalBench(env, drive)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_tap_committed_with_enable(dut):
    """TAP committed in the same commit as ENABLE: the calibrated sets carry it, TAP_ACTIVE reads it and the output uses it."""
    lanes, num_ch, env, drive, bench = await calibration_bench(dut, 54)
    errors = []
    try:
        await bench.wait_stream()
        taps = env.rng.integers(TAP_MIN, TAP_MAX + 1, (num_ch, lanes))
        for c in range(num_ch):
            for k in range(lanes):
                await env.write(rm.coef_addr(rm.REG_TAP, c, k), rm.tap_word(int(taps[c, k])))
        await bench.commit(cal_ctrl())

        # The first windows qualify and offer nothing, so wait for the first calibrated set
        unity = [rm.GAIN_UNITY << 16] * lanes
        for windows in range(1, 9):
            await bench.run_windows(windows)
            if [await env.read(rm.coef_addr(rm.REG_COEF_ACTIVE, 0, k)) for k in range(lanes)] != unity:
                break
        else:
            errors.append("test setup: no calibrated set reached channel 0 in 8 windows")
        active = await read_taps(env)
        if not np.array_equal(active, taps & 0xFFF):
            errors.append(f"TAP_ACTIVE {active.tolist()} after the first calibrated set, expected the TAP committed with ENABLE {(taps & 0xFFF).tolist()}")

        # Channel 0's output against its active set, read before and after a short capture
        checked = False
        for _ in range(4):
            before = [await env.read(rm.coef_addr(base, 0, k)) for base in (rm.REG_COEF_ACTIVE, rm.REG_TAP_ACTIVE) for k in range(lanes)]
            drive.start_capture()
            capture_word = drive.next_word
            await env.cycles(80)
            drive.stop_capture()
            after = [await env.read(rm.coef_addr(base, 0, k)) for base in (rm.REG_COEF_ACTIVE, rm.REG_TAP_ACTIVE) for k in range(lanes)]
            if before == after:
                fields = [rm.coef_fields(word) for word in before[:lanes]]
                active_set = (np.array([f[0] for f in fields]), np.array([f[1] for f in fields]), np.array([rm.tap_field(w) for w in before[lanes:]]))
                errors += captured_run_errors(drive, lanes, 0, active_set, capture_word)
                checked = True
                break
        if not checked:
            errors.append("test setup: channel 0's active set changed during every capture")
    finally:
        drive.stop()
    assert not errors, "\n".join(errors[:20])


def captured_run_errors(drive, lanes, channel, coefficients, capture_word):
    """A captured stretch of one channel against the model, its first word searched for near the capture start."""
    cycles, samples, _ = drive.beats(channel)
    count = len(cycles)
    if count < 16 or np.any(np.diff(cycles) != 1):
        return [f"channel {channel}: {count} beats captured, or a gap"]
    for word in range(capture_word - 64, capture_word + 8):
        codes = drive.codes[channel][word - 1 : word + count + 1].astype(np.int64)
        beats = rm.free_mode_beats(codes, np.zeros(codes.shape), lanes)
        y, _ = rm.corrected_beats(beats, lanes, [], coefficients)
        if np.array_equal(y[1:3], samples[:2]):
            wrong = np.flatnonzero(np.any(y[1 : count + 1] != samples, axis=1))
            if len(wrong):
                b = int(wrong[0])
                return [f"channel {channel} cycle {cycles[b]}: {list(samples[b])}, expected {list(y[b + 1])}"]
            return []
    return [f"channel {channel}: no word near {capture_word} fits the first captured beats with the active set"]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_tap_random(dut):
    """Random codes with overrange bits, random sets over the whole range, random TREADY, bit-exact with OVR."""
    env = Env(dut, seed=43)
    env.analog = random_sources(env, span=2048, ovr_rate=0.002)
    await env.start(adc_released=False)
    frame_cycles = env.frame_len // env.num_lanes
    for c in range(1, env.num_ch):
        env.monitor.set_ready(c, 0.95)
    start_cycle, start_time = await released_stream(env, frame_cycles)
    await env.cycles(frame_cycles)

    commits = []
    for _ in range(6):
        offsets, near, taps = random_set(env)
        wide = env.rng.integers(0, GAIN_MAX + 1, offsets.shape)
        gains = np.where(env.rng.random(offsets.shape) < 0.5, near, wide)
        await write_set(env, offsets, gains, taps)
        await env.cycles(int(env.rng.integers(0, frame_cycles)))
        boundary = await commit_clear_of_boundary(env)
        commits.append((boundary, offsets.copy(), gains.copy(), taps.copy()))
        await env.until(boundary + 2)
    await env.cycles(2 * frame_cycles)
    for c in range(env.num_ch):
        env.monitor.set_ready(c, 1.0)
    await env.cycles(10)
    last = env.cycle() - 1

    errors, tap_saturations, over_beats = [], 0, 0
    for c in range(env.num_ch):
        check = TapCheck(env, c, start_cycle, start_time)
        errors += check.run(last, commits)
        if check.errors:
            continue

        # Samples that only the tap term drives past the output range
        plain_swaps = [rm.Swap(s.beat, s.offsets, s.gains) for s in check.swaps]
        plain, _ = rm.corrected_beats(check.beats, env.num_lanes, plain_swaps, check.initial[:2] if check.initial else None)
        limit = (rm.OUT_MIN, rm.OUT_MAX)
        tap_saturations += int(np.count_nonzero(np.isin(check.y, limit) & ~np.isin(plain, limit)))
        over_beats += int(np.count_nonzero(check.tuser & rm.TUSER_OVR))
    if not errors and (tap_saturations == 0 or over_beats == 0):
        errors.append(f"test setup: {tap_saturations} samples saturated by the tap alone, {over_beats} beats with OVR")
    dut._log.info(f"{tap_saturations} samples saturated by the tap alone, {over_beats} beats with OVR")
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_tap_ramp_breaks(dut):
    """Ramp with large taps through a flush, an ADC reset and an underflow, every beat of every port checked."""
    env = Env(dut, seed=44)
    await env.start(adc_released=True)
    lanes, num_ch = env.num_lanes, env.num_ch
    shape = (num_ch, lanes)

    gains, taps = odd_h_set(env)
    await write_set(env, env.rng.integers(-512, 512, shape), gains, taps)
    await env.write(rm.REG_DP_CTRL, (1 << num_ch) - 1)
    boundary = await env.commit()
    await env.until(boundary + frame_cycles_of(env) + 20)
    await env.write(rm.REG_CH_IRQ_STATUS, 0xFFFFFFFF)
    begin = env.cycle()

    # Flush of every channel
    response = await env.align_stop(rm.DEFAULT_FRAME, rm.DEFAULT_MFRAME)
    flush = response.cycle
    await env.cycles(SETTLE_CYCLES)

    # ADC reset of channel 0
    env.adc.set_reset(0, False)
    await env.cycles(80)
    env.adc.set_reset(0, True)
    adc_release = env.cycle()
    await env.cycles(SETTLE_CYCLES)

    # Underflow of the last channel, from a gap of 30 words
    gap_channel = num_ch - 1
    edge = env.adc.edge_count[gap_channel] + 20
    env.adc.valid_gaps[gap_channel].update(range(edge, edge + 30))
    await env.cycles(SETTLE_CYCLES)

    # A swap to a new odd-h set in mid-run
    gains, taps = odd_h_set(env)
    await write_set(env, np.zeros(shape, dtype=np.int64), gains, taps)
    boundary = await commit_clear_of_boundary(env)
    await env.until(boundary + 2 * frame_cycles_of(env))
    status = await env.read(rm.REG_CH_IRQ_STATUS)
    last = env.cycle() - 1

    errors = []
    if not (status >> (8 * gap_channel + rm.CH_IRQ_UNDERFLOW)) & 1:
        errors.append(f"test setup: no underflow on channel {gap_channel}, CH_IRQ_STATUS 0x{status:08X}")
    for c in range(num_ch):
        cycles, values, users = monitor_beats(env, c, begin, last)
        found, runs = ramp_runs(cycles, values, users, lanes, rm.DEFAULT_MFRAME)
        errors += [f"channel {c} {text}" for text in found]
        for after in [flush] + ([adc_release] if c == 0 else []):
            problem = restarted_from_zero(runs, after)
            if problem:
                errors.append(f"channel {c}: {problem}")
        expected_runs = 2 + (c == 0) + (c == gap_channel)
        if len(runs) < expected_runs:
            errors.append(f"channel {c}: {len(runs)} runs, expected at least {expected_runs}")
        dut._log.info(f"channel {c}: runs {[(env.local(a), env.local(b), v) for a, b, v in runs]}")
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_tap_ramp_switch(dut):
    """RAMP_EN set and cleared in mid-run with nonzero taps, so ramp beats meet data beats as neighbours."""
    env = Env(dut, seed=51)
    env.analog = random_sources(env, span=1000)
    await env.start(adc_released=False)
    lanes, frame_cycles = env.num_lanes, frame_cycles_of(env)
    offsets, gains, taps = random_set(env)
    await write_set(env, offsets, gains, taps)
    boundary = await env.commit()
    await env.until(boundary + 2)
    start_cycle, start_time = await released_stream(env, frame_cycles)
    await env.cycles(2 * frame_cycles)
    for value in ((1 << env.num_ch) - 1, 0):
        await env.write(rm.REG_DP_CTRL, value)
        boundary = await env.commit()
        await env.until(boundary + 2 * frame_cycles)
    last = env.cycle() - 1

    errors = []
    for c in range(env.num_ch):
        check = TapCheck(env, c, start_cycle, start_time, initial=(offsets[c], gains[c], taps[c]))
        if not check.locate(last):
            errors += check.errors
            continue

        # The ramp flag changes at a word the test cannot time, so take it from the beats that
        # match a ramp everywhere, and try the beats next to the first and last of them
        observed = np.array([rm.unpack_lanes(env.monitor.beats[c][check.t0 + b][0], lanes) for b in range(check.count)])
        ramped = check.predict(ramp_span=(0, check.count + 1))[: check.count]
        inside = np.flatnonzero(np.all(observed == ramped, axis=1))
        if len(inside) < 2 * frame_cycles:
            errors.append(f"channel {c}: {len(inside)} beats look like a ramp, expected about {2 * frame_cycles}")
            continue
        spans = [(on, off) for on in range(inside[0] - 2, inside[0] + 2) for off in range(inside[-1] - 1, inside[-1] + 3)]
        fits = [span for span in spans if np.array_equal(check.predict(ramp_span=span)[: check.count], observed)]
        if not fits:
            errors.append(f"channel {c}: no ramp span near beats {inside[0]} to {inside[-1]} fits the beats next to it")
        span = fits[0] if fits else (int(inside[0]), int(inside[-1]) + 1)
        errors += check.run(last, ramp_span=span)
        dut._log.info(f"channel {c}: ramp from beat {span[0]} to {span[1] - 1} of {check.count}")
    assert not errors, "\n".join(errors[:20])


async def drive_bench(dut, seed):
    """rsl_top with the analog drive, SYSREF and the divider, streaming in free mode."""
    env = Env(dut, seed)
    sources = random_sources(env, span=1200)
    env.analog = sources
    drive = PairDrive(env, sources, period=SYSREF_PERIOD)
    await drive.start()
    await CalBench(env, drive).wait_stream()
    return env, drive


def align_config(lanes, **fields):
    return am.AlignConfig(lanes=lanes, period=SYSREF_PERIOD, frame=SYSREF_PERIOD // 4, settle_units=1, ack_timeout_units=64, **fields)


async def lock(env, drive, config):
    await align(env, drive, config)
    reset = drive.resets[-1]
    env.frame_origin = (reset["nominal"] + config.ref_periods * config.period) // env.num_lanes
    env.frame_len = config.frame


async def wait_locked_again(env, limit):
    """Wait for ALIGN_STATUS to leave LOCKED and come back."""
    left, end = False, env.cycle() + limit
    while env.cycle() < end:
        state = (await env.read(rm.REG_ALIGN_STATUS)) & 0xF
        left |= state != am.LOCKED
        if left and state == am.LOCKED:
            return True
        await env.cycles(32)
    return False


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_tap_ramp_relock(dut):
    """Ramp with large taps through a lock, a relock and an ADC reset while locked, every beat checked."""
    env, drive = await drive_bench(dut, 45)
    lanes, num_ch = env.num_lanes, env.num_ch
    shape = (num_ch, lanes)
    gains, taps = odd_h_set(env)
    try:
        await write_set(env, np.zeros(shape, dtype=np.int64), gains, taps)
        await env.write(rm.REG_DP_CTRL, (1 << num_ch) - 1)
        boundary = await env.commit()
        await env.until(boundary + frame_cycles_of(env) + 20)

        drive.start_capture()
        drive.start_sysref(env.cycle() + 40)
        config = align_config(lanes)
        await lock(env, drive, config)
        await env.cycles(SETTLE_CYCLES)
        relock = await env.command(rm.CMD_RELOCK)
        relocked = await wait_locked_again(env, 40 * config.period // lanes)
        await env.cycles(SETTLE_CYCLES)

        # ADC reset of channel 0 while locked, a lock loss under the alarm policy
        everything = (1 << num_ch) - 1
        dut.adc_rst_n.value = everything & ~1
        await env.cycles(40)
        dut.adc_rst_n.value = everything
        await env.cycles(SETTLE_CYCLES)
        drive.stop_capture()
        status = await env.read(rm.REG_CH_IRQ_STATUS)
    finally:
        drive.stop()

    errors = []
    if not relocked:
        errors.append(f"no lock after the RELOCK in cycle {relock.cycle}")
    if not status >> rm.CH_IRQ_LOST & 1:
        errors.append(f"test setup: no CH_IRQ_LOST on channel 0 after its ADC reset, CH_IRQ_STATUS 0x{status:08X}")
    for c in range(num_ch):
        cycles, samples, users = drive.beats(c)
        found, runs = ramp_runs(cycles, samples & 0xFFFF, users, lanes, config.period)
        errors += [f"channel {c} {text}" for text in found]
        wanted = 3 + (c == 0)
        if len(runs) < wanted:
            errors.append(f"channel {c}: {len(runs)} runs, expected at least {wanted} (free, lock, relock{', ADC reset' if c == 0 else ''})")
        dut._log.info(f"channel {c}: runs {[(a, b, v) for a, b, v in runs]}")
    assert not errors, "\n".join(errors[:20])


def pair_model(drive, lanes, first_words, count, sets, linked_first, linked_after=True):
    """Port lanes of a pair for count beats from each channel's first word.

    The model runs one beat past the end, linked when the run goes on, and one beat ahead when
    the first beat is linked, so that the outer lanes have their neighbours.
    """
    lead = int(linked_first)
    beats = []
    for c in range(2):
        first = first_words[c] - lead
        codes = drive.codes[c][first : first + count + 1 + lead].astype(np.int64)
        linked = np.arange(len(codes)) > 0
        linked[-1] = linked_after
        beats.append(rm.free_mode_beats(codes, np.zeros(codes.shape), lanes, linked=linked))
    y = [rm.corrected_beats(beats[c], lanes, [], sets[c], partner=beats[1 - c], upper=bool(c))[0] for c in range(2)]
    lower, upper = rm.merge_pair(*y)
    return lower[lead : lead + count], upper[lead : lead + count]


def fitting_word(drive, lanes, ports, sets, linked_first, words_a, words_b):
    """First (word of channel 2g, word of channel 2g+1) whose model gives the first two beats of a run."""
    for word_a in words_a:
        for word_b in words_b(word_a):
            lower, upper = pair_model(drive, lanes, (word_a, word_b), 2, sets, linked_first)
            if np.array_equal(lower, ports[0][:2]) and np.array_equal(upper, ports[1][:2]):
                return word_a, word_b
    return None


def pair_run_errors(drive, lanes, cycles, ports, sets, linked_first, words, linked_after):
    """One run of merged beats against the model, from the words of its first beat."""
    lower, upper = pair_model(drive, lanes, words, len(cycles), sets, linked_first, linked_after)
    errors = []
    for port, expected, got in ((0, lower, ports[0]), (1, upper, ports[1])):
        wrong = np.flatnonzero(np.any(expected != got, axis=1))
        if len(wrong):
            b = int(wrong[0])
            errors.append(f"run from cycle {cycles[0]} port {port} beat {b} (cycle {cycles[b]}): {list(got[b])}, expected {list(expected[b])}")
    return errors


def pair_runs_errors(dut, drive, lanes, ports, sets, capture_word, spread):
    """Every run of merged beats on ports 0 and 1 against the model.

    The first run began before the capture, and channel 1's word there lies within spread of
    channel 0's. Channel 0 runs on at one word per cycle, and channel 1's first word of a later
    run is searched for, because it restarts in free mode.
    """
    cycles, low, high = ports
    breaks = np.flatnonzero(np.diff(cycles) != 1) + 1
    starts = np.concatenate([[0], breaks])
    ends = np.concatenate([breaks, [len(cycles)]])
    errors, lag = [], None
    for number, (first, end) in enumerate(zip(starts, ends)):
        run = (low[first:end], high[first:end])
        if number == 0:
            words = fitting_word(drive, lanes, run, sets, True, range(capture_word - 64, capture_word + 8), lambda word: range(word - spread, word + spread + 1))
        else:
            words = fitting_word(drive, lanes, run, sets, False, [int(cycles[first]) - lag], lambda word: range(word - 64, word + 64))
        if words is None:
            errors.append(f"run {number} from cycle {cycles[first]}: no words of the pair fit its first beats")
            break
        lag = int(cycles[first]) - words[0] if lag is None else lag
        errors += pair_run_errors(drive, lanes, cycles[first:end], run, sets, number == 0, words, end == len(cycles))
        dut._log.info(f"run {number} from cycle {cycles[first]}: {end - first} beats, words {words}")
    return errors


async def pair_bench(dut, seed, ch_enable=0):
    """Group 0 locked in pair mode with a random manual set on every channel."""
    env, drive = await drive_bench(dut, seed)
    offsets, gains, taps = random_set(env)
    await write_set(env, offsets, gains, taps)
    boundary = await env.commit()
    await env.until(boundary + frame_cycles_of(env) + 20)
    drive.start_sysref(env.cycle() + 40)
    await lock(env, drive, align_config(env.num_lanes, pair_mode=1, ch_enable=ch_enable))
    await env.cycles(64)
    return env, drive, [(offsets[c], gains[c], taps[c]) for c in range(2)]


async def realigned_pair_errors(dut, env, drive, sets):
    """Align group 0 in pair mode with every channel enabled, then check one capture bit-exact."""
    await lock(env, drive, align_config(env.num_lanes, pair_mode=1))
    await env.cycles(64)
    drive.start_capture()
    capture_word = drive.next_word
    await env.cycles(SETTLE_CYCLES)
    drive.stop_capture()
    (low_cycles, low, _), (high_cycles, high, _) = [drive.beats(c) for c in range(2)]
    if len(low_cycles) != SETTLE_CYCLES or not np.array_equal(low_cycles, high_cycles) or np.any(np.diff(low_cycles) != 1):
        return [f"after the realignment ports 0 and 1 carried {len(low_cycles)} and {len(high_cycles)} beats in {SETTLE_CYCLES} cycles, or a gap"]
    return [f"after the realignment: {text}" for text in pair_runs_errors(dut, drive, env.num_lanes, (low_cycles, low, high), sets, capture_word, 4)]


@cocotb.test(timeout_time=400, timeout_unit="us", skip=SMALL)
async def test_tap_pair_partner_reset(dut):
    """Pair mode with taps across the merged order, channel 1 held in ADC reset for a while, then a realignment."""
    env, drive, sets = await pair_bench(dut, 46)
    lanes = env.num_lanes
    errors = []
    try:
        drive.start_capture()
        capture_word = drive.next_word
        await env.cycles(SETTLE_CYCLES)
        everything = (1 << env.num_ch) - 1
        dut.adc_rst_n.value = everything & ~2
        reset = env.cycle()
        await env.cycles(60)
        dut.adc_rst_n.value = everything
        released = env.cycle()
        await env.cycles(SETTLE_CYCLES)
        drive.stop_capture()
        captured = [drive.beats(c) for c in range(2)]
        errors += await realigned_pair_errors(dut, env, drive, sets)
    finally:
        drive.stop()

    # Both ports carry beats in the same cycles, and nothing while channel 1 is in reset
    (low_cycles, low, _), (high_cycles, high, _) = captured
    if not np.array_equal(low_cycles, high_cycles):
        errors.append(f"ports 0 and 1 valid in different cycles: {len(low_cycles)} and {len(high_cycles)} beats")
    quiet = [int(c) for c in low_cycles if reset + STOP_SEEN_CYCLES + am.POP_TO_PORT <= c <= released]
    if quiet:
        errors.append(f"port 0 valid in cycle {quiet[0]} with channel 1 in ADC reset from cycle {reset} to {released}")

    errors += pair_runs_errors(dut, drive, lanes, (low_cycles, low, high), sets, capture_word, 4)
    if len(np.flatnonzero(np.diff(low_cycles) != 1)) != 1:
        errors.append("ports 0 and 1 did not carry exactly two runs, one before and one after the ADC reset")
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=400, timeout_unit="us", skip=SMALL)
async def test_tap_pair_partner_disabled(dut):
    """Pair mode on group 0 with channel 1 left out of CH_ENABLE: the unaligned merge, then every channel again."""
    env, drive, sets = await pair_bench(dut, 50, ch_enable=0b1101)
    realigned = []
    try:
        drive.start_capture()
        capture_word = drive.next_word
        await env.cycles(SETTLE_CYCLES)
        drive.stop_capture()
        captured = [drive.beats(c) for c in range(2)]
        realigned = await realigned_pair_errors(dut, env, drive, sets)
    finally:
        drive.stop()

    (low_cycles, low, low_user), (high_cycles, high, high_user) = captured
    errors = []
    if len(low_cycles) < SETTLE_CYCLES // 2 or not np.array_equal(low_cycles, high_cycles):
        errors.append(f"ports 0 and 1 carried {len(low_cycles)} and {len(high_cycles)} beats in {SETTLE_CYCLES} cycles, expected the same cycles")
    aligned = int(np.count_nonzero((np.concatenate([low_user, high_user]) >> 30) & 1))
    if aligned:
        errors.append(f"{aligned} beats of ports 0 and 1 carry TUSER.ALIGN with channel 1 out of CH_ENABLE")
    if not errors:
        errors += pair_runs_errors(dut, drive, env.num_lanes, (low_cycles, low, high), sets, capture_word, 64)
    errors += realigned
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=400, timeout_unit="us", skip=SMALL)
async def test_tap_pair_ramp(dut):
    """Pair mode in ramp mode with odd h. The merged ramps step by 0 and 1, so every sample has d_r = +-1."""
    env, drive = await drive_bench(dut, 52)
    lanes, shape = env.num_lanes, (env.num_ch, env.num_lanes)
    gains, taps = odd_h_set(env)
    offsets = env.rng.integers(-512, 512, shape)
    try:
        await write_set(env, offsets, gains, taps)
        await env.write(rm.REG_DP_CTRL, (1 << env.num_ch) - 1)
        boundary = await env.commit()
        await env.until(boundary + frame_cycles_of(env) + 20)
        drive.start_sysref(env.cycle() + 40)
        await lock(env, drive, align_config(lanes, pair_mode=1))
        await env.cycles(64)
        drive.start_capture()
        await env.cycles(SETTLE_CYCLES)
        drive.stop_capture()
    finally:
        drive.stop()

    (low_cycles, low, _), (high_cycles, high, _) = [drive.beats(c) for c in range(2)]
    errors = []
    count = len(low_cycles)
    if count < SETTLE_CYCLES // 2 or not np.array_equal(low_cycles, high_cycles) or np.any(np.diff(low_cycles) != 1):
        errors.append(f"ports 0 and 1 carried {count} and {len(high_cycles)} beats, or a gap, in {SETTLE_CYCLES} cycles")
    else:
        merged = np.concatenate([low, high], axis=1) & 0xFFFF
        sets = [(offsets[c], gains[c], taps[c]) for c in range(2)]

        def model(first_a, first_b, beats_wanted):
            # One beat ahead and one past the end keep the outer lanes' neighbours
            beats = []
            for first in (first_a, first_b):
                raw = (first - lanes + np.arange((beats_wanted + 2) * lanes)).reshape(beats_wanted + 2, lanes) % 4096
                zero = np.zeros(beats_wanted + 2, dtype=np.int64)
                beats.append(rm.Beats(raw, np.zeros(raw.shape, dtype=bool), np.ones(beats_wanted + 2, dtype=bool), zero.astype(bool), zero, zero))
            y = [rm.corrected_beats(beats[c], lanes, [], sets[c], partner=beats[1 - c], upper=bool(c))[0] for c in range(2)]
            return np.concatenate(rm.merge_pair(*y), axis=1)[1 : beats_wanted + 1]

        # Lane 1 of channel 0 has both neighbours in its own beat. With channel 1's ramp a steady
        # step apart, its d_r is 2 step - 1, which gives channel 0's ramp from its output.
        h = int(bandwidth.folded_tap(gains[0][1], taps[0][1]))
        starts = None
        for step in range(-32, 33):
            first_a = (int(merged[0, 2]) - 1 - h * (2 * step - 1)) % 4096
            if np.array_equal(model(first_a, (first_a + step) % 4096, 2), merged[:2]):
                starts = (first_a, (first_a + step) % 4096)
                break
        if starts is None:
            errors.append(f"no ramps of the pair within 32 of each other fit the first beats at cycle {low_cycles[0]}: {list(merged[0])}")
        else:
            expected = model(*starts, count)
            wrong = np.flatnonzero(np.any(expected != merged, axis=1))
            if len(wrong):
                b = int(wrong[0])
                errors.append(f"{len(wrong)} of {count} merged beats differ, first at cycle {low_cycles[b]}: {list(merged[b])}, expected {list(expected[b])}")
            dut._log.info(f"ramps of the pair start at {starts}, every merged sample has d_r of one")
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_tap_registers(dut):
    """TAP shadows, TAP_ACTIVE after commits, writes at the boundary, bits above 11 and the lanes the build lacks."""
    env = Env(dut, seed=47)
    await env.start(adc_released=True)
    errors = []

    for number in range(2):
        taps = env.rng.integers(TAP_MIN, TAP_MAX + 1, (env.num_ch, env.num_lanes))
        for c in range(env.num_ch):
            for k in range(env.num_lanes):
                await env.write(rm.coef_addr(rm.REG_TAP, c, k), rm.tap_word(int(taps[c, k])) | 0xA5A5A000)
        shadow = await read_taps(env, rm.REG_TAP)
        if not np.array_equal(shadow, taps & 0xFFF):
            errors.append(f"set {number}: TAP reads {shadow.tolist()}, expected {(taps & 0xFFF).tolist()}")
        before = await read_taps(env)
        await env.cycles(2 * frame_cycles_of(env))
        if not np.array_equal(await read_taps(env), before):
            errors.append(f"set {number}: TAP_ACTIVE moved without a commit")
        boundary = await env.commit()
        await env.until(boundary + frame_cycles_of(env) + 20)
        active = await read_taps(env)
        if not np.array_equal(active, taps & 0xFFF):
            errors.append(f"set {number}: TAP_ACTIVE {active.tolist()} a frame after the commit, expected {(taps & 0xFFF).tolist()}")

    # Shadow writes around the boundary of a pending commit, as for COEF
    first, last = (0, 1), (env.num_ch - 1, env.num_lanes - 1)
    boundary = await commit_clear_of_boundary(env, margin=16)
    await env.write_in(boundary - 1, rm.coef_addr(rm.REG_TAP, *first), 0x123)
    await env.until(boundary + frame_cycles_of(env) + 24)
    value = await env.read(rm.coef_addr(rm.REG_TAP_ACTIVE, *first))
    if value != 0x123:
        errors.append(f"TAP written one cycle before the boundary: TAP_ACTIVE 0x{value:03X}, expected 0x123")
    old = await env.read(rm.coef_addr(rm.REG_TAP_ACTIVE, *last))
    boundary = await commit_clear_of_boundary(env, margin=16)
    await env.write_in(boundary, rm.coef_addr(rm.REG_TAP, *last), 0x456)
    await env.until(boundary + frame_cycles_of(env) + 24)
    value = await env.read(rm.coef_addr(rm.REG_TAP_ACTIVE, *last))
    if value != old:
        errors.append(f"TAP written in the boundary cycle: TAP_ACTIVE 0x{value:03X}, expected the old 0x{old:03X}")
    boundary = await env.commit()
    await env.until(boundary + frame_cycles_of(env) + 24)
    value = await env.read(rm.coef_addr(rm.REG_TAP_ACTIVE, *last))
    if value != 0x456:
        errors.append(f"TAP written in the boundary cycle, after the next commit: TAP_ACTIVE 0x{value:03X}, expected 0x456")

    # Lanes and channels the build lacks, and writes to TAP_ACTIVE
    lacking = [(c, k) for c in range(4) for k in range(8) if c >= env.num_ch or k >= env.num_lanes]
    for base in (rm.REG_TAP, rm.REG_TAP_ACTIVE):
        for c, k in lacking[:: max(1, len(lacking) // 6)]:
            addr = rm.coef_addr(base, c, k)
            if not (await env.apb.read(addr)).error or not (await env.apb.write(addr, 5)).error:
                errors.append(f"0x{addr:04X} (channel {c} lane {k}) gave no PSLVERR")
    if not (await env.apb.write(rm.REG_TAP_ACTIVE, 5)).error:
        errors.append("write to TAP_ACTIVE[0][0] gave no PSLVERR")
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_tap_commit_while_calibrating(dut):
    """A tap committed while group 0 calibrates is not offered, and the calibration keeps the tap loaded at ENABLE."""
    lanes, num_ch, env, drive, bench = await calibration_bench(dut, 48)
    errors = []
    try:
        await bench.wait_stream()
        loaded = env.rng.integers(TAP_MIN, TAP_MAX + 1, (num_ch, lanes))
        later = env.rng.integers(TAP_MIN, TAP_MAX + 1, (num_ch, lanes))
        for c in range(num_ch):
            for k in range(lanes):
                await env.write(rm.coef_addr(rm.REG_TAP, c, k), rm.tap_word(int(loaded[c, k])))
        boundary = await env.commit()
        await env.until(boundary + frame_cycles_of(env) + 20)
        if not np.array_equal(await read_taps(env), loaded & 0xFFF):
            errors.append("TAP_ACTIVE after the commit in IDLE differs from TAP")

        # Calibration on group 0, then a new tap committed while it runs
        await bench.commit(cal_ctrl())
        await bench.run_windows(3)
        coefs_before = [await env.read(rm.coef_addr(rm.REG_COEF_ACTIVE, c, k)) for c in (0, 1) for k in range(lanes)]
        for c in range(num_ch):
            for k in range(lanes):
                await env.write(rm.coef_addr(rm.REG_TAP, c, k), rm.tap_word(int(later[c, k])))
        boundary = await env.commit()
        await env.until(boundary + frame_cycles_of(env) + 20)
        await bench.run_windows(bench.windows + 3)
        coefs_after = [await env.read(rm.coef_addr(rm.REG_COEF_ACTIVE, c, k)) for c in (0, 1) for k in range(lanes)]
        running = await read_taps(env)
        if coefs_after == coefs_before:
            errors.append("test setup: COEF_ACTIVE of group 0 did not move, so no calibrated set was seen")
        if not np.array_equal(running[:2], loaded[:2] & 0xFFF):
            errors.append(f"group 0 TAP_ACTIVE {running[:2].tolist()} while calibrating, expected the tap loaded at ENABLE {(loaded[:2] & 0xFFF).tolist()}")
        if num_ch > 2 and not np.array_equal(running[2:], later[2:] & 0xFFF):
            errors.append(f"group 1 (IDLE) TAP_ACTIVE {running[2:].tolist()}, expected the committed {(later[2:] & 0xFFF).tolist()}")

        # The commit that clears ENABLE offers the manual set again
        await bench.commit(cal_ctrl(enable=False))
        await env.cycles(frame_cycles_of(env) + 20)
        final = await read_taps(env)
        if not np.array_equal(final, later & 0xFFF):
            errors.append(f"TAP_ACTIVE {final.tolist()} after ENABLE fell, expected {(later & 0xFFF).tolist()}")
    finally:
        drive.stop()
    assert not errors, "\n".join(errors[:20])
