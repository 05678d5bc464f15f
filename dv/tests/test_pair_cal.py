"""Pair-mode calibration of the merged 16-way stream, and pair mode written while locked, large build."""

import dataclasses
import os
import time

import cocotb
import numpy as np

from harness.analog_drive import CAL_WINDOWS, CalBench, STATE_HOLD, STATE_TRACK, cal_ctrl, tone_channels
from harness.env import Env
from harness.pair_drive import PairDrive, align, align_registers
from model import align_model as am
from model import cal_model as cm
from model import cal_study as cs
from model import rsl_model as rm

BUILDS = ("large",)
TIMEOUT = 3600

LONG = os.environ.get("RSL_LONG") == "1"

LANES = 8
CHANNELS = 4
GROUP = 0
CHANNEL_RATE = 575e6 * LANES
MERGED_RATE = 2 * CHANNEL_RATE
MERGED_LANES = 2 * LANES
WINDOW_LOG2 = 10
WINDOWS = 128
SPUR_TARGET = -75.0
CAPTURE_SAMPLES = 1 << 16

STATE_ACQUIRE = 1

# Exclusion bands are +-1% of fs/32 around every multiple of fs/32 of the merged rate
BAND = 0.01 / (2 * MERGED_LANES)

# Tones as fractions of the merged rate, each with its own seed
CI_TONES = ((0.02, 51), (5 / 24, 52), (0.48, 53))
# RSL_LONG=1 adds six tones and seeds, about five more minutes, which CI leaves out
LONG_TONES = CI_TONES + ((0.02, 61), (1 / 24, 62), (0.3331, 63), (0.4413, 64), (0.46, 65), (0.48, 66))

# A window turn takes about 1300 cycles at F = 1024 and L = 8
WINDOW_CYCLES = 2600

# Model comparison over the first windows
MODEL_WINDOWS = 9
MODEL_PLACEMENTS = ((0, 1200), (517, 1390), (3001, 1111), (9000, 1500))

# A decision within four times the spread over the placements, plus this share of its deadband (or of
# the largest skew error), of its threshold is not judged
CLOSE_FLOOR = 0.05

# COEF_ACTIVE and TRIM_ACTIVE are read this long after a window is counted, once its update is in place
UPDATE_SETTLE = 700


def outside_bands(tone):
    nearest = round(tone * 2 * MERGED_LANES) / (2 * MERGED_LANES)
    return abs(tone - nearest) > 4 * BAND


def merged_position(channel, lane):
    """Sub-ADC of the pair's reference set that a channel's lane is: A0 B0 A1 B1 ..."""
    return 2 * lane + (channel - 2 * GROUP)


# Model side


def decision_terms(ref, window, config):
    """Error terms of the decisions that a window makes, per quantity.

    The terms are those of Roselite-TIADC calibration, section Updates. Each entry holds the errors,
    the deadband, the re-centering sum with its threshold and the change of that sum when one
    decision flips. None means the update cannot be judged from one window (gear-3 skew averaging).
    """
    lanes = ref.lanes
    result = {}
    if window.kind == cm.QUAL or ref.verdict != 0 or sum(window.ovr) > config.qual_ovr:
        return result

    # Offset
    step = config.gear_offset[ref.gear["offset"]]
    band = lanes * ((step * cm.taper_sum(window.log2n)) >> 15)
    errors = [lanes * v - sum(window.total) for v in window.total]
    common = sum(o + step * cm.deadband_sign(e, band) for o, e in zip(ref.offset, errors))
    result["offset"] = (errors, band, common, lanes * step, step)
    if window.kind != cm.ADJACENT or ref.squares is None:
        return result

    # Gain, from the squares of the adjacent window itself
    power = window.square
    step = config.gear_gain[ref.gear["gain"]]
    band = (step * sum(power)) >> 14
    errors = [lanes * v - sum(power) for v in power]
    common = sum(g - step * cm.deadband_sign(e, band) for g, e in zip(ref.gain, errors)) - lanes * cm.GAIN_UNITY
    result["gain"] = (errors, band, common, lanes * step, step)

    # Skew
    if ref.gear["skew"] == cm.LAST_GEAR:
        result["trim"] = None
        return result
    step = min(config.gear_skew[ref.gear["skew"]], cm.SKEW_STEP_MAX)
    corr = window.product
    shift = max(sum(power).bit_length() - 16, 0)
    p, c = sum(power) >> shift, sum(corr) >> shift
    spacing = [2 * p * corr[j] - c * (power[j] + power[(j + 1) % lanes]) for j in range(lanes)]
    position = [0] * lanes
    for k in range(1, lanes):
        position[k] = position[k - 1] + lanes * spacing[k - 1] - sum(spacing)
    errors = [lanes * e - sum(position) for e in position]
    common = sum(t + step * cm.sign(e) - config.trim_center for t, e in zip(ref.trim, errors))
    result["trim"] = (errors, 0, common, lanes, 2 * step)
    return result


def near_recentre(common, threshold, spread):
    """True when moving the common sum by up to spread could change the re-centering move."""

    def move(value):
        return (value > 0) - (value < 0) if abs(value) >= threshold else 0

    return move(common - spread) != move(common) or move(common + spread) != move(common)


def close_decisions(terms):
    """Sub-ADCs whose decision lies near its threshold, and whether the re-centering is then in doubt.

    terms holds one decision_terms entry per placement. Near means within four times the spread over
    the placements, plus a floor.
    """
    errors = np.array([entry[0] for entry in terms], dtype=float)
    band = terms[0][1]
    scale = band if band else np.abs(errors).max() or 1.0
    distance = np.abs(np.abs(errors) - band).min(axis=0)
    same_side = np.all(np.abs(errors) > band, axis=0) | np.all(np.abs(errors) <= band, axis=0)
    if band == 0:
        same_side &= np.all(np.sign(errors) == np.sign(errors[0]), axis=0)
    close = ~same_side | (distance <= 4 * errors.std(axis=0) + CLOSE_FLOOR * scale)
    count = int(close.sum())
    doubtful = any(near_recentre(entry[2], entry[3], entry[4] * count) for entry in terms)
    return close, doubtful


def model_first_windows(tone, seed, windows, placement):
    """Offsets, gains and trims of cal_model after each of the first windows, from the analog model.

    The windows start at word base + i * spacing of both channels, so a caller can see whether an
    outcome depends on where the windows fall.
    """
    base, spacing = placement
    channels = tone_channels(CHANNELS, LANES, tone * MERGED_RATE, seed)[2 * GROUP : 2 * GROUP + 2]
    channels[1].delay = 0.5 / CHANNEL_RATE
    channels[1].tones = channels[0].tones
    seq = cm.CalSequencer(cm.CalConfig(log2n=WINDOW_LOG2), MERGED_LANES, sets=1)
    seq.enable()
    ref = seq.sets[0]
    count = (1 << WINDOW_LOG2) + 2
    history = []
    for number in range(windows):
        codes, over = [], []
        for b, adc in enumerate(channels):
            adc.trims = np.array(ref.trim[b::2], dtype=float) - rm.TRIM_CENTER
            adc.next_word = base + number * spacing
            word_codes, word_over = adc.words(count)
            codes.append(word_codes)
            over.append(word_over)
        merged = np.empty((count, MERGED_LANES), dtype=np.int64)
        flags = np.empty((count, MERGED_LANES), dtype=bool)
        merged[:, 0::2], merged[:, 1::2] = codes
        flags[:, 0::2], flags[:, 1::2] = over
        y = cm.correct(merged, np.array(ref.offset), np.array(ref.gain)).reshape(-1)
        stats = cm.window_stats(y, flags.reshape(-1), 0, WINDOW_LOG2, MERGED_LANES, seq.next_kind())
        terms = decision_terms(ref, stats, seq.config)
        seq.step([stats])
        history.append({"offset": list(ref.offset), "gain": list(ref.gain), "trim": list(ref.trim), "terms": terms})
    return history


def judged_depths(histories, quantity):
    """Per sub-ADC, the number of leading windows whose outcome the model predicts wherever the windows fall.

    A sub-ADC's count stops at the first window in which the placements give it different values or
    decide it close to a threshold, and every count stops when the re-centering is in doubt.
    """
    depth = [0] * MERGED_LANES
    live = [True] * MERGED_LANES
    for step in zip(*histories):
        terms = [entry["terms"].get(quantity, "none") for entry in step]
        if any(item is None for item in terms):
            break
        if terms[0] != "none":
            if any(item == "none" for item in terms):
                break
            close, doubtful = close_decisions(terms)
            if doubtful:
                break
            live = [alive and not near for alive, near in zip(live, close)]
        for m in range(MERGED_LANES):
            if any(entry[quantity][m] != step[0][quantity][m] for entry in step):
                live[m] = False
            if live[m]:
                depth[m] += 1
        if not any(live):
            break
    return depth


# Bench side


async def pair_bench(dut, tone, seed, pair_mode):
    channels = tone_channels(CHANNELS, LANES, tone * MERGED_RATE, seed)
    env = Env(dut, seed, analog=channels)
    drive = PairDrive(env, channels)
    await drive.start()
    bench = CalBench(env, drive, GROUP)
    await bench.wait_stream()
    drive.start_sysref(env.cycle() + 40)
    config = am.AlignConfig(lanes=LANES, pair_mode=pair_mode)
    await lock(env, drive, config)
    return env, drive, bench, config


async def lock(env, drive, config):
    """Align and follow the local frame phase, which is re-phased to the reference instant."""
    command = await align(env, drive, config)
    reset = drive.resets[-1]
    assert reset["restart"] is not None, f"no divider restart after the request: {drive.resets}"
    env.frame_origin = (reset["nominal"] + config.ref_periods * config.period) // LANES
    env.frame_len = config.frame
    await env.cycles(64)
    return command


async def snapshot_values(bench):
    coefs, trims = await bench.snapshot()
    return {key: value for key, (_, value) in coefs.items()}, {key: value for key, (_, value) in trims.items()}


async def capture_merged(env, drive, beats):
    """Merged samples of the pair, checked for gaps and for the port INDEX relation of pair mode."""
    drive.start_capture()
    await env.cycles(beats + 8)
    drive.stop_capture()
    cycles, samples, low, high = drive.merged(GROUP)
    assert len(cycles) >= beats and not np.any(np.diff(cycles[:beats]) != 1), f"{len(cycles)} merged beats or a gap, {beats} wanted"
    period = 2 * rm.DEFAULT_MFRAME
    wrong = np.flatnonzero((low[:beats] + LANES) % period != high[:beats])
    assert not len(wrong), f"port {2 * GROUP + 1} INDEX is not port {2 * GROUP} INDEX + {LANES} in {len(wrong)} beats, first cycle {cycles[wrong[0]]}"
    steps = set(((np.diff(low[:beats]) % period)).tolist())
    assert steps == {MERGED_LANES}, f"merged INDEX steps {steps}, expected {MERGED_LANES}"
    return samples[:beats].reshape(-1)


class ModelCheck:
    """COEF_ACTIVE and TRIM_ACTIVE after each of the first windows against cal_model."""

    def __init__(self, bench, tone, seed):
        self.bench = bench
        self.histories = [model_first_windows(tone, seed, MODEL_WINDOWS, placement) for placement in MODEL_PLACEMENTS]
        self.depth = {q: judged_depths(self.histories, q) for q in ("offset", "gain", "trim")}
        self.reads = {}
        self.unsure = []

    async def on_window(self, windows):
        if windows > MODEL_WINDOWS:
            return
        env, bench = self.bench.env, self.bench
        await env.cycles(UPDATE_SETTLE)
        values = await snapshot_values(bench)
        after = await env.read(bench.addr(CAL_WINDOWS))
        if after == windows:
            self.reads[windows] = values
        else:
            self.unsure.append(windows)

    def compare(self):
        model = self.histories[0]
        initial = {"offset": 0, "gain": cm.GAIN_UNITY, "trim": rm.TRIM_CENTER}
        errors, compared, moved = [], {q: 0 for q in self.depth}, {q: 0 for q in self.depth}
        for windows, (coefs, trims) in sorted(self.reads.items()):
            expected = model[windows - 1]
            for quantity, depth in self.depth.items():
                for c in self.bench.channels:
                    for k in range(LANES):
                        m = merged_position(c, k)
                        if windows > depth[m]:
                            continue
                        compared[quantity] += 1
                        moved[quantity] += expected[quantity][m] != initial[quantity]
                        if quantity == "trim":
                            got = trims[c, k]
                        else:
                            got = coefs[c, k][0 if quantity == "offset" else 1]
                        if got != expected[quantity][m]:
                            errors.append(f"after window {windows}: {quantity} of channel {c} lane {k} (sub-ADC {m}) read {got}, model {expected[quantity][m]}")
        return errors, compared, moved


async def acquire_pair(dut, tone, seed, model_check=False):
    """Lock in pair mode, run WINDOWS windows of ACQUIRE and measure the merged stream. Returns the worst spur."""
    assert outside_bands(tone), f"tone {tone} lies near an exclusion band of the merged rate"
    started = time.monotonic()
    env, drive, bench, config = await pair_bench(dut, tone, seed, 1 << GROUP)
    try:
        assert int(dut.afe_pair_mode.value) == 1 << GROUP, f"afe_pair_mode {int(dut.afe_pair_mode.value)} after the alignment"
        assert drive.resets[-1]["pair"] == 1 << GROUP, f"afe_pair_mode at the divider restart {drive.resets[-1]['pair']}"
        checker = ModelCheck(bench, tone, seed) if model_check else None
        await env.write(rm.REG_CAL_IRQ_STATUS, 0xFF << (8 * GROUP))
        enabled = await bench.commit(cal_ctrl())
        limit = WINDOWS * (WINDOW_CYCLES + 2 * config.frame // LANES)
        if checker is not None:
            await bench.run_windows(MODEL_WINDOWS + 1, poll=64, on_window=checker.on_window, cycle_limit=limit)
        await bench.run_windows(WINDOWS, cycle_limit=limit)
        state = await bench.status()
        align_state = await env.read(rm.REG_ALIGN_STATUS)

        # Fixed coefficients for the measurement
        await bench.commit(cal_ctrl(hold=True))
        await env.cycles(2 * config.frame // LANES + 600)
        held = await bench.status()
        assert held["state"] == STATE_HOLD, f"CAL_STATUS.STATE {held['state']} after HOLD"
        unstable = drive.trim_errors()
        assert not unstable, "trim_code changed while trim_load was high: " + "; ".join(unstable[:4])
        pair_loads = {}
        for record in drive.trim_loads:
            if record["channel"] in bench.channels:
                pair_loads.setdefault(record["load"], set()).add(record["channel"])
        single = sorted(cycle for cycle, loaded in pair_loads.items() if loaded != set(bench.channels))
        before = await snapshot_values(bench)
        merged = await capture_merged(env, drive, CAPTURE_SAMPLES // MERGED_LANES)
        after = await snapshot_values(bench)
        assert before == after, "COEF_ACTIVE or TRIM_ACTIVE changed during the capture in HOLD"
        levels = cs.spur_levels(merged, tone * MERGED_RATE, MERGED_LANES, MERGED_RATE)
        worst_at, worst = max(levels.items(), key=lambda item: item[1])
        dut._log.info(
            f"RESULT pair_cal tone {tone:.5f} fs_merged, seed {seed}: worst spur {worst:.1f} dBc at {worst_at / MERGED_RATE:.4f} fs_merged "
            f"after {WINDOWS} windows ({env.cycle() - enabled} cycles from ENABLE, {time.monotonic() - started:.0f} s), "
            f"CAL_STATUS at {WINDOWS} {state}, ALIGN_STATUS 0x{align_state:08X}, trim loads {len(pair_loads)}"
        )

        model_errors = []
        if checker is not None:
            model_errors, compared, moved = checker.compare()
            dut._log.info(
                f"RESULT pair_cal model tone {tone:.5f}: values compared per quantity {compared} ({moved} away from their start) "
                f"over the first {MODEL_WINDOWS} windows where the model is placement-independent, "
                f"windows read {sorted(checker.reads)}, dropped as late {checker.unsure}, mismatches {len(model_errors)}"
            )
            assert moved["offset"], f"no offset update could be compared: depths {checker.depth}, reads {sorted(checker.reads)}"
        assert not single, f"trim loads of one channel of the pair alone in cycles {single[:6]}"
        assert align_state & 0xF == am.LOCKED, f"alignment left LOCKED during the run: ALIGN_STATUS 0x{align_state:08X}"
        assert state["frozen"] == 0, f"the pair froze on a legal tone: {state}"
        assert not model_errors, f"{len(model_errors)} disagreements with cal_model, first: " + "; ".join(model_errors[:4])
        return worst, levels
    finally:
        drive.stop()


# Tests


@cocotb.test(timeout_time=6, timeout_unit="ms")
@cocotb.parametrize(case=LONG_TONES if LONG else CI_TONES)
async def test_pair_spur_target(dut, case):
    """Every interleave spur of the merged stream after 128 windows of ACQUIRE, from the target's starting errors."""
    tone, seed = case
    worst, levels = await acquire_pair(dut, tone, seed, model_check=True)
    missed = {round(f / MERGED_RATE, 4): round(v, 1) for f, v in levels.items() if v > SPUR_TARGET}
    assert worst <= SPUR_TARGET, f"tone {tone:.5f}: worst spur {worst:.1f} dBc, target {SPUR_TARGET} dBc, spurs above it {missed}"


async def stream_mode(env, drive, beats=48):
    """'pair' or 'channel', from the INDEX of the pair's two ports over some beats."""
    drive.start_capture()
    await env.cycles(beats + 8)
    drive.stop_capture()
    cycles, _, low, high = drive.merged(GROUP)
    assert len(cycles) >= beats and not np.any(np.diff(cycles[:beats]) != 1), f"{len(cycles)} beats or a gap on the pair's ports"
    low, high = low[:beats], high[:beats]
    if np.array_equal((low + LANES) % (2 * rm.DEFAULT_MFRAME), high) and set((np.diff(low) % (2 * rm.DEFAULT_MFRAME)).tolist()) == {MERGED_LANES}:
        return "pair"
    if np.array_equal(low, high) and set((np.diff(low) % rm.DEFAULT_MFRAME).tolist()) == {LANES}:
        return "channel"
    return f"neither (INDEX {low[:3].tolist()} and {high[:3].tolist()})"


async def gear_up(bench, limit_windows=90):
    """Run windows until the offset gear has shifted, so that a restart of ACQUIRE can be seen."""
    state = await bench.status()
    while state["gear_offset"] == 0 and bench.windows < limit_windows:
        await bench.run_windows(bench.windows + 3, cycle_limit=8 * WINDOW_CYCLES)
        state = await bench.status()
    assert state["gear_offset"] > 0, f"offset gear still 0 after {bench.windows} windows: {state}"
    return state


async def change_pair_mode(dut, env, drive, bench, config, pair_mode):
    """Write PAIR_MODE while locked, check that nothing changes, then align and check the change."""
    old = "pair" if config.pair_mode else "channel"
    new_mode = "pair" if pair_mode else "channel"
    geared = await gear_up(bench)

    # Written while locked
    changes = len(drive.pair_changes)
    update = dataclasses.replace(config, pair_mode=pair_mode)
    await env.write(rm.REG_ALIGN_CTRL, align_registers(update, CHANNELS, 1)[rm.REG_ALIGN_CTRL])
    written = bench.windows
    await bench.run_windows(written + 3, cycle_limit=8 * WINDOW_CYCLES)
    state = await bench.status()
    align_state = await env.read(rm.REG_ALIGN_STATUS)
    assert align_state & 0xF == am.LOCKED, f"ALIGN_STATUS 0x{align_state:08X} after the PAIR_MODE write"
    assert int(dut.afe_pair_mode.value) == config.pair_mode and len(drive.pair_changes) == changes, (
        f"afe_pair_mode changed while locked: {drive.pair_changes[changes:]}"
    )
    seen = await stream_mode(env, drive)
    assert seen == old, f"{seen} stream after the PAIR_MODE write, {old} expected until the next alignment"
    assert state["state"] in (STATE_ACQUIRE, STATE_TRACK) and state["gear_offset"] >= geared["gear_offset"], (
        f"calibration restarted before the next alignment: {geared} then {state}"
    )

    # Next alignment
    await lock(env, drive, update)
    state = await bench.status()
    new = drive.pair_changes[changes:]
    reset = drive.resets[-1]
    seen = await stream_mode(env, drive)
    dut._log.info(
        f"RESULT pair_mode_change {old} to {new_mode}: gears {geared['gear_offset']}/{geared['gear_gain']}/{geared['gear_skew']} "
        f"at {written} windows, afe_pair_mode changes {new} (cycle, request, value), request rose in cycle {reset['request']}, "
        f"{seen} stream after the alignment, CAL_STATUS after the lock {state}"
    )
    assert [value for _, _, value in new] == [pair_mode], f"afe_pair_mode changes {new}, expected one change to {pair_mode}"
    assert new[0][1] == 1, f"afe_pair_mode changed with div_reset_req low: {new}"
    assert new[0][0] == reset["request"] + 1, f"afe_pair_mode changed in cycle {new[0][0]}, the request rose in cycle {reset['request']}"
    assert reset["pair"] == pair_mode, "the analog front end did not see the new pair mode at the divider restart"
    assert seen == new_mode, f"{seen} stream after the alignment, {new_mode} expected"
    assert state["state"] == STATE_ACQUIRE, f"CAL_STATUS.STATE {state['state']} after the pair-mode change, expected ACQUIRE"
    assert (state["gear_offset"], state["gear_gain"], state["gear_skew"], state["converged"]) == (0, 0, 0, 0), (
        f"gears or CONVERGED kept across the pair-mode change: {state}"
    )

    # Calibration runs on in the new mode
    bench.windows = await env.read(bench.addr(CAL_WINDOWS))
    await bench.run_windows(bench.windows + 6, cycle_limit=10 * WINDOW_CYCLES)
    loaded = {record["channel"] for record in drive.trim_loads if record["load"] > reset["request"] and record["channel"] in bench.channels}
    if pair_mode:
        assert loaded in (set(), set(bench.channels)), f"trim loads after the change on channels {loaded} only"
    return update


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_pair_mode_change_locked(dut):
    """PAIR_MODE written while locked waits for the next alignment, and the group then restarts ACQUIRE, in both directions."""
    env, drive, bench, config = await pair_bench(dut, 5 / 24, 71, 0)
    try:
        assert int(dut.afe_pair_mode.value) == 0, "afe_pair_mode high after a channel-mode alignment"
        await env.write(rm.REG_CAL_IRQ_STATUS, 0xFF << (8 * GROUP))
        await bench.commit(cal_ctrl())

        # A new alignment without a pair-mode change keeps the loops where they are
        state = await gear_up(bench)
        await lock(env, drive, config)
        again = await bench.status()
        assert len(drive.resets) == 2 and drive.resets[-1]["pair"] == 0, f"divider resets {drive.resets}"
        assert again["state"] in (STATE_ACQUIRE, STATE_TRACK) and again["gear_offset"] >= state["gear_offset"], (
            f"calibration restarted by an alignment that kept the pair mode: {state} then {again}"
        )

        config = await change_pair_mode(dut, env, drive, bench, config, 1 << GROUP)
        await change_pair_mode(dut, env, drive, bench, config, 0)
    finally:
        drive.stop()
