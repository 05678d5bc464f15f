"""Hardware plan of the model rule: one partner lag per bandwidth window, in floating point and bit-exact."""

import copy

import numpy as np

try:
    from . import bandwidth, bandwidth_estimate, bandwidth_study, cal_model
except ImportError:
    import bandwidth
    import bandwidth_estimate
    import bandwidth_study
    import cal_model

DEGREE = bandwidth_estimate.FIT_DEGREE

# A mode steps once its squared gain, summed over the windows since its last step, reaches
# (1/256)^2. The target input's weaker mode gives about three times that over one window of every
# product lag, while a weak input sums its numerators over several windows before it steps.
STEP_GAIN = 1 / 256


def product_lags(lanes):
    """Lags whose per-sub-ADC products the rule needs, lag 1 coming from the adjacent window."""
    return tuple(m for m in bandwidth_estimate.product_lags(lanes) if m != 1)


def set_lags(lanes):
    """Lags that only feed the set's correlations."""
    return tuple(m for m in range(2, DEGREE + 1) if m not in product_lags(lanes))


def lag_schedule(lanes, count):
    """Partner lag of each of the first count bandwidth windows after a restart.

    One pass over the set lags fills their correlations, and then every cycle runs the product
    lags followed by the next set lag in turn.
    """
    fill = list(set_lags(lanes))
    cycle = []
    for lag in set_lags(lanes):
        cycle += list(product_lags(lanes)) + [lag]
    lags = fill + cycle * (count // len(cycle) + 1)
    return lags[:count]


def lag_window(samples, log2n, lanes, lag):
    """SQ_k and the tapered lag product R_k(lag) of one window that starts on sub-ADC 0, exact."""
    count = 1 << log2n
    span = count * lanes
    y = np.asarray(samples, dtype=np.int64)
    block = y[:span].reshape(count, lanes)
    weighted = (cal_model.taper_weights(log2n)[:, None] * block + 32768) >> 16
    square = (weighted * block).sum(axis=0)
    product = (weighted * y[lag : span + lag].reshape(count, lanes)).sum(axis=0)
    return [int(v) for v in square], [int(v) for v in product]


class TimedRule:
    """The model rule fed one lag per window, in floating point.

    The adjacent window gives rho_1 and X_k(1). A bandwidth window of lag m refreshes rho_m, and
    when m is a product lag it forms X_k(m) and makes the update with that lag's residual alone.
    No update is made until every lag up to DEGREE has a value. The gate sums the squared mode
    gains of every product lag as each lag's own update last found them. A mode that passes adds
    its numerator and squared gain to its sums, and it steps on the summed numerator once the
    summed gain reaches STEP_GAIN.
    """

    def __init__(self, lanes, table=None, step_gain=STEP_GAIN):
        self.lanes = lanes
        self.step_gain = step_gain
        self.table = bandwidth_estimate.weight_table(lanes) if table is None else table
        self.rho = np.zeros(DEGREE + 1)
        self.rho[0] = 1.0
        self.valid = np.zeros(DEGREE + 1, dtype=bool)
        self.valid[0] = True
        self.lag_one = None
        self.gate_parts = {}
        self.summed_gain = np.zeros(lanes // 2)
        self.summed_numerator = np.zeros(lanes // 2, dtype=complex)

    def adjacent(self, square, product):
        self.rho[1] = sum(product) / sum(square)
        self.valid[1] = True
        self.lag_one = bandwidth_estimate.lag_statistics({0: square, 1: product})[1]

    def window(self, lag, square, product, taps):
        """Numerator of every mode, or None when this window makes no step."""
        self.rho[lag] = sum(product) / sum(square)
        self.valid[lag] = True
        if lag not in product_lags(self.lanes) or not self.valid.all() or self.lag_one is None:
            return None
        x = bandwidth_estimate.lag_statistics({0: square, lag: product})[lag]
        return self.numerator(lag, x, taps)

    def numerator(self, lag, x, taps):
        lanes = self.lanes
        means = bandwidth_estimate.spectral_means(self.rho, self.table, lanes)
        rows = bandwidth_estimate.skew_free(bandwidth_estimate.lag_terms(self.rho, lanes, means), means, lanes)
        y = means["w", 1] * x - means["w", lag] * sum(np.roll(self.lag_one, -i) for i in range(lag))
        real_taps = np.asarray(taps, dtype=float) / (1 << bandwidth.TAP_FRAC)
        residual = y - (rows[lag]["u"] / bandwidth_estimate.TAP_PER_BANDWIDTH + rows[lag]["s"]) @ real_taps
        modes = np.arange(1, lanes // 2 + 1)
        phase = np.exp(-2j * np.pi * np.outer(np.arange(lanes), modes) / lanes)
        own = bandwidth_estimate.mode_terms(rows, lanes, "u")[sorted(rows).index(lag)]
        self.gate_parts[lag] = np.abs(own) ** 2
        passed = np.sqrt(sum(self.gate_parts.values())) >= bandwidth_estimate.MODE_GAIN_THRESHOLD
        self.summed_gain += np.where(passed, np.abs(own) ** 2, 0)
        self.summed_numerator += np.where(passed, np.conj(own) * (residual @ phase), 0)

        # Mode L/2 is real, and its imaginary part would only carry rounding noise into the signs
        self.summed_numerator[-1] = self.summed_numerator[-1].real
        due = self.summed_gain >= self.step_gain**2
        numerator = np.where(due, self.summed_numerator, 0)
        self.summed_gain[due] = 0
        self.summed_numerator[due] = 0
        return numerator


def step_direction(numerator, lanes):
    """D_k of the model rule, with the rounding of the cosines and sines taken out.

    The hardware sums exact constants, so a D_k that cancels is exactly zero and its tap holds.
    Every D_k that does not cancel is at least 0.1 away from zero.
    """
    return np.round(bandwidth_estimate.mode_direction(numerator, lanes), 9) + 0.0


class TimedRun(bandwidth_estimate.ModelRun):
    """The closed-loop prototype with one partner lag per bandwidth window.

    A bandwidth window follows an adjacent window only once the gain and skew loops of every
    running set are at their last gear, and its step lands after the window that follows it.

    rule is a factory taking the number of sub-ADCs, so the floating-point and the bit-exact rule
    run on the same inputs. wait_for_gears=False runs bandwidth windows from the start, as the
    first form of the plan did.
    """

    def __init__(self, study, rule=TimedRule, wait_for_gears=True):
        super().__init__(study)
        self.wait_for_gears = wait_for_gears
        self.rules = [rule(self.lanes) for _ in self.adcs]
        self.bandwidth_windows = 0
        self.pending = [None] * len(self.adcs)
        step = self.seq.step

        def step_and_keep(stats):
            self.window_stats = stats
            return step(stats)

        self.seq.step = step_and_keep

    def run_window(self):
        result = super().run_window()
        for channel, stats in enumerate(self.window_stats):
            if stats is not None and stats.kind == cal_model.ADJACENT and self.study.loop.enabled:
                self.rules[channel].adjacent(stats.square, stats.product)

        # The step of a bandwidth window is offered in the count cycle of the window after it
        for channel, direction in enumerate(self.pending):
            if direction is not None:
                self.step_taps(channel, direction)
        self.pending = [None] * len(self.adcs)
        return result

    def set_amplitudes(self, amplitudes):
        """Tone amplitudes in LSB, in the order of the study's tones."""
        self.scenario.amplitude = amplitudes[0]
        for adc in self.adcs:
            for tone, amplitude in zip(adc.tones[1:], amplitudes[1:]):
                tone.amplitude = amplitude

    def last_gears(self):
        """Every running set has its gain and skew loops at the last gear."""
        sets = [ref for channel, ref in enumerate(self.seq.sets) if self.seq.running[channel]]
        return not self.wait_for_gears or all(ref.gear["gain"] == cal_model.LAST_GEAR and ref.gear["skew"] == cal_model.LAST_GEAR for ref in sets)

    def run(self):
        while self.total_windows < self.study.windows:
            result = self.run_window()
            self.total_windows += 1
            more = self.total_windows < self.study.windows
            if result.kind == cal_model.ADJACENT and self.study.loop.enabled and more and self.last_gears():
                self.lag2_window()
        return self

    def lag2_window(self):
        log2n = self.scenario.config.log2n
        count = 1 << log2n
        span = count * self.lanes
        start = self._next_marker(self.cycle * self.lanes)
        lag = lag_schedule(self.lanes, self.bandwidth_windows + 1)[-1]
        for channel, ref in enumerate(self.seq.sets):
            if not self.seq.running[channel]:
                continue
            y, over = self._samples(channel, start, span + self.lanes + DEGREE, self.scenario.amplitude)
            stats, _, _ = self.gated_stats(ref, y, over)
            if stats is None:
                continue
            square, product = lag_window(y, log2n, self.lanes, lag)
            numerator = self.rules[channel].window(lag, square, product, self.taps[channel])
            if numerator is not None:
                self.pending[channel] = [float(v) for v in step_direction(numerator, self.lanes)]
        self.bandwidth_windows += 1
        self.cycle += count + bandwidth_study.cal_study.STATS_LATENCY + bandwidth_study.cal_study.UPDATE_LATENCY
        self.total_windows += 1


# Bit-exact form

MULT_A_BITS = 20
MULT_B_BITS = 27
MULT_LATENCY = 4
ADD_LATENCY = 5
UPDATE_CYCLES = bandwidth_study.cal_study.UPDATE_LATENCY

RHO_FRAC = 17  # rho_j, held to 19 bits signed
RHO_BITS = 19
ROW_FRAC = 24  # fitted rows, 27 bits signed
WEIGHT_FRAC = 17  # A_1 and A_m on the 20-bit port
TERM_FRAC = 23  # spectral means and lag terms
X_FRAC = 26  # normalised X_k(m)
TAP_DFT_FRAC = 4
RECIP_SHIFT = 34
SEED_BITS = 7
POWER_BITS = 16
SKIP_BITS = 15  # a set with a smaller power total is left out of the window
C_BITS = 18
GATE_SHIFT = 7  # g_m(v) >> 7 on both ports of the gate's squares

SPREAD_FRAC = 8  # CAL_TAP_CTRL.SPREAD

INVERSE_KAPPA_FRAC = 12
INVERSE_KAPPA = round((1 << INVERSE_KAPPA_FRAC) / bandwidth_estimate.TAP_PER_BANDWIDTH)
HALF_ROOT_FRAC = 19
HALF_ROOT = round((1 << HALF_ROOT_FRAC) * np.sqrt(0.5))


def row_keys(lanes):
    keys = ["c"]
    for m in bandwidth_estimate.product_lags(lanes):
        keys += [("c", m), ("d", m), ("w", m)]
    return keys


def row_constants(lanes):
    """The fitted rows as integers of ROW_FRAC fraction bits, in the order of row_keys()."""
    table = bandwidth_estimate.weight_table(lanes)
    rows = [[int(v) for v in np.round(table[key] * (1 << ROW_FRAC))] for key in row_keys(lanes)]
    assert all(abs(v) < 1 << (MULT_B_BITS - 1) for row in rows for v in row)
    return rows


def reciprocal_seeds():
    """floor(2^RECIP_SHIFT / p) at the middle of each of the 128 intervals of the 16-bit p."""
    step = 1 << (POWER_BITS - 1 - SEED_BITS)
    return [(1 << RECIP_SHIFT) // ((1 << (POWER_BITS - 1)) + index * step + step // 2) for index in range(1 << SEED_BITS)]


SEEDS = reciprocal_seeds()


def hold(value, bits):
    limit = 1 << (bits - 1)
    return min(max(value, -limit), limit - 1)


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value << -shift


def chunks(bits, port):
    return 1 if bits <= port else 1 + -(-(bits - port) // (port - 1))


class Arith:
    """Operations on the shared multiplier and adder, kept as a graph for the schedule.

    Every product of a wider operand is split into port-sized pieces, one issue each, and an
    adder operation joins them. after names the operations whose results an operation reads.
    """

    def __init__(self):
        self.nodes = []
        self.multiplies = 0
        self.additions = 0

    def _node(self, unit, count, after):
        preds = set()
        for item in after if isinstance(after, (tuple, list, set)) else (after,):
            if isinstance(item, (tuple, list, set)):
                preds |= set(item)
            elif item:
                preds.add(item)
        self.nodes.append((unit, count, tuple(preds)))
        return len(self.nodes)

    def multiply(self, a, a_bits, b, b_bits, after=()):
        assert -(1 << (a_bits - 1)) <= a < 1 << (a_bits - 1) and -(1 << (b_bits - 1)) <= b < 1 << (b_bits - 1), (a, a_bits, b, b_bits)
        if a_bits > b_bits:
            a_bits, b_bits = b_bits, a_bits
        count = chunks(a_bits, MULT_A_BITS) * chunks(b_bits, MULT_B_BITS)
        self.multiplies += count
        node = self._node("mult", count, after)
        if count > 1:
            node = self.add(count, node)
        return a * b, node

    def add(self, terms, after=()):
        """A sum of terms operands, two per adder operation after the first three."""
        count = max(1, -(-(terms - 1) // 2))
        self.additions += count
        return self._node("add", count, after)

    def schedule(self):
        """Cycles from the start of the update to the last result, by list scheduling.

        Each cycle every unit issues the ready operation with the longest path still behind it.
        """
        latency = {"mult": MULT_LATENCY, "add": ADD_LATENCY}
        size = len(self.nodes)
        later = [[] for _ in range(size)]
        for index, (_, _, preds) in enumerate(self.nodes):
            for pred in preds:
                later[pred - 1].append(index)
        tail = [0] * size
        for index in reversed(range(size)):
            unit, count, _ = self.nodes[index]
            tail[index] = count - 1 + latency[unit] + max((tail[j] for j in later[index]), default=0)
        done = [None] * size
        free = {"mult": 0, "add": 0}
        waiting = set(range(size))
        cycle = 0
        while waiting:
            for unit in free:
                if free[unit] > cycle:
                    continue
                ready = [i for i in waiting if self.nodes[i][0] == unit and all(done[p - 1] is not None and done[p - 1] <= cycle for p in self.nodes[i][2])]
                if ready:
                    pick = max(ready, key=lambda i: tail[i])
                    count = self.nodes[pick][1]
                    free[unit] = cycle + count
                    done[pick] = cycle + count - 1 + latency[unit]
                    waiting.remove(pick)
            cycle += 1
        return max(done, default=0)


class Unscheduled:
    """Stands in for Arith where only the values are wanted."""

    def multiply(self, a, a_bits, b, b_bits, after=()):
        return a * b, ()

    def add(self, terms, after=()):
        return ()


def reciprocal(p, arith=None):
    """floor((2^34 - 1) / p) for a 16-bit p with its top bit set, by two Newton steps and a correction.

    Each step takes d = 2^34 - p q and then q + (q d) >> 34. The 128 seeds are good to 2^-8, so d fits
    the 27-bit port, and the correction moves q by at most two.
    """
    arith = Unscheduled() if arith is None else arith
    seeds = SEEDS
    q = seeds[(p >> (POWER_BITS - 1 - SEED_BITS)) & ((1 << SEED_BITS) - 1)]
    ready = ()
    for _ in range(2):
        product, ready = arith.multiply(p, POWER_BITS + 1, q, MULT_A_BITS, ready)
        d = (1 << RECIP_SHIFT) - product
        ready = arith.add(2, ready)
        correction, ready = arith.multiply(q, MULT_A_BITS, d, MULT_B_BITS, ready)
        q = q + (correction >> RECIP_SHIFT)
        ready = arith.add(2, ready)
    product, ready = arith.multiply(p, POWER_BITS + 1, q, MULT_A_BITS, ready)
    rest = (1 << RECIP_SHIFT) - 1 - product
    ready = arith.add(2, ready)
    for _ in range(2):
        if rest < 0:
            q, rest = q - 1, rest + p
        elif rest >= p:
            q, rest = q + 1, rest - p
        ready = arith.add(2, ready)
    assert 0 <= rest < p
    return q, ready


def mode_constants(lanes):
    """z^j = e^(2 pi i v j / L) of every mode v and power j, as 2 cos and 2 sin rounded.

    A pair of two ones (either sign) stands for a multiple of 1/sqrt(2).
    """
    table = {}
    for v in range(1, lanes // 2 + 1):
        for j in range(lanes):
            angle = 2 * np.pi * v * j / lanes
            table[v, j] = (int(np.round(np.cos(angle) * 2)), int(np.round(np.sin(angle) * 2)))
    return table


class FixedRule:
    """The time-multiplexed rule in integers, with the widths and roundings that the hardware uses.

    Every product is exact. Shifts round by adding half first, except the floors that form t_k and
    the gate's operands. The means are exact sums of row times rho, moved by row times the change
    of rho whenever a window refreshes one rho_j. arith counts the operations of the latest window
    and schedules them.
    """

    def __init__(self, lanes, step_gain=STEP_GAIN):
        self.lanes = lanes
        self.step_gain = step_gain
        self.log2_lanes = lanes.bit_length() - 1
        self.keys = row_keys(lanes)
        self.rows = row_constants(lanes)
        self.rho = [0] * (DEGREE + 1)
        self.rho[0] = 1 << RHO_FRAC
        self.valid = [False] * (DEGREE + 1)
        self.valid[0] = True
        self.means = [row[0] << RHO_FRAC for row in self.rows]
        self.lag_one = None
        self.constants = mode_constants(lanes)
        self.arith = Arith()
        self.holds = 0
        self.gate_parts = {}
        self.summed_gain = [0] * (lanes // 2)
        self.summed_numerator = [[0, 0] for _ in range(lanes // 2)]
        self.due = [False] * (lanes // 2)
        self.sigma = None

    def _hold(self, value, bits):
        held = hold(value, bits)
        self.holds += held != value
        return held

    # Per window

    def _normalise(self, lag, square, product, ready):
        """rho_lag and x_k(lag) = L X_k / (2 C_0^2), with X_k as the skew rule forms it."""
        arith = self.arith
        lanes = self.lanes
        total = sum(square)
        ready = arith.add(lanes, ready)
        shift = max(total.bit_length() - POWER_BITS, 0)
        p = total >> shift
        c = self._hold(sum(product) >> shift, C_BITS)
        q, ready_q = reciprocal(p, arith)
        rho, ready_rho = arith.multiply(c, C_BITS, q, MULT_A_BITS, (ready, ready_q))
        rho = self._hold(round_shift(rho, RECIP_SHIFT - RHO_FRAC), RHO_BITS)
        ready_rho = arith.add(2, ready_rho)
        x = []
        self.x_ready = []
        for k in range(lanes if lag == 1 or lag in product_lags(lanes) else 0):
            pair = square[k] + square[(k + lag) % lanes]
            first, ready_k = arith.multiply(2 * p, POWER_BITS + 2, product[k], 52, ready)
            second, ready_k = arith.multiply(c, C_BITS, pair, 53, ready)
            ready_k = arith.add(3, ready_k)
            t = self._hold((first - second) >> (shift + 4), MULT_B_BITS)
            v, ready_k = arith.multiply(t, MULT_B_BITS, q, MULT_A_BITS, (ready_k, ready_q))
            v = round_shift(v, 19)
            value, ready_k = arith.multiply(v, MULT_B_BITS, q, MULT_A_BITS, arith.add(2, ready_k))
            x.append(self._hold(round_shift(value, 20 - self.log2_lanes), MULT_B_BITS))
            self.x_ready.append(arith.add(2, ready_k))
        return rho, x, ready_rho

    def _refresh(self, lag, rho, ready):
        change = rho - self.rho[lag]
        ready = self.arith.add(2, ready)
        nodes = []
        for index, row in enumerate(self.rows):
            product, done = self.arith.multiply(change, RHO_BITS + 1, row[lag], MULT_B_BITS, ready)
            self.means[index] += product
            nodes.append(self.arith.add(2, done))
        self.rho[lag] = rho
        self.valid[lag] = True
        return tuple(nodes)

    def adjacent(self, square, product):
        """The adjacent window's share, run in its own update: rho_1 and x_k(1).

        A set whose power total is below 2^SKIP_BITS gives nothing to the rule in that window.
        """
        if sum(square) < 1 << SKIP_BITS:
            return
        self.arith = Arith()
        rho, self.lag_one, ready = self._normalise(1, square, product, ())
        self._refresh(1, rho, ready)

    def window(self, lag, square, product, taps, arith=None, spread=None):
        """Signs of every mode's numerator (a complex array of -1, 0, +1), or None without a step.

        arith lets two sets share one schedule, as the two sets of a group share the arithmetic.
        With spread (CAL_TAP_CTRL.SPREAD) given, the rule takes its spread gate from the stored
        rho_1 and rho_2, and a window that fails it returns None and leaves the sums alone. due
        names the modes that reached the step bound in this window.
        """
        if sum(square) < 1 << SKIP_BITS:
            return None
        self.arith = Arith() if arith is None else arith
        self.due = [False] * (self.lanes // 2)
        rho, x, ready = self._normalise(lag, square, product, ())
        means_ready = self._refresh(lag, rho, ready)
        if lag not in product_lags(self.lanes) or not all(self.valid) or self.lag_one is None:
            return None
        if spread is not None and not self.spread_open(spread):
            return None
        return self._numerator(lag, x, taps, means_ready)

    def spread_open(self, spread):
        """sigma = rho_2 - 2 rho_1^2 + 1 in Q1.17 against SPREAD / 256."""
        self.sigma = self.rho[2] - ((2 * self.rho[1] ** 2 + (1 << 16)) >> 17) + (1 << RHO_FRAC)
        return self.sigma > spread << (RHO_FRAC - SPREAD_FRAC)

    # Update

    def _mean(self, key, frac, bits):
        return self._hold(round_shift(self.means[self.keys.index(key)], ROW_FRAC + RHO_FRAC - frac), bits)

    def _turn(self, value, v, power, ready):
        """value z^power for a complex value (re, im), with 1/sqrt(2) by the multiplier."""
        cos2, sin2 = self.constants[v, power % self.lanes]
        re, im = value
        if abs(cos2) == 2 or abs(sin2) == 2:
            return (cos2 * re - sin2 * im) // 2, (sin2 * re + cos2 * im) // 2, ready
        parts = []
        for part in (cos2 * re - sin2 * im, sin2 * re + cos2 * im):
            product, done = self.arith.multiply(HALF_ROOT, MULT_A_BITS, self._hold(part, MULT_B_BITS), MULT_B_BITS, ready)
            parts.append(round_shift(product, HALF_ROOT_FRAC))
        return parts[0], parts[1], self.arith.add(2, done)

    def _chain(self, value, v, lag, ready):
        """sum over i < lag of value z^i."""
        re = im = 0
        for i in range(lag):
            a, b, ready = self._turn(value, v, i, ready)
            re, im = re + a, im + b
        return (self._hold(re, MULT_B_BITS), self._hold(im, MULT_B_BITS)), ready

    def _scale(self, weight, value, ready):
        """weight (WEIGHT_FRAC, 20 bits) times a complex value, kept at the value's own fraction."""
        out = []
        for part in value:
            product, done = self.arith.multiply(weight, MULT_A_BITS, self._hold(part, MULT_B_BITS), MULT_B_BITS, ready)
            out.append(round_shift(product, WEIGHT_FRAC))
        return (out[0], out[1]), self.arith.add(2, done)

    def _dft(self, values, v, ready):
        """sum over k of values[k] z^-k, split into even and odd k so that one turn serves all."""
        halves = []
        for start in (0, 1):
            re = im = 0
            for i, value in enumerate(values[start::2]):
                a, b, _ = self._turn((value, 0), v, -2 * i, ready)
                re, im = re + a, im + b
            halves.append((self._hold(re, MULT_B_BITS), self._hold(im, MULT_B_BITS)))
        a, b, ready = self._turn(halves[1], v, -1, self.arith.add(len(values) // 2, ready))
        re, im = halves[0][0] + a, halves[0][1] + b
        return (self._hold(re, MULT_B_BITS), self._hold(im, MULT_B_BITS)), self.arith.add(2, ready)

    def _spread(self, m, v, term_sum, term_difference, ready):
        """term_sum (1 + z^m) + term_difference (1 - z^m)."""
        a, b, ready = self._turn((term_sum - term_difference, 0), v, m, ready)
        return (self._hold(term_sum + term_difference + a, MULT_B_BITS), self._hold(b, MULT_B_BITS)), ready

    def _numerator(self, lag, x, taps, ready):
        lanes = self.lanes
        arith = self.arith
        rho = self.rho
        c0 = self._mean("c", TERM_FRAC, MULT_B_BITS)
        a1 = self._mean(("w", 1), WEIGHT_FRAC, MULT_A_BITS)

        # Lag terms
        first_term = len(arith.nodes) + 1
        gain, delay, tap = {}, {}, {}
        for m in (1, lag):
            product, done = arith.multiply(rho[m], RHO_BITS, c0, MULT_B_BITS, ready)
            gain[m] = self._hold(self._mean(("c", m), TERM_FRAC, MULT_B_BITS) - round_shift(product, RHO_FRAC), MULT_B_BITS)
            delay[m] = self._mean(("d", m), TERM_FRAC, MULT_B_BITS)
            curve, done = arith.multiply(rho[m], RHO_BITS, (1 << RHO_FRAC) - rho[1], RHO_BITS + 1, ready)
            inner = (((rho[m] << 1) - rho[m + 1] - rho[abs(m - 1)]) << RHO_FRAC) - (curve << 1)
            tap[m] = self._hold(-round_shift(inner, 2 * RHO_FRAC - TERM_FRAC), MULT_B_BITS)
            arith.add(4, done)
        ready = tuple(range(first_term, len(arith.nodes) + 1))

        # Mode gains of this lag, kept for the gate
        widths, widths_squared = {}, []
        am = self._mean(("w", lag), WEIGHT_FRAC, MULT_A_BITS)
        for v in range(1, lanes // 2 + 1):
            one, at = self._spread(1, v, gain[1], delay[1], ready)
            own, at = self._spread(lag, v, gain[lag], delay[lag], at)
            chain, at = self._chain(one, v, lag, at)
            left, at = self._scale(a1, own, at)
            right, at = self._scale(am, chain, at)
            widths[v] = (self._hold(left[0] - right[0], MULT_B_BITS), self._hold(left[1] - right[1], MULT_B_BITS))
            total = 0
            for part in widths[v]:
                small = self._hold(part >> GATE_SHIFT, MULT_A_BITS)
                square, at = arith.multiply(small, MULT_A_BITS, small, MULT_A_BITS, at)
                total += square
            widths_squared.append(total)
            arith.add(3, at)
        self.gate_parts[lag] = widths_squared
        gate = [sum(lag_parts[v] for lag_parts in self.gate_parts.values()) for v in range(lanes // 2)]

        # Residual of this lag and its numerator
        threshold = 1 << (2 * (TERM_FRAC - GATE_SHIFT) - 2 * 10)
        step_bound = round(self.step_gain**2 * (1 << 2 * (TERM_FRAC - GATE_SHIFT)))
        signs = np.zeros(lanes // 2, dtype=complex)
        for v in range(1, lanes // 2 + 1):
            own, at = self._dft(x, v, self.x_ready)
            first, at = self._dft(self.lag_one, v, at)
            chain, at = self._chain(first, v, lag, at)
            left, at = self._scale(a1, own, at)
            right, at = self._scale(am, chain, at)
            measured = (left[0] - right[0], left[1] - right[1])

            own_tap, at = self._scale(a1, (tap[lag], 0), at)
            own_tap, at = self._spread(lag, v, own_tap[0], 0, at)
            one_tap, at = self._spread(1, v, tap[1], 0, at)
            one_tap, at = self._chain(one_tap, v, lag, at)
            one_tap, at = self._scale(am, one_tap, at)
            s, at = self._dft([int(value) << TAP_DFT_FRAC for value in taps], v, at)

            # (g / kappa + h) s at X_FRAC
            g = widths[v]
            combined = []
            for part in range(2):
                scaled, done = arith.multiply(INVERSE_KAPPA, MULT_A_BITS, g[part], MULT_B_BITS, at)
                combined.append(self._hold(round_shift(scaled, INVERSE_KAPPA_FRAC) + own_tap[part] - one_tap[part], MULT_B_BITS))
            at = arith.add(3, done)
            terms = []
            for i, j in ((0, 0), (1, 1), (0, 1), (1, 0)):
                product, done = arith.multiply(self._hold(s[j], MULT_A_BITS), MULT_A_BITS, combined[i], MULT_B_BITS, at)
                terms.append(product)
            at = arith.add(2, done)
            shift = TERM_FRAC + TAP_DFT_FRAC + bandwidth.TAP_FRAC - X_FRAC
            residual = [
                self._hold(measured[0] - round_shift(terms[0] - terms[1], shift), MULT_B_BITS),
                self._hold(measured[1] - round_shift(terms[2] + terms[3], shift), MULT_B_BITS),
            ]
            at = arith.add(3, at)

            # Only the signs of conj(g) times the residual are used
            parts = []
            for i, j in ((0, 0), (1, 1), (0, 1), (1, 0)):
                small = self._hold(g[i] >> GATE_SHIFT, MULT_A_BITS)
                product, done = arith.multiply(small, MULT_A_BITS, residual[j], MULT_B_BITS, at)
                parts.append(product)
            arith.add(2, done)
            if gate[v - 1] >= threshold:
                self.summed_gain[v - 1] += widths_squared[v - 1]
                self.summed_numerator[v - 1][0] += parts[0] + parts[1]
                self.summed_numerator[v - 1][1] += parts[2] - parts[3]
                arith.add(3, done)
            if self.summed_gain[v - 1] >= step_bound:
                self.due[v - 1] = True
                re, im = self.summed_numerator[v - 1]
                signs[v - 1] = cal_model.sign(re) + 1j * cal_model.sign(im)
                self.summed_gain[v - 1] = 0
                self.summed_numerator[v - 1] = [0, 0]
        return signs


# cos and sin of j eighths of a turn as (a, b), worth a + b / sqrt(2)
EIGHTH_COS = ((1, 0), (0, 1), (0, 0), (0, -1), (-1, 0), (0, -1), (0, 0), (0, 1))
EIGHTH_SIN = ((0, 0), (0, 1), (1, 0), (0, 1), (0, 0), (0, -1), (-1, 0), (0, -1))


def root_sign(a, b):
    """Sign of a + b / sqrt(2) for integers a and b."""
    if a * b >= 0:
        return cal_model.sign(a + b)
    return cal_model.sign(a) if 2 * a * a > b * b else cal_model.sign(b)


def step_signs(signs, lanes):
    """sign(D_k) of every sub-ADC, from the signs of each mode's summed numerator, in integers.

    D_k = sum over v of sign(re_v) cos(2 pi k v / L) - sign(im_v) sin(2 pi k v / L). For L = 8
    the cosines and sines are multiples of 1 / sqrt(2), so D_k is a + b / sqrt(2) and never
    cancels unless a and b both do.
    """
    if 8 % lanes:
        raise ValueError("the tap step is defined for 2, 4 or 8 sub-ADCs")
    directions = []
    for k in range(lanes):
        a = b = 0
        for v, value in enumerate(signs, 1):
            eighth = (k * v % lanes) * (8 // lanes)
            re, im = int(np.real(value)), int(np.imag(value))
            a += re * EIGHTH_COS[eighth][0] - im * EIGHTH_SIN[eighth][0]
            b += re * EIGHTH_COS[eighth][1] - im * EIGHTH_SIN[eighth][1]
        directions.append(root_sign(a, b))
    return directions


def operation_counts(lanes, seed=5):
    """Multiplies, adder operations and scheduled cycles of one set's share of the adjacent window,
    a set-lag window and a product-lag window, and cycles of a product-lag window for both sets of
    a group on one schedule, on random statistics."""
    rng = np.random.default_rng(seed)
    rules = [FixedRule(lanes), FixedRule(lanes)]
    power = 1 << 44

    def stats(lag):
        square = [int(v) for v in power * (1 + 0.01 * rng.standard_normal(lanes))]
        product = [int(v) for v in power * (0.3 + 0.01 * rng.standard_normal(lanes)) / (1 + lag)]
        return square, product

    counts = {}
    for rule in rules:
        rule.adjacent(*stats(1))
        counts["adjacent"] = rule.arith
        for lag in set_lags(lanes) + product_lags(lanes):
            rule.window(lag, *stats(lag), [0] * lanes)
            if lag == set_lags(lanes)[0]:
                counts["set lag"] = rule.arith
    lag = product_lags(lanes)[0]
    square, product = stats(lag)
    alone = copy.deepcopy(rules[0])
    alone.window(lag, square, product, [3] * lanes)
    counts["product lag"] = alone.arith
    shared = Arith()
    for rule in rules:
        rule.window(lag, square, product, [3] * lanes, shared)
    result = {name: (arith.multiplies, arith.additions, arith.schedule()) for name, arith in counts.items()}
    result["product lag, both sets"] = (shared.multiplies, shared.additions, shared.schedule())
    return result


ROWS_FILE = "bandwidth_rows.txt"


def rows_text():
    lines = [f"# Fitted rows of the model rule, times 2^{ROW_FRAC}, written by bandwidth_plan.py"]
    for lanes in (4, 8):
        for key, row in zip(row_keys(lanes), row_constants(lanes)):
            name = key if isinstance(key, str) else f"{key[0]}{key[1]}"
            lines.append(f"{lanes} {name} " + " ".join(str(v) for v in row))
    lines.append("# Reciprocal seeds, floor(2^34 / p) at the middle of each interval of p")
    lines.append("seed " + " ".join(str(v) for v in reciprocal_seeds()))
    return "\n".join(lines) + "\n"


if __name__ == "__main__":
    import pathlib

    (pathlib.Path(__file__).parent / ROWS_FILE).write_text(rows_text())
