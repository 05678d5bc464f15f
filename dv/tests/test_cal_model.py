"""Calibration reference model: update rules, qualifier arithmetic and the closed-loop spur targets."""

import numpy as np
import pytest

from model import analog
from model import cal_model as cm
from model import cal_study as cs

BUILDS = ("small",)

FS = cs.SMALL_RATE
LANES = cs.SMALL_LANES
SPUR_TARGET = -75.0
TRACK_TARGET = -72.0


def tone_codes(frequency, count, amplitude=cs.TONE_AMPLITUDE, offsets=None, gains=None, skews=None, noise=0.5, seed=3):
    adc = analog.TiAdc(
        LANES,
        FS,
        [analog.Tone(amplitude, frequency, 0.7)],
        offsets=offsets,
        gains=gains,
        skews=skews,
        noise=noise,
        seed=seed,
    )
    codes, over = adc.words(-(-count // LANES))
    return codes.reshape(-1)[:count], over.reshape(-1)[:count]


def unity(codes):
    return cm.correct(codes, 0, cm.GAIN_UNITY)


def stats_of(kind, total=None, product=None, log2n=10, ovr=None, square=None):
    return cm.WindowStats(
        kind=kind,
        log2n=log2n,
        ovr=ovr or [0] * LANES,
        total=total or [0] * LANES,
        product=product or [0] * LANES,
        square=(square or [1 << 30] * LANES) if kind == cm.ADJACENT else [],
    )


def passing_qual():
    # A quiet, broadband-looking window that the qualifier passes
    return cm.WindowStats(kind=cm.QUAL, log2n=10, ovr=[0] * LANES, diff_sq=[1 << 40] * LANES, sum_sq=[1 << 40] * LANES, pair_sum=[0] * LANES)


# Taper table

def test_taper_table():
    taper = cm.TAPER
    assert len(taper) == 1024
    assert np.array_equal(taper, taper[::-1])
    assert taper.max() == 65535 and taper.min() == 4
    assert int(taper.sum()) == 24074974
    assert cm.taper_sum(12) == 4 * 24074974

    # No entry sits close to a rounding tie, so the generator is platform independent
    x = (np.arange(1024) + 0.5) / 1024
    a0, a1, a2, a3 = cm.BLACKMAN_HARRIS
    exact = (a0 - a1 * np.cos(2 * np.pi * x) + a2 * np.cos(4 * np.pi * x) - a3 * np.cos(6 * np.pi * x)) * 65535
    assert np.abs(exact - np.floor(exact) - 0.5).min() > 1e-3


# Statistics

@pytest.mark.parametrize("kind", [cm.QUAL, cm.SQUARES, cm.ADJACENT])
def test_window_stats_against_loops(kind):
    rng = np.random.default_rng(11)
    log2n = 10
    count = 1 << log2n
    start = 4 * 37 + 3
    y = rng.integers(-32768, 32768, start + count * LANES + LANES + 5)
    ovr = rng.random(len(y)) < 0.01
    got = cm.window_stats(y, ovr, start, log2n, LANES, kind)
    weight = cm.taper_weights(log2n)

    for k in range(LANES):
        ovr_count = total = product = alternating = diff_sq = sum_sq = pair_sum = 0
        for t in range(start, start + count * LANES):
            if t % LANES != k:
                continue
            n = (t - start) // LANES
            ovr_count += int(ovr[t])
            u = (int(weight[n]) * int(y[t]) + 32768) >> 16
            total += u
            alternating += -u if n % 2 else u
            if kind == cm.SQUARES:
                product += u * int(y[t])
            if kind == cm.ADJACENT:
                product += u * int(y[t + 1])
            d = int(y[t + LANES]) - int(y[t])
            s = int(y[t + LANES]) + int(y[t])
            diff_sq += d * d
            sum_sq += s * s
            pair_sum += s
        assert got.ovr[k] == ovr_count
        if kind == cm.QUAL:
            assert (got.diff_sq[k], got.sum_sq[k], got.pair_sum[k]) == (diff_sq, sum_sq, pair_sum)
        else:
            assert (got.total[k], got.product[k]) == (total, product)
        if kind == cm.SQUARES:
            assert got.alternating[k] == alternating


# LMS update signs

def test_offset_moves_with_a_high_sub_adc():
    seq = cm.CalSequencer(cm.CalConfig(), LANES, sets=1)
    seq.enable()
    seq.step([passing_qual()])
    # Sub-ADC 2 reads 16 LSB high, which is 256 output units
    high = 256 * cm.taper_sum(10) >> 16
    seq.step([stats_of(cm.SQUARES, total=[0, 0, high, 0], product=[1 << 40] * LANES)])
    assert seq.sets[0].offset == [-16, -16, 16, -16]


def test_gain_and_trim_signs_from_samples():
    frequency = 0.3131 * FS
    count = 1 << 10
    # Sub-ADC 1 is 1 ps late and 1% hot
    codes, over = tone_codes(frequency, count * LANES + LANES, gains=[1, 1.01, 1, 1], skews=[0, 1e-12, 0, 0])
    y = unity(codes)
    squares = cm.window_stats(y, over, 0, 10, LANES, cm.SQUARES)
    adjacent = cm.window_stats(y, over, 0, 10, LANES, cm.ADJACENT)

    seq = cm.CalSequencer(cm.CalConfig(offset_en=False), LANES, sets=1)
    seq.enable()
    seq.step([passing_qual()])
    seq.step([squares])
    result = seq.step([adjacent])
    ref = seq.sets[0]
    assert ref.gain[1] == cm.GAIN_UNITY - 64
    assert ref.trim[1] == 128 - 8
    assert ref.trim[0] > 120 and ref.trim[2] > 120 and ref.trim[3] > 120
    assert result.trims_changed == [True]


def test_skew_ignores_gain_mismatch():
    frequency = 0.47 * FS
    count = 1 << 10
    codes, over = tone_codes(frequency, count * LANES + LANES, gains=[1, 1.004, 1, 0.996], noise=0.0)
    y = unity(codes)
    squares = cm.window_stats(y, over, 0, 10, LANES, cm.SQUARES)
    adjacent = cm.window_stats(y, over, 0, 10, LANES, cm.ADJACENT)
    seq = cm.CalSequencer(cm.CalConfig(offset_en=False, gain_en=False), LANES, sets=1)
    seq.enable()
    seq.step([passing_qual()])
    seq.step([squares])
    seq.step([adjacent])

    # Equal instants: no trim may leave the centre by more than the re-centering code
    assert all(abs(t - 128) <= 8 for t in seq.sets[0].trim)
    assert max(seq.sets[0].trim) - min(seq.sets[0].trim) <= 16


# Re-centering, step limit and clamp

def test_recentering_keeps_the_mean():
    ref = cm.ReferenceSet(LANES, [40, 40, 40, 40], [cm.GAIN_UNITY] * LANES, [128] * LANES)
    config = cm.CalConfig()
    band = 16 * cm.taper_sum(10) >> 15
    ref.update_offset(stats_of(cm.SQUARES, total=[4 * band, 0, 0, 0]), config, True)
    # +16 on sub-ADC 0, then the mean (44) is more than a step above zero
    assert ref.offset == [40, 24, 24, 24]

    gain = cm.ReferenceSet(LANES, [0] * LANES, [16384 + 100] * LANES, [128] * LANES)
    gain.update_gain([1 << 30] * LANES, config, True)
    assert gain.gain == [16384 + 36] * LANES


def test_trim_step_limit_and_clamp():
    config = cm.CalConfig(trim_min=100, trim_max=150)
    ref = cm.ReferenceSet(LANES, [0] * LANES, [cm.GAIN_UNITY] * LANES, [149, 101, 150, 140])
    corr = [0, 1 << 28, 0, -(1 << 28)]
    before = list(ref.trim)
    clamped = ref.update_skew(stats_of(cm.ADJACENT, product=corr), config, True)
    for old, new in zip(before, ref.trim):
        assert abs(new - old) <= config.gear_skew[0]
        assert config.trim_min <= new <= config.trim_max
    assert clamped


def spacing_stats(d, power=1 << 30):
    """Adjacent results whose skew errors are [-16pd, -16pd, 16pd, 16pd], with p = 2^15 and c = 0 at the default power."""
    return stats_of(cm.ADJACENT, product=[0, d, 0, -d], square=[power] * LANES)


def stop_run(sizes, average=1, trims=None):
    """Trim of sub-ADC 2 after each adjacent window whose d is the given multiple of p / 10, at gear 3."""
    p = 1 << 15
    config = cm.CalConfig(skew_average=average)
    ref = cm.ReferenceSet(LANES, [0] * LANES, [cm.GAIN_UNITY] * LANES, trims or [128] * LANES)
    ref.gear["skew"] = cm.LAST_GEAR
    codes = []
    for size in sizes:
        ref.update_skew(spacing_stats(size * p // 10), config, False)
        codes.append(ref.trim[2])
    return codes, ref


def test_stop_rule_holds_the_nearer_code():
    # A target 0.3 code above 128 reads +3 at 128 and -7 at 129, so the trim steps up, steps
    # back and is held at 128 against 7 until a sum of 8 releases it, as under drift
    codes, _ = stop_run((3, -7, 3, 3, 6, 8))
    assert codes == [129, 128, 128, 128, 128, 129]

    # 0.7 code above 128 reads +7 at 128 and -3 at 129, so it stays at 129
    codes, _ = stop_run((7, -3, -3, -3))
    assert codes == [129, 129, 129, 129]


def test_stop_rule_compares_eight_leading_bits():
    assert cm.leading(0) == 0 and cm.leading(255) == 255 and cm.leading(256) == 256
    assert cm.leading(257) == 256 and cm.leading(0x1FF) == 0x1FE and cm.leading((1 << 90) + 12345) == 1 << 90

    # Sums that differ only below their eight leading bits count as equal, so the trim holds
    p = 1 << 15
    config = cm.CalConfig(skew_average=1)
    ref = cm.ReferenceSet(LANES, [0] * LANES, [cm.GAIN_UNITY] * LANES, [128] * LANES)
    ref.gear["skew"] = cm.LAST_GEAR
    ref.update_skew(spacing_stats(p), config, False)
    ref.update_skew(spacing_stats(-(p + 1)), config, False)
    assert ref.trim[2] == 129 and ref.stop_hold[2] == ref.stop_left[2] != 0


@pytest.mark.parametrize("average", [0, 1, 2, 3])
def test_stop_rule_over_summed_windows(average):
    # Only every n-th window moves a trim, from the sum of n windows
    count = max(average, 1)
    codes, _ = stop_run([4] * (2 * count), average)
    assert codes == [128] * (count - 1) + [129] * count + [130]


def test_stop_state_clears_below_gear_3_and_on_restart():
    _, ref = stop_run((10, -5))
    assert ref.stop_hold[2] != 0 and ref.trim[2] == 129
    ref.gear["skew"] = 2
    ref.update_skew(spacing_stats(0), cm.CalConfig(skew_average=1), False)
    assert ref.stop_hold == [0] * LANES and ref.stop_direction == [0] * LANES and ref.stop_left == [0] * LANES
    _, ref = stop_run((10,))
    assert ref.stop_direction[2] == 1
    ref.restart()
    assert ref.stop_direction == [0] * LANES and ref.stop_left == [0] * LANES


def test_stop_state_clears_after_sixteen_held_updates():
    codes, ref = stop_run((3, -7) + (3,) * 16 + (3, -7))
    assert codes == [129, 128] + [128] * 16 + [129, 128]
    assert ref.stop_hold[2] != 0 and ref.stop_count[2] == 0


def test_stop_state_clears_on_a_new_window_length_or_average():
    p = 1 << 15
    _, ref = stop_run((3, -7))
    assert ref.trim[2] == 128 and ref.stop_hold[2] != 0

    # +3 would stay held against 7, but at w = 11 the state is gone and the trim moves
    longer = stats_of(cm.ADJACENT, product=[0, 3 * p // 10, 0, -3 * p // 10], log2n=11)
    ref.update_skew(longer, cm.CalConfig(skew_average=1), False)
    assert ref.trim[2] == 129

    # A new SKEW_AVERAGE drops the partial sum as well
    _, ref = stop_run((3,), average=2)
    assert ref.skew_count == 1
    ref.update_skew(spacing_stats(3 * p // 10), cm.CalConfig(skew_average=3), False)
    assert ref.skew_count == 1 and ref.trim[2] == 128


def test_release_from_hold_clears_the_stop_state():
    seq = cm.CalSequencer(cm.CalConfig(), LANES, sets=1)
    ref = seq.sets[0]
    seq.enable()
    ref.stop_direction[1], ref.stop_left[1], ref.stop_hold[1], ref.stop_count[1] = 1, 256, 512, 3
    seq.hold()
    seq.release()
    assert (ref.stop_direction, ref.stop_left, ref.stop_hold, ref.stop_count) == ([0] * LANES,) * 4


def test_gain_power_comes_from_the_adjacent_window():
    # Sub-ADC 1 reads hot in the adjacent window, not in the squares window
    seq = cm.CalSequencer(cm.CalConfig(offset_en=False, skew_en=False), LANES, sets=1)
    seq.enable()
    seq.step([passing_qual()])
    seq.step([stats_of(cm.SQUARES, product=[1 << 30] * LANES)])
    seq.step([stats_of(cm.ADJACENT, square=[1 << 30, (1 << 30) + (1 << 24), 1 << 30, 1 << 30])])
    # e_1 = 3 * 2^24 is past the band of about 2^24, the others (-2^24) are just inside it
    assert seq.sets[0].gain == [cm.GAIN_UNITY, cm.GAIN_UNITY - 64, cm.GAIN_UNITY, cm.GAIN_UNITY]


def test_recentering_yields_at_a_limit():
    config = cm.CalConfig(skew_average=1)
    p = 1 << 15

    def update(trims, d, **changes):
        ref = cm.ReferenceSet(LANES, [0] * LANES, [cm.GAIN_UNITY] * LANES, trims)
        ref.gear["skew"] = cm.LAST_GEAR
        for name, value in changes.items():
            setattr(config, name, value)
        clamped = ref.update_skew(spacing_stats(d), config, False)
        return ref.trim, clamped

    # Moves -1, -1, +1, +1 with the mean far above the center. Sub-ADC 0 sits at MIN and
    # points below it, so the set moves up instead of re-centering down.
    assert update([0, 200, 200, 200], 2 * p) == ([0, 200, 201, 201], False)
    # Sub-ADC 0 at MIN moving up: no re-centering toward MIN
    assert update([0, 200, 200, 200], -2 * p) == ([1, 201, 199, 199], False)
    # Away from the limits the plain rule holds
    assert update([100, 200, 200, 200], 2 * p) == ([99, 199, 200, 200], False)
    # The mirror case at MAX
    assert update([255, 60, 60, 60], -2 * p) == ([255, 60, 59, 59], False)
    # Trims at both limits: no re-centering, the clamp acts and is reported
    assert update([0, 255, 100, 100], 2 * p) == ([0, 254, 101, 101], True)
    # A trim left below MIN is brought to it at the next update, moved or not
    assert update([20, 128, 128, 128], 0, trim_min=32) == ([32, 129, 129, 129], True)


# Gears and convergence

def test_gears_shift_and_converge():
    config = cm.CalConfig(gain_en=False, skew_en=False, rev_shift=2, rev_converge=3)
    seq = cm.CalSequencer(config, LANES, sets=1)
    seq.enable()
    band = cm.taper_sum(10) >> 15
    events, gears = set(), []
    for _ in range(60):
        if seq.next_kind() == cm.QUAL:
            seq.step([passing_qual()])
            continue
        # The error flips sign on every update, far outside the deadband
        sign = 1 if len(gears) % 2 else -1
        total = [sign * 40 * band * (1 if k % 2 else -1) for k in range(LANES)]
        result = seq.step([stats_of(seq.next_kind(), total=total, product=[1 << 40] * LANES)])
        events |= result.events
        gears.append(seq.sets[0].gear["offset"])
        if seq.state == cm.TRACK:
            break
    assert gears[:3] == [0, 0, 1]
    assert 3 in gears
    assert seq.state == cm.TRACK and cm.IRQ_CONVERGED in events


def test_offset_deadband_settles():
    # Inside half a step the sign is zero and counts as settled
    config = cm.CalConfig()
    ref = cm.ReferenceSet(LANES, [0] * LANES, [cm.GAIN_UNITY] * LANES, [128] * LANES)
    ref.gear["offset"] = 3
    band = cm.taper_sum(10) >> 15
    ref.update_offset(stats_of(cm.SQUARES, total=[band - 1, 0, 0, 0]), config, True)
    assert ref.offset == [0, 0, 0, 0]
    assert ref.reversals["offset"] == [1, 1, 1, 1]


# Qualifier

def qualifier_reasons(frequency, amplitude=cs.TONE_AMPLITUDE, offsets=None, step=1.0, noise=0.5, config=None):
    count = 1 << 10
    codes, over = tone_codes(frequency, count * LANES + LANES, amplitude=amplitude, offsets=offsets, noise=noise)
    if step != 1.0:
        half = len(codes) // 2
        codes = codes.astype(float)
        codes[half:] *= step
        codes = np.round(codes).astype(np.int64)
    window = cm.window_stats(unity(codes), over, 0, 10, LANES, cm.QUAL)
    return cm.qualify(window, LANES, config or cm.CalConfig())


@pytest.mark.parametrize("k", [1, 2, 3])
def test_qualifier_freezes_at_multiples(k):
    rng = np.random.default_rng(k)
    offsets = rng.choice([-32.0, 32.0], LANES)
    for frequency in (k * FS / 8, k * FS / 8 + 0.001 * FS, k * FS / 8 - 0.001 * FS):
        assert qualifier_reasons(frequency, offsets=offsets) & cm.FREEZE_TONE
    assert qualifier_reasons(k * FS / 8, offsets=[24.0] * LANES) & cm.FREEZE_TONE


@pytest.mark.parametrize("k", [1, 2, 3, 4])
def test_qualifier_passes_outside_the_band(k):
    for frequency in (k * FS / 8 - 0.0026 * FS, k * FS / 8 + 0.0026 * FS):
        if frequency < FS / 2:
            assert qualifier_reasons(frequency, offsets=[32.0, -32.0, 20.0, 0.0]) == 0


def test_qualifier_ignores_power_change():
    # A 1% step inside the window neither freezes a legal tone nor frees an excluded one
    assert qualifier_reasons(0.25 * FS + 0.0026 * FS, step=1.01) == 0
    assert qualifier_reasons(0.25 * FS + 0.0026 * FS, step=0.99) == 0
    assert qualifier_reasons(0.25 * FS, step=1.01) & cm.FREEZE_TONE


def test_qualifier_power_and_overload():
    assert qualifier_reasons(0.2 * FS, amplitude=15.0) & cm.FREEZE_POWER
    assert qualifier_reasons(0.2 * FS, amplitude=40.0) == 0
    assert qualifier_reasons(0.2 * FS, amplitude=2300.0) & cm.FREEZE_OVERLOAD


def test_power_ignores_common_offset():
    # Idle input whose offsets leave 20 LSB of common DC after re-centering
    count = 1 << 10
    codes, over = tone_codes(0.2 * FS, count * LANES + LANES, amplitude=0.0, offsets=[30.0, 25.0, 12.0, 13.0])
    window = cm.window_stats(unity(codes), over, 0, 10, LANES, cm.QUAL)
    raw = sum(window.diff_sq) + sum(window.sum_sq)
    assert raw >= cm.CalConfig().qual_power << (10 + 10 + 2)
    assert cm.qualify(window, LANES, cm.CalConfig()) & cm.FREEZE_POWER

    # A -38 dBFS tone on large offsets still passes
    assert qualifier_reasons(0.2 * FS, amplitude=30.0, offsets=[120.0, 100.0, 110.0, 90.0]) == 0


def squares_window(tones, count=1 << 10, noise=0.5, seed=3, log2n=10):
    adc = analog.TiAdc(LANES, FS, [analog.Tone(a, f, p) for a, f, p in tones], offsets=[20.0, -12.0, 5.0, 30.0], noise=noise, seed=seed)
    codes, over = adc.words(count + 1)
    return cm.window_stats(unity(codes.reshape(-1)), over.reshape(-1), 0, log2n, LANES, cm.SQUARES)


def band_share(window):
    # Share of the tapered power at the odd band centres, in dB
    band = sum(a * a for a in window.alternating)
    power = (cm.taper_sum(window.log2n) * sum(window.product)) - (sum(t * t for t in window.total) << 16)
    return 10 * np.log10((band << 16) / power + 1e-30)


@pytest.mark.parametrize("k", [1, 3])
def test_band_test_finds_weak_odd_tones(k):
    loud = (cs.TONE_AMPLITUDE, 0.2 * FS, 0.7)
    for below, frozen in ((30, True), (49, True), (54, False), (60, False)):
        weak = (cs.TONE_AMPLITUDE * 10 ** (-below / 20), k * FS / 8, 1.3)
        window = squares_window((loud, weak))
        assert cm.band_content(window) == frozen, (below, band_share(window))
        assert abs(band_share(window) + below) < 1.5

    # A lone tone, the band edges one band width outside, and a multi-tone signal pass
    assert not cm.band_content(squares_window((loud,)))
    for frequency in (k * FS / 8 - 0.0026 * FS, k * FS / 8 + 0.0026 * FS, (k + 1) * FS / 8 - 0.0026 * FS):
        assert not cm.band_content(squares_window(((cs.TONE_AMPLITUDE, frequency, 0.4),)))
    multi = ((600.0, 0.07 * FS, 0.1), (500.0, 0.2 * FS, 0.9), (400.0, 0.31 * FS, 2.0), (300.0, 0.44 * FS, 3.0))
    assert not cm.band_content(squares_window(multi))


def test_band_test_freezes_white_input_at_short_windows():
    assert cm.band_content(squares_window((), noise=300.0))
    assert not cm.band_content(squares_window((), count=1 << 20, noise=300.0, log2n=20))


def test_band_freeze_holds_until_a_clean_squares_window(curvature=False):
    seq = cm.CalSequencer(cm.CalConfig(drift_curvature=curvature), LANES, sets=1)
    seq.enable()
    seq.step([passing_qual()])
    loud = (cs.TONE_AMPLITUDE, 0.2 * FS, 0.7)
    weak = (cs.TONE_AMPLITUDE * 10 ** (-30 / 20), FS / 8, 1.3)
    adjacent = stats_of(cm.ADJACENT, total=[200000, 0, 0, 0], product=[1 << 30] * LANES)
    before = (list(seq.sets[0].offset), list(seq.sets[0].gain), list(seq.sets[0].trim))

    # Band test fails, the set stays frozen through the adjacent and qualifier windows
    result = seq.step([squares_window((loud, weak))])
    assert result.reasons == [cm.FREEZE_TONE] and result.updated == [False]
    assert cm.IRQ_FREEZE_ON in result.events and seq.status()["freeze_reason"] == cm.FREEZE_TONE
    assert seq.tracking_rate()
    for window in (adjacent, passing_qual()):
        result = seq.step([window])
        assert result.reasons == [cm.FREEZE_TONE] and result.updated == [False] and not result.events
    assert seq.next_kind() == cm.SQUARES
    assert (seq.sets[0].offset, seq.sets[0].gain, seq.sets[0].trim) == before

    # A clean squares window lifts it and makes its own update
    result = seq.step([squares_window((loud,))])
    assert result.reasons == [0] and result.updated == [True]
    assert cm.IRQ_FREEZE_OFF in result.events and not seq.tracking_rate()
    result = seq.step([adjacent])
    assert result.updated == [True] and seq.sets[0].offset != before[0]


def test_channels_qualified_apart():
    count = 1 << 10
    stats = []
    for frequency in (FS / 8, 0.2 * FS):
        codes, over = tone_codes(frequency, count * LANES + LANES)
        stats.append(cm.window_stats(unity(codes), over, 0, 10, LANES, cm.QUAL))
    seq = cm.CalSequencer(cm.CalConfig(), LANES)
    seq.enable()
    result = seq.step(stats)
    assert result.reasons[0] & cm.FREEZE_TONE and result.reasons[1] == 0
    assert cm.IRQ_FREEZE_ON in result.events
    assert seq.next_kind() == cm.SQUARES and not seq.tracking_rate()


# Sequencer states

def test_hold_and_frozen_rotation():
    seq = cm.CalSequencer(cm.CalConfig(), LANES, sets=1)
    seq.enable()
    frozen = cm.WindowStats(kind=cm.QUAL, log2n=10, ovr=[0] * LANES, diff_sq=[0] * LANES, sum_sq=[1 << 40] * LANES, pair_sum=[0] * LANES)
    seq.step([frozen])
    assert seq.next_kind() == cm.QUAL and seq.tracking_rate()
    seq.step([passing_qual()])
    assert seq.next_kind() == cm.SQUARES and not seq.tracking_rate()

    seq.hold()
    assert seq.state == cm.HOLD
    with pytest.raises(RuntimeError):
        seq.step([passing_qual()])
    seq.release()
    assert seq.state == cm.ACQUIRE and seq.next_kind() == cm.QUAL
    before = list(seq.sets[0].offset)
    seq.step([passing_qual()])
    assert seq.sets[0].offset == before


def test_no_update_before_first_verdict():
    seq = cm.CalSequencer(cm.CalConfig(), LANES, sets=1)
    seq.enable()
    assert seq.next_kind() == cm.QUAL
    result = seq.step([passing_qual()])
    assert result.updated == [False]


# Closed loop on the small build

def test_frame_locked_tone_needs_the_taper():
    frequency = 1228.5 / 4096 * FS
    bare = cs.acquire(cs.Scenario(frequency=frequency, frame=8192, taper=False))
    tapered = cs.acquire(cs.Scenario(frequency=frequency, frame=8192))
    assert bare.worst() > -65.0
    assert tapered.worst() <= SPUR_TARGET


ACQUIRE_TONES = [
    0.02,
    1 / 24,
    5 / 24,
    1228.5 / 4096,
    0.25 + 0.0026,
    0.125 - 0.0026,
    0.3131,
    0.4413,
    0.47,
    0.48,
]


@pytest.mark.parametrize("frame", [1024, 8192])
@pytest.mark.parametrize("tone", ACQUIRE_TONES)
def test_acquire_spurs(tone, frame):
    worst = []
    for seed in (1, 2):
        run = cs.acquire(cs.Scenario(frequency=tone * FS, frame=frame, seed=seed))
        worst.append(run.worst())
    assert max(worst) <= SPUR_TARGET, worst


@pytest.mark.parametrize("tone", [0.2087, 0.48])
def test_clipping_during_acquisition(tone):
    run = cs.acquire(cs.Scenario(frequency=tone * FS, seed=5, clip_windows=(10, 19)))
    clipped = [h for h in run.history if 10 <= h[0] <= 19]
    assert all(not any(h[3].updated) for h in clipped)
    assert any(h[3].reasons[0] & cm.FREEZE_OVERLOAD for h in clipped)
    assert run.worst() <= SPUR_TARGET


def test_idle_input_with_offsets_freezes_on_power():
    run = cs.LoopRun(cs.Scenario(frequency=0.48 * FS, seed=2, windows=0))
    for adc in run.adcs:
        adc.offsets = np.array([30.0, 25.0, 12.0, 13.0])
    for _ in range(260):
        run.run_window()
    assert run.seq.state == cm.TRACK
    run.scenario.amplitude = 0.0
    results = [run.run_window() for _ in range(120)]
    qual = [r for r in results if r.kind == cm.QUAL]
    assert all(all(v & cm.FREEZE_POWER for v in r.reasons) for r in qual)
    assert not any(any(r.updated) for r in results[1:])
    run.scenario.amplitude = cs.TONE_AMPLITUDE
    assert run.worst() <= SPUR_TARGET


def worst_beside(run, frequency):
    # Spurs of the first tone, leaving out the bins of the second
    levels = [v for level in run.measure() for f, v in level.items() if abs(f - frequency) > 16 * FS / 65536]
    return max(levels)


@pytest.mark.parametrize("k", [1, 3])
def test_weak_odd_tone_in_acquire(k, curvature=False):
    weak = k * FS / 8
    for below, seed in ((30, 1), (45, 1), (56, 2)):
        extra = ((cs.TONE_AMPLITUDE * 10 ** (-below / 20), weak, 0.1),)
        run = cs.acquire(cs.Scenario(frequency=0.2 * FS, seed=seed, extra_tones=extra, config=cm.CalConfig(drift_curvature=curvature)))
        squares = [h[3] for h in run.history if h[1] == cm.SQUARES]
        frozen = [all(v & cm.FREEZE_TONE for v in r.reasons) for r in squares]
        if below < 50:
            assert all(frozen)
            assert all(ref.gain == [cm.GAIN_UNITY] * LANES for ref in run.seq.sets)
        else:
            assert not any(frozen)
            assert worst_beside(run, weak) <= SPUR_TARGET


def test_weak_odd_tone_in_track(curvature=False):
    extra = ((0.0, FS / 8, 0.1),)
    run = cs.acquire(cs.Scenario(frequency=0.2 * FS, seed=3, windows=240, extra_tones=extra, config=cm.CalConfig(drift_curvature=curvature)))
    assert run.seq.state == cm.TRACK
    for adc in run.adcs:
        adc.tones[1].amplitude = cs.TONE_AMPLITUDE * 10 ** (-30 / 20)
    results = [run.run_window() for _ in range(60)]
    assert all(all(v & cm.FREEZE_TONE for v in r.reasons) for r in results if r.kind == cm.SQUARES)
    assert worst_beside(run, FS / 8) <= SPUR_TARGET


@pytest.mark.parametrize("tone", [0.2087, 0.48])
def test_tracking_with_skew_drift(tone):
    scenario = cs.Scenario(frequency=tone * FS, seed=4, windows=240, drift=5e-11, track_windows=240)
    run, worst = cs.track(scenario)
    assert run.seq.state == cm.TRACK
    assert max(worst) <= TRACK_TARGET, worst
    assert run.duty() <= 1 / 16


# Reference sets on their own

def frozen_qual():
    # No power at all, so the qualifier freezes the set
    return cm.WindowStats(kind=cm.QUAL, log2n=10, ovr=[0] * LANES, diff_sq=[0] * LANES, sum_sq=[0] * LANES, pair_sum=[0] * LANES)


def test_stopped_set_takes_no_part():
    seq = cm.CalSequencer(cm.CalConfig(), LANES)
    seq.enable()
    seq.step([passing_qual(), passing_qual()])
    high = 256 * cm.taper_sum(10) >> 16
    squares = stats_of(cm.SQUARES, total=[0, 0, high, 0], product=[1 << 40] * LANES)

    # Set 1 stops: its verdict goes, set 0 keeps updating alone
    seq.set_running(1, False)
    assert seq.sets[1].verdict is None
    with pytest.raises(ValueError):
        seq.step([squares, squares])
    result = seq.step([squares, None])
    assert result.updated == [True, False]
    assert seq.sets[1].offset == [0] * LANES
    assert seq.status()["set_running"] == 1

    # Back again, it updates only after its next qualifier window
    seq.set_running(1, True)
    result = seq.step([stats_of(cm.ADJACENT, product=[1 << 40] * LANES), stats_of(cm.ADJACENT, product=[1 << 40] * LANES)])
    assert result.updated == [True, False]
    assert seq.next_kind() == cm.QUAL
    seq.step([passing_qual(), passing_qual()])
    result = seq.step([squares, squares])
    assert result.updated == [True, True]


def test_tracking_rate_over_taking_sets():
    seq = cm.CalSequencer(cm.CalConfig(), LANES)
    seq.enable()
    seq.sets[0].tracking = True
    seq.step([passing_qual(), frozen_qual()])
    assert seq.tracking_rate() and seq.next_kind() == cm.SQUARES
    assert seq.status()["state"] == cm.ACQUIRE and seq.status()["set_track"] == 1

    # A stopped partner is left out of the decision, and of the state only once it is disabled
    seq.set_running(1, False)
    seq.step([stats_of(cm.SQUARES, product=[1 << 40] * LANES), None])
    assert seq.tracking_rate()
    assert seq.status()["state"] == cm.ACQUIRE and seq.status()["converged"] == 0
    seq.set_running(1, False, enabled=False)
    assert seq.status()["state"] == cm.TRACK and seq.status()["converged"] == 1
    seq.sets[0].tracking = False
    seq.step([stats_of(cm.ADJACENT, product=[1 << 40] * LANES), None])
    assert not seq.tracking_rate()


def test_sets_converge_apart():
    config = cm.CalConfig(gain_en=False, skew_en=False, rev_shift=2, rev_converge=3)
    seq = cm.CalSequencer(config, LANES)
    seq.enable()
    band = cm.taper_sum(10) >> 15
    converged = []
    for n in range(80):
        kind = seq.next_kind()
        if kind == cm.QUAL:
            result = seq.step([passing_qual(), frozen_qual()])
        else:
            sign = 1 if n % 2 else -1
            total = [sign * 40 * band * (1 if k % 2 else -1) for k in range(LANES)]
            result = seq.step([stats_of(kind, total=total, product=[1 << 40] * LANES), stats_of(kind, total=total, product=[1 << 40] * LANES)])
        if cm.IRQ_CONVERGED in result.events:
            converged.append(n)
    assert len(converged) == 1
    assert seq.sets[0].tracking and not seq.sets[1].tracking
    assert seq.sets[1].gear["offset"] == 0
    status = seq.status()
    assert (status["state"], status["converged"], status["set_track"], status["set_running"]) == (cm.ACQUIRE, 0, 1, 3)


def test_idle_partner_does_not_hold_back_track():
    """Channel 1 idle and frozen on low power: channel 0 reaches TRACK and the windows slow to the tracking rate."""
    run = cs.LoopRun(cs.Scenario(frequency=0.3131 * FS, seed=1, idle_channels=(1,)))
    events = []
    entered = None
    for number in range(400):
        result = run.run_window()
        events += [number for event in result.events if event == cm.IRQ_CONVERGED]
        if entered is None and run.seq.sets[0].tracking:
            entered = (run.busy, run.cycle)
    assert entered is not None, "channel 0 never reached TRACK"
    assert len(events) == 1
    status = run.seq.status()
    assert (status["state"], status["converged"], status["set_track"]) == (cm.ACQUIRE, 0, 1)
    assert status["frozen"] and status["freeze_reason"] & cm.FREEZE_POWER
    duty = (run.busy - entered[0]) / (run.cycle - entered[1])
    assert duty <= 1 / 16, duty
    assert run.worst(channels=(0,)) <= SPUR_TARGET


@pytest.mark.parametrize("stop_window,enabled", [(0, True), (0, False), (260, True)])
def test_stopped_partner_keeps_tracking(stop_window, enabled):
    """Channel 1 in reset or disabled, from the start or after TRACK: channel 0 follows a 0.05 ps/ms drift for 10 ms."""
    scenario = cs.Scenario(
        frequency=0.3131 * FS, seed=4, stopped_channels=(1,), stop_window=stop_window, stopped_enabled=enabled, drift=5e-11
    )
    run = cs.LoopRun(scenario)
    while run.seq.windows < 300 and not (run.seq.sets[0].tracking and run.seq.windows > stop_window):
        run.run_window()
    assert run.seq.sets[0].tracking
    partner_done = stop_window > 0
    assert run.seq.state == (cm.TRACK if partner_done or not enabled else cm.ACQUIRE)
    frozen_trims = list(run.seq.sets[1].trim)
    start_busy, start_cycle = run.busy, run.cycle
    worst = []
    while run.cycle - start_cycle < 10e-3 * 575e6:
        run.run_window()
        if run.seq.windows % 50 == 0:
            worst.append(run.worst(channels=(0,)))
    worst.append(run.worst(channels=(0,)))
    assert max(worst) <= TRACK_TARGET, worst
    assert (run.busy - start_busy) / (run.cycle - start_cycle) <= 1 / 16
    assert run.seq.sets[1].trim == frozen_trims
    assert run.seq.status()["set_running"] == 1


def test_dropped_set_keeps_partner_updating():
    seq = cm.CalSequencer(cm.CalConfig(), LANES)
    seq.enable()
    seq.step([passing_qual(), passing_qual()])
    high = 256 * cm.taper_sum(10) >> 16
    squares = stats_of(cm.SQUARES, total=[0, 0, high, 0], product=[1 << 40] * LANES)
    result = seq.step([squares, None], dropped=(1,))
    assert result.updated == [True, False] and seq.sets[1].verdict is None
    assert seq.windows == 2 and seq.next_kind() == cm.ADJACENT

    # Every taking set dropped: the window is discarded and the kind stays
    seq.drop(0)
    seq.drop(1)
    assert seq.windows == 2 and seq.next_kind() == cm.ADJACENT and seq.sets[0].verdict is None


def test_late_set_releases_its_partner():
    """A set that never settles is late after 512 windows and no longer holds the back-to-back rate."""
    seq = cm.CalSequencer(cm.CalConfig(gain_en=False, skew_en=False, rev_shift=1, rev_converge=1), LANES)
    seq.enable()
    band = cm.taper_sum(10) >> 15
    rates = []
    for n in range(700):
        kind = seq.next_kind()
        if kind == cm.QUAL:
            seq.step([passing_qual(), passing_qual()])
        else:
            # Set 0 sits inside its deadband, set 1 reads high on sub-ADC 0 every time
            stuck = [3 * 40 * band, -40 * band, -40 * band, -40 * band]
            seq.step([stats_of(kind, product=[1 << 40] * LANES), stats_of(kind, total=stuck, product=[1 << 40] * LANES)])
        rates.append(seq.tracking_rate())
    assert seq.sets[0].tracking and not seq.sets[1].tracking
    assert seq.sets[1].late and seq.status()["set_late"] == 2
    assert not any(rates[: cm.LATE_WINDOWS - 1]) and all(rates[cm.LATE_WINDOWS :])


# Gear-3 dither and trims at their limits

@pytest.mark.parametrize("tone", [0.02, 0.48])
def test_gear_3_dither_over_consecutive_windows(tone):
    """Worst spur over 16 consecutive windows with 1 LSB rms noise, in ACQUIRE and in TRACK."""
    for seed in (1, 2, 3, 4):
        # Windows 129 to 144 are held to the ACQUIRE target even when a set has converged by then
        run = cs.acquire(cs.Scenario(frequency=tone * FS, seed=seed, noise=1.0))
        worst, _ = cs.steady(run)
        assert worst <= SPUR_TARGET, (seed, worst)
        while run.seq.state != cm.TRACK and run.seq.windows < 600:
            run.run_window()
        assert run.seq.state == cm.TRACK
        worst, states = cs.steady(run)
        assert set(states) == {cm.TRACK}
        assert worst <= TRACK_TARGET, (seed, worst)


def test_gear_3_dither_in_acquire_over_seeds():
    """ACQUIRE part of the case above at 0.48 fs over twelve seeds."""
    worst = {}
    for seed in range(1, 13):
        run = cs.acquire(cs.Scenario(frequency=0.48 * FS, seed=seed, noise=1.0))
        worst[seed] = cs.steady(run)[0]
    assert max(worst.values()) <= SPUR_TARGET, worst


def relative_spread(run):
    """Largest difference in codes between the residual instants of the sub-ADCs of a set."""
    spread = []
    for adc, ref in zip(run.adcs, run.seq.sets):
        residual = adc.skews / analog.TRIM_STEP + np.array(ref.trim)
        spread.append(residual.max() - residual.min())
    return max(spread)


PS = 1e-12


@pytest.mark.parametrize("pair", [False, True])
@pytest.mark.parametrize("mirror", [1, -1])
def test_trim_spread_near_the_range(pair, mirror):
    """Large build, one sub-ADC 4 ps away from the rest: the others move, the limit is not held."""
    first = [mirror * 2 * PS] + [-mirror * 2 * PS] * (cs.LARGE_LANES - 1)
    if pair:
        other = [-mirror * 2 * PS] * cs.LARGE_LANES
        skews = ([v for both in zip(first, other) for v in both],)
    else:
        skews = (first, [0.0] * cs.LARGE_LANES)
    scenario = cs.Scenario(frequency=0.48 * cs.LARGE_RATE, lanes=cs.LARGE_LANES, rate=cs.LARGE_RATE, pair=pair, skews=skews)
    run = cs.LoopRun(scenario)
    for _ in range(1000):
        run.run_window()
    clamps = 0
    for _ in range(200):
        clamps += cm.IRQ_TRIM_RANGE in run.run_window().events
    assert clamps == 0
    # Within one code of the ideal relative positions
    assert relative_spread(run) <= 2.0, relative_spread(run)


@pytest.mark.parametrize("pair", [False, True])
def test_random_skews_on_the_large_build(pair):
    for seed in (1, 2):
        scenario = cs.Scenario(frequency=0.2087 * cs.LARGE_RATE, seed=seed, lanes=cs.LARGE_LANES, rate=cs.LARGE_RATE, pair=pair)
        run = cs.LoopRun(scenario)
        clamps = 0
        for window in range(600):
            clamps += cm.IRQ_TRIM_RANGE in run.run_window().events
        assert clamps == 0
        # Within one code of the ideal positions, plus one code for rounding the trims
        assert relative_spread(run) <= 3.0, (seed, relative_spread(run))


def test_drift_at_a_low_tone_then_a_step_up():
    """Skew drift of +-11 codes over 240 windows in TRACK at 0.02 fs, then the tone moves to 0.48 fs."""
    for seed in (1, 2):
        run = cs.acquire(cs.Scenario(frequency=0.02 * FS, seed=seed))
        while run.seq.state != cm.TRACK and run.seq.windows < 700:
            run.run_window()
        assert run.seq.state == cm.TRACK
        base = [skews.copy() for skews in run.base_skews]
        for window in range(240):
            drift = np.zeros(LANES)
            drift[1] = 11 * analog.TRIM_STEP * (window + 1) / 240
            drift[3] = -drift[1]
            run.base_skews = [skews + drift for skews in base]
            run.run_window()
        run.scenario.frequency = 0.48 * FS
        for adc in run.adcs:
            adc.tones[0].frequency = run.scenario.frequency
        assert run.worst() <= TRACK_TARGET, (seed, run.worst())


@pytest.mark.parametrize("pair", [False, True])
@pytest.mark.parametrize("tone", [0.46, 0.47, 0.48])
def test_large_build_spurs_over_seeds(tone, pair):
    """Spur target on the large build near the top of the band, alone and in pair mode, over twelve seeds."""
    rate = cs.LARGE_RATE * (2 if pair else 1)
    worst = {}
    for seed in range(1, 13):
        scenario = cs.Scenario(frequency=tone * rate, seed=seed, lanes=cs.LARGE_LANES, rate=cs.LARGE_RATE, pair=pair)
        worst[seed] = round(cs.acquire(scenario).worst(), 1)
    assert max(worst.values()) <= SPUR_TARGET, worst


# Drift test near even multiples

BUILD_SHAPES = {"small": (cs.SMALL_LANES, cs.SMALL_RATE), "large": (cs.LARGE_LANES, cs.LARGE_RATE)}


def even_window(build, tones, noise=0.5, seed=3, log2n=10, offsets=32.0):
    lanes, rate = BUILD_SHAPES[build]
    adc = analog.TiAdc(lanes, rate, [analog.Tone(a, f, p) for a, f, p in tones],
                       offsets=np.random.default_rng(seed).uniform(-offsets, offsets, lanes), noise=noise, seed=seed)
    codes, over = adc.words((1 << log2n) + 1)
    return cm.window_stats(unity(codes.reshape(-1)), over.reshape(-1), 0, log2n, lanes, cm.SQUARES)


def even_tone(build, below, multiple, bins, phase, log2n=10):
    lanes, rate = BUILD_SHAPES[build]
    base = rate / lanes if multiple == "sub" else rate / 2
    return (cs.TONE_AMPLITUDE * 10 ** (-below / 20), base + bins * rate / lanes / (1 << log2n), phase)


def test_drift_moment_against_loops():
    window = even_window("small", ((cs.TONE_AMPLITUDE, 0.2 * FS, 0.7), even_tone("small", 30, "sub", 1, 0.4)))
    adc = analog.TiAdc(LANES, FS, [analog.Tone(cs.TONE_AMPLITUDE, 0.2 * FS, 0.7), analog.Tone(*even_tone("small", 30, "sub", 1, 0.4))],
                       offsets=np.random.default_rng(3).uniform(-32, 32, LANES), noise=0.5, seed=3)
    codes, _ = adc.words((1 << 10) + 1)
    y = unity(codes.reshape(-1))
    weights = cm.taper_weights(10)
    for k in range(LANES):
        u = [(int(a) * int(v) + 32768) >> 16 for a, v in zip(weights, y[k : (1 << 10) * LANES : LANES])]
        running, ramp, moment = 0, 0, 0
        for n, value in enumerate(u):
            running += value
            ramp += running
            moment += (2 * n - (1 << 10) + 1) * value
        assert window.ramp[k] == ramp
        assert (window.total[k] << 10) + window.total[k] - 2 * window.ramp[k] == moment


def test_curvature_against_loops():
    tones = ((cs.TONE_AMPLITUDE, 0.2 * FS, 0.7), even_tone("small", 30, "half", 1, 0.4))
    for log2n in (10, 11, 12):
        window = even_window("small", tones, log2n=log2n)
        adc = analog.TiAdc(LANES, FS, [analog.Tone(*tone) for tone in tones],
                           offsets=np.random.default_rng(3).uniform(-32, 32, LANES), noise=0.5, seed=3)
        codes, _ = adc.words((1 << log2n) + 1)
        y = unity(codes.reshape(-1))
        weights = cm.taper_weights(log2n)
        hold = 1 << (log2n - 10)
        bend = cm.curvature(window)
        for k in range(LANES):
            u = [(int(a) * int(v) + 32768) >> 16 for a, v in zip(weights, y[k : (1 << log2n) * LANES : LANES])]
            running, ramp, curve, direct = 0, 0, 0, 0
            for n, value in enumerate(u):
                running += value
                if n % hold == hold - 1:
                    ramp += running
                    curve += ramp
                x = 2 * (n // hold) - 1023
                direct += (32 * x * x - cm.CURVE_SHARE) * value
            assert window.curve[k] == curve, (log2n, k)
            assert bend[k] == direct, (log2n, k)


def test_drift_moment_is_zero_for_offsets(curvature=False):
    # Offsets and gains alone, no signal and no noise
    window = even_window("small", (), noise=0.0, offsets=120.0)
    assert all((t << 10) + t - 2 * r == 0 for t, r in zip(window.total, window.ramp))
    assert not cm.drift_content(window, LANES, curvature)


@pytest.mark.parametrize("build", ["small", "large"])
def test_drift_test_finds_turning_even_tones(build, curvature=False):
    lanes = BUILD_SHAPES[build][0]
    loud = (cs.TONE_AMPLITUDE, 0.2 * BUILD_SHAPES[build][1], 0.7)
    for below in (30, 50):
        for bins in (0.5, 1, 2):
            # Near fs/M every phase is seen, near fs/2 a phase a quarter turn from the blind spot
            for phase in (0.0, 0.8, 1.6, 2.4):
                assert cm.drift_content(even_window(build, (loud, even_tone(build, below, "sub", bins, phase))), lanes, curvature)
            phase = 1.57 if bins == 0.5 else 0.0
            assert cm.drift_content(even_window(build, (loud, even_tone(build, below, "half", bins, phase))), lanes, curvature)
        # Exactly on the multiple the tone is an offset pattern
        for multiple in ("sub", "half"):
            assert not cm.drift_content(even_window(build, (loud, even_tone(build, below, multiple, 0, 0.4))), lanes, curvature)


@pytest.mark.parametrize("build", ["small", "large"])
def test_drift_test_passes_lone_and_far_tones(build, curvature=False):
    lanes, rate = BUILD_SHAPES[build]
    for frequency in (0.003, 0.02, 0.2087, 0.3131, 0.4413, 0.48, 1 / lanes + 0.0026, 0.5 - 0.0026):
        assert not cm.drift_content(even_window(build, ((cs.TONE_AMPLITUDE, frequency * rate, 0.7),)), lanes, curvature), frequency
    # A second tone five window bins or more off the multiple does not turn within the window
    loud = (cs.TONE_AMPLITUDE, 0.2 * rate, 0.7)
    for bins in (5, 8, -6):
        assert not cm.drift_content(even_window(build, (loud, even_tone(build, 30, "sub", bins, 0.3))), lanes, curvature)
    multi = ((600.0, 0.07 * rate, 0.1), (500.0, 0.2 * rate, 0.9), (400.0, 0.31 * rate, 2.0), (300.0, 0.44 * rate, 3.0))
    assert not cm.drift_content(even_window(build, multi), lanes, curvature)
    # Longer windows, where a ramp that rose inside each taper step leaked these tones
    cases = {"small": ((12, (0.0625, 0.1875, 0.3125, 0.4375)), (16, (0.246094,)), (18, (0.251953,))),
             "large": ((13, (0.109375,)),)}[build]
    for log2n, tones in cases:
        for frequency in tones:
            for seed, phase in enumerate((0.1, 1.7)):
                window = even_window(build, ((cs.TONE_AMPLITUDE, frequency * rate, phase),), seed=seed, log2n=log2n)
                assert not cm.drift_content(window, lanes, curvature), (log2n, frequency, phase)


@pytest.mark.parametrize("log2n", [12, 16])
def test_drift_test_at_longer_windows(log2n, curvature=False):
    loud = (cs.TONE_AMPLITUDE, 0.2 * FS, 0.7)
    for below in (30, 50):
        for phase in (0.1, 1.7):
            window = even_window("small", (loud, even_tone("small", below, "sub", 1, phase, log2n=log2n)), log2n=log2n)
            assert cm.drift_content(window, LANES, curvature), (below, phase)


def test_drift_edge_near_the_multiple(curvature=False):
    # The response falls with the distance from the multiple, as the specification gives it
    loud = (cs.TONE_AMPLITUDE, 0.2 * FS, 0.7)
    for below, bins, caught in ((30, 0.02, True), (50, 0.2, True), (50, 0.05, False)):
        for seed, phase in enumerate((0.3, 2.0, 4.1)):
            window = even_window("small", (loud, even_tone("small", below, "sub", bins, phase)), seed=seed)
            assert cm.drift_content(window, LANES, curvature) == caught, (below, bins, phase)


def test_drift_test_level_and_white_input(curvature=False):
    # A lone tone down to -25 dBFS passes at w = 10, and below the floor (about -29 dBFS) the
    # test is not judged. A white input of full power fails it, a quiet one is below the floor.
    for level in (-1, -10, -20, -25, -31, -35, -45):
        amplitude = 2048 * 10 ** (level / 20)
        for seed in range(6):
            assert not cm.drift_content(even_window("small", ((amplitude, 0.2087 * FS, 0.3 + seed),), seed=seed), LANES, curvature), level
    assert cm.drift_content(even_window("small", (), noise=300.0), LANES, curvature)
    assert not cm.drift_content(even_window("small", (), noise=30.0), LANES, curvature)

    # The threshold rises with w, so a full-power white input passes at w = 20
    assert all(cm.drift_content(even_window("small", (), noise=300.0, seed=seed, log2n=16), LANES, curvature) for seed in range(3))
    assert not any(cm.drift_content(even_window("small", (), noise=300.0, seed=seed, log2n=20), LANES, curvature) for seed in range(3))


@pytest.mark.parametrize("below, limit", [(30, 0.02), (50, 0.15)])
def test_drift_blind_spot_near_half_rate(below, limit):
    # Share of tone phases that one window misses near fs/2, as the specification gives it
    loud = (cs.TONE_AMPLITUDE, 0.2 * FS, 0.7)
    phases = np.linspace(0, np.pi, 90, endpoint=False)
    for bins in (0.5, 1, 2):
        missed = sum(not cm.drift_content(even_window("small", (loud, even_tone("small", below, "half", bins, p)), seed=int(p * 100)), LANES) for p in phases)
        assert 0 < missed / len(phases) <= limit, (bins, missed)


@pytest.mark.parametrize("build", ["small", "large"])
def test_curvature_closes_the_blind_spot(build):
    # Every tone phase near fs/2 is caught from 0.5 to 2 bins off, 30 and 50 dB down
    lanes, rate = BUILD_SHAPES[build]
    loud = (cs.TONE_AMPLITUDE, 0.2 * rate, 0.7)
    phases = np.linspace(0, np.pi, 90, endpoint=False)
    for below in (30, 50):
        for bins in (0.5, 1, 2):
            missed = [round(p, 2) for p in phases
                      if not cm.drift_content(even_window(build, (loud, even_tone(build, below, "half", bins, p)), seed=int(p * 100)), lanes, True)]
            assert not missed, (below, bins, missed)

    # Closer in the curvature falls with the square of the distance, and at 0.3 bin 50 dB down it
    # catches no phase that the ramp misses
    windows = [even_window(build, (loud, even_tone(build, 50, "half", 0.3, p)), seed=int(p * 100)) for p in phases]
    ramp = [cm.drift_content(window, lanes) for window in windows]
    assert not all(ramp) and ramp == [cm.drift_content(window, lanes, True) for window in windows]


@pytest.mark.parametrize("build", ["small", "large"])
def test_curvature_passes_a_lone_tone_across_the_band(build):
    # A -1 dBFS tone from 0.02 to 0.48 fs in steps of half a window bin, outside the tone test's bands
    lanes, rate = BUILD_SHAPES[build]
    step = 1 / (lanes << 11)
    flagged = []
    for index, frequency in enumerate(np.arange(0.02, 0.48 + step / 2, step)):
        multiple = round(frequency * 2 * lanes)
        if abs(frequency - multiple / (2 * lanes)) <= 0.01 / (2 * lanes):
            continue
        window = even_window(build, ((cs.TONE_AMPLITUDE, frequency * rate, 0.7 + 1.6 * (index % 2)),), seed=index % 5)
        if cm.drift_content(window, lanes, True):
            flagged.append(round(frequency, 6))
    assert not flagged, flagged


def test_curvature_reaches_four_bins_out():
    # The curvature's main lobe is wider than the ramp's, so a strong second tone four bins off a
    # multiple fails it, where the ramp alone passes every phase
    loud = (cs.TONE_AMPLITUDE, 0.2 * FS, 0.7)
    phases = np.linspace(0, 2 * np.pi, 12, endpoint=False)
    flagged = {}
    for below in (20, 30):
        windows = [even_window("small", (loud, even_tone("small", below, multiple, bins, p)), seed=int(p * 10))
                   for multiple in ("sub", "half") for bins in (4, -4) for p in phases]
        assert not any(cm.drift_content(window, LANES) for window in windows)
        flagged[below] = sum(cm.drift_content(window, LANES, True) for window in windows)
    assert flagged[20] >= 40 and flagged[30] == 0, flagged


def images_without(run, extra):
    # Worst interleave spur of every channel with the second tone taken out of the input
    for adc in run.adcs:
        adc.tones[1].amplitude = 0.0
    worst = [max(level.values()) for level in run.measure()]
    for adc in run.adcs:
        adc.tones[1].amplitude = extra
    return worst


def images_beside(run, frequency):
    # Worst interleave spur of every channel, leaving out the bins of the second tone
    return [max(v for f, v in level.items() if abs(f - frequency) > 16 * run.rate / 65536) for level in run.measure()]


def even_run(build, below, multiple, bins, frame, mode, curvature=False, main=0.2, phase=0.1):
    lanes, rate = BUILD_SHAPES[build]
    amplitude, frequency, phase = even_tone(build, below, multiple, bins, phase)
    scenario = cs.Scenario(frequency=main * rate, frame=frame, windows=0, lanes=lanes, rate=rate,
                           extra_tones=((amplitude if mode == "acquire" else 0.0, frequency, phase),),
                           config=cm.CalConfig(drift_curvature=curvature))
    run = cs.LoopRun(scenario)
    if mode == "track":
        for _ in range(240):
            run.run_window()
        assert run.seq.state == cm.TRACK
        for adc in run.adcs:
            adc.tones[1].amplitude = amplitude
    return run, amplitude, frequency


def even_tone_off_the_multiple(build, below, multiple, curvature):
    misses = []
    for bins in (0.5, 1, 2):
        for frame in (1024, 8192):
            for mode in ("acquire", "track"):
                run, amplitude, _ = even_run(build, below, multiple, bins, frame, mode, curvature)
                results = [run.run_window() for _ in range(128 if mode == "acquire" else 60)]
                squares = [r for r in results if r.kind == cm.SQUARES]
                frozen = [all(r.reasons[c] & cm.FREEZE_TONE for r in squares) for c in range(2)]
                images = images_without(run, amplitude)
                for channel in range(2):
                    # With the curvature term every case must freeze, not only end below the target
                    if not frozen[channel] and (curvature or images[channel] > SPUR_TARGET):
                        misses.append(f"{bins} bins F {frame} {mode} channel {channel}: {images[channel]:.1f} dBc")
                for adc in run.adcs:
                    adc.tones[1].amplitude = 0.0
                after = [run.run_window() for _ in range(6)]
                released = [any(r.updated[c] for r in after if r.kind == cm.SQUARES) for c in range(2)]
                assert all(released), f"{bins} bins F {frame} {mode}: no update after the tone went"
    assert not misses, "; ".join(misses)


@pytest.mark.parametrize("build", ["small", "large"])
@pytest.mark.parametrize("below", [30, 50])
@pytest.mark.parametrize("multiple", ["sub", "half"])
def test_even_tone_off_the_multiple(build, below, multiple):
    """0.5, 1 and 2 bins off fs/M or fs/2, F = 1024 and 8192, in ACQUIRE and TRACK: every channel is
    frozen in every squares window with the tone or ends at -75 dBc, and the updates resume when the
    tone goes."""
    even_tone_off_the_multiple(build, below, multiple, curvature=False)


@pytest.mark.parametrize("build", ["small", "large"])
@pytest.mark.parametrize("below", [30, 50])
@pytest.mark.parametrize("multiple", ["sub", "half"])
def test_even_tone_off_the_multiple_with_curvature(build, below, multiple):
    """The same cases with the planned curvature term in the drift test, where every channel must be
    frozen in every squares window with the tone."""
    even_tone_off_the_multiple(build, below, multiple, curvature=True)


@pytest.mark.parametrize("build", ["small", "large"])
@pytest.mark.parametrize("below", [30, 50])
def test_even_tone_on_the_multiple(build, below, curvature=False):
    """Exactly on fs/M or fs/2 the tone is never frozen. In ACQUIRE the offsets take it with the
    rest, in TRACK they absorb it within 400 windows and let it go within 400 windows."""
    for multiple in ("sub", "half"):
        for frame in (1024, 8192):
            for mode in ("acquire", "track"):
                run, amplitude, frequency = even_run(build, below, multiple, 0, frame, mode, curvature)
                results = [run.run_window() for _ in range(128 if mode == "acquire" else 40)]
                assert not any(any(v & cm.FREEZE_TONE for v in r.reasons) for r in results)
                if mode == "track":
                    for _ in range(36):
                        if max(images_beside(run, frequency)) <= SPUR_TARGET:
                            break
                        results += [run.run_window() for _ in range(10)]
                    assert not any(any(v & cm.FREEZE_TONE for v in r.reasons) for r in results)
                worst = max(images_beside(run, frequency))
                assert worst <= SPUR_TARGET, f"{multiple} F {frame} {mode}: {worst:.1f} dBc with the tone"
                if mode == "track":
                    for adc in run.adcs:
                        adc.tones[1].amplitude = 0.0
                    for _ in range(40):
                        if run.worst() <= SPUR_TARGET:
                            break
                        for _ in range(10):
                            run.run_window()
                    assert run.worst() <= SPUR_TARGET, f"{multiple} F {frame}: {run.worst():.1f} dBc after the tone went"


# Drift and band tests with the planned curvature term

CURVATURE_CHECKS = (
    (test_drift_moment_is_zero_for_offsets, {}),
    (test_drift_test_finds_turning_even_tones, {"build": "small"}),
    (test_drift_test_finds_turning_even_tones, {"build": "large"}),
    (test_drift_test_passes_lone_and_far_tones, {"build": "small"}),
    (test_drift_test_passes_lone_and_far_tones, {"build": "large"}),
    (test_drift_test_at_longer_windows, {"log2n": 12}),
    (test_drift_test_at_longer_windows, {"log2n": 16}),
    (test_drift_edge_near_the_multiple, {}),
    (test_drift_test_level_and_white_input, {}),
    (test_band_freeze_holds_until_a_clean_squares_window, {}),
    (test_weak_odd_tone_in_acquire, {"k": 1}),
    (test_weak_odd_tone_in_acquire, {"k": 3}),
    (test_weak_odd_tone_in_track, {}),
    (test_even_tone_on_the_multiple, {"build": "small", "below": 30}),
    (test_even_tone_on_the_multiple, {"build": "small", "below": 50}),
    (test_even_tone_on_the_multiple, {"build": "large", "below": 30}),
    (test_even_tone_on_the_multiple, {"build": "large", "below": 50}),
)


@pytest.mark.parametrize("check, args", [
    pytest.param(check, args, id="-".join([check.__name__[5:]] + [str(v) for v in args.values()])) for check, args in CURVATURE_CHECKS
])
def test_with_curvature(check, args):
    check(curvature=True, **args)


# The runs of test_cal_even, with its main tones and second-tone phase, as (arrival, F, multiple,
# bins off, dB below)
EVEN_BENCH_MAIN = {"small": 0.3131, "large": 5 / 24}
EVEN_BENCH_PHASE = 1.3
EVEN_BENCH_RUNS = {
    "small": (("acquire", 8192, "sub", 1, 30), ("acquire", 8192, "half", 1, 30), ("acquire", 8192, "half", 2, 50),
              ("track", 1024, "sub", 0.5, 30), ("acquire", 1024, "sub", 0, 30)),
    "large": (("acquire", 8192, "sub", 1, 30), ("acquire", 8192, "half", 1, 30), ("acquire", 8192, "half", 2, 50),
              ("acquire", 8192, "sub", 0.5, 50), ("track", 1024, "sub", 2, 30), ("track", 1024, "half", 0, 30)),
}


@pytest.mark.parametrize("build", ["small", "large"])
def test_even_bench_runs_with_curvature(build):
    """Off the multiple every squares window with the tone is frozen and the updates resume once it
    goes. On the multiple no window is frozen."""
    for mode, frame, multiple, bins, below in EVEN_BENCH_RUNS[build]:
        label = f"{mode} F {frame} {bins} bins off {multiple}, {below} dB"
        run, _, _ = even_run(build, below, multiple, bins, frame, mode, True, EVEN_BENCH_MAIN[build], EVEN_BENCH_PHASE)
        results = [run.run_window() for _ in range(128 if mode == "acquire" else 8)]
        if bins == 0:
            assert not any(any(v & cm.FREEZE_TONE for v in r.reasons) for r in results), label
            continue
        squares = [r for r in results if r.kind == cm.SQUARES]
        assert squares and all(all(v & cm.FREEZE_TONE for v in r.reasons) for r in squares), label
        for adc in run.adcs:
            adc.tones[1].amplitude = 0.0
        after = [run.run_window() for _ in range(6)]
        assert all(any(r.updated[c] for r in after if r.kind == cm.SQUARES) for c in range(2)), label
