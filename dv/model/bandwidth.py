"""Bandwidth mismatch: the symmetric tap, its lag-2 window and the ideal reach of the corrector."""

from dataclasses import dataclass

import numpy as np
from scipy.optimize import least_squares

try:
    from . import analog, cal_model
except ImportError:
    import analog
    import cal_model

# Tap coefficient, s_k = code / 2^18
TAP_MIN = -2048
TAP_MAX = 2047
TAP_FRAC = 18

# Gain folded into the tap, h_k = round(g_k * s_k / 2^14)
FOLD_SHIFT = 14

# Target input and band
BAND = (0.02, 0.48)
TARGET_CORNER = (2.0, 0.01)
RECORD_CORNER = (1.5, 0.02)
MULTI_TONES = (0.0325, 0.0975, 0.1771, 0.2424, 0.3083, 0.3832, 0.48)
PEAK = 1825.0  # -1 dBFS, LSB
FIT_POINTS = 93


def folded_tap(gain, tap):
    """h = (g * s + 2^13) >>> 14, formed once per coefficient set."""
    gain = np.asarray(gain, dtype=np.int64)
    tap = np.asarray(tap, dtype=np.int64)
    return (gain * tap + (1 << (FOLD_SHIFT - 1))) >> FOLD_SHIFT


def beat_links(flags, lanes):
    """Per-sample link to the next sample, from one continuity flag per beat.

    flags[b] is set when beat b follows beat b - 1 in the same run. Samples inside a beat are
    always linked, and the last sample of the last beat has no known successor.
    """
    flags = np.asarray(flags, dtype=bool)
    links = np.ones((len(flags), lanes), dtype=bool)
    links[:-1, -1] = flags[1:]
    links[-1, -1] = False
    return links.reshape(-1)


def second_difference(codes, links=None):
    """x[n-1] - 2 x[n] + x[n+1], zero wherever a neighbour is not a sample of the same run."""
    x = np.asarray(codes, dtype=np.int64)
    links = np.ones(len(x), dtype=bool) if links is None else np.asarray(links, dtype=bool).copy()
    links[-1] = False
    whole = links & np.roll(links, 1)
    whole[0] = False
    difference = np.zeros(len(x), dtype=np.int64)
    difference[1:-1] = x[:-2] - 2 * x[1:-1] + x[2:]
    return np.where(whole, difference, 0)


def correct_tap(codes, offset, gain, tap, links=None):
    """z = sat16((((4x - o) * g << 2) + h * d + 2^13) >>> 14) in sample order.

    offset, gain and tap hold each sample's own coefficient set (scalars or one value per
    sample). With tap = 0 this is exactly cal_model.correct.
    """
    x = np.asarray(codes, dtype=np.int64)
    gain = np.asarray(gain, dtype=np.int64)
    folded = folded_tap(gain, tap)
    plain = (4 * x - np.asarray(offset, dtype=np.int64)) * gain
    value = ((plain << 2) + folded * second_difference(x, links) + (1 << 13)) >> 14
    return np.clip(value, cal_model.OUT_MIN, cal_model.OUT_MAX)


# Lag-2 window

@dataclass
class Lag2Stats:
    log2n: int
    ovr: list
    total: list
    square: list
    product: list


def lag2_stats(samples, ovr, start, log2n, lanes):
    """SUM_k, SQ_k and L2_k of the lag-2 window, laid out like cal_model.window_stats.

    L2_k pairs the weighted sample u_k[n] with the sample two places later in sample order, so
    the window reads two samples past its end.
    """
    count = 1 << log2n
    span = count * lanes
    y = np.asarray(samples, dtype=np.int64)
    if start + span + lanes > len(y):
        raise ValueError("window runs past the samples")
    flags = np.asarray(ovr, dtype=np.int64)[start : start + span].reshape(count, lanes)
    block = y[start : start + span].reshape(count, lanes)
    later = y[start + 2 : start + span + 2].reshape(count, lanes)
    order = np.argsort((start + np.arange(lanes)) % lanes)
    flags, block, later = flags[:, order], block[:, order], later[:, order]
    weighted = (cal_model.taper_weights(log2n)[:, None] * block + 32768) >> 16
    return Lag2Stats(
        log2n=log2n,
        ovr=[int(v) for v in flags.sum(axis=0)],
        total=[int(v) for v in weighted.sum(axis=0)],
        square=[int(v) for v in (weighted * block).sum(axis=0)],
        product=[int(v) for v in (weighted * later).sum(axis=0)],
    )


# Bandwidth patterns

def bandwidth_pattern(kind, lanes, rate, corner=TARGET_CORNER, seed=0):
    """B_k in Hz around corner[0] * rate, alternating (odd sub-ADCs wide) or uniform random."""
    centre, mismatch = corner
    if kind == "alternating":
        spread = np.where(np.arange(lanes) % 2 == 1, mismatch, -mismatch)
    elif kind == "random":
        spread = np.random.default_rng(seed).uniform(-mismatch, mismatch, lanes)
    else:
        spread = np.zeros(lanes)
    return centre * rate * (1 + spread)


# Effective response and images

def effective_response(frequency, rate, bandwidths, gains, delays, taps):
    """Complex response E_k(f) of every sub-ADC after gain, delay and tap, shape (F, L).

    The tap reads the neighbours through their own front ends and delays, as the corrector does.
    frequency is in Hz, delays in seconds and taps as real values (code / 2^18).
    """
    f = np.asarray(frequency, dtype=float)[:, None]
    step = 2 * np.pi * f / rate
    seen = analog.front_end(f, bandwidths) * np.exp(1j * 2 * np.pi * f * np.asarray(delays))
    before = np.roll(seen, 1, axis=1) * np.exp(-1j * step)
    after = np.roll(seen, -1, axis=1) * np.exp(1j * step)
    taps = np.asarray(taps, dtype=float)
    return np.asarray(gains) * (seen + taps * (before - 2 * seen + after))


def image_levels(response):
    """Image level in dBc of every tone and image number m = 1 .. L-1, shape (F, L-1)."""
    spectrum = np.fft.fft(response, axis=1)
    return 20 * np.log10(np.abs(spectrum[:, 1:]) / np.abs(spectrum[:, :1]) + 1e-300)


@dataclass
class Fit:
    gains: np.ndarray
    delays: np.ndarray
    taps: np.ndarray
    worst: float  # worst image over the band, dBc
    frequency: float  # where it is, fraction of the rate


def ideal_fit(rate, bandwidths, tap=True, band=BAND, points=FIT_POINTS, quantize=False):
    """Least-squares gain, delay and (optionally) tap per sub-ADC that minimise the images."""
    lanes = len(bandwidths)
    frequency = np.linspace(band[0], band[1], points) * rate

    def unpack(p):
        gains = 1 + p[:lanes]
        delays = p[lanes : 2 * lanes] / rate
        # Only the differences of the taps shape the images, so their mean is held at zero
        taps = p[2 * lanes :] - p[2 * lanes :].mean() if tap else np.zeros(lanes)
        return gains, delays, taps

    def residual(p):
        spectrum = np.fft.fft(effective_response(frequency, rate, bandwidths, *unpack(p)), axis=1)
        ratio = spectrum[:, 1:] / spectrum[:, :1]
        gauge = [p[:lanes].mean(), p[lanes : 2 * lanes].mean()] + ([p[2 * lanes :].mean()] if tap else [])
        return np.concatenate([ratio.real.ravel(), ratio.imag.ravel(), np.asarray(gauge)])

    start = np.zeros(3 * lanes if tap else 2 * lanes)
    result = least_squares(residual, start, method="lm", x_scale=1e-3, xtol=1e-12, ftol=1e-12, gtol=1e-12)
    gains, delays, taps = unpack(result.x)
    if quantize:
        taps = np.clip(np.round(taps * (1 << TAP_FRAC)), TAP_MIN, TAP_MAX) / (1 << TAP_FRAC)
    levels = image_levels(effective_response(frequency, rate, bandwidths, gains, delays, taps))
    worst = np.unravel_index(np.argmax(levels), levels.shape)
    return Fit(gains, delays, taps, float(levels[worst]), float(frequency[worst[0]] / rate))


# Expected statistics

STATISTICS = ("SUM", "ALT", "SQ", "ADJ", "DSQ", "SSQ", "PS", "L2", "TILT")
PARAMETERS = ("offset", "gain", "skew", "bandwidth", "tap")
UNITS = {"offset": 1.0, "gain": 0.01, "skew": 1e-12, "bandwidth": 0.01, "tap": 16 / (1 << TAP_FRAC)}


@dataclass
class Channel:
    """Errors of one reference set, around which the statistics are expanded."""

    lanes: int
    rate: float
    offsets: np.ndarray
    gains: np.ndarray
    skews: np.ndarray
    bandwidths: np.ndarray
    taps: np.ndarray

    @classmethod
    def nominal(cls, lanes, rate, corner=TARGET_CORNER):
        return cls(lanes, rate, np.zeros(lanes), np.ones(lanes), np.zeros(lanes), np.full(lanes, corner[0] * rate), np.zeros(lanes))

    def moved(self, parameter, index, amount):
        channel = Channel(self.lanes, self.rate, *(getattr(self, name).copy() for name in ("offsets", "gains", "skews", "bandwidths", "taps")))
        if parameter == "offset":
            channel.offsets[index] += amount
        elif parameter == "gain":
            channel.gains[index] *= 1 + amount
        elif parameter == "skew":
            channel.skews[index] += amount
        elif parameter == "bandwidth":
            channel.bandwidths[index] *= 1 + amount
        else:
            channel.taps[index] += amount
        return channel


def lag_products(channel, tones, lags):
    """Mean of y_k[n] * y(k + lag)[n] over time for every sub-ADC k, shape (lags, L).

    tones holds (amplitude, fraction of the rate) pairs. Each tone reaches the output through
    E_k(f), and the offsets pass through the tap like the samples do.
    """
    lanes = channel.lanes
    fractions = np.array([f for _, f in tones])
    amplitudes = np.array([a for a, _ in tones])
    response = effective_response(fractions * channel.rate, channel.rate, channel.bandwidths, channel.gains, channel.skews, channel.taps)
    level = channel.gains * (channel.offsets + channel.taps * (np.roll(channel.offsets, 1) - 2 * channel.offsets + np.roll(channel.offsets, -1)))
    table = np.zeros((len(lags), lanes))
    for row, lag in enumerate(lags):
        partner = np.roll(response, -lag, axis=1)
        turn = np.exp(-1j * 2 * np.pi * fractions * lag)[:, None]
        table[row] = (amplitudes[:, None] ** 2 / 2 * (response * np.conj(partner) * turn).real).sum(axis=0)
        table[row] += level * np.roll(level, -lag)
    return table, level


def expected_statistics(channel, tones):
    """Per-sample expected value of every statistic of every sub-ADC, as a dict of arrays."""
    lanes = channel.lanes
    products, level = lag_products(channel, tones, (0, 1, 2, lanes))
    square, adjacent, lag2, same = products
    power = square.mean()
    lag2_mean = lag2.mean()
    spacing = 2 * power * lag2 - lag2_mean * (square + np.roll(square, -2))
    return {
        "SUM": level,
        "ALT": np.zeros(lanes),
        "SQ": square,
        "ADJ": adjacent,
        "DSQ": 2 * square - 2 * same,
        "SSQ": 2 * square + 2 * same,
        "PS": 2 * level,
        "L2": lag2,
        "TILT": (np.roll(spacing, 2) + spacing) / (2 * power),
    }


def sensitivity(channel, tones, relative=(0, 1, 2, 3), step=1e-3):
    """Change of each statistic of sub-ADC k per unit error of sub-ADC k + j, from central differences.

    Linear statistics are in LSB, quadratic ones as a fraction of the mean power SQ. The table is
    averaged over k, which only matters away from the nominal channel.
    """
    lanes = channel.lanes
    power = expected_statistics(channel, tones)["SQ"].mean()
    table = {name: {parameter: np.zeros(len(relative)) for parameter in PARAMETERS} for name in STATISTICS}
    for parameter in PARAMETERS:
        amount = UNITS[parameter] * step
        for index in range(lanes):
            up = expected_statistics(channel.moved(parameter, index, amount), tones)
            down = expected_statistics(channel.moved(parameter, index, -amount), tones)
            for name in STATISTICS:
                slope = (up[name] - down[name]) / (2 * step)
                if name not in ("SUM", "ALT", "PS"):
                    slope = slope / power
                for column, j in enumerate(relative):
                    table[name][parameter][column] += slope[(index - j) % lanes] / lanes
    return table


def spread(channel, tones):
    """rho2 - (2 rho1^2 - 1) of the set, zero for one tone."""
    products, _ = lag_products(channel, tones, (0, 1, 2))
    square, adjacent, lag2 = products.mean(axis=1)
    return lag2 / square - 2 * (adjacent / square) ** 2 + 1


def multi_tone(fractions=MULTI_TONES, peak=PEAK):
    """Equal tones whose amplitudes add up to the peak."""
    return [(peak / len(fractions), f) for f in fractions]


def balance(channel, tones, tap=True):
    """Gains, delays and taps at which every loop's statistic equals its set mean.

    This is where sign-sign loops settle without dither: SQ_k equal (gain), the skew rule's
    spacings equal (trims) and TILT_k equal (tap). Components that no statistic sees keep the
    starting value, which a small pull towards it enforces.
    """
    lanes = channel.lanes

    def unpack(p):
        moved = Channel(lanes, channel.rate, channel.offsets, channel.gains * (1 + p[:lanes]), channel.skews + p[lanes : 2 * lanes] / channel.rate, channel.bandwidths, channel.taps.copy())
        if tap:
            moved.taps = channel.taps + p[2 * lanes :] / (1 << TAP_FRAC)
        return moved

    def residual(p):
        moved = unpack(p)
        products, _ = lag_products(moved, tones, (0, 1))
        square, adjacent = products
        power = square.mean()
        spacing = 2 * power * adjacent - adjacent.mean() * (square + np.roll(square, -1))
        parts = [square / power - 1, (spacing - spacing.mean()) / power**2]
        if tap:
            mismatch = expected_statistics(moved, tones)["TILT"]
            parts.append((mismatch - mismatch.mean()) * 1e2)
            parts.append(1e-6 * p[2 * lanes :])
        gauge = [p[:lanes].mean(), p[lanes : 2 * lanes].mean()] + ([p[2 * lanes :].mean() * 1e-3] if tap else [])
        return np.concatenate(parts + [np.asarray(gauge)])

    start = np.zeros(3 * lanes if tap else 2 * lanes)
    result = least_squares(residual, start, x_scale=np.concatenate([np.full(2 * lanes, 1e-3)] + ([np.full(lanes, 10.0)] if tap else [])), xtol=1e-13, ftol=1e-13, gtol=1e-13)
    return unpack(result.x)


def tone_images(channel, tones):
    """Worst image in dBc of each tone."""
    fractions = np.array([f for _, f in tones])
    response = effective_response(fractions * channel.rate, channel.rate, channel.bandwidths, channel.gains, channel.skews, channel.taps)
    return image_levels(response).max(axis=1)


def alias_free(fractions, lanes, margin=0.03):
    """True when no tone sits on another tone's image or near a band centre.

    Each sub-ADC sees a tone at f as its alias |L f| folded into 0 .. 1/2 of its own rate, and a
    tone on another's image has the same alias. Such a pair looks like a mismatch to every loop.
    """
    aliases = [min(lanes * f % 1, 1 - lanes * f % 1) for f in fractions]
    gaps = [abs(a - b) for index, a in enumerate(aliases) for b in aliases[index + 1 :]]
    return min(aliases) > margin and max(aliases) < 0.5 - margin and min(gaps, default=1) > margin


def random_spectra(count, lanes=4, seed=7):
    """count alias-free sets of five to seven tones in the band, on a fixed seed."""
    rng = np.random.default_rng(seed)
    found = []
    while len(found) < count:
        fractions = tuple(float(f) for f in np.round(np.sort(rng.uniform(BAND[0], BAND[1], rng.integers(5, 8))), 4))
        if alias_free(fractions, lanes):
            found.append(fractions)
    return found
