"""Top-level cases from the review of the calibration as built."""

import copy
import os
import time

import cocotb
import numpy as np

from harness import cal_expect as ce
from harness.analog_drive import STATE_TRACK, EnableCounter, cal_addr, cal_ctrl, tone_channels
from harness.cal_align import align
from model import analog
from model import cal_model as cm
from model import rsl_model as rm
from test_cal_track import enable_handles

BUILDS = ("small", "large")
TIMEOUT = 1500

BUILD = os.environ.get("RSL_BUILD", "small")
LANES = 8 if BUILD == "large" else 4
CHANNELS = 4 if BUILD == "large" else 2
RATE = ce.sample_rate(LANES)

ACQUIRE_TARGET = -75.0
TRACK_TARGET = -72.0
DUTY_LIMIT = 1 / 16
WINDOWS = 128
TRIM_STEP = analog.TRIM_STEP

# About 1650 cycles per window turn at F = 1024, and (16 - 1) * (2^10 + 512) more between
# windows at the tracking rate
WINDOW_CYCLES = 2600
TRACK_GAP = 15 * 1536
TRACK_WINDOW_CYCLES = TRACK_GAP + 1024 + 2 * rm.DEFAULT_FRAME

# The model enters TRACK after about 210 windows, and after up to about 450 with 1 LSB rms noise
CONVERGE_WINDOWS = 320
NOISY_CONVERGE_WINDOWS = 640

IDLE_OFFSETS = (30.0, 25.0, 12.0, 13.0)
SECOND_TONE = 2048 * 10 ** (-31 / 20)

# Sub-ADC 1 of channel 0 drifts late at 0.05 ps per ms of sample time
DRIFT = 0.05e-12 / 1e-3

LIMIT_SKEWS = (2e-12,) + (-2e-12,) * 7

# The trims start at their ideal relative positions 20 codes above the centre, so that re-centering
# drives sub-ADC 0 into the lower limit within the run. From the centre that takes several hundred
# windows, because the gear-0 moves first carry the mean upwards.
LIMIT_START = (8,) + (168,) * 7
LIMIT_TONE = 0.48


def idle_channel(offsets, seed, noise=0.5):
    """A channel with no signal, its offsets and white noise only."""
    return analog.TiAdc(LANES, RATE, [analog.Tone(0.0, 0.2 * RATE)], offsets=np.array(offsets), noise=noise, seed=seed)


async def poll_windows(bench, target, limit, stall=40000, every=None):
    """Poll CAL_WINDOWS up to target, calling every(count) on each change. Fails on a stall or past limit cycles."""
    env = bench.env
    start = env.cycle()
    last, changed = await ce.windows_count(bench), start
    while last < target:
        await env.cycles(128)
        value = await ce.windows_count(bench)
        now = env.cycle()
        if value != last:
            last, changed = value, now
            if every is not None:
                await every(value)
        elif now - changed > stall:
            raise AssertionError(f"CAL_WINDOWS stayed at {last} for {now - changed} cycles, wanted {target}; CAL_STATUS {await bench.status()}")
        if now - start > limit:
            raise AssertionError(f"CAL_WINDOWS {last} of {target} after {now - start} cycles; CAL_STATUS {await bench.status()}")
    bench.windows = last
    return last


async def until_converged(bench, window_limit):
    """Poll until CAL_IRQ_CONVERGED or CAL_STATUS.CONVERGED. Returns (converged, windows)."""
    env = bench.env
    changed, last = env.cycle(), await ce.windows_count(bench)
    while True:
        await env.cycles(512)
        irq = await ce.cal_irq(env, bench.group)
        state = await bench.status()
        count = await ce.windows_count(bench)
        if irq & (1 << cm.IRQ_CONVERGED) or state["converged"]:
            return True, count
        if count >= window_limit:
            return False, count
        if count != last:
            last, changed = count, env.cycle()
        elif env.cycle() - changed > 2 * TRACK_WINDOW_CYCLES:
            raise AssertionError(f"CAL_WINDOWS stayed at {count} for {env.cycle() - changed} cycles; CAL_STATUS {state}")


def duty_over(counter, first, last):
    """Enable duty from the first statistics enable rise in first..last to the last one."""
    rises = counter.rises(0, first, last)
    if len(rises) >= 3:
        first, last = rises[0], rises[-1]
    return counter.high_cycles(first, last) / max(last - first, 1), max(len(rises) - 1, 0)


def state_worst(drive, snapshot, channels, frequency, extra=()):
    """Worst spur over the channels at the coefficients and trims of a snapshot, from the analog model."""
    figures = []
    for c in channels:
        offsets, gains, trims = ce.channel_state(snapshot, c, LANES)
        level = ce.state_spurs(drive.channels[c], offsets, gains, trims, frequency * RATE, extra=extra)
        figures.append(ce.worst(level)[0])
    return max(figures)


@cocotb.test(timeout_time=3, timeout_unit="ms", skip=BUILD != "small")
async def test_idle_offsets(dut):
    """Idle input with offsets +30, +25, +12 and +13 LSB freezes on power, and gains and trims stay put."""
    started = time.monotonic()
    seed = 101
    channels = [idle_channel(IDLE_OFFSETS, seed * 10 + c) for c in range(CHANNELS)]

    # Raw and mean-removed power of one qualifier window in LSB squared, and the model's verdicts
    adc = copy.deepcopy(channels[0])
    codes, over = adc.words((1 << 10) + 2)
    window = cm.window_stats(cm.correct(codes.reshape(-1), 0, cm.GAIN_UNITY), over.reshape(-1), 0, 10, LANES, cm.QUAL)
    raw = sum(window.diff_sq) + sum(window.sum_sq)
    dc = sum((t * t) >> 10 for t in window.pair_sum)
    scale = 4 * 1024 * LANES * 256
    power = f"raw {raw / scale:.1f} LSB^2, mean-removed {(raw - dc) / scale:.2f} LSB^2, model verdicts {ce.model_verdicts(channels)}"

    env, drive, (bench,) = await ce.start_bench(dut, channels, seed)
    reasons = []
    try:
        start = await ce.stable_snapshot(bench)
        await ce.clear_cal_irq(env)
        await bench.commit(cal_ctrl())
        await ce.wait_windows(bench, 1, 3 * WINDOW_CYCLES)
        begin = env.cycle()
        while env.cycle() - begin < 5 * TRACK_WINDOW_CYCLES:
            reasons.append((await bench.status())["freeze_reason"])
            await env.cycles(4096)
        windows = await ce.windows_count(bench)
        end = await ce.stable_snapshot(bench)
        irq = await ce.cal_irq(env)
    finally:
        drive.stop()

    gains = {c: ce.gains_moved(start, end, c) for c in range(CHANNELS)}
    trims = {c: ce.moved(start, end, c, 1) for c in range(CHANNELS)}
    states = {c: ce.channel_state(end, c, LANES) for c in range(CHANNELS)}
    spread = {c: (min(states[c][1]), max(states[c][1])) for c in range(CHANNELS)}
    trim_range = {c: (min(states[c][2]), max(states[c][2])) for c in range(CHANNELS)}
    unfrozen = sum(1 for r in reasons if not r & cm.FREEZE_POWER)
    dut._log.info(
        f"RESULT cal_review idle offsets: {power}; power freeze in {len(reasons) - unfrozen} of {len(reasons)} polls, "
        f"{windows} windows, CAL_IRQ 0x{irq:02X}, gains moved {sum(map(len, gains.values()))} (range {spread}), "
        f"trims moved {sum(map(len, trims.values()))} (range {trim_range}) ({time.monotonic() - started:.0f} s)"
    )
    assert not unfrozen, f"no power freeze in {unfrozen} of {len(reasons)} polls (FREEZE_REASON {sorted(set(reasons))})"
    assert not any(gains.values()), f"gains moved on idle input: {gains}"
    assert not any(trims.values()), f"trims moved on idle input: {trims}"


@cocotb.test(timeout_time=4, timeout_unit="ms", skip=BUILD != "small")
async def test_two_tones(dut):
    """A -1 dBFS tone at 0.2 fs with a -31 dBFS tone at fs/8: a freeze, or every spur at -75 dBc after 128 windows."""
    started = time.monotonic()
    seed = 102
    frequency, second = 0.2, 1 / 8
    channels = tone_channels(CHANNELS, LANES, frequency * RATE, seed)
    for c, adc in enumerate(channels):
        adc.tones.append(analog.Tone(SECOND_TONE, second * RATE, 1.1 + c))
    env, drive, (bench,) = await ce.start_bench(dut, channels, seed)
    frozen_at, notes = None, []
    try:
        await bench.commit(cal_ctrl())
        for target in range(1, WINDOWS + 1):
            await ce.wait_windows(bench, target, 2 * TRACK_WINDOW_CYCLES)
            state = await bench.status()
            if state["frozen"] and state["freeze_reason"] & cm.FREEZE_TONE:
                frozen_at = target
                break

        if frozen_at is not None:
            # A freeze must hold, and nothing may move while it does
            first = await ce.stable_snapshot(bench)
            await ce.wait_windows(bench, frozen_at + 2, 3 * TRACK_WINDOW_CYCLES)
            state = await bench.status()
            last = await ce.stable_snapshot(bench)
            changes = [key for c in bench.channels for key in ce.moved(first, last, c)]
            notes.append(f"tone freeze at window {frozen_at}, held {state['frozen']}, changes while frozen {len(changes)}")
            verdict = "freeze"
        else:
            await ce.hold([bench], 2 * rm.DEFAULT_FRAME // LANES + 600)
            levels = await ce.capture_spurs(env, drive, bench.channels, {c: frequency for c in bench.channels}, extra=(second * RATE,))
            worst = max(ce.worst(level)[0] for level in levels.values())
            notes.append(f"no freeze, worst spur {worst:.1f} dBc after {bench.windows} windows [{ce.describe(levels, RATE)}]")
            verdict = "spurs"
    finally:
        drive.stop()
    dut._log.info(f"RESULT cal_review two tones: {'; '.join(notes)} ({time.monotonic() - started:.0f} s)")
    if verdict == "freeze":
        assert state["frozen"] and state["freeze_reason"] & cm.FREEZE_TONE, f"tone freeze did not hold: {state}"
        assert not changes, f"COEF_ACTIVE or TRIM_ACTIVE changed while frozen: {changes[:6]}"
    else:
        assert worst <= ACQUIRE_TARGET, f"no freeze and worst spur {worst:.1f} dBc after {WINDOWS} windows, target {ACQUIRE_TARGET} dBc"


@cocotb.test(timeout_time=6, timeout_unit="ms", skip=BUILD != "small")
async def test_idle_partner(dut):
    """Channel 1 idle: channel 0 converges, raises CONVERGED and the enables drop to one cycle in 16."""
    started = time.monotonic()
    seed = 103
    frequency = 0.3131
    channels = [tone_channels(1, LANES, frequency * RATE, seed)[0], idle_channel((0.0,) * LANES, seed * 10 + 1)]
    env, drive, (bench,) = await ce.start_bench(dut, channels, seed)
    names, handles = enable_handles(dut)
    counter = EnableCounter(env, handles)
    try:
        await ce.clear_cal_irq(env)
        await bench.commit(cal_ctrl())
        enabled = env.cycle()
        counter.start()
        converged, windows = await until_converged(bench, CONVERGE_WINDOWS)
        reached = env.cycle()
        state = await bench.status()
        if converged:
            count = await ce.windows_count(bench)
            await poll_windows(bench, count + 4, 5 * TRACK_WINDOW_CYCLES, stall=2 * TRACK_WINDOW_CYCLES)
        end = env.cycle()
        duty, intervals = duty_over(counter, reached if converged else max(enabled, reached - 40 * 1650), end)
        irq = await ce.cal_irq(env)
        snapshot = await ce.stable_snapshot(bench)
    finally:
        drive.stop()
    worst = state_worst(drive, snapshot, [0], frequency)
    dut._log.info(
        f"RESULT cal_review idle partner: converged {converged} after {windows} windows ({reached - enabled} cycles), "
        f"CAL_IRQ 0x{irq:02X}, CAL_STATUS {state}, enable duty {100 * duty:.2f}% over {intervals} intervals "
        f"{'in TRACK' if converged else 'over the last windows of ACQUIRE'}, channel 0 spur at its state {worst:.1f} dBc "
        f"({time.monotonic() - started:.0f} s)"
    )
    assert converged, f"channel 0 not converged after {windows} windows with channel 1 idle (CAL_STATUS {state})"
    assert irq & (1 << cm.IRQ_CONVERGED), f"CAL_IRQ_CONVERGED not raised (0x{irq:02X})"
    assert duty <= DUTY_LIMIT, f"enables high {100 * duty:.2f}% of cycles after convergence, limit {100 * DUTY_LIMIT:.2f}%"


@cocotb.test(timeout_time=6, timeout_unit="ms", skip=BUILD != "small")
@cocotb.parametrize(partner=("disabled", "disabled and aligned", "reset"))
async def test_stopped_partner(dut, partner):
    """Channel 1 disabled or held in reset: channel 0 calibrates and its trims follow a skew drift."""
    started = time.monotonic()
    seed = 104
    frequency = 0.3131
    channels = tone_channels(CHANNELS, LANES, frequency * RATE, seed)
    env, drive, (bench,) = await ce.start_bench(dut, channels, seed)
    notes, analog_side = [], None
    try:
        if partner == "disabled":
            await env.align_stop(rm.DEFAULT_FRAME, rm.DEFAULT_MFRAME, ch_enable=0b01)
        elif partner == "disabled and aligned":
            analog_side = await align(env, 0b01)
            notes.append(f"locked with channel 0 alone, divider restarts {analog_side.restarts}")
        else:
            dut.adc_rst_n.value = 0b01
        await env.cycles(200)
        lost = (await env.read(rm.REG_CH_IRQ_STATUS) >> 8) & 0xFF
        enables = (await env.read(rm.REG_ALIGN_CTRL) >> 16) & 0xF
        running = (await env.read(rm.REG_STATUS) >> 16) & 0xF
        valid = int(dut.m_axis_tvalid.value)
        notes.append(f"CH_ENABLE 0b{enables:02b}, CH_RUNNING 0b{running:02b}, TVALID 0b{valid:02b}, channel 1 CH_IRQ 0x{lost:02X}")
        assert valid & 1, f"channel 0 stream stopped with channel 1 {partner}"
        assert partner == "reset" or enables == 0b01, f"ALIGN_CTRL.CH_ENABLE reads 0b{enables:02b}"
        dut._log.info(f"{partner} partner: {notes[-1]}")

        # Drift from here on
        now = drive.next_word * LANES / RATE
        drive.skew_drift[0][1] = DRIFT
        drive.base_skews[0][1] -= DRIFT * now
        drive.recompute()
        start = await ce.stable_snapshot(bench)
        await bench.commit(cal_ctrl())
        converged, windows = await until_converged(bench, CONVERGE_WINDOWS)
        notes.append(f"converged {converged} after {windows} windows")
        count = await ce.windows_count(bench)
        await poll_windows(bench, count + 4, 5 * TRACK_WINDOW_CYCLES, stall=2 * TRACK_WINDOW_CYCLES)
        end = await ce.stable_snapshot(bench)
        levels = await ce.capture_spurs(env, drive, [0], {0: frequency})
        state = await bench.status()
    finally:
        drive.stop()
        if analog_side is not None:
            analog_side.stop()
    worst = ce.worst(levels[0])[0]
    drift_codes = DRIFT * (drive.next_word * LANES / RATE - now) / TRIM_STEP
    trims = ce.channel_state(end, 0, LANES)[2]
    moved = ce.moved(start, end, 0, 1)
    dut._log.info(
        f"RESULT cal_review {partner} partner: {'; '.join(notes)}, channel 0 worst spur {worst:.1f} dBc, trims {trims}, "
        f"drift {drift_codes:.1f} codes, CAL_STATUS {state} ({time.monotonic() - started:.0f} s)"
    )
    assert converged, f"channel 0 not converged after {windows} windows with channel 1 {partner}"
    assert moved, "channel 0 trims never moved"
    assert worst <= TRACK_TARGET, f"channel 0 worst spur {worst:.1f} dBc under drift, target {TRACK_TARGET} dBc"


@cocotb.test(timeout_time=8, timeout_unit="ms", skip=BUILD != "small")
@cocotb.parametrize(case=((0.48, 105), (0.02, 106)))
async def test_noise_dither(dut, case):
    """With 1 LSB rms noise, the worst spur over 16 consecutive windows in ACQUIRE and in TRACK."""
    started = time.monotonic()
    frequency, seed = case
    channels = tone_channels(CHANNELS, LANES, frequency * RATE, seed, noise=1.0)
    env, drive, (bench,) = await ce.start_bench(dut, channels, seed)
    figures = {"ACQUIRE": [], "TRACK": []}
    try:
        # A set that converges before window 128 makes the last windows TRACK windows, which
        # come 16 times slower. Window 128 is then still held to the ACQUIRE target.
        await bench.commit(cal_ctrl())
        await poll_windows(bench, WINDOWS, WINDOWS * WINDOW_CYCLES + 16 * TRACK_WINDOW_CYCLES, stall=2 * TRACK_WINDOW_CYCLES)

        async def record(phase):
            snapshot = await ce.stable_snapshot(bench)
            figures[phase].append(state_worst(drive, snapshot, bench.channels, frequency))

        await record("ACQUIRE")
        while len(figures["ACQUIRE"]) < 16:
            await poll_windows(bench, bench.windows + 1, 2 * WINDOW_CYCLES + TRACK_WINDOW_CYCLES)
            state = await bench.status()
            if state["state"] == STATE_TRACK:
                break
            await record("ACQUIRE")

        converged, windows = await until_converged(bench, NOISY_CONVERGE_WINDOWS)
        if converged:
            while len(figures["TRACK"]) < 16:
                await poll_windows(bench, bench.windows + 1, 2 * TRACK_WINDOW_CYCLES, stall=2 * TRACK_WINDOW_CYCLES)
                bench.windows = await ce.windows_count(bench)
                await record("TRACK")
        state = await bench.status()
    finally:
        drive.stop()
    acquire = max(figures["ACQUIRE"])
    track = max(figures["TRACK"], default=None)
    dut._log.info(
        f"RESULT cal_review noise dither {frequency} fs seed {seed}: ACQUIRE worst {acquire:.1f} dBc over {len(figures['ACQUIRE'])} "
        f"windows from {WINDOWS}, TRACK worst {'-' if track is None else f'{track:.1f}'} dBc over {len(figures['TRACK'])} windows, "
        f"converged {converged} after {windows} windows, CAL_STATUS {state} ({time.monotonic() - started:.0f} s); "
        f"per window ACQUIRE {[round(float(v), 1) for v in figures['ACQUIRE']]} TRACK {[round(float(v), 1) for v in figures['TRACK']]}"
    )
    assert acquire <= ACQUIRE_TARGET, f"{frequency} fs: worst spur {acquire:.1f} dBc over windows {WINDOWS} to {WINDOWS + 15}, target {ACQUIRE_TARGET} dBc"
    assert converged, f"{frequency} fs: no convergence after {windows} windows"
    assert track <= TRACK_TARGET, f"{frequency} fs: worst spur {track:.1f} dBc over 16 TRACK windows, target {TRACK_TARGET} dBc"


@cocotb.test(timeout_time=5, timeout_unit="ms", skip=BUILD != "large")
async def test_trim_limit(dut):
    """Skews of (+2, -2, ..., -2) ps on one channel: trims at their ideal relative positions, none held at a limit."""
    started = time.monotonic()
    seed = 107
    frequency = LIMIT_TONE
    channels = tone_channels(CHANNELS, LANES, frequency * RATE, seed)
    channels[0].skews = np.array(LIMIT_SKEWS)
    env, drive, benches = await ce.start_bench(dut, channels, seed, (0,))
    bench = benches[0]
    snapshots = []
    try:
        # Manual trims, loaded by a commit while the group is IDLE
        for k, code in enumerate(LIMIT_START):
            await env.write(rm.coef_addr(rm.REG_TRIM, 0, k), code)
        await bench.commit(cal_ctrl(enable=False))
        await env.cycles(1024)
        loaded = ce.channel_state(await ce.stable_snapshot(bench), 0, LANES)[2]
        assert tuple(loaded) == LIMIT_START, f"TRIM_ACTIVE {loaded} after the manual load of {LIMIT_START}"

        await ce.clear_cal_irq(env)
        await bench.commit(cal_ctrl())

        # Read after 144 and 160 windows, or 8 and 16 windows into TRACK when the group converges
        # first, since TRACK windows come 16 times slower
        converged, count = await until_converged(bench, WINDOWS + 16)
        first = min(count + 8, WINDOWS + 16) if converged else WINDOWS + 16
        for target in (first, first + 8 if converged else first + 16):
            await poll_windows(bench, target, target * WINDOW_CYCLES + 16 * TRACK_WINDOW_CYCLES, stall=2 * TRACK_WINDOW_CYCLES)
            snapshots.append((target, await ce.stable_snapshot(bench)))
            if target == first:
                await ce.clear_cal_irq(env)
        irq = await ce.cal_irq(env)
        state = await bench.status()
        limits = await env.read(cal_addr(0, 0x20))
    finally:
        drive.stop()
    low, high = (limits >> 8) & 0xFF, (limits >> 16) & 0xFF
    failures, notes = [], []
    for target, snapshot in snapshots:
        trims = np.array(ce.channel_state(snapshot, 0, LANES)[2])

        # Position of each sampling instant in codes; ideally one value for every sub-ADC
        position = trims + np.array(LIMIT_SKEWS) / TRIM_STEP
        centre = (position.max() + position.min()) / 2
        error = position - centre
        pinned = [k for k in range(LANES) if trims[k] in (low, high) and abs(error[k]) > 1]
        notes.append(f"after {target} windows trims {trims.tolist()} errors {np.round(error, 1).tolist()}")
        if np.abs(error).max() > 1:
            failures.append(f"window {target}: trims {trims.tolist()} are {np.abs(error).max():.1f} codes from their ideal relative positions")
        if pinned:
            failures.append(f"window {target}: trims {pinned} held at a range limit off their positions")
    dut._log.info(
        f"RESULT cal_review trim limit: {'; '.join(notes)}, CAL_IRQ over the last windows 0x{irq:02X}, CAL_STATUS {state} "
        f"({time.monotonic() - started:.0f} s)"
    )
    assert not failures, "; ".join(failures)
