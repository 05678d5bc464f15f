"""Back half of the bandwidth rule alone, against FixedRule with the spread gate, window by window."""

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model import bandwidth_plan
import bw_rule_model as rule_model
from bw_rule_model import pack, unpack

TOPLEVEL = "rsl_bw_back_tb"
SOURCES = [
    "rtl/pkg/rsl_pkg.sv",
    "rtl/pkg/rsl_bw_pkg.sv",
    "rtl/pkg/rsl_bw_back_pkg.sv",
    "rtl/if/rsl_cal_arith_if.sv",
    "rtl/core/rsl_cal_mult.sv",
    "rtl/core/rsl_cal_bw_mult.sv",
    "rtl/core/rsl_cal_wide.sv",
    "rtl/core/rsl_cal_bw_direction.sv",
    "rtl/core/rsl_cal_bw_prep.sv",
    "rtl/core/rsl_cal_bw_jobs.sv",
    "rtl/core/rsl_cal_bw_operands.sv",
    "rtl/core/rsl_cal_bw_turns.sv",
    "rtl/core/rsl_cal_bw_back.sv",
    "rtl/check/rsl_chk_start.sv",
    "rtl/check/rsl_cal_bw_back_chk.sv",
    "rtl/check/rsl_cal_bw_back_bind.sv",
    "dv/unit/bandwidth/rsl_bw_back_tb.sv",
]
PARAMETERS = [{"NUM_LANES": 4}, {"NUM_LANES": 8}]
TIMEOUT = 900

RHO_BITS = 19
MEAN_W = 48
X_W = 27
TAP_W = 12
TIME_LIMIT = 2000


class BackBench:
    def __init__(self, dut):
        self.dut = dut
        self.lanes = int(dut.NUM_LANES.value)
        self.modes = self.lanes // 2
        self.lags = rule_model.gate_lags(self.lanes)
        self.cycles = []
        self.counts = {"gated": 0, "stepped": 0}
        self.open_seen = set()
        self.step_seen = set()

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.start.value = 0
        dut.lag.value = 0
        dut.spread_threshold.value = 16
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def drive(self, capture, threshold):
        dut = self.dut
        dut.lag.value = capture["lag"]
        dut.spread_threshold.value = threshold
        dut.rho.value = pack(capture["rho"], RHO_BITS)
        dut.means.value = pack(capture["means"], MEAN_W)
        dut.x_now.value = pack(capture["x_now"], X_W)
        dut.x_one.value = pack(capture["x_one"], X_W)
        dut.taps.value = pack(capture["taps"], TAP_W)
        before = capture["before"]
        dut.gate_parts.value = pack([v for row in before["gate_parts"] for v in row], rule_model.GATE_W)
        dut.summed_gain.value = pack(before["summed_gain"], rule_model.GAIN_W)
        dut.summed_numerator.value = pack([v for pair in before["summed_numerator"] for v in pair], rule_model.SUM_W)

    async def run(self, capture, threshold=16):
        """One start of the back half, checked against the captured model window."""
        dut = self.dut
        self.drive(capture, threshold)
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
            assert cycles < TIME_LIMIT, "back half did not finish"
        self.cycles.append(cycles)
        self.counts["gated"] += capture["gated"]
        self.counts["stepped"] += rule_model.step_of(capture["signs"], self.lanes)[1]
        self.check(capture)
        await FallingEdge(dut.clk)
        return cycles

    def check(self, capture):
        dut = self.dut
        lanes, modes = self.lanes, self.modes
        lag = capture["lag"]
        assert int(dut.gated.value) == int(capture["gated"]), f"lag {lag}: gated {int(dut.gated.value)}, sigma {capture['sigma']}"
        expected_step, expected_valid = rule_model.step_of(capture["signs"], lanes)
        step = unpack(dut.step.value, 2, lanes)
        assert int(dut.step_valid.value) == int(expected_valid), f"lag {lag}: step_valid {int(dut.step_valid.value)}"
        assert step == expected_step, f"lag {lag}: step {step}, expected {expected_step}, signs {capture['signs']}"
        assert int(dut.state_write.value) == int(not capture["gated"])
        if capture["gated"]:
            return
        after = capture["after"]
        parts = unpack(dut.gate_part_next.value, rule_model.GATE_W, modes, is_signed=False)
        assert parts == after["gate_parts"][self.lags.index(lag)], f"lag {lag}: gate parts {parts}, expected {after['gate_parts']}"
        gain = unpack(dut.summed_gain_next.value, rule_model.GAIN_W, modes, is_signed=False)
        assert gain == after["summed_gain"], f"lag {lag}: summed gain {gain}, expected {after['summed_gain']}"
        numerator = unpack(dut.summed_numerator_next.value, rule_model.SUM_W, 2 * modes)
        expected = [v for pair in after["summed_numerator"] for v in pair]
        assert numerator == expected, f"lag {lag}: summed numerator {numerator}, expected {expected}"
        open_modes = int(dut.gate_open.value)
        stepped = int(dut.mode_step.value)
        self.open_seen |= {bool(open_modes >> m & 1) for m in range(modes)}
        self.step_seen |= {bool(stepped >> m & 1) for m in range(modes)}


async def run_schedule(bench, rule, spectrum, windows, rng, threshold=16):
    """Adjacent share and bandwidth window in turn, following lag_schedule, with random taps."""
    lanes = bench.lanes
    ran = 0
    for lag in bandwidth_plan.lag_schedule(lanes, windows):
        rule.adjacent(*spectrum.stats(1))
        taps = [int(v) for v in rng.integers(-511, 512, lanes)]
        rule.window(lag, *spectrum.stats(lag), taps)
        if rule.captured is not None:
            await bench.run(rule.captured, threshold)
            ran += 1
    return ran


@cocotb.test()
async def test_random_spectra(dut):
    """Many-tone spectra with bandwidth mismatch, every product-lag window compared."""
    bench = BackBench(dut)
    await bench.reset()
    rng = np.random.default_rng(11)
    ran = 0
    for _ in range(6):
        rule = rule_model.GatedRule(bench.lanes)
        spectrum = rule_model.Spectrum(bench.lanes, rule_model.random_tones(rng, bench.lanes), rng, power_bits=int(rng.integers(30, 46)))
        ran += await run_schedule(bench, rule, spectrum, 40, rng)
    dut._log.info(f"{ran} windows, cycles {min(bench.cycles)} to {max(bench.cycles)}, {bench.counts}, gate {bench.open_seen}, step {bench.step_seen}")
    assert ran > 0


def random_capture(rule, rng, lag, scale):
    """Run the numerator of rule on random front-half values of size 2^scale and random sums."""
    lanes, modes = rule.lanes, rule.lanes // 2

    def uniform(bits, count=None):
        limit = 1 << bits
        values = rng.integers(-limit, limit, count if count else 1)
        return [int(v) for v in values] if count else int(values[0])

    rule.rho = [1 << 17] + uniform(min(scale, 18), bandwidth_plan.DEGREE)
    rule.valid = [True] * (bandwidth_plan.DEGREE + 1)
    rule.means = uniform(min(scale + 28, 47), len(rule.means))
    rule.lag_one = uniform(min(scale + 8, 26), lanes)
    x = uniform(min(scale + 8, 26), lanes)
    taps = [int(v) for v in rng.integers(-2048, 2048, lanes)]
    rule.gate_parts = {m: [int(v) for v in rng.integers(0, 1 << int(rng.integers(1, 40)), modes)] for m in rule_model.gate_lags(lanes) if rng.random() < 0.7}
    rule.summed_gain = [int(v) for v in rng.integers(0, 1 << 16, modes)]
    rule.summed_numerator = [[uniform(int(rng.integers(1, 50))) for _ in range(2)] for _ in range(modes)]
    rule.arith = bandwidth_plan.Arith()
    rule.x_ready = [()] * lanes
    rule._numerator(lag, x, taps, ())
    return rule.captured


@cocotb.test()
async def test_random_values(dut):
    """Random rho, means, x, taps and sums over their whole ranges, holds included."""
    bench = BackBench(dut)
    await bench.reset()
    rng = np.random.default_rng(17)
    holds = 0
    for index in range(300):
        rule = rule_model.GatedRule(bench.lanes, threshold=int(rng.integers(0, 256)))
        lag = int(rng.choice(rule_model.gate_lags(bench.lanes)))
        capture = random_capture(rule, rng, lag, int(rng.integers(6, 20)))
        await bench.run(capture, rule.threshold)
        holds += rule.holds
    dut._log.info(f"300 windows, {bench.counts}, {holds} holds in the model, gate {bench.open_seen}, step {bench.step_seen}")
    assert holds > 0
