"""Bit-exact model of the calibration: window statistics, qualifier and sign-sign LMS sequencer."""

from dataclasses import dataclass, field

import numpy as np

# Formats
OFFSET_MIN = -512
OFFSET_MAX = 511
GAIN_MAX = 65535
SKEW_STEP_MAX = 15  # skew gear steps above this act as this
STOP_BITS = 8  # leading bits of a gear-3 sum that the trim stop compares
STOP_HOLD_LIMIT = 16  # gear-3 updates a trim stays held before its stop state clears
GAIN_UNITY = 16384
OUT_MIN = -32768
OUT_MAX = 32767

# Taper table
TAPER_BITS = 10
TAPER_LEN = 1 << TAPER_BITS
TAPER_SCALE = 65535
BLACKMAN_HARRIS = (0.35875, 0.48829, 0.14128, 0.01168)

# Window kinds, in rotation order
QUAL = "qual"
SQUARES = "squares"
ADJACENT = "adjacent"
BANDWIDTH = "bandwidth"
ROTATION = (QUAL, SQUARES, ADJACENT)

# Sequencer states, as in CAL_STATUS.STATE
IDLE = 0
ACQUIRE = 1
TRACK = 2
HOLD = 3

# Group control state while windows run
RUN = 4

# Freeze reasons, as in CAL_STATUS.FREEZE_REASON
FREEZE_OVERLOAD = 1
FREEZE_POWER = 2
FREEZE_TONE = 4

# CAL_IRQ_STATUS bits
IRQ_CONVERGED = 0
IRQ_FREEZE_ON = 1
IRQ_FREEZE_OFF = 2
IRQ_TRIM_RANGE = 3
IRQ_TRIM_TIMEOUT = 4
IRQ_TAP_RANGE = 5

QUANTITIES = ("offset", "gain", "skew")
TAP = "tap"
LAST_GEAR = 3
LATE_WINDOWS = 512  # windows finished in ACQUIRE after which a set is late

# Tracking gap per window is (I - 1) * (2^w + extra) cycles
GAP_EXTRA = 512
TAP_GAP_EXTRA = 1536

# In-band level that freezes a squares window, 2^-17 of its tapered power
BAND_LOG2 = 17

# Drift level that freezes a squares window at w = 10, rising by 2^1 for every two steps
# of w, and the tapered power below which the drift test is not judged, 2^18 per sample
# of each sub-ADC (about -29 dBFS), see drift_content()
DRIFT_LOG2 = 28
DRIFT_FLOOR_LOG2 = 18

# Curvature term of the drift test. It is planned and not yet in the RTL, so CalConfig.drift_curvature
# is off by default. 2574877 / 32 is the taper's own mean of x^2 (sum TAPER x^2 / W10 = 80464.9065)
# to within 0.00025, its compare sits 2^26 above the ramp compare, and it is judged from 2^21 per sample.
CURVE_SHARE = 2574877
CURVE_LOG2 = 26
CURVE_FLOOR_LOG2 = 21


def taper_table():
    """Four-term Blackman-Harris taper, 1024 unsigned 16-bit words, symmetric about 511.5."""
    x = (np.arange(TAPER_LEN) + 0.5) / TAPER_LEN
    a0, a1, a2, a3 = BLACKMAN_HARRIS
    value = a0 - a1 * np.cos(2 * np.pi * x) + a2 * np.cos(4 * np.pi * x) - a3 * np.cos(6 * np.pi * x)
    return np.floor(value * TAPER_SCALE + 0.5).astype(np.int64)


TAPER = taper_table()


def taper_weights(log2n):
    """Weight of each of the 2^w samples of one sub-ADC in a window."""
    position = np.arange(1 << log2n, dtype=np.int64)
    return TAPER[position >> (log2n - TAPER_BITS)]


def taper_sum(log2n):
    """Sum of the weights of one sub-ADC over a window."""
    return int(TAPER.sum()) << (log2n - TAPER_BITS)


def correct(codes, offset, gain):
    """y = sat16(((4x - o) * g + 2^11) >>> 12), elementwise."""
    codes = np.asarray(codes, dtype=np.int64)
    value = ((4 * codes - np.asarray(offset, dtype=np.int64)) * np.asarray(gain, dtype=np.int64) + 2048) >> 12
    return np.clip(value, OUT_MIN, OUT_MAX)


def sign(value):
    return (value > 0) - (value < 0)


def leading(value):
    """value with every bit below its STOP_BITS leading bits cleared."""
    drop = max(value.bit_length() - STOP_BITS, 0)
    return value >> drop << drop


def deadband_sign(value, band):
    """Sign of value, zero when |value| <= band."""
    return sign(value) if abs(value) > band else 0


# Qualifier and update widths as (bits, signed), from the calibration Arithmetic widths table
WIDTHS = {
    "SUM_k": (36, True),
    "ALT_k": (36, True),
    "SQ_k": (50, False),
    "ADJ_k": (51, True),
    "DSQ_k": (52, False),
    "SSQ_k": (53, False),
    "PS_k": (37, True),
    "D": (56, False),
    "PS_k^2": (73, False),
    "PS_k^2 >> w": (53, False),
    "S": (57, False),
    "V": (57, False),
    "D + S": (57, False),
    "D + S - V": (58, True),
    "power test": (36, True),
    "m": (17, False),
    "m * (D + S)": (74, True),
    "m * (D + S - V)": (74, True),
    "(m * (D + S)) >> 17": (57, True),
    "(m * (D + S - V)) >> 17": (57, True),
    "tone test": (58, True),
    "SUM_k^2": (70, False),
    "ALT_k^2": (70, False),
    "M": (74, False),
    "B": (74, False),
    "sum SQ_k": (54, False),
    "W10 * (sum SQ_k mod 2^19)": (44, False),
    "R": (79, False),
    "R >> (26 - w)": (73, False),
    "K": (75, True),
    "band test": (76, True),
    "Lr * SUM_k": (40, True),
    "offset T": (40, True),
    "offset e_k": (41, True),
    "step * W10": (33, False),
    "offset band": (32, False),
    "gain T": (54, False),
    "Lr * SQ_k": (55, True),
    "gain e_k": (55, True),
    "step * T": (62, False),
    "gain band": (48, False),
    "sh": (6, False),
    "p": (16, False),
    "2p": (17, False),
    # The RTL holds c to 18 bits and the model does not, so only the width test checks it
    "c": (18, True),
    "sum ADJ_j": (55, True),
    "X_j": (70, True),
    "X": (74, True),
    "Lr * X_j": (74, True),
    "E_k": (77, True),
    "Lr * E_k": (81, True),
    "sum E_j": (80, True),
    "skew e_k": (80, True),
    "a_k": (84, True),
}


class WidthError(AssertionError):
    def __init__(self, quantity, value):
        bits, signed = WIDTHS[quantity]
        super().__init__(f"{quantity} = {value} does not fit {bits} bits {'signed' if signed else 'unsigned'}")
        self.quantity = quantity


def fits(value, bits, signed):
    if signed:
        return -(1 << (bits - 1)) <= value < 1 << (bits - 1)
    return 0 <= value < 1 << bits


def check_width(quantity, *values):
    """Raises WidthError unless every value fits the width of quantity."""
    # Raised rather than asserted, so the checks stay on under python -O
    bits, signed = WIDTHS[quantity]
    for value in values:
        if not fits(value, bits, signed):
            raise WidthError(quantity, value)


@dataclass
class WindowStats:
    """Results of one window for one reference set, indexed by sub-ADC."""

    kind: str
    log2n: int
    ovr: list
    total: list = field(default_factory=list)  # taper-weighted sum, squares and adjacent windows
    product: list = field(default_factory=list)  # weighted square, adjacent product or lag product
    square: list = field(default_factory=list)  # weighted square of the adjacent window
    alternating: list = field(default_factory=list)  # sum of (-1)^n u[n], squares window
    ramp: list = field(default_factory=list)  # running sum of u at the end of each taper step, summed
    curve: list = field(default_factory=list)  # RAMP at the end of each taper step, summed
    diff_sq: list = field(default_factory=list)  # qualifier window
    sum_sq: list = field(default_factory=list)
    pair_sum: list = field(default_factory=list)
    lag: int = 0  # partner lag of a bandwidth window


def window_stats(samples, ovr, start, log2n, lanes, kind, lag=0):
    """Statistics of the window that starts at channel sample start of a reference set.

    samples holds the corrected 16-bit samples of the set in sample order (channel order, or the
    merged order A0 B0 A1 B1 in pair mode), so sample t belongs to sub-ADC t mod lanes. The window
    covers lanes * 2^w samples, and products also read the lanes samples that follow it. A
    bandwidth window pairs each weighted sample with the sample lag places later, so it reads lag
    samples past its end.
    """
    count = 1 << log2n
    span = count * lanes
    y = np.asarray(samples, dtype=np.int64)
    if start + span + (lag if kind == BANDWIDTH else lanes) > len(y):
        raise ValueError("window runs past the samples")
    flags = np.asarray(ovr, dtype=np.int64)[start : start + span].reshape(count, lanes)
    block = y[start : start + span].reshape(count, lanes)

    # Columns in sub-ADC order
    order = np.argsort((start + np.arange(lanes)) % lanes)
    flags, block = flags[:, order], block[:, order]
    stats = WindowStats(kind=kind, log2n=log2n, ovr=[int(v) for v in flags.sum(axis=0)])

    if kind == BANDWIDTH:
        if lag < 1:
            raise ValueError("a bandwidth window needs a partner lag")
        later = y[start + lag : start + span + lag].reshape(count, lanes)[:, order]
        weighted = (taper_weights(log2n)[:, None] * block + 32768) >> 16
        stats.lag = lag
        stats.total = [int(v) for v in weighted.sum(axis=0)]
        stats.square = [int(v) for v in (weighted * block).sum(axis=0)]
        stats.product = [int(v) for v in (weighted * later).sum(axis=0)]
        check_width("SUM_k", *stats.total)
        check_width("SQ_k", *stats.square)
        check_width("ADJ_k", *stats.product)
        return stats

    after = y[start + lanes : start + span + lanes].reshape(count, lanes)[:, order]
    following = y[start + 1 : start + span + 1].reshape(count, lanes)[:, order]

    if kind == QUAL:
        diff = after - block
        pair = after + block
        stats.diff_sq = [int(v) for v in (diff * diff).sum(axis=0)]
        stats.sum_sq = [int(v) for v in (pair * pair).sum(axis=0)]
        stats.pair_sum = [int(v) for v in pair.sum(axis=0)]
        check_width("DSQ_k", *stats.diff_sq)
        check_width("SSQ_k", *stats.sum_sq)
        check_width("PS_k", *stats.pair_sum)
        return stats

    weight = taper_weights(log2n)[:, None]
    weighted = (weight * block + 32768) >> 16
    other = block if kind == SQUARES else following
    stats.total = [int(v) for v in weighted.sum(axis=0)]
    stats.product = [int(v) for v in (weighted * other).sum(axis=0)]
    check_width("SUM_k", *stats.total)
    check_width("SQ_k" if kind == SQUARES else "ADJ_k", *stats.product)
    if kind == ADJACENT:
        stats.square = [int(v) for v in (weighted * block).sum(axis=0)]
        check_width("SQ_k", *stats.square)
    if kind == SQUARES:
        alternate = np.where(np.arange(count) % 2 == 0, 1, -1)[:, None]
        stats.alternating = [int(v) for v in (alternate * weighted).sum(axis=0)]
        hold = 1 << (log2n - TAPER_BITS)
        running = np.cumsum(weighted, axis=0)[hold - 1 :: hold]
        stats.ramp = [int(v) for v in running.sum(axis=0)]
        stats.curve = [int(v) for v in np.cumsum(running, axis=0).sum(axis=0)]
    return stats


def qualify(stats, lanes, config):
    """Freeze reasons of one reference set from its qualifier window."""
    reasons = 0
    if sum(stats.ovr) > config.qual_ovr:
        reasons |= FREEZE_OVERLOAD

    diff = sum(stats.diff_sq)
    pair = sum(stats.sum_sq)
    power = diff + pair
    dc = sum((t * t) >> stats.log2n for t in stats.pair_sum)
    check_width("PS_k^2", *(t * t for t in stats.pair_sum))
    check_width("PS_k^2 >> w", *((t * t) >> stats.log2n for t in stats.pair_sum))
    check_width("D", diff)
    check_width("S", pair)
    check_width("V", dc)
    check_width("D + S", power)
    check_width("D + S - V", power - dc)
    check_width("power test", (power - dc) >> (stats.log2n + 10 + (lanes.bit_length() - 1)))
    if power - dc < config.qual_power << (stats.log2n + 10 + (lanes.bit_length() - 1)):
        reasons |= FREEZE_POWER

    margin = (1 << 16) - config.qual_tone_c
    check_width("m", margin)
    check_width("m * (D + S)", margin * power)
    check_width("m * (D + S - V)", margin * (power - dc))
    check_width("(m * (D + S)) >> 17", (margin * power) >> 17)
    check_width("(m * (D + S - V)) >> 17", (margin * (power - dc)) >> 17)
    check_width("tone test", ((margin * power) >> 17) - diff, ((margin * (power - dc)) >> 17) - (pair - dc))
    even = (diff << 17) <= margin * power
    odd = ((pair - dc) << 17) <= margin * (power - dc)
    if even or odd:
        reasons |= FREEZE_TONE
    return reasons


def band_content(stats):
    """True when a squares window holds more than 2^-17 of its power near an odd band centre."""
    band = sum(a * a for a in stats.alternating)
    power = (taper_sum(TAPER_BITS) * sum(stats.product) << (stats.log2n - TAPER_BITS)) - (sum(t * t for t in stats.total) << 16)

    # Shifted form of the test
    mean_square = sum(t * t for t in stats.total)
    scaled = taper_sum(TAPER_BITS) * sum(stats.product)
    check_width("ALT_k", *stats.alternating)
    check_width("SUM_k^2", *(t * t for t in stats.total))
    check_width("ALT_k^2", *(a * a for a in stats.alternating))
    check_width("M", mean_square)
    check_width("B", band)
    check_width("sum SQ_k", sum(stats.product))
    check_width("W10 * (sum SQ_k mod 2^19)", taper_sum(TAPER_BITS) * (sum(stats.product) % (1 << 19)))
    check_width("R", scaled)
    check_width("R >> (26 - w)", scaled >> (26 - stats.log2n))
    check_width("K", (scaled >> (26 - stats.log2n)) - mean_square)
    check_width("band test", (((scaled >> (26 - stats.log2n)) - mean_square) >> BAND_LOG2) - band)
    return band << (16 + BAND_LOG2) > power


def curvature(stats):
    """C_k = 32 A_k - 2574877 SUM_k, where A_k = 8 CURVE_k - 4104 RAMP_k + 1050625 SUM_k is the sum of
    x^2 u_k[n] with x = 2 (n >> (w - 10)) - 1023."""
    square_moment = [8 * c - 4104 * r + 1050625 * t for t, r, c in zip(stats.total, stats.ramp, stats.curve)]
    return [32 * a - CURVE_SHARE * t for a, t in zip(square_moment, stats.total)]


def drift_content(stats, lanes, curvature_term=False):
    """True when the sub-ADC sums of a squares window turn inside it, as a tone near an even band centre does.

    M_k = 1025 SUM_k - 2 RAMP_k is the sum of (2 (n >> (w - 10)) - 1023) u_k[n], a ramp that steps
    with the taper. It is zero for a constant, because the taper is symmetric, and the spread over
    the sub-ADCs leaves out their common part. With curvature_term the curvature C_k, which sees the
    cosine of the tone's phase where M_k sees its sine, can fail the test as well.
    """
    log2n = stats.log2n
    steps = log2n - TAPER_BITS
    lane_bits = lanes.bit_length() - 1
    moment = [(t << TAPER_BITS) + t - 2 * r for t, r in zip(stats.total, stats.ramp)]
    common = sum(moment)
    spread = sum(abs(lanes * m - common) for m in moment)
    power = sum(stats.product)
    if power < 1 << (log2n + lane_bits + DRIFT_FLOOR_LOG2):
        return False
    scale = log2n + 2 * TAPER_BITS + 3 * lane_bits - DRIFT_LOG2 + (steps >> 1)
    if leading(spread) ** 2 > leading(power) << scale:
        return True
    if not curvature_term or power < 1 << (log2n + lane_bits + CURVE_FLOOR_LOG2):
        return False

    # Curvature term
    bend = curvature(stats)
    bend_spread = sum(abs(lanes * b - sum(bend)) for b in bend)
    return leading(bend_spread) ** 2 > leading(power) << (scale + CURVE_LOG2)


@dataclass
class CalConfig:
    """Active calibration registers of one group."""

    log2n: int = 10
    track_interval: int = 16
    offset_en: bool = True
    gain_en: bool = True
    skew_en: bool = True
    gear_offset: tuple = (16, 4, 2, 1)
    gear_gain: tuple = (64, 16, 4, 1)
    gear_skew: tuple = (8, 4, 2, 1)
    rev_shift: int = 4
    rev_converge: int = 8
    skew_average: int = 2
    qual_ovr: int = 16
    qual_power: int = 256
    qual_tone_c: int = 65503
    trim_center: int = 128
    trim_min: int = 0
    trim_max: int = 255
    tap_en: bool = False
    gear_tap: tuple = (8, 4, 2, 1)
    tap_clamp: int = 512
    tap_spread: int = 16  # 2^-8 units
    drift_curvature: bool = False  # model option, no register

    def enabled(self, quantity):
        return {"offset": self.offset_en, "gain": self.gain_en, "skew": self.skew_en}[quantity]


class ReferenceSet:
    """Coefficients, trims and loop state of the sub-ADCs that share one reference."""

    def __init__(self, lanes, offsets, gains, trims, taps=None):
        self.lanes = lanes
        self.offset = list(offsets)
        self.gain = list(gains)
        self.trim = list(trims)
        self.tap = list(taps) if taps is not None else [0] * lanes
        self.restart()

    def restart(self):
        self.tracking = False
        self.acquire_windows = 0
        self.gear = {q: 0 for q in QUANTITIES + (TAP,)}
        self.last_sign = {q: [0] * self.lanes for q in QUANTITIES + (TAP,)}
        self.reversals = {q: [0] * self.lanes for q in QUANTITIES + (TAP,)}
        self.verdict = None
        self.overloaded = False
        self.in_band = False
        self.squares = None
        self.skew_sum = [0] * self.lanes
        self.skew_count = 0
        self.skew_scale = None
        self.clear_stop()

    def clear_stop(self):
        self.stop_direction = [0] * self.lanes
        self.stop_left = [0] * self.lanes
        self.stop_hold = [0] * self.lanes
        self.stop_count = [0] * self.lanes

    @property
    def frozen(self):
        return bool(self.verdict) or self.overloaded or self.in_band

    @property
    def window_reasons(self):
        return (FREEZE_OVERLOAD if self.overloaded else 0) | (FREEZE_TONE if self.in_band else 0)

    @property
    def held(self):
        """Frozen by the verdict or by the band test, as the tracking rate counts it."""
        return bool(self.verdict) or self.in_band

    @property
    def late(self):
        return not self.tracking and self.acquire_windows >= LATE_WINDOWS

    def stop(self):
        """The set stops running: its verdict, overload flag and squares window go, the rest stays."""
        self.verdict = None
        self.overloaded = False
        self.squares = None

    def converged(self, config):
        for quantity in QUANTITIES:
            if not config.enabled(quantity):
                continue
            if self.gear[quantity] != LAST_GEAR or min(self.reversals[quantity]) < config.rev_converge:
                return False
        return True

    def _count(self, quantity, signs, config, shifting):
        last = self.last_sign[quantity]
        count = self.reversals[quantity]
        for k, s in enumerate(signs):
            if s == 0 or (last[k] != 0 and s != last[k]):
                count[k] = min(count[k] + 1, 255)
            if s != 0:
                last[k] = s
        if shifting and self.gear[quantity] < LAST_GEAR and min(count) >= config.rev_shift:
            self.gear[quantity] += 1
            self.reversals[quantity] = [0] * self.lanes

    def update_offset(self, stats, config, shifting):
        step = config.gear_offset[self.gear["offset"]]
        total = sum(stats.total)
        band = self.lanes * ((step * taper_sum(stats.log2n)) >> 15)
        check_width("Lr * SUM_k", *(self.lanes * s for s in stats.total))
        check_width("offset T", total)
        check_width("offset e_k", *(self.lanes * s - total for s in stats.total))
        check_width("step * W10", step * taper_sum(TAPER_BITS))
        check_width("offset band", band)
        signs = [deadband_sign(self.lanes * s - total, band) for s in stats.total]
        value = [o + step * s for o, s in zip(self.offset, signs)]
        common = sum(value)
        if abs(common) >= self.lanes * step:
            value = [o - step * sign(common) for o in value]
        self.offset = [min(max(o, OFFSET_MIN), OFFSET_MAX) for o in value]
        self._count("offset", signs, config, shifting)

    def clear_tap_gear(self):
        self.gear[TAP] = 0
        self.last_sign[TAP] = [0] * self.lanes
        self.reversals[TAP] = [0] * self.lanes

    def gears_done(self, config):
        """Gain and skew loops at gear 3, a disabled quantity counting as there."""
        return all(not config.enabled(q) or self.gear[q] == LAST_GEAR for q in ("gain", "skew"))

    def update_tap(self, directions, config):
        """One step of every tap by the sign of its D_k. Returns True when the clamp held a tap.

        The tap gear shifts in ACQUIRE and TRACK alike.
        """
        step = config.gear_tap[self.gear[TAP]]
        value = [s + step * d for s, d in zip(self.tap, directions)]
        common = sum(value)
        if abs(common) >= self.lanes * step:
            value = [s - step * sign(common) for s in value]
        clamped = any(abs(s) > config.tap_clamp for s in value)
        self.tap = [min(max(s, -config.tap_clamp), config.tap_clamp) for s in value]
        self._count(TAP, directions, config, True)
        return clamped

    def update_gain(self, powers, config, shifting):
        step = config.gear_gain[self.gear["gain"]]
        total = sum(powers)
        band = (step * total) >> 14
        check_width("gain T", total)
        check_width("Lr * SQ_k", *(self.lanes * p for p in powers))
        check_width("gain e_k", *(self.lanes * p - total for p in powers))
        check_width("step * T", step * total)
        check_width("gain band", band)
        signs = [deadband_sign(self.lanes * p - total, band) for p in powers]
        value = [g - step * s for g, s in zip(self.gain, signs)]
        common = sum(value) - self.lanes * GAIN_UNITY
        if abs(common) >= self.lanes * step:
            value = [g - step * sign(common) for g in value]
        self.gain = [min(max(g, 0), GAIN_MAX) for g in value]
        self._count("gain", signs, config, shifting)

    def skew_errors(self, stats):
        """Position errors e_k of one adjacent window, from its own products and squares."""
        corr = stats.product
        power = stats.square
        n = self.lanes
        shift = max(sum(power).bit_length() - 16, 0)
        p = sum(power) >> shift
        c = sum(corr) >> shift
        spacing = [2 * p * corr[j] - c * (power[j] + power[(j + 1) % n]) for j in range(n)]
        total = sum(spacing)
        position = [0] * n
        for k in range(1, n):
            position[k] = position[k - 1] + n * spacing[k - 1] - total
        mean = sum(position)
        check_width("sum SQ_k", sum(power))
        check_width("sh", shift)
        check_width("p", p)
        check_width("2p", 2 * p)
        check_width("sum ADJ_j", sum(corr))
        check_width("X_j", *spacing)
        check_width("X", total)
        check_width("Lr * X_j", *(n * x for x in spacing))
        check_width("E_k", *position)
        check_width("Lr * E_k", *(n * e for e in position))
        check_width("sum E_j", mean)
        check_width("skew e_k", *(n * e - mean for e in position))
        return [n * e - mean for e in position]

    def stop_signs(self, sums):
        """Gear-3 signs that stop every trim on the nearer of the two codes around its target."""
        signs = []
        for k, total in enumerate(sums):
            s, size = sign(total), leading(abs(total))
            if s == 0:
                signs.append(0)
            elif self.stop_hold[k]:
                if size > self.stop_hold[k]:
                    self.stop_hold[k] = 0
                    self.stop_direction[k], self.stop_left[k] = s, size
                    signs.append(s)
                else:
                    # A hold that lasts forgets its sizes, which may belong to another input level
                    self.stop_count[k] += 1
                    if self.stop_count[k] == STOP_HOLD_LIMIT:
                        self.stop_direction[k], self.stop_left[k], self.stop_hold[k], self.stop_count[k] = 0, 0, 0, 0
                    signs.append(0)
            elif s == -self.stop_direction[k]:
                self.stop_count[k] = 0
                if size > self.stop_left[k]:
                    self.stop_hold[k] = size
                    signs.append(s)
                else:
                    self.stop_hold[k] = self.stop_left[k]
                    signs.append(0)
            else:
                self.stop_direction[k], self.stop_left[k] = s, size
                signs.append(s)
        return signs

    def update_skew(self, stats, config, shifting):
        """Returns True when a trim was clamped to the programmed range."""
        step = min(config.gear_skew[self.gear["skew"]], SKEW_STEP_MAX)
        n = self.lanes
        error = self.skew_errors(stats)

        # Sums and sizes of another window length or average count are dropped
        scale = (stats.log2n, max(config.skew_average, 1))
        if self.skew_scale is not None and scale != self.skew_scale:
            self.clear_stop()
            self.skew_sum = [0] * n
            self.skew_count = 0
        self.skew_scale = scale
        if self.gear["skew"] == LAST_GEAR:
            if config.skew_average > 1:
                self.skew_sum = [a + e for a, e in zip(self.skew_sum, error)]
                check_width("a_k", *self.skew_sum)
                self.skew_count += 1
                if self.skew_count < config.skew_average:
                    return False
                error = self.skew_sum
                self.skew_sum = [0] * n
                self.skew_count = 0
            signs = self.stop_signs(error)
        else:
            self.clear_stop()
            signs = [sign(e) for e in error]
        move = [step * s for s in signs]

        # Re-centering, turned away from a limit that a trim sits at
        common = sum(t + m - config.trim_center for t, m in zip(self.trim, move))
        at_min = min(self.trim) <= config.trim_min
        at_max = max(self.trim) >= config.trim_max
        recenter = -sign(common) if abs(common) >= n else 0
        if any(t <= config.trim_min and m < 0 for t, m in zip(self.trim, move)):
            recenter = 1
        elif any(t >= config.trim_max and m > 0 for t, m in zip(self.trim, move)):
            recenter = -1
        if at_min and at_max or recenter < 0 and at_min or recenter > 0 and at_max:
            recenter = 0
        move = [m + recenter for m in move]
        move = [min(max(m, -step), step) for m in move]
        clamped = False
        for k in range(self.lanes):
            value = self.trim[k] + move[k]
            if value < config.trim_min or value > config.trim_max:
                clamped = True
            self.trim[k] = min(max(value, config.trim_min), config.trim_max)
        self._count("skew", signs, config, shifting)
        return clamped


@dataclass
class WindowResult:
    kind: str
    updated: list
    reasons: list
    events: set
    trims_changed: list
    coefs_changed: list  # offsets, gains or taps, which go out in one offer
    taps_changed: list = field(default_factory=list)
    lag: int = 0


class CalSequencer:
    """One group's sequencer, qualifier and trim arithmetic, advanced one window at a time.

    sets lists the reference sets of the group: two channels of L sub-ADCs without pair mode, one
    pair of 2L sub-ADCs with it. Coefficients, trims and taps start from the given active values.
    Each set is in ACQUIRE or TRACK on its own. A set that is not running takes part in no window,
    and step() gets None in its place. A set dropped from a window (a missing beat or a stop on its
    channel) also gets None and is named in dropped.

    With config.tap_en set and pair False, a bandwidth window follows each adjacent window once every
    running set that is neither frozen nor late is ready (see ready()). next_kind() and next_lag()
    say which statistics the next window must hold, and each set's bandwidth rule is a
    bandwidth_plan.FixedRule. The taps given are the committed manual TAP values, which the loops
    load as ENABLE rises.
    """

    def __init__(self, config, lanes, sets=2, offsets=None, gains=None, trims=None, taps=None, pair=False):
        self.config = config
        self.lanes = lanes
        self.pair = pair
        self.sets = []
        for r in range(sets):
            self.sets.append(
                ReferenceSet(
                    lanes,
                    offsets[r] if offsets is not None else [0] * lanes,
                    gains[r] if gains is not None else [GAIN_UNITY] * lanes,
                    trims[r] if trims is not None else [config.trim_center] * lanes,
                    taps[r] if taps is not None else None,
                )
            )
        self.running = [True] * sets
        self.enabled = [True] * sets
        self.control = IDLE
        self.slot = 0
        self.bandwidth_next = False
        self.windows = 0
        self.frozen = False
        self.taking = [True] * sets
        self.window_config = config
        self.rule_ran = False
        self.clear_rule()

    def enable(self, taps=None):
        """ENABLE rises: every set in ACQUIRE, gears at 0. Each set keeps its present coefficients,
        which must be those its correction holds active in the first window that the set finishes.
        That is the manual set when one is pending as ENABLE rises, even for a set that sits out
        the first windows and takes the manual set only once it runs again. taps, one list per set,
        are the committed manual TAP values, which the loops load in place of their own."""
        self.control = RUN
        self.slot = 0
        self.bandwidth_next = False
        for index, ref in enumerate(self.sets):
            ref.restart()
            if taps is not None:
                ref.tap = list(taps[index])
        self.clear_rule()

    def clear_rule(self):
        """Every rho_j, mean, x_k(1), gate part and summed sum of the rule go, the lag schedule
        restarts, and so do the tap gears and settle counters."""
        # Rules are built on first use, so a run with the loop off never loads the rule's tables
        self.rules = [None] * len(self.sets)
        self.bandwidth_windows = 0
        for ref in self.sets:
            ref.clear_tap_gear()

    def rule(self, index):
        if self.rules[index] is None:
            self.rules[index] = _bandwidth_plan().FixedRule(self.lanes)
        return self.rules[index]

    @property
    def loop_enabled(self):
        return self.config.tap_en and not self.pair

    def ready(self, index):
        """The set runs, is neither frozen nor late, and has its gain and skew loops at gear 3."""
        ref = self.sets[index]
        return self.running[index] and not ref.frozen and not ref.late and ref.gears_done(self.config)

    def loop_due(self):
        """The loop is enabled and every running set that is neither frozen nor late, one at least, is ready."""
        if not self.loop_enabled:
            return False
        judged = [index for index, ref in enumerate(self.sets) if self.running[index] and not ref.frozen and not ref.late]
        return bool(judged) and all(self.ready(index) for index in judged)

    def next_lag(self):
        """Partner lag of the next bandwidth window, from the lag schedule since the rule last cleared."""
        return _bandwidth_plan().lag_schedule(self.lanes, self.bandwidth_windows + 1)[-1]

    def disable(self):
        self.control = IDLE

    def hold(self):
        if self.control == RUN:
            self.control = HOLD

    def release(self):
        """HOLD clears: back to RUN with a fresh qualifier verdict, every set keeping its state."""
        if self.control == HOLD:
            self.control = RUN
            self.slot = 0
            self.bandwidth_next = False
            self.clear_rule()
            for ref in self.sets:
                ref.verdict = None
                ref.overloaded = False
                ref.in_band = False
                ref.squares = None
                ref.skew_sum = [0] * ref.lanes
                ref.skew_count = 0
                ref.clear_stop()

    def set_running(self, index, running, enabled=True):
        """A set starts or stops running, as its channels' CH_ENABLE and CH_RUNNING say."""
        if self.running[index] and not running:
            self.sets[index].stop()
        self.running[index] = running
        self.enabled[index] = enabled or running

    def drop(self, index):
        """A running set loses the window in progress, as on a stop. Call before step(), or alone when
        every taking set is dropped and the window is discarded."""
        self.sets[index].stop()

    def next_kind(self):
        """Kind of the next window, for the registers in self.config as its start reads them.

        A bandwidth window whose start reads TAP_EN clear is a qualifier window instead.
        """
        return BANDWIDTH if self.bandwidth_next and self.loop_enabled else ROTATION[self.slot]

    def may_request(self):
        return self.control == RUN and any(self.running)

    def tracking_rate(self):
        """True when the next window waits the tracking interval.

        Decided over the sets that finished the window just done: each must be in TRACK, late, or
        frozen by its verdict or the band test.
        """
        taking = [ref for ref, took in zip(self.sets, self.taking) if took]
        return bool(taking) and all(ref.tracking or ref.late or ref.held for ref in taking)

    def tracking_gap(self):
        """Cycles that the next window waits after the update enable falls, 0 at the back-to-back rate.

        The registers are those that the start of the window just done read. The gap is longer after
        a window whose processing ran the bandwidth rule.
        """
        if not self.tracking_rate():
            return 0
        config = self.window_config
        extra = TAP_GAP_EXTRA if self.rule_ran else GAP_EXTRA
        return (max(config.track_interval, 16) - 1) * ((1 << config.log2n) + extra)

    @property
    def converged(self):
        """CAL_STATUS.CONVERGED: every enabled set in TRACK, or every set when none is enabled."""
        chosen = [ref for ref, enabled in zip(self.sets, self.enabled) if enabled] or self.sets
        return all(ref.tracking for ref in chosen)

    @property
    def state(self):
        """CAL_STATUS.STATE."""
        if self.control != RUN:
            return self.control
        return TRACK if self.converged else ACQUIRE

    def step(self, stats, dropped=()):
        """Take one window's statistics (one WindowStats per reference set, None for a set that did
        not take part or was dropped) and make its updates."""
        if self.control != RUN:
            raise RuntimeError("no window runs outside RUN")
        kind = self.next_kind()
        config = self.config
        self.window_config = config
        self.rule_ran = kind == BANDWIDTH
        if not config.tap_en:
            self.clear_rule()
        lag = self.next_lag() if kind == BANDWIDTH else 0
        events = set()
        updated, reasons, trims_changed, coefs_changed, taps_changed = [], [], [], [], []
        self.taking = [window is not None for window in stats]
        if not any(self.taking):
            raise ValueError("a window needs at least one taking set")

        for index in dropped:
            if stats[index] is not None or not self.running[index]:
                raise ValueError(f"set {index} is dropped but has statistics or does not run")
            self.drop(index)

        for index, (ref, window) in enumerate(zip(self.sets, stats)):
            if window is None:
                if self.running[index] and index not in dropped:
                    raise ValueError(f"set {index} runs but took no part in the window")
                updated.append(False)
                reasons.append(0)
                coefs_changed.append(False)
                trims_changed.append(False)
                taps_changed.append(False)
                continue
            if not self.running[index]:
                raise ValueError(f"set {index} is stopped but took part in the window")
            if window.kind != kind or window.lag != lag:
                raise ValueError(f"expected a {kind} window" + (f" of lag {lag}" if lag else ""))
            shifting = not ref.tracking
            before = (list(ref.offset), list(ref.gain), list(ref.trim), list(ref.tap))
            ref.overloaded = sum(window.ovr) > config.qual_ovr
            if kind == SQUARES:
                ref.in_band = band_content(window) or drift_content(window, ref.lanes, config.drift_curvature)
            done = False
            if kind == QUAL:
                ref.verdict = qualify(window, ref.lanes, config)
                ref.overloaded = False
                ref.squares = None
            elif kind == BANDWIDTH:
                if ref.verdict == 0 and self.ready(index):
                    done = True
                    if self.update_taps(index, window, lag):
                        events.add(IRQ_TAP_RANGE)
            elif ref.verdict == 0 and not ref.window_reasons:
                done = True
                if config.offset_en:
                    ref.update_offset(window, config, shifting)
                if kind == SQUARES:
                    ref.squares = window
                elif ref.squares is not None:
                    if config.gain_en:
                        ref.update_gain(window.square, config, shifting)
                    if config.skew_en and ref.update_skew(window, config, shifting):
                        events.add(IRQ_TRIM_RANGE)
            updated.append(done)
            reasons.append((ref.verdict or 0) | ref.window_reasons)
            coefs_changed.append((ref.offset, ref.gain, ref.tap) != before[:2] + before[3:])
            trims_changed.append(ref.trim != before[2])
            taps_changed.append(ref.tap != before[3])

            # Convergence of this set
            if not ref.tracking:
                ref.acquire_windows += 1
                if ref.converged(config):
                    ref.tracking = True
                    events.add(IRQ_CONVERGED)

        # Freeze status over the running sets
        frozen = any(ref.frozen for ref, run in zip(self.sets, self.running) if run)
        if frozen and not self.frozen:
            events.add(IRQ_FREEZE_ON)
        if self.frozen and not frozen:
            events.add(IRQ_FREEZE_OFF)
        self.frozen = frozen

        # Rotation, held on the qualifier while every set that finished is frozen by its verdict
        taking = [ref for ref, took in zip(self.sets, self.taking) if took]
        if kind == BANDWIDTH:
            self.bandwidth_windows += 1
            self.slot = 0
        elif kind == QUAL and all(ref.verdict for ref in taking):
            self.slot = 0
        else:
            self.slot = (self.slot + 1) % len(ROTATION)

        # Adjacent share of the rule, for the ready sets that updated, before a bandwidth window
        self.bandwidth_next = kind == ADJACENT and self.loop_due()
        if self.bandwidth_next:
            self.rule_ran = True
            for index, window in enumerate(stats):
                if updated[index] and self.ready(index):
                    self.rule(index).adjacent(window.square, window.product)
        self.windows += 1
        return WindowResult(kind, updated, reasons, events, trims_changed, coefs_changed, taps_changed, lag)

    def update_taps(self, index, window, lag):
        """Feed one set's bandwidth window to its rule and step the taps when a mode is due.

        Returns True when the clamp held a tap.
        """
        rule = self.rule(index)
        ref = self.sets[index]
        signs = rule.window(lag, window.square, window.product, ref.tap, spread=self.config.tap_spread)
        if signs is None or not any(rule.due):
            return False
        directions = _bandwidth_plan().step_signs(signs, self.lanes)
        return ref.update_tap(directions, self.config)

    def status(self):
        """CAL_STATUS fields of the group."""
        chosen = [ref for ref, run in zip(self.sets, self.running) if run] or self.sets
        reasons = 0
        for ref, run in zip(self.sets, self.running):
            if run:
                reasons |= (ref.verdict or 0) | ref.window_reasons
        return {
            "state": self.state,
            "gear_offset": min(ref.gear["offset"] for ref in chosen),
            "gear_gain": min(ref.gear["gain"] for ref in chosen),
            "gear_skew": min(ref.gear["skew"] for ref in chosen),
            "gear_tap": min(ref.gear[TAP] for ref in chosen) if self.loop_enabled else 0,
            "frozen": int(self.frozen),
            "freeze_reason": reasons,
            "converged": int(self.converged),
            "set_track": sum(int(ref.tracking) << r for r, ref in enumerate(self.sets)),
            "set_running": sum(int(run) << r for r, run in enumerate(self.running)),
            "set_late": sum(int(ref.late) << r for r, ref in enumerate(self.sets)),
        }


def _bandwidth_plan():
    # Imported late, because the plan imports this module
    try:
        from . import bandwidth_plan
    except ImportError:
        import bandwidth_plan
    return bandwidth_plan
