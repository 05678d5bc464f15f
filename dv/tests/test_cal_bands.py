"""Qualifier exclusion bands, split tones and input conditions, at the top level of both builds."""

import copy
import os
import time

import cocotb

from harness import cal_expect as ce
from harness.analog_drive import cal_ctrl, tone_channels
from model import cal_model as cm
from model import cal_study as cs
from model import rsl_model as rm

BUILDS = ("small", "large")
TIMEOUT = 1500

BUILD = os.environ.get("RSL_BUILD", "small")
LANES = 8 if BUILD == "large" else 4
CHANNELS = 4 if BUILD == "large" else 2
GROUPS = tuple(range(CHANNELS // 2))
RATE = ce.sample_rate(LANES)
BANDS = ce.exclusion_bands(LANES)

TONE = cs.TONE_AMPLITUDE
CLIP = 2600.0  # +3 dBFS
QUIET = 2048 * 10 ** (-50 / 20)
SPUR_TARGET = -75.0
WINDOWS = 128
STATE_ACQUIRE = 1

# Tone positions as fractions of the band half width, 1% of fs/(2M)
INSIDE = 0.95
OUTSIDE = 1.12

# A window turn takes about 1650 cycles at F = 1024. While every reference set is frozen the
# next window waits (16 - 1) * (2^10 + 512) cycles more.
WINDOW_CYCLES = 2600
TRACK_GAP = 15 * 1536
FROZEN_WINDOW_CYCLES = TRACK_GAP + 1024 + 2 * rm.DEFAULT_FRAME

# Legal tones of each build, far from every band
LEGAL = {"small": (0.3131, 5 / 24), "large": (5 / 24, 0.2813)}[BUILD]

# Just-outside tones run to the spur target on the small build, spread over the range
EDGE_SPUR_TONES = ((1, -1, 61), (2, 1, 62), (3, 1, 63))


async def commit_groups(benches, ctrl, enabled=None):
    """CAL_CTRL of the listed groups (default all) and one commit."""
    env = benches[0].env
    enabled = [b.group for b in benches] if enabled is None else enabled
    for bench in benches[1:]:
        await env.write(bench.addr(0), ctrl if bench.group in enabled else cal_ctrl(enable=False))
    return await benches[0].commit(ctrl if benches[0].group in enabled else cal_ctrl(enable=False))


def expected_reasons(channels, groups):
    """Model freeze reason of every group as the OR over its channels, with per-channel verdicts."""
    verdicts = ce.model_verdicts(channels)
    for c, found in enumerate(verdicts):
        assert len(found) == 1, f"channel {c}: model verdict depends on the window start {sorted(found)}"
    per_channel = [found.pop() for found in verdicts]
    return {g: per_channel[2 * g] | per_channel[2 * g + 1] for g in groups}, per_channel


async def first_verdict(env, drive, benches, frequencies):
    """Restart calibration on new tones and return CAL_STATUS and CAL_IRQ of each group after the first window."""
    await commit_groups(benches, cal_ctrl(enable=False))
    ce.set_tones(drive, frequencies, [TONE] * len(frequencies), RATE)

    # The new tone must reach the statistics tap before ENABLE
    await env.cycles(64)
    counts = [await ce.windows_count(bench) for bench in benches]
    for bench in benches:
        await ce.clear_cal_irq(env, bench.group)
    await commit_groups(benches, cal_ctrl())
    for bench, count in zip(benches, counts):
        await ce.wait_windows(bench, count + 1, 3 * WINDOW_CYCLES)
    states = [await bench.status() for bench in benches]
    irqs = [await ce.cal_irq(env, bench.group) for bench in benches]
    return states, irqs, counts


@cocotb.test(timeout_time=3, timeout_unit="ms")
@cocotb.parametrize(band=BANDS)
async def test_band_freeze(dut, band):
    """Tones at the centre of a band, just inside and just outside both edges, with +-32 LSB offsets."""
    started = time.monotonic()
    k, centre, half = band
    seed = 50 + k
    steps = (
        ("centre", centre),
        ("inside below", centre - INSIDE * half),
        ("inside above", centre + INSIDE * half),
        ("outside below", centre - OUTSIDE * half),
        ("outside above", centre + OUTSIDE * half),
    )
    channels = tone_channels(CHANNELS, LANES, centre * RATE, seed)
    env, drive, benches = await ce.start_bench(dut, channels, seed, GROUPS)
    results, failures = [], []
    try:
        for index, (name, frequency) in enumerate(steps):
            probe = copy.deepcopy(channels)
            for adc in probe:
                adc.tones[0].frequency = frequency * RATE
                adc.trims[:] = 0
            expected, _ = expected_reasons(probe, GROUPS)
            frozen = name.startswith(("centre", "inside"))
            # A tone on an even multiple is nearly constant in each sub-ADC, so it fails the power test as well
            assert all(bool(r & cm.FREEZE_TONE) if frozen else r == 0 for r in expected.values()), f"model reasons {expected} at {name}"

            states, irqs, counts = await first_verdict(env, drive, benches, [frequency] * CHANNELS)
            for bench, state, irq in zip(benches, states, irqs):
                label = f"k={k} {name} {frequency:.6f} fs group {bench.group}"
                reason = expected[bench.group]
                results.append(f"{name} g{bench.group} FROZEN {state['frozen']} reason {ce.reason_names(state['freeze_reason'])}")
                if state["state"] != STATE_ACQUIRE:
                    failures.append(f"{label}: CAL_STATUS.STATE {state['state']}, expected ACQUIRE")
                if state["frozen"] != int(frozen) or state["freeze_reason"] != reason:
                    failures.append(
                        f"{label}: FROZEN {state['frozen']} reason {ce.reason_names(state['freeze_reason'])}, "
                        f"expected FROZEN {int(frozen)} reason {ce.reason_names(reason)}"
                    )
                if index == 0 and not irq & (1 << cm.IRQ_FREEZE_ON):
                    failures.append(f"{label}: CAL_IRQ_FREEZE_ON not raised (0x{irq:02X})")

            # Outside a band the loops run at the full rate
            if not frozen:
                begin = env.cycle()
                start = [await ce.stable_snapshot(bench) for bench in benches]
                for bench, count in zip(benches, counts):
                    await ce.wait_windows(bench, count + 3, 3 * WINDOW_CYCLES)
                spent = env.cycle() - begin
                for bench, first in zip(benches, start):
                    now = await ce.stable_snapshot(bench)
                    quiet = [c for c in bench.channels if not ce.moved(first, now, c, 0)]
                    if quiet:
                        failures.append(f"k={k} {name}: no coefficient update on channels {quiet} in two windows")
                results.append(f"{name} two windows in {spent} cycles")
                if spent > 2 * WINDOW_CYCLES + 512:
                    failures.append(f"k={k} {name}: two windows took {spent} cycles, the tracking rate while not frozen")
    finally:
        drive.stop()
    dut._log.info(f"RESULT cal_bands {BUILD} k={k} centre {centre:.5f} fs: " + "; ".join(results) + f" ({time.monotonic() - started:.0f} s)")
    assert not failures, "; ".join(failures)


@cocotb.test(timeout_time=5, timeout_unit="ms", skip=BUILD != "small")
@cocotb.parametrize(case=EDGE_SPUR_TONES)
async def test_band_edge_spurs(dut, case):
    """A tone just outside a band calibrates to the spur target within 128 windows."""
    started = time.monotonic()
    k, side, seed = case
    _, centre, half = BANDS[k - 1]
    frequency = centre + side * OUTSIDE * half
    channels = tone_channels(CHANNELS, LANES, frequency * RATE, seed)
    expected, _ = expected_reasons(channels, GROUPS)
    assert expected == {0: 0}, f"model freezes the tone at {frequency:.6f} fs: {expected}"

    env, drive, benches = await ce.start_bench(dut, channels, seed, GROUPS)
    bench = benches[0]
    try:
        await bench.commit(cal_ctrl())
        frozen_seen = 0
        for target in range(8, WINDOWS + 1, 8):
            await ce.wait_windows(bench, target, 8 * WINDOW_CYCLES + 2 * FROZEN_WINDOW_CYCLES)
            frozen_seen |= (await bench.status())["freeze_reason"]
        state = await bench.status()
        await ce.hold(benches, 2 * rm.DEFAULT_FRAME // LANES + 600)
        assert not drive.trim_errors(), "trim_code changed while trim_load was high: " + "; ".join(drive.trim_errors()[:4])
        levels = await ce.capture_spurs(env, drive, bench.channels, {c: frequency for c in bench.channels})
    finally:
        drive.stop()
    worst = max(ce.worst(level)[0] for level in levels.values())
    dut._log.info(
        f"RESULT cal_bands edge k={k} {frequency:.6f} fs seed {seed}: worst spur {worst:.1f} dBc after {bench.windows} windows, "
        f"freeze reasons seen {ce.reason_names(frozen_seen)}, gears {(state['gear_offset'], state['gear_gain'], state['gear_skew'])} "
        f"[{ce.describe(levels, RATE)}] ({time.monotonic() - started:.0f} s)"
    )
    assert not frozen_seen & cm.FREEZE_TONE, f"{frequency:.6f} fs froze on tone during the acquisition"
    assert worst <= SPUR_TARGET, f"{frequency:.6f} fs: worst spur {worst:.1f} dBc, target {SPUR_TARGET} dBc"


def split_case():
    """Per channel tones with one channel of every group just inside a band."""
    if BUILD == "small":
        _, centre, half = BANDS[0]
        return (centre + INSIDE * half, LEGAL[0]), 71
    _, centre3, half = BANDS[2]
    _, centre6, _ = BANDS[5]
    return (LEGAL[0], centre3 - INSIDE * half, centre6 + INSIDE * half, LEGAL[1]), 72


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_split_tones(dut):
    """Two channels of a group with different tones: only the one in a band freezes."""
    started = time.monotonic()
    frequencies, seed = split_case()
    channels = tone_channels(CHANNELS, LANES, 0.0, seed)
    for adc, frequency in zip(channels, frequencies):
        adc.tones[0].frequency = frequency * RATE
    expected, per_channel = expected_reasons(channels, GROUPS)
    banded = [c for c, r in enumerate(per_channel) if r]
    assert all(per_channel[c] == cm.FREEZE_TONE for c in banded) and len(banded) == len(GROUPS), f"model reasons {per_channel}"

    env, drive, benches = await ce.start_bench(dut, channels, seed, GROUPS)
    failures, notes = [], []
    try:
        for bench in benches:
            await ce.clear_cal_irq(env, bench.group)
        await commit_groups(benches, cal_ctrl())
        begin = env.cycle()
        snapshots = []
        for target in (1, 16, 31):
            for bench in benches:
                await ce.wait_windows(bench, target, 16 * WINDOW_CYCLES)
            snapshots.append([await ce.stable_snapshot(bench) for bench in benches])
        spent = env.cycle() - begin
        states = [await bench.status() for bench in benches]
        irqs = [await ce.cal_irq(env, bench.group) for bench in benches]
    finally:
        drive.stop()

    for g, bench in enumerate(benches):
        state, irq = states[g], irqs[g]
        notes.append(f"group {bench.group} FROZEN {state['frozen']} reason {ce.reason_names(state['freeze_reason'])} CAL_IRQ 0x{irq:02X}")
        if state["frozen"] != 1 or state["freeze_reason"] != expected[bench.group]:
            failures.append(f"group {bench.group}: CAL_STATUS {state}, expected FROZEN with reason {ce.reason_names(expected[bench.group])}")
        if not irq & (1 << cm.IRQ_FREEZE_ON):
            failures.append(f"group {bench.group}: CAL_IRQ_FREEZE_ON not raised (0x{irq:02X})")
        for c in bench.channels:
            halves = [ce.moved(snapshots[i][g], snapshots[i + 1][g], c) for i in (0, 1)]
            notes.append(f"ch{c} {frequencies[c]:.5f} fs changes {len(halves[0])}/{len(halves[1])}")
            if c in banded and any(halves):
                failures.append(f"channel {c} in a band: COEF_ACTIVE or TRIM_ACTIVE changed {halves[0][:3] + halves[1][:3]}")
            if c not in banded and not all(halves):
                failures.append(f"channel {c} on a legal tone stopped updating: changes per half {[len(h) for h in halves]}")
    dut._log.info(
        f"RESULT cal_bands split tones {BUILD}: {'; '.join(notes)}, 30 windows in {spent} cycles ({time.monotonic() - started:.0f} s)"
    )
    if spent > 30 * WINDOW_CYCLES:
        failures.append(f"30 windows took {spent} cycles, the tracking rate although one channel per group runs")
    assert not failures, "; ".join(failures)


async def until_reason(bench, bit, present, limit):
    """Poll CAL_STATUS until FREEZE_REASON has (or lacks) a bit, failing after limit cycles."""
    env = bench.env
    start = env.cycle()
    while True:
        state = await bench.status()
        if bool(state["freeze_reason"] & bit) == present:
            return state
        if env.cycle() - start > limit:
            raise AssertionError(f"FREEZE_REASON bit {ce.reason_names(bit)} {'never set' if present else 'still set'} after {limit} cycles: {state}")
        await env.cycles(256)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_overload_and_power(dut):
    """Clipping and then a -50 dBFS input during ACQUIRE freeze the loops, and each recovers when it clears."""
    started = time.monotonic()
    seed = 81
    frequency = LEGAL[0]

    # Offsets of +-8 LSB keep the quiet input under CAL_QUAL_POWER with or without its DC
    channels = tone_channels(CHANNELS, LANES, frequency * RATE, seed, offset_range=8.0)
    env, drive, benches = await ce.start_bench(dut, channels, seed, GROUPS)
    bench = benches[0]
    notes = []
    try:
        await commit_groups(benches, cal_ctrl(), enabled=[0])
        await ce.wait_windows(bench, 9, 9 * WINDOW_CYCLES)
        state = await bench.status()
        assert state["frozen"] == 0, f"frozen on a clean -1 dBFS tone: {state}"

        for condition, level, bit in (("clipping", CLIP, cm.FREEZE_OVERLOAD), ("-50 dBFS", QUIET, cm.FREEZE_POWER)):
            # Condition on
            await ce.clear_cal_irq(env)
            ce.set_tones(drive, [frequency] * CHANNELS, [level] * CHANNELS, RATE)
            frozen = await until_reason(bench, bit, True, 4 * WINDOW_CYCLES + FROZEN_WINDOW_CYCLES)
            first = await ce.stable_snapshot(bench)
            offsets, gains, _ = zip(*(ce.channel_state(first, c, LANES) for c in bench.channels))
            verdicts = ce.model_verdicts(drive.channels[:2], offsets=offsets, gains=gains)
            reason = 0
            for found in verdicts:
                assert len(found) == 1, f"{condition}: model verdict depends on the window start {verdicts}"
                reason |= next(iter(found))
            assert reason & bit, f"{condition}: the model does not freeze on {ce.reason_names(bit)}: {ce.reason_names(reason)}"
            count = await ce.windows_count(bench)
            await ce.wait_windows(bench, count + 2, 2 * FROZEN_WINDOW_CYCLES + 2 * WINDOW_CYCLES)
            last = await ce.stable_snapshot(bench)
            held = await bench.status()
            irq = await ce.cal_irq(env)
            changes = [key for c in bench.channels for key in ce.moved(first, last, c)]
            notes.append(
                f"{condition}: reason {ce.reason_names(held['freeze_reason'])} (model {ce.reason_names(reason)}), "
                f"changes over 2 windows {len(changes)}, CAL_IRQ 0x{irq:02X}"
            )
            assert held["frozen"] == 1 and held["freeze_reason"] == reason, f"{condition}: CAL_STATUS {held}, model reason {ce.reason_names(reason)}"
            assert not changes, f"{condition}: COEF_ACTIVE or TRIM_ACTIVE changed while frozen: {changes[:6]}"
            assert irq & (1 << cm.IRQ_FREEZE_ON), f"{condition}: CAL_IRQ_FREEZE_ON not raised (0x{irq:02X})"
            assert frozen["state"] == STATE_ACQUIRE, f"{condition}: CAL_STATUS {frozen}"

            # Condition off
            await ce.clear_cal_irq(env)
            ce.set_tones(drive, [frequency] * CHANNELS, [TONE] * CHANNELS, RATE)
            await until_reason(bench, 7, False, 2 * FROZEN_WINDOW_CYCLES + 2 * WINDOW_CYCLES)
            count = await ce.windows_count(bench)
            begin = env.cycle()
            await ce.wait_windows(bench, count + 6, 6 * WINDOW_CYCLES + 1024)
            spent = env.cycle() - begin
            resumed = await ce.stable_snapshot(bench)
            irq = await ce.cal_irq(env)
            running = {c: len(ce.moved(last, resumed, c)) for c in bench.channels}
            notes.append(f"{condition} cleared: FREEZE_OFF {irq >> cm.IRQ_FREEZE_OFF & 1}, 6 windows in {spent} cycles, changes {running}")
            assert irq & (1 << cm.IRQ_FREEZE_OFF), f"{condition} cleared: CAL_IRQ_FREEZE_OFF not raised (0x{irq:02X})"
            assert all(running.values()), f"{condition} cleared: calibration did not resume on every channel {running}"
    finally:
        drive.stop()
    dut._log.info(f"RESULT cal_bands conditions {BUILD}: " + "; ".join(notes) + f" ({time.monotonic() - started:.0f} s)")
