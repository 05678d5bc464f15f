"""Unit tests of rsl_stats_engine against the reference model's window statistics."""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from model import analog, bandwidth_plan, cal_model
from model import cal_study

TOPLEVEL = "rsl_stats_engine_tb"
SOURCES = [
    "rtl/pkg/rsl_pkg.sv",
    "rtl/if/rsl_beat_if.sv",
    "rtl/if/rsl_coef_if.sv",
    "rtl/if/rsl_stats_if.sv",
    "rtl/lib/rsl_mult.sv",
    "rtl/core/rsl_taper_rom.sv",
    "rtl/core/rsl_stats_acc.sv",
    "rtl/core/rsl_stats_ramp.sv",
    "rtl/core/rsl_stats_lane.sv",
    "rtl/core/rsl_stats_window.sv",
    "rtl/core/rsl_stats_drift.sv",
    "rtl/core/rsl_stats_engine.sv",
    "rtl/check/rsl_chk_start.sv",
    "rtl/check/rsl_stats_engine_chk.sv",
    "rtl/check/rsl_stats_engine_bind.sv",
    "rtl/check/rsl_stats_drift_chk.sv",
    "rtl/check/rsl_stats_drift_bind.sv",
    "dv/unit/stats_engine/rsl_stats_engine_tb.sv",
]
PARAMETERS = [{"NUM_LANES": 4}, {"NUM_LANES": 8}]
TIMEOUT = 900

SAMPLE_W = 16
RESULT_W = 54
RAMP_W = 44
DRIFT_TEST_PHASE = 3
DRIFT_LIMIT = 600

BANDWIDTH = "bandwidth"
KIND_CODE = {cal_model.QUAL: 0, cal_model.SQUARES: 1, cal_model.ADJACENT: 2, BANDWIDTH: 3}
LAGS = range(2, 13)
QUANTITY = {"SUM": 0, "SQ": 1, "ADJ": 2, "DSQ": 3, "SSQ": 4, "PS": 5, "OVR": 6, "ALT": 7}

# Beats between the request and the first marker the engine may use. The engine
# needs about five, and no test puts a marker closer than this to a request.
ARM_GUARD = 8
# The model's window ends before these extra beats of its stream
TAIL = 4


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack(row, width):
    word = 0
    for k, value in enumerate(row):
        word |= (int(value) & ((1 << width) - 1)) << (width * k)
    return word


class Channel:
    """Beats of one channel, one per cycle, with markers, gaps and the pending flag."""

    def __init__(self, samples, ovr):
        self.samples = np.asarray(samples, dtype=np.int64)
        self.ovr = np.asarray(ovr, dtype=np.int64)
        self.beats, self.lanes = self.samples.shape
        self.marks = {}
        self.valid = np.ones(self.beats, dtype=bool)
        self.pending = np.zeros(self.beats, dtype=bool)
        self.words = [pack(row, SAMPLE_W) for row in self.samples]
        self.ovr_words = [pack(row, 1) for row in self.ovr]

    def first_mark(self, beat):
        """First marker beat at or after beat."""
        later = sorted(b for b in self.marks if b >= beat)
        return later[0] if later else None

    def start(self, beat):
        return beat * self.lanes + self.marks[beat]


def random_channel(rng, beats, lanes, ovr_rate=0.05):
    samples = rng.integers(-32768, 32768, size=(beats, lanes))
    ovr = (rng.random((beats, lanes)) < ovr_rate).astype(np.int64)
    return Channel(samples, ovr)


def merged(a, b, field):
    """Pair-mode stream in the order A0 B0 A1 B1."""
    x, y = getattr(a, field), getattr(b, field)
    return np.stack([x, y], axis=2).reshape(-1)


def expected_values(stats):
    """Quantity name to per sub-ADC values, in the set's sub-ADC order."""
    values = {"OVR": stats.ovr}
    if stats.kind == cal_model.QUAL:
        values.update(DSQ=stats.diff_sq, SSQ=stats.sum_sq, PS=stats.pair_sum)
    elif stats.kind == cal_model.SQUARES:
        values.update(SUM=stats.total, SQ=stats.product, ALT=stats.alternating)
    else:
        values.update(SUM=stats.total, SQ=stats.square, ADJ=stats.product)
    return values


def beyond_beats(lanes):
    """Beats a bandwidth window reads past the beat that holds its last sample, what lag 12 needs."""
    return (lanes - 1 + max(LAGS)) // lanes


def last_sample_beat(channel, beat, log2n):
    """Beat that holds the last sample of the window that starts at the marker of beat."""
    return beat + (1 << log2n) - (channel.marks[beat] == 0)


def bandwidth_window(channel, beat, log2n, lag):
    """SQ_k and R_k(lag) from the plan's lag_window, SUM_k and OVR_k from the adjacent window
    of the same samples, all in sub-ADC order."""
    lanes = channel.lanes
    start = channel.start(beat)
    samples = channel.samples.reshape(-1)
    assert start + (lanes << log2n) + lag <= len(samples), "window runs past the samples"
    square, product = bandwidth_plan.lag_window(samples[start:], log2n, lanes, lag)
    column = [(k - start) % lanes for k in range(lanes)]
    sums = cal_model.window_stats(samples, channel.ovr.reshape(-1), start, log2n, lanes, cal_model.ADJACENT)
    square = [square[i] for i in column]
    assert square == sums.square, "lag_window and window_stats disagree on SQ_k"
    return {"SUM": sums.total, "SQ": square, "ADJ": [product[i] for i in column], "OVR": sums.ovr}, sums


def model_window(a, b, starts, log2n, kind, pair, lag=None):
    """Expected results in storage order ch*L + lane. A bandwidth window in pair mode runs as an
    adjacent window."""
    lanes = a.lanes
    if kind == BANDWIDTH and pair:
        kind = cal_model.ADJACENT
    if kind == BANDWIDTH:
        per_channel = [bandwidth_window(channel, beat, log2n, lag) for channel, beat in zip((a, b), starts)]
        values = {q: list(per_channel[0][0][q]) + list(per_channel[1][0][q]) for q in per_channel[0][0]}
        return values, [sums for _, sums in per_channel]
    if pair:
        stats = cal_model.window_stats(merged(a, b, "samples"), merged(a, b, "ovr"),
                                       2 * starts[0] * lanes + 2 * a.marks[starts[0]], log2n,
                                       2 * lanes, kind)
        per_set = expected_values(stats)
        return {q: [v[2 * (i % lanes) + i // lanes] for i in range(2 * lanes)] for q, v in per_set.items()}, [stats]
    sets = []
    for channel, beat in zip((a, b), starts):
        sets.append(cal_model.window_stats(channel.samples.reshape(-1), channel.ovr.reshape(-1),
                                           channel.start(beat), log2n, lanes, kind))
    values = {}
    for q in expected_values(sets[0]):
        values[q] = list(expected_values(sets[0])[q]) + list(expected_values(sets[1])[q])
    return values, sets


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.lanes = len(dut.a_ovr)
        self.subadcs = 2 * self.lanes
        self.cycle = 0
        self.channels = None
        self.started_at = []
        self.done_at = []
        self.done_rises = []
        self.discarded_at = []
        self.active_idle = 0
        self.watch_idle = False
        self.drift_totals = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        d = self.dut
        for name in ("a", "b"):
            for field in ("valid", "sample", "ovr", "mark", "mark_lane", "pending"):
                getattr(d, f"{name}_{field}").value = 0
        d.enable.value = 0
        d.request.value = 0
        d.kind.value = 0
        d.lag.value = 0
        d.window_log2_m10.value = 0
        d.pair_mode.value = 0
        d.take.value = 0b11
        d.read_en.value = 0
        d.read_subadc.value = 0
        d.read_quantity.value = 0
        d.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(d.clk)
        d.rst_n.value = 1
        d.enable.value = 1

    def load(self, a, b):
        self.channels = (a, b)
        self.cycle = 0

    async def tick(self):
        """One cycle: beat self.cycle of both channels goes to the tap."""
        await FallingEdge(self.dut.clk)
        d = self.dut
        if d.started.value:
            self.started_at.append(self.cycle)
        if d.done.value and (not self.done_at or self.done_at[-1] != self.cycle - 1):
            self.done_at.append(self.cycle)
            self.done_rises.append(self.cycle)
        elif d.done.value:
            self.done_at[-1] = self.cycle
        if d.discarded.value:
            self.discarded_at.append(self.cycle)
        if self.watch_idle and not d.busy.value and int(d.u_engine.lane_active.value) != 0:
            self.active_idle += 1
        drift = d.u_engine.u_drift
        if d.drift_busy.value and int(drift.phase_q.value) == DRIFT_TEST_PHASE and int(drift.count_q.value) == 1:
            self.drift_totals.append((int(drift.set_q.value), int(drift.spread_total.value), int(drift.power_total.value)))
        for name, channel in zip(("a", "b"), self.channels):
            beat = self.cycle
            present = beat < channel.beats and channel.valid[beat]
            getattr(d, f"{name}_valid").value = int(present)
            getattr(d, f"{name}_pending").value = int(beat < channel.beats and channel.pending[beat])
            if present:
                getattr(d, f"{name}_sample").value = channel.words[beat]
                getattr(d, f"{name}_ovr").value = channel.ovr_words[beat]
                getattr(d, f"{name}_mark").value = int(beat in channel.marks)
                getattr(d, f"{name}_mark_lane").value = channel.marks.get(beat, 0)
            else:
                getattr(d, f"{name}_mark").value = 0
        self.cycle += 1

    async def ticks(self, count):
        for _ in range(count):
            await self.tick()

    async def until(self, condition, limit):
        for _ in range(limit):
            if condition():
                return
            await self.tick()
        assert condition(), f"timed out at cycle {self.cycle}"

    async def window(self, kind, log2n, pair=False, expect_discard=False, lag=None):
        """Request one window now and wait for its end. Returns the request beat."""
        d = self.dut
        request_beat = self.cycle
        d.kind.value = KIND_CODE[kind]
        # Other kinds keep the last lag, which the engine must ignore
        if kind == BANDWIDTH:
            d.lag.value = lag
        d.window_log2_m10.value = log2n - 10
        d.pair_mode.value = int(pair)
        d.request.value = 1
        starts, dones, discards = len(self.started_at), len(self.done_at), len(self.discarded_at)
        await self.until(lambda: len(self.started_at) > starts, 20000)
        d.request.value = 0
        limit = (3 << log2n) + 20000
        if expect_discard:
            await self.until(lambda: len(self.discarded_at) > discards, limit)
        else:
            await self.until(lambda: len(self.done_at) > dones or len(self.discarded_at) > discards, limit)
            assert len(self.discarded_at) == discards, f"window discarded at cycle {self.discarded_at[-1]}"
        return request_beat

    async def read(self, subadc, quantity):
        d = self.dut
        d.read_en.value = 1
        d.read_subadc.value = subadc
        d.read_quantity.value = QUANTITY[quantity]
        await self.tick()
        d.read_en.value = 0
        await self.tick()
        return signed(int(d.read_data.value), RESULT_W)

    async def check(self, expected, label, only=None):
        errors = []
        for quantity, values in expected.items():
            for i, value in enumerate(values):
                if only is not None and i not in only:
                    continue
                got = await self.read(i, quantity)
                if got != int(value):
                    errors.append(f"{label} {quantity}[{i}]: got {got}, expected {int(value)}")
        assert not errors, "\n".join(errors[:12])


def place_marks(channel, rng, first, spacing, count, lanes=None):
    """Markers every spacing beats from first, on random lanes unless given."""
    for n in range(count):
        lane = int(rng.integers(channel.lanes)) if lanes is None else lanes[n % len(lanes)]
        channel.marks[first + n * spacing] = lane


def start_beats(bench, request_beat, pair):
    a, b = bench.channels
    first = request_beat + ARM_GUARD
    for channel in (a, b):
        assert not any(request_beat <= m < first for m in channel.marks), "marker too close to the request"
    start_a = a.first_mark(first)
    start_b = start_a if pair else b.first_mark(first)
    return start_a, start_b


def drift_totals(stats, lanes):
    """Half of E and Q of one set, as the drift unit forms them."""
    moment = [(t << cal_model.TAPER_BITS) + t - 2 * r for t, r in zip(stats.total, stats.ramp)]
    common = sum(moment)
    return sum(max(lanes * m - common, 0) for m in moment), sum(stats.product)


async def check_drift(bench, sets, pair, finished, label, recorded):
    """RAMP of every finished sub-ADC, the drift unit's totals and its flags against the model."""
    d = bench.dut
    lanes = bench.lanes
    set_lanes = 2 * lanes if pair else lanes
    await bench.until(lambda: not d.drift_busy.value, DRIFT_LIMIT)
    totals = bench.drift_totals[recorded:]
    assert len(totals) == len(sets), f"{label}: drift unit tested {len(totals)} sets, expected {len(sets)}"

    packed = int(d.u_engine.lane_ramp.value)
    ramps = [signed(packed >> (RAMP_W * i), RAMP_W) for i in range(2 * lanes)]
    errors = []
    want_flags = 0
    for s, stats in enumerate(sets):
        if not pair and not (finished >> s) & 1:
            continue
        for k in range(set_lanes):
            index = (k % 2) * lanes + k // 2 if pair else s * lanes + k
            if ramps[index] != stats.ramp[k]:
                errors.append(f"{label} RAMP[{index}]: got {ramps[index]}, expected {stats.ramp[k]}")
        spread, power = drift_totals(stats, set_lanes)
        got_set, got_spread, got_power = totals[s]
        if (got_set, got_spread, got_power) != (s, spread, power):
            errors.append(f"{label} set {s}: E/2 {got_spread} and Q {got_power}, expected {spread} and {power}")
        want_flags |= int(cal_model.drift_content(stats, set_lanes)) << s
    mask = 0b01 if pair else finished & 0b11
    got_flags = int(d.drift.value) & mask
    if got_flags != want_flags:
        errors.append(f"{label}: drift 0b{got_flags:02b}, expected 0b{want_flags:02b}")
    assert not errors, "\n".join(errors[:12])
    return want_flags


async def run_and_check(bench, kind, log2n, pair=False, label="", finished=0b11, lag=None):
    # Request only where no marker falls within the guard
    while any(bench.cycle <= m < bench.cycle + ARM_GUARD for ch in bench.channels for m in ch.marks):
        await bench.tick()
    recorded = len(bench.drift_totals)
    request_beat = await bench.window(kind, log2n, pair, lag=lag)
    got = int(bench.dut.finished.value)
    want = finished & (0b01 if pair else 0b11)
    assert got == want, f"{label or kind}: finished 0b{got:02b}, expected 0b{want:02b}"
    starts = start_beats(bench, request_beat, pair)
    expected, sets = model_window(*bench.channels, starts, log2n, kind, pair, lag)
    lanes = bench.channels[0].lanes
    only = None if pair else [c * lanes + k for c in range(2) if (finished >> c) & 1 for k in range(lanes)]
    await bench.check(expected, label or f"{kind} w={log2n}", only)
    if kind == cal_model.SQUARES:
        await check_drift(bench, sets, pair, finished, label or f"{kind} w={log2n}", recorded)
    return expected, sets


async def setup(dut, seed):
    bench = Bench(dut)
    await bench.start()
    return bench, np.random.default_rng(seed)


@cocotb.test()
async def test_kinds_random(dut):
    """Every window kind with random data at w = 10 and 11, channels on their own markers."""
    for log2n in (10, 11):
        bench, rng = await setup(dut, 100 + log2n)
        length = 1 << log2n
        beats = 5 * (length + 300)
        a = random_channel(rng, beats, len(dut.a_ovr))
        b = random_channel(rng, beats, len(dut.a_ovr))
        place_marks(a, rng, 30, length // 2 + 37, 9)
        place_marks(b, rng, 45, length // 2 + 53, 9)
        bench.load(a, b)
        for kind in cal_model.ROTATION:
            await run_and_check(bench, kind, log2n)
            await bench.ticks(int(rng.integers(1, 20)))


@cocotb.test()
async def test_marker_every_lane(dut):
    """A window starting on each lane, in turn through the rotation."""
    bench, rng = await setup(dut, 7)
    lanes = len(dut.a_ovr)
    length = 1 << 10
    spacing = length + 400
    beats = (lanes + 1) * spacing + 400
    a = random_channel(rng, beats, lanes)
    b = random_channel(rng, beats, lanes)
    place_marks(a, rng, 20, spacing, lanes + 1, lanes=list(range(lanes)))
    place_marks(b, rng, 25, spacing, lanes + 1, lanes=list(reversed(range(lanes))))
    bench.load(a, b)
    for n in range(lanes):
        kind = cal_model.ROTATION[n % 3]
        await run_and_check(bench, kind, 10, label=f"lane {n} {kind}")
        await bench.until(lambda: bench.cycle % spacing == 10, spacing)


@cocotb.test()
async def test_pair_mode(dut):
    """Pair mode takes channel 2g's markers for both channels and runs A0 B0 A1 B1."""
    bench, rng = await setup(dut, 21)
    lanes = len(dut.a_ovr)
    length = 1 << 10
    spacing = length + 400
    beats = 5 * spacing + 400
    a = random_channel(rng, beats, lanes)
    b = random_channel(rng, beats, lanes)
    place_marks(a, rng, 20, spacing, 5, lanes=[0, lanes - 1, 1, lanes // 2, 0])
    # Channel 2g+1 carries markers elsewhere, which pair mode ignores
    place_marks(b, rng, 33, spacing, 5)
    bench.load(a, b)
    for kind in (cal_model.SQUARES, cal_model.ADJACENT, cal_model.QUAL, cal_model.ADJACENT):
        await run_and_check(bench, kind, 10, pair=True, label=f"pair {kind}")
        await bench.until(lambda: bench.cycle % spacing == 10, spacing)


@cocotb.test()
async def test_missing_beat(dut):
    """A missing beat on one channel, or on its following beat, drops that channel alone, and in pair mode discards the window."""
    bench, rng = await setup(dut, 33)
    lanes = len(dut.a_ovr)
    length = 1 << 10
    spacing = length + 400
    beats = 8 * spacing
    a = random_channel(rng, beats, lanes)
    b = random_channel(rng, beats, lanes)
    place_marks(a, rng, 20, spacing, 7, lanes=[2 % lanes, 0, 1, 3 % lanes, 0, 1, 0])
    place_marks(b, rng, 20, spacing, 7, lanes=[1, 0, 2 % lanes, 0, 0, 1, 0])
    # Gaps: channel 2g mid-window, channel 2g+1 mid-window, the following beat of
    # channel 2g (marker lane 0 reads one beat past the window), both in pair mode
    a.valid[20 + 500] = False
    b.valid[20 + 2 * spacing + 300] = False
    a.valid[20 + 4 * spacing + length] = False
    b.valid[20 + 6 * spacing + 700] = False
    bench.load(a, b)

    # Outcome per window: the channels that finish, or None for a discard
    plan = [
        (cal_model.SQUARES, False, 0b10),
        (cal_model.SQUARES, False, 0b11),
        (cal_model.ADJACENT, False, 0b01),
        (cal_model.ADJACENT, False, 0b11),
        (cal_model.QUAL, False, 0b10),
        (cal_model.QUAL, False, 0b11),
        (cal_model.ADJACENT, True, None),
    ]
    for n, (kind, pair, finished) in enumerate(plan):
        await bench.until(lambda: bench.cycle >= n * spacing + 5, spacing * 2)
        if finished is None:
            dones = len(bench.done_at)
            await bench.window(kind, 10, pair, expect_discard=True)
            assert len(bench.done_at) == dones, "done after a discarded window"
            assert not bench.dut.done.value
        else:
            await run_and_check(bench, kind, 10, pair, label=f"window {n} {kind}", finished=finished)


@cocotb.test()
async def test_take_bits(dut):
    """A channel without its take bit is not armed, one that loses it before its marker drops out, and none left discards."""
    bench, rng = await setup(dut, 55)
    lanes = len(dut.a_ovr)
    length = 1 << 10
    spacing = length + 800
    beats = 4 * spacing
    a = random_channel(rng, beats, lanes)
    b = random_channel(rng, beats, lanes)
    # Channel 2g+1 marks 300 beats after channel 2g in every period
    place_marks(a, rng, 40, spacing, 3)
    place_marks(b, rng, 340, spacing, 3)
    bench.load(a, b)
    d = bench.dut

    # Channel 2g+1 loses its take bit after channel 2g has started, before its own marker
    await bench.until(lambda: bench.cycle >= 5, 10)
    request_beat = bench.cycle
    d.kind.value = KIND_CODE[cal_model.SQUARES]
    d.window_log2_m10.value = 0
    d.request.value = 1
    starts = len(bench.started_at)
    await bench.until(lambda: len(bench.started_at) > starts, 2 * spacing)
    d.request.value = 0
    d.take.value = 0b01
    dones = len(bench.done_at)
    await bench.until(lambda: len(bench.done_at) > dones or bench.discarded_at, 3 * spacing)
    assert not bench.discarded_at, "window discarded with channel 2g still taking"
    assert int(d.finished.value) == 0b01, f"finished 0b{int(d.finished.value):02b}, expected 0b01"
    expected, _ = model_window(a, b, start_beats(bench, request_beat, False), 10, cal_model.SQUARES, False)
    await bench.check(expected, "take falls", only=range(lanes))

    # Only channel 2g+1 takes part
    await bench.until(lambda: bench.cycle >= spacing + 5, spacing)
    d.take.value = 0b10
    request_beat = await bench.window(cal_model.ADJACENT, 10)
    assert int(d.finished.value) == 0b10, f"finished 0b{int(d.finished.value):02b}, expected 0b10"
    expected, _ = model_window(a, b, start_beats(bench, request_beat, False), 10, cal_model.ADJACENT, False)
    await bench.check({q: expected[q] for q in ("SUM", "SQ", "ADJ")}, "channel 2g+1 alone", only=range(lanes, 2 * lanes))

    # Both take bits fall before any marker: the window is discarded
    await bench.until(lambda: bench.cycle >= 2 * spacing + 5, spacing)
    d.take.value = 0b11
    d.kind.value = KIND_CODE[cal_model.QUAL]
    d.request.value = 1
    await bench.ticks(3)
    d.take.value = 0b00
    discards = len(bench.discarded_at)
    await bench.until(lambda: len(bench.discarded_at) > discards, 100)
    d.request.value = 0
    assert len(bench.started_at) == starts + 2, "a window started with no channel taking"
    d.take.value = 0b11


@cocotb.test()
async def test_back_to_back(dut):
    """Windows requested as soon as the previous one is done, on closely spaced markers."""
    bench, rng = await setup(dut, 44)
    lanes = len(dut.a_ovr)
    length = 1 << 10
    spacing = 2 * ARM_GUARD + 3
    beats = 7 * (length + 60) + 200
    a = random_channel(rng, beats, lanes)
    b = random_channel(rng, beats, lanes)
    place_marks(a, rng, 16, spacing, beats // spacing - 2)
    place_marks(b, rng, 23, spacing, beats // spacing - 2)
    bench.load(a, b)
    for n in range(6):
        kind = cal_model.ROTATION[n % 3]
        await run_and_check(bench, kind, 10, label=f"back to back {n}")


@cocotb.test()
async def test_pending_set(dut):
    """The window waits for the marker at which the pending coefficient set is taken."""
    bench, rng = await setup(dut, 55)
    lanes = len(dut.a_ovr)
    beats = 3 * 1100 + 400
    a = random_channel(rng, beats, lanes)
    b = random_channel(rng, beats, lanes)
    place_marks(a, rng, 40, 50, 60)
    place_marks(b, rng, 60, 50, 60)
    # The correction takes channel 2g's set at the marker of beat 240 and channel
    # 2g+1's at beat 410. Its pending flag falls one cycle after the marker beat
    # enters it, three beats before that beat reaches the tap.
    a.pending[: 240 - 3] = True
    b.pending[: 410 - 3] = True
    bench.load(a, b)
    await bench.ticks(100)
    request_beat = await bench.window(cal_model.SQUARES, 10)
    assert request_beat < 240
    expected, _ = model_window(a, b, (240, 410), 10, cal_model.SQUARES, False)
    await bench.check(expected, "pending")


@cocotb.test()
async def test_idle_between_windows(dut):
    """No lane enable toggles between windows, and the bank holds while traffic flows."""
    bench, rng = await setup(dut, 66)
    lanes = len(dut.a_ovr)
    beats = 2 * 1100 + 2000
    a = random_channel(rng, beats, lanes)
    b = random_channel(rng, beats, lanes)
    place_marks(a, rng, 20, 64, beats // 64 - 1)
    place_marks(b, rng, 36, 64, beats // 64 - 1)
    bench.load(a, b)
    bench.watch_idle = True
    await bench.ticks(40)
    expected, _ = await run_and_check(bench, cal_model.QUAL, 10)
    await bench.ticks(1500)
    await bench.check(expected, "after idle traffic")
    assert bench.active_idle == 0, f"lane enables high in {bench.active_idle} idle cycles"

    # A request withdrawn before its marker leaves no trace
    bench.dut.request.value = 1
    bench.dut.kind.value = KIND_CODE[cal_model.SQUARES]
    await bench.ticks(3)
    bench.dut.request.value = 0
    await bench.ticks(100)
    assert not bench.dut.busy.value
    await bench.check(expected, "after a withdrawn request")
    assert bench.active_idle == 0


async def deposit_window(bench, kind, targets, lag=None):
    """Run one window and preset the upper accumulator halves just after it starts.

    targets maps a quantity to a function of (sub-ADC, model value) giving the value
    the accumulator should end with. The preset is a whole multiple of the low half.
    """
    d = bench.dut
    request_beat = bench.cycle
    d.kind.value = KIND_CODE[kind]
    if kind == BANDWIDTH:
        d.lag.value = lag
    d.window_log2_m10.value = 0
    d.pair_mode.value = 0
    d.request.value = 1
    starts = len(bench.started_at)
    await bench.until(lambda: len(bench.started_at) > starts, 5000)
    d.request.value = 0
    start_pair = start_beats(bench, request_beat, False)
    expected, _ = model_window(*bench.channels, start_pair, 10, kind, False, lag)
    # Channel 2g+1 starts on its own marker, so wait until both have cleared before
    # presetting. The checker expects empty accumulators in the cycle after a clear.
    while bench.cycle < start_pair[1] + 8:
        await bench.tick()
    accumulator = {"SQ": "u_acc_sq", "DSQ": "u_acc_sq", "ADJ": "u_acc_adj", "SSQ": "u_acc_adj",
                   "SUM": "u_acc_sum", "PS": "u_acc_sum"}
    for quantity, target in targets.items():
        for i in range(bench.subadcs):
            lane = d.u_engine.g_channel[i // bench.lanes].g_lane[i % bench.lanes].u_lane
            goal = target(i, int(expected[quantity][i]))
            # Channel 2g may be well into its window, so the preset adds to what is there
            if quantity == "OVR":
                lane.acc_ovr.value = int(lane.acc_ovr.value) + goal - int(expected[quantity][i])
            else:
                acc = getattr(lane, accumulator[quantity])
                low_w = len(acc.low_q)
                high_w = len(acc.high_q)
                shift = goal - int(expected[quantity][i])
                assert shift % (1 << low_w) == 0
                acc.high_q.value = (int(acc.high_q.value) + (shift >> low_w)) & ((1 << high_w) - 1)
            expected[quantity][i] = goal
    dones = len(bench.done_at)
    await bench.until(lambda: len(bench.done_at) > dones, 4000)
    return expected


@cocotb.test()
async def test_accumulator_range(dut):
    """Full-scale samples with preset accumulators reach the largest values of a w = 20 window."""
    bench, rng = await setup(dut, 77)
    lanes = len(dut.a_ovr)
    beats = 4 * 1200
    low = np.full((beats, lanes), -32768)
    # Alternate full scale on channel 2g+1 so DSQ sees the largest step
    alternate = np.where((np.arange(beats) % 2)[:, None] == 0, 32767, -32768) * np.ones((1, lanes), dtype=np.int64)
    a = Channel(low, np.ones((beats, lanes)))
    b = Channel(alternate, np.ones((beats, lanes)))
    place_marks(a, rng, 20, 1200, 4, lanes=[0])
    place_marks(b, rng, 20, 1200, 4, lanes=[1 % lanes])
    bench.load(a, b)
    full = 1 << 20

    def align(low_w):
        # Nearest value to goal, on the side of value, that a preset can reach
        def reach(goal, value):
            step = abs(goal - value) >> low_w << low_w
            return value + step if goal >= value else value - step
        return reach

    sq_low, adj_low, sum_low = 26, 26, 19
    await bench.ticks(5)
    expected = await deposit_window(bench, cal_model.QUAL, {
        "SSQ": lambda i, v: align(adj_low)(1 << 52, v),
        "DSQ": lambda i, v: align(sq_low)((1 << 52) - 1, v),
        "PS": lambda i, v: align(sum_low)(-(1 << 36), v),
        "OVR": lambda i, v: full,
    })
    assert expected["SSQ"][0] == 1 << 52 and expected["PS"][0] == -(1 << 36)
    await bench.check(expected, "qualifier range")

    await bench.until(lambda: bench.cycle >= 1200 + 5, 1300)
    expected = await deposit_window(bench, cal_model.SQUARES, {
        "SQ": lambda i, v: align(sq_low)((1 << 50) - 1, v),
        "SUM": lambda i, v: align(sum_low)(-(1 << 35), v),
    })
    await bench.check(expected, "squares range")

    await bench.until(lambda: bench.cycle >= 2400 + 5, 1300)
    expected = await deposit_window(bench, cal_model.ADJACENT, {
        "ADJ": lambda i, v: align(adj_low)(-(1 << 50) if v < 0 else (1 << 50) - 1, v),
        "SQ": lambda i, v: align(sq_low)((1 << 50) - 1, v),
    })
    await bench.check(expected, "adjacent range")

    await bench.until(lambda: bench.cycle >= 3600 + 5, 1300)
    expected = await deposit_window(bench, BANDWIDTH, {
        "ADJ": lambda i, v: align(adj_low)(-(1 << 50) if v < 0 else (1 << 50) - 1, v),
        "SQ": lambda i, v: align(sq_low)((1 << 50) - 1, v),
    }, lag=12)
    await bench.check(expected, "bandwidth range")


@cocotb.test()
async def test_abort_and_reset(dut):
    """Enable low or a reset in mid-window drops the window without a trace, and the next one is exact."""
    bench, rng = await setup(dut, 88)
    lanes = len(dut.a_ovr)
    spacing = 1500
    beats = 4 * spacing
    a = random_channel(rng, beats, lanes)
    b = random_channel(rng, beats, lanes)
    place_marks(a, rng, 20, spacing, 4)
    place_marks(b, rng, 30, spacing, 4)
    bench.load(a, b)
    d = bench.dut

    # Enable falls in mid-window
    d.kind.value = KIND_CODE[cal_model.SQUARES]
    d.window_log2_m10.value = 0
    d.pair_mode.value = 0
    d.request.value = 1
    await bench.until(lambda: bench.started_at, 100)
    d.request.value = 0
    await bench.ticks(400)
    d.enable.value = 0
    await bench.tick()
    await bench.tick()
    assert not d.busy.value and not d.done.value
    d.enable.value = 1
    await bench.until(lambda: bench.cycle >= spacing + 5, spacing)
    assert not bench.discarded_at and not bench.done_at
    await run_and_check(bench, cal_model.SQUARES, 10, label="after enable low")

    # Reset in mid-window
    await bench.until(lambda: bench.cycle >= 2 * spacing + 5, spacing)
    d.request.value = 1
    d.kind.value = KIND_CODE[cal_model.QUAL]
    starts = len(bench.started_at)
    await bench.until(lambda: len(bench.started_at) > starts, 100)
    d.request.value = 0
    await bench.ticks(300)
    d.rst_n.value = 0
    await bench.ticks(2)
    d.rst_n.value = 1
    await bench.tick()
    assert not d.busy.value and not d.done.value
    await bench.until(lambda: bench.cycle >= 3 * spacing + 5, spacing)
    await run_and_check(bench, cal_model.ADJACENT, 10, label="after reset")


def tone_channels(lanes, tones_a, tones_b, beats, seed, pair=False):
    """Corrected samples of two channels from the analog model. In pair mode both are one
    converter of 2L sub-ADCs split into its even and odd merged samples."""
    rate = cal_study.SMALL_RATE if lanes == cal_study.SMALL_LANES else cal_study.LARGE_RATE
    rng = np.random.default_rng(seed)

    def channel(count, speed, tones, offset_seed):
        adc = analog.TiAdc(count, speed, [analog.Tone(*t) for t in tones], noise=0.5, seed=offset_seed,
                           offsets=rng.uniform(-32, 32, count), gains=1 + rng.uniform(-0.02, 0.02, count))
        codes, over = adc.words(beats)
        return cal_model.correct(codes, 0, cal_model.GAIN_UNITY), over.astype(np.int64)

    if pair:
        merged, over = channel(2 * lanes, 2 * rate, tones_a, seed)
        merged, over = merged.reshape(-1), over.reshape(-1)
        return (Channel(merged[0::2].reshape(beats, lanes), over[0::2].reshape(beats, lanes)),
                Channel(merged[1::2].reshape(beats, lanes), over[1::2].reshape(beats, lanes)))
    first = channel(lanes, rate, tones_a, seed)
    second = channel(lanes, rate, tones_b, seed + 1)
    return Channel(*first), Channel(*second)


@cocotb.test()
async def test_drift_flags(dut):
    """A weak tone one bin off an even multiple sets its set's drift flag, a clean tone does not,
    also at w = 11 and 12, where the ramp steps with the taper."""
    lanes = len(dut.a_ovr)
    rate = cal_study.SMALL_RATE if lanes == cal_study.SMALL_LANES else cal_study.LARGE_RATE
    loud = (cal_study.TONE_AMPLITUDE, 0.2 * rate, 0.7)
    for log2n, pair, base in ((10, False, 0.25), (11, False, 0.5), (12, False, 0.25), (10, True, 0.25)):
        bench, rng = await setup(dut, 200 + log2n + 10 * pair)
        length = 1 << log2n
        speed = 2 * rate if pair else rate
        weak = (cal_study.TONE_AMPLITUDE * 10 ** (-50 / 20), base * speed + speed / (lanes * (2 if pair else 1)) / length, 1.2)
        beats = 3 * (length + 300)
        a, b = tone_channels(lanes, (loud, weak), (loud,), beats, seed=5 + log2n, pair=pair)
        place_marks(a, rng, 30, length + 200, 2)
        place_marks(b, rng, 41, length + 200, 2)
        bench.load(a, b)
        label = f"w={log2n}{' pair' if pair else ''}"
        _, sets = await run_and_check(bench, cal_model.SQUARES, log2n, pair=pair, label=label)
        assert cal_model.drift_content(sets[0], len(sets[0].total)), f"{label}: the model misses the weak tone"
        if not pair:
            assert not cal_model.drift_content(sets[1], lanes), f"{label}: the model flags the clean tone"
        await bench.ticks(int(rng.integers(1, 20)))
        await run_and_check(bench, cal_model.ADJACENT, log2n, pair=pair, label=label + " adjacent")
        flags = int(dut.drift.value) & (0b01 if pair else 0b11)
        assert flags == 0b01, f"{label}: drift flags 0b{flags:02b} did not hold over the adjacent window"


@cocotb.test()
async def test_drift_floor(dut):
    """A quiet white input turns enough to fail the drift test but lies below its power floor."""
    lanes = len(dut.a_ovr)
    bench, rng = await setup(dut, 230)
    length = 1 << 10
    beats = 3 * (length + 300)
    a, b = tone_channels(lanes, (), (), beats, seed=17)
    for channel, scale in ((a, 320.0), (b, 4800.0)):
        noise = rng.normal(0.0, scale, channel.samples.shape)
        channel.samples = np.clip(channel.samples + np.round(noise).astype(np.int64), -32768, 32767)
        channel.words = [pack(row, SAMPLE_W) for row in channel.samples]
    place_marks(a, rng, 30, length + 200, 2)
    place_marks(b, rng, 41, length + 200, 2)
    bench.load(a, b)
    _, sets = await run_and_check(bench, cal_model.SQUARES, 10, label="white")
    floor = cal_model.DRIFT_FLOOR_LOG2
    try:
        cal_model.DRIFT_FLOOR_LOG2 = 0
        assert cal_model.drift_content(sets[0], lanes), "the quiet input would not fail the test without the floor"
    finally:
        cal_model.DRIFT_FLOOR_LOG2 = floor
    assert not cal_model.drift_content(sets[0], lanes) and cal_model.drift_content(sets[1], lanes)


@cocotb.test()
async def test_window_waits_for_drift(dut):
    """A window requested as soon as a squares window is done waits until the drift test has read the lanes."""
    bench, rng = await setup(dut, 77)
    lanes = len(dut.a_ovr)
    spacing = 2 * ARM_GUARD + 3
    beats = 3 * (1024 + 60) + 200
    a = random_channel(rng, beats, lanes)
    b = random_channel(rng, beats, lanes)
    place_marks(a, rng, 16, spacing, beats // spacing - 2)
    place_marks(b, rng, 23, spacing, beats // spacing - 2)
    bench.load(a, b)
    await bench.window(cal_model.SQUARES, 10)
    busy_at_done = int(dut.drift_busy.value)
    assert busy_at_done, "the drift test was not running when the squares window ended"
    before = int(dut.u_engine.lane_sum.value)
    dut.kind.value = KIND_CODE[cal_model.QUAL]
    dut.request.value = 1
    changed_while_busy = None
    for _ in range(200):
        await bench.tick()
        if dut.drift_busy.value and int(dut.u_engine.lane_sum.value) != before and changed_while_busy is None:
            changed_while_busy = bench.cycle
    dut.request.value = 0
    assert changed_while_busy is None, f"lane_sum changed at cycle {changed_while_busy} while drift_busy"


def results_in(channels, starts, log2n, beyond, gaps=(None, None)):
    """Cycle in which done rises: nine cycles after the last beat that the window reads, or after
    the missing beat of a channel that drops out later than that."""
    last = [gap if gap is not None else last_sample_beat(channel, beat, log2n) + beyond
            for channel, beat, gap in zip(channels, starts, gaps)]
    return max(last) + 9


@cocotb.test()
async def test_bandwidth_every_lag(dut):
    """A bandwidth window at every lag from 2 to 12 on random full-scale samples against the
    plan's lag_window, with done nine cycles after the last beat it reads."""
    bench, rng = await setup(dut, 300)
    lanes = len(dut.a_ovr)
    plan = [(lag, 10) for lag in LAGS] + [(2, 11), (12, 11)]
    spacing = (1 << 11) + 300
    beats = (len(plan) + 1) * spacing
    a = random_channel(rng, beats, lanes)
    b = random_channel(rng, beats, lanes)
    place_marks(a, rng, 20, spacing, len(plan) + 1)
    place_marks(b, rng, 57, spacing, len(plan) + 1)
    bench.load(a, b)
    for n, (lag, log2n) in enumerate(plan):
        await bench.until(lambda: bench.cycle >= n * spacing + 5, spacing)
        rises = len(bench.done_rises)
        await run_and_check(bench, BANDWIDTH, log2n, label=f"lag {lag} w={log2n}", lag=lag)
        starts = (n * spacing + 20, n * spacing + 57)
        want = results_in((a, b), starts, log2n, beyond_beats(lanes))
        assert bench.done_rises[rises] == want, f"lag {lag}: done at cycle {bench.done_rises[rises]}, expected {want}"


@cocotb.test()
async def test_bandwidth_back_to_back(dut):
    """Bandwidth windows among the other kinds, each requested as soon as the one before is done."""
    bench, rng = await setup(dut, 310)
    lanes = len(dut.a_ovr)
    length = 1 << 10
    spacing = 2 * ARM_GUARD + 3
    plan = [(cal_model.QUAL, None), (cal_model.SQUARES, None), (cal_model.ADJACENT, None), (BANDWIDTH, 12),
            (BANDWIDTH, 2), (cal_model.SQUARES, None), (BANDWIDTH, 9), (cal_model.QUAL, None),
            (BANDWIDTH, 4), (cal_model.ADJACENT, None), (BANDWIDTH, 11)]
    beats = (len(plan) + 1) * (length + 60) + 200
    a = random_channel(rng, beats, lanes)
    b = random_channel(rng, beats, lanes)
    place_marks(a, rng, 16, spacing, beats // spacing - 2)
    place_marks(b, rng, 23, spacing, beats // spacing - 2)
    bench.load(a, b)
    for n, (kind, lag) in enumerate(plan):
        await run_and_check(bench, kind, 10, label=f"back to back {n} {kind} {lag or ''}", lag=lag)


@cocotb.test()
async def test_bandwidth_missing_beat(dut):
    """A missing beat among the beats that a bandwidth window reads past its last sample drops
    that channel at every lag, one beat later it does not, and a discard leaves the next window exact."""
    bench, rng = await setup(dut, 320)
    lanes = len(dut.a_ovr)
    beyond = beyond_beats(lanes)
    length = 1 << 10
    spacing = length + 400
    # Per window: lag, the gap of each channel as (where, beats) or None, and the channels that
    # finish, None for a discard. A gap "past" k beats follows the beat of the last sample.
    plan = [
        (12, ("past", beyond), ("past", beyond + 1), 0b10),
        (2, ("past", beyond + 1), ("past", beyond - 1), 0b01),
        (2, ("past", beyond), None, 0b10),
        (7, ("mid", 500), ("mid", 300), None),
        (7, None, None, 0b11),
        (12, ("past", 2), ("past", beyond), None),
        (5, None, ("past", 1), 0b01),
        (5, None, None, 0b11),
    ]
    beats = (len(plan) + 1) * spacing
    a = random_channel(rng, beats, lanes)
    b = random_channel(rng, beats, lanes)
    mark_lanes = [0, lanes - 1, 1, 2 % lanes, 0, 3 % lanes, lanes - 1, 1]
    place_marks(a, rng, 20, spacing, len(plan), lanes=mark_lanes)
    place_marks(b, rng, 40, spacing, len(plan), lanes=list(reversed(mark_lanes)))
    missing = []
    for n, (_, *gaps, _) in enumerate(plan):
        missing.append([None, None])
        for c, (channel, first, gap) in enumerate(zip((a, b), (20, 40), gaps)):
            if gap is None:
                continue
            where, offset = gap
            marker = n * spacing + first
            base = last_sample_beat(channel, marker, 10) if where == "past" else marker
            channel.valid[base + offset] = False
            missing[n][c] = base + offset
    bench.load(a, b)

    for n, (lag, _, _, finished) in enumerate(plan):
        await bench.until(lambda: bench.cycle >= n * spacing + 5, spacing * 2)
        label = f"window {n} lag {lag}"
        if finished is None:
            dones = len(bench.done_at)
            await bench.window(BANDWIDTH, 10, expect_discard=True, lag=lag)
            assert len(bench.done_at) == dones, f"{label}: done after a discarded window"
        else:
            rises = len(bench.done_rises)
            await run_and_check(bench, BANDWIDTH, 10, label=label, finished=finished, lag=lag)
            starts = (n * spacing + 20, n * spacing + 40)
            drops = [None if (finished >> c) & 1 else missing[n][c] for c in range(2)]
            want = results_in((a, b), starts, 10, beyond, drops)
            assert bench.done_rises[rises] == want, f"{label}: done at cycle {bench.done_rises[rises]}, expected {want}"


@cocotb.test()
async def test_bandwidth_in_pair_mode(dut):
    """A bandwidth request in pair mode runs as an adjacent window of the pair."""
    bench, rng = await setup(dut, 330)
    lanes = len(dut.a_ovr)
    length = 1 << 10
    spacing = length + 400
    beats = 4 * spacing
    a = random_channel(rng, beats, lanes)
    b = random_channel(rng, beats, lanes)
    place_marks(a, rng, 20, spacing, 4, lanes=[lanes - 1, 0, 1])
    place_marks(b, rng, 33, spacing, 4)
    bench.load(a, b)
    for n, kind, lag in ((0, BANDWIDTH, 12), (1, cal_model.SQUARES, None), (2, BANDWIDTH, 2)):
        await bench.until(lambda: bench.cycle >= n * spacing + 5, spacing)
        await run_and_check(bench, kind, 10, pair=True, label=f"pair {kind} {lag or ''}", lag=lag)
