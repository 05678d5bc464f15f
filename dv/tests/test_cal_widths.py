"""Qualifier and update arithmetic at the widest values its ranges allow."""

import numpy as np
import pytest

from model import cal_model as cm

BUILDS = ("small",)

LOWEST = -32768
HIGHEST = 32767
WIDEST_LOG2N = 20
PAIR_LANES = 16
SKEW_AVERAGE_MAX = 15
STEP_MAX = 255


def full_scale(signs):
    return np.where(signs > 0, HIGHEST, LOWEST)


def patterns(lanes, count):
    """Channel samples that drive the statistics toward their bounds."""
    t = np.arange(count, dtype=np.int64)
    lane = t % lanes

    # Neighbours agree in sign over the first half of the set and differ over the rest, which spreads the X_j
    lane_sign = np.ones(lanes, dtype=np.int64)
    lane_sign[lanes // 2 + 1 :: 2] = -1
    rng = np.random.default_rng(5)
    return {
        "every sample at -32768": np.full(count, LOWEST, dtype=np.int64),
        "alternating samples": full_scale(1 - 2 * (t % 2)),
        "alternating per sub-ADC": full_scale(1 - 2 * ((t // lanes) % 2)),
        "full-scale tone": np.clip(np.floor(32768 * np.sin(2 * np.pi * 0.2087 * t + 0.3)), LOWEST, HIGHEST).astype(np.int64),
        "tone at an odd band centre": full_scale(np.cos(np.pi * t / lanes + 0.2)),
        "signs split across the set": full_scale(lane_sign[lane]),
        "one sub-ADC against the rest": full_scale(np.where(lane == 0, -1, 1)),
        "one sub-ADC alone": np.where(lane == 0, LOWEST, 0),
        "random full scale": rng.integers(LOWEST, HIGHEST + 1, count),
    }


def widest_config(log2n, tone_c):
    steps = (STEP_MAX,) * 4
    return cm.CalConfig(
        log2n=log2n,
        gear_offset=steps,
        gear_gain=steps,
        gear_skew=steps,
        skew_average=SKEW_AVERAGE_MAX,
        qual_tone_c=tone_c,
    )


def drive(samples, lanes, log2n):
    """Runs every width check of the model on one pattern."""
    count = (1 << log2n) * lanes + lanes
    flags = np.zeros(count, dtype=np.int64)
    stats = {kind: cm.window_stats(samples[:count], flags, 0, log2n, lanes, kind) for kind in cm.ROTATION}

    # The model leaves c unheld, so we check it here
    power = sum(stats[cm.ADJACENT].square)
    shift = max(power.bit_length() - 16, 0)
    cm.check_width("c", sum(stats[cm.ADJACENT].product) >> shift)

    # Qualifier and band
    for tone_c in (0, 65503, 65535):
        cm.qualify(stats[cm.QUAL], lanes, widest_config(log2n, tone_c))
    cm.band_content(stats[cm.SQUARES])

    # Updates at the largest steps, skew summed at gear 3
    config = widest_config(log2n, 0)
    ref = cm.ReferenceSet(lanes, [0] * lanes, [cm.GAIN_UNITY] * lanes, [128] * lanes)
    ref.update_offset(stats[cm.SQUARES], config, True)
    ref.update_offset(stats[cm.ADJACENT], config, True)
    ref.update_gain(stats[cm.ADJACENT].square, config, True)
    ref.gear["skew"] = cm.LAST_GEAR
    for _ in range(SKEW_AVERAGE_MAX):
        ref.update_skew(stats[cm.ADJACENT], config, False)
    assert ref.skew_count == 0, "the last window should have closed the skew sum"

    # The same windows through the sequencer of one pair-mode set
    sequencer = cm.CalSequencer(widest_config(log2n, 65503), lanes, sets=1)
    sequencer.enable()
    for _ in cm.ROTATION:
        sequencer.step([stats[sequencer.next_kind()]])


def needed_bits(value, signed):
    if signed:
        return (value if value >= 0 else -value - 1).bit_length() + 1
    return value.bit_length()


def record_widths(monkeypatch, runs, lanes, log2n):
    """Largest bit count that each quantity reached over the runs, and the value that set it."""
    widest = {}
    check = cm.check_width

    def record(quantity, *values):
        _, signed = cm.WIDTHS[quantity]
        for value in values:
            bits = needed_bits(value, signed)
            if quantity not in widest or bits > widest[quantity][0]:
                widest[quantity] = (bits, value)
        check(quantity, *values)

    with monkeypatch.context() as patch:
        patch.setattr(cm, "check_width", record)
        for name, samples in runs.items():
            try:
                drive(samples, lanes, log2n)
            except cm.WidthError as error:
                pytest.fail(f"{name}: {error}")
    return widest


# Helper at the edges of every width
@pytest.mark.parametrize("quantity", sorted(cm.WIDTHS))
def test_width_edges(quantity):
    bits, signed = cm.WIDTHS[quantity]
    low, high = (-(1 << (bits - 1)), (1 << (bits - 1)) - 1) if signed else (0, (1 << bits) - 1)
    cm.check_width(quantity, low, high)
    for outside in (low - 1, high + 1):
        with pytest.raises(cm.WidthError) as caught:
            cm.check_width(quantity, outside)
        assert caught.value.quantity == quantity


# Widest window of pair mode
def test_widths_hold_at_the_extremes(monkeypatch):
    count = (1 << WIDEST_LOG2N) * PAIR_LANES + PAIR_LANES
    widest = record_widths(monkeypatch, patterns(PAIR_LANES, count), PAIR_LANES, WIDEST_LOG2N)

    missed = sorted(set(cm.WIDTHS) - set(widest))
    assert not missed, f"never checked: {missed}"
    for quantity, (bits, value) in sorted(widest.items()):
        print(f"{quantity:28} {bits:3} of {cm.WIDTHS[quantity][0]:3} bits  {value}")


# Each check sees its own value
@pytest.mark.parametrize("lanes", [4, PAIR_LANES])
def test_every_check_is_live(monkeypatch, lanes):
    log2n = 10
    runs = patterns(lanes, (1 << log2n) * lanes + lanes)
    widest = record_widths(monkeypatch, runs, lanes, log2n)
    assert set(widest) == set(cm.WIDTHS)

    # One bit below the widest value seen must trip that quantity and no other
    failures = []
    for quantity, (bits, value) in sorted(widest.items()):
        signed = cm.WIDTHS[quantity][1]
        if bits < 2:
            failures.append(f"{quantity} reached only {bits} bits ({value})")
            continue
        caught = None
        with monkeypatch.context() as patch:
            patch.setitem(cm.WIDTHS, quantity, (bits - 1, signed))
            for samples in runs.values():
                try:
                    drive(samples, lanes, log2n)
                except cm.WidthError as error:
                    caught = error
                    break
        if caught is None or caught.quantity != quantity:
            failures.append(f"{quantity} at {bits - 1} bits gave {caught}")
    assert not failures, "; ".join(failures)
