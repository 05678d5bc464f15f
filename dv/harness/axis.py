"""Monitor of the AXI4-Stream ports with random or scripted TREADY."""

import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge


class AxisMonitor:
    def __init__(self, dut, num_ch, num_lanes, cycle_of, seed=0):
        self.dut = dut
        self.num_ch = num_ch
        self.num_lanes = num_lanes
        self.cycle_of = cycle_of
        self.rng = np.random.default_rng(seed)
        self.ready = [1.0] * num_ch  # probability of TREADY high, or a function of the cycle
        self.beats = [dict() for _ in range(num_ch)]  # cycle -> (tdata, tuser) while TVALID is high
        self.ready_log = {}  # cycle -> TREADY vector
        self.data_width = 16 * num_lanes
        self.ready_bits = 0
        dut.m_axis_tready.value = 0

    def set_ready(self, channel, mode):
        """mode is a probability, or a function of the cycle that returns 0 or 1."""
        self.ready[channel] = mode

    def clear(self):
        for beats in self.beats:
            beats.clear()
        self.ready_log.clear()

    def tready(self, channel, cycle):
        return (self.ready_log.get(cycle, 0) >> channel) & 1

    def _draw(self, cycle):
        bits = 0
        for channel, mode in enumerate(self.ready):
            if callable(mode):
                high = mode(cycle)
            elif mode >= 1.0:
                high = True
            elif mode <= 0.0:
                high = False
            else:
                high = self.rng.random() < mode
            bits |= int(bool(high)) << channel
        return bits

    async def run(self):
        dut = self.dut
        data_mask = (1 << self.data_width) - 1
        while True:
            await RisingEdge(dut.clk)
            cycle = self.cycle_of()
            bits = self._draw(cycle)
            if bits != self.ready_bits:
                dut.m_axis_tready.value = bits
                self.ready_bits = bits
            self.ready_log[cycle] = bits

            await ReadOnly()
            valid = int(dut.m_axis_tvalid.value)
            if valid:
                tdata = int(dut.m_axis_tdata.value)
                tuser = int(dut.m_axis_tuser.value)
                for channel in range(self.num_ch):
                    if (valid >> channel) & 1:
                        self.beats[channel][cycle] = (
                            (tdata >> (self.data_width * channel)) & data_mask,
                            (tuser >> (32 * channel)) & 0xFFFFFFFF,
                        )

    def valid_cycles(self, channel, first=None, last=None):
        cycles = sorted(self.beats[channel])
        return [c for c in cycles if (first is None or c >= first) and (last is None or c <= last)]

    def taken(self, channel, first=None, last=None):
        """Beats accepted by the sink, as (cycle, tdata, tuser)."""
        return [
            (cycle, *self.beats[channel][cycle])
            for cycle in self.valid_cycles(channel, first, last)
            if self.tready(channel, cycle)
        ]
