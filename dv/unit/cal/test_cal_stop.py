"""Gear-3 trim stop against the reference model's stop rule, sum by sum."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import cal_model  # noqa: E402

TOPLEVEL = "rsl_cal_stop"
SOURCES = ["rtl/pkg/rsl_pkg.sv", "rtl/core/rsl_cal_stop.sv"]
PARAMETERS = [{"NUM_LANES": 4}, {"NUM_LANES": 8}]

WIDE_W = 96
SIGNS = {0: 0, 1: 1, 3: -1}


class StopBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.entries = 2 * int(dut.NUM_LANES.value)
        self.rng = random.Random(seed)
        self.model = cal_model.ReferenceSet(self.entries, [0] * self.entries, [0] * self.entries, [0] * self.entries)
        self.scale = None

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for name in ("clear_all", "abort", "check", "set", "last_gear", "window_log2_m10", "take", "member", "index", "value"):
            getattr(dut, name).value = 0
        dut.pair.value = 1
        dut.skew_average.value = 1
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await self.check_scale(last_gear=True)

    async def check_scale(self, last_gear, log2_field=0, average=1):
        """The once-per-update scale check, as the update pulses it before the sums."""
        dut = self.dut
        dut.check.value = 1
        dut.last_gear.value = int(last_gear)
        dut.window_log2_m10.value = log2_field
        dut.skew_average.value = average
        scale = (log2_field, max(average, 1))
        await Timer(1, unit="ns")
        rescale = int(dut.rescale.value)
        await FallingEdge(dut.clk)
        dut.check.value = 0
        assert rescale == int(scale != self.scale), f"rescale {rescale} for {self.scale} to {scale}"
        if scale != self.scale or not last_gear:
            self.model.clear_stop()
        self.scale = scale

    async def update(self, sums, stop=True):
        """Streams one sum per entry and checks every sign that comes back."""
        dut = self.dut
        expected = self.model.stop_signs(sums) if stop else [cal_model.sign(total) for total in sums]
        seen = {}
        for cycle in range(len(sums) + 6):
            if cycle < len(sums):
                dut.take.value = 1
                dut.last_gear.value = int(stop)
                dut.member.value = cycle
                dut.index.value = cycle
                dut.value.value = sums[cycle] & ((1 << WIDE_W) - 1)
            else:
                dut.take.value = 0
            await FallingEdge(dut.clk)
            if int(dut.sign_valid.value):
                seen[int(dut.sign_member.value)] = SIGNS[int(dut.sign.value)]
        assert [seen.get(k) for k in range(len(sums))] == expected, f"sums {sums}"
        return expected

    def magnitude(self):
        """Sizes around powers of two and sums that differ only below their leading bits."""
        bits = self.rng.randrange(WIDE_W - 2)
        base = 1 << bits
        choice = self.rng.randrange(6)
        if choice == 0:
            return base
        if choice == 1:
            return max(base - 1, 1)
        if choice == 2:
            return base + 1
        if choice == 3:
            return self.rng.randrange(1, 512)
        return base + self.rng.randrange(base)

    def sums(self, near=None):
        """One sum per entry. With near, each sum keeps the size of the one before and may turn."""
        values = []
        for k in range(self.entries):
            if self.rng.random() < 0.08:
                values.append(0)
                continue
            if near is not None and near[k] != 0 and self.rng.random() < 0.8:
                size = abs(near[k]) + self.rng.randrange(-2, 3) * max(abs(near[k]) >> self.rng.randrange(4, 12), 1)
                size = max(size, 1)
            else:
                size = self.magnitude()
            values.append(size if self.rng.random() < 0.5 else -size)
        return values


@cocotb.test()
async def rule_against_the_model(dut):
    """Random sums, with turns and near-equal sizes, give the model's signs in every entry."""
    bench = StopBench(dut, seed=41)
    await bench.start()
    counts = {"held": 0, "moved": 0}
    sums = None
    for update in range(400):
        sums = bench.sums(near=sums)
        signs = await bench.update(sums)
        counts["held"] += sum(1 for total, s in zip(sums, signs) if total and not s)
        counts["moved"] += sum(1 for s in signs if s)
    assert counts["held"] > 100 and counts["moved"] > 100, counts


@cocotb.test()
async def hold_limit(dut):
    """A sum that never beats its hold leaves the trim held for 16 updates, then the state clears."""
    bench = StopBench(dut, seed=42)
    await bench.start()
    small = [(3 << 40) * (1 if k % 2 else -1) for k in range(bench.entries)]
    large = [-7 * v for v in small]
    await bench.update(small)
    await bench.update(large)
    assert all(bench.model.stop_hold)
    for _ in range(cal_model.STOP_HOLD_LIMIT - 1):
        assert not any(await bench.update(small))
    signs = await bench.update(small)
    assert not any(signs) and not any(bench.model.stop_direction)
    assert all(await bench.update(small)), "the plain sign moves after the hold limit"


@cocotb.test()
async def clears(dut):
    """Clears on a new window length or average, below the last gear, and from clear_all."""
    bench = StopBench(dut, seed=43)
    await bench.start()
    sums = None
    for step in range(40):
        sums = bench.sums(near=sums)
        await bench.update(sums)
        if step % 8 == 3:
            await bench.check_scale(last_gear=True, log2_field=bench.rng.randrange(11), average=bench.rng.randrange(4))
        elif step % 8 == 5:
            await bench.check_scale(last_gear=False, log2_field=bench.scale[0], average=bench.scale[1])
            await bench.update(bench.sums(), stop=False)
        elif step % 8 == 7:
            bench.dut.clear_all.value = 1
            await FallingEdge(bench.dut.clk)
            bench.dut.clear_all.value = 0
            bench.model.clear_stop()
        else:
            await bench.check_scale(last_gear=True, log2_field=bench.scale[0], average=bench.scale[1])
