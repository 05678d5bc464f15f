"""Bandwidth mismatch in the reference model: front end, tap arithmetic, ideal reach and statistics."""

import os

import numpy as np
import pytest

from model import analog
from model import bandwidth as bw
from model import bandwidth_estimate as be
from model import bandwidth_plan as bp
from model import bandwidth_rules as br
from model import bandwidth_study as bs
from model import cal_model as cm
from model import cal_study as cs

BUILDS = ("small",)

# RSL_LONG=1 adds a random-pattern seed, runs of 512 windows over the random sets and the large
# build's random sets to the model rule, and longer runs of its hardware plan
LONG = os.environ.get("RSL_LONG") == "1"

FS = 2.3e9
LANES = 4
SPUR_TARGET = -75.0
SPREAD_THRESHOLD = 1 / 16


def coherent(fraction, count):
    return round(fraction * count) / count


# Front end

def test_no_bandwidth_leaves_the_codes_alone():
    rng = np.random.default_rng(4)
    tones = [analog.Tone(700.0, 0.2087 * FS, 0.3), analog.Tone(900.0, 0.47 * FS, 1.1)]
    offsets, gains, skews = rng.uniform(-32, 32, LANES), 1 + rng.uniform(-0.02, 0.02, LANES), rng.uniform(-2e-12, 2e-12, LANES)
    adc = analog.TiAdc(LANES, FS, tones, offsets=offsets, gains=gains, skews=skews, first_sample=3)
    codes, _ = adc.words(500)

    # Plain sum of sines at the skewed instants, rounded
    sample = np.arange(500)[:, None] * LANES + np.arange(LANES) + 3
    time = sample / FS + skews
    value = sum(t.amplitude * np.sin(2 * np.pi * t.frequency * time + t.phase) for t in tones) * gains + offsets
    assert np.array_equal(codes, np.clip(np.floor(value + 0.5), -2048, 2047).astype(np.int64))

    # Equal front ends only filter the input, so no image appears
    count = 1 << 14
    frequency = coherent(0.3131, count) * FS
    same = analog.TiAdc(LANES, FS, [analog.Tone(1800.0, frequency)], bandwidths=np.full(LANES, 2 * FS))
    levels = analog.spur_levels(same.values(count // LANES), LANES, round(0.3131 * count))
    assert max(levels.values()) < -200


@pytest.mark.parametrize("fraction", [0.0913, 0.3131, 0.4787])
def test_front_end_images_match_the_response(fraction):
    count = 1 << 14
    frequency_bin = round(fraction * count)
    frequency = frequency_bin / count * FS
    bandwidths = bw.bandwidth_pattern("random", LANES, FS, seed=3)
    adc = analog.TiAdc(LANES, FS, [analog.Tone(1800.0, frequency, 0.4)], bandwidths=bandwidths)
    measured = max(analog.spur_levels(adc.values(count // LANES), LANES, frequency_bin).values())
    channel = bw.Channel(LANES, FS, np.zeros(LANES), np.ones(LANES), np.zeros(LANES), bandwidths, np.zeros(LANES))
    expected = bw.tone_images(channel, [(1800.0, frequency / FS)])[0]
    assert abs(measured - expected) < 0.1, (measured, expected)


# Tap arithmetic

def test_tap_at_zero_is_the_present_correction():
    rng = np.random.default_rng(8)
    codes = rng.integers(-2048, 2048, 4000)
    offsets = rng.integers(cm.OFFSET_MIN, cm.OFFSET_MAX + 1, 4000)
    gains = rng.integers(0, cm.GAIN_MAX + 1, 4000)
    links = rng.random(4000) > 0.01
    assert np.array_equal(bw.correct_tap(codes, offsets, gains, 0, links), cm.correct(codes, offsets, gains))
    assert np.array_equal(bw.correct_tap(codes, offsets, cm.GAIN_UNITY, 0), cm.correct(codes, offsets, cm.GAIN_UNITY))


def test_tap_against_plain_integers():
    rng = np.random.default_rng(9)
    count = 3000
    codes = rng.integers(-2048, 2048, count)
    offsets = rng.integers(cm.OFFSET_MIN, cm.OFFSET_MAX + 1, count)
    gains = rng.integers(0, cm.GAIN_MAX + 1, count)
    taps = rng.integers(bw.TAP_MIN, bw.TAP_MAX + 1, count)
    links = rng.random(count) > 0.05
    got = bw.correct_tap(codes, offsets, gains, taps, links)

    for n in range(count):
        x, o, g, s = (int(v[n]) for v in (codes, offsets, gains, taps))
        whole = 0 < n < count - 1 and links[n - 1] and links[n]
        d = int(codes[n - 1]) - 2 * x + int(codes[n + 1]) if whole else 0
        h = (g * s + 8192) >> 14
        z = ((((4 * x - o) * g) << 2) + h * d + 8192) >> 14
        assert got[n] == min(max(z, -32768), 32767), n


def test_unity_tap_scale():
    # With unity gain and s = 2^-8 the output is 16 x[n] + round(d[n] / 16)
    codes = np.array([0, 100, -60, 8, 0, 2047, -2048, 2047])
    got = bw.correct_tap(codes, 0, cm.GAIN_UNITY, 1024)
    difference = codes[:-2] - 2 * codes[1:-1] + codes[2:]
    assert list(got[1:-1]) == list(16 * codes[1:-1] + np.floor(difference / 16 + 0.5).astype(int))
    assert bw.correct_tap(np.array([100, 0, 60]), 0, cm.GAIN_UNITY, 1024)[1] == 10


def test_sample_without_a_neighbour_takes_no_tap_term():
    lanes = 4
    flags = [True, True, False, True]
    links = bw.beat_links(flags, lanes)
    assert list(np.flatnonzero(~links)) == [7, 15]
    codes = np.array([5, -300, 77, 1200, -900, 14, 650, -2048, 2047, -5, 300, -77, 900, -1200, 0, 333])
    got = bw.correct_tap(codes, 5, 17000, 900, links)
    plain = cm.correct(codes, 5, 17000)
    assert np.array_equal(np.flatnonzero(got == plain), [0, 7, 8, 15])


def test_lag2_window_against_loops():
    rng = np.random.default_rng(12)
    log2n, start = 10, 4 * 21 + 1
    y = rng.integers(-32768, 32768, start + LANES * 1024 + LANES)
    ovr = rng.random(len(y)) < 0.01
    got = bw.lag2_stats(y, ovr, start, log2n, LANES)
    weight = cm.taper_weights(log2n)
    for k in range(LANES):
        total = square = product = flags = 0
        for t in range(start, start + LANES * 1024):
            if t % LANES != k:
                continue
            u = (int(weight[(t - start) // LANES]) * int(y[t]) + 32768) >> 16
            total += u
            square += u * int(y[t])
            product += u * int(y[t + 2])
            flags += int(ovr[t])
        assert (got.total[k], got.square[k], got.product[k], got.ovr[k]) == (total, square, product, flags)


# Ideal reach

def test_ideal_reach_at_the_corner():
    bandwidths = bw.bandwidth_pattern("alternating", LANES, FS, bw.TARGET_CORNER)
    with_tap = bw.ideal_fit(FS, bandwidths, True, quantize=True)
    without = bw.ideal_fit(FS, bandwidths, False)
    assert with_tap.worst <= SPUR_TARGET
    assert without.worst > SPUR_TARGET
    assert abs(with_tap.worst + 78.1) < 0.3 and abs(without.worst + 69.0) < 0.3

    # The wide sub-ADCs take a positive tap, about 31 codes either way
    assert list(np.sign(with_tap.taps)) == [-1, 1, -1, 1]
    assert np.allclose(np.abs(with_tap.taps) * (1 << bw.TAP_FRAC), 31)

    random = [bw.ideal_fit(FS, bw.bandwidth_pattern("random", LANES, FS, bw.TARGET_CORNER, seed), True, quantize=True).worst for seed in range(3)]
    assert max(random) <= SPUR_TARGET


# Worst image with the tap, then with gain and delay alone, over eight seeds for the random pattern
REACH = {
    ("small", bw.TARGET_CORNER, "alternating"): (-78.1, -69.0),
    ("small", bw.TARGET_CORNER, "random"): (-81.4, -72.6),
    ("large", bw.TARGET_CORNER, "alternating"): (-78.1, -69.0),
    ("large", bw.TARGET_CORNER, "random"): (-83.2, -74.3),
    ("small", bw.RECORD_CORNER, "alternating"): (-67.1, -58.4),
    ("small", bw.RECORD_CORNER, "random"): (-70.7, -62.0),
    ("large", bw.RECORD_CORNER, "alternating"): (-67.1, -58.4),
    ("large", bw.RECORD_CORNER, "random"): (-72.3, -63.7),
}


@pytest.mark.parametrize("build, corner, kind", list(REACH))
def test_ideal_reach_table(build, corner, kind):
    lanes = LANES if build == "small" else 8
    rate = 575e6 * lanes
    seeds = [0] if kind == "alternating" else range(8)
    with_tap, without = [], []
    for seed in seeds:
        bandwidths = bw.bandwidth_pattern(kind, lanes, rate, corner, seed)
        with_tap.append(bw.ideal_fit(rate, bandwidths, True, quantize=True).worst)
        without.append(bw.ideal_fit(rate, bandwidths, False).worst)
    print(f"{build} {corner} {kind}: {max(with_tap):.1f} dBc with the tap, {max(without):.1f} dBc without")
    assert max(with_tap) < max(without) - 8
    assert abs(max(with_tap) - REACH[build, corner, kind][0]) < 0.3
    assert abs(max(without) - REACH[build, corner, kind][1]) < 0.3
    if corner == bw.TARGET_CORNER:
        assert max(with_tap) <= SPUR_TARGET


def test_fitted_tap_on_codes():
    # The bit-exact tap with the fitted codes leaves the image that the response predicts
    count = 1 << 14
    frequency_bin = round(0.4787 * count)
    frequency = frequency_bin / count * FS
    bandwidths = bw.bandwidth_pattern("alternating", LANES, FS, bw.TARGET_CORNER)
    fit = bw.ideal_fit(FS, bandwidths, True, quantize=True)
    trims = fit.delays / analog.TRIM_STEP
    adc = analog.TiAdc(LANES, FS, [analog.Tone(1800.0, frequency, 0.2)], bandwidths=bandwidths, trims=trims, noise=0.5, seed=5)
    codes, _ = adc.words(count // LANES + 2)
    gains = np.round(fit.gains * cm.GAIN_UNITY).astype(np.int64)
    taps = np.round(fit.taps * (1 << bw.TAP_FRAC)).astype(np.int64)
    z = bw.correct_tap(codes.reshape(-1), 0, np.tile(gains, count // LANES + 2), np.tile(taps, count // LANES + 2))
    measured = max(analog.spur_levels(z[4 : count + 4], LANES, frequency_bin).values())
    assert measured <= SPUR_TARGET
    plain = cm.correct(codes.reshape(-1), 0, cm.GAIN_UNITY)
    assert max(analog.spur_levels(plain[4 : count + 4], LANES, frequency_bin).values()) > measured + 5


# Sensitivity of the statistics

def test_tilt_cancels_gain_and_skew():
    table = bw.sensitivity(bw.Channel.nominal(LANES, FS), bw.multi_tone())
    tilt = table["TILT"]
    scale = np.abs(tilt["bandwidth"]).max()
    assert np.abs(tilt["gain"]).max() < 1e-6 * scale
    assert np.abs(tilt["skew"]).max() < 1e-6 * scale
    assert np.abs(tilt["offset"]).max() < 1e-6 * scale

    # The small build sees only the alternating part of the bandwidths
    assert np.allclose(tilt["bandwidth"], tilt["bandwidth"][0] * np.array([1, -1, 1, -1]))
    assert tilt["bandwidth"][0] > 0

    # The lag-2 product alone carries a first-order skew term
    assert abs(table["L2"]["skew"][0]) > 10 * scale


def test_tilt_keeps_skew_terms_on_the_large_build():
    table = bw.sensitivity(bw.Channel.nominal(8, 4.6e9), bw.multi_tone(), relative=range(8))
    skew = table["TILT"]["skew"]
    assert skew[2] > 0 and skew[6] < 0 and abs(skew[2] + skew[6]) < 1e-6 * abs(skew[2])


# Equal tones: TILT change per 16 tap codes (1e-4 of the power), tap of the wide sub-ADCs at
# balance, worst image at balance with the tap and without it
BALANCE = {
    "target": (bw.MULTI_TONES, 0.025, -182, -55.0, -68.9),
    "sign kept": ((0.1363, 0.1945, 0.23, 0.3223, 0.4546), -0.262, 46, -80.6, -70.5),
    "sign kept, far": ((0.0352, 0.1569, 0.2937, 0.3342, 0.3894, 0.4452, 0.4769), -0.057, 122, -61.1, -71.3),
    "sign reversed": ((0.0662, 0.1397, 0.2717, 0.2885, 0.3042, 0.3311), 0.311, 22, -93.6, -76.8),
}


def balanced(fractions):
    tones = bw.multi_tone(fractions)
    slope = bw.sensitivity(bw.Channel.nominal(LANES, FS), tones)["TILT"]["tap"][0] * 1e4
    channel = bw.Channel.nominal(LANES, FS)
    channel.bandwidths = bw.bandwidth_pattern("alternating", LANES, FS, bw.TARGET_CORNER)
    with_tap = bw.balance(channel, tones, True)
    without = bw.balance(channel, tones, False)
    return slope, with_tap.taps * (1 << bw.TAP_FRAC), bw.tone_images(with_tap, tones).max(), bw.tone_images(without, tones).max()


@pytest.mark.parametrize("name", list(BALANCE))
def test_balance_of_the_lag2_loop(name):
    fractions, slope, taps, images, plain = BALANCE[name]
    assert bw.alias_free(fractions, LANES)
    got = balanced(fractions)
    print(f"{name}: {got[0]:.3f}, tap {got[1][1]:.1f}, {got[2]:.1f} dBc, {got[3]:.1f} dBc")
    assert abs(got[0] - slope) < 0.001
    assert np.allclose(got[1], taps * np.array([-1, 1, -1, 1]), atol=1)
    assert abs(got[2] - images) < 0.3 and abs(got[3] - plain) < 0.3


def test_balance_over_random_spectra():
    results = [balanced(fractions) for fractions in bw.random_spectra(16)]
    kept = [r for r in results if r[0] < 0]
    reached = [r for r in kept if r[2] <= SPUR_TARGET]
    print(f"sign kept in {len(kept)} of 16, target reached in {len(reached)} of them")
    assert (len(kept), len(reached)) == (10, 7)


# Closed-loop prototype

def test_prototype_on_the_target_input():
    # The taps run to the clamp of 512 codes
    run = bs.BandwidthRun(bs.BandwidthScenario()).run()
    for taps in run.taps:
        assert list(np.sign(taps)) == [-1, 1, -1, 1] and np.abs(taps).min() >= 480
    worst = run.images().max()
    plain = bs.BandwidthRun(bs.BandwidthScenario(loop=bs.TapLoop(enabled=False))).run().images().max()
    print(f"target input: {worst:.1f} dBc with the loop, {plain:.1f} dBc without")
    assert worst > plain

    # The opposite sign is stable here but settles on taps of the wrong sign
    run = bs.BandwidthRun(bs.BandwidthScenario(loop=bs.TapLoop(direction=-1))).run()
    worst = run.images().max()
    print(f"opposite sign: taps {run.taps[0]} {run.taps[1]}, {worst:.1f} dBc")
    for taps in run.taps:
        assert list(np.sign(taps)) == [1, -1, 1, -1]
    assert worst > plain


def test_image_pair_misleads_the_loops():
    # A tone at 0.48 fs sits on the fs/2 image of one at 0.02 fs
    tones = (0.02, 0.48)
    assert not bw.alias_free(tones, LANES)
    amplitude = bw.PEAK / 2
    scenario = cs.Scenario(frequency=0.02 * FS, amplitude=amplitude, extra_tones=((amplitude, 0.48 * FS, 0.7),), seed=1, windows=200)
    trims = cs.acquire(scenario).seq.sets[0].trim
    assert min(trims) == 0 and max(trims) == 255


def test_prototype_where_the_sign_holds():
    run = bs.BandwidthRun(bs.BandwidthScenario(tones=BALANCE["sign kept"][0])).run()
    worst = run.images().max()
    print(f"taps {run.taps[0]} {run.taps[1]}, {worst:.1f} dBc")
    assert worst <= SPUR_TARGET


@pytest.mark.parametrize("fraction", [0.2475, 0.26])
def test_prototype_holds_the_taps_on_one_tone(fraction):
    run = bs.BandwidthRun(bs.BandwidthScenario(tones=(fraction,), windows=400)).run()
    assert [list(taps) for taps in run.taps] == [[0] * LANES] * 2
    assert run.images().max() < -89
    assert max(run.spreads) < SPREAD_THRESHOLD / 16
    loose = bs.BandwidthRun(bs.BandwidthScenario(tones=(fraction,), windows=400, loop=bs.TapLoop(spread_threshold=-1))).run()
    assert max(np.abs(loose.taps[0]).max(), np.abs(loose.taps[1]).max()) >= 20


# Spread gate

def window_spread(fractions, amplitude):
    count = 1 << 10
    adc = analog.TiAdc(LANES, FS, [analog.Tone(amplitude, f * FS, 0.3 + f) for f in fractions], noise=0.5, seed=2)
    codes, over = adc.words(count + 2)
    y = cm.correct(codes.reshape(-1), 0, cm.GAIN_UNITY)
    adjacent = cm.window_stats(y, over.reshape(-1), 0, 10, LANES, cm.ADJACENT)
    lag2 = bw.lag2_stats(y, over.reshape(-1), 0, 10, LANES)
    rho1 = sum(adjacent.product) / sum(adjacent.square)
    rho2 = sum(lag2.product) / sum(lag2.square)
    return rho2 - 2 * rho1**2 + 1


@pytest.mark.parametrize("fraction", [0.02, 5 / 24, 0.2475, 0.26, 0.48])
def test_spread_of_one_tone(fraction):
    assert bw.spread(bw.Channel.nominal(LANES, FS), [(bw.PEAK, fraction)]) == pytest.approx(0, abs=1e-12)
    assert abs(window_spread([fraction], bw.PEAK)) < SPREAD_THRESHOLD / 16


def test_spread_of_many_tones():
    assert bw.spread(bw.Channel.nominal(LANES, FS), bw.multi_tone()) > 8 * SPREAD_THRESHOLD
    assert window_spread(bw.MULTI_TONES, bw.PEAK / len(bw.MULTI_TONES)) > 8 * SPREAD_THRESHOLD


# Other tap statistics

KEPT = BALANCE["sign kept"][0]
LARGE_TONES = (0.0891, 0.1945, 0.2914, 0.2983, 0.3955, 0.4702)


def alternating_channel(lanes=LANES, rate=FS):
    channel = bw.Channel.nominal(lanes, rate)
    channel.bandwidths = bw.bandwidth_pattern("alternating", lanes, rate, bw.TARGET_CORNER)
    return channel


def test_tilt_tap_term_follows_the_input_correlations():
    # On the small build the tap term of TILT is -1.22 times rho1 rho2 - (rho1 + rho3) / 2
    nominal = bw.Channel.nominal(LANES, FS)
    ratios = []
    for fractions in [bw.MULTI_TONES] + bw.random_spectra(16):
        tones = bw.multi_tone(fractions)
        slope = bw.sensitivity(nominal, tones)["TILT"]["tap"][0] * 1e4
        ratios.append(slope / br.tilt_leverage(*br.set_correlations(nominal, tones)))
    assert np.ptp(ratios) < 0.01 and abs(np.mean(ratios) + 1.22) < 0.01


def test_lag_weightings_against_the_image_gradient():
    # Balance of the tap with the gain and skew loops settled, on the target input
    channel = alternating_channel()
    tones = bw.multi_tone()
    rows = {}
    for name, value in (("gradient", br.image_gradient_value(tones)), ("lag 2", br.lag_value(tones, 2)), ("lag 4", br.lag_value(tones, 4))):
        code = br.tap_balance(channel, tones, value)
        rows[name] = (code, br.images_with_tap(channel, tones, code))
        print(f"{name}: tap {code:.1f}, {rows[name][1]:.1f} dBc")
    assert abs(rows["gradient"][0] - 32.3) < 0.5 and abs(rows["gradient"][1] + 78.1) < 0.2
    assert abs(rows["lag 2"][0] + 181.8) < 0.5 and abs(rows["lag 2"][1] + 55.0) < 0.2
    assert abs(rows["lag 4"][0] - 78.9) < 0.5 and abs(rows["lag 4"][1] + 68.5) < 0.2


def test_image_gradient_settles_near_the_fitted_tap():
    # Where the ideal-signal LMS loop would settle on the random sets of the balance study
    channel = alternating_channel()
    taps, images = [], []
    for fractions in bw.random_spectra(16):
        tones = bw.multi_tone(fractions)
        taps.append(br.tap_balance(channel, tones, br.image_gradient_value(tones), bracket=(-100, 150)))
        images.append(br.images_with_tap(channel, tones, taps[-1]))
    print(f"taps {min(taps):.1f} to {max(taps):.1f}, images {min(images):.1f} to {max(images):.1f} dBc")
    assert 23 < min(taps) and max(taps) < 40
    assert max(images) <= SPUR_TARGET


@pytest.mark.parametrize("lanes, fractions, kind", [(LANES, bw.MULTI_TONES, "alternating"), (LANES, KEPT, "random"), (8, LARGE_TONES, "random")])
def test_regressor_product_is_levelled_by_the_gain_and_skew_loops(lanes, fractions, kind):
    rate = 575e6 * lanes
    channel = bw.Channel.nominal(lanes, rate)
    channel.bandwidths = bw.bandwidth_pattern(kind, lanes, rate, bw.TARGET_CORNER, seed=1)
    tones = bw.multi_tone(fractions)
    pattern = np.where(np.arange(lanes) % 2 == 1, 1, -1)
    for code in (0, 31, -100):
        settled = br.held_tap_balance(channel, tones, code * pattern)
        assert br.regressor_spread(settled, tones) < 1e-12
        assert br.regressor_spread(channel, tones) > 1e-5


def test_regressor_window_against_loops():
    rng = np.random.default_rng(13)
    log2n = 4
    y = rng.integers(-32768, 32768, 1 + LANES * 16 + LANES)
    got = br.regressor_stats(y, log2n, LANES)
    weight = cm.taper_weights(log2n)
    for k in range(LANES):
        total = 0
        for n in range(16):
            t = 1 + n * LANES + k
            u = (int(weight[n]) * int(y[t]) + 32768) >> 16
            total += u * (int(y[t - 1]) + int(y[t + 1])) - 2 * u * int(y[t])
        assert got[k] == total


# Closed loops of the other statistics, wide sub-ADCs odd: rule, tones, pattern, lanes, worst image with
# the loop and without it (None where the loop reaches the target)
RULE_RUNS = {
    "regressor, target": ("regressor", bw.MULTI_TONES, "alternating", LANES, -63.4, -68.7),
    "regressor, target, random": ("regressor", bw.MULTI_TONES, "random", LANES, -63.2, -70.0),
    "regressor, large": ("regressor", LARGE_TONES, "alternating", 8, -64.1, -70.0),
    "input sign, target": ("input sign", bw.MULTI_TONES, "alternating", LANES, -58.1, -68.7),
    "input sign, sign kept": ("input sign", KEPT, "alternating", LANES, -76.9, None),
    "input sign, target, random": ("input sign", bw.MULTI_TONES, "random", LANES, -61.6, -70.0),
    "input sign, large": ("input sign", LARGE_TONES, "alternating", 8, -44.0, -70.0),
    "estimate, target": ("estimate", bw.MULTI_TONES, "alternating", LANES, -76.9, None),
    "estimate, sign kept": ("estimate", KEPT, "alternating", LANES, -76.5, None),
    "estimate, target, random": ("estimate", bw.MULTI_TONES, "random", LANES, -72.7, -70.0),
}


@pytest.mark.parametrize("name", list(RULE_RUNS))
def test_rule_in_closed_loop(name):
    rule, tones, pattern, lanes, expected, without = RULE_RUNS[name]
    rate = cs.SMALL_RATE if lanes == LANES else cs.LARGE_RATE
    run = br.RuleRun(bs.BandwidthScenario(tones=tones, pattern=pattern, lanes=lanes, rate=rate), rule).run()
    worst = run.images().max()
    print(f"{name}: taps {run.taps[0]} {run.taps[1]}, {worst:.1f} dBc")
    assert abs(worst - expected) < 0.5
    if rule == "input sign":
        # The sign taken from the window never changes on these inputs
        assert len(set(run.directions)) == 1
    if without is None:
        assert worst <= SPUR_TARGET
    else:
        # A second images() call draws new noise, so each run is read once
        plain = bs.BandwidthRun(bs.BandwidthScenario(tones=tones, pattern=pattern, lanes=lanes, rate=rate, loop=bs.TapLoop(enabled=False))).run().images().max()
        print(f"{name}: {plain:.1f} dBc with the loop off")
        assert abs(plain - without) < 0.5 and worst > SPUR_TARGET


def test_image_reading_spread():
    run = bs.BandwidthRun(bs.BandwidthScenario(pattern="random", loop=bs.TapLoop(enabled=False))).run()
    readings = [run.images().max() for _ in range(3)]
    print(f"readings {[round(r, 2) for r in readings]}")
    assert 1 < np.ptp(readings) < 2


def test_estimate_terms_against_the_balance():
    # Terms of TILT_k / 4P with the gain and skew loops settled, against the ones predicted from rho
    channel = alternating_channel()
    pattern = np.array([-1, 1, -1, 1])
    nominal = bw.Channel.nominal(LANES, FS)
    taps, widths = [], []
    for fractions in [bw.MULTI_TONES] + bw.random_spectra(16):
        tones = bw.multi_tone(fractions)
        width, tap = br.leverages(np.concatenate([[1.0], br.set_correlations(nominal, tones, (1, 2, 3, 4))]))
        settled = [bw.expected_statistics(br.held_tap_balance(channel, tones, code * pattern), tones) for code in (0, 100)]
        tilt = [(stats["TILT"] * pattern).mean() for stats in settled]
        power = settled[0]["SQ"].mean()
        taps.append((tilt[1] - tilt[0]) / 100 * (1 << bw.TAP_FRAC) / (4 * power * tap))
        widths.append(tilt[0] / (4 * power * 0.01 * width))
    print(f"tap term ratio {min(taps):.4f} to {max(taps):.4f}, bandwidth term ratio {min(widths):.3f} to {max(widths):.3f}")
    assert np.allclose(taps, 1, atol=2e-3)
    assert abs(min(widths) - 0.57) < 0.01 and abs(max(widths) - 1.22) < 0.01


def test_random_pattern_needs_more_than_the_alternating_tap():
    # Bandwidths of channel 1 in the random closed-loop row, where the part at fs/4 dominates
    tones = bw.multi_tone()
    channel = bw.Channel.nominal(LANES, FS)
    channel.bandwidths = bw.bandwidth_pattern("random", LANES, FS, bw.TARGET_CORNER, seed=11)
    pattern = np.array([-1, 1, -1, 1])
    alternating = [bw.tone_images(br.held_tap_balance(channel, tones, code * pattern), tones).max() for code in range(-40, 41, 10)]
    fit = bw.ideal_fit(FS, channel.bandwidths, True, quantize=True)
    fitted = bw.tone_images(br.held_tap_balance(channel, tones, np.round(fit.taps * (1 << bw.TAP_FRAC))), tones).max()
    print(f"alternating taps {min(alternating):.1f} dBc at best, fitted taps {np.round(fit.taps * (1 << bw.TAP_FRAC))} {fitted:.1f} dBc")
    assert min(alternating) > -72.5 and fitted < -86


def test_estimate_over_random_spectra():
    # The two sets that fail hardly show the bandwidth in TILT_k
    spectra = bw.random_spectra(16)
    images = [br.RuleRun(bs.BandwidthScenario(tones=fractions), "estimate").run().images().max() for fractions in spectra]
    print(f"images {[round(level, 1) for level in images]}")
    failed = [index for index, level in enumerate(images) if level > SPUR_TARGET]
    assert failed == [0, 13]
    nominal = bw.Channel.nominal(LANES, FS)
    widths = [br.leverages(np.concatenate([[1.0], br.set_correlations(nominal, bw.multi_tone(fractions), (1, 2, 3, 4))]))[0] for fractions in spectra]
    assert max(abs(widths[index]) for index in failed) < 1e-3
    assert min(abs(widths[index]) for index in range(16) if index not in failed) > 1.4e-3


@pytest.mark.parametrize("rule", ["regressor", "input sign", "estimate"])
def test_rule_holds_the_taps_on_one_tone(rule):
    run = br.RuleRun(bs.BandwidthScenario(tones=(0.26,), windows=400), rule).run()
    assert [list(taps) for taps in run.taps] == [[0] * LANES] * 2
    assert run.images().max() < -89


def test_no_fixed_mix_of_lag_2_and_lag_4_serves_every_input():
    # A statistic mixing the lag-2 and lag-4 values settles where the mix is zero
    channel = alternating_channel()
    target = bw.multi_tone()
    lines = br.weighting_lines(channel, target)
    passing = [degrees for degrees in range(0, 180, 2) if br.images_with_tap(channel, target, br.weighted_balance(lines, np.radians(degrees))) <= SPUR_TARGET]
    assert passing == list(range(100, 112, 2))

    others = [bw.multi_tone(fractions) for fractions in bw.random_spectra(16)]
    others = [(tones, br.weighting_lines(channel, tones)) for tones in others]
    counts = []
    for degrees in range(99, 113):
        angle = np.radians(degrees)
        counts.append(sum(br.images_with_tap(channel, tones, br.weighted_balance(lines, angle)) <= SPUR_TARGET for tones, lines in others))
    print(f"target reached from {passing[0]} to {passing[-1]} degrees, random sets reached {counts}")
    assert max(counts) == 11


# Identifiability without a front-end model

def test_image_side_is_not_identifiable():
    # An alternating gain error on the tone at 0.1 fs, or the same error on the one at 0.4 fs
    fractions = np.array([0.1, 0.2, 0.4])
    tones = [(1000.0, f) for f in fractions]
    pattern = np.array([-1, 1, -1, 1])
    error = 1e-3
    responses = {}
    for name, row in (("low", 0), ("high", 2)):
        responses[name] = np.ones((len(fractions), LANES))
        responses[name][row] += error * pattern

    # Every sub-ADC departs from the set mean alike at every lag
    lags = range(9)
    departures = {}
    for name, response in responses.items():
        table = be.response_products(response, tones, lags)
        departures[name] = table - table.mean(axis=1, keepdims=True)
    assert np.abs(departures["low"]).max() > 0.1
    assert np.allclose(departures["low"], departures["high"], rtol=0, atol=1e-9)

    # Best alternating gain and tap for the images, least squares over the tones
    basis = np.stack([np.ones(len(fractions)), -2 * (1 - np.cos(2 * np.pi * fractions))], axis=1)
    taps = {name: np.linalg.lstsq(basis, -(responses[name][:, 1] - 1), rcond=None)[0][1] for name in responses}
    print(f"best taps {taps}")
    assert taps["low"] < 0 < taps["high"]


# Model rule

def model_case(lanes, fractions, kind, seed):
    rate = 575e6 * lanes
    channel = bw.Channel.nominal(lanes, rate)
    channel.bandwidths = bw.bandwidth_pattern(kind, lanes, rate, bw.TARGET_CORNER, seed)
    return channel, bw.multi_tone(fractions)


@pytest.mark.parametrize("lanes, fractions", [(LANES, bw.MULTI_TONES), (LANES, KEPT), (8, LARGE_TONES)])
def test_model_terms_against_the_expected_statistics(lanes, fractions):
    # First-order terms of X_k(m) from the exact spectral means, against central differences
    channel = bw.Channel.nominal(lanes, 575e6 * lanes)
    tones = bw.multi_tone(fractions)
    rho = be.set_rho(channel, tones, be.FIT_DEGREE)
    terms = be.lag_terms(rho, lanes, be.spectral_means(rho, lanes=lanes, tones=tones))
    units = {"u": ("bandwidth", 1.0), "s": ("tap", 1.0), "tau": ("skew", 1 / channel.rate)}
    for key, (parameter, unit) in units.items():
        for j in range(lanes):
            step = 1e-5

            def x(amount):
                return be.lag_statistics(be.expected_products(channel.moved(parameter, j, amount * unit), tones, lanes))

            up, down = x(step), x(-step)
            for m in terms:
                slope = (up[m] - down[m]) / (2 * step)
                expected = be.centred(terms[m][key])[:, j]
                assert np.allclose(slope - slope.mean(), expected, rtol=0, atol=1e-6 * np.abs(expected).max() + 1e-12), (key, j, m)


def estimate_cases():
    cases = [(LANES, fractions, "alternating", 0) for fractions in [bw.MULTI_TONES] + bw.random_spectra(16)]
    cases += [(LANES, bw.MULTI_TONES, "random", seed) for seed in range(8)]
    cases += [(8, LARGE_TONES, "alternating", 0)] + [(8, LARGE_TONES, "random", seed) for seed in range(8)]
    return cases


def test_least_squares_estimate_at_the_balance():
    # Bandwidth errors read from the lag products where the gain and skew loops settle with the taps at zero
    errors, images = [], []
    for lanes, fractions, kind, seed in estimate_cases():
        channel, tones = model_case(lanes, fractions, kind, seed)
        truth = channel.bandwidths / (bw.TARGET_CORNER[0] * channel.rate) - 1
        truth -= truth.mean()
        settled = br.held_tap_balance(channel, tones, np.zeros(lanes))
        rho = be.set_rho(settled, tones, be.FIT_DEGREE)
        estimate = be.least_squares_estimate(be.expected_products(settled, tones, lanes), rho, np.zeros(lanes), lanes)
        errors.append(np.abs(estimate - truth).max() / np.abs(truth).max())
        codes = np.round(be.TAP_PER_BANDWIDTH * estimate * (1 << bw.TAP_FRAC))
        images.append(bw.tone_images(br.held_tap_balance(channel, tones, codes), tones).max())
    print(f"{len(errors)} cases, error at most {max(errors):.3f} of the largest, images {max(images):.1f} dBc at worst")
    assert abs(max(errors) - 0.0197) < 0.002
    assert abs(max(images) + 77.6) < 0.2


def test_mode_gains_hold_single_tones():
    for lanes in (LANES, 8):
        rate = 575e6 * lanes
        nominal = bw.Channel.nominal(lanes, rate)
        table = be.weight_table(lanes)

        def gains(tones):
            return be.mode_gains(be.set_rho(nominal, tones, be.FIT_DEGREE), lanes, table)

        single = max(gains([(bw.PEAK, f)]).max() for f in (0.02, 5 / 24, 0.2475, 0.26, 0.48, 0.1, 0.4))
        spectra = [bw.MULTI_TONES] + bw.random_spectra(16, lanes)
        many = min(gains(bw.multi_tone(fractions)).min() for fractions in spectra)
        print(f"{lanes} sub-ADCs: single tones up to {single:.2e}, sets down to {many:.2e}")
        assert single < be.MODE_GAIN_THRESHOLD / 2
        assert many > 1.5 * be.MODE_GAIN_THRESHOLD


# Model rule in closed loop: tones, pattern, lanes, seed, worst image with the loop and without it
# The loop's totals are exactly rounded, so every Python reads the same figures. A plain float sum
# rounds a few of them differently, and the sign-sign loop then takes another path a few dB away.
MODEL_RUNS = {
    "target": (bw.MULTI_TONES, "alternating", LANES, 1, -77.9, -68.7),
    "target-random-1": (bw.MULTI_TONES, "random", LANES, 1, -75.1, -70.0),
    "target-random-2": (bw.MULTI_TONES, "random", LANES, 2, -73.2, -74.2),
    "target-random-3": (bw.MULTI_TONES, "random", LANES, 3, -74.2, -73.7),
    "large-alternating-1": (LARGE_TONES, "alternating", 8, 1, -75.8, -70.0),
    "large-alternating-2": (LARGE_TONES, "alternating", 8, 2, -76.2, -70.3),
    "large-random-1": (LARGE_TONES, "random", 8, 1, -74.6, -73.1),
}
if LONG:
    MODEL_RUNS["target-random-4"] = (bw.MULTI_TONES, "random", LANES, 4, -76.8, -72.1)


def model_scenario(fractions, pattern, lanes, seed, **options):
    rate = cs.SMALL_RATE if lanes == LANES else cs.LARGE_RATE
    return bs.BandwidthScenario(tones=fractions, pattern=pattern, lanes=lanes, rate=rate, seed=seed, **options)


def model_run(fractions, pattern, lanes, seed, windows=256):
    return be.ModelRun(model_scenario(fractions, pattern, lanes, seed, windows=windows)).run()


@pytest.mark.parametrize("name", list(MODEL_RUNS))
def test_model_rule_in_closed_loop(name):
    fractions, pattern, lanes, seed, expected, without = MODEL_RUNS[name]
    run = model_run(fractions, pattern, lanes, seed)
    worst = run.images().max()
    plain = bs.BandwidthRun(model_scenario(fractions, pattern, lanes, seed, loop=bs.TapLoop(enabled=False))).run().images().max()
    ideal = [be.TAP_PER_BANDWIDTH * (1 << bw.TAP_FRAC) * (adc.bandwidths / (bw.TARGET_CORNER[0] * run.rate) - 1) for adc in run.adcs]
    ideal = [np.round(codes - codes.mean()) for codes in ideal]
    print(f"{name}: taps {run.taps[0]} {run.taps[1]} against kappa u {ideal[0]} {ideal[1]}")
    print(f"{name}: {worst:.1f} dBc, {plain:.1f} dBc with the loop off")
    assert abs(worst - expected) < 0.5 and abs(plain - without) < 0.5
    assert worst <= SPUR_TARGET


@pytest.mark.parametrize("lanes, windows", [(LANES, 256)] + ([(LANES, 512), (8, 256)] if LONG else []))
def test_model_rule_over_random_spectra(lanes, windows):
    images = []
    for index, fractions in enumerate(bw.random_spectra(16, lanes)):
        run = model_run(fractions, "alternating", lanes, 1, windows)
        images.append(run.images().max())
        print(f"set {index}: taps {run.taps[0]} {run.taps[1]}, {images[-1]:.1f} dBc")
    assert max(images) <= SPUR_TARGET


def test_ideal_taps_on_the_worst_random_spectrum():
    # The gain and skew loops alone leave little margin on this set, even with the taps held at +-31 codes
    fractions = bw.random_spectra(16)[10]
    taps = np.array([-31, 31, -31, 31])
    run = bs.BandwidthRun(model_scenario(fractions, "alternating", LANES, 1, loop=bs.TapLoop(enabled=False)))
    run.taps = [taps] * 2
    run.run()
    readings = [run.images().max() for _ in range(3)]
    tones = bw.multi_tone(fractions)
    expected = bw.tone_images(br.held_tap_balance(alternating_channel(), tones, taps), tones).max()
    print(f"readings {[round(level, 1) for level in readings]}, {expected:.1f} dBc at the expected balance")
    assert -77.8 < min(readings) and max(readings) < -75.5
    assert abs(expected + 80.2) < 0.2


@pytest.mark.parametrize("fraction", [0.2475, 0.26])
def test_model_rule_holds_the_taps_on_one_tone(fraction):
    run = model_run((fraction,), "alternating", LANES, 1, windows=400)
    assert [list(taps) for taps in run.taps] == [[0] * LANES] * 2
    assert run.images().max() < -88


@pytest.mark.parametrize("centre, worst, fitted", [(1.6, -73.3, -74.2), (2.5, -82.4, -81.7)])
def test_estimate_with_the_register_off_the_true_bandwidth(centre, worst, fitted):
    # The register stays at 2 fs. The estimate of u and the tap that the images need both scale
    # with the front end's true bandwidth, so kappa times the estimate stays near the fitted tap.
    rate = 575e6 * LANES
    bandwidths = bw.bandwidth_pattern("alternating", LANES, rate, (centre, 0.01))
    images = []
    for fractions in [bw.MULTI_TONES] + bw.random_spectra(16):
        tones = bw.multi_tone(fractions)
        channel = bw.Channel.nominal(LANES, rate)
        channel.bandwidths = bandwidths
        settled = br.held_tap_balance(channel, tones, np.zeros(LANES))
        rho = be.set_rho(settled, tones, be.FIT_DEGREE)
        estimate = be.least_squares_estimate(be.expected_products(settled, tones, LANES), rho, np.zeros(LANES), LANES)
        codes = np.round(be.TAP_PER_BANDWIDTH * estimate * (1 << bw.TAP_FRAC))
        images.append(bw.tone_images(br.held_tap_balance(channel, tones, codes), tones).max())
    fit = bw.ideal_fit(rate, bandwidths, True, quantize=True).worst
    print(f"front ends at {centre} fs: {max(images):.1f} dBc at worst, ideal fit {fit:.1f} dBc")
    assert abs(max(images) - worst) < 0.2 and abs(fit - fitted) < 0.2


def test_estimate_scatter_of_one_window():
    # Alternating mode of one window's estimate, in codes of kappa u, at the balance with the taps at zero
    tones = bw.multi_tone()
    channel = alternating_channel()
    settled = br.held_tap_balance(channel, tones, np.zeros(LANES))
    sources = [analog.Tone(a, f * FS, 0.7 * index) for index, (a, f) in enumerate(tones)]
    adc = analog.TiAdc(LANES, FS, sources, skews=settled.skews, bandwidths=channel.bandwidths, noise=0.5, seed=3)
    table = be.weight_table(LANES)
    count = 1 << 10
    estimates = []
    for _ in range(40):
        codes, _ = adc.words(count + LANES)
        y = np.round(codes.reshape(-1) * np.tile(settled.gains, count + LANES) * 16).astype(np.int64)
        products = be.window_products(y, 10, LANES, range(be.FIT_DEGREE + 1))
        rho = products.sum(axis=1) / products[0].sum()
        numerator, gains = be.rule_values({m: products[m] for m in range(5)}, rho, np.zeros(LANES), LANES, table)
        estimates.append(numerator[-1].real / (LANES * gains[-1] ** 2) * be.TAP_PER_BANDWIDTH * (1 << bw.TAP_FRAC))
        adc.next_word += 5000
    print(f"sub-ADC 0: mean {np.mean(estimates):.1f} codes, {np.std(estimates):.1f} codes rms")
    assert abs(np.mean(estimates) + 33.4) < 0.5 and abs(np.std(estimates) - 14.4) < 0.5


# Hardware plan: one partner lag per bandwidth window, floating point against bit-exact


def test_reciprocal_is_exact_for_every_power():
    for p in range(1 << 15, 1 << 16):
        assert bp.reciprocal(p)[0] == ((1 << 34) - 1) // p


def test_row_table_matches_its_generator():
    path = os.path.join(os.path.dirname(bp.__file__), bp.ROWS_FILE)
    with open(path) as table:
        assert table.read() == bp.rows_text()


def test_lag_schedule():
    assert bp.lag_schedule(LANES, 12) == [5, 6, 7, 8, 9, 10, 11, 12, 2, 3, 4, 5]
    assert bp.lag_schedule(8, 13) == [4, 5, 6, 7, 8, 9, 10, 11, 12, 2, 3, 4, 2]


class TwinRule(bp.TimedRule):
    """The floating-point rule, with the bit-exact one fed the same statistics beside it."""

    def __init__(self, lanes):
        super().__init__(lanes)
        self.fixed = bp.FixedRule(lanes)
        self.updates = 0
        self.sizes = []
        self.flipped = []

    def adjacent(self, square, product):
        super().adjacent(square, product)
        self.fixed.adjacent(square, product)

    def window(self, lag, square, product, taps):
        numerator = super().window(lag, square, product, taps)
        signs = self.fixed.window(lag, square, product, taps)
        if numerator is not None:
            self.updates += 1
            parts = np.concatenate([numerator.real, numerator.imag])
            fixed = np.concatenate([signs.real, signs.imag])
            self.sizes += list(np.abs(parts[parts != 0]))
            self.flipped += list(np.abs(parts[np.sign(parts) != fixed]))
        return numerator


def plan_runs(fractions, pattern, lanes, seed, windows=256, amplitudes=None):
    """Worst image of the floating-point and the bit-exact rule on the same inputs.

    While the two give the same signs, the bit-exact rule takes the same steps, so it is run on
    its own only when a sign differs. A rounding can only flip a sign that sits close to zero.
    """

    def scenario():
        return model_scenario(fractions, pattern, lanes, seed, windows=windows)

    timed = bp.TimedRun(scenario(), rule=TwinRule)
    if amplitudes is not None:
        timed.set_amplitudes(amplitudes)
    timed.run()
    sizes = [size for rule in timed.rules for size in rule.sizes]
    flipped = [size / np.median(sizes) for rule in timed.rules for size in rule.flipped]
    assert all(rule.fixed.holds == 0 for rule in timed.rules)
    assert all(size < 0.01 for size in flipped), flipped
    level = timed.images().max()
    if not flipped:
        return (level, timed.taps), (level, timed.taps), 0
    fixed = bp.TimedRun(scenario(), rule=bp.FixedRule)
    if amplitudes is not None:
        fixed.set_amplitudes(amplitudes)
    fixed.run()
    assert all(rule.holds == 0 for rule in fixed.rules)
    return (level, timed.taps), (fixed.images().max(), fixed.taps), len(flipped)


# One partner lag per bandwidth window: tones, pattern, lanes, seed, then the worst image in
# floating point and bit-exact after 128 and after 256 windows
PLAN_RUNS = {
    "target": (bw.MULTI_TONES, "alternating", LANES, 1, {128: (-67.4, -67.4), 256: (-70.9, -70.9), 512: (-70.9, -70.9), 1024: (-74.2, -74.2)}),
    "target-random-1": (bw.MULTI_TONES, "random", LANES, 1, {128: (-72.0, -72.0), 256: (-75.1, -75.1)}),
    "target-random-2": (bw.MULTI_TONES, "random", LANES, 2, {128: (-72.9, -72.9), 256: (-72.6, -72.6)}),
    "target-random-3": (bw.MULTI_TONES, "random", LANES, 3, {128: (-72.8, -72.8), 256: (-75.4, -75.4)}),
    "large-alternating-1": (LARGE_TONES, "alternating", 8, 1, {128: (-69.5, -69.5), 256: (-73.7, -73.7)}),
    "large-random-1": (LARGE_TONES, "random", 8, 1, {128: (-72.6, -72.6), 256: (-78.5, -78.5)}),
}


PLAN_CASES = [(name, windows) for name in PLAN_RUNS for windows in (128, 256)]
if LONG:
    PLAN_CASES += [("target", 512), ("target", 1024)]


@pytest.mark.parametrize("name, windows", PLAN_CASES)
def test_plan_in_closed_loop(name, windows):
    fractions, pattern, lanes, seed, expected = PLAN_RUNS[name]
    timed, fixed, flips = plan_runs(fractions, pattern, lanes, seed, windows)
    print(f"{name}, {windows} windows: floating point {timed[0]:.1f} dBc, taps {timed[1][0]}")
    print(f"{name}, {windows} windows: bit-exact {fixed[0]:.1f} dBc, taps {fixed[1][0]}, {flips} signs differ")
    assert abs(timed[0] - expected[windows][0]) < 0.5 and abs(fixed[0] - expected[windows][1]) < 0.5
    assert max(timed[0], fixed[0]) <= SPUR_TARGET


def test_plan_over_random_spectra():
    levels = []
    for index, fractions in enumerate(bw.random_spectra(16)):
        timed, fixed, flips = plan_runs(fractions, "alternating", LANES, 1)
        levels.append((timed[0], fixed[0]))
        print(f"set {index}: {timed[0]:.1f} and {fixed[0]:.1f} dBc, {flips} signs differ")
    for form, values in zip(("floating point", "bit-exact"), zip(*levels)):
        print(f"{form}: {sum(v <= SPUR_TARGET for v in values)} of 16, {min(values):.1f} to {max(values):.1f} dBc")
    assert max(max(pair) for pair in levels) <= SPUR_TARGET


# Weak inputs that pass both gates: tones and their levels in dB
WEAK = {
    "two-tones-10dB": ((0.1, 0.3), (0, -10)),
    "two-tones-13dB": ((0.1, 0.3), (0, -13)),
    "low-band": ((0.03, 0.07, 0.11, 0.16, 0.19), (0, 0, 0, 0, 0)),
}


def weak_tones(name):
    fractions, levels = WEAK[name]
    amplitudes = np.array([10 ** (level / 20) for level in levels])
    return [(bw.PEAK * a / amplitudes.sum(), f) for a, f in zip(amplitudes, fractions)]


def product_windows_per_step(tones, lanes=LANES):
    """Expected product-lag windows before each mode steps, at the nominal channel."""
    channel = bw.Channel.nominal(lanes, 575e6 * lanes)
    rho = be.set_rho(channel, tones, be.FIT_DEGREE)
    means = be.spectral_means(rho, be.weight_table(lanes), lanes)
    rows = be.skew_free(be.lag_terms(rho, lanes, means), means, lanes)
    per_cycle = (np.abs(be.mode_terms(rows, lanes, "u")) ** 2).mean(axis=0)
    return bp.STEP_GAIN**2 / per_cycle


def test_weak_inputs_sum_over_windows_before_a_step():
    target = product_windows_per_step(bw.multi_tone())
    print(f"target set: {np.round(target, 2)} product-lag windows per step")
    assert target.max() < 1.5
    for name in WEAK:
        windows = product_windows_per_step(weak_tones(name))
        print(f"{name}: {np.round(windows, 1)} product-lag windows per step")
        assert windows.min() > 2


# Worst image in floating point, bit-exact and with the loop off
WEAK_RUNS = {
    "two-tones-10dB": (-76.5, -76.5, -74.6),
    "two-tones-13dB": (-73.1, -73.1, -74.3),
    "low-band": (-80.9, -80.9, -79.0),
}


@pytest.mark.parametrize("name", list(WEAK))
def test_plan_on_weak_inputs(name):
    fractions = WEAK[name][0]
    tones = weak_tones(name)
    amplitudes = [a for a, _ in tones]
    timed, fixed, flips = plan_runs(fractions, "alternating", LANES, 1, amplitudes=amplitudes)
    plain = bp.TimedRun(model_scenario(fractions, "alternating", LANES, 1, loop=bs.TapLoop(enabled=False)))
    plain.set_amplitudes(amplitudes)
    plain = plain.run().images().max()
    print(f"{name}: {timed[0]:.1f} dBc, taps {timed[1][0]} {timed[1][1]}; bit-exact {fixed[0]:.1f} dBc, {flips} signs differ; loop off {plain:.1f} dBc")
    expected = WEAK_RUNS[name]
    assert abs(timed[0] - expected[0]) < 0.5 and abs(fixed[0] - expected[1]) < 0.5 and abs(plain - expected[2]) < 0.5

    # The taps must not wander past the tap that a 1% error needs
    assert max(np.abs(taps).max() for taps in timed[1] + fixed[1]) < 31
    assert max(timed[0], fixed[0]) <= SPUR_TARGET


@pytest.mark.parametrize("fraction", [0.2475, 0.26])
def test_plan_holds_the_taps_on_one_tone(fraction):
    # The spread gate stops every bandwidth window here before either rule is reached
    run = bp.TimedRun(model_scenario((fraction,), "alternating", LANES, 1, windows=400), rule=TwinRule).run()
    assert [list(taps) for taps in run.taps] == [[0] * LANES] * 2
    assert not any(rule.updates for rule in run.rules)
    assert run.images().max() < -88


@pytest.mark.parametrize("fraction", [0.02, 5 / 24, 0.48])
def test_plan_leaves_the_single_tone_target_at_128_windows(fraction):
    run = bp.TimedRun(model_scenario((fraction,), "alternating", LANES, 1, windows=128)).run()
    plain = bs.BandwidthRun(model_scenario((fraction,), "alternating", LANES, 1, windows=128, loop=bs.TapLoop(enabled=False))).run()
    levels = run.images().max(), plain.images().max()
    print(f"{fraction:.4f} fs: {levels[0]:.1f} dBc with {run.bandwidth_windows} bandwidth windows, {levels[1]:.1f} dBc with the loop off")
    assert [list(taps) for taps in run.taps] == [[0] * LANES] * 2
    assert max(levels) <= SPUR_TARGET


def test_zero_direction_holds_the_tap():
    # c_1 = +1, e_1 = +1 and c_2 = -1 give D = (0, 0, -2, +2) on the small build
    direction = [float(v) for v in bp.step_direction(np.array([1 + 1j, -1]), LANES)]
    assert direction == [0, 0, -2, 2]
    run = bp.TimedRun(model_scenario(bw.MULTI_TONES, "alternating", LANES, 1))
    run.taps[0] = np.array([0, 0, 0, 0])
    run.step_taps(0, direction)
    assert list(run.taps[0]) == [0, 0, -8, 8]

    # The re-centering still runs in an update where a tap holds
    run.taps[0] = np.array([40, 40, 40, 40])
    run.step_taps(0, direction)
    assert list(run.taps[0]) == [32, 32, 24, 40]


def test_pair_mode_ideal_reach():
    # Pair mode: 16 sub-ADCs at 9.2 GS/s, so the front ends sit at 1 fs of the merged rate
    rate = 2 * cs.LARGE_RATE
    merged = bw.bandwidth_pattern("alternating", 16, rate, (1.0, 0.01))
    within = rate * (1 + np.where((np.arange(16) // 2) % 2 == 1, 0.01, -0.01))
    for name, bandwidths, expected in (("merged order", merged, (-66.5, -58.4)), ("within each channel", within, (-69.5, -61.4))):
        fit = bw.ideal_fit(rate, bandwidths, True, quantize=True)
        plain = bw.ideal_fit(rate, bandwidths, False)
        print(f"alternating in {name}: {fit.worst:.1f} dBc with tap ({np.abs(np.round(fit.taps * (1 << bw.TAP_FRAC))).max():.0f} codes), {plain.worst:.1f} dBc without")
        assert abs(fit.worst - expected[0]) < 0.2 and abs(plain.worst - expected[1]) < 0.2


# Multiplies, adder operations and scheduled cycles of one set's share of each window, and the
# cycles of a product-lag window for both sets of a group
PLAN_COUNTS = {
    LANES: {"adjacent": (43, 44, 91), "set lag": (19, 24, 90), "product lag": (95, 84, 179), "product lag, both sets": (190, 168, 221)},
    8: {"adjacent": (64, 63, 92), "set lag": (16, 23, 87), "product lag": (196, 167, 243), "product lag, both sets": (392, 334, 412)},
}


@pytest.mark.parametrize("lanes", list(PLAN_COUNTS))
def test_plan_operation_count(lanes):
    counts = bp.operation_counts(lanes)
    for name, (multiplies, additions, cycles) in counts.items():
        print(f"{lanes} sub-ADCs, {name}: {multiplies} multiplies, {additions} adder operations, {cycles} cycles")
    assert counts == PLAN_COUNTS[lanes]

    # The step is due in the count cycle of the window that follows, which leaves the update and
    # that window's own 2^w cycles to the rule
    assert counts["product lag, both sets"][2] <= bp.UPDATE_CYCLES + (1 << 10)


# The target input with the alternating pattern after 256 windows on four seeds, floating point:
# the plan, each of its two later changes alone, and the rule with every product in every window
PLAN_OPTIONS = {
    "gears-and-sums": ((True, bp.STEP_GAIN), (-70.9, -71.9, -72.3, -71.1)),
    "gears": ((True, 0), (-71.1, -74.3, -73.3, -72.2)),
    "sums": ((False, bp.STEP_GAIN), (-71.3, -71.6, -70.9, -70.9)),
    "neither": ((False, 0), (-71.4, -72.0, -72.0, -73.3)),
    "every-product": (None, (-75.3, -77.9, -73.4, -72.3)),
}


@pytest.mark.parametrize("name", ["gears-and-sums"] + (["gears", "sums", "neither", "every-product"] if LONG else []))
def test_plan_options_on_the_target_input(name):
    options, expected = PLAN_OPTIONS[name]
    levels = []
    for seed in (1, 2, 3, 4):
        scenario = model_scenario(bw.MULTI_TONES, "alternating", LANES, seed)
        if options is None:
            run = be.ModelRun(scenario)
        else:
            wait, step_gain = options
            run = bp.TimedRun(scenario, rule=lambda lanes: bp.TimedRule(lanes, step_gain=step_gain), wait_for_gears=wait)
        levels.append(run.run().images().max())
    print(f"{name}: {np.round(levels, 1)} dBc, mean {np.mean(levels):.1f} dBc")
    assert np.abs(np.array(levels) - expected).max() < 0.5
