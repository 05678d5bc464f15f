"""Periodic SYSREF and the divider reset answer for calibration runs played by AnalogDrive."""

import cocotb
from cocotb.triggers import RisingEdge, Timer

from model import rsl_model as rm

ALIGN_LOCKED = 6
ALIGN_ERROR = 7


class SysrefDivider:
    """Drives every SYSREF capture copy alike and answers div_reset_req.

    SYSREF rises at local samples phase + jP and stays high for high samples, so no edge carries a
    margin flag. On a request adc_valid drops on every channel, the dividers restart on the next
    edge and the restart word, with the edge sample in lane 0, reaches the pins restart_cycles
    after the cycle that holds the edge. The words in between are played with adc_valid low, so
    the tone runs on across the reset.
    """

    def __init__(self, env, period, phase=37, high=64, restart_cycles=2, ack_cycles=4, release_cycles=2):
        self.env = env
        self.dut = env.dut
        self.period = period
        self.phase = phase
        self.high = high
        self.restart_cycles = restart_cycles
        self.ack_cycles = ack_cycles
        self.release_cycles = release_cycles
        self.lanes = env.num_lanes
        self.restarts = []
        self.tasks = []

    def start(self):
        self.tasks = [cocotb.start_soon(self._sysref()), cocotb.start_soon(self._divider())]

    def stop(self):
        for task in self.tasks:
            if not task.done():
                task.cancel()

    def word(self, cycle):
        """SYSREF level of each sample of a cycle, as a capture word."""
        bits = 0
        for k in range(self.lanes):
            if (cycle * self.lanes + k - self.phase) % self.period < self.high:
                bits |= 1 << k
        return bits

    def next_edge(self, cycle):
        """First cycle at or after the given one whose word holds a rising edge, and the edge lane."""
        sample = cycle * self.lanes
        offset = (self.phase - sample) % self.period
        edge = sample + offset
        return edge // self.lanes, edge % self.lanes

    async def _sysref(self):
        # Wake only in the cycles whose word differs from the one before
        dut, env = self.dut, self.env
        cycle, current = env.cycle() + 1, None
        while True:
            value = self.word(cycle)
            if value == current:
                cycle += 1
                continue
            await env.until(cycle)
            dut.sysref_phase.value = value
            dut.sysref_early.value = value
            dut.sysref_late.value = value
            current = value
            cycle += 1

    async def _divider(self):
        dut, env = self.dut, self.env
        ones = (1 << env.num_ch) - 1
        while True:
            await RisingEdge(dut.div_reset_req)
            request = env.cycle()
            dut.adc_valid.value = 0
            edge_cycle, lane = self.next_edge(request)
            await env.until(edge_cycle + self.restart_cycles)
            dut.adc_valid.value = ones
            self.restarts.append((request, edge_cycle, lane))
            await Timer(self.ack_cycles * env.period + 313, "ps")
            dut.div_reset_ack.value = 1
            while int(dut.div_reset_req.value):
                await RisingEdge(dut.clk)
            await Timer(self.release_cycles * env.period + 313, "ps")
            dut.div_reset_ack.value = 0


async def align(env, channels_enabled, limit=16):
    """ALIGN_START with the given CH_ENABLE and the default N, m and policy, then wait for LOCKED.

    Returns the SysrefDivider, which keeps SYSREF running. Fails on ERROR or after limit periods.
    """
    ctrl = await env.read(rm.REG_ALIGN_CTRL)
    ctrl = (ctrl & ~(0xF << 16)) | (channels_enabled << 16)
    await env.write(rm.REG_ALIGN_CTRL, ctrl)
    period = ((await env.read(rm.REG_MFRAME_LEN)) & 0xFFFFFF) + 1
    analog = SysrefDivider(env, period)
    analog.start()
    await env.command(rm.CMD_ALIGN_START)
    start = env.cycle()
    while True:
        await env.cycles(256)
        status = await env.read(rm.REG_ALIGN_STATUS)
        state, cause = status & 0xF, (status >> 4) & 0xF
        if state == ALIGN_LOCKED:
            return analog
        if state == ALIGN_ERROR:
            raise AssertionError(f"alignment ended in ERROR with cause {cause} after {env.cycle() - start} cycles")
        if env.cycle() - start > limit * period // env.num_lanes:
            raise AssertionError(f"alignment not locked after {env.cycle() - start} cycles, ALIGN_STATUS 0x{status:08X}")
