"""The rule engine of one group against FixedRule with the spread gate, both sets, window by window."""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import bw_rule_model as rule_model
from bw_rule_model import pack, unpack
from model import bandwidth_plan

TOPLEVEL = "rsl_bw_tb"
SOURCES = [
    "rtl/pkg/rsl_pkg.sv",
    "rtl/pkg/rsl_bw_pkg.sv",
    "rtl/pkg/rsl_bw_back_pkg.sv",
    "rtl/pkg/rsl_bw_tables.sv",
    "rtl/if/rsl_cal_arith_if.sv",
    "rtl/if/rsl_cal_tap_if.sv",
    "rtl/core/rsl_cal_mult.sv",
    "rtl/core/rsl_cal_bw_mult.sv",
    "rtl/core/rsl_cal_wide.sv",
    "rtl/core/rsl_cal_bw_front.sv",
    "rtl/core/rsl_cal_bw_direction.sv",
    "rtl/core/rsl_cal_bw_prep.sv",
    "rtl/core/rsl_cal_bw_jobs.sv",
    "rtl/core/rsl_cal_bw_operands.sv",
    "rtl/core/rsl_cal_bw_turns.sv",
    "rtl/core/rsl_cal_bw_back.sv",
    "rtl/core/rsl_cal_share.sv",
    "rtl/core/rsl_cal_bandwidth.sv",
    "rtl/check/rsl_chk_start.sv",
    "rtl/check/rsl_cal_bandwidth_chk.sv",
    "rtl/check/rsl_cal_bandwidth_bind.sv",
    "rtl/check/rsl_chk_start.sv",
    "rtl/check/rsl_cal_bw_back_chk.sv",
    "rtl/check/rsl_cal_bw_back_bind.sv",
    "dv/unit/bandwidth/rsl_bw_tb.sv",
]
PARAMETERS = [{"NUM_LANES": 4}, {"NUM_LANES": 8}]
TIMEOUT = 1800

QUANTITY_SQ = 1
QUANTITY_ADJ = 2
TAP_W = 12
TIME_LIMIT = 4000

# Cycles from the first set's start to the second set's done in a product-lag window
BOTH_SETS_BUDGET = 1000


class RuleBench:
    def __init__(self, dut):
        self.dut = dut
        self.lanes = int(dut.NUM_LANES.value)
        self.product_cycles = []
        self.counts = {"gated": 0, "stepped": 0, "numerators": 0, "windows": 0, "holds": 0}

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for name in ("bank_write", "bank_subadc", "bank_quantity", "bank_data", "clear", "start", "set", "lag", "taps"):
            getattr(dut, name).value = 0
        dut.spread.value = 16
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def clear(self):
        self.dut.clear.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.clear.value = 0

    async def fill(self, set_index, square, product):
        dut = self.dut
        dut.bank_write.value = 1
        for k in range(self.lanes):
            for quantity, value in ((QUANTITY_SQ, square[k]), (QUANTITY_ADJ, product[k])):
                dut.bank_subadc.value = set_index * self.lanes + k
                dut.bank_quantity.value = quantity
                dut.bank_data.value = int(value) & ((1 << 54) - 1)
                await FallingEdge(dut.clk)
        dut.bank_write.value = 0

    async def run(self, set_index, lag, taps, spread=16):
        """One start, returning the cycles to done and the outputs held with it."""
        dut = self.dut
        dut.set.value = set_index
        dut.lag.value = lag
        dut.taps.value = pack(taps, TAP_W)
        dut.spread.value = spread
        dut.start.value = 1
        await FallingEdge(dut.clk)
        dut.start.value = 0
        cycles = 1
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycles += 1
            if int(dut.done.value):
                break
            assert cycles < TIME_LIMIT, f"set {set_index} lag {lag}: no done"
        result = {
            "step_valid": int(dut.step_valid.value),
            "step": unpack(dut.step.value, 2, self.lanes),
            "gated": int(dut.gated.value),
        }
        await FallingEdge(dut.clk)
        return cycles, result

    def check(self, set_index, lag, rule, result):
        capture = rule.captured
        gated = bool(capture and capture["gated"])
        signs = capture["signs"] if capture else None
        expected_step, expected_valid = rule_model.step_of(signs, self.lanes)
        where = f"set {set_index} lag {lag}"
        assert result["gated"] == int(gated), f"{where}: gated {result['gated']}"
        assert result["step_valid"] == int(expected_valid), f"{where}: step_valid {result['step_valid']}, signs {signs}"
        assert result["step"] == expected_step, f"{where}: step {result['step']}, expected {expected_step}, signs {signs}"
        self.counts["windows"] += 1
        self.counts["gated"] += gated
        self.counts["numerators"] += bool(capture) and not gated
        self.counts["stepped"] += expected_valid

    async def schedule(self, rules, spectra, windows, rng, spread=16, tap_limit=512):
        """Adjacent shares and bandwidth windows of both sets in turn, following lag_schedule."""
        lanes = self.lanes
        for lag in bandwidth_plan.lag_schedule(lanes, windows):
            for set_index in (0, 1):
                square, product = spectra[set_index].stats(1)
                await self.fill(set_index, square, product)
                _, result = await self.run(set_index, 1, [0] * lanes, spread)
                assert result == {"step_valid": 0, "step": [0] * lanes, "gated": 0}, f"adjacent share {result}"
                rules[set_index].adjacent(square, product)

            stats = [spectra[s].stats(lag) for s in (0, 1)]
            taps = [[int(v) for v in rng.integers(1 - tap_limit, tap_limit, lanes)] for _ in (0, 1)]
            for set_index in (0, 1):
                await self.fill(set_index, *stats[set_index])
            total = 0
            for set_index in (0, 1):
                cycles, result = await self.run(set_index, lag, taps[set_index], spread)
                total += cycles
                rules[set_index].window(lag, *stats[set_index], taps[set_index])
                self.check(set_index, lag, rules[set_index], result)
            if lag in bandwidth_plan.product_lags(lanes):
                self.product_cycles.append(total)

    def report(self):
        cycles = self.product_cycles
        self.dut._log.info(f"{self.counts}, product-lag window for both sets {min(cycles)} to {max(cycles)} cycles")
        assert max(cycles) <= BOTH_SETS_BUDGET, f"product-lag window took {max(cycles)} cycles for both sets"


def new_rules(lanes, threshold=16):
    return [rule_model.GatedRule(lanes, threshold), rule_model.GatedRule(lanes, threshold)]


@cocotb.test()
async def test_random_spectra(dut):
    """Random many-tone spectra on both sets, restarts in between, steps compared every window."""
    bench = RuleBench(dut)
    await bench.reset()
    rng = np.random.default_rng(23)
    for _ in range(4):
        await bench.clear()
        spectra = [rule_model.Spectrum(bench.lanes, rule_model.random_tones(rng, bench.lanes), rng, power_bits=int(rng.integers(30, 46))) for _ in (0, 1)]
        await bench.schedule(new_rules(bench.lanes), spectra, 36, rng)
    bench.report()
    assert bench.counts["stepped"] > 0 and bench.counts["numerators"] > bench.counts["stepped"]


@cocotb.test()
async def test_spread_gate(dut):
    """One tone is stopped at the spread gate in every window, and many tones pass it."""
    bench = RuleBench(dut)
    await bench.reset()
    rng = np.random.default_rng(29)
    for fraction in (0.02, 5 / 24, 0.2475, 0.26, 0.48):
        await bench.clear()
        before = dict(bench.counts)
        spectra = [rule_model.Spectrum(bench.lanes, [(1825.0, fraction)], rng) for _ in (0, 1)]
        await bench.schedule(new_rules(bench.lanes), spectra, 24, rng)
        assert bench.counts["numerators"] == before["numerators"], f"one tone at {fraction} passed the spread gate"
        assert bench.counts["gated"] > before["gated"]
    await bench.clear()
    before = dict(bench.counts)
    spectra = [rule_model.Spectrum(bench.lanes, [(800.0, f) for f in (0.0325, 0.0975, 0.1771, 0.2424, 0.3083, 0.3832, 0.48)], rng) for _ in (0, 1)]
    await bench.schedule(new_rules(bench.lanes), spectra, 24, rng)
    assert bench.counts["gated"] == before["gated"], "many tones were stopped at the spread gate"
    assert bench.counts["numerators"] > before["numerators"]


async def wait_idle(bench, cycles):
    """Cycles until busy falls, failing on any done, within the given number of cycles."""
    dut = bench.dut
    for count in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.done.value), "done after a clear"
        if not int(dut.busy.value):
            break
    else:
        raise AssertionError(f"busy still high {cycles} cycles after the clear")
    for _ in range(300):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.done.value) and not int(dut.busy.value), "the aborted run went on"
    await FallingEdge(dut.clk)
    return count


def stored_sums(dut):
    rule = dut.u_rule
    return int(rule.gate_parts_q.value), int(rule.summed_gain_q.value), int(rule.summed_numerator_q.value)


async def restart_check(bench, rng):
    """After a clear the engine runs a fresh schedule exactly as a fresh model does."""
    spectra = [rule_model.Spectrum(bench.lanes, rule_model.random_tones(rng, bench.lanes, 6), rng) for _ in (0, 1)]
    await bench.schedule(new_rules(bench.lanes), spectra, 16, rng)


@cocotb.test()
async def test_clear_during_front(dut):
    """A clear while the front half runs ends the run at once, with no done."""
    bench = RuleBench(dut)
    await bench.reset()
    rng = np.random.default_rng(31)
    spectrum = rule_model.Spectrum(bench.lanes, rule_model.random_tones(rng, bench.lanes, 6), rng)
    await bench.fill(0, *spectrum.stats(1))
    dut.set.value = 0
    dut.lag.value = 1
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    for _ in range(20):
        await FallingEdge(dut.clk)
    assert int(dut.busy.value), "the front half finished before the clear"
    await bench.clear()
    await wait_idle(bench, 4)
    await restart_check(bench, rng)


@cocotb.test()
async def test_clear_with_start(dut):
    """A clear in the cycle of a start wins, and the engine stays idle."""
    bench = RuleBench(dut)
    await bench.reset()
    rng = np.random.default_rng(37)
    spectrum = rule_model.Spectrum(bench.lanes, rule_model.random_tones(rng, bench.lanes, 6), rng)
    await bench.fill(0, *spectrum.stats(1))
    dut.set.value = 0
    dut.lag.value = 1
    dut.start.value = 1
    dut.clear.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    dut.clear.value = 0
    await wait_idle(bench, 4)
    await restart_check(bench, rng)


@cocotb.test()
async def test_clear_during_back(dut):
    """A clear while the back half runs leaves the sums cleared and offers no step."""
    bench = RuleBench(dut)
    await bench.reset()
    rng = np.random.default_rng(41)
    lanes = bench.lanes
    spectra = [rule_model.Spectrum(lanes, rule_model.random_tones(rng, lanes, 6), rng) for _ in (0, 1)]
    rules = new_rules(lanes)
    filled = len(bandwidth_plan.set_lags(lanes)) + len(bandwidth_plan.product_lags(lanes)) + 1
    await bench.schedule(rules, spectra, filled, rng)
    assert any(stored_sums(dut)), "no sums stored before the clear"

    # A product-lag window of set 0 that reaches the back half
    lag = bandwidth_plan.product_lags(lanes)[0]
    for set_index in (0, 1):
        await bench.fill(set_index, *spectra[set_index].stats(1))
        await bench.run(set_index, 1, [0] * lanes)
    await bench.fill(0, *spectra[0].stats(lag))
    dut.set.value = 0
    dut.lag.value = lag
    dut.taps.value = pack([int(v) for v in rng.integers(-511, 512, lanes)], TAP_W)
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    for _ in range(TIME_LIMIT):
        await FallingEdge(dut.clk)
        if int(dut.u_rule.back_busy.value):
            break
    else:
        raise AssertionError("the back half never started")
    for _ in range(5):
        await FallingEdge(dut.clk)
    await bench.clear()
    await wait_idle(bench, 4)
    assert not any(stored_sums(dut)), f"sums after the clear {stored_sums(dut)}"
    assert not int(dut.step_valid.value)
    await restart_check(bench, rng)


@cocotb.test()
async def test_low_power(dut):
    """A set whose power total is below 2^15 is left out of the window, as the model leaves it out."""
    bench = RuleBench(dut)
    await bench.reset()
    rng = np.random.default_rng(43)
    lanes = bench.lanes
    for _ in range(2):
        await bench.clear()
        spectra = []
        for _ in (0, 1):
            tones = rule_model.random_tones(rng, lanes, 6)
            normal = rule_model.Spectrum(lanes, tones, rng, power_bits=40)
            low = rule_model.Spectrum(lanes, tones, rng, power_bits=int(rng.integers(8, 15)))
            spectra.append(rule_model.Mixed([normal, low], rng, [0.7, 0.3]))
        await bench.schedule(new_rules(lanes), spectra, 36, rng)
    bench.report()
    assert bench.counts["numerators"] > 0


@cocotb.test()
async def test_adversarial(dut):
    """Statistics far from any spectrum, the spread gate open and taps over their whole range."""
    bench = RuleBench(dut)
    await bench.reset()
    rng = np.random.default_rng(47)
    lanes = bench.lanes
    holds = 0
    for _ in range(6):
        await bench.clear()
        rules = new_rules(lanes, threshold=0)
        await bench.schedule(rules, [rule_model.Adversarial(lanes, rng) for _ in (0, 1)], 40, rng, spread=0, tap_limit=2048)
        holds += sum(rule.holds for rule in rules)
    dut._log.info(f"{bench.counts}, {holds} holds in the model")
    assert holds > 0 and bench.counts["numerators"] > 0
