"""Transaction-level reference model of the Roselite-TIADC data path and registers."""

from dataclasses import dataclass, field

import numpy as np

try:
    from . import bandwidth
except ImportError:
    import bandwidth

BUILDS = {
    "small": {"NUM_CH": 2, "NUM_LANES": 4, "PAIR_EN": 0},
    "large": {"NUM_CH": 4, "NUM_LANES": 8, "PAIR_EN": 1},
}

SAMPLE_BITS = 12
OUT_MIN = -32768
OUT_MAX = 32767
GAIN_UNITY = 16384
TRIM_CENTER = 128
DEFAULT_FRAME = 1024
DEFAULT_MFRAME = 8192
HALF_DEPTH = 8

TUSER_LANE_LSB = 25
TUSER_SOF = 1 << 29
TUSER_ALIGNED = 1 << 30
TUSER_OVR = 1 << 31
TUSER_INDEX_MASK = (1 << 25) - 1
TUSER_LANE_MASK = 0xF << TUSER_LANE_LSB

# Register map
REG_ID = 0x000
REG_BUILD = 0x004
REG_CMD = 0x008
REG_STATUS = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_CH_IRQ_STATUS = 0x018
REG_CH_IRQ_ENABLE = 0x01C
REG_CAL_IRQ_STATUS = 0x020
REG_CAL_IRQ_ENABLE = 0x024
REG_ALIGN_CTRL = 0x040
REG_FRAME_LEN = 0x044
REG_MFRAME_LEN = 0x048
REG_RELEASE = 0x04C
REG_SETTLE = 0x050
REG_SEARCH_TIMEOUT = 0x054
REG_ALIGN_STATUS = 0x060
REG_SYSREF_STATUS = 0x064
REG_LOCK_COUNT = 0x068
REG_DP_CTRL = 0x080
REG_SKEW_CTRL = 0x084
REG_SKEW_WINDOW = 0x088
REG_SKEW_STAT = 0x0A0
REG_DROP_COUNT = 0x0C0
REG_COEF = 0x100
REG_TAP = 0x180
REG_COEF_ACTIVE = 0x200
REG_TAP_ACTIVE = 0x280
REG_TRIM = 0x300
REG_TRIM_ACTIVE = 0x380
REG_CAL = 0x400
CAL_STRIDE = 0x40

CMD_COMMIT = 1 << 0
CMD_ALIGN_START = 1 << 1
CMD_ALIGN_STOP = 1 << 2
CMD_RELOCK = 1 << 3
CMD_SYSREF_ARM = 1 << 4

IRQ_COMMIT_DONE = 0
IRQ_LOCKED = 1
IRQ_ALIGN_ERROR = 2
IRQ_PHASE_MOVE = 3
IRQ_MARGIN = 4
IRQ_PERIOD_ERROR = 5
IRQ_GAP = 6
IRQ_CONFIG_ERROR = 7
IRQ_LOCK_LOST = 8

CH_IRQ_SLIP = 0
CH_IRQ_OVERFLOW = 1
CH_IRQ_UNDERFLOW = 2
CH_IRQ_LOST = 3
CH_IRQ_DROP = 4
CH_IRQ_DRIFT = 5

CAL_IRQ_CONVERGED = 0
CAL_IRQ_FREEZE_ON = 1
CAL_IRQ_FREEZE_OFF = 2
CAL_IRQ_TRIM_RANGE = 3
CAL_IRQ_TRIM_TIMEOUT = 4
CAL_IRQ_TAP_RANGE = 5
CAL_IRQ_W = 6

ALIGN_IDLE = 0
ALIGN_SEARCH = 1
ALIGN_DIVRESET = 2
ALIGN_ERROR = 7
CAUSE_CONFIG = 1


def coef_addr(base, channel, lane):
    return base + 4 * (8 * channel + lane)


def coef_word(offset, gain):
    return (offset & 0x3FF) | ((gain & 0xFFFF) << 16)


def coef_fields(word):
    offset = word & 0x3FF
    return offset - 0x400 if offset & 0x200 else offset, (word >> 16) & 0xFFFF


def tap_word(tap):
    return tap & 0xFFF


def tap_field(word):
    return signed(word & 0xFFF, 12)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def signed_array(values, bits):
    values = np.asarray(values, dtype=np.int64) & ((1 << bits) - 1)
    return np.where(values >> (bits - 1), values - (1 << bits), values)


@dataclass
class Register:
    name: str
    addr: int
    access: str
    reset: int | None
    writable: int = 0
    defined: int = 0xFFFFFFFF


def register_map(num_ch, num_lanes, pair_en):
    """Every mapped register of one build, with its reset value and bit masks."""
    groups = num_ch // 2
    channels = (1 << num_ch) - 1
    ch_irq = sum(0x3F << (8 * c) for c in range(num_ch))
    cal_irq = sum(((1 << CAL_IRQ_W) - 1) << (8 * g) for g in range(groups))
    align_writable = 0x0000FFFF | (channels << 16) | ((0x3 if pair_en else 0) << 20)
    regs = [
        Register("ID", REG_ID, "RO", 0x52534C01),
        Register("BUILD", REG_BUILD, "RO", num_ch | (num_lanes << 4) | (pair_en << 8), defined=0x1FF),
        Register("CMD", REG_CMD, "WO", 0, defined=0),
        Register("STATUS", REG_STATUS, "RO", None, defined=0x301 | 0xF0 | (channels << 16)),
        Register("IRQ_STATUS", REG_IRQ_STATUS, "W1C", 0, 0x1FF, 0x1FF),
        Register("IRQ_ENABLE", REG_IRQ_ENABLE, "RW", 0, 0x1FF, 0x1FF),
        Register("CH_IRQ_STATUS", REG_CH_IRQ_STATUS, "W1C", 0, ch_irq, ch_irq),
        Register("CH_IRQ_ENABLE", REG_CH_IRQ_ENABLE, "RW", 0, ch_irq, ch_irq),
        Register("CAL_IRQ_STATUS", REG_CAL_IRQ_STATUS, "W1C", 0, cal_irq, cal_irq),
        Register("CAL_IRQ_ENABLE", REG_CAL_IRQ_ENABLE, "RW", 0, cal_irq, cal_irq),
        Register("ALIGN_CTRL", REG_ALIGN_CTRL, "RW", 2 | (1 << 8) | (2 << 12) | (channels << 16), align_writable, align_writable),
        Register("FRAME_LEN", REG_FRAME_LEN, "RW", 1023, 0xFFFF, 0xFFFF),
        Register("MFRAME_LEN", REG_MFRAME_LEN, "RW", 8191, 0xFFFFFF, 0xFFFFFF),
        Register("RELEASE", REG_RELEASE, "RW", 8 * num_lanes | (1 << 16) | (11 << 24), 0x1F1F03FF, 0x1F1F03FF),
        Register("SETTLE", REG_SETTLE, "RW", 16 | (256 << 16), 0xFFFFFFFF),
        Register("SEARCH_TIMEOUT", REG_SEARCH_TIMEOUT, "RW", 16, 0xFFFF, 0xFFFF),
        Register("ALIGN_STATUS", REG_ALIGN_STATUS, "RO", 0, defined=0x00FF73FF),
        Register("SYSREF_STATUS", REG_SYSREF_STATUS, "RO", 0, defined=0x00011377),
        Register("LOCK_COUNT", REG_LOCK_COUNT, "RC", 0),
        Register("DP_CTRL", REG_DP_CTRL, "RWS", 0, channels, channels),
        Register("SKEW_CTRL", REG_SKEW_CTRL, "RWS", 256 | (16 << 16), 0xFFFFFF, 0xFFFFFF),
        Register("SKEW_WINDOW", REG_SKEW_WINDOW, "RWS", 255 << 8, 0xFFFF, 0xFFFF),
    ]
    for c in range(num_ch):
        regs.append(Register(f"SKEW_STAT[{c}]", REG_SKEW_STAT + 4 * c, "RO", 0))
        regs.append(Register(f"DROP_COUNT[{c}]", REG_DROP_COUNT + 4 * c, "RC", 0))
    for c in range(num_ch):
        for k in range(num_lanes):
            regs.append(Register(f"COEF[{c}][{k}]", coef_addr(REG_COEF, c, k), "RWS", GAIN_UNITY << 16, 0xFFFF03FF, 0xFFFF03FF))
            regs.append(Register(f"COEF_ACTIVE[{c}][{k}]", coef_addr(REG_COEF_ACTIVE, c, k), "RO", GAIN_UNITY << 16, defined=0xFFFF03FF))
            regs.append(Register(f"TAP[{c}][{k}]", coef_addr(REG_TAP, c, k), "RWS", 0, 0xFFF, 0xFFF))
            regs.append(Register(f"TAP_ACTIVE[{c}][{k}]", coef_addr(REG_TAP_ACTIVE, c, k), "RO", 0, defined=0xFFF))
            regs.append(Register(f"TRIM[{c}][{k}]", coef_addr(REG_TRIM, c, k), "RWS", TRIM_CENTER, 0xFF, 0xFF))
            regs.append(Register(f"TRIM_ACTIVE[{c}][{k}]", coef_addr(REG_TRIM_ACTIVE, c, k), "RO", TRIM_CENTER, defined=0xFF))
    cal = [
        ("CAL_CTRL", 0x00, "RWS", (16 << 8) | (7 << 16), 0x000FFFF3),
        ("CAL_GEAR_OFFSET", 0x04, "RWS", 0x01020410, 0xFFFFFFFF),
        ("CAL_GEAR_GAIN", 0x08, "RWS", 0x01041040, 0xFFFFFFFF),
        ("CAL_GEAR_SKEW", 0x0C, "RWS", 0x01020408, 0xFFFFFFFF),
        ("CAL_REVERSALS", 0x10, "RWS", 0x020804, 0x0FFFFF),
        ("CAL_QUAL_OVR", 0x14, "RWS", 16, 0xFFFF),
        ("CAL_QUAL_POWER", 0x18, "RWS", 256, 0xFFFFFFFF),
        ("CAL_QUAL_TONE", 0x1C, "RWS", 65503, 0xFFFF),
        ("CAL_TRIM_CTRL", 0x20, "RWS", 0x10FF0080, 0xFFFFFFFF),
        ("CAL_STATUS", 0x24, "RO", 0, 0),
        ("CAL_WINDOWS", 0x28, "RC", 0, 0),
        ("CAL_GEAR_TAP", 0x2C, "RWS", 0x01020408, 0xFFFFFFFF),
        ("CAL_TAP_CTRL", 0x30, "RWS", 512 | (16 << 16), 0x00FF07FF),
    ]
    for g in range(groups):
        for name, offset, access, reset, writable in cal:
            defined = writable if access == "RWS" else (0xF37FFF if name == "CAL_STATUS" else 0xFFFFFFFF)
            regs.append(Register(f"{name}[{g}]", REG_CAL + CAL_STRIDE * g + offset, access, reset, writable, defined))
    return regs


def unmapped_addresses(num_ch, num_lanes):
    """Word addresses inside the decoded ranges that this build lacks."""
    mapped = {reg.addr for reg in register_map(num_ch, num_lanes, 0)}
    holes = [0x028, 0x02C, 0x03C, 0x058, 0x05C, 0x06C, 0x07C, 0x08C, 0x09C, 0x0FC, 0x4FC, 0x800, 0xFFFC]
    holes += [REG_SKEW_STAT + 4 * c for c in range(num_ch, 8)]
    holes += [REG_DROP_COUNT + 4 * c for c in range(num_ch, 8)]
    for base in (REG_COEF, REG_TAP, REG_COEF_ACTIVE, REG_TAP_ACTIVE, REG_TRIM, REG_TRIM_ACTIVE):
        holes += [coef_addr(base, c, k) for c in range(4) for k in range(8) if c >= num_ch or k >= num_lanes]
    for g in range(num_ch // 2, 4):
        holes += [REG_CAL + CAL_STRIDE * g + offset for offset in (0x00, 0x24, 0x2C, 0x30)]
    holes += [REG_CAL + CAL_STRIDE * g + offset for g in range(num_ch // 2) for offset in (0x34, 0x38, 0x3C)]
    return sorted(set(a for a in holes if a not in mapped and a <= 0xFFFC))


# Correction


def correct(samples, offsets, gains):
    """Offset and gain correction of 12-bit samples, returns (16-bit outputs, saturated)."""
    x = np.asarray(samples, dtype=np.int64)
    product = (4 * x - np.asarray(offsets, dtype=np.int64)) * np.asarray(gains, dtype=np.int64)
    y = (product + 2048) >> 12
    saturated = (y < OUT_MIN) | (y > OUT_MAX)
    return np.clip(y, OUT_MIN, OUT_MAX), saturated


# Ingress and framer


@dataclass
class Beats:
    """Beats of one channel leaving the read side, lane 0 first.

    linked[b] is set when beat b and the beat before it were valid in consecutive cycles. In pair
    mode both channels' beats are listed cycle by cycle and valid marks the cycles that hold one.
    """

    samples: np.ndarray
    ovr: np.ndarray
    ramp: np.ndarray
    mark: np.ndarray
    mark_lane: np.ndarray
    index: np.ndarray
    linked: np.ndarray | None = None
    valid: np.ndarray | None = None

    def __post_init__(self):
        count = len(self.samples)
        if self.linked is None:
            self.linked = np.arange(count) > 0
        if self.valid is None:
            self.valid = np.ones(count, dtype=bool)
        self.linked = np.asarray(self.linked, dtype=bool)
        self.valid = np.asarray(self.valid, dtype=bool)

    def __len__(self):
        return len(self.samples)


def free_mode_beats(samples, ovr, num_lanes, frame=DEFAULT_FRAME, mframe=DEFAULT_MFRAME, ramp=None, linked=None):
    """Beats that the write side produces in free mode from the words written after a flush.

    samples and ovr are (words, L) arrays of the words written, in order. ramp is a per-word
    flag; a ramp word carries (n*L + k) mod 4096 and no overrange bits. The beats form one run
    unless linked says otherwise.
    """
    samples = np.array(samples, dtype=np.int64).reshape(-1, num_lanes)
    ovr = np.array(ovr, dtype=bool).reshape(-1, num_lanes)
    words = len(samples)
    ramp = np.zeros(words, dtype=bool) if ramp is None else np.asarray(ramp, dtype=bool)
    position = np.arange(words, dtype=np.int64)[:, None] * num_lanes + np.arange(num_lanes)
    ramp_value = position % 4096
    samples = np.where(ramp[:, None], ramp_value, samples)
    ovr = np.where(ramp[:, None], False, ovr)

    start = np.arange(words, dtype=np.int64) * num_lanes
    next_mark = -(-start // frame) * frame
    mark = next_mark < start + num_lanes
    mark_lane = np.where(mark, next_mark - start, 0)
    index = start % mframe
    return Beats(samples, ovr, ramp, mark, mark_lane, index, linked)


@dataclass
class Swap:
    """A coefficient set taken at a data frame marker. taps of None stands for zero taps."""

    beat: int
    offsets: np.ndarray
    gains: np.ndarray
    taps: np.ndarray | None = None


def coefficient_sets(beats, num_lanes, swaps, initial=None):
    """Offset, gain and tap of every sample, as three (beats, L) arrays."""
    count = len(beats)
    if initial is None:
        initial = (np.zeros(num_lanes, dtype=np.int64), np.full(num_lanes, GAIN_UNITY, dtype=np.int64))
    start_taps = initial[2] if len(initial) > 2 and initial[2] is not None else np.zeros(num_lanes, dtype=np.int64)
    offsets = np.empty((count, num_lanes), dtype=np.int64)
    gains = np.empty((count, num_lanes), dtype=np.int64)
    taps = np.empty((count, num_lanes), dtype=np.int64)
    offsets[:] = initial[0]
    gains[:] = initial[1]
    taps[:] = start_taps
    lanes = np.arange(num_lanes)
    for swap in sorted(swaps, key=lambda item: item.beat):
        if swap.beat >= count:
            continue
        if not beats.mark[swap.beat]:
            raise ValueError(f"swap at beat {swap.beat} without a marker")
        new_taps = np.zeros(num_lanes, dtype=np.int64) if swap.taps is None else np.asarray(swap.taps, dtype=np.int64)
        at = lanes >= beats.mark_lane[swap.beat]
        for table, values in ((offsets, swap.offsets), (gains, swap.gains), (taps, new_taps)):
            table[swap.beat, at] = np.asarray(values)[at]
            table[swap.beat + 1 :] = values
    return offsets, gains, taps


def joined_beats(beats):
    """Links of the beats, less those whose ramp flag differs from the previous beat's."""
    same = np.ones(len(beats), dtype=bool)
    same[1:] = beats.ramp[1:] == beats.ramp[:-1]
    return beats.linked & same


def second_differences(beats, num_lanes, partner=None, upper=False):
    """d of every sample of a channel, 0 where a neighbour is missing.

    Alone, a channel's samples follow each other in lane order and a beat joins the previous one
    when it is linked. With a partner (pair mode) the order is A0 B0 A1 B1 ..., where this
    channel is B when upper is set. Same-beat neighbours need both beats valid, and the joint
    to the previous beat needs both beats linked. No neighbour is taken across a change of the
    ramp flag, and in pair mode only the two samples at the joint need to share theirs.
    """
    count = len(beats)
    own = signed_array(beats.samples, SAMPLE_BITS)
    if partner is None:
        links = bandwidth.beat_links(joined_beats(beats), num_lanes)
        return bandwidth.second_difference(own.reshape(-1), links).reshape(count, num_lanes)

    if len(partner) != count:
        raise ValueError("pair beats must be listed cycle by cycle")
    other = signed_array(partner.samples, SAMPLE_BITS)
    first, second = (other, own) if upper else (own, other)
    merged = np.stack([first, second], axis=2).reshape(count, 2 * num_lanes)
    both = beats.valid & partner.valid
    joined = beats.linked & partner.linked
    links = np.repeat(both[:, None], 2 * num_lanes, axis=1)
    links[:-1, -1] = joined[1:]
    links[-1, -1] = False

    # A ramp sample never takes the partner's data sample as neighbour, nor the other way round
    first_ramp, second_ramp = (partner.ramp, beats.ramp) if upper else (beats.ramp, partner.ramp)
    ramp = np.stack([np.repeat(first_ramp[:, None], num_lanes, axis=1), np.repeat(second_ramp[:, None], num_lanes, axis=1)], axis=2).reshape(-1)
    links = links.reshape(-1)
    links[:-1] &= ramp[:-1] == ramp[1:]
    difference = bandwidth.second_difference(merged.reshape(-1), links).reshape(count, num_lanes, 2)
    return difference[:, :, 1 if upper else 0]


def corrected_beats(beats, num_lanes, swaps, initial=None, partner=None, upper=False):
    """Corrected output of every beat, returns (tdata lanes, tuser) as integer arrays.

    initial is (offsets, gains) or (offsets, gains, taps). partner gives the other channel's raw
    beats in pair mode, and upper is set for channel 2g+1.
    """
    offsets, gains, taps = coefficient_sets(beats, num_lanes, swaps, initial)
    folded = bandwidth.folded_tap(gains, taps)
    difference = second_differences(beats, num_lanes, partner, upper)
    x = signed_array(beats.samples, SAMPLE_BITS)

    # Normal beats
    total = (((4 * x - offsets) * gains) << 2) + folded * difference + (1 << 13)
    y = total >> 14
    saturated = (y < OUT_MIN) | (y > OUT_MAX)
    y = np.clip(y, OUT_MIN, OUT_MAX)

    # Ramp beats add the tap product unshifted, so an odd h shows every nonzero d_r
    ramp_difference = signed_array(difference, SAMPLE_BITS)
    ramp_value = (beats.samples + folded * ramp_difference) % 4096
    y = np.where(beats.ramp[:, None], ramp_value, y)
    saturated &= ~beats.ramp[:, None]

    over = beats.ovr.any(axis=1) | saturated.any(axis=1)
    tuser = (
        (beats.index & TUSER_INDEX_MASK)
        | np.where(beats.mark, (beats.mark_lane << TUSER_LANE_LSB) | TUSER_SOF, 0)
        | np.where(over, TUSER_OVR, 0)
    )
    return y, tuser.astype(np.int64)


def merge_pair(lower, upper):
    """Port lanes of a pair from the corrected lanes of channels 2g and 2g+1, as two (beats, L) arrays."""
    lower = np.asarray(lower, dtype=np.int64)
    count, lanes = lower.shape
    merged = np.stack([lower, np.asarray(upper, dtype=np.int64)], axis=2).reshape(count, 2 * lanes)
    return merged[:, :lanes], merged[:, lanes:]


def pack_lanes(values, bits=16):
    """One integer per row, lane 0 in the low bits."""
    values = np.asarray(values, dtype=np.int64) & ((1 << bits) - 1)
    result = []
    for row in values:
        word = 0
        for lane in range(len(row) - 1, -1, -1):
            word = (word << bits) | int(row[lane])
        result.append(word)
    return result


def unpack_lanes(word, count, bits=16, signed_values=True):
    lanes = [(word >> (bits * k)) & ((1 << bits) - 1) for k in range(count)]
    return [signed(v, bits) for v in lanes] if signed_values else lanes


@dataclass
class PortTrace:
    """Expected content of one stream port, cycle by cycle."""

    visible: dict = field(default_factory=dict)  # cycle -> beat on the port
    taken: list = field(default_factory=list)  # (cycle, beat)
    dropped: list = field(default_factory=list)  # (cycle, beat)


def framer_trace(arrival_cycles, tready, first_cycle, last_cycle):
    """Hold-and-drop framer. Beat b reaches the port register at the end of cycle arrival_cycles[b]-1.

    tready(cycle) gives TREADY in a cycle. A beat on the port is taken at the end of a cycle with
    TREADY high. A beat arriving while the port holds an untaken beat is dropped; one arriving in
    the cycle the held beat is taken replaces it.
    """
    trace = PortTrace()
    arrivals = {}
    for beat, cycle in enumerate(arrival_cycles):
        arrivals[int(cycle)] = beat
    port = None
    for cycle in range(first_cycle, last_cycle + 1):
        if cycle in arrivals:
            beat = arrivals[cycle]
            if port is None:
                port = beat
            else:
                trace.dropped.append((cycle - 1, beat))
        if port is not None:
            trace.visible[cycle] = port
            if tready(cycle):
                trace.taken.append((cycle, port))
                port = None
    return trace


def self_check():
    rng = np.random.default_rng(1)

    # Unity and exact values
    x = np.arange(-2048, 2048)
    y, sat = correct(x, 0, GAIN_UNITY)
    assert np.array_equal(y, 16 * x) and not sat.any()
    y, _ = correct([100], [3], [16384 + 8192])
    assert y[0] == ((400 - 3) * 24576 + 2048) >> 12
    y, sat = correct([2047, -2048], [-512, 511], [65535, 65535])
    assert list(y) == [OUT_MAX, OUT_MIN] and sat.all()
    y, _ = correct([-1], [0], [1])
    assert y[0] == 0

    # Independent formula in plain integers
    for _ in range(2000):
        xi, oi, gi = int(rng.integers(-2048, 2048)), int(rng.integers(-512, 512)), int(rng.integers(0, 65536))
        ref = ((4 * xi - oi) * gi + 2048) // 4096
        ref = max(OUT_MIN, min(OUT_MAX, ref))
        assert correct([xi], [oi], [gi])[0][0] == ref

    # Markers and indexes
    beats = free_mode_beats(np.zeros((600, 4)), np.zeros((600, 4)), 4, frame=1023, mframe=4092)
    marks = np.flatnonzero(beats.mark)
    assert marks[0] == 0 and beats.mark_lane[0] == 0
    assert beats.mark_lane[marks[1]] == 1023 % 4 and marks[1] == 1023 // 4
    assert beats.index[590] == (590 * 4) % 4092
    ramp = free_mode_beats(np.zeros((2000, 8)), np.ones((2000, 8)), 8, ramp=np.ones(2000))
    assert ramp.samples[600, 3] == (600 * 8 + 3) % 4096 and not ramp.ovr.any()

    # Swap at the marker lane
    beats = free_mode_beats(np.ones((600, 4)), np.zeros((600, 4)), 4, frame=1023, mframe=4092)
    swap = Swap(int(marks[1]), np.zeros(4, dtype=np.int64), np.full(4, 2 * GAIN_UNITY))
    y, tuser = corrected_beats(beats, 4, [swap])
    assert list(y[marks[1]]) == [16, 16, 16, 32] and list(y[marks[1] + 1]) == [32] * 4
    assert tuser[marks[1]] & TUSER_SOF and (tuser[marks[1]] >> TUSER_LANE_LSB) & 0xF == 3

    # Tap against plain loops, with breaks, a swap and saturation
    lanes, count = 4, 300
    codes = rng.integers(-2048, 2048, (count, lanes))
    linked = rng.random(count) > 0.05
    linked[0] = False
    beats = free_mode_beats(codes, np.zeros((count, lanes)), lanes, frame=1023, mframe=4092, linked=linked)
    first = (rng.integers(-512, 512, lanes), rng.integers(0, 65536, lanes), rng.integers(-2048, 2048, lanes))
    mark = int(np.flatnonzero(beats.mark)[1])
    swap = Swap(mark, rng.integers(-512, 512, lanes), rng.integers(0, 65536, lanes), rng.integers(-2048, 2048, lanes))
    y, tuser = corrected_beats(beats, lanes, [swap], first)
    flat = codes.reshape(-1)
    for n in range(count * lanes):
        b, k = divmod(n, lanes)
        new_set = b > mark or (b == mark and k >= beats.mark_lane[mark])
        o, g, s = (int(v[k]) for v in ((swap.offsets, swap.gains, swap.taps) if new_set else first))
        left = k > 0 or linked[b]
        right = k < lanes - 1 or (b + 1 < count and linked[b + 1])
        d = int(flat[n - 1]) - 2 * int(flat[n]) + int(flat[n + 1]) if left and right else 0
        h = (g * s + 8192) >> 14
        z = ((((4 * int(flat[n]) - o) * g) << 2) + h * d + 8192) >> 14
        assert y[b, k] == max(OUT_MIN, min(OUT_MAX, z)), n
        if z != y[b, k]:
            assert tuser[b] & TUSER_OVR
    assert (tuser & TUSER_OVR).any() and not (tuser & TUSER_OVR).all()

    # The example of the interface specification, linked and as the last beat of a run
    example = free_mode_beats([[0, 0, 0, 90], [100, 120, 160, 140], [110, 0, 0, 0]], np.zeros((3, 4)), 4)
    unity_tap = (np.zeros(4), np.full(4, GAIN_UNITY), np.full(4, 1024))
    assert list(corrected_beats(example, 4, [], unity_tap)[0][1]) == [1601, 1921, 2556, 2239]
    example.linked[2] = False
    assert list(corrected_beats(example, 4, [], unity_tap)[0][1]) == [1601, 1921, 2556, 2240]

    # h of the extreme sets fits 14 bits
    h = bandwidth.folded_tap([65535, 65535, 65535], [-2048, 2047, 0])
    assert list(h) == [-8192, 8188, 0]

    # A ramp passes unchanged, and a wrong neighbour shows
    ramp = free_mode_beats(np.zeros((40, lanes)), np.zeros((40, lanes)), lanes, ramp=np.ones(40))
    taps = (np.zeros(lanes), np.full(lanes, 65535), np.array([2047, -2048, 1500, -700]))
    y, tuser = corrected_beats(ramp, lanes, [], taps)
    assert np.array_equal(y, ramp.samples) and not (tuser & TUSER_OVR).any()
    ramp.samples[20:] = (ramp.samples[20:] + 1000) % 4096
    y, _ = corrected_beats(ramp, lanes, [], taps)
    assert y[19, 3] != ramp.samples[19, 3] and y[20, 0] != ramp.samples[20, 0]
    d = signed(int(ramp.samples[19, 3] - 2 * ramp.samples[20, 0] + ramp.samples[20, 1]), 12)
    assert y[20, 0] == (ramp.samples[20, 0] + int(bandwidth.folded_tap(65535, 2047)) * d) % 4096
    ramp.linked[20] = False
    y, _ = corrected_beats(ramp, lanes, [], taps)
    assert np.array_equal(y, ramp.samples)

    # A change of the ramp flag unlinks, in both directions
    mixed = free_mode_beats(rng.integers(-2048, 2048, (12, lanes)), np.zeros((12, lanes)), lanes, ramp=np.arange(12) % 8 >= 4)
    y, _ = corrected_beats(mixed, lanes, [], taps)
    plain, _ = corrected_beats(mixed, lanes, [], taps[:2])
    assert y[4, 0] == mixed.samples[4, 0] and y[7, 3] == mixed.samples[7, 3]
    assert y[3, 3] == plain[3, 3] and y[8, 0] == plain[8, 0]

    # Pair mode against plain loops over the merged order
    count = 60
    pair = []
    for c in range(2):
        valid = rng.random(count) > 0.1
        linked = valid & np.roll(valid, 1)
        linked[0] = False
        pair.append(free_mode_beats(rng.integers(-2048, 2048, (count, lanes)), np.zeros((count, lanes)), lanes, linked=linked))
        pair[c].valid = valid
    sets = [(rng.integers(-512, 512, lanes), rng.integers(0, 65536, lanes), rng.integers(-2048, 2048, lanes)) for _ in range(2)]
    outputs = [corrected_beats(pair[c], lanes, [], sets[c], partner=pair[1 - c], upper=bool(c))[0] for c in range(2)]
    for b in range(count):
        joined = pair[0].linked[b] and pair[1].linked[b]
        joined_next = b + 1 < count and pair[0].linked[b + 1] and pair[1].linked[b + 1]
        both = pair[0].valid[b] and pair[1].valid[b]
        for c in range(2):
            if not pair[c].valid[b]:
                continue
            for k in range(lanes):
                x = int(pair[c].samples[b, k])
                partner = pair[1 - c].samples
                if c == 0:
                    left = (int(partner[b, k - 1]), both) if k else (int(partner[b - 1, lanes - 1]), joined)
                    right = (int(partner[b, k]), both)
                else:
                    left = (int(partner[b, k]), both)
                    right = (int(partner[b, k + 1]), both) if k < lanes - 1 else (int(partner[(b + 1) % count, 0]), joined_next)
                d = left[0] - 2 * x + right[0] if left[1] and right[1] else 0
                o, g, s = (int(v[k]) for v in sets[c])
                z = ((((4 * x - o) * g) << 2) + ((g * s + 8192) >> 14) * d + 8192) >> 14
                assert outputs[c][b, k] == max(OUT_MIN, min(OUT_MAX, z)), (b, c, k)

    # One channel of a pair leaves the ramp, and the joint of two ramp samples holds
    both_ramp = free_mode_beats(np.zeros((8, 4)), np.zeros((8, 4)), 4, ramp=np.ones(8))
    b_leaves = free_mode_beats(rng.integers(-2048, 2048, (8, 4)), np.zeros((8, 4)), 4, ramp=np.arange(8) < 5)
    unit_set = (np.zeros(4, dtype=np.int64), np.full(4, GAIN_UNITY), np.ones(4, dtype=np.int64))
    a_lanes = corrected_beats(both_ramp, 4, [], unit_set, partner=b_leaves)[0]
    b_lanes = corrected_beats(b_leaves, 4, [], unit_set, partner=both_ramp, upper=True)[0]
    assert list(b_lanes[4]) == [17, 18, 19, 20] and a_lanes[5, 0] == 20

    lower, upper = merge_pair([[1, 2, 3, 4]], [[5, 6, 7, 8]])
    assert list(lower[0]) == [1, 5, 2, 6] and list(upper[0]) == [3, 7, 4, 8]

    # Hold and drop
    ready = {5: False, 6: False, 7: False}
    trace = framer_trace(range(3, 13), lambda c: ready.get(c, True), 0, 20)
    assert [b for _, b in trace.dropped] == [3, 4, 5]
    assert [b for _, b in trace.taken] == [0, 1, 2, 6, 7, 8, 9]
    assert trace.visible[5] == 2 and trace.visible[8] == 2 and trace.visible[9] == 6

    # Packing
    assert unpack_lanes(pack_lanes([[1, -1, 3, -32768]])[0], 4) == [1, -1, 3, -32768]

    # Register map
    for build in BUILDS.values():
        regs = register_map(build["NUM_CH"], build["NUM_LANES"], build["PAIR_EN"])
        addresses = [reg.addr for reg in regs]
        assert len(addresses) == len(set(addresses))
        assert not set(addresses) & set(unmapped_addresses(build["NUM_CH"], build["NUM_LANES"]))
    print("rsl_model self-check passed")


if __name__ == "__main__":
    self_check()
