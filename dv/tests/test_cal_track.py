"""Calibration tracking under a slow skew drift, small build: enable duty, trims and spurs."""

import os
import time

import cocotb
import numpy as np

from harness.analog_drive import CAL_WINDOWS, STATE_TRACK, AnalogDrive, CalBench, EnableCounter, cal_ctrl, resolve, tone_channels
from harness.env import Env
from model import analog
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
TRIM_STEP = analog.TRIM_STEP

# Acquisition reaches TRACK after about 130 windows of about 1600 cycles
ACQUIRE_LIMIT = 420 * 2600
TRACK_WINDOWS = 80 if LONG else 40
TRACK_TONES = (0.4413, 0.4792) if LONG else (0.4413,)

# TRACK moves a trim one 25 fs step per two adjacent windows, and one window in three of about
# 24,600 cycles is adjacent, so it follows about 0.1 ps/ms. We drift at half that.
DRIFT = 0.05e-12 / 1e-3

# Even sub-ADCs drift late and odd ones early. The pattern has no mean, so re-centering leaves it
# alone, and all of the error lands on the image at fs/2 - fin.
DRIFT_SIGNS = np.array([1.0, -1.0, 1.0, -1.0])

# A trim rests on the nearer code at both ends of the run and lags the drift by a fraction of a
# code, so its move may differ from the drift by up to 1.5 codes.
FOLLOW_TOLERANCE = 1.5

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


def skew_image(drive, trims, first_word, words, frequency):
    """Worst interleave spur of each channel from its skews and the given trims alone.

    The analog model is run without offsets, gain errors, noise or rounding, as if the correction
    had removed them, at the skews the drive applies from first_word on.
    """
    worst = []
    for c, adc in enumerate(drive.channels):
        skews = drive.base_skews[c] + drive.skew_drift[c] * (first_word * LANES / FS)
        model = analog.TiAdc(LANES, FS, adc.tones, skews=skews, trims=trims[c], bandwidths=adc.bandwidths)
        model.next_word = first_word
        values = model.values(words).reshape(-1)
        worst.append(max(cs.spur_levels(values, frequency * FS, LANES, FS).values()))
    return worst


def trim_codes(drive):
    return [np.array(adc.trims, dtype=float) for adc in drive.channels]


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
    acquire_windows = await env.read(bench.addr(CAL_WINDOWS))
    assert state["converged"], f"TRACK without CAL_STATUS.CONVERGED: {state}"

    # Let a trim load of the last update finish before the entry codes are taken
    await env.cycles(256)
    track_cycle = env.cycle()
    entry_trims = trim_codes(drive)

    # Drift starts now, from the skews the loops have just trimmed out
    now = drive.next_word * LANES / FS
    for c in range(len(drive.channels)):
        drive.skew_drift[c][:] = DRIFT * DRIFT_SIGNS
        drive.base_skews[c] -= DRIFT * DRIFT_SIGNS * now
    drive.recompute()

    counter = EnableCounter(env, handles)
    counter.start()
    bench.windows = acquire_windows
    await bench.run_windows(acquire_windows + TRACK_WINDOWS, poll=1024, stall_limit=3 * TRACK_INTERVAL * 1600)
    capture_word = drive.next_word
    samples = await bench.capture(CAPTURE_SAMPLES // LANES)
    end_cycle = env.cycle()
    end_trims = trim_codes(drive)
    status = await bench.status()

    # Duty over whole tracking intervals, from the first statistics enable rise to the last
    rises = counter.rises(0, track_cycle, end_cycle)
    assert rises or counter.high_cycles(track_cycle, end_cycle, [0]), f"{names[0]} never high in {TRACK_WINDOWS} windows of TRACK"
    first, last = (rises[0], rises[-1]) if len(rises) >= 3 else (track_cycle, end_cycle)
    span = last - first
    duty = counter.high_cycles(first, last) / span
    each = [counter.high_cycles(first, last, [i]) / span for i in range(len(handles))]

    unstable = drive.trim_errors()
    assert not unstable, "trim_code changed while trim_load was high: " + "; ".join(unstable[:4])

    # Measured spur, and the skew images with the trims frozen at entry and as they ended
    levels = {c: cs.spur_levels(values, frequency * FS, LANES, FS) for c, values in samples.items()}
    worst = max(max(level.values()) for level in levels.values())
    words = CAPTURE_SAMPLES // LANES
    untracked = max(skew_image(drive, entry_trims, capture_word, words, frequency))
    tracked = max(skew_image(drive, end_trims, capture_word, words, frequency))
    drift_codes = DRIFT * (capture_word * LANES / FS - now) / TRIM_STEP
    analytic = 20 * np.log10(2 * np.pi * frequency * FS * drift_codes * TRIM_STEP)

    # Each trim should have moved against its own drift by about the drift
    expected = -DRIFT_SIGNS * drift_codes
    moves = [end - entry for entry, end in zip(entry_trims, end_trims)]
    strays = [
        f"channel {c} sub-ADC {k} moved {move[k]:+.0f}"
        for c, move in enumerate(moves)
        for k in range(LANES)
        if abs(move[k] - expected[k]) > FOLLOW_TOLERANCE
    ]

    dut._log.info(
        f"RESULT cal_track {'long' if LONG else 'ci'} run, tone {frequency:.4f} fs, seed {seed}: worst spur {worst:.1f} dBc after "
        f"{TRACK_WINDOWS} TRACK windows, drift {drift_codes:.2f} codes ({drift_codes * TRIM_STEP * 1e15:.0f} fs) per sub-ADC, "
        f"untracked image {untracked:.1f} dBc with the entry trims ({analytic:.1f} dBc from the drift alone), "
        f"{tracked:.1f} dBc with the end trims; trim moves "
        + " / ".join(" ".join(f"{m:+.0f}" for m in move) for move in moves)
        + f" against {' '.join(f'{e:+.2f}' for e in expected)}; enable duty {100 * duty:.2f}% over {max(len(rises) - 1, 0)} intervals ("
        + ", ".join(f"{name} {100 * value:.2f}%" for name, value in zip(names, each))
        + f"), TRACK after {acquire_windows} windows ({track_cycle - enabled} cycles), CAL_STATUS {status}, "
        f"{time.monotonic() - started:.0f} s"
    )
    return {"worst": worst, "untracked": untracked, "strays": strays, "duty": duty, "status": status}


@cocotb.test(timeout_time=30 if LONG else 5, timeout_unit="ms")
async def test_track_power(dut):
    """In TRACK under a skew drift that would leave an image above -72 dBc, the trims follow it, spurs stay at -72 dBc or lower and the enables are high at most one cycle in 16."""
    failures = []
    for tone in TRACK_TONES:
        result = await track_case(dut, tone, 5)
        label = f"tone {tone:.4f} fs"
        if result["untracked"] <= TRACK_TARGET:
            failures.append(f"{label}: the drift alone would leave {result['untracked']:.1f} dBc, too weak to show tracking")
        if result["worst"] > TRACK_TARGET:
            failures.append(f"{label}: worst spur {result['worst']:.1f} dBc, target {TRACK_TARGET} dBc")
        if result["strays"]:
            failures.append(f"{label}: trims did not follow the drift within {FOLLOW_TOLERANCE} codes: " + ", ".join(result["strays"]))
        if result["duty"] > DUTY_LIMIT:
            failures.append(f"{label}: enables high {100 * result['duty']:.2f}% of cycles, limit {100 * DUTY_LIMIT:.2f}%")
        if result["status"]["state"] != STATE_TRACK:
            failures.append(f"{label}: left TRACK under drift, CAL_STATUS {result['status']}")
    assert not failures, "; ".join(failures)
