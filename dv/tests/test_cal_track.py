"""Calibration tracking power and spurs under a slow skew drift, small build."""

import os
import time

import cocotb

from harness.analog_drive import CAL_WINDOWS, STATE_TRACK, AnalogDrive, CalBench, EnableCounter, cal_ctrl, resolve, tone_channels
from harness.env import Env
from model import cal_study as cs

BUILDS = ("small",)
TIMEOUT = 1500

LONG = os.environ.get("RSL_LONG") == "1"

FS = 575e6 * 4
LANES = 4
TRACK_INTERVAL = 16
TRACK_TARGET = -72.0
DUTY_LIMIT = 1 / 16
CAPTURE_SAMPLES = 1 << 16

# Acquisition reaches TRACK after about 210 windows of about 1300 cycles
ACQUIRE_LIMIT = 420 * 2600
TRACK_WINDOWS = 40 if LONG else 6
TRACK_TONES = (0.3131, 5 / 24, 0.4413) if LONG else (0.3131,)

# Sub-ADC 1 of every channel drifts late at 0.05 ps per ms of sample time
DRIFT = 0.05e-12 / 1e-3

# Flop enables of the statistics lanes, the drift unit's busy span and the enables of the update and
# qualifier arithmetic, below rsl_top. RSL_CAL_ENABLES (comma separated) replaces them. The engine's run enable on the statistics
# interface is left out because it may stay high while the lanes are idle.
ENABLE_SIGNALS = (
    "g_group[0].u_stats.lane_active",
    "g_group[0].u_stats.lane_update",
    "g_group[0].u_stats.u_drift.busy",
    "g_group[0].u_cal_sequencer.update_en",
    "g_group[0].u_qualifier.arith_enable",
)


def enable_handles(dut):
    names = os.environ.get("RSL_CAL_ENABLES", ",".join(ENABLE_SIGNALS)).split(",")
    handles, missing = [], []
    for name in names:
        try:
            handles.append(resolve(dut, name.strip()))
        except (AttributeError, IndexError, KeyError):
            missing.append(name)
    assert not missing, f"enable signals not found below rsl_top: {missing}"
    return names, handles


async def wait_for_track(bench, limit):
    """Poll CAL_STATUS until the group is in TRACK, failing on a stall or past the cycle limit."""
    env = bench.env
    start = env.cycle()
    windows, changed = 0, start
    while True:
        await env.cycles(512)
        state = await bench.status()
        if state["state"] == STATE_TRACK:
            return state
        value = await env.read(bench.addr(CAL_WINDOWS))
        now = env.cycle()
        if value != windows:
            windows, changed = value, now
        if now - changed > 40000:
            raise AssertionError(f"CAL_WINDOWS stayed at {windows} for {now - changed} cycles before TRACK; CAL_STATUS {state}")
        if now - start > limit:
            raise AssertionError(f"watchdog: no TRACK after {windows} windows and {now - start} cycles; CAL_STATUS {state}")


async def track_case(dut, frequency, seed):
    started = time.monotonic()
    channels = tone_channels(2, LANES, frequency * FS, seed)
    env = Env(dut, seed, analog=channels)
    drive = AnalogDrive(env, channels)
    await drive.start()
    try:
        return await track_run(dut, env, drive, frequency, seed, started)
    finally:
        drive.stop()


async def track_run(dut, env, drive, frequency, seed, started):
    bench = CalBench(env, drive)
    await bench.wait_stream()
    names, handles = enable_handles(dut)
    await bench.commit(cal_ctrl(track_interval=TRACK_INTERVAL))
    enabled = env.cycle()

    state = await wait_for_track(bench, ACQUIRE_LIMIT)
    track_cycle = env.cycle()
    acquire_windows = await env.read(bench.addr(CAL_WINDOWS))
    assert state["converged"], f"TRACK without CAL_STATUS.CONVERGED: {state}"

    # Drift starts now, from the skews the loops have just trimmed out
    now = drive.next_word * LANES / FS
    for c in range(len(drive.channels)):
        drive.skew_drift[c][1] = DRIFT
        drive.base_skews[c][1] -= DRIFT * now
    drive.recompute()

    counter = EnableCounter(env, handles)
    counter.start()
    bench.windows = acquire_windows
    await bench.run_windows(acquire_windows + TRACK_WINDOWS, poll=1024, stall_limit=3 * TRACK_INTERVAL * 1600)
    samples = await bench.capture(CAPTURE_SAMPLES // LANES)
    end_cycle = env.cycle()

    # Duty over whole tracking intervals, from the first statistics enable rise to the last
    rises = counter.rises(0, track_cycle, end_cycle)
    assert rises or counter.high_cycles(track_cycle, end_cycle, [0]), f"{names[0]} never high in {TRACK_WINDOWS} windows of TRACK"
    first, last = (rises[0], rises[-1]) if len(rises) >= 3 else (track_cycle, end_cycle)
    span = last - first
    duty = counter.high_cycles(first, last) / span
    each = [counter.high_cycles(first, last, [i]) / span for i in range(len(handles))]

    unstable = drive.trim_errors()
    assert not unstable, "trim_code changed while trim_load was high: " + "; ".join(unstable[:4])

    levels = {c: cs.spur_levels(values, frequency * FS, LANES, FS) for c, values in samples.items()}
    worst = max(max(level.values()) for level in levels.values())
    drift_codes = DRIFT * (drive.next_word * LANES / FS - now) / 25e-15
    status = await bench.status()
    dut._log.info(
        f"RESULT cal_track {'long' if LONG else 'ci'} run, tone {frequency:.4f} fs, seed {seed}: worst spur {worst:.1f} dBc in TRACK, "
        f"enable duty {100 * duty:.2f}% over {max(len(rises) - 1, 0)} intervals ("
        + ", ".join(f"{name} {100 * value:.2f}%" for name, value in zip(names, each))
        + f"), TRACK after {acquire_windows} windows ({track_cycle - enabled} cycles), drift {drift_codes:.1f} codes, "
        f"CAL_STATUS {status}, {time.monotonic() - started:.0f} s"
    )
    return worst, duty, status


@cocotb.test(timeout_time=30 if LONG else 5, timeout_unit="ms")
async def test_track_power(dut):
    """After convergence, enables high at most one cycle in 16 and spurs at -72 dBc or lower under drift."""
    failures = []
    for tone in TRACK_TONES:
        worst, duty, status = await track_case(dut, tone, 5)
        if worst > TRACK_TARGET:
            failures.append(f"tone {tone:.4f} fs: worst spur {worst:.1f} dBc, target {TRACK_TARGET} dBc")
        if duty > DUTY_LIMIT:
            failures.append(f"tone {tone:.4f} fs: enables high {100 * duty:.2f}% of cycles, limit {100 * DUTY_LIMIT:.2f}%")
        if status["state"] != STATE_TRACK:
            failures.append(f"tone {tone:.4f} fs: left TRACK under drift, CAL_STATUS {status}")
    assert not failures, "; ".join(failures)
