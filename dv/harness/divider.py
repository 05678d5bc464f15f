"""Analog divider reset responder of one chip."""

import random
from dataclasses import dataclass

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer

from model.align_model import ceil_div


def read_int(handle):
    """Integer value of a port, one bit or many."""
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


@dataclass
class DividerReset:
    request_fs: int
    rise_fs: int = None
    nominal: int = None
    restart_fs: int = None
    ack_fs: int = None
    release_fs: int = None
    hold_fs: int = None
    unhold_fs: int = None
    aborted: bool = False


class DividerResponder:
    """Resets the chip's dividers on the first SYSREF edge after it sees the request.

    adc_valid drops within hold_cycles ADC cycles of the request and comes back with the
    restart word, whose lane 0 is the nominal edge sample. The acknowledge follows the
    restart word after ack_cycles core cycles (None never acknowledges) and falls
    release_cycles after the request falls. A request that falls before its divider edge
    leaves adc_valid low for dropped_hold_cycles more core cycles.
    """

    def __init__(self, chip, plan, ack_cycles=8, hold_cycles=1, detect_fs=0, release_cycles=2, dropped_hold_cycles=0, seed=0):
        self.chip = chip
        self.plan = plan
        self.ack_cycles = ack_cycles
        self.hold_cycles = hold_cycles
        self.detect_fs = detect_fs
        self.release_cycles = release_cycles
        self.dropped_hold_cycles = dropped_hold_cycles
        self.random = random.Random(seed)
        self.resets = []
        self.task = None
        self.restarted = None
        self.holds = 0
        self.unhold_task = None

    @property
    def requests(self):
        return len(self.resets)

    def done(self):
        return [reset for reset in self.resets if reset.nominal is not None]

    def start(self):
        self.chip.ports.div_reset_ack.value = 0
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None
        if self.unhold_task is not None:
            self.unhold_task.cancel()
            self.unhold_task = None

    def _request_high(self):
        return bool(read_int(self.chip.ports.div_reset_req))

    async def _until(self, time_fs):
        """Wait until time_fs or the request falls. True if the request is still high."""
        now = int(get_sim_time("fs"))
        if time_fs > now:
            await First(Timer(time_fs - now, "fs"), FallingEdge(self.chip.ports.div_reset_req))
        return self._request_high()

    def _hold(self, record):
        self.holds += 1
        record.hold_fs = int(get_sim_time("fs"))
        self.chip.hold(True)

    def _drop(self, record):
        """End the hold of a request that fell before its divider edge."""
        record.aborted = True
        record.release_fs = int(get_sim_time("fs"))
        if not self.dropped_hold_cycles:
            record.unhold_fs = record.release_fs
            self.chip.hold(False)
            return
        holds = self.holds

        async def unhold():
            await Timer(self.dropped_hold_cycles * self.chip.grid.core_fs, "fs")

            # A newer request that holds adc_valid keeps it low
            if self.holds == holds:
                record.unhold_fs = int(get_sim_time("fs"))
                self.chip.hold(False)

        self.unhold_task = cocotb.start_soon(unhold())

    def _ack_fs(self, number, record):
        """Time at which the acknowledge of request number rises."""
        core_fs = self.chip.grid.core_fs
        return record.restart_fs + self.ack_cycles * core_fs + self.random.randrange(core_fs)

    def _ack_low_fs(self, number, record):
        """Time at which the acknowledge of request number falls, its request having fallen."""
        core_fs = self.chip.grid.core_fs
        return record.release_fs + self.release_cycles * core_fs + self.random.randrange(core_fs)

    async def _run(self):
        chip = self.chip
        core_fs = chip.grid.core_fs
        while True:
            if not self._request_high():
                await RisingEdge(chip.ports.div_reset_req)
            record = DividerReset(int(get_sim_time("fs")))
            number = len(self.resets)
            self.resets.append(record)

            # Valid drops within a few ADC cycles
            if not await self._until(record.request_fs + self.hold_cycles * core_fs):
                record.aborted = True
                continue
            self._hold(record)

            # Divider edge
            seen = record.request_fs + self.detect_fs
            rise = self.plan.first_rise_after(seen)
            while rise is None:
                await First(self.plan.changed.wait(), FallingEdge(chip.ports.div_reset_req))
                if not self._request_high():
                    break
                rise = self.plan.first_rise_after(seen)
            if rise is None:
                self._drop(record)
                continue
            nominal = ceil_div(rise, chip.grid.sample_fs)
            if not await self._until(nominal * chip.grid.sample_fs):
                self._drop(record)
                continue
            record.rise_fs = rise
            record.nominal = nominal
            chip.restart(nominal)
            record.unhold_fs = int(get_sim_time("fs"))
            record.restart_fs = chip.restart_seen_fs(nominal)
            if self.restarted is not None:
                self.restarted(record)

            # Acknowledge
            if self.ack_cycles is None:
                if self._request_high():
                    await FallingEdge(chip.ports.div_reset_req)
                record.release_fs = int(get_sim_time("fs"))
                continue
            if await self._until(self._ack_fs(number, record)):
                chip.ports.div_reset_ack.value = 1
                record.ack_fs = int(get_sim_time("fs"))
                await FallingEdge(chip.ports.div_reset_req)
                record.release_fs = int(get_sim_time("fs"))
                await Timer(self._ack_low_fs(number, record) - record.release_fs, "fs")
                chip.ports.div_reset_ack.value = 0
            else:
                record.release_fs = int(get_sim_time("fs"))
