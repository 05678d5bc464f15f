"""Calibration state changes, trim range limits and offer ownership at the top level."""

import cocotb

from harness.analog_drive import (
    CAL_REVERSALS,
    CAL_TRIM_CTRL,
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
