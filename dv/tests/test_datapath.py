"""Data path from the ADC ports to the streams in free mode, against the reference model."""

import math

import cocotb
import numpy as np
from cocotb.simtime import get_sim_time

from harness.env import Env
from model import analog
from model import rsl_model as rm
from model.align_model import POP_TO_PORT
from model.analog import TiAdc, Tone

BUILDS = ("small", "large")
TIMEOUT = 900

# A commit swaps at the first SOF beat whose TVALID cycle is at least this far after the copy cycle
SWAP_DELAY = 7

# The first word after an ADC reset is presented 7 to 12 ADC edges after adc_rst_n rises
# (written one edge later), and no exact count is promised.
FIRST_WORD_EDGES = (5, 6)


def analog_channels(env, clip=False):
    channels = []
    for c in range(env.num_ch):
        rng = np.random.default_rng(env.seed * 10 + c)
        frequency = 575e6 * env.num_lanes * float(rng.uniform(0.03, 0.45))
        amplitude = 2150.0 if clip else 1900.0
        channels.append(
            TiAdc(
                env.num_lanes,
                575e6 * env.num_lanes,
                [Tone(amplitude, frequency, float(rng.uniform(0, 2 * math.pi))), Tone(60.0, frequency * 0.37)],
                offsets=rng.uniform(-32, 32, env.num_lanes),
                gains=1 + rng.uniform(-0.02, 0.02, env.num_lanes),
                skews=rng.uniform(-2e-12, 2e-12, env.num_lanes),
                noise=1.5,
                seed=env.seed * 10 + c,
            )
        )
    return channels


def random_coefs(env):
    offsets = env.rng.integers(-512, 512, (env.num_ch, env.num_lanes))
    near = env.rng.integers(14000, 19000, (env.num_ch, env.num_lanes))
    wide = env.rng.integers(0, 65536, (env.num_ch, env.num_lanes))
    gains = np.where(env.rng.random((env.num_ch, env.num_lanes)) < 0.8, near, wide)
    return offsets, gains


async def write_coefs(env, offsets, gains):
    for c in range(env.num_ch):
        for k in range(env.num_lanes):
            await env.write(rm.coef_addr(rm.REG_COEF, c, k), rm.coef_word(int(offsets[c, k]), int(gains[c, k])))


async def commit_clear_of_boundary(env, margin=12):
    now = env.cycle()
    boundary = env.next_boundary(now + 2)
    if boundary - now < margin:
        await env.until(boundary + 1)
    return await env.commit()


def now_ps():
    return int(get_sim_time("ps"))


def add_valid_gaps(env, count, span):
    """A few ADC cycles with adc_valid low on every channel. Each one costs a word of buffer margin."""
    for c in range(env.num_ch):
        first = env.adc.edge_count[c] + 50
        env.adc.valid_gaps[c].update(int(e) for e in env.rng.integers(first, first + span, count))


class StreamCheck:
    """Compares one channel's port, cycle by cycle, with the model from a flush or reset onwards."""

    def __init__(self, env, channel, start_cycle, start_time, frame=rm.DEFAULT_FRAME, mframe=rm.DEFAULT_MFRAME, ramp=False, initial=None):
        self.env = env
        self.channel = channel
        self.start_cycle = start_cycle
        self.start_time = start_time
        self.frame = frame
        self.mframe = mframe
        self.ramp = ramp
        self.initial = initial
        self.alternatives = []
        self.errors = []

    def restart_cycle(self):
        """First port beat at or after start_cycle that follows a cycle with TVALID low."""
        observed = self.env.monitor.beats[self.channel]
        cycles = [c for c in sorted(observed) if c >= self.start_cycle]
        for cycle in cycles:
            if cycle - 1 not in observed:
                return cycle
        return None

    def first_word(self, t0, candidates):
        """Word number of the head beat, found among the words presented after the start."""
        env, lanes = self.env, self.env.num_lanes
        tdata, _ = env.monitor.beats[self.channel][t0]
        head = rm.unpack_lanes(tdata, lanes)
        if self.ramp:
            return candidates[0] if candidates else None
        unity = (np.zeros(lanes, dtype=np.int64), np.full(lanes, rm.GAIN_UNITY, dtype=np.int64))
        expected = self.initial or unity
        options = [("expected", expected), ("unity", unity)] + self.alternatives
        for label, coefs in options:
            for word in candidates[:96]:
                codes, _ = env.adc.stream(self.channel, word, 1)
                y, _ = rm.correct(codes[0], *coefs)
                if list(y) == head:
                    if coefs is not expected:
                        self.errors.append(f"channel {self.channel}: head beat carries the {label} coefficients, not the expected set")
                        self.initial = coefs
                    return word
        return None

    def run(self, last_cycle, commits=(), first_words=None, end_cycle=None):
        env, lanes, channel = self.env, self.env.num_lanes, self.channel
        t0 = self.restart_cycle()
        if t0 is None or t0 > last_cycle:
            self.errors.append(f"channel {channel}: no beat after cycle {env.local(self.start_cycle)}")
            return self.errors
        candidates = env.adc.presented[channel].written_after(self.start_time)
        word = self.first_word(t0, candidates)
        if word is None:
            self.errors.append(f"channel {channel}: head beat at cycle {env.local(t0)} matches no word presented after the start")
            return self.errors
        if first_words is not None and word not in first_words:
            self.errors.append(f"channel {channel}: stream starts at word {word}, expected one of words {first_words}")
        self.t0, self.word = t0, word

        end = last_cycle if end_cycle is None else end_cycle
        count = end - t0 + 1
        codes, ovr = env.adc.stream(channel, word, count)
        beats = rm.free_mode_beats(codes, ovr, lanes, self.frame, self.mframe, ramp=np.full(count, self.ramp))
        trace = rm.framer_trace(range(t0, t0 + count), lambda c: env.monitor.tready(channel, c), t0, end)

        swaps = self.resolve_swaps(beats, commits, t0)
        y, tuser = rm.corrected_beats(beats, lanes, swaps, self.initial)
        self.compare(y, tuser, trace, t0, end)
        self.trace, self.beats = trace, beats
        return self.errors

    def resolve_swaps(self, beats, commits, t0):
        marks = [int(m) for m in np.flatnonzero(beats.mark)]
        swaps = []
        for boundary, offsets, gains in commits:
            after = [m for m in marks if t0 + m >= boundary + SWAP_DELAY]
            if after:
                swaps.append(rm.Swap(after[0], offsets[self.channel], gains[self.channel]))
        return swaps

    def mismatches(self, y, tuser, trace, first, last, limit=1):
        observed = self.env.monitor.beats[self.channel]
        found = []
        for cycle in range(first, last + 1):
            beat = trace.visible.get(cycle)
            got = observed.get(cycle)
            if beat is None and got is None:
                continue
            if beat is None or got is None:
                found.append(f"cycle {self.env.local(cycle)}: TVALID {int(got is not None)}, expected {int(beat is not None)}")
            else:
                data = rm.pack_lanes([y[beat]])[0]
                user = int(tuser[beat])
                got_user = got[1] if got[1] & rm.TUSER_SOF else got[1] & ~rm.TUSER_LANE_MASK
                if got[0] != data or got_user != user:
                    found.append(
                        f"cycle {self.env.local(cycle)} beat {beat}: TDATA {rm.unpack_lanes(got[0], self.env.num_lanes)} "
                        f"TUSER 0x{got[1]:08X}, expected {[int(v) for v in y[beat]]} 0x{user:08X}"
                    )
            if len(found) >= limit:
                break
        return found

    def compare(self, y, tuser, trace, first, last):
        found = self.mismatches(y, tuser, trace, first, last, limit=5)
        self.errors += [f"channel {self.channel} {text}" for text in found]


async def released_stream(env, frame_cycles):
    """Release every ADC reset about half a frame after a boundary, so markers sit clear of the boundaries."""
    target = env.zero + frame_cycles // 2 - 16
    while target <= env.cycle():
        target += frame_cycles
    await env.until(target)
    start_cycle, start_time = env.cycle(), now_ps()
    env.adc.set_reset_all(True)
    return start_cycle, start_time


@cocotb.test()
async def test_model_self_check(dut):
    rm.self_check()
    analog.self_check()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_coef_swap(dut):
    env = Env(dut, seed=21)
    env.analog = analog_channels(env, clip=True)
    await env.start(adc_released=False)
    frame_cycles = env.frame_len // env.num_lanes
    for c in range(1, env.num_ch):
        env.monitor.set_ready(c, 0.97)
    start_cycle, start_time = await released_stream(env, frame_cycles)
    await env.cycles(frame_cycles)

    commits = []
    for index in range(7):
        offsets, gains = random_coefs(env)
        await write_coefs(env, offsets, gains)
        await env.cycles(int(env.rng.integers(0, frame_cycles)))
        boundary = await commit_clear_of_boundary(env)
        if index % 2 and boundary - env.cycle() > 24:
            c, k = int(env.rng.integers(0, env.num_ch)), int(env.rng.integers(0, env.num_lanes))
            offsets[c, k], gains[c, k] = -offsets[c, k], 20000
            await env.write(rm.coef_addr(rm.REG_COEF, c, k), rm.coef_word(int(offsets[c, k]), int(gains[c, k])))
        commits.append((boundary, offsets.copy(), gains.copy()))
        dut._log.info(f"commit applied in cycle {env.local(boundary)}")
        await env.until(boundary + 2)
    await env.cycles(2 * frame_cycles)
    last = env.cycle() - 1

    errors = []
    for c in range(env.num_ch):
        errors += StreamCheck(env, c, start_cycle, start_time).run(last, commits)
    offsets, gains = commits[-1][1], commits[-1][2]
    for c in range(env.num_ch):
        for k in range(env.num_lanes):
            value = await env.read(rm.coef_addr(rm.REG_COEF_ACTIVE, c, k))
            if value != rm.coef_word(int(offsets[c, k]), int(gains[c, k])):
                expected = rm.coef_word(int(offsets[c, k]), int(gains[c, k]))
                errors.append(f"COEF_ACTIVE[{c}][{k}] 0x{value:08X} after the last commit, expected 0x{expected:08X}")
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_coef_swap_any_lane(dut):
    env = Env(dut, seed=22)
    env.analog = analog_channels(env)
    await env.start(adc_released=True)
    await env.cycles(100)
    lanes = env.num_lanes
    frame = int(env.rng.integers(300 // lanes, 1024 // lanes)) * lanes + int(env.rng.integers(1, lanes))
    mframe = frame * lanes * 2
    response = await env.align_stop(frame, mframe)
    stop_cycle, stop_time = response.cycle, now_ps()
    frame_cycles = frame // lanes

    commits = []
    await env.cycles(frame_cycles)
    for _ in range(6):
        offsets, gains = random_coefs(env)
        await write_coefs(env, offsets, gains)
        await env.cycles(int(env.rng.integers(0, frame_cycles)))
        boundary = await commit_clear_of_boundary(env)
        commits.append((boundary, offsets.copy(), gains.copy()))
        await env.until(boundary + 2)
    await env.cycles(2 * frame_cycles)
    last = env.cycle() - 1

    errors = []
    lanes_seen = set()
    for c in range(env.num_ch):
        check = StreamCheck(env, c, stop_cycle + 1, stop_time, frame, mframe)
        errors += check.run(last, commits)
        if not check.errors:
            lanes_seen |= {int(check.beats.mark_lane[m]) for m in np.flatnonzero(check.beats.mark)}
    if not errors and len(lanes_seen) < min(lanes, 3):
        errors.append(f"F = {frame} put markers on lanes {sorted(lanes_seen)} only")
    assert not errors, f"F = {frame}, P = {mframe}\n" + "\n".join(errors[:20])


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_swap_delay(dut):
    env = Env(dut, seed=30)
    env.analog = analog_channels(env)
    await env.start(adc_released=True)
    await env.cycles(100)
    lanes = env.num_lanes

    # Distance from the local frame origin to the head beat after an ALIGN_STOP flush
    response = await env.align_stop(64 * lanes, 64 * lanes * 32)
    await env.cycles(80)
    head = StreamCheck(env, 0, response.cycle + 1, now_ps()).restart_cycle()
    distance = head - env.frame_origin

    # Frame lengths that put the data markers 5 to 8 cycles after the local boundaries
    errors, seen, active = [], set(), None
    for target in (5, 6, 7, 8):
        cycles = distance - target
        if cycles <= target + 2:
            errors.append(f"test setup: head beat only {distance} cycles after the frame origin")
            break
        frame, mframe = cycles * lanes, cycles * lanes * 32
        response = await env.align_stop(frame, mframe)
        stop_cycle, stop_time = response.cycle, now_ps()
        await env.cycles(60)
        offsets, gains = random_coefs(env)
        await write_coefs(env, offsets, gains)
        boundary = await env.commit()
        await env.until(boundary + 3 * cycles + 10)
        last = env.cycle() - 1
        for c in range(env.num_ch):
            initial = None if active is None else (active[0][c], active[1][c])
            check = StreamCheck(env, c, stop_cycle + 1, stop_time, frame, mframe, initial=initial)
            errors += check.run(last, [(boundary, offsets, gains)])
            if not check.errors:
                seen.add((check.t0 - boundary) % cycles)
        active = (offsets, gains)
    if not errors and not ({5, 6} & seen and {7, 8} & seen):
        errors.append(f"test setup: markers came {sorted(seen)} cycles after the copy cycle, not on both sides of {SWAP_DELAY}")
    dut._log.info(f"markers came {sorted(seen)} cycles after the copy cycle")
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_random_tready_drops(dut):
    env = Env(dut, seed=23)
    await env.start(adc_released=False)
    frame_cycles = env.frame_len // env.num_lanes
    densities = [0.5, 0.9, 0.15, 0.75]
    for c in range(env.num_ch):
        env.monitor.set_ready(c, densities[c])
    if env.num_ch > 2:
        env.monitor.set_ready(3, lambda cycle: (cycle // 37) % 3 != 0)
    start_cycle, start_time = await released_stream(env, frame_cycles)
    add_valid_gaps(env, 3, 2500)
    await env.cycles(3000)
    for c in range(env.num_ch):
        env.monitor.set_ready(c, 1.0)
    await env.cycles(20)
    last = env.cycle() - 1

    errors = []
    status = await env.read(rm.REG_CH_IRQ_STATUS)
    for c in range(env.num_ch):
        check = StreamCheck(env, c, start_cycle, start_time)
        errors += check.run(last)
        if check.errors:
            continue
        dropped = len(check.trace.dropped)
        count = await env.read(rm.REG_DROP_COUNT + 4 * c)
        if count != dropped:
            errors.append(f"DROP_COUNT[{c}] = {count}, model {dropped}")
        if bool((status >> (8 * c + rm.CH_IRQ_DROP)) & 1) != (dropped > 0):
            errors.append(f"CH_IRQ_DROP[{c}] = {(status >> (8 * c + rm.CH_IRQ_DROP)) & 1} with {dropped} drops")
        if (status >> (8 * c)) & ((1 << rm.CH_IRQ_SLIP) | (1 << rm.CH_IRQ_OVERFLOW) | (1 << rm.CH_IRQ_UNDERFLOW)):
            errors.append(f"channel {c}: unexpected CH_IRQ_STATUS bits 0x{(status >> (8 * c)) & 0xFF:02X}")
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_ramp(dut):
    env = Env(dut, seed=24)
    env.analog = analog_channels(env, clip=True)
    await env.start(adc_released=False)
    lanes = env.num_lanes
    frame_cycles = env.frame_len // lanes
    await env.write(rm.REG_DP_CTRL, (1 << env.num_ch) - 1)
    boundary = await env.commit()
    await env.until(boundary + 4)
    for c in range(env.num_ch):
        env.monitor.set_ready(c, 0.8)
    start_cycle, start_time = await released_stream(env, frame_cycles)
    add_valid_gaps(env, 3, 4000)
    await env.cycles(2 * rm.DEFAULT_MFRAME // lanes + 200)
    last = env.cycle() - 1

    errors = []
    for c in range(env.num_ch):
        errors += StreamCheck(env, c, start_cycle, start_time, ramp=True).run(last)

    # Flush with F not a multiple of L, the ramp restarts from 0 with markers on every lane
    for c in range(env.num_ch):
        env.monitor.set_ready(c, 1.0)
    frame = 1024 - 1
    mframe = frame * lanes
    response = await env.align_stop(frame, mframe)
    stop_cycle, stop_time = response.cycle, now_ps()
    await env.cycles(60)
    for c in range(env.num_ch):
        env.monitor.set_ready(c, 0.9)
    await env.cycles(mframe // lanes + 100)
    last = env.cycle() - 1
    for c in range(env.num_ch):
        errors += StreamCheck(env, c, stop_cycle + 1, stop_time, frame, mframe, ramp=True).run(last)
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_core_reset_mid_traffic(dut):
    env = Env(dut, seed=25)
    await env.start(adc_released=True)
    for c in range(env.num_ch):
        env.monitor.set_ready(c, 0.7)
    await env.cycles(400)
    reset_start = env.cycle()
    await env.reset_core(10)
    restart_cycle, restart_time = env.cycle(), now_ps()
    await env.cycles(1200)
    for c in range(env.num_ch):
        env.monitor.set_ready(c, 1.0)
    await env.cycles(10)
    last = env.cycle() - 1

    errors = []
    for c in range(env.num_ch):
        early = env.monitor.valid_cycles(c, restart_cycle, restart_cycle + 2)
        if early:
            errors.append(f"channel {c}: TVALID high in cycle {env.local(early[0])}, right after the core reset")
        errors += StreamCheck(env, c, env.reset_windows[0][1], 0).run(last, end_cycle=reset_start)
        # Words presented in the first cycle after the reset are not written
        check = StreamCheck(env, c, restart_cycle, restart_time + env.period)
        errors += check.run(last)
        if not check.errors:
            count = await env.read(rm.REG_DROP_COUNT + 4 * c)
            if count != len(check.trace.dropped):
                errors.append(f"DROP_COUNT[{c}] = {count} after the core reset, model {len(check.trace.dropped)}")
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_adc_reset_one_channel(dut):
    env = Env(dut, seed=26)
    await env.start(adc_released=True)
    channel = int(env.rng.integers(0, env.num_ch))
    for c in range(env.num_ch):
        env.monitor.set_ready(c, 1.0 if c == channel else 0.9)
    begin = env.cycle()
    await env.cycles(300)

    # Reset one ADC domain in mid-traffic, the others carry on
    reset_cycle = env.cycle()
    env.adc.set_reset(channel, False)
    await env.cycles(int(env.rng.integers(60, 200)))
    release_time = now_ps()
    env.adc.set_reset(channel, True)
    release_cycle = env.cycle()
    await env.cycles(600)
    last = env.cycle() - 1

    errors = []
    rise = env.adc.reset_rises[channel][-1]
    first, final = FIRST_WORD_EDGES
    allowed = env.adc.presented[channel].between(rise + (4 * first - 3) * env.period // 4, rise + (4 * final - 1) * env.period // 4)
    for c in range(env.num_ch):
        if c != channel:
            errors += StreamCheck(env, c, begin, 0).run(last)
            continue
        errors += StreamCheck(env, c, begin, 0).run(reset_cycle + 40, end_cycle=reset_cycle)
        quiet = env.monitor.valid_cycles(c, reset_cycle + 30, release_cycle)
        if quiet:
            errors.append(f"channel {c}: TVALID high in cycle {env.local(quiet[0])} with its ADC held in reset")
        check = StreamCheck(env, c, release_cycle, release_time)
        errors += check.run(last, first_words=allowed)
        if hasattr(check, "word"):
            log = env.adc.presented[c]
            edge = next((round((t - rise) / env.period + 0.5) for t, w in zip(log.times, log.words) if w == check.word), None)
            dut._log.info(f"channel {c}: first word after the ADC reset was presented at ADC edge {edge} after adc_rst_n rose")
    assert not errors, f"channel {channel} reset\n" + "\n".join(errors[:20])


def occupancy_bounds(env, check):
    """Marker occupancy in samples that the buffer path allows, per marker beat, as (beat, pop cycle, low, high).

    A word registered at the pins at e0 can be popped from the first core cycle that starts
    2 + phi cycles after e0, or one cycle later when the synchronizer resolves late.
    """
    log = env.adc.presented[check.channel]
    times = np.array([t for t, w in zip(log.times, log.words) if w >= check.word], dtype=np.int64)
    result = []
    for beat in np.flatnonzero(check.beats.mark):
        pop = check.t0 + int(beat) - POP_TO_PORT
        high = int(np.count_nonzero(times < env.edge_time(pop - 2))) - int(beat)
        low = int(np.count_nonzero(times < env.edge_time(pop - 3))) - int(beat)
        result.append((int(beat), pop, low * env.num_lanes, high * env.num_lanes))
    return result


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_skew_monitor(dut):
    env = Env(dut, seed=28)
    lanes = env.num_lanes
    drifting = int(env.rng.integers(0, env.num_ch))
    env.adc.drift[drifting] = 0.0
    await env.start(adc_released=True)
    await env.cycles(50)

    # Window of 8 frames of 16L samples, occupancy alarm below 6 or above 11 words
    window = 8
    occ_low, occ_high = 6 * lanes, 11 * lanes
    await env.write(rm.REG_SKEW_CTRL, window | (16 << 16))
    await env.write(rm.REG_SKEW_WINDOW, occ_low | (occ_high << 8))
    boundary = await env.commit()
    await env.until(boundary + 4)
    frame = 16 * lanes
    response = await env.align_stop(frame, 4 * frame)
    stop_cycle, stop_time = response.cycle, now_ps()
    await env.cycles(300)

    # One channel's ADC clock runs 3 ps per cycle slow, so its buffer loses a word every 580 cycles
    env.adc.rate[drifting] = 3
    reads = []
    end = env.cycle() + 2600
    while env.cycle() < end:
        await env.cycles(40)
        stats = [await env.apb.read(rm.REG_SKEW_STAT + 4 * c) for c in range(env.num_ch)]
        status = await env.read(rm.REG_CH_IRQ_STATUS)
        if status:
            await env.write(rm.REG_CH_IRQ_STATUS, status)
        reads.append((stats, status))
    env.adc.rate[drifting] = 0
    last = env.cycle() - 1

    errors = []
    for c in range(env.num_ch):
        check = StreamCheck(env, c, stop_cycle + 1, stop_time, frame, 4 * frame)
        errors += check.run(last)
        if check.errors:
            continue
        markers = occupancy_bounds(env, check)
        windows = [markers[k : k + window] for k in range(0, len(markers) - window + 1, window)]
        summary = [
            (w[-1][1], min(m[2] for m in w), min(m[3] for m in w), max(m[2] for m in w), max(m[3] for m in w)) for w in windows
        ]
        alarm_first = next((end for end, _, min_high, max_low, _ in summary if min_high < occ_low or max_low > occ_high), None)
        maybe_first = next((end for end, min_low, _, _, max_high in summary if min_low < occ_low or max_high > occ_high), None)
        drift_seen = []
        for stats, status in reads:
            response = stats[c]
            value, cycle = response.data, response.cycle
            minimum, maximum, lock_ref, latest = value & 0xFF, (value >> 8) & 0xFF, (value >> 16) & 0xFF, value >> 24
            if lock_ref:
                errors.append(f"channel {c} cycle {env.local(cycle)}: LOCK_REF {lock_ref} without a lock")
            settled = [m for m in markers if m[1] <= cycle - 6]
            options = settled[-1:] + [m for m in markers if cycle - 6 < m[1] <= cycle]
            if options and not any(low <= latest <= high for _, _, low, high in options):
                ranges = ", ".join(f"{low}..{high}" for _, _, low, high in options)
                errors.append(f"channel {c} cycle {env.local(cycle)}: SKEW_STAT.LAST {latest}, expected within {ranges}")
            done = [w for w in summary if w[0] + 3 <= cycle - 2]
            options = done[-1:] + [w for w in summary if cycle - 2 < w[0] + 3 <= cycle]
            if options and not any(min_low <= minimum <= min_high and max_low <= maximum <= max_high for _, min_low, min_high, max_low, max_high in options):
                ranges = ", ".join(f"MIN {a}..{b} MAX {d}..{e}" for _, a, b, d, e in options)
                errors.append(f"channel {c} cycle {env.local(cycle)}: SKEW_STAT MIN {minimum} MAX {maximum}, expected {ranges}")
            if (status >> (8 * c + rm.CH_IRQ_DRIFT)) & 1:
                drift_seen.append(cycle)
        if drift_seen and (maybe_first is None or drift_seen[0] < maybe_first + 3):
            errors.append(f"channel {c}: CH_IRQ_DRIFT read in cycle {env.local(drift_seen[0])} before any window could leave OCC_LOW..OCC_HIGH")
        if alarm_first is not None and not [cycle for cycle in drift_seen if cycle > alarm_first + 3]:
            errors.append(f"channel {c}: no CH_IRQ_DRIFT after the window ending in cycle {env.local(alarm_first)} left OCC_LOW..OCC_HIGH")
        if c == drifting and alarm_first is None:
            errors.append(f"test setup: the drift on channel {c} never left the window")
        if c != drifting and maybe_first is not None:
            errors.append(f"test setup: the steady channel {c} came near OCC_LOW or OCC_HIGH")
        dut._log.info(f"channel {c}: first alarm window ends in cycle {None if alarm_first is None else env.local(alarm_first)}, DRIFT read {len(drift_seen)} times")
    assert not errors, f"drifting channel {drifting}\n" + "\n".join(errors[:20])


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_overflow_slip(dut):
    env = Env(dut, seed=29)
    fast = int(env.rng.integers(0, env.num_ch))
    env.adc.drift[fast] = 0.0
    await env.start(adc_released=True)
    await env.cycles(300)
    await env.write(rm.REG_CH_IRQ_STATUS, 0xFFFFFFFF)

    # A fast ADC clock fills the buffer, and the words it then drops move the markers
    env.adc.rate[fast] = -12
    await env.cycles(2000)
    env.adc.rate[fast] = 0
    status = await env.read(rm.REG_CH_IRQ_STATUS)
    errors = []
    for c in range(env.num_ch):
        bits = (status >> (8 * c)) & 0xFF
        expected = (1 << rm.CH_IRQ_OVERFLOW) | (1 << rm.CH_IRQ_SLIP) if c == fast else 0
        if bits != expected:
            errors.append(f"channel {c}: CH_IRQ_STATUS bits 0x{bits:02X} after the disturbance, expected 0x{expected:02X}")

    # Once the clock is back in step, the read side runs on the new frame position without further slips
    await env.cycles(20)
    await env.write(rm.REG_CH_IRQ_STATUS, 0xFFFFFFFF)
    await env.cycles(3 * env.frame_len // env.num_lanes)
    status = await env.read(rm.REG_CH_IRQ_STATUS)
    if status:
        errors.append(f"CH_IRQ_STATUS 0x{status:08X} three frames after the ADC clock settled")
    beats = [env.monitor.beats[fast][cycle][1] for cycle in env.monitor.valid_cycles(fast, env.cycle() - 2 * env.frame_len // env.num_lanes)]
    starts = [user for user in beats if user & rm.TUSER_SOF]
    indexes = [user & rm.TUSER_INDEX_MASK for user in beats]
    if any((b - a) % rm.DEFAULT_MFRAME != env.num_lanes for a, b in zip(indexes, indexes[1:])):
        errors.append(f"channel {fast}: INDEX does not advance by L per beat after the slip")
    if len(starts) < 1:
        errors.append(f"channel {fast}: no SOF in the two frames after the slip")
    assert not errors, f"fast channel {fast}\n" + "\n".join(errors)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_offer_while_channel_stopped(dut):
    env = Env(dut, seed=27)
    await env.start(adc_released=True)
    channel = env.num_ch - 1
    await env.cycles(200)

    # Two commits go by while one channel is held in ADC reset; the later set must win there
    env.adc.set_reset(channel, False)
    commits = []
    for _ in range(2):
        offsets = env.rng.integers(-512, 512, (env.num_ch, env.num_lanes))
        gains = rm.GAIN_UNITY + env.rng.integers(-300, 300, (env.num_ch, env.num_lanes))
        await write_coefs(env, offsets, gains)
        boundary = await commit_clear_of_boundary(env, margin=40)
        commits.append((boundary, offsets.copy(), gains.copy()))
        await env.until(boundary + 2)
    await env.cycles(20)
    release_time = now_ps()
    env.adc.set_reset(channel, True)
    release_cycle = env.cycle()
    await env.cycles(400)
    last = env.cycle() - 1

    final = commits[-1]
    check = StreamCheck(env, channel, release_cycle, release_time, initial=(final[1][channel], final[2][channel]))
    check.alternatives = [("first commit's", (commits[0][1][channel], commits[0][2][channel]))]
    errors = check.run(last)
    assert not errors, "\n".join(errors[:20])
