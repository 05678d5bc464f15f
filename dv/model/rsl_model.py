"""Transaction-level reference model of the Roselite-TIADC data path and registers."""

from dataclasses import dataclass, field

import numpy as np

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


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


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
    cal_irq = sum(0x1F << (8 * g) for g in range(groups))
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
        Register("RELEASE", REG_RELEASE, "RW", 8 * num_lanes | (1 << 16) | (15 << 24), 0x1F1F03FF, 0x1F1F03FF),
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
        ("CAL_CTRL", 0x00, "RWS", (16 << 8) | (7 << 16), 0x0007FFF3),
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
    ]
    for g in range(groups):
        for name, offset, access, reset, writable in cal:
            defined = writable if access == "RWS" else (0x337FFF if name == "CAL_STATUS" else 0xFFFFFFFF)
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
        holes += [REG_CAL + CAL_STRIDE * g, REG_CAL + CAL_STRIDE * g + 0x24]
    holes += [REG_CAL + CAL_STRIDE * g + offset for g in range(num_ch // 2) for offset in (0x2C, 0x30, 0x3C)]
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
    """Beats of one channel leaving the read side, lane 0 first."""

    samples: np.ndarray
    ovr: np.ndarray
    ramp: np.ndarray
    mark: np.ndarray
    mark_lane: np.ndarray
    index: np.ndarray

    def __len__(self):
        return len(self.samples)


def free_mode_beats(samples, ovr, num_lanes, frame=DEFAULT_FRAME, mframe=DEFAULT_MFRAME, ramp=None):
    """Beats that the write side produces in free mode from the words written after a flush.

    samples and ovr are (words, L) arrays of the words written, in order. ramp is a per-word
    flag; a ramp word carries (n*L + k) mod 4096 and no overrange bits.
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
    return Beats(samples, ovr, ramp, mark, mark_lane, index)


@dataclass
class Swap:
    """A coefficient set taken at a data frame marker."""

    beat: int
    offsets: np.ndarray
    gains: np.ndarray


def corrected_beats(beats, num_lanes, swaps, initial=None):
    """Corrected output of every beat, returns (tdata lanes, tuser) as integer arrays."""
    count = len(beats)
    if initial is None:
        initial = (np.zeros(num_lanes, dtype=np.int64), np.full(num_lanes, GAIN_UNITY, dtype=np.int64))
    offsets = np.empty((count, num_lanes), dtype=np.int64)
    gains = np.empty((count, num_lanes), dtype=np.int64)
    offsets[:] = initial[0]
    gains[:] = initial[1]
    lanes = np.arange(num_lanes)
    for swap in sorted(swaps, key=lambda item: item.beat):
        if swap.beat >= count:
            continue
        if not beats.mark[swap.beat]:
            raise ValueError(f"swap at beat {swap.beat} without a marker")
        at = lanes >= beats.mark_lane[swap.beat]
        offsets[swap.beat, at] = swap.offsets[at]
        gains[swap.beat, at] = swap.gains[at]
        offsets[swap.beat + 1 :] = swap.offsets
        gains[swap.beat + 1 :] = swap.gains

    y, saturated = correct(beats.samples, offsets, gains)
    y = np.where(beats.ramp[:, None], beats.samples, y)
    saturated &= ~beats.ramp[:, None]
    over = beats.ovr.any(axis=1) | saturated.any(axis=1)
    tuser = (
        (beats.index & TUSER_INDEX_MASK)
        | np.where(beats.mark, (beats.mark_lane << TUSER_LANE_LSB) | TUSER_SOF, 0)
        | np.where(over, TUSER_OVR, 0)
    )
    return y, tuser.astype(np.int64)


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
