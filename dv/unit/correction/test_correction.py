"""Unit tests of rsl_correction against a cycle model written from the formula."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

TOPLEVEL = "rsl_correction_tb"
SOURCES = [
    "rtl/pkg/rsl_pkg.sv",
    "rtl/if/rsl_beat_if.sv",
    "rtl/if/rsl_coef_if.sv",
    "rtl/core/rsl_corr_lane.sv",
    "rtl/core/rsl_correction.sv",
    "dv/unit/correction/rsl_correction_tb.sv",
]
PARAMETERS = [{"NUM_LANES": 8}, {"NUM_LANES": 4}]

LATENCY = 4
SAMPLE_W = 12
OUT_W = 16
OFFSET_W = 10
GAIN_W = 16
INDEX_W = 25
GAIN_UNITY = 16384


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def correct(raw, offset, gain):
    """Corrected output and saturation flag of one sample."""
    x = signed(raw, SAMPLE_W)
    o = signed(offset, OFFSET_W)
    y = ((4 * x - o) * gain + 2048) >> 12
    if y > 32767:
        return 32767, True
    if y < -32768:
        return -32768 & 0xFFFF, True
    return y & 0xFFFF, False


def pack(values, width):
    word = 0
    for k, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (width * k)
    return word


def unpack(word, width, count):
    return [(word >> (width * k)) & ((1 << width) - 1) for k in range(count)]


class Model:
    """Coefficient sets and the output pipeline, cycle by cycle."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.reset()

    def reset(self):
        self.active = [(0, GAIN_UNITY)] * self.lanes
        self.pending_set = [(0, GAIN_UNITY)] * self.lanes
        self.pending = False
        self.swapped = False
        self.future = {}

    def step(self, cycle, beat, offer):
        """Advance over one cycle whose inputs are beat and offer."""
        swap = beat is not None and beat["mark"] and self.pending
        if beat is not None:
            out = dict(beat)
            samples, ovr = [], []
            for k in range(self.lanes):
                raw = beat["sample"][k]
                if beat["ramp"]:
                    samples.append(raw & 0xFFF)
                    ovr.append(beat["ovr"][k])
                    continue
                use_pending = swap and k >= beat["mark_lane"]
                offset, gain = (self.pending_set if use_pending else self.active)[k]
                y, sat = correct(raw, offset, gain)
                samples.append(y)
                ovr.append(beat["ovr"][k] | int(sat))
            out["sample"] = samples
            out["ovr"] = ovr
            self.future[cycle + LATENCY] = out
        if swap:
            self.active = list(self.pending_set)
        self.swapped = swap
        if offer is not None:
            self.pending_set = list(offer)
            self.pending = True
        elif swap:
            self.pending = False


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.lanes = len(dut.din_ovr)
        self.model = Model(self.lanes)
        self.cycle = 0
        self.beats_out = 0
        self.saturations = 0
        self.swaps = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle()
        self.dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.model.reset()
        self.model.future = {}
        self.dut.rst_n.value = 1

    def idle(self):
        d = self.dut
        d.din_valid.value = 0
        d.din_sample.value = 0
        d.din_ovr.value = 0
        d.din_mark.value = 0
        d.din_mark_lane.value = 0
        d.din_first.value = 0
        d.din_ramp.value = 0
        d.din_index.value = 0
        d.din_aligned.value = 0
        d.coef_update.value = 0
        d.coef_offset.value = 0
        d.coef_gain.value = GAIN_UNITY

    def check_outputs(self):
        d, m = self.dut, self.model
        expected = m.future.pop(self.cycle, None)
        assert int(d.dout_valid.value) == (expected is not None), (
            f"cycle {self.cycle}: dout_valid {int(d.dout_valid.value)}")
        if expected is not None:
            got = unpack(int(d.dout_sample.value), OUT_W, self.lanes)
            assert got == expected["sample"], (
                f"cycle {self.cycle}: samples {got} expected {expected['sample']}")
            got_ovr = unpack(int(d.dout_ovr.value), 1, self.lanes)
            assert got_ovr == expected["ovr"], f"cycle {self.cycle}: ovr {got_ovr}"
            for name in ("mark", "first", "ramp", "index", "aligned"):
                assert int(getattr(d, "dout_" + name).value) == int(expected[name]), (
                    f"cycle {self.cycle}: {name}")
            if expected["mark"]:
                assert int(d.dout_mark_lane.value) == expected["mark_lane"]
            self.beats_out += 1
            self.saturations += sum(expected["ovr"])
        offsets = unpack(int(d.active_offset.value), OFFSET_W, self.lanes)
        gains = unpack(int(d.active_gain.value), GAIN_W, self.lanes)
        assert list(zip(offsets, gains)) == m.active, f"cycle {self.cycle}: active set"
        assert int(d.coef_pending.value) == int(m.pending), f"cycle {self.cycle}: pending"
        assert int(d.coef_swapped.value) == int(m.swapped), f"cycle {self.cycle}: swapped"
        self.swaps += int(m.swapped)

    async def cycle_with(self, beat=None, offer=None, reset=False):
        """Check this cycle's outputs, then drive its inputs."""
        d = self.dut
        self.check_outputs()
        self.idle()
        d.rst_n.value = 0 if reset else 1
        if beat is not None:
            d.din_valid.value = 1
            d.din_sample.value = pack(beat["sample"], SAMPLE_W)
            d.din_ovr.value = pack(beat["ovr"], 1)
            d.din_mark.value = beat["mark"]
            d.din_mark_lane.value = beat["mark_lane"]
            d.din_first.value = beat["first"]
            d.din_ramp.value = beat["ramp"]
            d.din_index.value = beat["index"]
            d.din_aligned.value = beat["aligned"]
        if offer is not None:
            d.coef_update.value = 1
            d.coef_offset.value = pack([o for o, _ in offer], OFFSET_W)
            d.coef_gain.value = pack([g for _, g in offer], GAIN_W)
        if reset:
            self.model.reset()
        else:
            self.model.step(self.cycle, beat, offer)
        await FallingEdge(d.clk)
        self.cycle += 1

    async def drain(self):
        for _ in range(LATENCY + 2):
            await self.cycle_with()
        assert not self.model.future


def random_beat(rng, lanes, mark=None, mark_lane=None, ramp=False, extreme=False):
    if extreme:
        samples = [rng.choice([0x800, 0x7FF, 0x000, 0xFFF, 0x801, 0x7FE]) for _ in range(lanes)]
    else:
        samples = [rng.getrandbits(SAMPLE_W) for _ in range(lanes)]
    if mark is None:
        mark = rng.random() < 0.2
    return {
        "sample": samples,
        "ovr": [int(rng.random() < 0.05) for _ in range(lanes)],
        "mark": int(mark),
        "mark_lane": rng.randrange(lanes) if mark_lane is None else mark_lane,
        "first": int(rng.random() < 0.05),
        "ramp": int(ramp),
        "index": rng.getrandbits(INDEX_W),
        "aligned": rng.getrandbits(1),
    }


def random_offer(rng, lanes, extreme=False):
    offer = []
    for _ in range(lanes):
        if extreme:
            offset = rng.choice([0x200, 0x1FF, 0x000, 0x3FF])
            gain = rng.choice([0, 1, 0xFFFF, 0x8000, GAIN_UNITY])
        else:
            offset = rng.getrandbits(OFFSET_W)
            gain = rng.getrandbits(GAIN_W)
        offer.append((offset, gain))
    return offer


@cocotb.test()
async def test_random_values(dut):
    """Random samples and coefficients, extremes included, with random gaps and offers."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(11)
    for _ in range(3000):
        beat = None
        if rng.random() < 0.8:
            beat = random_beat(rng, bench.lanes, extreme=rng.random() < 0.2)
        offer = None
        if rng.random() < 0.05:
            offer = random_offer(rng, bench.lanes, extreme=rng.random() < 0.3)
        await bench.cycle_with(beat, offer)
    await bench.drain()
    assert bench.beats_out > 2000
    assert bench.swaps > 50
    assert bench.saturations > 0


@cocotb.test()
async def test_saturation(dut):
    """Full-scale inputs with the largest gain and offset saturate and flag OVR."""
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes
    cases = [
        (0x800, 0x1FF, 0xFFFF),
        (0x7FF, 0x200, 0xFFFF),
        (0x7FF, 0x000, 0x8000),
        (0x800, 0x000, 0x8000),
        (0x400, 0x000, 0x8000),
        (0x7FF, 0x000, GAIN_UNITY),
    ]
    for raw, offset, gain in cases:
        await bench.cycle_with(offer=[(offset, gain)] * lanes)
        await bench.cycle_with(random_beat(random.Random(0), lanes, mark=1, mark_lane=0))
        beat = random_beat(random.Random(1), lanes, mark=0)
        beat["sample"] = [raw] * lanes
        beat["ovr"] = [0] * lanes
        await bench.cycle_with(beat)
    await bench.drain()
    assert correct(0x800, 0x1FF, 0xFFFF) == (-32768 & 0xFFFF, True)
    assert correct(0x7FF, 0x000, GAIN_UNITY) == (0x7FF0, False)
    assert bench.saturations >= 4 * lanes


@cocotb.test()
async def test_swap_every_lane(dut):
    """A swap at each marker lane splits the marker beat at that lane."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(5)
    lanes = bench.lanes
    for lane in range(lanes):
        await bench.cycle_with(random_beat(rng, lanes, mark=0))
        await bench.cycle_with(offer=random_offer(rng, lanes))
        await bench.cycle_with(random_beat(rng, lanes, mark=0))
        await bench.cycle_with(random_beat(rng, lanes, mark=1, mark_lane=lane))
        await bench.cycle_with(random_beat(rng, lanes, mark=0))
        await bench.cycle_with()
    await bench.drain()
    assert bench.swaps == lanes


@cocotb.test()
async def test_offer_on_marker(dut):
    """An offer in the marker cycle waits for the next marker, also behind a swap."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(7)
    lanes = bench.lanes
    # No set pending: the marker passes and the offer stays pending
    await bench.cycle_with(random_beat(rng, lanes, mark=1, mark_lane=3), random_offer(rng, lanes))
    assert bench.model.pending
    for _ in range(3):
        await bench.cycle_with(random_beat(rng, lanes, mark=0))
    # A set pending: it swaps in, and the new offer becomes pending
    await bench.cycle_with(random_beat(rng, lanes, mark=1, mark_lane=2), random_offer(rng, lanes))
    await bench.cycle_with(random_beat(rng, lanes, mark=0))
    await bench.cycle_with(random_beat(rng, lanes, mark=1, mark_lane=1))
    await bench.cycle_with(random_beat(rng, lanes, mark=0))
    # Marker with valid low does not swap
    await bench.cycle_with(offer=random_offer(rng, lanes))
    dut.din_mark.value = 1
    await bench.cycle_with()
    await bench.cycle_with(random_beat(rng, lanes, mark=1, mark_lane=0))
    await bench.drain()
    assert bench.swaps == 3


@cocotb.test()
async def test_double_offer(dut):
    """A second offer before the marker replaces the pending set."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(9)
    lanes = bench.lanes
    await bench.cycle_with(offer=random_offer(rng, lanes))
    await bench.cycle_with(random_beat(rng, lanes, mark=0))
    second = random_offer(rng, lanes)
    await bench.cycle_with(random_beat(rng, lanes, mark=0), second)
    await bench.cycle_with(offer=second)
    await bench.cycle_with(random_beat(rng, lanes, mark=1, mark_lane=lanes - 1))
    await bench.cycle_with(random_beat(rng, lanes, mark=0))
    await bench.drain()
    assert bench.model.active == second
    assert bench.swaps == 1


@cocotb.test()
async def test_ramp_bypass(dut):
    """Ramp beats pass as four zero bits over the raw sample, whatever the coefficients."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(13)
    lanes = bench.lanes
    await bench.cycle_with(offer=random_offer(rng, lanes, extreme=True))
    await bench.cycle_with(random_beat(rng, lanes, mark=1, mark_lane=0))
    for n in range(600):
        beat = random_beat(rng, lanes, mark=(n % 37 == 0), ramp=True)
        beat["sample"] = [(n * lanes + k) % 4096 for k in range(lanes)]
        beat["ovr"] = [0] * lanes
        offer = random_offer(rng, lanes) if n % 50 == 3 else None
        await bench.cycle_with(beat, offer)
    await bench.drain()
    assert bench.swaps >= 2


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset drops the beats in flight and the coefficient sets, and traffic resumes."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(17)
    lanes = bench.lanes
    for length in (1, 2, 5):
        for _ in range(40):
            offer = random_offer(rng, lanes) if rng.random() < 0.1 else None
            await bench.cycle_with(random_beat(rng, lanes), offer)
        await bench.cycle_with(offer=random_offer(rng, lanes))
        for _ in range(length):
            await bench.cycle_with(random_beat(rng, lanes), random_offer(rng, lanes), reset=True)
        bench.model.future = {}
        # First cycle after reset carries a marker beat and an offer
        await bench.cycle_with(random_beat(rng, lanes, mark=1), random_offer(rng, lanes))
        for _ in range(10):
            await bench.cycle_with(random_beat(rng, lanes))
    await bench.drain()
