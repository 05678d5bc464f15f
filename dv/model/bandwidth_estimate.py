"""Bandwidth error estimated from the lag products through a single-pole front-end model."""

import numpy as np

try:
    from . import bandwidth, bandwidth_rules, bandwidth_study, cal_model
except ImportError:
    import bandwidth
    import bandwidth_rules
    import bandwidth_study
    import cal_model

NOMINAL_BANDWIDTH = bandwidth.TARGET_CORNER[0]  # multiple of fs, the register B
TAP_PER_BANDWIDTH = bandwidth_rules.TAP_PER_BANDWIDTH  # kappa, ideal s_k per unit of relative bandwidth
FIT_POINTS = 240

# The delay's weighting w sin(m w) has a kink at fs/2, so its cosine series needs many terms
FIT_DEGREE = 12

# Modes with less gain than this are held, which every single tone falls under
MODE_GAIN_THRESHOLD = 1 / 1024


def product_lags(lanes):
    """Lags of the per-sub-ADC products, lag 4 only where it pairs a sub-ADC with itself."""
    return (1, 2, 3, 4) if lanes == 4 else (1, 2, 3)


def shapes(w, nominal=NOMINAL_BANDWIDTH):
    """Gain and phase change per unit of relative bandwidth of a single pole, at w = 2 pi f / fs."""
    x = w / (2 * np.pi * nominal)
    return x**2 / (1 + x**2), x / (1 + x**2)


def cosine_fit(values, w, degree):
    basis = np.stack([np.cos(j * w) for j in range(degree + 1)], axis=1)
    return np.linalg.lstsq(basis, values, rcond=None)[0]


def weight_table(lanes, nominal=NOMINAL_BANDWIDTH, degree=FIT_DEGREE):
    """Cosine series of every weighting the terms need, fitted over the band.

    Each row turns the set's correlations rho_0 .. rho_D into one spectral mean, for example
    mean(cos(m w) c(w)) = row . rho.
    """
    lags = product_lags(lanes)
    w = 2 * np.pi * np.linspace(bandwidth.BAND[0], bandwidth.BAND[1], FIT_POINTS)
    gain, phase = shapes(w, nominal)
    table = {"c": cosine_fit(gain, w, degree)}
    for m in lags:
        table["c", m] = cosine_fit(np.cos(m * w) * gain, w, degree)
        table["d", m] = cosine_fit(np.sin(m * w) * phase, w, degree)
        table["w", m] = cosine_fit(np.sin(m * w) * w, w, degree)
    return table


def spectral_means(rho, table=None, lanes=4, tones=None, nominal=NOMINAL_BANDWIDTH):
    """Means over the power spectrum that the terms need, from the fitted rows or, given tones, exactly."""
    lags = product_lags(lanes)
    if tones is not None:
        w = 2 * np.pi * np.array([f for _, f in tones])
        gain, phase = shapes(w, nominal)

        # The set's own correlations are taken after the front end
        power = np.array([a for a, _ in tones]) ** 2 / (1 + (w / (2 * np.pi * nominal)) ** 2)
        power = power / power.sum()
        means = {"c": power @ gain}
        for m in lags:
            means["c", m] = power @ (np.cos(m * w) * gain)
            means["d", m] = power @ (np.sin(m * w) * phase)
            means["w", m] = power @ (np.sin(m * w) * w)
        return means
    rho = np.asarray(rho, dtype=float)
    return {key: float(row @ rho[: len(row)]) for key, row in table.items()}


def shift(lanes, m):
    """(S^m u)_k = u_(k+m)."""
    return np.roll(np.eye(lanes), m, axis=1)


def lag_terms(rho, lanes, means):
    """First-order terms of X_k(m) / 2P^2 for every product lag, as matrices on u, s and the delays.

    X_k(m) = 2P R_k(m) - C_m (R_k(0) + R_(k+m)(0)) has no gain term. A sub-ADC's gain changes by
    u c(w) - 2 s (1 - cos w) and its phase by u d(w) + tau w, with tau in samples.
    """
    terms = {}
    eye = np.eye(lanes)
    for m in product_lags(lanes):
        later = shift(lanes, m)
        gain = means["c", m] - rho[m] * means["c"]
        tap = -2 * (rho[m] - (rho[m + 1] + rho[abs(m - 1)]) / 2 - rho[m] * (1 - rho[1]))
        terms[m] = {
            "u": gain * (eye + later) + means["d", m] * (eye - later),
            "s": tap * (eye + later),
            "tau": means["w", m] * (eye - later),
        }
    return terms


def skew_free(terms, means, lanes):
    """Matrices of Y_k(m) = A_1 X_k(m) - A_m sum over i < m of X_(k+i)(1), where A_m = mean(w sin mw).

    The delays cancel, so Y depends on u and s alone. Y_k(1) is zero.
    """
    a1 = means["w", 1]
    rows = {}
    for m in terms:
        if m == 1:
            continue
        chain = sum(shift(lanes, i) for i in range(m))
        am = means["w", m]
        rows[m] = {key: a1 * terms[m][key] - am * chain @ terms[1][key] for key in ("u", "s", "tau")}
    return rows


def lag_statistics(products):
    """X_k(m) / 2P^2 from the per-sub-ADC lag products R_k(m), products[m] over k."""
    square = np.asarray(products[0], dtype=float)
    power = square.mean()
    x = {}
    for m in products:
        if m == 0:
            continue
        product = np.asarray(products[m], dtype=float)
        x[m] = (2 * power * product - product.mean() * (square + np.roll(square, -m))) / (2 * power**2)
    return x


def combine(x, means, lanes):
    """Y_k(m) from X_k(m), the same combination as skew_free()."""
    a1 = means["w", 1]
    return {m: a1 * x[m] - means["w", m] * sum(np.roll(x[1], -i) for i in range(m)) for m in x if m != 1}


def centred(matrix):
    """Take out the common mode, which no image depends on."""
    lanes = len(matrix)
    return (np.eye(lanes) - np.full((lanes, lanes), 1 / lanes)) @ matrix


def stacked(rows, key):
    return np.concatenate([centred(rows[m][key]) for m in sorted(rows)])


def least_squares_estimate(products, rho, taps, lanes, means=None, table=None):
    """Relative bandwidth error of each sub-ADC from one set of lag products, mean taken out."""
    means = spectral_means(rho, weight_table(lanes) if table is None else table, lanes) if means is None else means
    rows = skew_free(lag_terms(rho, lanes, means), means, lanes)
    y = combine(lag_statistics(products), means, lanes)
    measured = np.concatenate([y[m] - y[m].mean() for m in sorted(y)]) - stacked(rows, "s") @ np.asarray(taps, dtype=float)
    estimate = np.linalg.lstsq(stacked(rows, "u"), measured, rcond=None)[0]
    return estimate - estimate.mean()


def expected_products(channel, tones, lanes):
    lags = (0,) + product_lags(lanes)
    table, _ = bandwidth.lag_products(channel, tones, lags)
    return dict(zip(lags, table))


def set_rho(channel, tones, degree):
    products, _ = bandwidth.lag_products(channel, tones, tuple(range(degree + 1)))
    means = products.mean(axis=1)
    return means / means[0]


def window_products(samples, log2n, lanes, lags):
    """Tapered lag products R_k(m) of one window that starts on sub-ADC 0, shape (lags, L).

    The window reads max(lags) samples past its end.
    """
    count = 1 << log2n
    span = count * lanes
    y = np.asarray(samples, dtype=np.int64)
    block = y[:span].reshape(count, lanes)
    weighted = (cal_model.taper_weights(log2n)[:, None] * block + 32768) >> 16
    return np.array([(weighted * y[m : span + m].reshape(count, lanes)).sum(axis=0) for m in lags], dtype=float)


def mode_terms(rows, lanes, key):
    """Eigenvalue of every lag's circulant matrix on each DFT mode of the sub-ADCs, shape (lags, modes)."""
    first = np.array([rows[m][key][0] for m in sorted(rows)])
    modes = np.arange(1, lanes // 2 + 1)
    return first @ np.exp(2j * np.pi * np.outer(np.arange(lanes), modes) / lanes)


def rule_values(products, rho, taps, lanes, table, kappa=TAP_PER_BANDWIDTH, threshold=MODE_GAIN_THRESHOLD):
    """Least-squares numerator of every mode of the sub-ADCs, and the gain of each mode.

    The residual Y - (G / kappa + H) s is taken mode by mode, and its numerator conj(G) . residual
    has the sign of the mode's error u - s / kappa. A mode whose gain is below the threshold gets
    a zero numerator, which holds it.
    """
    means = spectral_means(rho, table, lanes)
    rows = skew_free(lag_terms(rho, lanes, means), means, lanes)
    y = combine(lag_statistics(products), means, lanes)
    real_taps = np.asarray(taps, dtype=float) / (1 << bandwidth.TAP_FRAC)
    width = mode_terms(rows, lanes, "u")
    residual = np.array([y[m] - (rows[m]["u"] / kappa + rows[m]["s"]) @ real_taps for m in sorted(rows)])
    modes = np.arange(1, lanes // 2 + 1)
    phase = np.exp(-2j * np.pi * np.outer(np.arange(lanes), modes) / lanes)
    numerator = (np.conj(width) * (residual @ phase)).sum(axis=0)
    gains = np.sqrt((np.abs(width) ** 2).sum(axis=0))
    return np.where(gains < threshold, 0, numerator), gains


def mode_gains(rho, lanes, table):
    means = spectral_means(rho, table, lanes)
    rows = skew_free(lag_terms(rho, lanes, means), means, lanes)
    return np.sqrt((np.abs(mode_terms(rows, lanes, "u")) ** 2).sum(axis=0))


def mode_direction(numerator, lanes):
    """Step of every tap, the sum of each mode's sign along its own pattern.

    The mode at fs/2 is real, and the others step their cosine and sine parts apart.
    """
    modes = np.arange(1, lanes // 2 + 1)
    k = np.arange(lanes)[:, None]
    direction = np.sign(numerator.real) * np.cos(2 * np.pi * k * modes / lanes) - np.sign(numerator.imag) * np.sin(2 * np.pi * k * modes / lanes)
    return direction.sum(axis=1)


class ModelRun(bandwidth_rules.RuleRun):
    """The closed-loop prototype with the model rule.

    A bandwidth window takes the place of the lag-2 window after every adjacent window. It holds
    the tapered products of every sub-ADC at the lags of product_lags() and the set's products
    at lags up to FIT_DEGREE. The spread gate and the verdict hold the taps as before.
    """

    def __init__(self, study, threshold=MODE_GAIN_THRESHOLD, degree=FIT_DEGREE):
        super().__init__(study, "model")
        self.table = weight_table(self.lanes, degree=degree)
        self.degree = degree
        self.threshold = threshold
        self.gains = []

    def lag2_window(self):
        log2n = self.scenario.config.log2n
        count = 1 << log2n
        span = count * self.lanes
        start = self._next_marker(self.cycle * self.lanes)
        lags = (0,) + product_lags(self.lanes)
        for channel, ref in enumerate(self.seq.sets):
            if not self.seq.running[channel]:
                continue
            y, over = self._samples(channel, start, span + self.lanes + self.degree, self.scenario.amplitude)
            stats, _, _ = self.gated_stats(ref, y, over)
            if stats is None:
                continue
            table = window_products(y, log2n, self.lanes, range(self.degree + 1))
            rho = table.sum(axis=1) / table[0].sum()
            products = {m: table[m] for m in lags}
            numerator, gains = rule_values(products, rho, self.taps[channel], self.lanes, self.table, threshold=self.threshold)
            self.gains.append(gains)
            self.step_taps(channel, [float(v) for v in mode_direction(numerator, self.lanes)])
        self.cycle += count + bandwidth_study.cal_study.STATS_LATENCY + bandwidth_study.cal_study.UPDATE_LATENCY
        self.total_windows += 1


def response_products(response, tones, lags):
    """Mean lag products of every sub-ADC for given per-tone responses E_k(f), shape (lags, L)."""
    fractions = np.array([f for _, f in tones])
    amplitudes = np.array([a for a, _ in tones])
    table = np.zeros((len(lags), response.shape[1]))
    for row, lag in enumerate(lags):
        partner = np.roll(response, -lag, axis=1)
        turn = np.exp(-1j * 2 * np.pi * fractions * lag)[:, None]
        table[row] = (amplitudes[:, None] ** 2 / 2 * (response * np.conj(partner) * turn).real).sum(axis=0)
    return table
