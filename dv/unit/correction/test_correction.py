"""Unit tests of rsl_correction against a cycle model written from the formula."""

import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import bandwidth  # noqa: E402

TOPLEVEL = "rsl_correction_tb"
SOURCES = [
    "rtl/pkg/rsl_pkg.sv",
    "rtl/if/rsl_beat_if.sv",
    "rtl/if/rsl_coef_if.sv",
    "rtl/core/rsl_corr_lane.sv",
    "rtl/core/rsl_correction.sv",
    "dv/unit/correction/rsl_correction_tb.sv",
]
PARAMETERS = [
    {"NUM_LANES": 8, "PAIR_EN": 1, "UPPER": 0},
    {"NUM_LANES": 8, "PAIR_EN": 1, "UPPER": 1},
    {"NUM_LANES": 4, "PAIR_EN": 0},
]

# A beat reaches dout five cycles after it is driven on din
LATENCY = 5
SAMPLE_W = 12
OUT_W = 16
OFFSET_W = 10
GAIN_W = 16
TAP_W = 12
INDEX_W = 25
GAIN_UNITY = 16384
ZERO_SET = (0, GAIN_UNITY, 0)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def correct(raw, offset, gain, tap=0, second=0):
    """Corrected output and saturation flag of one sample, second difference given."""
    x = signed(raw, SAMPLE_W)
    o = signed(offset, OFFSET_W)
    h = int(bandwidth.folded_tap(gain, signed(tap, TAP_W)))
    y = ((((4 * x - o) * gain) << 2) + h * second + 8192) >> 14
    if y > 32767:
        return 32767, True
    if y < -32768:
        return -32768 & 0xFFFF, True
    return y & 0xFFFF, False


def correct_ramp(raw, gain, tap, second):
    """Ramp beat: x plus h times the second difference taken modulo 2^12, unshifted, modulo 2^12."""
    h = int(bandwidth.folded_tap(gain, signed(tap, TAP_W)))
    wrapped = signed(second, SAMPLE_W)
    return (signed(raw, SAMPLE_W) + h * wrapped) & 0xFFF


def pack(values, width):
    word = 0
    for k, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (width * k)
    return word


def unpack(word, width, count):
    return [(word >> (width * k)) & ((1 << width) - 1) for k in range(count)]


class Model:
    """Coefficient sets, neighbours and the output pipeline, cycle by cycle.

    Every cycle leaves an entry with the beat and the partner samples driven in it. The beat
    of the previous cycle is corrected, with its neighbours taken in merged sample order from
    the entries around it, and its marker decides the swap.
    """

    def __init__(self, lanes, upper):
        self.lanes = lanes
        self.upper = upper
        self.pair_mode = False
        self.edges = {"left": 0, "right": 0, "partner": 0, "tap_swaps": 0}
        self.reset()

    def reset(self):
        self.active = [ZERO_SET] * self.lanes
        self.pending_set = [ZERO_SET] * self.lanes
        self.pending = False
        self.swapped = False
        self.future = {}
        self.held = None
        self.before = None

    def entry(self, beat, partner, partner_ramp):
        present = beat is not None and (not self.pair_mode or partner is not None)
        return {"beat": beat, "partner": partner, "partner_ramp": partner_ramp, "present": present,
                "pair": self.pair_mode}

    def merged(self, entry):
        """Samples of a beat in sample order with the ramp flag of each, None where a sample is not available."""
        if entry["beat"] is not None:
            own = [(v, entry["beat"]["ramp"]) for v in entry["beat"]["sample"]]
        else:
            own = [None] * self.lanes
        if not entry["pair"]:
            return own
        if entry["partner"] is not None:
            other = [(v, entry["partner_ramp"]) for v in entry["partner"]]
        else:
            other = [None] * self.lanes
        first, second = (other, own) if self.upper else (own, other)
        return [v for k in range(self.lanes) for v in (first[k], second[k])]

    @staticmethod
    def linked(earlier, later):
        """Beats of consecutive cycles are linked when both are there in the same pair mode."""
        return earlier is not None and earlier["present"] and later["present"] and earlier["pair"] == later["pair"]

    def neighbours(self, previous, current, following, lane):
        """A neighbour counts only when its beat carries the ramp flag of the sample's own beat."""
        width = 2 * self.lanes if current["pair"] else self.lanes
        position = 2 * lane + self.upper if current["pair"] else lane
        ramp = current["beat"]["ramp"]
        samples = self.merged(current)

        def usable(sample):
            return sample[0] if sample is not None and sample[1] == ramp else None

        if position > 0:
            left = usable(samples[position - 1])
        else:
            left = usable(self.merged(previous)[width - 1]) if self.linked(previous, current) else None
            self.edges["left"] += left is None
        if position < width - 1:
            right = usable(samples[position + 1])
        else:
            right = usable(self.merged(following)[0]) if self.linked(current, following) else None
            self.edges["right"] += right is None
        return left, right

    def step(self, cycle, beat, partner, partner_ramp, offer):
        """Advance over one cycle whose inputs are beat, partner and offer."""
        now = self.entry(beat, partner, partner_ramp)
        current = self.held
        swap = False
        if current is not None and current["beat"] is not None:
            held = current["beat"]
            swap = bool(held["mark"]) and self.pending
            if current["pair"] and current["partner"] is None:
                self.edges["partner"] += 1
            out = dict(held)
            out["pair"] = int(current["pair"])
            samples, ovr = [], []
            for k in range(self.lanes):
                raw = held["sample"][k]
                use_pending = swap and k >= held["mark_lane"]
                offset, gain, tap = (self.pending_set if use_pending else self.active)[k]
                left, right = self.neighbours(self.before, current, now, k)
                whole = left is not None and right is not None
                if held["ramp"]:
                    second = (left - 2 * raw + right) & 0xFFF if whole else 0
                    samples.append(correct_ramp(raw, gain, tap, second))
                    ovr.append(held["ovr"][k])
                    continue
                second = signed(left, SAMPLE_W) - 2 * signed(raw, SAMPLE_W) + signed(right, SAMPLE_W) if whole else 0
                y, sat = correct(raw, offset, gain, tap, second)
                samples.append(y)
                ovr.append(held["ovr"][k] | int(sat))
            out["sample"] = samples
            out["ovr"] = ovr
            out["sets"] = [(self.pending_set if swap and k >= held["mark_lane"] else self.active)[k] for k in range(self.lanes)]
            self.future[cycle + LATENCY - 1] = out
        if swap:
            if any(tap for _, _, tap in self.pending_set):
                self.edges["tap_swaps"] += 1
            self.active = list(self.pending_set)
        self.swapped = swap
        if offer is not None:
            self.pending_set = list(offer)
            self.pending = True
        elif swap:
            self.pending = False
        self.before = current
        self.held = now


class Bench:
    def __init__(self, dut, pair_mode=False):
        self.dut = dut
        self.lanes = len(dut.din_ovr)
        self.pair_en = int(dut.PAIR_EN.value)
        self.model = Model(self.lanes, int(dut.UPPER.value))
        self.model.pair_mode = pair_mode
        self.cycle = 0
        self.beats_out = 0
        self.saturations = 0
        self.swaps = 0
        self.record = []
        self.model_sets = []
        # The pair_mode pin, where it differs from the model's pair mode
        self.pair_pin = None

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle()
        self.dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.model.reset()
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
        d.pair_mode.value = int(self.model.pair_mode if self.pair_pin is None else self.pair_pin)
        d.partner_valid.value = 0
        d.partner_sample.value = 0
        d.partner_ramp.value = 0
        d.coef_update.value = 0
        d.coef_offset.value = 0
        d.coef_gain.value = GAIN_UNITY
        d.coef_tap.value = 0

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
            for name in ("mark", "first", "ramp", "index", "aligned", "pair"):
                assert int(getattr(d, "dout_" + name).value) == int(expected[name]), (
                    f"cycle {self.cycle}: {name}")
            if expected["mark"]:
                assert int(d.dout_mark_lane.value) == expected["mark_lane"]
            self.beats_out += 1
            self.saturations += sum(expected["ovr"])
            self.record.append(got)
            self.model_sets.append(expected["sets"])
        offsets = unpack(int(d.active_offset.value), OFFSET_W, self.lanes)
        gains = unpack(int(d.active_gain.value), GAIN_W, self.lanes)
        taps = unpack(int(d.active_tap.value), TAP_W, self.lanes)
        assert list(zip(offsets, gains, taps)) == m.active, f"cycle {self.cycle}: active set"
        assert int(d.coef_pending.value) == int(m.pending), f"cycle {self.cycle}: pending"
        assert int(d.coef_swapped.value) == int(m.swapped), f"cycle {self.cycle}: swapped"
        self.swaps += int(m.swapped)

    async def cycle_with(self, beat=None, offer=None, reset=False, partner=None, partner_ramp=None):
        """Check this cycle's outputs, then drive its inputs. The partner's ramp flag follows the beat's unless given."""
        d = self.dut
        if partner_ramp is None:
            partner_ramp = beat["ramp"] if beat is not None else 0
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
        if partner is not None:
            d.partner_valid.value = 1
            d.partner_sample.value = pack(partner, SAMPLE_W)
            d.partner_ramp.value = partner_ramp
        if offer is not None:
            d.coef_update.value = 1
            d.coef_offset.value = pack([o for o, _, _ in offer], OFFSET_W)
            d.coef_gain.value = pack([g for _, g, _ in offer], GAIN_W)
            d.coef_tap.value = pack([s for _, _, s in offer], TAP_W)
        if reset:
            self.model.reset()
        else:
            self.model.step(self.cycle, beat, partner, partner_ramp, offer)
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


def random_tap(rng, extreme=False):
    if extreme:
        return rng.choice([0x800, 0x7FF, 0x001, 0xFFF, 0x000])
    return rng.getrandbits(TAP_W) if rng.random() < 0.7 else 0


def random_offer(rng, lanes, extreme=False, taps=True):
    offer = []
    for _ in range(lanes):
        if extreme:
            offset = rng.choice([0x200, 0x1FF, 0x000, 0x3FF])
            gain = rng.choice([0, 1, 0xFFFF, 0x8000, GAIN_UNITY])
        else:
            offset = rng.getrandbits(OFFSET_W)
            gain = rng.getrandbits(GAIN_W)
        offer.append((offset, gain, random_tap(rng, extreme) if taps else 0))
    return offer


def run_of(rng, lanes, length, start=0, ramp=False):
    """length consecutive beats without a marker, a ramp from start if ramp is set."""
    beats = []
    for n in range(length):
        beat = random_beat(rng, lanes, mark=0, ramp=ramp)
        if ramp:
            beat["sample"] = [(start + n * lanes + k) % 4096 for k in range(lanes)]
            beat["ovr"] = [0] * lanes
        beats.append(beat)
    return beats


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
        await bench.cycle_with(offer=[(offset, gain, 0)] * lanes)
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
    """An offer in the cycle that swaps waits for the next marker, also behind a swap."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(7)
    lanes = bench.lanes
    # The swap is decided a cycle after the marker beat is driven, so the offer follows it by one
    # No set pending: the marker passes and the offer stays pending
    await bench.cycle_with(random_beat(rng, lanes, mark=1, mark_lane=3))
    await bench.cycle_with(random_beat(rng, lanes, mark=0), random_offer(rng, lanes))
    assert bench.model.pending and bench.model.swapped is False
    for _ in range(3):
        await bench.cycle_with(random_beat(rng, lanes, mark=0))
    # A set pending: it swaps in, and the new offer becomes pending
    await bench.cycle_with(random_beat(rng, lanes, mark=1, mark_lane=2))
    await bench.cycle_with(random_beat(rng, lanes, mark=0), random_offer(rng, lanes))
    assert bench.model.pending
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
    """A continuous ramp passes as four zero bits over the raw sample, whatever the coefficients."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(13)
    lanes = bench.lanes
    await bench.cycle_with(offer=random_offer(rng, lanes, extreme=True))
    await bench.cycle_with(random_beat(rng, lanes, mark=1, mark_lane=0))
    await bench.cycle_with()
    for n in range(600):
        beat = random_beat(rng, lanes, mark=(n % 37 == 0), ramp=True)
        beat["sample"] = [(n * lanes + k) % 4096 for k in range(lanes)]
        beat["ovr"] = [0] * lanes
        offer = random_offer(rng, lanes) if n % 50 == 3 else None
        await bench.cycle_with(beat, offer)
    await bench.drain()
    assert bench.swaps >= 2
    raw = [(n * lanes + k) % 4096 for n in range(600) for k in range(lanes)]
    assert [v for beat in bench.record[1:] for v in beat] == raw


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


# Tap


def tap_offer(rng, lanes, gains=None):
    """Random offsets, the given or random gains, and a nonzero tap in every lane."""
    offer = []
    for k in range(lanes):
        gain = rng.getrandbits(GAIN_W) if gains is None else gains[k]
        tap = rng.choice([rng.randrange(1, 4096), 0x800, 0x7FF])
        offer.append((rng.getrandbits(OFFSET_W), gain, tap))
    return offer


async def commit(bench, rng, offer, mark_lane=0, partner=None):
    """Offer a set with the marker beat driven in the same cycle, the earliest that swaps."""
    beat = random_beat(rng, bench.lanes, mark=1, mark_lane=mark_lane)
    await bench.cycle_with(beat, offer, partner=partner)


@cocotb.test()
async def test_tap_against_reference(dut):
    """Runs with gaps and swaps of nonzero taps agree with bandwidth.correct_tap in sample order."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(23)
    lanes = bench.lanes
    driven = []
    for n in range(1500):
        offer = tap_offer(rng, lanes) if rng.random() < 0.04 else None
        if rng.random() < 0.85:
            beat = random_beat(rng, lanes, mark=rng.random() < 0.1)
            beat["ovr"] = [0] * lanes
            driven.append((bench.cycle, beat))
        else:
            beat = None
        await bench.cycle_with(beat, offer)
    await bench.drain()
    assert bench.beats_out == len(driven)
    assert bench.model.edges["left"] > 50 and bench.model.edges["right"] > 50
    assert bench.model.edges["tap_swaps"] > 10

    # Each sample's own set, taken from the swap rule
    flags = [index > 0 and cycle == driven[index - 1][0] + 1 for index, (cycle, _) in enumerate(driven)]
    codes = [signed(v, SAMPLE_W) for _, beat in driven for v in beat["sample"]]
    sets = [bench.model_sets[index][k] for index in range(len(driven)) for k in range(lanes)]
    offset = [signed(o, OFFSET_W) for o, _, _ in sets]
    gain = [g for _, g, _ in sets]
    tap = [signed(s, TAP_W) for _, _, s in sets]
    expected = bandwidth.correct_tap(codes, offset, gain, tap, bandwidth.beat_links(flags, lanes))
    got = np.array([signed(v, OUT_W) for beat in bench.record for v in beat])
    mismatch = np.flatnonzero(got != expected)
    assert mismatch.size == 0, f"{mismatch.size} samples differ from correct_tap, first at {mismatch[:5]}"


@cocotb.test()
async def test_continuity(dut):
    """Runs of one to five beats, gaps of one to three cycles and resets, with nonzero taps."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(29)
    lanes = bench.lanes
    await commit(bench, rng, tap_offer(rng, lanes))
    for n in range(400):
        for beat in run_of(rng, lanes, rng.randrange(1, 6)):
            await bench.cycle_with(beat)
        for _ in range(rng.randrange(1, 4)):
            await bench.cycle_with()
        if n % 40 == 39:
            # A reset drops the sets, so a new one follows it
            for _ in range(rng.randrange(1, 3)):
                await bench.cycle_with(random_beat(rng, lanes), reset=True)
            bench.model.future = {}
            await commit(bench, rng, tap_offer(rng, lanes), mark_lane=rng.randrange(lanes))
        elif n % 9 == 4:
            await commit(bench, rng, tap_offer(rng, lanes), mark_lane=rng.randrange(lanes))
    await bench.drain()
    assert bench.model.edges["left"] > 400 and bench.model.edges["right"] > 400


@cocotb.test()
async def test_pair_partner_beats(dut):
    """Pair mode takes neighbours from the partner beat, and is ignored without PAIR_EN."""
    bench = Bench(dut, pair_mode=True)
    if not bench.pair_en:
        # The pin is driven high but the correction must act as outside pair mode
        bench.model.pair_mode = False
        bench.pair_pin = True
    await bench.start()
    rng = random.Random(31 + int(dut.UPPER.value))
    lanes = bench.lanes

    def partner_beat(chance=0.9):
        return [rng.getrandbits(SAMPLE_W) for _ in range(lanes)] if rng.random() < chance else None

    await commit(bench, rng, tap_offer(rng, lanes), partner=partner_beat(1.0))
    for n in range(1500):
        both = rng.random() < 0.8
        beat = random_beat(rng, lanes, mark=rng.random() < 0.1) if both or rng.random() < 0.5 else None
        partner = partner_beat(0.95 if both else 0.5)
        offer = tap_offer(rng, lanes) if rng.random() < 0.03 else None
        await bench.cycle_with(beat, offer, partner=partner)
    await bench.drain()
    # In pair mode only one end of each channel's lanes reaches into another beat
    if bench.pair_en:
        assert bench.model.edges["partner"] > 50
    assert bench.model.edges["left"] + bench.model.edges["right"] > 50
    assert bench.model.edges["tap_swaps"] > 10


@cocotb.test()
async def test_ramp_tap_rule(dut):
    """Ramp beats add h times a modulo-4096 second difference, unshifted, and never saturate."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(37)
    lanes = bench.lanes
    extreme = [(0, 0xFFFF, 0x800), (0, 0xFFFF, 0x7FF), (0x1FF, 1, 0xFFF), (0x200, GAIN_UNITY, 0x001)]
    await commit(bench, rng, [extreme[k % 4] for k in range(lanes)])
    await bench.drain()
    first = len(bench.record)
    saturations = bench.saturations

    # A continuous ramp through the wrap passes unchanged
    start = 4096 - 10 * lanes
    for beat in run_of(rng, lanes, 40, start=start, ramp=True):
        await bench.cycle_with(beat)
    await bench.cycle_with()
    await bench.drain()
    passed = [v for beat in bench.record[first:] for v in beat]
    assert passed == [(start + i) % 4096 for i in range(40 * lanes)]

    # Jumps, gaps, random samples and swaps in ramp mode
    for n in range(600):
        kind = rng.random()
        if kind < 0.5:
            beats = run_of(rng, lanes, rng.randrange(1, 8), start=rng.getrandbits(SAMPLE_W), ramp=True)
        else:
            beats = [random_beat(rng, lanes, mark=0, ramp=True) for _ in range(rng.randrange(1, 4))]
        for beat in beats:
            beat["ovr"] = [0] * lanes
            beat["mark"] = int(rng.random() < 0.1)
            offer = tap_offer(rng, lanes) if rng.random() < 0.05 else None
            await bench.cycle_with(beat, offer)
        if rng.random() < 0.5:
            await bench.cycle_with()
    await bench.drain()
    assert bench.saturations == saturations
    assert bench.model.edges["tap_swaps"] > 5


@cocotb.test()
async def test_stale_operands(dut):
    """A nonzero tap after a long zero stretch is exact from the first sample that uses it."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(41)
    lanes = bench.lanes
    for round_number in range(6):
        # Nonzero taps, then zero taps for a long stretch of varied traffic
        await commit(bench, rng, tap_offer(rng, lanes))
        for beat in run_of(rng, lanes, 30):
            await bench.cycle_with(beat)
        await commit(bench, rng, random_offer(rng, lanes, taps=False), mark_lane=rng.randrange(lanes))
        for n in range(400):
            offer = random_offer(rng, lanes, taps=False) if n % 97 == 5 else None
            beat = random_beat(rng, lanes, mark=0) if rng.random() < 0.9 else None
            await bench.cycle_with(beat, offer)
        assert all(tap == 0 for _, _, tap in bench.model.active)

        # The first marker that can take the new set, right behind the offer, on either side of a gap
        if round_number % 2:
            await bench.cycle_with()
        await commit(bench, rng, tap_offer(rng, lanes), mark_lane=round_number % lanes)
        for beat in run_of(rng, lanes, 5):
            await bench.cycle_with(beat)
        await bench.cycle_with()
    await bench.drain()
    assert bench.model.edges["tap_swaps"] == 12


@cocotb.test()
async def test_swap_large_gain_change(dut):
    """Swaps between far-apart gains with nonzero taps at every marker lane, both sides checked."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(43)
    lanes = bench.lanes
    low, high = [0x2000] * lanes, [0xF000] * lanes
    for n in range(4 * lanes):
        gains = high if n % 2 else low
        await commit(bench, rng, tap_offer(rng, lanes, gains), mark_lane=n % lanes)
        for beat in run_of(rng, lanes, rng.randrange(1, 4)):
            await bench.cycle_with(beat)
    await bench.drain()
    assert bench.swaps == 4 * lanes
    assert bench.model.edges["tap_swaps"] == 4 * lanes


@cocotb.test()
async def test_ramp_switch_unlinks(dut):
    """A beat whose ramp flag differs from the beat before it is not that beat's neighbour."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(47)
    lanes = bench.lanes
    await commit(bench, rng, tap_offer(rng, lanes))
    left_before = bench.model.edges["left"]
    switches = 0
    ramp = False
    for n in range(800):
        if rng.random() < 0.3:
            ramp = not ramp
            switches += 1
        beat = random_beat(rng, lanes, mark=rng.random() < 0.05, ramp=ramp)
        beat["ovr"] = [0] * lanes
        offer = tap_offer(rng, lanes) if rng.random() < 0.03 else None
        await bench.cycle_with(beat, offer)
    await bench.drain()
    # Without gaps only the switches and the two ends leave a lane without a neighbour
    assert bench.model.edges["left"] - left_before == switches + 1
    assert switches > 100


@cocotb.test()
async def test_pair_partner_ramp(dut):
    """In pair mode a partner sample is a neighbour only when the partner's beat has our ramp flag."""
    bench = Bench(dut, pair_mode=True)
    if not bench.pair_en:
        return
    await bench.start()
    rng = random.Random(59 + int(dut.UPPER.value))
    lanes = bench.lanes
    partner = [rng.getrandbits(SAMPLE_W) for _ in range(lanes)]
    await commit(bench, rng, tap_offer(rng, lanes), partner=partner)
    differing = 0
    own_ramp, partner_ramp = False, False
    for n in range(1200):
        if rng.random() < 0.15:
            own_ramp = not own_ramp
        if rng.random() < 0.15:
            partner_ramp = not partner_ramp
        differing += own_ramp != partner_ramp
        beat = random_beat(rng, lanes, mark=rng.random() < 0.05, ramp=own_ramp)
        beat["ovr"] = [0] * lanes
        partner = [rng.getrandbits(SAMPLE_W) for _ in range(lanes)] if rng.random() < 0.95 else None
        offer = tap_offer(rng, lanes) if rng.random() < 0.03 else None
        await bench.cycle_with(beat, offer, partner=partner, partner_ramp=int(partner_ramp))
    await bench.drain()
    assert differing > 300
    assert bench.model.edges["tap_swaps"] > 5


@cocotb.test()
async def test_pair_mode_change_unlinks(dut):
    """Beats on either side of a pair mode change are not neighbours, in both directions."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(53 + int(dut.UPPER.value))
    lanes = bench.lanes
    partner = [rng.getrandbits(SAMPLE_W) for _ in range(lanes)]
    await commit(bench, rng, tap_offer(rng, lanes), partner=partner)
    changes = 0
    pair = False
    for n in range(800):
        if rng.random() < 0.2:
            pair = not pair
            changes += 1
        # The pin follows pair, and the model only where the build has pair mode
        bench.model.pair_mode = pair and bool(bench.pair_en)
        bench.pair_pin = pair
        partner = [rng.getrandbits(SAMPLE_W) for _ in range(lanes)]
        beat = random_beat(rng, lanes, mark=rng.random() < 0.05)
        offer = tap_offer(rng, lanes) if rng.random() < 0.03 else None
        await bench.cycle_with(beat, offer, partner=partner)
    bench.model.pair_mode = False
    await bench.drain()
    assert changes > 100
    assert bench.model.edges["tap_swaps"] > 5
