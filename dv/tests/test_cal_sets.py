"""Reference sets of a group calibrating on their own: an idle partner and a stopped partner."""

import os
import time

import cocotb
import numpy as np

from harness.analog_drive import CAL_STATUS, CAL_TRIM_CTRL, CAL_WINDOWS, AnalogDrive, CalBench, EnableCounter, cal_ctrl, resolve, tone_channels
from harness.env import Env
from model import cal_model as cm
from model import cal_study as cs
from model import rsl_model as rm

BUILDS = ("small", "large")
TIMEOUT = 1800

LONG = os.environ.get("RSL_LONG") == "1"

# Tones in fs, outside every qualifier band of the build (0.3131 fs lies in the band at 5 fs/16 of the large build)
TONES = {"small": 0.3131, "large": 0.2087}
TONE = TONES[os.environ.get("RSL_BUILD", "small")]
TRACK_TARGET = -72.0
DUTY_LIMIT = 1 / 16
CAPTURE_SAMPLES = 1 << 16
TRACK_WINDOWS = 40 if LONG else 6
# 240 windows of about 24,000 cycles cover 10 ms of drift in the long run
DRIFT_WINDOWS = 240 if LONG else 6
TRACK_INTERVAL = 16

# Channel 0 reaches TRACK after about 210 windows of about 1300 cycles on the small build. The large
# build gets twice the limit, since its sets have twice the sub-ADCs.
ACQUIRE_LIMIT = 420 * 2600 * (2 if os.environ.get("RSL_BUILD") == "large" else 1)

# Sub-ADC 1 of channel 0 drifts late at 0.05 ps per ms of sample time
DRIFT = 0.05e-12 / 1e-3

# A trim range of +-10 codes around 128 that channel 1's skews of +-1 ps overrun, so its trims
# clamp, their signs never reverse and the set cannot converge
STUCK_TRIM_CTRL = 128 | (118 << 8) | (138 << 16) | (16 << 24)
STUCK_SKEWS = (1e-12, -1e-12, 1e-12, -1e-12)
LATE_WINDOWS = 512
LATE_LIMIT = 620 * 2600

ENABLE_SIGNALS = (
    "g_group[0].u_stats.lane_active",
    "g_group[0].u_stats.lane_update",
    "g_group[0].u_cal_sequencer.update_en",
    "g_group[0].u_qualifier.arith_enable",
)


def status_fields(word):
    return {
        "state": word & 3,
        "frozen": (word >> 8) & 1,
        "freeze_reason": (word >> 9) & 7,
        "converged": (word >> 12) & 1,
        "set_track": (word >> 13) & 3,
        "set_running": (word >> 16) & 3,
        "set_late": (word >> 20) & 3,
    }


async def read_status(bench):
    return status_fields(await bench.env.read(bench.addr(CAL_STATUS)))


async def start(dut, seed, idle=False, skews=None):
    """Bench with a tone on every channel, or none on channel 1 when idle, and optional skews per channel."""
    num_ch = len(dut.adc_rst_n)
    lanes = len(dut.adc_ovr) // num_ch
    rate = 575e6 * lanes
    channels = tone_channels(num_ch, lanes, TONE * rate, seed)
    if idle:
        channels[1].tones[0].amplitude = 0.0
        channels[1].offsets = np.zeros(lanes)
    for c, values in (skews or {}).items():
        channels[c].skews = np.array(values, dtype=float)
    env = Env(dut, seed, analog=channels)
    drive = AnalogDrive(env, channels)
    await drive.start()
    bench = CalBench(env, drive)
    await bench.wait_stream()
    return env, drive, bench, lanes, rate


async def wait_for_set(bench, limit):
    """Poll CAL_STATUS until set 0 is in TRACK, failing when no window completes for long or past the limit."""
    env = bench.env
    begin = env.cycle()
    windows, changed = 0, begin
    while True:
        await env.cycles(512)
        state = await read_status(bench)
        if state["set_track"] & 1:
            return state
        value = await env.read(bench.addr(CAL_WINDOWS))
        now = env.cycle()
        if value != windows:
            windows, changed = value, now
        if now - changed > 60000:
            raise AssertionError(f"CAL_WINDOWS stayed at {windows} for {now - changed} cycles before set 0 reached TRACK; CAL_STATUS {state}")
        if now - begin > limit:
            raise AssertionError(f"set 0 not in TRACK after {windows} windows and {now - begin} cycles; CAL_STATUS {state}")


async def track_windows(bench, drive, handles, lanes, rate, drift, count=TRACK_WINDOWS):
    """Run count more windows, with an optional drift on sub-ADC 1 of channel 0. Returns duty and samples."""
    env = bench.env
    if drift:
        now = drive.next_word * lanes / rate
        drive.skew_drift[0][1] = drift
        drive.base_skews[0][1] -= drift * now
        drive.recompute()
    counter = EnableCounter(env, handles)
    counter.start()
    first_cycle = env.cycle()
    bench.windows = await env.read(bench.addr(CAL_WINDOWS))
    await bench.run_windows(bench.windows + count, poll=1024, stall_limit=3 * TRACK_INTERVAL * 1600)
    samples = await capture_channel(bench, drive, CAPTURE_SAMPLES // lanes)
    last_cycle = env.cycle()
    rises = counter.rises(0, first_cycle, last_cycle)
    first, last = (rises[0], rises[-1]) if len(rises) >= 3 else (first_cycle, last_cycle)
    duty = counter.high_cycles(first, last) / (last - first)
    return duty, samples


async def capture_channel(bench, drive, beats):
    """Samples of channel 0 only, since channel 1 may be stopped."""
    drive.start_capture()
    await bench.env.cycles(beats + 8)
    drive.stop_capture()
    cycles, samples, _ = drive.beats(0)
    if len(cycles) < beats or np.any(np.diff(cycles[:beats]) != 1):
        raise AssertionError(f"channel 0: {len(cycles)} beats captured, or a gap among them, for {beats} wanted")
    return {0: samples[:beats].reshape(-1)}


def enable_handles(dut):
    return [resolve(dut, name) for name in ENABLE_SIGNALS]


async def active_codes(env, channel, lanes):
    coefs = [await env.read(rm.coef_addr(rm.REG_COEF_ACTIVE, channel, k)) for k in range(lanes)]
    trims = [await env.read(rm.coef_addr(rm.REG_TRIM_ACTIVE, channel, k)) & 0xFF for k in range(lanes)]
    return coefs, trims


@cocotb.test(skip=os.environ.get("RSL_BUILD", "small") != "small", timeout_time=30 if LONG else 5, timeout_unit="ms")
async def test_idle_partner(dut):
    """Channel 1 idle: channel 0 reaches TRACK on its own and the enables fall to one cycle in 16."""
    started = time.monotonic()
    env, drive, bench, lanes, rate = await start(dut, 5, idle=True)
    try:
        handles = enable_handles(dut)
        await bench.commit(cal_ctrl(track_interval=TRACK_INTERVAL))
        enabled = env.cycle()
        state = await wait_for_set(bench, ACQUIRE_LIMIT)
        track_cycle = env.cycle()
        irq = await env.read(rm.REG_CAL_IRQ_STATUS)
        duty, samples = await track_windows(bench, drive, handles, lanes, rate, 0.0)
        after = await read_status(bench)

        failures = []
        if not irq & (1 << cm.IRQ_CONVERGED):
            failures.append(f"CAL_IRQ_CONVERGED not set when set 0 entered TRACK (CAL_IRQ_STATUS 0x{irq:X})")
        expected = {"state": cm.ACQUIRE, "converged": 0, "set_track": 1, "set_running": 3, "frozen": 1, "set_late": 0}
        for name, value in expected.items():
            if after[name] != value:
                failures.append(f"CAL_STATUS.{name.upper()} {after[name]}, expected {value}")
        if not after["freeze_reason"] & cm.FREEZE_POWER:
            failures.append(f"FREEZE_REASON {after['freeze_reason']} without the power bit")
        if duty > DUTY_LIMIT:
            failures.append(f"enables high {100 * duty:.2f}% of cycles with set 0 in TRACK and set 1 frozen, limit {100 * DUTY_LIMIT:.2f}%")
        levels = cs.spur_levels(samples[0], TONE * rate, lanes, rate)
        worst = max(levels.values())
        if worst > TRACK_TARGET:
            failures.append(f"channel 0 worst spur {worst:.1f} dBc in TRACK, target {TRACK_TARGET} dBc")
        dut._log.info(
            f"RESULT cal_sets idle partner: set 0 TRACK after {track_cycle - enabled} cycles, enable duty {100 * duty:.2f}% "
            f"over {TRACK_WINDOWS} windows, channel 0 worst spur {worst:.1f} dBc, CAL_STATUS {after}, {time.monotonic() - started:.0f} s"
        )
        assert not failures, "; ".join(failures)
        assert state["set_track"] & 1
    finally:
        drive.stop()


async def stopped_case(dut, how):
    started = time.monotonic()
    env, drive, bench, lanes, rate = await start(dut, 4)
    try:
        handles = enable_handles(dut)
        num_ch = env.num_ch
        if how == "disabled":
            await env.align_stop(rm.DEFAULT_FRAME, rm.DEFAULT_MFRAME, ch_enable=((1 << num_ch) - 1) & ~0b10)
            await env.cycles(64)
        else:
            dut.adc_rst_n.value = ((1 << num_ch) - 1) & ~0b10
            await env.cycles(64)
        before = await active_codes(env, 1, lanes)
        await bench.commit(cal_ctrl(track_interval=TRACK_INTERVAL))
        enabled = env.cycle()
        await wait_for_set(bench, ACQUIRE_LIMIT)
        track_cycle = env.cycle()
        irq = await env.read(rm.REG_CAL_IRQ_STATUS)
        status = await read_status(bench)
        drift_start = drive.next_word * lanes / rate
        duty, samples = await track_windows(bench, drive, handles, lanes, rate, DRIFT, DRIFT_WINDOWS)
        drift_time = drive.next_word * lanes / rate - drift_start
        after = await read_status(bench)

        failures = []
        if not irq & (1 << cm.IRQ_CONVERGED):
            failures.append(f"CAL_IRQ_CONVERGED not set when set 0 entered TRACK (CAL_IRQ_STATUS 0x{irq:X})")
        # A partner in reset is still enabled and keeps the group's state at ACQUIRE, a disabled one does not
        state, converged = (cm.TRACK, 1) if how == "disabled" else (cm.ACQUIRE, 0)
        for label, fields in (("at TRACK", status), ("after the tracking windows", after)):
            got = (fields["state"], fields["converged"], fields["set_track"], fields["set_running"])
            if got != (state, converged, 1, 1):
                failures.append(f"CAL_STATUS {label} {fields}, expected STATE {state}, CONVERGED {converged}, SET_TRACK 01, SET_RUNNING 01")
        if partner != before:
            failures.append(f"channel 1 COEF_ACTIVE or TRIM_ACTIVE changed while it was stopped: {before} then {partner}")
        if duty > DUTY_LIMIT:
            failures.append(f"enables high {100 * duty:.2f}% of cycles in TRACK, limit {100 * DUTY_LIMIT:.2f}%")
        levels = cs.spur_levels(samples[0], TONE * rate, lanes, rate)
        worst = max(levels.values())
        if worst > TRACK_TARGET:
            failures.append(f"channel 0 worst spur {worst:.1f} dBc under drift, target {TRACK_TARGET} dBc")
        loads = len([r for r in drive.acknowledged(0) if r["load"] > track_cycle])
        dut._log.info(
            f"RESULT cal_sets stopped partner ({how}, {env.build} build): set 0 TRACK after {track_cycle - enabled} cycles, "
            f"enable duty {100 * duty:.2f}% over {DRIFT_WINDOWS} windows and {1e3 * drift_time:.2f} ms of drift, channel 0 worst spur {worst:.1f} dBc, "
            f"{loads} trim loads of channel 0 in TRACK, CAL_STATUS {after}, {time.monotonic() - started:.0f} s"
        )
        assert not failures, "; ".join(failures)
    finally:
        drive.stop()


@cocotb.test(skip=os.environ.get("RSL_BUILD", "small") != "small", timeout_time=30 if LONG else 5, timeout_unit="ms")
async def test_disabled_partner(dut):
    """Channel 1 disabled in CH_ENABLE: channel 0 still acquires, tracks and follows a drift."""
    await stopped_case(dut, "disabled")


@cocotb.test(timeout_time=30 if LONG else 5, timeout_unit="ms")
async def test_partner_in_reset(dut):
    """Channel 1 held in ADC reset: channel 0 still acquires, tracks and follows a drift."""
    await stopped_case(dut, "reset")


@cocotb.test(skip=os.environ.get("RSL_BUILD", "small") != "small", timeout_time=30 if LONG else 8, timeout_unit="ms")
async def test_stuck_partner(dut):
    """Channel 1 cannot converge: after 512 windows it is late and channel 0 in TRACK gets the tracking rate."""
    started = time.monotonic()
    env, drive, bench, lanes, rate = await start(dut, 5, skews={0: (0.0,) * 4, 1: STUCK_SKEWS})
    try:
        handles = enable_handles(dut)
        await env.write(bench.addr(CAL_TRIM_CTRL), STUCK_TRIM_CTRL)
        await bench.commit(cal_ctrl(track_interval=TRACK_INTERVAL))
        enabled = env.cycle()

        # Wait for set 1 to turn late
        windows = 0
        while True:
            await env.cycles(2048)
            state = await read_status(bench)
            windows = await env.read(bench.addr(CAL_WINDOWS))
            if state["set_late"] & 2:
                break
            assert env.cycle() - enabled < LATE_LIMIT, f"set 1 not late after {windows} windows; CAL_STATUS {state}"
        late_cycle = env.cycle()
        duty, samples = await track_windows(bench, drive, handles, lanes, rate, 0.0)
        after = await read_status(bench)

        failures = []
        if windows < LATE_WINDOWS:
            failures.append(f"SET_LATE set after only {windows} windows")
        expected = {"state": cm.ACQUIRE, "converged": 0, "set_track": 1, "set_running": 3, "set_late": 2}
        for name, value in expected.items():
            if after[name] != value:
                failures.append(f"CAL_STATUS.{name.upper()} {after[name]}, expected {value}")
        if duty > DUTY_LIMIT:
            failures.append(f"enables high {100 * duty:.2f}% of cycles with set 0 in TRACK and set 1 late, limit {100 * DUTY_LIMIT:.2f}%")
        dut._log.info(
            f"RESULT cal_sets stuck partner: set 1 late after {windows} windows ({late_cycle - enabled} cycles), "
            f"enable duty {100 * duty:.2f}% over {TRACK_WINDOWS} windows, CAL_STATUS {after}, {time.monotonic() - started:.0f} s"
        )
        assert not failures, "; ".join(failures)
    finally:
        drive.stop()


async def valid_gaps(env, channel, period, width):
    """Hold adc_valid of one channel low for width cycles in every period, which underflows its buffer."""
    dut = env.dut
    every = (1 << env.num_ch) - 1
    while True:
        await env.cycles(period - width)
        dut.adc_valid.value = every & ~(1 << channel)
        await env.cycles(width)
        dut.adc_valid.value = every


@cocotb.test(skip=os.environ.get("RSL_BUILD", "small") != "small", timeout_time=30 if LONG else 5, timeout_unit="ms")
async def test_faulty_partner(dut):
    """Channel 1 underflows in every window: it drops out of each one, and channel 0 still reaches TRACK."""
    started = time.monotonic()
    env, drive, bench, lanes, rate = await start(dut, 4)
    gaps = cocotb.start_soon(valid_gaps(env, 1, 1000, 24))
    try:
        await bench.commit(cal_ctrl(track_interval=TRACK_INTERVAL))
        enabled = env.cycle()
        state = await wait_for_set(bench, ACQUIRE_LIMIT)
        track_cycle = env.cycle()
        underflows = (await env.read(rm.REG_CH_IRQ_STATUS) >> (8 + rm.CH_IRQ_UNDERFLOW)) & 1
        dut._log.info(
            f"RESULT cal_sets faulty partner: set 0 TRACK after {track_cycle - enabled} cycles with channel 1 "
            f"underflowing every 1000 cycles, CAL_STATUS {state}, {time.monotonic() - started:.0f} s"
        )
        assert underflows, "channel 1 never underflowed, so the case was not set up"
        assert state["set_track"] == 1, f"CAL_STATUS {state}: channel 1 reached TRACK with a gap in every window"
    finally:
        gaps.cancel()
        drive.stop()
