"""Tap coefficient registers, their commit collisions, swaps and resets at the top level."""

import math
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.simtime import get_sim_time
from cocotb.triggers import ReadOnly, RisingEdge

from harness.env import Env
from model import rsl_model as rm
from model.analog import TiAdc, Tone

BUILDS = ("small", "large")
TIMEOUT = 900

TAP_BITS = 12
TAP_MASK = (1 << TAP_BITS) - 1
MAX_CH, MAX_LANES = 4, 8

# A commit swaps at the first SOF beat whose TVALID cycle is at least this far after the copy cycle
SWAP_DELAY = 7

# Cycles after a copy by which every channel has taken the set at a marker
SETTLE_AFTER_COPY = 24


def now_ps():
    return int(get_sim_time("ps"))


def tap_addr(base, channel, lane):
    return base + 4 * (8 * channel + lane)


def tap_word(tap):
    return int(tap) & TAP_MASK


@dataclass
class CoefSet:
    """Offsets, gains and taps of every channel and lane, as (C, L) arrays."""

    offsets: np.ndarray
    gains: np.ndarray
    taps: np.ndarray

    @classmethod
    def reset(cls, env):
        shape = (env.num_ch, env.num_lanes)
        return cls(np.zeros(shape, dtype=np.int64), np.full(shape, rm.GAIN_UNITY, dtype=np.int64), np.zeros(shape, dtype=np.int64))

    def copy(self):
        return CoefSet(self.offsets.copy(), self.gains.copy(), self.taps.copy())

    def channel(self, c):
        return self.offsets[c], self.gains[c], self.taps[c]


def random_set(env, tap_share=1.0, wide_gain=0.2):
    shape = (env.num_ch, env.num_lanes)
    offsets = env.rng.integers(-512, 512, shape)
    gains = np.where(env.rng.random(shape) < wide_gain, env.rng.integers(0, 65536, shape), env.rng.integers(13000, 20000, shape))
    taps = np.where(env.rng.random(shape) < tap_share, env.rng.integers(-2048, 2048, shape), 0)
    return CoefSet(offsets.astype(np.int64), gains.astype(np.int64), taps.astype(np.int64))


def tone_channels(env):
    """High tones with noise, so the second differences run to thousands of LSB."""
    channels = []
    for c in range(env.num_ch):
        rng = np.random.default_rng(env.seed * 10 + c)
        rate = 575e6 * env.num_lanes
        channels.append(
            TiAdc(
                env.num_lanes,
                rate,
                [Tone(1500.0, rate * float(rng.uniform(0.3, 0.47)), float(rng.uniform(0, 2 * math.pi))), Tone(300.0, rate * 0.11)],
                offsets=rng.uniform(-20, 20, env.num_lanes),
                noise=4.0,
                seed=env.seed * 10 + c,
            )
        )
    return channels


# Expected output


def folded_tap(gains, taps):
    return (np.asarray(gains, dtype=np.int64) * np.asarray(taps, dtype=np.int64) + (1 << 13)) >> 14


def corrected_run(samples, ramp, offsets, gains, taps, next_lane0=None):
    """Outputs of one run of linked beats, every array (beats, L) and per sample.

    next_lane0 is lane 0 of the beat that follows the run when that beat is linked, None when the
    run ends there. Returns (outputs, saturated).
    """
    x = np.asarray(samples, dtype=np.int64).reshape(-1)
    count = len(x)
    d = np.zeros(count, dtype=np.int64)
    d[1:-1] = x[:-2] - 2 * x[1:-1] + x[2:]
    if next_lane0 is not None and count > 1:
        d[-1] = x[-2] - 2 * x[-1] + int(next_lane0)
    shape = np.shape(samples)
    d = d.reshape(shape)
    x = x.reshape(shape)
    h = folded_tap(gains, taps)

    plain = (4 * x - offsets) * gains
    z = ((plain << 2) + h * d + (1 << 13)) >> 14
    saturated = (z < rm.OUT_MIN) | (z > rm.OUT_MAX)
    z = np.clip(z, rm.OUT_MIN, rm.OUT_MAX)

    # Ramp beats skip offset and gain and add the whole tap product, so an odd h shows every nonzero d
    d_ramp = ((d + 2048) & 0xFFF) - 2048
    ramp_out = (x + h * d_ramp) & 0xFFF
    ramp = np.asarray(ramp, dtype=bool)[:, None]
    return np.where(ramp, ramp_out, z), saturated & ~ramp


def sets_per_sample(beats, lanes, swaps, initial):
    """Offset, gain and tap of every sample. Swaps are (beat, offsets, gains, taps) in commit order."""
    count = len(beats)
    arrays = [np.empty((count, lanes), dtype=np.int64) for _ in range(3)]
    for array, value in zip(arrays, initial):
        array[:] = value
    lane = np.arange(lanes)
    for beat, *values in sorted(swaps, key=lambda item: item[0]):
        at = lane >= beats.mark_lane[beat]
        for array, value in zip(arrays, values):
            array[beat, at] = value[at]
            array[beat + 1 :] = value
    return arrays


class TapStream:
    """One channel's port against the expected outputs, over one run of beats from a restart."""

    def __init__(self, env, channel, start_cycle, start_time, frame=rm.DEFAULT_FRAME, mframe=rm.DEFAULT_MFRAME, ramp=False):
        self.env = env
        self.channel = channel
        self.start_cycle = start_cycle
        self.start_time = start_time
        self.frame = frame
        self.mframe = mframe
        self.ramp = ramp
        self.errors = []
        self.t0 = None

    def restart_cycle(self):
        observed = self.env.monitor.beats[self.channel]
        for cycle in sorted(c for c in observed if c >= self.start_cycle):
            if cycle - 1 not in observed:
                return cycle
        return None

    def last_of_run(self, t0, limit):
        observed = self.env.monitor.beats[self.channel]
        cycle = t0
        while cycle + 1 <= limit and cycle + 1 in observed:
            cycle += 1
        return cycle

    def expected(self, word, count, commits, closed):
        env, lanes, c = self.env, self.env.num_lanes, self.channel
        codes, ovr = env.adc.stream(c, word, count + 1)
        beats = rm.free_mode_beats(codes, ovr, lanes, self.frame, self.mframe, ramp=np.full(count + 1, self.ramp))
        marks = [int(m) for m in np.flatnonzero(beats.mark[:count])]
        swaps, self.swap_cycles = [], []
        for copy_cycle, coefs in commits:
            after = [m for m in marks if self.t0 + m >= copy_cycle + SWAP_DELAY]
            if after:
                swaps.append((after[0], *coefs.channel(c)))
                self.swap_cycles.append((copy_cycle, self.t0 + after[0]))
        initial = CoefSet.reset(env).channel(c)
        offsets, gains, taps = sets_per_sample(beats, lanes, swaps, initial)
        following = None if closed else beats.samples[count, 0]
        y, saturated = corrected_run(beats.samples[:count], beats.ramp[:count], offsets[:count], gains[:count], taps[:count], following)
        over = beats.ovr[:count].any(axis=1) | saturated.any(axis=1)
        tuser = (
            (beats.index[:count] & rm.TUSER_INDEX_MASK)
            | np.where(beats.mark[:count], (beats.mark_lane[:count] << rm.TUSER_LANE_LSB) | rm.TUSER_SOF, 0)
            | np.where(over, rm.TUSER_OVR, 0)
        )
        self.beats, self.swaps = beats, swaps
        return y, tuser

    def run(self, last_cycle, commits=(), closed=False, end_cycle=None):
        """Checks from the restart to end_cycle, or to the end of the run when closed."""
        env, c = self.env, self.channel
        observed = env.monitor.beats[c]
        self.t0 = t0 = self.restart_cycle()
        if t0 is None or t0 > last_cycle:
            self.errors.append(f"channel {c}: no beat after cycle {env.local(self.start_cycle)}")
            return self.errors
        end = self.last_of_run(t0, last_cycle) if closed else (last_cycle if end_cycle is None else end_cycle)
        count = end - t0 + 1

        head = rm.unpack_lanes(observed[t0][0], env.num_lanes)
        candidates = env.adc.presented[c].written_after(self.start_time)[:96]
        self.word = None
        for word in candidates:
            y, tuser = self.expected(word, min(count, 2), commits, closed and count <= 2)
            if [int(v) for v in y[0]] == head:
                self.word = word
                break
        if self.word is None:
            self.errors.append(f"channel {c}: head beat {head} at cycle {env.local(t0)} matches no word presented after the start")
            return self.errors

        y, tuser = self.expected(self.word, count, commits, closed)
        found = 0
        for beat in range(count):
            cycle = t0 + beat
            got = observed.get(cycle)
            if got is None:
                self.errors.append(f"channel {c}: TVALID low in cycle {env.local(cycle)} inside the run from {env.local(t0)}")
                found += 1
            else:
                user = int(tuser[beat])
                got_user = got[1] if got[1] & rm.TUSER_SOF else got[1] & ~rm.TUSER_LANE_MASK
                if got[0] != rm.pack_lanes([y[beat]])[0] or got_user != user:
                    self.errors.append(
                        f"channel {c} cycle {env.local(cycle)} beat {beat}: TDATA {rm.unpack_lanes(got[0], env.num_lanes)} "
                        f"TUSER 0x{got[1]:08X}, expected {[int(v) for v in y[beat]]} 0x{user:08X}"
                    )
                    found += 1
            if found >= 5:
                break
        self.end = end
        return self.errors


# Register access


class TapRegs:
    """Shadow writes with their completion cycles, to tell which ones a copy takes."""

    def __init__(self, env):
        self.env = env
        self.log = []

    async def write_set(self, coefs, taps_only=False):
        env = self.env
        for c in range(env.num_ch):
            for k in range(env.num_lanes):
                if not taps_only:
                    await self.write_coef(c, k, int(coefs.offsets[c, k]), int(coefs.gains[c, k]))
                await self.write_tap(c, k, int(coefs.taps[c, k]))

    async def write_coef(self, c, k, offset, gain):
        response = await self.env.write(rm.coef_addr(rm.REG_COEF, c, k), rm.coef_word(offset, gain))
        self.log.append((response.cycle, "coef", c, k, (offset, gain)))

    async def write_tap(self, c, k, tap, cycle=None):
        addr = tap_addr(rm.REG_TAP, c, k)
        response = await (self.env.write(addr, tap_word(tap)) if cycle is None else self.env.write_in(cycle, addr, tap_word(tap)))
        self.log.append((response.cycle, "tap", c, k, tap))

    def at_copy(self, copy_cycle):
        """The shadow as it stands at the start of the copy cycle."""
        coefs = CoefSet.reset(self.env)
        for cycle, kind, c, k, value in self.log:
            if cycle >= copy_cycle:
                continue
            if kind == "coef":
                coefs.offsets[c, k], coefs.gains[c, k] = value
            else:
                coefs.taps[c, k] = value
        return coefs

    def clear(self):
        self.log = []


async def read_taps(env, base):
    values = np.zeros((env.num_ch, env.num_lanes), dtype=np.int64)
    for c in range(env.num_ch):
        for k in range(env.num_lanes):
            values[c, k] = await env.read(tap_addr(base, c, k))
    return values


def compare_taps(label, got, taps, errors):
    expected = np.asarray(taps, dtype=np.int64) & TAP_MASK
    for c, k in zip(*np.nonzero(got != expected)):
        errors.append(f"{label}: [{c}][{k}] reads 0x{int(got[c, k]):03X}, expected 0x{int(expected[c, k]):03X}")


async def check_active(env, label, coefs, errors):
    compare_taps(f"{label} TAP_ACTIVE", await read_taps(env, rm.REG_TAP_ACTIVE), coefs.taps, errors)
    for c in range(env.num_ch):
        for k in range(env.num_lanes):
            value = await env.read(rm.coef_addr(rm.REG_COEF_ACTIVE, c, k))
            expected = rm.coef_word(int(coefs.offsets[c, k]), int(coefs.gains[c, k]))
            if value != expected:
                errors.append(f"{label} COEF_ACTIVE[{c}][{k}] 0x{value:08X}, expected 0x{expected:08X}")


async def first_high(env, signal, last):
    seen = None
    while env.cycle() < last:
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        if int(signal.value):
            seen = env.cycle()
            break
    await RisingEdge(env.dut.clk)
    return seen


async def safe_commit(env, margin=16):
    now = env.cycle()
    boundary = env.next_boundary(now + 2)
    if boundary - now < margin:
        await env.until(boundary + 1)
    return await env.commit()


async def start_stream(dut, seed, frame=rm.DEFAULT_FRAME, mframe=None):
    """Traffic from tones on every channel, with a flush that restarts every stream in free mode."""
    env = Env(dut, seed=seed)
    env.analog = tone_channels(env)
    await env.start(adc_released=True)
    await env.cycles(100)
    start_cycle, start_time = await restart(env, frame, mframe)
    return env, start_cycle, start_time


async def restart(env, frame, mframe=None):
    env.mframe_len = mframe or frame * env.num_lanes * 2
    response = await env.align_stop(frame, env.mframe_len)
    return response.cycle + 1, now_ps()


def stream(env, channel, start_cycle, start_time, ramp=False):
    return TapStream(env, channel, start_cycle, start_time, env.frame_len, getattr(env, "mframe_len", rm.DEFAULT_MFRAME), ramp)


def check_streams(env, start_cycle, start_time, last, commits, channels=None):
    errors = []
    for c in range(env.num_ch) if channels is None else channels:
        errors += stream(env, c, start_cycle, start_time).run(last, commits)
    return errors


async def settle(env, copy_cycle):
    """Wait until every running channel has passed a marker after the copy."""
    await env.until(max(env.cycle() + 1, copy_cycle + env.frame_len // env.num_lanes + SETTLE_AFTER_COPY))


async def commit_set(env, regs, coefs, commits, taps_only=False):
    await regs.write_set(coefs, taps_only)
    copy = await safe_commit(env)
    commits.append((copy, regs.at_copy(copy)))
    return copy


# Tests


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_tap_registers(dut):
    env = Env(dut, seed=61)
    env.analog = tone_channels(env)
    await env.start(adc_released=True)
    errors = []

    # Reset values
    compare_taps("reset TAP", await read_taps(env, rm.REG_TAP), 0, errors)
    compare_taps("reset TAP_ACTIVE", await read_taps(env, rm.REG_TAP_ACTIVE), 0, errors)

    # Shadow read-back
    patterns = env.rng.integers(0, 1 << 32, (env.num_ch, env.num_lanes))
    for c in range(env.num_ch):
        for k in range(env.num_lanes):
            await env.write(tap_addr(rm.REG_TAP, c, k), int(patterns[c, k]))
    compare_taps("TAP read-back", await read_taps(env, rm.REG_TAP), patterns, errors)

    # Byte strobes
    value = int(patterns[0, 1]) & TAP_MASK
    for strobe, data in ((0b0001, 0x5A5A5A5A), (0b0010, 0xA5A5A5A5), (0b1100, 0xFFFFFFFF), (0b0011, 0x00000800)):
        await env.write(tap_addr(rm.REG_TAP, 0, 1), data, strobe)
        mask = sum(0xFF << (8 * b) for b in range(4) if (strobe >> b) & 1)
        value = ((value & ~mask) | (data & mask)) & TAP_MASK
        got = await env.read(tap_addr(rm.REG_TAP, 0, 1))
        if got != value:
            errors.append(f"TAP[0][1] strobe {strobe:04b} data 0x{data:08X}: read 0x{got:08X}, expected 0x{value:08X}")
    patterns[0, 1] = value

    # Missing lanes and read-only writes
    for c in range(MAX_CH):
        for k in range(MAX_LANES):
            built = c < env.num_ch and k < env.num_lanes
            for base, name in ((rm.REG_TAP, "TAP"), (rm.REG_TAP_ACTIVE, "TAP_ACTIVE")):
                addr = tap_addr(base, c, k)
                read = await env.apb.read(addr)
                write = await env.apb.write(addr, 0x00000ABC)
                if read.error == built:
                    errors.append(f"{name}[{c}][{k}] 0x{addr:03X}: read PSLVERR {int(read.error)}, built {int(built)}")
                if not write.error and (not built or base == rm.REG_TAP_ACTIVE):
                    errors.append(f"{name}[{c}][{k}] 0x{addr:03X}: write without PSLVERR")
                if built and base == rm.REG_TAP:
                    if write.error:
                        errors.append(f"TAP[{c}][{k}] 0x{addr:03X}: write with PSLVERR")
                    await env.write(addr, int(patterns[c, k]))
    compare_taps("TAP after the unmapped and read-only writes", await read_taps(env, rm.REG_TAP), patterns, errors)
    compare_taps("TAP_ACTIVE without a commit", await read_taps(env, rm.REG_TAP_ACTIVE), 0, errors)

    # Commit of the taps alone
    await env.cycles(3 * env.frame_len // env.num_lanes)
    compare_taps("TAP_ACTIVE three frames on without a commit", await read_taps(env, rm.REG_TAP_ACTIVE), 0, errors)
    boundary = await safe_commit(env)
    await env.until(boundary + env.frame_len // env.num_lanes + SETTLE_AFTER_COPY)
    expected = CoefSet.reset(env)
    expected.taps = ((patterns & TAP_MASK) ^ 0x800) - 0x800
    await check_active(env, "after a commit", expected, errors)
    if (await env.read(rm.REG_STATUS)) & 1:
        errors.append("COMMIT_PENDING still set a frame after the copy")
    await env.cycles(2 * env.frame_len // env.num_lanes)
    last = env.cycle() - 1
    for c in range(env.num_ch):
        errors += TapStream(env, c, env.zero, 0).run(last, [(boundary, expected)])
    assert not errors, "\n".join(errors[:40])


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_tap_commit_collisions(dut):
    env, start_cycle, start_time = await start_stream(dut, 62)
    frame_cycles = env.frame_len // env.num_lanes
    regs = TapRegs(env)
    commits, errors = [], []
    done = 1 << rm.IRQ_COMMIT_DONE
    await env.write(rm.REG_IRQ_ENABLE, done)
    near = (0, 1 % env.num_lanes)
    far = (env.num_ch - 1, env.num_lanes - 1)

    async def expect_irq(copy, label):
        seen = await first_high(env, dut.irq, copy + 8)
        if seen != copy + 2:
            errors.append(f"{label}: irq in cycle {None if seen is None else env.local(seen)}, expected {env.local(copy + 2)}")

    async def expect_taps(label, lanes, active):
        for c, k in lanes:
            value = await env.read(tap_addr(rm.REG_TAP_ACTIVE, c, k))
            if value != tap_word(active.taps[c, k]):
                errors.append(f"{label}: TAP_ACTIVE[{c}][{k}] 0x{value:03X}, expected 0x{tap_word(active.taps[c, k]):03X}")

    def new_tap():
        return int(env.rng.integers(-2048, 2048))

    # Plain commit
    await env.cycles(frame_cycles)
    await regs.write_set(random_set(env))
    when = env.cycle() + 20 + int(env.rng.integers(0, frame_cycles))
    await env.write_in(when, rm.REG_CMD, rm.CMD_COMMIT)
    copy = env.next_boundary(when)
    commits.append((copy, regs.at_copy(copy)))
    await expect_irq(copy, "plain commit")
    await settle(env, copy)
    await check_active(env, "plain commit", commits[-1][1], errors)
    await env.write(rm.REG_IRQ_STATUS, done)

    # COMMIT in a boundary cycle, TAP written while pending
    await regs.write_set(random_set(env), taps_only=True)
    boundary = env.next_boundary(env.cycle() + 10)
    await env.write_in(boundary, rm.REG_CMD, rm.CMD_COMMIT)
    if not (await env.read(rm.REG_STATUS)) & 1:
        errors.append("COMMIT written in the boundary cycle: COMMIT_PENDING clear")
    await env.until(boundary + frame_cycles // 2)
    await regs.write_tap(*far, new_tap())
    await expect_taps("COMMIT written in the boundary cycle, before the next boundary", (near, far), commits[-1][1])
    copy = env.next_boundary(boundary)
    commits.append((copy, regs.at_copy(copy)))
    await expect_irq(copy, "COMMIT written in the boundary cycle")
    await settle(env, copy)
    await check_active(env, "COMMIT written in the boundary cycle", commits[-1][1], errors)
    await env.write(rm.REG_IRQ_STATUS, done)

    # COMMIT one cycle before a boundary
    await regs.write_set(random_set(env), taps_only=True)
    copy = env.next_boundary(env.cycle() + 10)
    await env.write_in(copy - 1, rm.REG_CMD, rm.CMD_COMMIT)
    commits.append((copy, regs.at_copy(copy)))
    await expect_irq(copy, "COMMIT one cycle before a boundary")
    await settle(env, copy)
    await expect_taps("COMMIT one cycle before a boundary", (near, far), commits[-1][1])
    await env.write(rm.REG_IRQ_STATUS, done)

    # TAP write one cycle before the copy
    copy = await safe_commit(env)
    await regs.write_tap(*near, new_tap(), cycle=copy - 1)
    commits.append((copy, regs.at_copy(copy)))
    await settle(env, copy)
    await expect_taps("TAP written one cycle before the copy", (near,), commits[-1][1])

    # TAP write in the copy cycle
    copy = await safe_commit(env)
    value = new_tap()
    while tap_word(value) == tap_word(commits[-1][1].taps[far]):
        value = new_tap()
    await regs.write_tap(*far, value, cycle=copy)
    commits.append((copy, regs.at_copy(copy)))
    await settle(env, copy)
    await expect_taps("TAP written in the copy cycle", (far,), commits[-1][1])
    if await env.read(tap_addr(rm.REG_TAP, *far)) != tap_word(value):
        errors.append("TAP written in the copy cycle: the shadow lost the write")
    copy = await safe_commit(env)
    commits.append((copy, regs.at_copy(copy)))
    await settle(env, copy)
    await expect_taps("TAP written in the copy cycle, after the next commit", (far,), commits[-1][1])
    await env.write(rm.REG_IRQ_STATUS, done)

    # Two commits while pending
    await regs.write_set(random_set(env), taps_only=True)
    first = await safe_commit(env)
    second = await env.commit()
    if first != second:
        errors.append("test setup: the two commits straddled a boundary")
    commits.append((first, regs.at_copy(first)))
    await env.until(first + 3)
    await env.write(rm.REG_IRQ_STATUS, done)
    await env.until(first + frame_cycles + 3)
    if (await env.read(rm.REG_IRQ_STATUS)) & done:
        errors.append("two commits while pending: a second COMMIT_DONE")
    await check_active(env, "two commits while pending", commits[-1][1], errors)

    # COMMIT in the copy cycle
    await regs.write_set(random_set(env))
    first = await safe_commit(env)
    await env.write_in(first, rm.REG_CMD, rm.CMD_COMMIT)
    commits.append((first, regs.at_copy(first)))
    for c, k in (near, far):
        await regs.write_tap(c, k, new_tap())
    status, irq_status = await env.read(rm.REG_STATUS), await env.read(rm.REG_IRQ_STATUS)
    if not status & 1 or not irq_status & done:
        errors.append(f"COMMIT in the copy cycle: COMMIT_PENDING {status & 1} COMMIT_DONE {irq_status & done} after the first copy, expected 1 and 1")
    await env.write(rm.REG_IRQ_STATUS, done)
    second = env.next_boundary(first)
    commits.append((second, regs.at_copy(second)))
    await expect_irq(second, "COMMIT in the copy cycle, second copy")
    await settle(env, second)
    await check_active(env, "COMMIT in the copy cycle, second copy", commits[-1][1], errors)
    if (await env.read(rm.REG_STATUS)) & 1:
        errors.append("COMMIT in the copy cycle: still pending after the second copy")

    await env.cycles(frame_cycles)
    errors += check_streams(env, start_cycle, start_time, env.cycle() - 1, commits)
    assert not errors, "\n".join(errors[:40])


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_tap_swap(dut):
    lanes = 8 if len(dut.adc_rst_n) == 4 else 4
    rng = np.random.default_rng(63)
    frame = int(rng.integers(300 // lanes, 1024 // lanes)) * lanes + 2 * int(rng.integers(0, lanes // 2)) + 1
    env, start_cycle, start_time = await start_stream(dut, 63, frame)
    frame_cycles = frame // lanes
    regs = TapRegs(env)
    commits = []
    await env.cycles(frame_cycles)

    # Gains swing between about half and twice unity, so both sides of each marker differ widely
    for index in range(12):
        coefs = random_set(env, tap_share=0.8)
        scale = 0.5 if index % 2 else 2.0
        coefs.gains = np.clip((coefs.gains * scale).astype(np.int64), 0, 65535)
        if index == 3:
            coefs.gains[0, 0], coefs.taps[0, 0] = 65535, -2048
            coefs.gains[-1, -1], coefs.taps[-1, -1] = 65535, 2047
        await regs.write_set(coefs)
        await env.cycles(int(env.rng.integers(0, lanes * frame_cycles)))
        copy = await safe_commit(env)
        commits.append((copy, regs.at_copy(copy)))
        await env.until(copy + 2)
    await env.cycles(2 * frame_cycles)
    last = env.cycle() - 1

    errors = []
    lanes_seen = set()
    for c in range(env.num_ch):
        check = stream(env, c, start_cycle, start_time)
        errors += check.run(last, commits)
        if not check.errors:
            lanes_seen |= {int(check.beats.mark_lane[beat]) for beat, *_ in check.swaps}
    await check_active(env, "after the last swap", commits[-1][1], errors)
    if not errors and len(lanes_seen) < lanes // 2 + 1:
        errors.append(f"test setup: F = {frame} swapped on lanes {sorted(lanes_seen)} only")
    dut._log.info(f"F = {frame}, swaps on lanes {sorted(lanes_seen)}")
    assert not errors, f"F = {frame}\n" + "\n".join(errors[:20])


async def head_distance(env):
    """Cycles from the local frame origin to the head beat after an ALIGN_STOP flush."""
    start_cycle, start_time = await restart(env, 64 * env.num_lanes)
    await env.cycles(80)
    return stream(env, 0, start_cycle, start_time).restart_cycle() - env.frame_origin


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_tap_swap_delay(dut):
    env = Env(dut, seed=64)
    env.analog = tone_channels(env)
    await env.start(adc_released=True)
    await env.cycles(100)
    lanes = env.num_lanes
    regs = TapRegs(env)
    distance = await head_distance(env)

    # Markers 5 to 8 cycles after a boundary
    errors, seen, commits = [], set(), []
    for target in (5, 6, 7, 8):
        cycles = distance - target
        if cycles <= target + 2:
            errors.append(f"test setup: head beat only {distance} cycles after the frame origin")
            break
        start_cycle, start_time = await restart(env, cycles * lanes, cycles * lanes * 32)
        await env.cycles(60)
        await regs.write_set(random_set(env))
        copy = await env.commit()
        commits.append((copy, regs.at_copy(copy)))
        await env.until(copy + 3 * cycles + 10)
        last = env.cycle() - 1
        for c in range(env.num_ch):
            check = stream(env, c, start_cycle, start_time)
            errors += check.run(last, commits)
            if not check.errors:
                seen.add((check.t0 - copy) % cycles)
    if not errors and not ({5, 6} & seen and {7, 8} & seen):
        errors.append(f"test setup: markers came {sorted(seen)} cycles after the copy cycle, not on both sides of {SWAP_DELAY}")
    dut._log.info(f"markers came {sorted(seen)} cycles after the copy cycle")
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_tap_enable(dut):
    env = Env(dut, seed=65)
    env.analog = tone_channels(env)
    await env.start(adc_released=True)
    await env.cycles(100)
    lanes = env.num_lanes
    regs = TapRegs(env)
    commits, errors = [], []
    distance = await head_distance(env)
    first = random_set(env)
    await regs.write_set(first)
    copy = await safe_commit(env)
    commits.append((copy, regs.at_copy(copy)))
    await settle(env, copy)

    # We put every marker 7 cycles after a boundary, the earliest a copy there can swap at, so the
    # tap registers of a lane are enabled in the tightest case.
    cycles = distance - SWAP_DELAY
    start_cycle, start_time = await restart(env, cycles * lanes, cycles * lanes * 32)
    await env.cycles(4 * cycles)
    copies = []

    async def commit_taps(taps, stretch):
        coefs = regs.at_copy(env.cycle() + 1)
        coefs.taps = taps
        await regs.write_set(coefs, taps_only=True)
        copy = await env.commit()
        commits.append((copy, regs.at_copy(copy)))
        copies.append(copy)
        await env.until(copy + stretch)

    # Off, on, per lane, off and on
    zero = np.zeros((env.num_ch, lanes), dtype=np.int64)
    await commit_taps(zero, 3000)
    await commit_taps(random_set(env).taps, 6 * cycles)
    mixed = random_set(env).taps * (np.arange(lanes) % 2)
    await commit_taps(mixed, 6 * cycles)
    await commit_taps(random_set(env).taps * (1 - np.arange(lanes) % 2), 6 * cycles)
    await commit_taps(zero, 2000)
    await commit_taps(random_set(env).taps, 6 * cycles)
    last = env.cycle() - 1

    seen = set()
    for c in range(env.num_ch):
        check = stream(env, c, start_cycle, start_time)
        errors += check.run(last, commits)
        if not check.errors:
            seen |= {swap - copy for copy, swap in check.swap_cycles if copy in copies}
    dut._log.info(f"swaps came {sorted(seen)} cycles after their copies")
    if not errors and SWAP_DELAY not in seen:
        errors.append(f"test setup: swaps came {sorted(seen)} cycles after their copies, never {SWAP_DELAY}")
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_tap_core_reset(dut):
    env, start_cycle, start_time = await start_stream(dut, 66)
    regs = TapRegs(env)
    commits, errors = [], []
    await commit_set(env, regs, random_set(env), commits)
    await settle(env, commits[-1][0])
    await env.cycles(int(env.rng.integers(100, 300)))

    # Core reset in mid-traffic
    reset_start = env.cycle()
    await env.reset_core(10)
    first_zero, first_time = env.cycle(), now_ps()
    tap = int(env.rng.integers(-2048, 2048))
    response = await env.apb.write(tap_addr(rm.REG_TAP, env.num_ch - 1, env.num_lanes - 1), tap_word(tap))
    if response.error or response.cycle > first_zero + 2:
        errors.append(f"TAP write started in the first cycle after a core reset: completed in cycle {response.cycle - first_zero}, error {int(response.error)}")
    if await env.read(tap_addr(rm.REG_TAP, env.num_ch - 1, env.num_lanes - 1)) != tap_word(tap):
        errors.append("TAP write started in the first cycle after a core reset was lost")
    await env.cycles(400)
    second_start = env.cycle()

    # Second reset
    await env.reset_core(6)
    zero, restart_time = env.cycle(), now_ps()
    env.mframe_len = rm.DEFAULT_MFRAME
    response = await env.apb.read(tap_addr(rm.REG_TAP, env.num_ch - 1, env.num_lanes - 1))
    if response.error or response.data != 0 or response.cycle > zero + 3:
        errors.append(f"TAP read started in the first cycle after a core reset: 0x{response.data:08X} in cycle {response.cycle - zero}, error {int(response.error)}")
    compare_taps("TAP after a core reset", await read_taps(env, rm.REG_TAP), 0, errors)
    await check_active(env, "after a core reset", CoefSet.reset(env), errors)

    # Reset set, then new taps
    await env.cycles(600)
    regs.clear()
    after = []
    await commit_set(env, regs, random_set(env), after)
    await settle(env, after[-1][0])
    await env.cycles(env.frame_len // env.num_lanes)
    last = env.cycle() - 1

    for c in range(env.num_ch):
        pre = TapStream(env, c, start_cycle, start_time, rm.DEFAULT_FRAME, rm.DEFAULT_FRAME * env.num_lanes * 2)
        errors += pre.run(reset_start, commits, end_cycle=reset_start)
        errors += TapStream(env, c, first_zero, first_time + env.period).run(second_start, [], end_cycle=second_start)
        errors += TapStream(env, c, zero, restart_time + env.period).run(last, after)
    assert not errors, "\n".join(errors[:20])


async def read_through(env, stop, expected, errors, label):
    """Back-to-back TAP_ACTIVE and TAP reads, which keep PSEL high in every cycle, until stop() holds."""
    index = 0
    while not stop():
        c, k = divmod(index % (env.num_ch * env.num_lanes), env.num_lanes)
        base = rm.REG_TAP_ACTIVE if index % 2 else rm.REG_TAP
        response = await env.apb.read(tap_addr(base, c, k))
        if response.error or response.data != tap_word(expected.taps[c, k]):
            name = "TAP_ACTIVE" if base == rm.REG_TAP_ACTIVE else "TAP"
            errors.append(f"{label}: {name}[{c}][{k}] read in cycle {env.local(response.cycle)} gave 0x{response.data:03X}, error {int(response.error)}")
        index += 1


async def adc_reset_run(dut, seed, ramp):
    env = Env(dut, seed=seed)
    env.analog = tone_channels(env)
    await env.start(adc_released=True)
    await env.cycles(100)
    regs = TapRegs(env)
    commits, errors = [], []
    if ramp:
        await env.write(rm.REG_DP_CTRL, (1 << env.num_ch) - 1)
    await commit_set(env, regs, random_set(env), commits)
    await settle(env, commits[-1][0])
    start_cycle, start_time = await restart(env, rm.DEFAULT_FRAME)
    await env.cycles(300)
    channel = int(env.rng.integers(0, env.num_ch))

    # ADC reset of one channel
    reset_cycle = env.cycle()
    env.adc.set_reset(channel, False)
    await env.cycles(int(env.rng.integers(60, 200)))
    release = env.cycle() + 8
    reader = cocotb.start_soon(read_through(env, lambda: env.cycle() > release + 16, commits[-1][1], errors, f"ADC reset of channel {channel}"))
    await env.until(release)
    release_time = now_ps()
    env.adc.set_reset(channel, True)
    await reader
    await env.cycles(600)
    last = env.cycle() - 1

    for c in range(env.num_ch):
        if c != channel:
            errors += stream(env, c, start_cycle, start_time, ramp).run(last, commits)
            continue
        before = stream(env, c, start_cycle, start_time, ramp)
        errors += before.run(reset_cycle + 60, commits, closed=True)
        if not before.errors and before.end < reset_cycle:
            errors.append(f"channel {c}: the stream stopped in cycle {env.local(before.end)}, before its ADC reset")
        errors += stream(env, c, release, release_time, ramp).run(last, commits)
    await check_active(env, "after the ADC reset", commits[-1][1], errors)
    assert not errors, f"channel {channel} reset\n" + "\n".join(errors[:20])


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_tap_adc_reset(dut):
    await adc_reset_run(dut, 67, ramp=False)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_tap_adc_reset_ramp(dut):
    await adc_reset_run(dut, 70, ramp=True)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_tap_offers_while_stopped(dut):
    env, start_cycle, start_time = await start_stream(dut, 68)
    regs = TapRegs(env)
    commits, errors = [], []
    channel = env.num_ch - 1
    await commit_set(env, regs, random_set(env), commits)
    await settle(env, commits[-1][0])

    # Two offers to a stopped channel
    reset_cycle = env.cycle()
    env.adc.set_reset(channel, False)
    await env.cycles(40)
    for _ in range(2):
        await commit_set(env, regs, random_set(env), commits)
        await env.until(commits[-1][0] + 2)
    await settle(env, commits[-1][0])
    held = commits[-1][1].copy()
    for array, old in zip((held.offsets, held.gains, held.taps), commits[0][1].channel(channel)):
        array[channel] = old
    await check_active(env, "two commits with a channel stopped", held, errors)

    release_time = now_ps()
    env.adc.set_reset(channel, True)
    release_cycle = env.cycle()
    await env.cycles(400)
    last = env.cycle() - 1
    await check_active(env, "after the stopped channel restarted", commits[-1][1], errors)

    for c in range(env.num_ch):
        if c != channel:
            errors += stream(env, c, start_cycle, start_time).run(last, commits)
            continue
        errors += stream(env, c, start_cycle, start_time).run(reset_cycle + 60, commits, closed=True)
        errors += stream(env, c, release_cycle, release_time).run(last, commits)
    assert not errors, "\n".join(errors[:20])


CAL_CTRL_ENABLE = 1
CAL_CTRL_HOLD = 2
CAL_CTRL_DEFAULT = (16 << 8) | (7 << 16)
CAL_WINDOWS = 0x28
WINDOW_STALL = 20000


async def commit_cal(env, regs, commits, bits, coefs):
    """Commit group 0's CAL_CTRL with new taps in the shadows."""
    await env.write(rm.REG_CAL, CAL_CTRL_DEFAULT | bits)
    await regs.write_set(coefs, taps_only=True)
    copy = await safe_commit(env)
    commits.append((copy, regs.at_copy(copy)))
    await settle(env, copy)
    return copy


async def wait_windows(env, count):
    start = env.cycle()
    while True:
        windows = await env.read(rm.REG_CAL + CAL_WINDOWS)
        if windows >= count:
            return windows
        if env.cycle() - start > WINDOW_STALL * count:
            raise AssertionError(f"CAL_WINDOWS {windows} after {env.cycle() - start} cycles, {count} wanted")
        await env.cycles(256)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_tap_calibration(dut):
    env, start_cycle, start_time = await start_stream(dut, 71)
    regs = TapRegs(env)
    commits, errors = [], []
    frame_cycles = env.frame_len // env.num_lanes

    # Manual set with taps while the group is IDLE, with gains near unity so no window is frozen on overload
    manual = random_set(env)
    manual.gains = rm.GAIN_UNITY + env.rng.integers(-300, 300, manual.gains.shape)
    await commit_set(env, regs, manual, commits)
    await settle(env, commits[-1][0])

    # New taps committed together with ENABLE
    first = manual.copy()
    first.taps = random_set(env).taps
    await commit_cal(env, regs, commits, CAL_CTRL_ENABLE, first)
    await wait_windows(env, 3)

    # Another TAP commit while the calibration runs
    second = manual.copy()
    second.taps = random_set(env).taps
    await commit_cal(env, regs, commits, CAL_CTRL_ENABLE, second)
    windows = await env.read(rm.REG_CAL + CAL_WINDOWS)
    await wait_windows(env, windows + 2)

    # HOLD stops new windows, so the active sets stand still while we read them
    await commit_cal(env, regs, commits, CAL_CTRL_ENABLE | CAL_CTRL_HOLD, second)
    await env.cycles(frame_cycles)
    taps = await read_taps(env, rm.REG_TAP_ACTIVE)
    offered = []
    for c in range(env.num_ch):
        words = [await env.read(rm.coef_addr(rm.REG_COEF_ACTIVE, c, k)) for k in range(env.num_lanes)]
        moved = any(w != rm.coef_word(int(o), int(g)) for w, o, g in zip(words, manual.offsets[c], manual.gains[c]))
        if c < 2:
            expected, label = (first.taps[c], "offered by the loops") if moved else (manual.taps[c], "not yet offered by the loops")
            offered += [c] if moved else []
        else:
            expected, label = second.taps[c], "in the idle group"
        compare_taps(f"channel {c} {label}, TAP_ACTIVE", taps[c : c + 1], expected[None, :], errors)
    if not offered:
        errors.append("test setup: the loops offered no set")
    compare_taps("TAP shadow while the calibration runs", await read_taps(env, rm.REG_TAP), second.taps, errors)

    # The commit that clears ENABLE offers the whole manual set, taps included
    await commit_cal(env, regs, commits, 0, second)
    await check_active(env, "after the commit that clears ENABLE", commits[-1][1], errors)

    # Exact outputs with the manual set after a flush
    start_cycle, start_time = await restart(env, rm.DEFAULT_FRAME)
    await env.cycles(600)
    errors += check_streams(env, start_cycle, start_time, env.cycle() - 1, commits[-1:])
    dut._log.info(f"channels {offered} took sets from the loops")
    assert not errors, "\n".join(errors[:20])


@cocotb.test()
async def test_expected_against_model(dut):
    """The expected outputs of this module against the reference model's correct_tap."""
    from model import bandwidth

    rng = np.random.default_rng(69)
    for trial in range(200):
        lanes, count = int(rng.choice([4, 8])), int(rng.integers(2, 12))
        shape = (count, lanes)
        x = rng.integers(-2048, 2048, shape)
        offsets, gains, taps = rng.integers(-512, 512, shape), rng.integers(0, 65536, shape), rng.integers(-2048, 2048, shape)
        if trial % 4 == 0:
            gains[:] = 65535
            taps = rng.choice([-2048, 2047], shape)
        following = None if trial % 2 else int(rng.integers(-2048, 2048))
        y, _ = corrected_run(x, np.zeros(count, dtype=bool), offsets, gains, taps, following)
        flat = [a.reshape(-1) for a in (x, offsets, gains, taps)]
        if following is not None:
            flat = [np.append(a, v) for a, v in zip(flat, (following, 0, rm.GAIN_UNITY, 0))]
        reference = bandwidth.correct_tap(*flat)[: count * lanes]
        assert np.array_equal(y.reshape(-1), reference), f"trial {trial}: expected outputs differ from correct_tap"

    # A ramp of consecutive values passes unchanged through any tap, across the 4095 to 0 wrap
    ramp = (np.arange(4090, 4090 + 16) % 4096).reshape(4, 4)
    y, saturated = corrected_run(ramp, np.ones(4, dtype=bool), 0, 65535, -2048, 10)
    assert np.array_equal(y, ramp) and not saturated.any()
