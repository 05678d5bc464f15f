"""Analog drive with SYSREF and the divider reset, for pair-mode runs of rsl_top."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from harness.analog_drive import AnalogDrive
from model import align_model as am
from model import rsl_model as rm

# Spacing of asynchronous inputs from the clock edges
OFF_EDGE_PS = 313


class PairDrive(AnalogDrive):
    """AnalogDrive with a periodic SYSREF and an analog block that answers div_reset_req.

    SYSREF rises every period samples from sample origin and stays high for half a period. The
    early and late copies equal the nominal word, so no edge carries a margin flag. On a request
    the block holds adc_valid low from the next cycle and resets the dividers on the first edge at
    or after lane 0 of the request's first cycle. The restart word holds the nominal edge sample in
    lane 0 and is put on the port restart_delay cycles after the cycle of that sample. From then
    on the second channel of every group whose afe_pair_mode is high samples the first channel's
    input half a sample late.
    """

    def __init__(self, env, channels, period=rm.DEFAULT_MFRAME, restart_delay=2, ack_cycles=8, release_cycles=2, **kwargs):
        super().__init__(env, channels, **kwargs)
        self.period = period
        self.restart_delay = restart_delay
        self.ack_cycles = ack_cycles
        self.release_cycles = release_cycles
        self.origin = None
        self.restart = None
        self.resets = []  # dicts: request, nominal, restart, ack, fall, pair
        self.pair_changes = []  # (cycle, div_reset_req, afe_pair_mode)
        self.pair_select = 0
        self.own_tones = [list(adc.tones) for adc in channels]

    # Start

    async def start(self, adc_reset_cycles=4, core_reset_cycles=8):
        await super().start(adc_reset_cycles, core_reset_cycles)
        self.tasks += [cocotb.start_soon(self._divider()), cocotb.start_soon(self._watch_pair())]

    def start_sysref(self, first_cycle, lane=0):
        """Periodic SYSREF whose first rising edge is at the given lane of the given cycle."""
        self.origin = first_cycle * self.num_lanes + lane
        self.tasks.append(cocotb.start_soon(self._sysref()))

    def level(self, sample):
        if self.origin is None or sample < self.origin:
            return 0
        return int((sample - self.origin) % self.period < self.period // 2)

    def word(self, cycle):
        lanes = self.num_lanes
        return sum(self.level(cycle * lanes + k) << k for k in range(lanes))

    def edge_at_or_after(self, sample):
        """First rising edge at or after a sample."""
        count = max(0, -(-(sample - self.origin) // self.period))
        return self.origin + count * self.period

    async def _sysref(self):
        dut, env, lanes = self.dut, self.env, self.num_lanes
        half = self.period // 2
        last = 0
        rise = self.origin
        while True:
            # Only cycles that hold an edge, and the cycles after them, can change the word
            changes = sorted({rise // lanes, rise // lanes + 1, (rise + half) // lanes, (rise + half) // lanes + 1})
            for cycle in changes:
                value = self.word(cycle)
                if value == last:
                    continue
                if cycle > env.cycle():
                    await env.until(cycle)
                dut.sysref_phase.value = value
                dut.sysref_early.value = value
                dut.sysref_late.value = value
                last = value
            rise += self.period

    # Divider reset

    async def _watch_pair(self):
        dut = self.dut
        while True:
            await dut.afe_pair_mode.value_change
            self.pair_changes.append((self.env.cycle(), int(dut.div_reset_req.value), int(dut.afe_pair_mode.value)))

    async def _divider(self):
        dut, env, lanes = self.dut, self.env, self.num_lanes
        while True:
            if not int(dut.div_reset_req.value):
                await RisingEdge(dut.div_reset_req)
            request = env.cycle()
            record = {"request": request, "nominal": None, "restart": None, "ack": None, "fall": None, "pair": None}
            self.resets.append(record)
            if self.origin is None:
                await FallingEdge(dut.div_reset_req)
                record["fall"] = env.cycle()
                continue

            nominal = self.edge_at_or_after(request * lanes)
            restart = max(nominal // lanes + self.restart_delay, request + 2)
            record["nominal"] = nominal
            self.restart = {"hold": request + 1, "cycle": restart, "nominal": nominal, "record": record}

            # A request that falls before the edge resets nothing
            while env.cycle() < nominal // lanes and int(dut.div_reset_req.value):
                await env.cycles(1)
            if not int(dut.div_reset_req.value):
                self.restart = None
                record["fall"] = env.cycle()
                record["nominal"] = None
                continue

            while record["restart"] is None:
                await env.cycles(1)
            await Timer(self.ack_cycles * env.period + OFF_EDGE_PS, "ps")
            if int(dut.div_reset_req.value):
                dut.div_reset_ack.value = 1
                record["ack"] = env.cycle()
                await FallingEdge(dut.div_reset_req)
            record["fall"] = env.cycle()
            await Timer(self.release_cycles * env.period + OFF_EDGE_PS, "ps")
            dut.div_reset_ack.value = 0

    def _restart_words(self, restart):
        """Renumber the channel samples so that the next word holds the nominal edge sample in lane 0."""
        record = restart["record"]
        self.pair_select = int(self.dut.afe_pair_mode.value)
        record["pair"] = self.pair_select
        word = self.next_word
        rate = self.channels[0].sample_rate
        for c, adc in enumerate(self.channels):
            adc.first_sample = restart["nominal"] - word * self.num_lanes
            paired = self.pair_select >> (c // 2) & 1 and c % 2
            adc.delay = 0.5 / rate if paired else 0.0
            adc.tones = self.own_tones[c - 1] if paired else self.own_tones[c]
        self.recompute()

    # Valid gap of a divider reset

    def _divider_restart(self, cycle):
        restart = self.restart
        if restart is None or cycle < restart["hold"]:
            return False
        if cycle < restart["cycle"]:
            return True
        self._restart_words(restart)
        restart["record"]["restart"] = cycle
        self.restart = None
        return False

    # Merged stream

    def merged(self, group):
        """Captured beats of a pair as (cycles, merged samples[n, 2L], index of port 2g, index of port 2g+1).

        Port 2g carries merged samples 0..L-1 of each 2L-sample group and port 2g+1 the rest.
        """
        low_cycles, low, low_user = self.beats(2 * group)
        high_cycles, high, high_user = self.beats(2 * group + 1)
        common, first, second = np.intersect1d(low_cycles, high_cycles, return_indices=True)
        samples = np.concatenate([low[first], high[second]], axis=1)
        return common, samples, low_user[first] & rm.TUSER_INDEX_MASK, high_user[second] & rm.TUSER_INDEX_MASK


def align_registers(config, num_ch, pair_en):
    """Alignment registers of a configuration, by address."""
    names = {
        "ALIGN_CTRL": rm.REG_ALIGN_CTRL,
        "FRAME_LEN": rm.REG_FRAME_LEN,
        "MFRAME_LEN": rm.REG_MFRAME_LEN,
        "RELEASE": rm.REG_RELEASE,
        "SETTLE": rm.REG_SETTLE,
        "SEARCH_TIMEOUT": rm.REG_SEARCH_TIMEOUT,
    }
    return {names[name]: value for name, value in config.registers(num_ch, pair_en).items()}


async def align(env, drive, config, limit_periods=8):
    """Write the alignment registers, send ALIGN_START and wait for LOCKED. Returns the command cycle."""
    for addr, value in align_registers(config, env.num_ch, env.pair_en).items():
        await env.write(addr, value)
    await env.write(rm.REG_IRQ_STATUS, (1 << 9) - 1)
    response = await env.command(rm.CMD_ALIGN_START)
    command = response.cycle + 1
    limit = command + limit_periods * config.period // env.num_lanes
    while env.cycle() < limit:
        await env.cycles(256)
        status = await env.read(rm.REG_ALIGN_STATUS)
        if status & 0xF == am.LOCKED:
            return command
        if status & 0xF == am.ERROR:
            raise AssertionError(f"alignment ended in ERROR, ALIGN_STATUS 0x{status:08X}, divider resets {drive.resets}")
    raise AssertionError(f"no lock within {limit_periods} SYSREF periods, ALIGN_STATUS 0x{status:08X}, divider resets {drive.resets}")
