"""Unit tests of rsl_cal_bw_front against FixedRule of the bandwidth plan."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import bandwidth_plan as bp  # noqa: E402

TOPLEVEL = "rsl_cal_bw_front_tb"
SOURCES = [
    "rtl/pkg/rsl_bw_pkg.sv",
    "rtl/pkg/rsl_bw_tables.sv",
    "rtl/if/rsl_cal_arith_if.sv",
    "rtl/core/rsl_cal_mult.sv",
    "rtl/core/rsl_cal_bw_mult.sv",
    "rtl/core/rsl_cal_wide.sv",
    "rtl/core/rsl_cal_bw_front.sv",
    "dv/unit/bandwidth/rsl_cal_bw_front_tb.sv",
]
PARAMETERS = {"small": {"NUM_LANES": 4}, "large": {"NUM_LANES": 8}}

NUM_LAGS = bp.DEGREE + 1
MEAN_W = 48
STAT_LIMIT = 1 << 50
TIMEOUT_CYCLES = 2000

# Budget of one window's shares for both sets, on either build
BOTH_SETS_BUDGET = 600


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def unpack(word, width, count):
    return [signed(word >> (width * i), width) for i in range(count)]


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.lanes = int(dut.NUM_LANES.value)
        self.rows = len(bp.row_keys(self.lanes))
        self.rules = None
        self.log = dut._log

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        d = self.dut
        d.rst_n.value = 0
        d.clear.value = 0
        d.start.value = 0
        d.set.value = 0
        d.lag.value = 1
        d.bank_write.value = 0
        d.bank_quantity.value = 0
        d.bank_subadc.value = 0
        d.bank_data.value = 0
        for _ in range(3):
            await FallingEdge(d.clk)
        d.rst_n.value = 1
        self.rules = [bp.FixedRule(self.lanes), bp.FixedRule(self.lanes)]
        await FallingEdge(d.clk)

    async def clear(self):
        self.dut.clear.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.clear.value = 0
        self.rules = [bp.FixedRule(self.lanes), bp.FixedRule(self.lanes)]

    async def write(self, set_index, square, product):
        d = self.dut
        d.bank_write.value = 1
        for quantity, values in ((0, square), (1, product)):
            for k, value in enumerate(values):
                d.bank_quantity.value = quantity
                d.bank_subadc.value = set_index * self.lanes + k
                d.bank_data.value = value & ((1 << 54) - 1)
                await FallingEdge(d.clk)
        d.bank_write.value = 0

    async def run_share(self, set_index, lag):
        """Start one share and return its cycles from the start edge to done."""
        d = self.dut
        assert not int(d.busy.value)
        d.set.value = set_index
        d.lag.value = lag
        d.start.value = 1
        await FallingEdge(d.clk)
        d.start.value = 0
        cycles = 1
        while not int(d.done.value):
            assert not int(d.bad_read.value), "read of a quantity other than SQ or ADJ"
            assert cycles < TIMEOUT_CYCLES, "no done"
            await FallingEdge(d.clk)
            cycles += 1
        self.held = int(d.held.value)
        return cycles

    def model_share(self, set_index, lag, square, product):
        """FixedRule's adjacent() or window() up to the numerator, which the back half forms."""
        rule = self.rules[set_index]
        holds = rule.holds
        rule.arith = bp.Unscheduled()
        rho, x, ready = rule._normalise(lag, square, product, ())
        rule._refresh(lag, rho, ready)
        if lag == 1:
            rule.lag_one = x
        return x, rule.holds != holds

    def outputs(self):
        d = self.dut
        lanes, rows = self.lanes, self.rows
        rho = unpack(int(d.rho.value), bp.RHO_BITS, 2 * NUM_LAGS)
        valid = int(d.rho_valid.value)
        means = unpack(int(d.means.value), MEAN_W, 2 * rows)
        x_now = unpack(int(d.x_now.value), bp.MULT_B_BITS, 2 * lanes)
        x_one = unpack(int(d.x_one.value), bp.MULT_B_BITS, 2 * lanes)
        x_one_valid = int(d.x_one_valid.value)
        result = []
        for s in range(2):
            result.append(
                {
                    "rho": rho[s * NUM_LAGS : (s + 1) * NUM_LAGS],
                    "valid": [bool(valid >> (s * NUM_LAGS + j) & 1) for j in range(NUM_LAGS)],
                    "means": means[s * rows : (s + 1) * rows],
                    "x_now": x_now[s * lanes : (s + 1) * lanes],
                    "x_one": x_one[s * lanes : (s + 1) * lanes],
                    "x_one_valid": bool(x_one_valid >> s & 1),
                }
            )
        return result

    def check(self, set_index, lag, x, held, label):
        got = self.outputs()
        for s, rule in enumerate(self.rules):
            assert got[s]["rho"] == rule.rho, f"{label}: rho of set {s}"
            assert got[s]["valid"] == rule.valid, f"{label}: rho valid of set {s}"
            assert got[s]["means"] == rule.means, f"{label}: means of set {s}"
            assert got[s]["x_one_valid"] == (rule.lag_one is not None), f"{label}: x_one valid of set {s}"
            if rule.lag_one is not None:
                assert got[s]["x_one"] == rule.lag_one, f"{label}: x_one of set {s}"
        if x:
            assert got[set_index]["x_now"] == x, f"{label}: x_now of set {set_index}"
        assert int(self.dut.product_lag.value) == (lag in bp.product_lags(self.lanes)), f"{label}: product_lag"
        assert self.held == held, f"{label}: held {self.held}, model {held}"

    async def share(self, set_index, lag, square, product, label=""):
        await self.write(set_index, square, product)
        cycles = await self.run_share(set_index, lag)
        x, held = self.model_share(set_index, lag, square, product)
        self.check(set_index, lag, x, held, f"{label} set {set_index} lag {lag}")
        return cycles


# Statistics


def normal_stats(rng, lanes, lag):
    """A set near balance: equal powers within a few percent and one correlation for every sub-ADC."""
    power = 2 ** rng.uniform(16, 49.5) / lanes
    correlation = rng.uniform(-0.99, 0.99)
    square = [int(power * (1 + 0.05 * rng.gauss(0, 1))) for _ in range(lanes)]
    product = [int(correlation * square[k] * (1 + 0.02 * rng.gauss(0, 1))) for k in range(lanes)]
    return [max(v, 0) for v in square], product


def wild_stats(rng, lanes, lag):
    """Unrelated powers and products, products up to the powers' size."""
    top = rng.uniform(15, 50)
    square = [int(2 ** rng.uniform(top - 12, top)) - 1 for _ in range(lanes)]
    product = [rng.randint(-v, v) for v in square]
    return square, product


def extreme_stats(rng, lanes, lag):
    limit = STAT_LIMIT - 1
    choice = rng.randrange(8)
    if choice == 0:
        return [limit] * lanes, [limit] * lanes
    if choice == 1:
        return [limit] * lanes, [-limit - 1] * lanes
    if choice == 2:
        # Smallest power that keeps p at 16 bits
        square = [0] * lanes
        square[rng.randrange(lanes)] = 1 << 15
        return square, [rng.randint(-(1 << 15), 1 << 15) for _ in range(lanes)]
    if choice == 3:
        square = [0] * lanes
        square[rng.randrange(lanes)] = limit
        return square, [rng.choice((limit, -limit - 1, 0)) for _ in range(lanes)]
    if choice == 4:
        # Products far beyond the power, which saturate c and rho
        square = [rng.randint(1 << 13, 1 << 14) for _ in range(lanes)]
        return square, [rng.choice((1, -1)) * rng.randint(1 << 40, limit) for _ in range(lanes)]
    if choice == 5:
        # X_k far from balance, which saturates t_k
        square = [rng.randint(0, limit) for _ in range(lanes)]
        return square, [rng.choice((limit, -limit - 1)) for _ in range(lanes)]
    if choice == 6:
        return [(1 << 16) - 1] + [0] * (lanes - 1), [0] * lanes
    return [rng.randint(0, limit) for _ in range(lanes)], [rng.randint(-limit - 1, limit) for _ in range(lanes)]


def draw(rng, lanes, lag, extreme_share=0.1):
    pick = rng.random()
    if pick < extreme_share:
        stats = extreme_stats(rng, lanes, lag)
    elif pick < 0.5:
        stats = wild_stats(rng, lanes, lag)
    else:
        stats = normal_stats(rng, lanes, lag)
    square, product = stats
    if sum(square) < 1 << 15:
        square[0] += 1 << 15
    return square, product


# Tests


@cocotb.test()
async def test_random_windows(dut):
    """Adjacent and bandwidth shares of both sets along the lag schedule, with clears between runs."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(11 + bench.lanes)
    runs, rounds = 4, 40
    shares = 0
    for run in range(runs):
        await bench.clear()
        schedule = bp.lag_schedule(bench.lanes, rounds)
        for window, lag in enumerate(schedule):
            for set_index in range(2):
                square, product = draw(rng, bench.lanes, 1)
                await bench.share(set_index, 1, square, product, f"run {run} window {window} adjacent")
            for set_index in range(2):
                square, product = draw(rng, bench.lanes, lag)
                await bench.share(set_index, lag, square, product, f"run {run} window {window}")
            shares += 4
    dut._log.info(f"{shares} shares matched FixedRule")


@cocotb.test()
async def test_extreme_statistics(dut):
    """Full-scale, smallest and saturating statistics at every lag."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(23 + bench.lanes)
    held = 0
    for round_index in range(6):
        await bench.clear()
        for lag in [1] + list(range(2, NUM_LAGS)) + list(bp.product_lags(bench.lanes)):
            for set_index in range(2):
                square, product = draw(rng, bench.lanes, lag, extreme_share=1.0)
                await bench.share(set_index, lag, square, product, f"round {round_index}")
                held += bench.held
    assert held > 0, "no share saturated"
    dut._log.info(f"{held} shares saturated a value")


@cocotb.test()
async def test_clear_while_busy(dut):
    """A clear in the middle of a share abandons it and restarts both sets."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(5)
    for set_index in range(2):
        await bench.share(set_index, 1, *draw(rng, bench.lanes, 1), "before")
    for delay in (1, 5, 20, 40):
        square, product = draw(rng, bench.lanes, 2)
        await bench.write(0, square, product)
        d = dut
        d.set.value = 0
        d.lag.value = 2
        d.start.value = 1
        await FallingEdge(d.clk)
        d.start.value = 0
        for _ in range(delay):
            await FallingEdge(d.clk)
        await bench.clear()
        for _ in range(12):
            assert not int(d.done.value), "done after a clear"
            await FallingEdge(d.clk)
        for set_index in range(2):
            await bench.share(set_index, 1, *draw(rng, bench.lanes, 1), f"after clear at {delay}")
            await bench.share(set_index, 2, *draw(rng, bench.lanes, 2), f"after clear at {delay}")


@cocotb.test()
async def test_reciprocal(dut):
    """q against floor((2^34 - 1) / p) for every 16-bit p on the small build and a spread of p on the large one."""
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes
    if lanes == 4:
        powers = list(range(1 << 15, 1 << 16))
    else:
        rng = random.Random(3)
        edges = [(1 << 15) + 256 * i + offset for i in range(128) for offset in (0, 255)]
        powers = edges + [rng.randrange(1 << 15, 1 << 16) for _ in range(200)]
    product = [0] * lanes
    await bench.write(0, [0] * lanes, product)
    d = dut
    for p in powers:
        d.bank_write.value = 1
        d.bank_quantity.value = 0
        d.bank_subadc.value = 0
        d.bank_data.value = p
        await FallingEdge(d.clk)
        d.bank_write.value = 0
        await bench.run_share(0, 5)
        q = int(d.u_front.q_q.value)
        assert q == ((1 << 34) - 1) // p, f"q {q} for p {p}"
    dut._log.info(f"reciprocal exact for {len(powers)} powers")


@cocotb.test()
async def test_cycle_counts(dut):
    """Cycles of each kind of share, and both sets of a product-lag window within the budget."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(7)
    lanes = bench.lanes
    counts = {}
    for set_index in range(2):
        counts.setdefault("adjacent", []).append(await bench.share(set_index, 1, *normal_stats(rng, lanes, 1)))
    for lag in bp.set_lags(lanes):
        for set_index in range(2):
            counts.setdefault("set lag", []).append(await bench.share(set_index, lag, *normal_stats(rng, lanes, lag)))
    for lag in bp.product_lags(lanes):
        for set_index in range(2):
            counts.setdefault("product lag", []).append(await bench.share(set_index, lag, *normal_stats(rng, lanes, lag)))
    for name, values in counts.items():
        dut._log.info(f"L={lanes} {name}: {min(values)} to {max(values)} cycles per set")
    assert 2 * max(counts["product lag"]) <= BOTH_SETS_BUDGET
    assert 2 * max(counts["adjacent"]) <= BOTH_SETS_BUDGET

