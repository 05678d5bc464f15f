"""Unit tests of a pair of rsl_framer ports against a model written from the stream rules."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

TOPLEVEL = "rsl_framer_tb"
SOURCES = [
    "rtl/pkg/rsl_pkg.sv",
    "rtl/if/rsl_beat_if.sv",
    "rtl/core/rsl_framer.sv",
    "dv/unit/framer/rsl_framer_tb.sv",
]
PARAMETERS = [{"NUM_LANES": 8, "PAIR_EN": 1}, {"NUM_LANES": 4, "PAIR_EN": 0}]

OUT_W = 16
INDEX_W = 25
TUSER_W = 32


def pack(values, width):
    word = 0
    for k, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (width * k)
    return word


def tuser(index, sof, lane, aligned, ovr):
    return (index & ((1 << INDEX_W) - 1)) | (lane << 25) | (sof << 29) | (aligned << 30) | (ovr << 31)


def port_beat(beats, port, lanes, pair, period):
    """TDATA and TUSER that port carries for channel beats (A, B), or None.

    The merged index counts modulo 2P, where P is the channel's multiframe length.
    """
    a, b = beats
    if not pair:
        own = beats[port]
        if own is None:
            return None
        lane = own["mark_lane"] if own["mark"] else 0
        return (pack(own["sample"], OUT_W),
                tuser(own["index"], own["mark"], lane, own["aligned"], int(any(own["ovr"]))))
    if a is None or b is None:
        return None
    merged, merged_ovr = [], []
    for k in range(lanes):
        merged += [a["sample"][k], b["sample"][k]]
        merged_ovr += [a["ovr"][k], b["ovr"][k]]
    half = slice(port * lanes, (port + 1) * lanes)
    index = (2 * a["index"] + port * lanes) % (2 * period)
    lane = 2 * a["mark_lane"] if a["mark"] else 0
    return (pack(merged[half], OUT_W),
            tuser(index, a["mark"], lane, a["aligned"] & b["aligned"], int(any(merged_ovr[half]))))


class Port:
    """Hold-and-drop state of one AXI4-Stream port."""

    def __init__(self):
        self.reset()
        self.taken = []
        self.dropped = []

    def reset(self):
        self.held = None
        self.drop = False

    def step(self, beat, ready):
        drop = beat is not None and self.held is not None and not ready
        if self.held is not None and ready:
            self.taken.append(self.held)
        if beat is not None and (self.held is None or ready):
            self.held = beat
        elif ready:
            self.held = None
        if drop:
            self.dropped.append(beat)
        self.drop = drop


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.pair_en = int(dut.pair_enabled.value)
        self.lanes = len(dut.beat_ovr) // 2
        self.ports = [Port(), Port()]
        self.cycle = 0
        self.seen_taken = [0, 0]
        self.seen_drops = [0, 0]
        self.period = 1 << 24

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle()
        self.dut.pair_mode.value = 0
        self.dut.mframe_len_m1.value = self.period - 1
        self.dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
            assert int(self.dut.m_axis_tvalid.value) == 0
        self.dut.rst_n.value = 1

    def idle(self):
        d = self.dut
        d.beat_valid.value = 0
        d.beat_sample.value = 0
        d.beat_ovr.value = 0
        d.beat_mark.value = 0
        d.beat_mark_lane.value = 0
        d.beat_first.value = 0
        d.beat_ramp.value = 0
        d.beat_index.value = 0
        d.beat_aligned.value = 0
        d.m_axis_tready.value = 0

    def check_outputs(self, in_reset):
        d = self.dut
        width = self.lanes * OUT_W
        tvalid = int(d.m_axis_tvalid.value)
        tdata = int(d.m_axis_tdata.value)
        user = int(d.m_axis_tuser.value)
        drops = int(d.evt_drop.value)
        for p, port in enumerate(self.ports):
            valid = (tvalid >> p) & 1
            if in_reset:
                assert valid == 0, f"cycle {self.cycle}: TVALID {p} high in reset"
                continue
            assert valid == int(port.held is not None), f"cycle {self.cycle}: TVALID {p}"
            if valid:
                got = ((tdata >> (p * width)) & ((1 << width) - 1),
                       (user >> (p * TUSER_W)) & ((1 << TUSER_W) - 1))
                assert got[0] == port.held[0], f"cycle {self.cycle}: TDATA {p}"
                assert got[1] == port.held[1], (
                    f"cycle {self.cycle}: TUSER {p} {got[1]:08x} expected {port.held[1]:08x}")
            assert (drops >> p) & 1 == int(port.drop), f"cycle {self.cycle}: evt_drop {p}"
            self.seen_drops[p] += (drops >> p) & 1

    async def cycle_with(self, beats=(None, None), ready=(1, 1), pair=False, reset=False):
        d = self.dut
        self.check_outputs(in_reset=(int(d.rst_n.value) == 0))
        self.idle()
        d.rst_n.value = 0 if reset else 1
        d.pair_mode.value = int(pair)
        d.mframe_len_m1.value = self.period - 1
        d.m_axis_tready.value = ready[0] | (ready[1] << 1)
        valid = [int(b is not None) for b in beats]
        d.beat_valid.value = valid[0] | (valid[1] << 1)
        filled = [b if b is not None else empty_beat(self.lanes) for b in beats]
        d.beat_sample.value = pack(filled[0]["sample"] + filled[1]["sample"], OUT_W)
        d.beat_ovr.value = pack(filled[0]["ovr"] + filled[1]["ovr"], 1)
        d.beat_mark.value = filled[0]["mark"] | (filled[1]["mark"] << 1)
        d.beat_mark_lane.value = filled[0]["mark_lane"] | (filled[1]["mark_lane"] << 3)
        d.beat_index.value = pack([filled[0]["index"], filled[1]["index"]], INDEX_W)
        d.beat_aligned.value = filled[0]["aligned"] | (filled[1]["aligned"] << 1)
        for p, port in enumerate(self.ports):
            if reset:
                port.reset()
            else:
                port.step(port_beat(beats, p, self.lanes, pair and self.pair_en, self.period), ready[p])
        await FallingEdge(d.clk)
        self.cycle += 1


def empty_beat(lanes):
    return {"sample": [0] * lanes, "ovr": [0] * lanes, "mark": 0, "mark_lane": 0,
            "index": 0, "aligned": 0}


def random_beat(rng, lanes, index, mark_lane=None):
    mark = mark_lane is not None
    return {
        "sample": [rng.getrandbits(OUT_W) for _ in range(lanes)],
        "ovr": [int(rng.random() < 0.05) for _ in range(lanes)],
        "mark": int(mark),
        "mark_lane": mark_lane if mark else rng.randrange(lanes),
        "index": index,
        "aligned": int(rng.random() < 0.9),
    }


def channel_stream(rng, lanes, count, start, period):
    """Beats of one channel with indexes L apart and a marker every 43 samples."""
    frame = 43
    beats = []
    for n in range(count):
        index = (start + n * lanes) % period
        to_frame_start = -index % frame
        mark_lane = to_frame_start if to_frame_start < lanes else None
        beats.append(random_beat(rng, lanes, index, mark_lane))
    return beats


@cocotb.test()
async def test_stream_no_backpressure(dut):
    """With TREADY high every beat goes out in the next cycle, unchanged."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(1)
    lanes = bench.lanes
    a = channel_stream(rng, lanes, 300, 0, 1 << 12)
    b = channel_stream(rng, lanes, 300, 3 * lanes, 1 << 12)
    for n in range(300):
        gap = rng.random() < 0.1
        await bench.cycle_with((None if gap else a[n], None if gap else b[n]))
    for _ in range(3):
        await bench.cycle_with()
    for port in bench.ports:
        assert not port.dropped
        assert len(port.taken) > 250


@cocotb.test()
async def test_random_tready(dut):
    """Random TREADY holds beats and drops exactly the beats that meet a held one."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(2)
    lanes = bench.lanes
    for ready_rate in (0.9, 0.5, 0.1):
        a = channel_stream(rng, lanes, 800, 0, 1 << 14)
        b = channel_stream(rng, lanes, 800, lanes, 1 << 14)
        for n in range(800):
            ready = tuple(int(rng.random() < ready_rate) for _ in range(2))
            await bench.cycle_with((a[n], b[n]), ready)
    for _ in range(4):
        await bench.cycle_with()
    for p, port in enumerate(bench.ports):
        # Every beat is either taken or dropped, in order, once
        assert len(port.taken) + len(port.dropped) == 2400
        assert bench.seen_drops[p] == len(port.dropped)
        assert len(port.dropped) > 500
        indexes = [user & ((1 << INDEX_W) - 1) for _, user in port.taken]
        assert all((j - i) % (1 << 14) > 0 for i, j in zip(indexes, indexes[1:]))


@cocotb.test()
async def test_pair_merge(dut):
    """Pair mode interleaves A and B, and both ports carry merged index, SOF and LANE."""
    bench = Bench(dut)
    if not bench.pair_en:
        # Without PAIR_EN the pair_mode input is ignored
        await bench.start()
        rng = random.Random(3)
        a = channel_stream(rng, bench.lanes, 100, 0, 1 << 12)
        b = channel_stream(rng, bench.lanes, 100, 0, 1 << 12)
        for n in range(100):
            await bench.cycle_with((a[n], b[n]), pair=True)
        await bench.cycle_with(pair=True)
        assert len(bench.ports[0].taken) == 100
        return
    period = 1 << 12
    bench.period = period
    await bench.start()
    rng = random.Random(3)
    lanes = bench.lanes
    a = channel_stream(rng, lanes, 400, 0, period)
    b = [dict(beat) for beat in a]
    for beat in b:
        beat["sample"] = [rng.getrandbits(OUT_W) for _ in range(lanes)]
        beat["ovr"] = [int(rng.random() < 0.05) for _ in range(lanes)]
    for n in range(400):
        ready = tuple(int(rng.random() < 0.8) for _ in range(2))
        await bench.cycle_with((a[n], b[n]), ready, pair=True)
    for _ in range(3):
        await bench.cycle_with(pair=True)
    lower, upper = bench.ports
    marks = [t for t in lower.taken if (t[1] >> 29) & 1]
    assert marks, "no frame start reached the lower port"
    assert {(t[1] >> 25) & 0xF for t in marks} == {2 * k for k in range(lanes)}

    # Merged order checked directly on one beat
    lane_pairs = [(a[0]["sample"][k], b[0]["sample"][k]) for k in range(lanes)]
    merged = [s for pair in lane_pairs for s in pair]
    assert port_beat((a[0], b[0]), 0, lanes, True, period)[0] == pack(merged[:lanes], OUT_W)
    assert port_beat((a[0], b[0]), 1, lanes, True, period)[0] == pack(merged[lanes:], OUT_W)
    assert port_beat((a[0], b[0]), 1, lanes, True, period)[1] & 0x1FFFFFF == 2 * a[0]["index"] + lanes

    # Pair mode off again after the channels have gone quiet
    for _ in range(4):
        await bench.cycle_with()
    a = channel_stream(rng, lanes, 50, 0, period)
    b = channel_stream(rng, lanes, 50, 0, period)
    for n in range(50):
        await bench.cycle_with((a[n], b[n]))
    await bench.cycle_with()


@cocotb.test()
async def test_pair_index_wrap(dut):
    """The upper port's merged index wraps at 2P for the shortest, an odd and the longest P."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(6)
    lanes = bench.lanes
    pair = bool(bench.pair_en)
    wrapped = 0
    taken = 0
    for period in (32 * lanes, 43 * lanes, 1 << 24):
        # P is quasi-static, so give it two idle cycles to settle before traffic
        bench.period = period
        await bench.cycle_with(pair=pair)
        await bench.cycle_with(pair=pair)
        # Lane-0 indexes from P-5 to P-2 cover no wrap, a wrap to 0 and a wrap past 0
        for start in range(period - 5 - 4 * lanes, period - 1 - 4 * lanes):
            a = channel_stream(rng, lanes, 12, start, period)
            b = [dict(beat, sample=[rng.getrandbits(OUT_W) for _ in range(lanes)]) for beat in a]
            for n in range(12):
                ready = tuple(int(rng.random() < 0.8) for _ in range(2))
                await bench.cycle_with((a[n], b[n]), ready, pair=pair)
            for _ in range(2):
                await bench.cycle_with(pair=pair)
        if pair:
            upper = [user & ((1 << INDEX_W) - 1) for _, user in bench.ports[1].taken[taken:]]
            assert all(index < 2 * period for index in upper)
            wrapped += sum(index < lanes for index in upper)
            taken = len(bench.ports[1].taken)
    if pair:
        assert wrapped >= 6, f"only {wrapped} wrapped beats reached the upper port"
        # Independent spot values with P = 256 on the large build
        a = empty_beat(lanes)
        for index, expected in ((250, 508), (251, 510), (252, 0), (253, 2)):
            a["index"] = index
            if lanes == 8:
                assert port_beat((a, a), 1, lanes, True, 256)[1] & 0x1FFFFFF == expected


@cocotb.test()
async def test_pair_one_channel_missing(dut):
    """In pair mode a beat of one channel alone goes out on neither port."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(4)
    lanes = bench.lanes
    a = channel_stream(rng, lanes, 60, 0, 1 << 12)
    for n in range(60):
        beats = (a[n], a[n] if n % 3 else None)
        await bench.cycle_with(beats, pair=True)
    await bench.cycle_with(pair=True)
    # Without PAIR_EN the ports stay independent
    assert len(bench.ports[0].taken) == (40 if bench.pair_en else 60)
    assert len(bench.ports[1].taken) == 40


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset clears TVALID at once, even on a held beat, and traffic resumes after it."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(5)
    lanes = bench.lanes
    pair = bool(bench.pair_en)
    for length in (1, 3):
        a = channel_stream(rng, lanes, 60, 0, 1 << 12)
        for n in range(30):
            await bench.cycle_with((a[n], a[n]), (rng.getrandbits(1), rng.getrandbits(1)), pair)
        await bench.cycle_with((a[30], a[30]), (0, 0), pair)
        for n in range(length):
            await bench.cycle_with((a[31 + n], a[31 + n]), (0, 0), pair, reset=True)
        # First cycle after reset carries a beat, with TREADY low
        for n in range(35, 60):
            await bench.cycle_with((a[n], a[n]), (int(n > 36), 1), pair)
        await bench.cycle_with(pair=pair)
        await bench.cycle_with(pair=pair)
