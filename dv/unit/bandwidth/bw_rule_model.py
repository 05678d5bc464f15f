"""The bit-exact rule with the spread gate in front of the numerator, and statistics to feed it."""

import copy

import numpy as np

from model import bandwidth, bandwidth_plan

SPREAD_SHIFT = 9
GATE_W = 41
GAIN_W = 42
SUM_W = 64


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * index)
    return word


def unpack(word, width, count, is_signed=True):
    values = [(int(word) >> (width * index)) & ((1 << width) - 1) for index in range(count)]
    return [signed(value, width) for value in values] if is_signed else values


def sigma(rho):
    """sigma = rho_2 - (2 rho_1^2 - 1) in Q1.17, the square rounded by adding half."""
    return rho[2] - ((2 * rho[1] * rho[1] + (1 << 16)) >> 17) + (1 << 17)


def gate_lags(lanes):
    return bandwidth_plan.product_lags(lanes)


class GatedRule(bandwidth_plan.FixedRule):
    """FixedRule with the spread gate from the stored rho_1 and rho_2 before the numerator.

    Every call of the numerator keeps what the back half reads and the state before and after,
    so a testbench can drive the back half alone or check the whole rule engine.
    """

    def __init__(self, lanes, threshold=16):
        super().__init__(lanes)
        self.threshold = threshold
        self.captured = None

    def state(self):
        lags = gate_lags(self.lanes)
        parts = [list(self.gate_parts.get(lag, [0] * (self.lanes // 2))) for lag in lags]
        return {
            "gate_parts": parts,
            "summed_gain": list(self.summed_gain),
            "summed_numerator": [list(pair) for pair in self.summed_numerator],
        }

    def window(self, lag, square, product, taps, arith=None):
        self.captured = None
        return super().window(lag, square, product, taps, arith)

    def _numerator(self, lag, x, taps, ready):
        before = copy.deepcopy(self.state())
        capture = {
            "lag": lag,
            "rho": list(self.rho),
            "means": list(self.means),
            "x_now": list(x),
            "x_one": list(self.lag_one),
            "taps": [int(t) for t in taps],
            "before": before,
            "sigma": sigma(self.rho),
        }
        self.captured = capture
        if capture["sigma"] <= self.threshold << SPREAD_SHIFT:
            capture["gated"] = True
            capture["after"] = before
            capture["signs"] = None
            return None
        signs = super()._numerator(lag, x, taps, ready)
        capture["gated"] = False
        capture["after"] = copy.deepcopy(self.state())
        capture["signs"] = signs
        return signs


def step_of(signs, lanes):
    """Expected step of every tap, -1, 0 or +1, and whether any mode stepped."""
    if signs is None or not np.any(signs != 0):
        return [0] * lanes, False
    direction = bandwidth_plan.step_direction(signs, lanes)
    return [int(v) for v in np.sign(direction)], True


class Spectrum:
    """Expected window statistics of one reference set with bandwidth mismatch, with noise.

    The sums are scaled so that the set's SQ total lands near 2^power_bits.
    """

    def __init__(self, lanes, tones, rng, power_bits=40, noise=1e-4, mismatch=0.01):
        self.lanes = lanes
        self.rng = rng
        self.noise = noise
        channel = bandwidth.Channel.nominal(lanes, 1.0)
        channel.bandwidths = channel.bandwidths * (1 + rng.uniform(-mismatch, mismatch, lanes))
        channel.gains = channel.gains * (1 + rng.uniform(-0.002, 0.002, lanes))
        channel.skews = rng.uniform(-2e-3, 2e-3, lanes)
        self.table, _ = bandwidth.lag_products(channel, tones, range(bandwidth_plan.DEGREE + 2))
        self.scale = 2.0**power_bits / self.table[0].sum()

    def stats(self, lag):
        square = self.table[0] * self.scale * (1 + self.noise * self.rng.standard_normal(self.lanes))
        product = self.table[lag] * self.scale + self.noise * self.table[0] * self.scale * self.rng.standard_normal(self.lanes)
        return [int(v) for v in np.round(square)], [int(v) for v in np.round(product)]


def random_tones(rng, lanes, count=None):
    count = int(rng.integers(2, 8)) if count is None else count
    fractions = np.sort(rng.uniform(bandwidth.BAND[0], bandwidth.BAND[1], count))
    amplitudes = rng.uniform(200, 1800, count)
    return list(zip(amplitudes, fractions))


class Mixed:
    """Statistics from one of several sources, chosen at random for every window."""

    def __init__(self, sources, rng, weights=None):
        self.sources = sources
        self.rng = rng
        self.weights = weights

    def stats(self, lag):
        return self.sources[self.rng.choice(len(self.sources), p=self.weights)].stats(lag)


class Adversarial:
    """SQ_k between 2^30 and 2^40 and R_k up to 6 SQ_k in size, so that many values are held."""

    def __init__(self, lanes, rng):
        self.lanes = lanes
        self.rng = rng

    def stats(self, lag):
        square = [int(v) for v in self.rng.integers(1 << 30, 1 << 40, self.lanes)]
        product = [int(self.rng.uniform(-6, 6) * v) for v in square]
        return square, product
