"""Drift test cases near fs/2 and near the images of the held taper, on the reference model."""

import math

import numpy as np
import pytest

from model import analog
from model import cal_model as cm
from model import cal_study as cs

BUILDS = ("small",)

SHAPES = {"small": (cs.SMALL_LANES, cs.SMALL_RATE), "large": (cs.LARGE_LANES, cs.LARGE_RATE), "pair": (2 * cs.LARGE_LANES, 2 * cs.LARGE_RATE)}
LOUD = cs.TONE_AMPLITUDE
SPUR_TARGET = -75.0
TRACK_TARGET = -72.0
LEAK_LIMIT = -90.0


def centred_window(build, tones, log2n=10, seed=1, noise=0.5):
    """Squares window of tones given as (amplitude, fraction of the rate, cosine phase at the window centre)."""
    lanes, rate = SHAPES[build]
    centre = (1 << log2n) // 2 * lanes
    inputs = [analog.Tone(a, f * rate, p + math.pi / 2 - 2 * math.pi * f * centre) for a, f, p in tones]
    adc = analog.TiAdc(lanes, rate, inputs, noise=noise, seed=seed)
    codes, over = adc.words((1 << log2n) + 1)
    y = cm.correct(codes.reshape(-1), 0, cm.GAIN_UNITY)
    return cm.window_stats(y, over.reshape(-1), 0, log2n, lanes, cm.SQUARES)


def margins(stats, lanes):
    """Ramp and curvature statistics over their thresholds in dB, as drift_content compares them."""
    lane_bits = lanes.bit_length() - 1
    moment = [(t << 10) + t - 2 * r for t, r in zip(stats.total, stats.ramp)]
    spread = sum(abs(lanes * m - sum(moment)) for m in moment)
    bend = cm.curvature(stats)
    bend_spread = sum(abs(lanes * b - sum(bend)) for b in bend)
    power = cm.leading(sum(stats.product))
    scale = stats.log2n + 20 + 3 * lane_bits - cm.DRIFT_LOG2 + ((stats.log2n - 10) >> 1)
    ramp = 10 * math.log10(max(cm.leading(spread), 1) ** 2 / (power * 2.0**scale))
    curve = 10 * math.log10(max(cm.leading(bend_spread), 1) ** 2 / (power * 2.0 ** (scale + cm.CURVE_LOG2)))
    return ramp, curve


def offset_pattern(stats, amplitude=LOUD):
    """Largest offset error that the window's sums hand to the offset loop, in dB under the tone amplitude."""
    means = np.array(stats.total, dtype=float) / (cm.taper_sum(stats.log2n) / 65536)
    return 20 * math.log10(np.max(np.abs(means - means.mean())) / (16 * amplitude) + 1e-30)


def half_rate_tone(build, below, bins, phase, log2n=10):
    lanes = SHAPES[build][0]
    return (LOUD * 10 ** (-below / 20), 0.5 - bins / (lanes << log2n), phase)


def hold_image_tone(log2n, image, bins):
    """Fraction of the small build's rate a number of window bins from image / 2^(w-10) of the sub-ADC rate."""
    return (image / (1 << (log2n - 10)) + bins / (1 << log2n)) / cs.SMALL_LANES


# Near fs/2 with the curvature term

BLIND_SPOT_TONES = (
    # w, dB below, bins off fs/2, phase at the window centre
    (10, 40, 1 / 6, 0.0),
    (10, 53, 1 / 3, 0.1),
    (14, 52, 0.5, 0.3),
)


@pytest.mark.parametrize("build", ["small", "large"])
def test_blind_spot_tones_with_curvature(build):
    # A window that neither term freezes must not hand the offset loop a pattern over the target
    lanes = SHAPES[build][0]
    misses = []
    for log2n, below, bins, phase in BLIND_SPOT_TONES:
        for seed in range(3):
            tones = ((LOUD, 0.2, 0.3), half_rate_tone(build, below, bins, phase, log2n))
            window = centred_window(build, tones, log2n, seed)
            level = offset_pattern(window)
            if not cm.drift_content(window, lanes, True) and level > SPUR_TARGET:
                ramp, curve = margins(window, lanes)
                misses.append(f"w {log2n} {below} dB {bins:.3f} bin seed {seed}: ramp {ramp:+.1f} dB, curvature {curve:+.1f} dB, pattern {level:.1f} dBc")
    assert not misses, "; ".join(misses)


@pytest.mark.parametrize("build, below, bins, phase", [
    pytest.param("small", 40, 1 / 6, 1.05, id="small-40-sixth"),
    pytest.param("small", 53, 1 / 3, 0.52, id="small-53-third"),
    pytest.param("large", 40, 1 / 6, 0.0, id="large-40-sixth"),
])
def test_blind_spot_tone_in_track_with_curvature(build, below, bins, phase):
    # The tracking cadence holds these tones at the blind spot in the squares windows of one channel
    lanes, rate = SHAPES[build]
    amplitude, fraction, _ = half_rate_tone(build, below, bins, 0.0)
    scenario = cs.Scenario(frequency=0.2 * rate, windows=0, lanes=lanes, rate=rate, extra_tones=((0.0, fraction * rate, phase),),
                           config=cm.CalConfig(drift_curvature=True))
    run = cs.LoopRun(scenario)
    for _ in range(240):
        run.run_window()
    assert run.seq.state == cm.TRACK
    for adc in run.adcs:
        adc.tones[1].amplitude = amplitude

    results = [run.run_window() for _ in range(60)]
    squares = [r for r in results if r.kind == cm.SQUARES]
    for adc in run.adcs:
        adc.tones[1].amplitude = 0.0
    images = [max(level.values()) for level in run.measure()]
    misses = [f"channel {c}: {sum(not r.reasons[c] & cm.FREEZE_TONE for r in squares)} of {len(squares)} squares windows pass, {images[c]:.1f} dBc"
              for c in range(2) if not all(r.reasons[c] & cm.FREEZE_TONE for r in squares)]
    assert not misses, "; ".join(misses)


@pytest.mark.parametrize("build", ["small", "large"])
def test_curvature_from_0_4_bin(build):
    # The range that the term covers at w = 10, 50 dB down
    lanes = SHAPES[build][0]
    for bins in (0.4, 0.45):
        for index, phase in enumerate(np.linspace(0, np.pi, 90, endpoint=False)):
            window = centred_window(build, ((LOUD, 0.2, 0.7), half_rate_tone(build, 50, bins, phase)), 10, index)
            assert cm.drift_content(window, lanes, True), (bins, round(float(phase), 2))


@pytest.mark.parametrize("build, log2n", [("small", 12), ("large", 12), ("small", 14), ("large", 14), ("small", 16)])
def test_curvature_at_longer_windows(build, log2n):
    # A tone 50 dB down 0.5 bin off fs/2 is caught at every phase
    lanes = SHAPES[build][0]
    missed = []
    for index, phase in enumerate(np.linspace(0, np.pi, 90, endpoint=False)):
        window = centred_window(build, ((LOUD, 0.2, 0.7), half_rate_tone(build, 50, 0.5, phase, log2n)), log2n, index)
        if not cm.drift_content(window, lanes, True):
            missed.append(round(float(phase), 2))
    assert not missed, f"{len(missed)} of 90 phases missed: {missed}"


@pytest.mark.parametrize("build", ["small", "large", "pair"])
def test_curvature_passes_a_lone_tone_beside_the_half_rate_band(build):
    # 5.5 to 8 bins off fs/2 lies outside the tone test's band (5.12 bins at w = 10)
    lanes = SHAPES[build][0]
    flagged = []
    for bins in (5.5, 6.0, 6.5, 7.0, 7.5, 8.0):
        phases = np.linspace(0, np.pi, 18, endpoint=False)
        failed = [p for p in phases if cm.drift_content(centred_window(build, (half_rate_tone(build, 0, bins, p),), seed=int(p * 10)), lanes, True)]
        if failed:
            worst = max(margins(centred_window(build, (half_rate_tone(build, 0, bins, p),), seed=int(p * 10)), lanes)[1] for p in failed)
            flagged.append(f"{bins} bins: {len(failed)} of 18 phases, worst curvature margin {worst:+.1f} dB")
    assert not flagged, "; ".join(flagged)


@pytest.mark.parametrize("bins", [6.5, 6.55])
def test_curvature_lone_tone_beside_the_half_rate_band_in_closed_loop(bins):
    # A steady lone tone outside every band must reach TRACK and raise no freeze
    fraction = 0.5 - bins / (cs.SMALL_LANES << 10)
    run = cs.LoopRun(cs.Scenario(frequency=fraction * cs.SMALL_RATE, windows=0, config=cm.CalConfig(drift_curvature=True)))
    results = [run.run_window() for _ in range(300)]
    frozen = sum(any(v & cm.FREEZE_TONE for v in r.reasons) for r in results if r.kind == cm.SQUARES)
    raised = sum(cm.IRQ_FREEZE_ON in r.events for r in results)
    assert run.seq.state == cm.TRACK and not raised, \
        f"state {run.seq.state}, {frozen} of 100 squares windows frozen, {raised} freeze interrupts, {run.worst():.1f} dBc"


# Near the images of the held taper, as built

HOLD_IMAGE_TONES = {
    # w: (image, bins off it) on the small build
    12: ((3, -1), (3, 1), (3, 2), (1, 2)),
    14: ((15, 1), (15, 2)),
    16: ((63, 1), (63, 2)),
}


@pytest.mark.parametrize("log2n", [12, 14, 16])
def test_lone_tone_beside_a_hold_image(log2n):
    # A lone tone far from every band must pass the drift test and leak less than -90 dB into SUM_k
    misses = []
    for image, bins in HOLD_IMAGE_TONES[log2n]:
        fraction = hold_image_tone(log2n, image, bins)
        frozen, worst = 0, -200.0
        for seed, phase in enumerate(np.linspace(0, 2 * np.pi, 8, endpoint=False)):
            window = centred_window("small", ((LOUD, fraction, phase),), log2n, seed)
            frozen += cm.drift_content(window, cs.SMALL_LANES)
            worst = max(worst, offset_pattern(window))
        if frozen or worst > LEAK_LIMIT:
            misses.append(f"{fraction:.7f} fs: {frozen} of 8 phases frozen, pattern {worst:.1f} dBc")
    assert not misses, "; ".join(misses)


def test_lone_tone_on_a_hold_image():
    for log2n, image in ((12, 3), (14, 15), (16, 63)):
        for seed, phase in enumerate((0.3, 1.9, 4.0)):
            window = centred_window("small", ((LOUD, hold_image_tone(log2n, image, 0), phase),), log2n, seed)
            assert not cm.drift_content(window, cs.SMALL_LANES), (log2n, phase)
            assert offset_pattern(window) <= LEAK_LIMIT, (log2n, phase, offset_pattern(window))


def test_lone_tone_away_from_the_hold_images():
    for log2n in (12, 14, 16):
        for fraction in (0.2087, 0.3131):
            for seed, phase in enumerate((0.3, 1.9, 4.0)):
                window = centred_window("small", ((LOUD, fraction, phase),), log2n, seed)
                assert not cm.drift_content(window, cs.SMALL_LANES), (log2n, fraction, phase)
                assert offset_pattern(window) <= LEAK_LIMIT, (log2n, fraction, phase, offset_pattern(window))


@pytest.mark.parametrize("log2n, fraction, seed", [
    pytest.param(12, hold_image_tone(12, 3, -1), 2, id="12"),
    pytest.param(12, hold_image_tone(12, 3, 2), 1, id="12-two-bins"),
    pytest.param(14, hold_image_tone(14, 15, 1), 1, id="14"),
])
def test_lone_tone_beside_a_hold_image_in_track(log2n, fraction, seed):
    scenario = cs.Scenario(frequency=fraction * cs.SMALL_RATE, windows=0, seed=seed, config=cm.CalConfig(log2n=log2n))
    run = cs.LoopRun(scenario)
    for _ in range(400):
        if run.seq.state == cm.TRACK:
            break
        run.run_window()
    assert run.seq.state == cm.TRACK, f"no TRACK in 400 windows, {run.worst():.1f} dBc"

    # Worst spur over the next 64 windows, read every 8
    worst = []
    for _ in range(8):
        for _ in range(8):
            run.run_window()
        worst.append(round(float(run.worst()), 1))
    assert max(worst) <= TRACK_TARGET, worst


# Curvature of a constant

@pytest.mark.parametrize("log2n", [10, 11, 12])
def test_curvature_residual_of_a_constant(log2n):
    # Weighted samples taken exactly (a[n] * y, not rounded or shifted), so C_k is the residual of the weight
    hold = 1 << (log2n - 10)
    weights = cm.taper_weights(log2n).astype(object)
    residual = 32 * int((cm.TAPER * (2 * np.arange(1024) - 1023) ** 2).sum()) - cm.CURVE_SHARE * int(cm.TAPER.sum())
    assert residual == 192154
    for value in (1, -7, 32767):
        weighted = weights * value
        running = np.cumsum(weighted)[hold - 1 :: hold]
        stats = cm.WindowStats(kind=cm.SQUARES, log2n=log2n, ovr=[0], total=[int(weighted.sum())],
                               ramp=[int(running.sum())], curve=[int(np.cumsum(running).sum())])
        assert cm.curvature(stats) == [residual * value * hold]
