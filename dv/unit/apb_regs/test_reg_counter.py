"""Saturation and clear of the register counter, on a narrow instance."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

TOPLEVEL = "rsl_reg_counter"
SOURCES = ["rtl/pkg/rsl_pkg.sv", "rtl/core/rsl_reg_counter.sv"]
PARAMETERS = {"WIDTH": 4}

WIDTH = 4


async def cycle(dut, clear=0, increment=0):
    dut.clear.value = clear
    dut.increment.value = increment
    await FallingEdge(dut.clk)


@cocotb.test()
async def saturates_and_clears(dut):
    """Counts up to all ones and stays there; clear wins, and clear with an event leaves 1."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    await cycle(dut)
    await cycle(dut, increment=1)
    assert int(dut.count.value) == 0, "counted in reset"
    dut.rst_n.value = 1

    expected = 0
    for step in range(40):
        event = int(step % 3 != 2)
        await cycle(dut, increment=event)
        expected = min(expected + event, (1 << WIDTH) - 1)
        assert int(dut.count.value) == expected, f"step {step}"

    await cycle(dut, clear=1, increment=1)
    assert int(dut.count.value) == 1
    await cycle(dut, clear=1)
    assert int(dut.count.value) == 0
    await cycle(dut, increment=1)
    await cycle(dut, clear=1, increment=0)
    assert int(dut.count.value) == 0
