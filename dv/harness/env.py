"""Clocks, resets and common setup of rsl_top."""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from harness.adc import AdcSource
from harness.apb import ApbMaster
from harness.axis import AxisMonitor
from model import rsl_model as rm
from model.analog import TiAdc

PERIOD = 1740  # ps, 575 MHz rounded to an even number of picoseconds


class Env:
    def __init__(self, dut, seed=1, analog=None):
        self.dut = dut
        self.seed = seed
        self.num_ch = len(dut.adc_rst_n)
        self.num_lanes = len(dut.adc_ovr) // self.num_ch
        self.build = os.environ.get("RSL_BUILD") or ("large" if self.num_ch == 4 else "small")
        expected = rm.BUILDS[self.build]
        assert (self.num_ch, self.num_lanes) == (expected["NUM_CH"], expected["NUM_LANES"]), "ports do not match the build"
        self.pair_en = expected["PAIR_EN"]
        self.num_groups = self.num_ch // 2
        self.rng = np.random.default_rng(seed)
        self.period = PERIOD
        self.origin = None
        self.zero = 0
        self.frame_origin = 0
        self.frame_len = rm.DEFAULT_FRAME
        self.reset_windows = []
        self.trim_loads = []
        self.trim_ack_bits = 0
        self.trim_ack_delay = 5

        if analog is None:
            analog = [
                TiAdc(self.num_lanes, 575e6 * self.num_lanes, instant_mode=True, instant_base=int(self.rng.integers(0, 4096)))
                for _ in range(self.num_ch)
            ]
        self.analog = analog
        self.adc = AdcSource(dut, self.num_ch, self.num_lanes, PERIOD, self._supply, seed=seed)
        self.monitor = AxisMonitor(dut, self.num_ch, self.num_lanes, self.cycle, seed=seed + 1)
        self.apb = ApbMaster(dut, self.cycle)

        dut.rst_n.value = 0
        dut.sysref_phase.value = 0
        dut.sysref_early.value = 0
        dut.sysref_late.value = 0
        dut.div_reset_ack.value = 0
        dut.trim_ack.value = 0

    def _supply(self, channel, count):
        return self.analog[channel].words(count)

    # Time

    def cycle(self):
        """Index of the current core cycle, counted from the first clock edge."""
        return (int(get_sim_time("ps")) - self.origin) // self.period

    def local(self, cycle):
        return cycle - self.zero

    def edge_time(self, cycle):
        return self.origin + cycle * self.period

    async def until(self, cycle):
        """Return right after the clock edge that starts the given cycle."""
        now = int(get_sim_time("ps"))
        target = self.edge_time(cycle)
        if target <= now:
            raise AssertionError(f"cycle {cycle} already started")
        if target - now > self.period:
            await Timer(target - now - self.period // 2, "ps")
        await RisingEdge(self.dut.clk)
        assert self.cycle() == cycle

    async def cycles(self, count):
        if count > 0:
            await self.until(self.cycle() + count)

    def boundaries(self, first, last):
        """Cycles from first to last that hold a local frame boundary."""
        result = []
        m = max(0, ((first - self.frame_origin) * self.num_lanes) // self.frame_len - 1)
        while True:
            cycle = self.frame_origin + (m * self.frame_len) // self.num_lanes
            if cycle > last:
                return result
            if cycle >= first:
                result.append(cycle)
            m += 1

    def next_boundary(self, after):
        return self.boundaries(after + 1, after + self.frame_len)[0]

    # Start and resets

    async def start(self, adc_released=True, reset_cycles=8):
        dut = self.dut
        self.clock = Clock(dut.clk, PERIOD, "ps")
        self.clock.start(start_high=False)
        await RisingEdge(dut.clk)
        self.origin = int(get_sim_time("ps"))
        cocotb.start_soon(self.adc.run())
        cocotb.start_soon(self.monitor.run())
        cocotb.start_soon(self._trim_dac())
        self.adc.set_reset_all(adc_released)
        await self.reset_core(reset_cycles)

    async def reset_core(self, cycles=8):
        """Hold rst_n low for a number of cycles and check the outputs stay quiet meanwhile."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        first = self.cycle()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if self.cycle() > first:
                assert int(dut.pready.value) == 0, "PREADY high during core reset"
                assert int(dut.div_reset_req.value) == 0, "div_reset_req high during core reset"
                assert int(dut.trim_load.value) == 0, "trim_load high during core reset"
                assert int(dut.m_axis_tvalid.value) == 0, "TVALID high during core reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.zero = self.cycle()
        self.frame_origin = self.zero
        self.frame_len = rm.DEFAULT_FRAME
        self.reset_windows.append((first + 1, self.zero))

    async def _trim_dac(self):
        dut = self.dut
        previous = 0
        while True:
            await dut.trim_load.value_change
            current = int(dut.trim_load.value)
            rising = current & ~previous
            falling = previous & ~current
            previous = current
            if rising:
                codes = int(dut.trim_code.value)
                for channel in range(self.num_ch):
                    if (rising >> channel) & 1:
                        lanes = [(codes >> (8 * (self.num_lanes * channel + k))) & 0xFF for k in range(self.num_lanes)]
                        self.trim_loads.append((self.cycle(), channel, lanes))
                cocotb.start_soon(self._trim_ack(rising, 1))
            if falling:
                cocotb.start_soon(self._trim_ack(falling, 0))

    async def _trim_ack(self, channels, level):
        await Timer(self.trim_ack_delay * PERIOD + 313, "ps")
        if level:
            self.trim_ack_bits |= channels
        else:
            self.trim_ack_bits &= ~channels
        self.dut.trim_ack.value = self.trim_ack_bits

    # Registers

    async def read(self, addr, expect_error=False):
        response = await self.apb.read(addr)
        assert response.error == expect_error, f"read 0x{addr:04X}: PSLVERR {int(response.error)}, expected {int(expect_error)}"
        return response.data

    async def write(self, addr, data, strb=0xF, expect_error=False):
        response = await self.apb.write(addr, data, strb)
        assert response.error == expect_error, f"write 0x{addr:04X}: PSLVERR {int(response.error)}, expected {int(expect_error)}"
        return response

    async def write_in(self, cycle, addr, data, strb=0xF):
        """Write so that the access phase, with PREADY high, falls in the given cycle."""
        await self.until(cycle - 1)
        response = await self.write(addr, data, strb)
        assert response.cycle == cycle, f"write to 0x{addr:04X} completed in cycle {response.cycle}, not {cycle}"
        return response

    async def command(self, bits):
        response = await self.write(rm.REG_CMD, bits)
        if bits & rm.CMD_ALIGN_STOP:
            self.frame_origin = response.cycle + 2
        return response

    async def align_stop(self, frame_len, mframe_len, ch_enable=None):
        """Apply F, P and CH_ENABLE to free mode and restart the local frame phase."""
        ctrl = await self.read(rm.REG_ALIGN_CTRL)
        if ch_enable is not None:
            ctrl = (ctrl & ~(0xF << 16)) | (ch_enable << 16)
            await self.write(rm.REG_ALIGN_CTRL, ctrl)
        await self.write(rm.REG_FRAME_LEN, frame_len - 1)
        await self.write(rm.REG_MFRAME_LEN, mframe_len - 1)
        response = await self.command(rm.CMD_ALIGN_STOP)
        self.frame_len = frame_len
        return response

    async def commit(self):
        """CMD.COMMIT, returns the boundary cycle in which the copy is expected."""
        response = await self.command(rm.CMD_COMMIT)
        return self.next_boundary(response.cycle)
