"""Calibration state changes, trim range limits and offer ownership at the top level."""

import cocotb

from harness.analog_drive import (
    CAL_CTRL,
    CAL_REVERSALS,
    CAL_TRIM_CTRL,
    CAL_WINDOWS,
    STATE_HOLD,
    STATE_TRACK,
    AnalogDrive,
    CalBench,
    cal_ctrl,
    tone_channels,
)
from harness.env import Env
from model import rsl_model as rm

BUILDS = ("small", "large")
TIMEOUT = 1500

CORE_RATE = 575e6

# One tone per build, each well away from the build's exclusion bands at k fs/(2M)
TONES = {4: 0.3131, 8: 0.2713}
STATE_IDLE = 0
CAL_IRQ_TRIM_RANGE = 3

# A trim range of one code clamps every skew move
NARROW_TRIMS = (16 << 24) | (128 << 16) | (128 << 8) | rm.TRIM_CENTER
DEFAULT_TRIMS = (16 << 24) | (255 << 16) | (0 << 8) | rm.TRIM_CENTER

# One reversal per gear shift and two at the lowest gear, so that the loops converge in tens of windows
QUICK_REVERSALS = (1 << 16) | (2 << 8) | 1

WINDOW_LIMIT = 200 * 2600

# SHIFT = 0 shifts a gear at every update, and CONVERGE = 255 keeps both sets in ACQUIRE
SHIFT_EVERY_UPDATE = (1 << 16) | (255 << 8) | 0

# Frames of eight cycles, so that a commit can be placed within a few cycles
SHORT_FRAME_CYCLES = 8

# The first adjacent window of a run is its third window, and an update lasts at most 496 cycles
FIRST_ADJACENT_LIMIT = 20000
IDLE_WATCH = 1000


async def start_drive(dut, seed):
    """Free-running rsl_top with the build's tone on every channel."""
    num_ch = len(dut.adc_rst_n)
    lanes = len(dut.adc_ovr) // num_ch
    channels = tone_channels(num_ch, lanes, TONES[lanes] * CORE_RATE * lanes, seed)
    env = Env(dut, seed, analog=channels)
    drive = AnalogDrive(env, channels)
    await drive.start()
    return env, drive


async def wait_state(bench, state, limit):
    env = bench.env
    start = env.cycle()
    while True:
        status = await bench.status()
        if status["state"] == state:
            return status
        if env.cycle() - start > limit:
            raise AssertionError(f"CAL_STATUS.STATE {status['state']} after {env.cycle() - start} cycles, expected {state}: {status}")
        await env.cycles(512)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_states_and_trim_limits(dut):
    """A clamped skew move at a one-code range, then TRACK, HOLD, TRACK again and IDLE."""
    env, drive = await start_drive(dut, 11)
    try:
        bench = CalBench(env, drive)
        await bench.wait_stream()
        errors = []

        # Every skew move clamps at MIN = MAX = 128 and raises CAL_IRQ_TRIM_RANGE
        await env.write(rm.REG_CAL_IRQ_STATUS, 0xFFFFFFFF)
        await env.write(bench.addr(CAL_TRIM_CTRL), NARROW_TRIMS)
        await env.write(bench.addr(CAL_REVERSALS), QUICK_REVERSALS)
        await bench.commit(cal_ctrl())
        start = env.cycle()
        while not (await env.read(rm.REG_CAL_IRQ_STATUS) >> CAL_IRQ_TRIM_RANGE) & 1:
            if env.cycle() - start > WINDOW_LIMIT:
                raise AssertionError(f"no CAL_IRQ_TRIM_RANGE within {WINDOW_LIMIT} cycles at a one-code trim range")
            await env.cycles(512)
        for channel in bench.channels:
            for lane in range(env.num_lanes):
                code = (await env.read(rm.coef_addr(rm.REG_TRIM_ACTIVE, channel, lane))) & 0xFF
                if code != rm.TRIM_CENTER:
                    errors.append(f"TRIM_ACTIVE[{channel}][{lane}] {code} with MIN = MAX = {rm.TRIM_CENTER}")

        # The full range again, then TRACK, HOLD and back, and IDLE
        await env.write(bench.addr(CAL_TRIM_CTRL), DEFAULT_TRIMS)
        await bench.commit(cal_ctrl())
        status = await wait_state(bench, STATE_TRACK, WINDOW_LIMIT)
        if not status["converged"]:
            errors.append(f"TRACK without CAL_STATUS.CONVERGED: {status}")
        await bench.commit(cal_ctrl(hold=True))
        await wait_state(bench, STATE_HOLD, 64)
        await bench.commit(cal_ctrl())
        await wait_state(bench, STATE_TRACK, 64)
        await bench.commit(cal_ctrl(enable=False))
        await wait_state(bench, STATE_IDLE, 64)
        assert not errors, "\n".join(errors)
    finally:
        drive.stop()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_enable_with_offer_pending(dut):
    """CAL_CTRL.ENABLE rises while a stopped channel still holds the manual set offered to it."""
    env, drive = await start_drive(dut, 12)
    num_ch, lanes = env.num_ch, env.num_lanes
    try:
        bench = CalBench(env, drive)
        await bench.wait_stream()
        stopped = bench.channels[1]
        every = (1 << num_ch) - 1

        # The manual set goes to the stopped channel's correction and waits there for a marker
        dut.adc_rst_n.value = every & ~(1 << stopped)
        await env.cycles(64)
        manual = [((37 * k + 5) & 0x3FF, rm.GAIN_UNITY - 64 * (k + 1)) for k in range(lanes)]
        for k, (offset, gain) in enumerate(manual):
            await env.write(rm.coef_addr(rm.REG_COEF, stopped, k), gain << 16 | offset)
        await bench.commit(cal_ctrl(enable=False))

        # The commit that sets ENABLE hands the offers to the sequencer, so its own manual set is
        # not offered. HOLD keeps the sequencer quiet, so the restart must take the first set.
        for k, (offset, gain) in enumerate(manual):
            await env.write(rm.coef_addr(rm.REG_COEF, stopped, k), (gain + 1) << 16 | offset ^ 1)
        await bench.commit(cal_ctrl(hold=True))
        await wait_state(bench, STATE_HOLD, 64)
        dut.adc_rst_n.value = every
        await env.cycles(256)
        errors = []
        for k, expected in enumerate(manual):
            word = await env.read(rm.coef_addr(rm.REG_COEF_ACTIVE, stopped, k))
            got = (word & 0x3FF, word >> 16)
            if got != expected:
                errors.append(f"COEF_ACTIVE[{stopped}][{k}] (offset, gain) {got}, expected the set offered before ENABLE {expected}")
        await bench.commit(cal_ctrl(enable=False))
        await wait_state(bench, STATE_IDLE, 64)
        assert not errors, "\n".join(errors)
    finally:
        drive.stop()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_manual_trims_by_commit(dut):
    """Which commits load the manual trims: with ENABLE clear, setting it, keeping it set and clearing it."""
    env, drive = await start_drive(dut, 13)
    num_ch, lanes = env.num_ch, env.num_lanes
    try:
        bench = CalBench(env, drive)
        await bench.wait_stream()
        errors = []
        active = {(c, k): rm.TRIM_CENTER for c in range(num_ch) for k in range(lanes)}

        # HOLD keeps the calibration from moving the trims while ENABLE is set. Groups
        # other than group 0 stay IDLE, so each commit loads their trims.
        steps = [
            ("commit with ENABLE clear", cal_ctrl(enable=False), 60, True),
            ("commit that sets ENABLE", cal_ctrl(hold=True), 70, True),
            ("commit with ENABLE set", cal_ctrl(hold=True), 80, False),
            ("commit that clears ENABLE", cal_ctrl(enable=False), 100, True),
            ("second commit with ENABLE clear", cal_ctrl(enable=False), 90, True),
        ]
        for name, ctrl, base, loads in steps:
            written = {(c, k): base + 8 * c + k for c in range(num_ch) for k in range(lanes)}
            for (c, k), code in written.items():
                await env.write(rm.coef_addr(rm.REG_TRIM, c, k), code)
            await bench.commit(ctrl)
            await env.cycles(512)
            for (c, k), code in written.items():
                if loads or c not in bench.channels:
                    active[c, k] = code
            for (c, k), expected in active.items():
                got = (await env.read(rm.coef_addr(rm.REG_TRIM_ACTIVE, c, k))) & 0xFF
                if got != expected:
                    errors.append(f"{name}: TRIM_ACTIVE[{c}][{k}] {got}, expected {expected}")
        await wait_state(bench, STATE_IDLE, 64)
        assert not errors, "\n".join(errors)
    finally:
        drive.stop()


async def read_gears(bench):
    """CAL_STATUS with the cycle of the read, and its gear fields as (offset, gain, skew)."""
    cycle = bench.env.cycle()
    status = await bench.status()
    return cycle, (status["gear_offset"], status["gear_gain"], status["gear_skew"]), status


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_gears_kept_after_enable_falls(dut):
    """ENABLE cleared while set 1's update of an adjacent window runs leaves every gear field as it was."""
    env, drive = await start_drive(dut, 14)
    try:
        bench = CalBench(env, drive)
        await bench.wait_stream()
        await env.align_stop(SHORT_FRAME_CYCLES * env.num_lanes, rm.DEFAULT_MFRAME)
        await env.cycles(64)
        await bench.wait_stream()
        await env.write(bench.addr(CAL_REVERSALS), SHIFT_EVERY_UPDATE)

        # First run. The squares window takes every offset gear to 1, and the adjacent window then
        # takes the offsets to 2 and the gains and trims to 1. The fields are the lowest gear over
        # both sets, so they move as set 1 shifts.
        first = await bench.commit(cal_ctrl())
        offset_shift = skew_shift = None
        while skew_shift is None:
            cycle, gears, _ = await read_gears(bench)
            if offset_shift is None and gears[0] >= 2:
                offset_shift = cycle - first
            if gears[2] >= 1:
                skew_shift = cycle - first
            if env.cycle() - first > FIRST_ADJACENT_LIMIT:
                raise AssertionError(f"gear fields {gears} {env.cycle() - first} cycles after ENABLE, no skew gear shift")
        assert offset_shift is not None and offset_shift < skew_shift - 16, (
            f"set 1's offset gear shifted {offset_shift} and its skew gear {skew_shift} cycles after ENABLE"
        )
        await bench.commit(cal_ctrl(enable=False))
        await env.cycles(1024)

        # Second run, the same up to the adjacent window. ENABLE falls halfway between set 1's
        # offset and skew gear shifts.
        await env.write(bench.addr(CAL_WINDOWS), 0)
        second = await bench.commit(cal_ctrl())
        await env.write(bench.addr(CAL_CTRL), cal_ctrl(enable=False))
        await env.until(second + (offset_shift + skew_shift) // 2 - 12)
        cleared = await env.commit()
        await env.until(cleared + 2)
        _, kept, status = await read_gears(bench)
        errors = []
        if status["state"] != STATE_IDLE:
            errors.append(f"CAL_STATUS.STATE {status['state']} after the commit that cleared ENABLE")
        if kept[0] != 2 or kept[2] != 0:
            raise AssertionError(
                f"gear fields {kept} as ENABLE fell, {cleared - second} cycles after it rose: the commit did not land "
                f"between set 1's offset shift ({offset_shift}) and skew shift ({skew_shift}) of the first run"
            )
        moved = []
        while env.cycle() < cleared + IDLE_WATCH:
            cycle, gears, _ = await read_gears(bench)
            if gears != kept:
                moved.append((cycle - cleared, gears))
        if moved:
            errors.append(
                f"gear fields {kept} as ENABLE fell and {moved[0][1]} in IDLE from cycle {moved[0][0]} after the copy cycle "
                f"({len(moved)} reads differ)"
            )
        windows = await env.read(bench.addr(CAL_WINDOWS))
        if windows != 2:
            errors.append(f"CAL_WINDOWS {windows} after the second run, expected the qualifier and squares windows only")
        dut._log.info(
            f"RESULT cal_corners gears: ENABLE cleared {cleared - second} cycles into the second run, set 1 shifted offsets "
            f"{offset_shift} and trims {skew_shift} cycles into the first, gear fields {kept}"
        )
        assert not errors, "\n".join(errors)
    finally:
        drive.stop()
