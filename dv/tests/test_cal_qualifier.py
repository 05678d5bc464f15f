"""Qualifier freeze and release at the top level, and loop convergence on the large build."""

import os
import time

import cocotb
import numpy as np

from harness.analog_drive import AnalogDrive, CalBench, STATE_HOLD, STATE_TRACK, cal_ctrl, tone_channels
from harness.env import Env
from model import analog
from model import cal_model as cm
from model import cal_study as cs
from model import rsl_model as rm

BUILDS = ("small", "large")
TIMEOUT = 1500

BUILD = os.environ.get("RSL_BUILD", "small")
LONG = os.environ.get("RSL_LONG") == "1"

CORE_RATE = 575e6
WINDOW_LOG2 = 10
WINDOWS = 128
SPUR_TARGET = -75.0
CAPTURE_SAMPLES = 1 << 16
TONE_AMPLITUDE = cs.TONE_AMPLITUDE

STATE_ACQUIRE = 1

# Band half-width is 1% of fs/(2M) around every multiple k fs/(2M)
SMALL_LANES = 4
SMALL_FS = CORE_RATE * SMALL_LANES
BAND = 0.01 / (2 * SMALL_LANES)
INSIDE = 0.8 * BAND
OUTSIDE = 2 * BAND

# A window turn takes about 1650 cycles at F = 1024
WINDOW_CYCLES = 2600

# Window spacing while every reference set is frozen, (16 - 1) * (2^10 + 512) cycles plus the window
TRACK_GAP = 15 * 1536
FROZEN_WINDOW_CYCLES = TRACK_GAP + 1024 + 2 * rm.DEFAULT_FRAME

# Model verdicts are taken over windows at these word offsets, and must agree
VERDICT_STARTS = (0, 4099, 37813, 120011, 300007)


# Model side


def model_reasons(channels, frequencies, amplitude, lanes, rate):
    """Freeze reasons of each channel's reference set from cal_model, at unity coefficients and centred trims.

    The channels are fresh copies of the drive's analog models (same seed), so the drive is left alone.
    """
    verdicts = []
    for c, adc in enumerate(channels):
        tone = adc.tones[0]
        tone.frequency = frequencies[c] * rate
        tone.amplitude = amplitude
        adc.trims = np.zeros(lanes)
        found = set()
        for start in VERDICT_STARTS:
            adc.next_word = start
            codes, over = adc.words((1 << WINDOW_LOG2) + 2)
            samples = cm.correct(codes.reshape(-1), 0, cm.GAIN_UNITY)
            window = cm.window_stats(samples, over.reshape(-1), 0, WINDOW_LOG2, lanes, cm.QUAL)
            found.add(cm.qualify(window, lanes, cm.CalConfig(log2n=WINDOW_LOG2)))
        assert len(found) == 1, f"channel {c} at {frequencies[c]:.5f} fs: model verdict depends on the window start {sorted(found)}"
        verdicts.append(found.pop())
    return verdicts


def model_band(channels, lanes):
    """Band test of each channel's squares window from cal_model, at unity coefficients and centred trims."""
    verdicts = []
    for c, adc in enumerate(channels):
        adc.trims = np.zeros(lanes)
        found = set()
        for start in VERDICT_STARTS:
            adc.next_word = start
            codes, over = adc.words((1 << WINDOW_LOG2) + 2)
            samples = cm.correct(codes.reshape(-1), 0, cm.GAIN_UNITY)
            window = cm.window_stats(samples, over.reshape(-1), 0, WINDOW_LOG2, lanes, cm.SQUARES)
            found.add(cm.band_content(window))
        assert len(found) == 1, f"channel {c}: model band test depends on the window start"
        verdicts.append(found.pop())
    return verdicts


def reason_names(reasons):
    names = [name for bit, name in ((cm.FREEZE_OVERLOAD, "overload"), (cm.FREEZE_POWER, "power"), (cm.FREEZE_TONE, "tone")) if reasons & bit]
    return "+".join(names) or "none"


# Bench side


async def start_bench(dut, channels, seed, groups=(0,)):
    env = Env(dut, seed, analog=channels)
    drive = AnalogDrive(env, channels)
    await drive.start()
    benches = [CalBench(env, drive, group) for group in groups]
    for bench in benches:
        await bench.wait_stream()
    return env, drive, benches


def set_tones(drive, frequencies, amplitude, rate):
    for adc, frequency in zip(drive.channels, frequencies):
        adc.tones[0].frequency = frequency * rate
        adc.tones[0].amplitude = amplitude
    drive.recompute()


async def cal_irq(env, group=0):
    return (await env.read(rm.REG_CAL_IRQ_STATUS) >> (8 * group)) & 0xFF


async def clear_cal_irq(env, group=0):
    await env.write(rm.REG_CAL_IRQ_STATUS, 0xFF << (8 * group))


async def enable_groups(benches, hold=False):
    """Write CAL_CTRL of every bench's group and commit them together."""
    env = benches[0].env
    for bench in benches[1:]:
        await env.write(bench.addr(0), cal_ctrl(hold=hold))
    return await benches[0].commit(cal_ctrl(hold=hold))


def values(snapshot):
    """COEF_ACTIVE and TRIM_ACTIVE values keyed by (channel, sub-ADC), without the read cycles."""
    coefs, trims = snapshot
    return {key: tuple(value) for key, (_, value) in coefs.items()}, {key: value for key, (_, value) in trims.items()}


def changed_on(first, last, channel):
    return [key for key in first if key[0] == channel and first[key] != last[key]]


async def windows_until(bench, count, limit, what):
    """Poll CAL_WINDOWS up to count within a cycle limit, and return the cycles of the count changes."""
    marks = len(bench.polls)
    await bench.run_windows(count, cycle_limit=limit)
    changes, last = [], None
    for cycle, value in bench.polls[marks:]:
        if value != last:
            changes.append((cycle, value))
            last = value
    bench.env.dut._log.info(f"{what}: CAL_WINDOWS {bench.windows} in cycle {bench.env.cycle()}")
    return changes


def check_spacing(changes, minimum, label):
    """Successive window completions lie at least minimum cycles apart, to the resolution of the polls."""
    gaps = [(b[0] - a[0], b[1]) for a, b in zip(changes, changes[1:]) if b[1] == a[1] + 1]
    short = [(gap, count) for gap, count in gaps if gap < minimum - 256]
    assert not short, f"{label}: windows completed {short[:3]} cycles apart, expected at least {minimum}"
    return gaps


async def hold_all(benches):
    await enable_groups(benches, hold=True)
    env = benches[0].env
    await env.cycles(2 * rm.DEFAULT_FRAME // env.num_lanes + 600)
    for bench in benches:
        state = await bench.status()
        assert state["state"] == STATE_HOLD, f"group {bench.group}: CAL_STATUS.STATE {state['state']} after HOLD"


async def spur_measure(env, drive, benches, frequencies, rate):
    """Worst interleave spur of each channel, with COEF_ACTIVE and TRIM_ACTIVE checked fixed around the capture."""
    lanes = env.num_lanes
    before = [await bench.snapshot() for bench in benches]
    beats = CAPTURE_SAMPLES // lanes
    drive.start_capture()
    await env.cycles(beats + 8)
    drive.stop_capture()
    after = [await bench.snapshot() for bench in benches]
    for first, last in zip(before, after):
        for name, a, b in zip(("COEF_ACTIVE", "TRIM_ACTIVE"), values(first), values(last)):
            moved = [key for key in a if a[key] != b[key]]
            assert not moved, f"{name} changed during the capture in HOLD: {moved}"

    levels = {}
    for bench in benches:
        for c in bench.channels:
            cycles, samples, _ = drive.beats(c)
            assert len(cycles) >= beats and not np.any(np.diff(cycles[:beats]) != 1), f"channel {c}: gap in the captured beats"
            levels[c] = cs.spur_levels(samples[:beats].reshape(-1), frequencies[c] * rate, lanes, rate)
    return levels


def worst_of(level):
    f, value = max(level.items(), key=lambda item: item[1])
    return value, f


def describe(levels, rate):
    parts = []
    for c, level in levels.items():
        value, f = worst_of(level)
        parts.append(f"ch{c} {value:.1f} dBc at {f / rate:.4f} fs")
    return ", ".join(parts)


async def check_frozen(bench, expected, label, states=(STATE_ACQUIRE,)):
    """CAL_STATUS against the model, FROZEN and FREEZE_REASON as the OR over the reference sets."""
    state = await bench.status()
    reason = 0
    for value in expected:
        reason |= value
    frozen = int(reason != 0)
    assert state["state"] in states, f"{label}: CAL_STATUS.STATE {state['state']}, expected one of {states}"
    assert state["frozen"] == frozen, f"{label}: FROZEN {state['frozen']}, expected {frozen} (model reasons {expected})"
    assert state["freeze_reason"] == reason, (
        f"{label}: FREEZE_REASON {state['freeze_reason']} ({reason_names(state['freeze_reason'])}), "
        f"expected {reason} ({reason_names(reason)})"
    )
    return state


# Tests


@cocotb.test(timeout_time=3, timeout_unit="ms", skip=BUILD != "small")
@cocotb.parametrize(k=(1, 2))
async def test_band_centre_inside_outside(dut, k):
    """A tone at k fs/8, then just inside the band, then one band width outside it, with +-32 LSB offsets."""
    started = time.monotonic()
    seed = 10 + k
    side = 1 if k == 1 else -1
    centre = k / (2 * SMALL_LANES)
    steps = (("centre", centre), ("inside", centre + side * INSIDE), ("outside", centre + side * OUTSIDE))
    expected = {name: model_reasons(tone_channels(2, SMALL_LANES, 0.0, seed), (f, f), TONE_AMPLITUDE, SMALL_LANES, SMALL_FS) for name, f in steps}
    dut._log.info(f"model verdicts k={k}: " + ", ".join(f"{name} {[reason_names(r) for r in v]}" for name, v in expected.items()))
    # A tone exactly on an even multiple is a constant in every sub-ADC, so it has no power once the means are removed
    centre_reasons = cm.FREEZE_TONE | (cm.FREEZE_POWER if k % 2 == 0 else 0)
    assert all(r == centre_reasons for r in expected["centre"]), "model verdicts at the centre do not fit the case"
    assert all(r == cm.FREEZE_TONE for r in expected["inside"]), "model does not freeze the tone inside the band on tone alone"
    assert expected["outside"] == [0, 0], "model freezes the tone outside the band"

    channels = tone_channels(2, SMALL_LANES, centre * SMALL_FS, seed)
    env, drive, (bench,) = await start_bench(dut, channels, seed)
    try:
        await clear_cal_irq(env)
        start = values(await bench.snapshot())
        await bench.commit(cal_ctrl())
        windows = 0

        # Frozen at the centre and just inside
        for name, frequency in steps[:2]:
            set_tones(drive, (frequency, frequency), TONE_AMPLITUDE, SMALL_FS)
            await clear_cal_irq(env)
            changes = await windows_until(bench, windows + 2, 2 * FROZEN_WINDOW_CYCLES + WINDOW_CYCLES, f"k={k} {name}")
            windows = bench.windows
            await check_frozen(bench, expected[name], f"k={k} {name} ({frequency:.5f} fs)")
            irq = await cal_irq(env)
            now = values(await bench.snapshot())
            moved = [key for c in bench.channels for part in (0, 1) for key in changed_on(start[part], now[part], c)]
            gaps = check_spacing(changes[1:], TRACK_GAP + (1 << WINDOW_LOG2), f"k={k} {name}")
            dut._log.info(
                f"RESULT qualifier k={k} {name} {frequency:.5f} fs: FROZEN 1 reason {reason_names(expected[name][0])} after {windows} windows, "
                f"CAL_IRQ 0x{irq:02X}, window spacing {[gap for gap, _ in gaps]} cycles, coefficient or trim changes {len(moved)}"
            )
            assert not moved, f"k={k} {name}: COEF_ACTIVE or TRIM_ACTIVE changed while frozen: {moved[:6]}"
            if name == "centre":
                assert irq & (1 << cm.IRQ_FREEZE_ON), f"k={k} centre: CAL_IRQ_FREEZE_ON not raised (CAL_IRQ_STATUS 0x{irq:02X})"
            assert not irq & (1 << cm.IRQ_FREEZE_OFF), f"k={k} {name}: CAL_IRQ_FREEZE_OFF raised while frozen (0x{irq:02X})"

        # One band width outside, the freeze lifts and the loops converge
        name, frequency = steps[2]
        set_tones(drive, (frequency, frequency), TONE_AMPLITUDE, SMALL_FS)
        await clear_cal_irq(env)
        released = windows
        limit = FROZEN_WINDOW_CYCLES + WINDOWS * (WINDOW_CYCLES + 2 * rm.DEFAULT_FRAME // SMALL_LANES)
        await windows_until(bench, released + 1 + WINDOWS, limit, f"k={k} {name}")
        await check_frozen(bench, expected[name], f"k={k} {name} ({frequency:.5f} fs)", (STATE_ACQUIRE, STATE_TRACK))
        irq = await cal_irq(env)
        assert irq & (1 << cm.IRQ_FREEZE_OFF), f"k={k} outside: CAL_IRQ_FREEZE_OFF not raised (CAL_IRQ_STATUS 0x{irq:02X})"
        await hold_all([bench])
        assert not drive.trim_errors(), "trim_code changed while trim_load was high: " + "; ".join(drive.trim_errors()[:4])
        levels = await spur_measure(env, drive, [bench], {c: frequency for c in bench.channels}, SMALL_FS)
        worst = max(worst_of(level)[0] for level in levels.values())
        dut._log.info(
            f"RESULT qualifier k={k} outside {frequency:.5f} fs: FREEZE_OFF raised, worst spur {worst:.1f} dBc "
            f"{bench.windows - released} windows after the release ({time.monotonic() - started:.0f} s) [{describe(levels, SMALL_FS)}]"
        )
        assert worst <= SPUR_TARGET, f"k={k} outside {frequency:.5f} fs: worst spur {worst:.1f} dBc, target {SPUR_TARGET} dBc"
    finally:
        drive.stop()


@cocotb.test(timeout_time=3, timeout_unit="ms", skip=BUILD != "small")
async def test_one_channel_in_band(dut):
    """Channel 0 at fs/8 and channel 1 at 5 fs/24: only channel 0's reference set freezes."""
    started = time.monotonic()
    seed = 21
    tones = (1 / 8, 5 / 24)
    expected = model_reasons(tone_channels(2, SMALL_LANES, 0.0, seed), tones, TONE_AMPLITUDE, SMALL_LANES, SMALL_FS)
    dut._log.info(f"model verdicts: {[reason_names(r) for r in expected]}")
    assert expected == [cm.FREEZE_TONE, 0], f"model verdicts {expected}, wanted tone on channel 0 alone"

    channels = tone_channels(2, SMALL_LANES, 0.0, seed)
    for adc, frequency in zip(channels, tones):
        adc.tones[0].frequency = frequency * SMALL_FS
    env, drive, (bench,) = await start_bench(dut, channels, seed)
    try:
        await clear_cal_irq(env)
        start = values(await bench.snapshot())
        await bench.commit(cal_ctrl())
        limit = WINDOWS * (WINDOW_CYCLES + 2 * rm.DEFAULT_FRAME // SMALL_LANES)
        changes = await windows_until(bench, WINDOWS, limit, "one channel in band")
        state = await check_frozen(bench, expected, "channel 0 in band")
        irq = await cal_irq(env)
        await hold_all([bench])
        now = values(await bench.snapshot())
        frozen_moves = changed_on(start[0], now[0], 0) + changed_on(start[1], now[1], 0)
        running_moves = changed_on(start[0], now[0], 1) + changed_on(start[1], now[1], 1)
        levels = await spur_measure(env, drive, [bench], {0: tones[0], 1: tones[1]}, SMALL_FS)
        worst, at = worst_of(levels[1])
        dut._log.info(
            f"RESULT qualifier one channel in band: FROZEN {state['frozen']} reason {reason_names(state['freeze_reason'])}, "
            f"CAL_IRQ 0x{irq:02X}, channel 0 changes {len(frozen_moves)}, channel 1 changes {len(running_moves)}, "
            f"channel 1 worst spur {worst:.1f} dBc at {at / SMALL_FS:.4f} fs after {bench.windows} windows "
            f"in {changes[-1][0] - changes[0][0]} cycles ({time.monotonic() - started:.0f} s)"
        )
        assert not frozen_moves, f"channel 0 COEF_ACTIVE or TRIM_ACTIVE changed while its set was frozen: {frozen_moves[:6]}"
        assert running_moves, "channel 1 coefficients never moved"
        assert irq & (1 << cm.IRQ_FREEZE_ON), f"CAL_IRQ_FREEZE_ON not raised (0x{irq:02X})"
        assert not irq & (1 << cm.IRQ_FREEZE_OFF), f"CAL_IRQ_FREEZE_OFF raised with channel 0 in band (0x{irq:02X})"
        assert worst <= SPUR_TARGET, f"channel 1 worst spur {worst:.1f} dBc, target {SPUR_TARGET} dBc"
    finally:
        drive.stop()


@cocotb.test(timeout_time=2, timeout_unit="ms", skip=BUILD != "small")
async def test_low_power(dut):
    """A -50 dBFS tone freezes on power, and raising it to -1 dBFS lifts the freeze."""
    seed = 31
    tone = 5 / 24
    quiet = 2048 * 10 ** (-50 / 20)

    # Offsets of +-8 LSB keep the mean square of both channels under CAL_QUAL_POWER
    def analog():
        return tone_channels(2, SMALL_LANES, tone * SMALL_FS, seed, amplitude=quiet, offset_range=8.0)

    expected_quiet = model_reasons(analog(), (tone, tone), quiet, SMALL_LANES, SMALL_FS)
    expected_loud = model_reasons(analog(), (tone, tone), TONE_AMPLITUDE, SMALL_LANES, SMALL_FS)
    dut._log.info(f"model verdicts: -50 dBFS {[reason_names(r) for r in expected_quiet]}, -1 dBFS {[reason_names(r) for r in expected_loud]}")
    assert all(r & cm.FREEZE_POWER for r in expected_quiet) and expected_loud == [0, 0], "model verdicts do not fit the case"

    env, drive, (bench,) = await start_bench(dut, analog(), seed)
    try:
        await clear_cal_irq(env)
        start = values(await bench.snapshot())
        await bench.commit(cal_ctrl())

        # Quiet input
        changes = await windows_until(bench, 3, 3 * FROZEN_WINDOW_CYCLES + WINDOW_CYCLES, "-50 dBFS")
        state = await check_frozen(bench, expected_quiet, "-50 dBFS")
        irq = await cal_irq(env)
        now = values(await bench.snapshot())
        moved = [key for c in bench.channels for part in (0, 1) for key in changed_on(start[part], now[part], c)]
        gaps = check_spacing(changes[1:], TRACK_GAP + (1 << WINDOW_LOG2), "-50 dBFS")
        dut._log.info(
            f"RESULT qualifier -50 dBFS: FROZEN {state['frozen']} reason {reason_names(state['freeze_reason'])}, "
            f"CAL_IRQ 0x{irq:02X}, window spacing {[gap for gap, _ in gaps]} cycles, changes {len(moved)}"
        )
        assert irq & (1 << cm.IRQ_FREEZE_ON), f"-50 dBFS: CAL_IRQ_FREEZE_ON not raised (0x{irq:02X})"
        assert not moved, f"-50 dBFS: COEF_ACTIVE or TRIM_ACTIVE changed while frozen: {moved[:6]}"

        # Loud input, the freeze lifts after one frozen window at most
        set_tones(drive, (tone, tone), TONE_AMPLITUDE, SMALL_FS)
        await clear_cal_irq(env)
        released = bench.windows
        changes = await windows_until(bench, released + 8, 2 * FROZEN_WINDOW_CYCLES + 8 * WINDOW_CYCLES, "-1 dBFS")
        state = await check_frozen(bench, expected_loud, "-1 dBFS")
        irq = await cal_irq(env)
        now = values(await bench.snapshot())
        resumed = {c: changed_on(start[0], now[0], c) for c in bench.channels}
        quick = [(b[0] - a[0]) for a, b in zip(changes[2:], changes[3:])]
        dut._log.info(
            f"RESULT qualifier -1 dBFS: FROZEN {state['frozen']}, CAL_IRQ 0x{irq:02X}, "
            f"coefficient changes per channel {[len(v) for v in resumed.values()]}, window spacing {quick} cycles"
        )
        assert irq & (1 << cm.IRQ_FREEZE_OFF), f"-1 dBFS: CAL_IRQ_FREEZE_OFF not raised (0x{irq:02X})"
        assert all(resumed.values()), f"calibration did not resume: coefficient changes {resumed}"
        assert max(quick, default=0) < TRACK_GAP, f"windows still at the tracking rate after the release: {quick}"
    finally:
        drive.stop()


@cocotb.test(timeout_time=2, timeout_unit="ms", skip=BUILD != "small")
async def test_idle_with_offsets(dut):
    """An idle input whose offsets leave 20 LSB of common DC freezes on power."""
    seed = 32
    offsets = np.array([30.0, 25.0, 12.0, 13.0])

    def analog_models():
        channels = tone_channels(2, SMALL_LANES, 0.2 * SMALL_FS, seed, amplitude=0.0)
        for adc in channels:
            adc.offsets = offsets.copy()
        return channels

    expected = model_reasons(analog_models(), (0.2, 0.2), 0.0, SMALL_LANES, SMALL_FS)
    dut._log.info(f"model verdicts: {[reason_names(r) for r in expected]}")
    assert expected == [cm.FREEZE_POWER, cm.FREEZE_POWER], "model does not freeze the idle input on power alone"

    env, drive, (bench,) = await start_bench(dut, analog_models(), seed)
    try:
        await clear_cal_irq(env)
        start = values(await bench.snapshot())
        await bench.commit(cal_ctrl())
        changes = await windows_until(bench, 3, 3 * FROZEN_WINDOW_CYCLES + WINDOW_CYCLES, "idle with offsets")
        state = await check_frozen(bench, expected, "idle with offsets")
        irq = await cal_irq(env)
        now = values(await bench.snapshot())
        moved = [key for c in bench.channels for part in (0, 1) for key in changed_on(start[part], now[part], c)]
        gaps = check_spacing(changes[1:], TRACK_GAP + (1 << WINDOW_LOG2), "idle with offsets")
        dut._log.info(
            f"RESULT qualifier idle with offsets: FROZEN {state['frozen']} reason {reason_names(state['freeze_reason'])}, "
            f"CAL_IRQ 0x{irq:02X}, window spacing {[gap for gap, _ in gaps]} cycles, changes {len(moved)}"
        )
        assert irq & (1 << cm.IRQ_FREEZE_ON), f"CAL_IRQ_FREEZE_ON not raised (0x{irq:02X})"
        assert not moved, f"COEF_ACTIVE or TRIM_ACTIVE changed while frozen: {moved[:6]}"
    finally:
        drive.stop()


@cocotb.test(timeout_time=3, timeout_unit="ms", skip=BUILD != "small")
async def test_weak_tone_in_band(dut):
    """A tone 30 dB below the signal at fs/8 on channel 0 holds its set frozen on the band test until it goes."""
    seed = 33
    main = 0.2
    weak = analog.Tone(TONE_AMPLITUDE * 10 ** (-30 / 20), SMALL_FS / (2 * SMALL_LANES), 0.9)

    def analog_models():
        channels = tone_channels(2, SMALL_LANES, main * SMALL_FS, seed)
        channels[0].tones.append(analog.Tone(weak.amplitude, weak.frequency, weak.phase))
        return channels

    verdicts = model_reasons(analog_models(), (main, main), TONE_AMPLITUDE, SMALL_LANES, SMALL_FS)
    band = model_band(analog_models(), SMALL_LANES)
    dut._log.info(f"model verdicts {[reason_names(r) for r in verdicts]}, band test {band}")
    assert verdicts == [0, 0] and band == [True, False], "model verdicts do not fit the case"

    channels = analog_models()
    env, drive, (bench,) = await start_bench(dut, channels, seed)
    try:
        await clear_cal_irq(env)
        start = values(await bench.snapshot())
        await bench.commit(cal_ctrl())
        limit = 24 * (WINDOW_CYCLES + 2 * rm.DEFAULT_FRAME // SMALL_LANES)
        await windows_until(bench, 24, limit, "weak tone in band")
        state = await check_frozen(bench, [cm.FREEZE_TONE, 0], "weak tone in band")
        irq = await cal_irq(env)
        now = values(await bench.snapshot())
        held = changed_on(start[0], now[0], 0) + changed_on(start[1], now[1], 0)
        running = changed_on(start[0], now[0], 1)
        dut._log.info(
            f"RESULT qualifier weak tone in band: FROZEN {state['frozen']} reason {reason_names(state['freeze_reason'])}, "
            f"CAL_IRQ 0x{irq:02X}, channel 0 changes {len(held)}, channel 1 changes {len(running)}"
        )
        assert not held, f"channel 0 COEF_ACTIVE or TRIM_ACTIVE changed under the band freeze: {held[:6]}"
        assert running, "channel 1 coefficients never moved"
        assert irq & (1 << cm.IRQ_FREEZE_ON), f"CAL_IRQ_FREEZE_ON not raised (0x{irq:02X})"
        assert not irq & (1 << cm.IRQ_FREEZE_OFF), f"CAL_IRQ_FREEZE_OFF raised under a steady band freeze (0x{irq:02X})"

        # Without the weak tone the next squares window lifts the freeze
        drive.channels[0].tones.pop()
        drive.recompute()
        await clear_cal_irq(env)
        released = bench.windows
        await windows_until(bench, released + 6, 6 * (WINDOW_CYCLES + 2 * rm.DEFAULT_FRAME // SMALL_LANES), "weak tone gone")
        state = await check_frozen(bench, [0, 0], "weak tone gone")
        irq = await cal_irq(env)
        now = values(await bench.snapshot())
        resumed = changed_on(start[0], now[0], 0)
        dut._log.info(f"RESULT qualifier weak tone gone: FROZEN {state['frozen']}, CAL_IRQ 0x{irq:02X}, channel 0 changes {len(resumed)}")
        assert irq & (1 << cm.IRQ_FREEZE_OFF), f"CAL_IRQ_FREEZE_OFF not raised (0x{irq:02X})"
        assert resumed, "channel 0 did not resume"
    finally:
        drive.stop()


LARGE_TONES = ((5 / 24, 41),) + (((0.02, 42), (0.4413, 43), (0.48, 44)) if LONG else ())


@cocotb.test(timeout_time=3, timeout_unit="ms", skip=BUILD != "large")
@cocotb.parametrize(case=LARGE_TONES)
async def test_large_convergence(dut, case):
    """Both groups of the large build without pair mode, every interleave spur of every channel after 128 windows."""
    started = time.monotonic()
    tone, seed = case
    lanes, channels_count = 8, 4
    rate = CORE_RATE * lanes
    nearest = round(tone * 2 * lanes) / (2 * lanes)
    assert abs(tone - nearest) > 4 * 0.01 / (2 * lanes), f"tone {tone} fs lies near an exclusion band of the large build"

    channels = tone_channels(channels_count, lanes, tone * rate, seed)
    env, drive, benches = await start_bench(dut, channels, seed, groups=(0, 1))
    try:
        assert int(dut.afe_pair_mode.value) == 0, "pair mode selected on a default large build"
        await clear_cal_irq(env, 0)
        await clear_cal_irq(env, 1)
        await enable_groups(benches)
        limit = WINDOWS * (WINDOW_CYCLES + 2 * rm.DEFAULT_FRAME // lanes)
        for bench in benches:
            await windows_until(bench, WINDOWS, limit, f"large group {bench.group}")
        states = [await bench.status() for bench in benches]
        await hold_all(benches)
        assert not drive.trim_errors(), "trim_code changed while trim_load was high: " + "; ".join(drive.trim_errors()[:4])
        levels = await spur_measure(env, drive, benches, {c: tone for c in range(channels_count)}, rate)
        worst = {c: worst_of(level)[0] for c, level in levels.items()}
        dut._log.info(
            f"RESULT cal_large tone {tone:.5f} fs, seed {seed}: worst spur {max(worst.values()):.1f} dBc after {WINDOWS} windows, "
            f"gears {[(s['gear_offset'], s['gear_gain'], s['gear_skew']) for s in states]}, "
            f"frozen {[s['frozen'] for s in states]} ({time.monotonic() - started:.0f} s) [{describe(levels, rate)}]"
        )
        assert all(s["frozen"] == 0 for s in states), f"a group froze on a legal tone: {states}"
        missed = {c: round(v, 1) for c, v in worst.items() if v > SPUR_TARGET}
        assert not missed, f"spur target {SPUR_TARGET} dBc missed on channels {missed}"
    finally:
        drive.stop()
