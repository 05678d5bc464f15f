"""Bandwidth loop in the calibration reference model: rotation, step, gears and closed-loop images."""

import dataclasses
import itertools
import os

import numpy as np
import pytest

from model import bandwidth as bw
from model import bandwidth_plan as bp
from model import bandwidth_study as bs
from model import cal_model as cm
from model import cal_study as cs
from model import tap_loop as tl

BUILDS = ("small",)
TIMEOUT = 1800

# RSL_LONG=1 adds drift runs of 1024 TRACK windows and the large build's tone set
LONG = os.environ.get("RSL_LONG") == "1"

LANES = 4
SPUR_TARGET = -75.0
LARGE_TONES = (0.0891, 0.1945, 0.2914, 0.2983, 0.3955, 0.4702)


def study(fractions, pattern="alternating", lanes=LANES, seed=1, windows=256, enabled=True):
    rate = cs.SMALL_RATE if lanes == LANES else cs.LARGE_RATE
    return bs.BandwidthScenario(tones=fractions, pattern=pattern, lanes=lanes, rate=rate, seed=seed, windows=windows, loop=bs.TapLoop(enabled=enabled))


def loop_run(*args, **options):
    return tl.TapLoopRun(study(*args, **options))


def forced_gears(run):
    """Put the gain and skew loops of every set at gear 3, so the loop is due from the first adjacent window."""
    for ref in run.seq.sets:
        ref.gear["gain"] = ref.gear["skew"] = cm.LAST_GEAR
    return run


# Window kind and step arithmetic


def test_bandwidth_window_against_the_lag_window():
    rng = np.random.default_rng(3)
    log2n = 10
    span = (1 << log2n) * LANES
    samples = rng.integers(-20000, 20000, span + 40)
    over = np.zeros(len(samples), dtype=np.int64)
    for lag in range(1, 13):
        stats = cm.window_stats(samples, over, 0, log2n, LANES, cm.BANDWIDTH, lag)
        assert (stats.square, stats.product) == bp.lag_window(samples, log2n, LANES, lag)
        assert stats.lag == lag

    # Sample t belongs to sub-ADC t mod L, so one sample in front turns the columns by one
    shifted = cm.window_stats(np.concatenate([[0], samples]), np.concatenate([[0], over]), 1, log2n, LANES, cm.BANDWIDTH, 5)
    plain = cm.window_stats(samples, over, 0, log2n, LANES, cm.BANDWIDTH, 5)
    assert shifted.product == plain.product[-1:] + plain.product[:-1]
    with pytest.raises(ValueError):
        cm.window_stats(samples[: span + 4], over[: span + 4], 0, log2n, LANES, cm.BANDWIDTH, 5)


@pytest.mark.parametrize("lanes", [4, 8])
def test_step_signs_match_the_rounded_directions(lanes):
    modes = lanes // 2
    for combo in itertools.product((-1, 0, 1), repeat=2 * modes - 1):
        signs = np.array([combo[2 * v] + 1j * combo[2 * v + 1] for v in range(modes - 1)] + [combo[-1]])
        rounded = [int(np.sign(v)) for v in bp.step_direction(signs, lanes)]
        assert bp.step_signs(signs, lanes) == rounded, signs


def test_spread_gate_from_the_stored_correlations():
    rule = bp.FixedRule(LANES)
    one = 1 << bp.RHO_FRAC

    # One tone at 0.26 fs: sigma is zero up to the rounding of rho_1^2
    angle = 2 * np.pi * 0.26
    rule.rho[1], rule.rho[2] = round(np.cos(angle) * one), round(np.cos(2 * angle) * one)
    assert not rule.spread_open(16) and abs(rule.sigma) <= 2

    # The gate opens strictly above SPREAD / 256
    rule.rho[1], rule.rho[2] = 0, 16 * 512 - one
    assert rule.sigma is not None and not rule.spread_open(16) and rule.sigma == 16 * 512
    rule.rho[2] += 1
    assert rule.spread_open(16)


def test_step_recentres_and_clamps():
    config = cm.CalConfig(tap_en=True, tap_clamp=20)
    ref = cm.ReferenceSet(LANES, [0] * LANES, [cm.GAIN_UNITY] * LANES, [128] * LANES, taps=[0, 0, 0, 0])
    assert not ref.update_tap([0, 0, -1, 1], config)
    assert ref.tap == [0, 0, -8, 8]

    # A zero direction holds its tap while the re-centering still moves every tap
    ref.tap = [12, 12, 12, 12]
    assert not ref.update_tap([1, 1, 1, 0], config)
    assert ref.tap == [12, 12, 12, 4]

    # The clamp holds a tap outside -CLAMP..CLAMP and reports it, one already beyond it included
    ref.tap = [18, -18, 6, -6]
    assert ref.update_tap([1, -1, 1, -1], config)
    assert ref.tap == [20, -20, 14, -14]
    ref.tap = [30, -10, -10, -10]
    assert ref.update_tap([0, 0, 0, 0], config)
    assert ref.tap == [20, -10, -10, -10]

    # Settle events shift the tap gear after SHIFT of them on every tap, in TRACK as well
    ref.tap = [0] * LANES
    ref.tracking = True
    ref.clear_tap_gear()
    ref.update_tap([1, -1, 1, -1], config)
    ref.update_tap([-1, 1, 0, 0], config)
    ref.update_tap([1, -1, 0, 0], config)
    ref.update_tap([0, 0, 1, -1], config)
    assert ref.gear[cm.TAP] == 0 and ref.reversals[cm.TAP] == [3, 3, 2, 2]
    ref.update_tap([0, 0, -1, 1], config)
    assert ref.gear[cm.TAP] == 0 and ref.reversals[cm.TAP] == [4, 4, 3, 3]
    ref.update_tap([0, 0, 1, -1], config)
    assert ref.gear[cm.TAP] == 1 and ref.reversals[cm.TAP] == [0] * LANES


@pytest.mark.parametrize("lanes", [4, 8])
def test_tap_sums_fit_their_widths(lanes):
    # Every manual TAP at -2048 and the largest gear step give the largest sums the step can form
    step = 255
    lowest = 0
    modes = lanes // 2
    for combo in itertools.product((-1, 0, 1), repeat=2 * modes - 1):
        signs = np.array([combo[2 * v] + 1j * combo[2 * v + 1] for v in range(modes - 1)] + [combo[-1]])
        directions = bp.step_signs(signs, lanes)
        moved = [bw.TAP_MIN + step * d for d in directions]
        assert all(-(1 << 12) <= value < 1 << 12 for value in moved)
        lowest = min(lowest, sum(moved))
    print(f"{lanes} sub-ADCs: s_k + step within 13 bits, sum s_k down to {lowest} against {-(1 << 15)} for 16 bits")
    assert lowest >= -(1 << 15)


def test_loop_due_over_the_sets_neither_frozen_nor_late():
    seq = cm.CalSequencer(cm.CalConfig(tap_en=True), LANES)
    seq.enable()
    seq.sets[0].gear["gain"] = seq.sets[0].gear["skew"] = cm.LAST_GEAR
    assert not seq.loop_due()
    seq.sets[1].verdict = cm.FREEZE_POWER
    assert seq.loop_due() and seq.ready(0) and not seq.ready(1)
    seq.sets[0].in_band = True
    assert not seq.loop_due()
    seq.sets[0].in_band = False
    seq.sets[1].verdict = 0
    seq.sets[1].acquire_windows = cm.LATE_WINDOWS
    assert seq.loop_due()
    seq.sets[1].acquire_windows = 0
    seq.set_running(1, False)
    assert seq.loop_due()
    seq.set_running(1, True)
    seq.config = dataclasses.replace(seq.config, gain_en=False, skew_en=False)
    assert seq.loop_due()
    seq.config = dataclasses.replace(seq.config, tap_en=False)
    assert not seq.loop_due()


def test_tracking_gap_after_the_rule_ran():
    run = loop_run(bw.MULTI_TONES, windows=400)
    while run.seq.state != cm.TRACK or run.trace[-1].kind != cm.BANDWIDTH:
        assert run.total_windows < 400
        run.run_window()
        run.total_windows += 1
    run.run(8)
    long, short = 15 * (1024 + 1536), 15 * (1024 + 512)
    expected = {cm.QUAL: short, cm.SQUARES: short, cm.ADJACENT: long, cm.BANDWIDTH: long}
    assert [entry.gap for entry in run.trace[-8:]] == [expected[entry.kind] for entry in run.trace[-8:]]
    assert run.seq.status()["gear_tap"] == min(run.trace[-1].gear_tap)


# Sequencing


def test_rotation_and_lag_schedule_once_the_loop_is_due():
    run = forced_gears(loop_run(bw.MULTI_TONES, windows=60))
    run.run()
    kinds = [entry.kind for entry in run.trace]
    assert kinds[:8] == [cm.QUAL, cm.SQUARES, cm.ADJACENT, cm.BANDWIDTH] * 2
    lags = [entry.lag for entry in run.trace if entry.kind == cm.BANDWIDTH]
    assert lags == bp.lag_schedule(LANES, len(lags))

    # The first steps need every lag from 1 to 12, so no tap moves before the 9th bandwidth window
    first = next(i for i, entry in enumerate(run.trace) if any(any(taps) for taps in entry.taps))
    assert sum(entry.kind == cm.BANDWIDTH for entry in run.trace[: first + 1]) >= 9


def test_loop_waits_for_gear_3_of_gain_and_skew():
    run = loop_run(bw.MULTI_TONES, windows=160).run()
    first = next(index for index, entry in enumerate(run.trace) if entry.kind == cm.BANDWIDTH)
    assert run.trace[first - 1].kind == cm.ADJACENT
    gears = [(ref.gear["gain"], ref.gear["skew"]) for ref in run.seq.sets]
    print(f"first bandwidth window {first}, gain and skew gears {gears}")
    assert first > 12
    for index, entry in enumerate(run.trace):
        if entry.kind == cm.BANDWIDTH:
            assert run.trace[index - 1].kind == cm.ADJACENT


def test_tap_en_clear_at_a_window_start_clears_the_rule():
    run = forced_gears(loop_run(bw.MULTI_TONES, windows=127)).run()
    assert run.seq.next_kind() == cm.BANDWIDTH and run.seq.bandwidth_windows == 31
    assert all(rule is not None for rule in run.seq.rules) and max(run.trace[-1].gear_tap) > 0
    taps = [list(ref.tap) for ref in run.seq.sets]

    # The bandwidth window that was due becomes a qualifier window
    run.configure(dataclasses.replace(run.seq.config, tap_en=False))
    assert run.seq.next_kind() == cm.QUAL
    run.run(8)
    assert [entry.kind for entry in run.trace[-8:]] == [cm.QUAL, cm.SQUARES, cm.ADJACENT] * 2 + [cm.QUAL, cm.SQUARES]
    assert run.seq.bandwidth_windows == 0 and run.seq.rules == [None, None]
    assert all(ref.gear[cm.TAP] == 0 and ref.reversals[cm.TAP] == [0] * LANES for ref in run.seq.sets)
    assert run.seq.status()["gear_tap"] == 0
    assert [list(ref.tap) for ref in run.seq.sets] == taps

    # Turned on again, the schedule starts afresh
    run.configure(dataclasses.replace(run.seq.config, tap_en=True))
    run.run(8)
    assert [entry.lag for entry in run.trace[-8:] if entry.kind == cm.BANDWIDTH] == bp.lag_schedule(LANES, 2)


@pytest.mark.parametrize("restart", ["hold", "enable"])
def test_hold_and_enable_clear_the_rule(restart):
    run = forced_gears(loop_run(bw.MULTI_TONES, windows=127)).run()
    assert run.seq.next_kind() == cm.BANDWIDTH and max(run.trace[-1].gear_tap) > 0
    taps = [list(ref.tap) for ref in run.seq.sets]
    if restart == "hold":
        run.seq.hold()
        run.seq.release()
        assert run.seq.next_kind() == cm.QUAL
    else:
        run.seq.disable()
        run.seq.enable()
    assert run.seq.rules == [None, None] and run.seq.bandwidth_windows == 0
    assert all(ref.gear[cm.TAP] == 0 for ref in run.seq.sets)
    assert [list(ref.tap) for ref in run.seq.sets] == taps


def test_dropped_set_makes_no_step():
    run = forced_gears(loop_run(bw.MULTI_TONES, windows=200))
    while not (run.seq.next_kind() == cm.BANDWIDTH and run.seq.bandwidth_windows >= 16):
        run.run_window()
    before = [list(ref.tap) for ref in run.seq.sets]
    lag = run.seq.next_lag()
    y, over = run._samples(0, 0, (1 << 10) * LANES + lag, run.scenario.amplitude)
    result = run.seq.step([cm.window_stats(y, over, 0, 10, LANES, cm.BANDWIDTH, lag), None], dropped=(1,))
    assert result.kind == cm.BANDWIDTH and result.lag == lag
    assert run.seq.sets[1].tap == before[1] and not result.taps_changed[1]
    assert run.seq.next_kind() == cm.QUAL


def test_pair_mode_holds_the_taps():
    config = cm.CalConfig(tap_en=True)
    run = cs.LoopRun(cs.Scenario(frequency=0.1234 * 2 * cs.LARGE_RATE, lanes=8, rate=cs.LARGE_RATE, pair=True, windows=60, config=config))
    taps = [5, -5, 3, -3, 7, -7, 1, -1, 0, 0, 2, -2, 4, -4, 6, -6]
    run.seq.sets[0].tap = list(taps)
    run.seq.sets[0].gear["gain"] = run.seq.sets[0].gear["skew"] = cm.LAST_GEAR
    kinds = [run.run_window().kind for _ in range(60)]
    assert cm.BANDWIDTH not in kinds and run.seq.sets[0].tap == taps
    assert run.seq.rules == [None] and run.seq.status()["gear_tap"] == 0


def test_small_clamp_raises_tap_range():
    run = tl.TapLoopRun(study(bw.MULTI_TONES, windows=256), cm.CalConfig(tap_en=True, tap_clamp=4))
    forced_gears(run).run()
    assert max(abs(v) for entry in run.trace for taps in entry.taps for v in taps) == 4
    assert any(cm.IRQ_TAP_RANGE in entry.events for entry in run.trace)


def test_taps_take_no_part_in_convergence():
    on = loop_run(bw.MULTI_TONES, windows=320).run()
    off = loop_run(bw.MULTI_TONES, windows=320, enabled=False).run()

    def first_track(run):
        return next(entry.number for entry in run.trace if entry.state == cm.TRACK)

    tracking = [entry for entry in on.trace if entry.state == cm.TRACK]
    print(f"TRACK from window {first_track(on)} with the loop and {first_track(off)} without")
    print(f"tap gears {tracking[0].gear_tap} on entering TRACK and {tracking[-1].gear_tap} at window {tracking[-1].number}")
    assert first_track(on) < 300
    assert any(entry.kind == cm.BANDWIDTH for entry in tracking)


def test_loop_off_leaves_the_prototype_alone():
    # With TAP_EN clear the run is the closed-loop prototype with its loop off, window for window
    off = loop_run(bw.MULTI_TONES, windows=96, enabled=False).run()
    plain = bs.BandwidthRun(study(bw.MULTI_TONES, windows=96, enabled=False)).run()
    assert [(n, k, s) for n, k, s, _ in off.history] == [(n, k, s) for n, k, s, _ in plain.history]
    assert [(ref.offset, ref.gain, ref.trim, ref.tap) for ref in off.seq.sets] == [(ref.offset, ref.gain, ref.trim, [0] * LANES) for ref in plain.seq.sets]
    assert np.array_equal(off.images(), plain.images())


def test_expected_taps_from_the_window_samples():
    # A second sequencer fed the same corrected samples through window_taps() gives the same taps
    run = forced_gears(loop_run(bw.MULTI_TONES, windows=80))
    seq = cm.CalSequencer(dataclasses.replace(run.seq.config), LANES)
    seq.enable()
    for ref in seq.sets:
        ref.gear["gain"] = ref.gear["skew"] = cm.LAST_GEAR
    seen = []
    plain = run._samples

    def recorded(channel, start, count, amplitude):
        y, over = plain(channel, start, count, amplitude)
        seen.append((y, over))
        return y, over

    run._samples = recorded
    moved = 0
    for _ in range(80):
        seen.clear()
        run.run_window()
        assert (seq.next_kind(), seq.next_lag() if seq.next_kind() == cm.BANDWIDTH else 0) == (run.trace[-1].kind, run.trace[-1].lag)
        taps = tl.window_taps(seq, [y for y, _ in seen], ovr=[over for _, over in seen])
        assert taps == run.trace[-1].taps
        moved += any(any(t) for t in taps)
    assert moved


def test_stimulus_run_on_copies_of_the_channels():
    first = loop_run(bw.MULTI_TONES, windows=120).run()
    copies = loop_run(bw.MULTI_TONES, windows=0)
    again = tl.stimulus_run(copies.adcs, cm.CalConfig(tap_en=True), 120, tones=bw.MULTI_TONES)
    assert [(e.kind, e.lag, e.taps) for e in again.trace] == [(e.kind, e.lag, e.taps) for e in first.trace]


# Closed loop, 256 windows of 1,024 samples per sub-ADC from ENABLE, bandwidth windows included.
# Each row is tones, pattern, lanes, seed and, where the spec gives it, the prototype's figure
# with the loop off.
TARGET_RUNS = {
    "small-alternating": (bw.MULTI_TONES, "alternating", LANES, 1, -68.7),
    "small-random-1": (bw.MULTI_TONES, "random", LANES, 1, -70.0),
    "small-random-2": (bw.MULTI_TONES, "random", LANES, 2, -74.2),
    "small-random-3": (bw.MULTI_TONES, "random", LANES, 3, -73.7),
    "large-alternating": (LARGE_TONES, "alternating", 8, 1, -70.0),
    "large-random-1": (LARGE_TONES, "random", 8, 1, -73.1),
    "large-random-2": (LARGE_TONES, "random", 8, 2, None),
    "large-random-3": (LARGE_TONES, "random", 8, 3, None),
}


@pytest.mark.parametrize("name", list(TARGET_RUNS))
def test_target_input_with_the_loop(name):
    fractions, pattern, lanes, seed, prototype = TARGET_RUNS[name]
    on = loop_run(fractions, pattern, lanes, seed).run()
    off = loop_run(fractions, pattern, lanes, seed, enabled=False).run()
    worst_on, worst_off = on.images().max(), off.images().max()
    bandwidth_windows = sum(entry.kind == cm.BANDWIDTH for entry in on.trace)
    print(f"{name}: {worst_on:.1f} dBc with the loop, {worst_off:.1f} dBc without, {bandwidth_windows} bandwidth windows")
    print(f"{name}: taps {on.trace[-1].taps}, tap gears {on.trace[-1].gear_tap}, kappa u {[list(t) for t in tl.ideal_taps(on)]}")
    if prototype is not None:
        assert abs(worst_off - prototype) < 0.05
    assert worst_on <= SPUR_TARGET


@pytest.mark.parametrize("fraction", [0.02, 5 / 24, 0.48])
def test_single_tone_with_the_loop(fraction):
    run = loop_run((fraction,), windows=128).run()
    worst = run.worst()
    print(f"{fraction:.4f} fs: worst spur {worst:.1f} dBc, taps {run.trace[-1].taps}")
    assert worst <= SPUR_TARGET


@pytest.mark.parametrize("fraction", [0.2475, 0.26])
def test_one_tone_in_track_holds_the_taps(fraction):
    run = loop_run((fraction,), windows=400)
    while run.seq.state != cm.TRACK:
        assert run.total_windows < 400
        run.run_window()
        run.total_windows += 1
    start = [list(ref.tap) for ref in run.seq.sets]
    run.trace = []
    run.run(1000)
    drift = max(abs(a - b) for entry in run.trace for taps, first in zip(entry.taps, start) for a, b in zip(taps, first))
    kinds = [entry.kind for entry in run.trace]
    print(f"{fraction} fs: {kinds.count(cm.BANDWIDTH)} bandwidth windows in TRACK, taps moved by {drift} codes at most")
    assert all(entry.state == cm.TRACK for entry in run.trace)
    assert kinds.count(cm.BANDWIDTH) > 200
    assert drift <= 2 * run.seq.config.gear_tap[cm.LAST_GEAR]
    assert run.images().max() < SPUR_TARGET


# Tracking under skew drift

# Sub-ADC 1 of every channel drifts late at 0.05 ps per ms from TRACK entry, as in test_cal_track
DRIFT = 0.05e-12 / 1e-3
TRACK_TARGET = -72.0
LAST_WINDOWS = 16

DRIFT_RUNS = {
    "single-alternating": ((0.3131,), "alternating", LANES, 1),
    "single-random-1": ((0.3131,), "random", LANES, 1),
    "multi-alternating": (bw.MULTI_TONES, "alternating", LANES, 1),
    "multi-random-1": (bw.MULTI_TONES, "random", LANES, 1),
}
DRIFT_CASES = [(name, 256) for name in DRIFT_RUNS]
if LONG:
    DRIFT_RUNS["large-alternating"] = (LARGE_TONES, "alternating", 8, 1)
    DRIFT_RUNS["large-random-1"] = (LARGE_TONES, "random", 8, 1)
    DRIFT_CASES += [(name, 1024) for name in DRIFT_RUNS]


def to_track(run, limit=400):
    while run.seq.state != cm.TRACK:
        assert run.total_windows < limit, f"no TRACK after {limit} windows"
        run.run_window()
        run.total_windows += 1
    return run


def start_drift(run):
    """Sub-ADC 1 of each channel drifts from the next window on, starting from its present skew."""
    now = run.cycle * run.lanes / run.rate
    run.scenario.drift = DRIFT
    for skews in run.base_skews:
        skews[1] -= DRIFT * now
    return now


@pytest.mark.parametrize("name, windows", DRIFT_CASES)
def test_tracking_under_skew_drift_with_the_loop(name, windows):
    fractions, pattern, lanes, seed = DRIFT_RUNS[name]
    run = to_track(loop_run(fractions, pattern, lanes, seed, windows=0))
    track_from = run.total_windows
    start = [list(ref.tap) for ref in run.seq.sets]
    began = start_drift(run)

    run.trace = []
    worst = []
    for index in range(windows):
        run.run_window()
        run.total_windows += 1
        if index >= windows - LAST_WINDOWS:
            worst.append(run.images().max())

    moved = max(abs(a - b) for entry in run.trace for taps, first in zip(entry.taps, start) for a, b in zip(taps, first))
    bandwidth_windows = sum(entry.kind == cm.BANDWIDTH for entry in run.trace)
    span = run.cycle * run.lanes / run.rate - began
    print(
        f"{name}, {windows} TRACK windows: TRACK from window {track_from}, worst spur {max(worst):.1f} dBc over the last {LAST_WINDOWS} "
        f"(best {min(worst):.1f}), {bandwidth_windows} bandwidth windows, taps moved {moved} codes at most, "
        f"drift {DRIFT * span * 1e12:.2f} ps ({DRIFT * span / 25e-15:.0f} trim codes) over {span * 1e3:.1f} ms"
    )
    print(f"{name}: taps {start} at TRACK entry, {run.trace[-1].taps} at the end, tap gears {run.trace[-1].gear_tap}")
    assert all(entry.state == cm.TRACK for entry in run.trace)
    assert bandwidth_windows >= windows // 4 - 1

    # Taps held on one tone
    if len(fractions) == 1:
        assert moved <= 2 * run.seq.config.gear_tap[cm.LAST_GEAR]
    assert max(worst) <= TRACK_TARGET


# Pair mode

PAIR_WINDOWS = 256


def pair_run(enabled):
    study = bs.BandwidthScenario(tones=bw.MULTI_TONES, lanes=8, rate=cs.LARGE_RATE, pair=True, windows=PAIR_WINDOWS, loop=bs.TapLoop(enabled=enabled))
    return tl.TapLoopRun(study)


@pytest.mark.parametrize("loaded", ["zero", "ideal"])
def test_pair_mode_target_input_holds_the_taps(loaded):
    # The ideal fit's taps stand in for manual TAP values from a foreground calibration
    taps = [0] * 16
    if loaded == "ideal":
        plain = pair_run(False)
        fit = bw.ideal_fit(plain.rate, plain.adcs[0].bandwidths, True, quantize=True)
        taps = [int(v) for v in np.round(fit.taps * (1 << bw.TAP_FRAC))]

    figures = {}
    for enabled in (True, False):
        run = pair_run(enabled)
        run.seq.enable(taps=[taps])
        run.run()
        ref = run.seq.sets[0]
        first_track = next((entry.number for entry in run.trace if entry.state == cm.TRACK), None)
        figures[enabled] = run.images()
        print(
            f"pair mode, {loaded} taps, TAP_EN {int(enabled)}: worst image {figures[enabled].max():.1f} dBc "
            f"(per tone {np.round(figures[enabled], 1).tolist()}), TRACK from window {first_track}, gears {ref.gear}"
        )
        assert all(entry.kind != cm.BANDWIDTH for entry in run.trace)
        assert all(entry.taps == [taps] and entry.gear_tap == [0] for entry in run.trace)
        assert not any(cm.IRQ_TAP_RANGE in entry.events for entry in run.trace)
        assert first_track is not None or ref.gear["gain"] == ref.gear["skew"] == cm.LAST_GEAR

    # TAP_EN ignored
    assert np.array_equal(figures[True], figures[False])
