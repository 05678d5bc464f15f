"""Candidate statistics for the bandwidth loop, in expected values and in closed loop."""

import numpy as np
from scipy.optimize import brentq

try:
    from . import bandwidth, bandwidth_study, cal_model
except ImportError:
    import bandwidth
    import bandwidth_study
    import cal_model


def set_correlations(channel, tones, lags=(1, 2, 3)):
    """rho_m of the whole set, the mean lag-m product over the mean square."""
    products, _ = bandwidth.lag_products(channel, tones, (0,) + tuple(lags))
    means = products.mean(axis=1)
    return means[1:] / means[0]


def tilt_leverage(rho1, rho2, rho3):
    """Tap term of the lag-2 weighting once the gain term is taken out, from the set's own lags.

    The tap moves the gain of its sub-ADC by -2 s (1 - cos w). Against the lag-2 weighting cos 2w,
    with the part that the gain loop levels taken out, that leaves
    mean(cos 2w (1 - cos w)) - mean(cos 2w) mean(1 - cos w) over the power spectrum.
    """
    return rho1 * rho2 - (rho1 + rho3) / 2


def regressor_products(channel, tones):
    """E[y_k[n] * d[n]] per sub-ADC, with d[n] = y[n-1] - 2 y[n] + y[n+1] in sample order.

    Sub-ADC k's earlier neighbour is k-1 and its later one k+1, so the product is the sum of the
    two lag-1 products that contain k, less twice its square.
    """
    products, _ = bandwidth.lag_products(channel, tones, (0, 1))
    square, adjacent = products
    return np.roll(adjacent, 1) + adjacent - 2 * square


def image_gradient(channel, tones):
    """d/ds_k of the summed image power of the tones, per sub-ADC (LSB^2 per unit of s).

    This is the direction an LMS loop with the ideal signal would take. It needs E_k - mean(E),
    which no window can form.
    """
    fractions = np.array([f for _, f in tones])
    amplitudes = np.array([a for a, _ in tones])
    frequency = fractions * channel.rate
    args = (frequency, channel.rate, channel.bandwidths, channel.gains, channel.skews)
    response = bandwidth.effective_response(*args, channel.taps)
    step = 1e-7
    gradient = np.zeros(channel.lanes)
    error = response - response.mean(axis=1, keepdims=True)
    for k in range(channel.lanes):
        taps = channel.taps.copy()
        taps[k] += step
        slope = (bandwidth.effective_response(*args, taps)[:, k] - response[:, k]) / step
        gradient[k] = (amplitudes**2 * (np.conj(error[:, k]) * slope).real).sum()
    return gradient


def held_tap_balance(channel, tones, taps):
    """Gains and delays where the gain and skew loops settle with the taps held at the given codes."""
    held = bandwidth.Channel(channel.lanes, channel.rate, channel.offsets, channel.gains, channel.skews, channel.bandwidths, np.asarray(taps, dtype=float) / (1 << bandwidth.TAP_FRAC))
    return bandwidth.balance(held, tones, tap=False)


def regressor_spread(channel, tones):
    """Largest departure of E[y_k d_k] from its set mean, as a fraction of the mean square."""
    products = regressor_products(channel, tones)
    power = bandwidth.lag_products(channel, tones, (0,))[0][0].mean()
    return np.abs(products - products.mean()).max() / power


# Closed loops

class RuleRun(bandwidth_study.BandwidthRun):
    """The lag-2 prototype with the tap statistic chosen by rule.

    "regressor" replaces the lag-2 statistic by D_k = NB_k - 2 SQ_k, where NB_k sums
    u_k[n] (y[n-1] + y[n+1]). That window needs the taper weight and two products, like the
    adjacent window. s_k rises while D_k is below the set mean, the LMS direction for a wide
    sub-ADC. "input sign" keeps TILT_k and takes the sign of its tap term from the window's own
    rho1, rho2 and rho3. "estimate" levels TILT_k against the terms that the input and the assumed
    front end predict, see estimate_values(). rho3 and rho4 are taken from plain products of the
    window's samples, where hardware would need windows of their own.
    """

    def __init__(self, study, rule="regressor"):
        super().__init__(study)
        self.rule = rule
        self.directions = []

    def lag2_window(self):
        log2n = self.scenario.config.log2n
        count = 1 << log2n
        start = self._next_marker(self.cycle * self.lanes)
        for channel, ref in enumerate(self.seq.sets):
            if not self.seq.running[channel]:
                continue

            # One sample ahead of the window for the earlier neighbour, lanes after it for the products
            y, over = self._samples(channel, start - 1, count * self.lanes + self.lanes + 1, self.scenario.amplitude)
            window, flags = y[1:], over[1:]
            stats, rho1, rho2 = self.gated_stats(ref, window, flags)
            if stats is None:
                continue
            if self.rule == "regressor":
                self.step_taps(channel, [-value for value in regressor_stats(y, log2n, self.lanes)])
            elif self.rule == "estimate":
                span = count * self.lanes
                plain = window[: span + 4].astype(float)
                power = float(plain[:span] @ plain[:span])
                rho = [1.0, rho1, rho2] + [float(plain[:span] @ plain[lag : span + lag]) / power for lag in (3, 4)]
                self.step_taps(channel, [float(value) for value in estimate_values(stats, rho, self.taps[channel])])
            else:
                span = count * self.lanes
                plain = window[: span + 3].astype(float)
                rho3 = float(plain[:span] @ plain[3 : span + 3]) / float(plain[:span] @ plain[:span])
                direction = cal_model.sign(tilt_leverage(rho1, rho2, rho3))
                self.directions.append(direction)
                self.step_taps(channel, [direction * value for value in tilt_values(stats, self.lanes)])
        self.cycle += count + bandwidth_study.cal_study.STATS_LATENCY + bandwidth_study.cal_study.UPDATE_LATENCY
        self.total_windows += 1


# Front-end shape for the estimate
NOMINAL_BANDWIDTH = bandwidth.TARGET_CORNER[0]  # multiple of fs
TAP_PER_BANDWIDTH = 31 / (1 << bandwidth.TAP_FRAC) / 0.01  # ideal s_k per unit of relative bandwidth


def shape_terms(degree=2, points=200):
    """Cosine series p_m of the gain change per unit bandwidth, (f/B)^2 / (1 + (f/B)^2), over the band."""
    w = 2 * np.pi * np.linspace(bandwidth.BAND[0], bandwidth.BAND[1], points)
    ratio = w / (2 * np.pi) / NOMINAL_BANDWIDTH
    basis = np.stack([np.cos(m * w) for m in range(degree + 1)], axis=1)
    return np.linalg.lstsq(basis, ratio**2 / (1 + ratio**2), rcond=None)[0]


def leverages(rho, terms=None):
    """Bandwidth and tap terms of TILT_k / 4P from the set's rho0 .. rho4.

    A gain change a(f) of one sub-ADC moves TILT_k / 4P by mean(cos 2w a) - rho2 mean(a) over the
    power spectrum. The tap gives a(f) = -2 s (1 - cos w), and a bandwidth change u gives about
    u sum p_m cos(m w).
    """
    terms = shape_terms() if terms is None else terms
    tap = -2 * tilt_leverage(rho[1], rho[2], rho[3])
    width = sum(p * ((rho[m + 2] + rho[abs(m - 2)]) / 2 - rho[2] * rho[m]) for m, p in enumerate(terms))
    return width, tap


def estimate_values(stats, rho, taps):
    """Values that the estimate rule levels, sign(width) (TILT_k / 4P - (tap + width / kappa) s_k).

    They are level where s_k = kappa times the bandwidth error that TILT_k shows, with kappa the
    ideal tap per unit bandwidth. The divisions are in floating point, and a form without a
    divider is not worked out. Only the small build is meant, where k-2 and k+2 are one sub-ADC.
    """
    square = np.asarray(stats.square, dtype=float)
    product = np.asarray(stats.product, dtype=float)
    power = square.mean()
    spacing = 2 * power * product - product.mean() * (square + np.roll(square, -2))
    tilt = (np.roll(spacing, 2) + spacing) / (2 * power)
    width, tap = leverages(rho)
    real_taps = np.asarray(taps, dtype=float) / (1 << bandwidth.TAP_FRAC)
    return np.sign(width) * (tilt / (4 * power) - (tap + width / TAP_PER_BANDWIDTH) * real_taps)


def tilt_values(stats, lanes):
    """TILT_k of a lag-2 window as the prototype forms it, before the division by 2P."""
    shift = max(sum(stats.square).bit_length() - 16, 0)
    p = sum(stats.square) >> shift
    c = sum(stats.product) >> shift
    spacing = [2 * p * stats.product[j] - c * (stats.square[j] + stats.square[(j + 2) % lanes]) for j in range(lanes)]
    return [spacing[(k - 2) % lanes] + spacing[k] for k in range(lanes)]


def regressor_stats(samples, log2n, lanes):
    """D_k = NB_k - 2 SQ_k of the regressor window, in sub-ADC order.

    samples starts one sample before the window, which starts on sub-ADC 0.
    """
    count = 1 << log2n
    span = count * lanes
    y = np.asarray(samples, dtype=np.int64)
    block = y[1 : span + 1].reshape(count, lanes)
    neighbours = (y[0:span] + y[2 : span + 2]).reshape(count, lanes)
    weighted = (cal_model.taper_weights(log2n)[:, None] * block + 32768) >> 16
    return [int(v) for v in (weighted * neighbours - 2 * weighted * block).sum(axis=0)]


# Balances in expected values

def tap_balance(channel, tones, value, bracket=(-400, 400)):
    """Tap code of the wide sub-ADCs where value(channel at the gain and skew balance) is zero.

    value returns one number per sub-ADC, and its alternating part is the one the tap moves.
    """
    pattern = np.where(np.arange(channel.lanes) % 2 == 1, 1, -1)

    def level(code):
        return (value(held_tap_balance(channel, tones, code * pattern)) * pattern).mean()

    return brentq(level, *bracket, xtol=0.05)


def image_gradient_value(tones):
    return lambda channel: image_gradient(channel, tones)


def lag_value(tones, lag):
    """Lag product of each sub-ADC less rho times its square, over the mean square."""

    def value(channel):
        square, product = bandwidth.lag_products(channel, tones, (0, lag))[0]
        power = square.mean()
        return (product - product.mean() / power * square) / power

    return value


def images_with_tap(channel, tones, code):
    pattern = np.where(np.arange(channel.lanes) % 2 == 1, 1, -1)
    return bandwidth.tone_images(held_tap_balance(channel, tones, code * pattern), tones).max()


def weighting_lines(channel, tones, probe=100):
    """Alternating parts of the lag-2 and lag-4 values at the gain and skew balance, as a + b s.

    Both are linear in the tap code s to first order, so one probe gives the lines.
    """
    pattern = np.where(np.arange(channel.lanes) % 2 == 1, 1, -1)
    lines = []
    for lag in (2, 4):
        value = lag_value(tones, lag)
        at = [(value(held_tap_balance(channel, tones, code * pattern)) * pattern).mean() for code in (0, probe)]
        lines.append((at[0], (at[1] - at[0]) / probe))
    return lines


def weighted_balance(lines, angle):
    """Tap code where cos(angle) times the lag-2 value plus sin(angle) times the lag-4 value is zero."""
    (a2, b2), (a4, b4) = lines
    x2, x4 = np.cos(angle), np.sin(angle)
    return float(np.clip(-(x2 * a2 + x4 * a4) / (x2 * b2 + x4 * b4), bandwidth.TAP_MIN, bandwidth.TAP_MAX))
