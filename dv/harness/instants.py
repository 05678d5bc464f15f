"""Chips of the four-chip testbench: clocks, resets, instant-number ADC words and index checks."""

import math
import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import First, ReadOnly, RisingEdge, Timer

from harness.apb import ApbMaster
from harness.divider import DividerResponder, read_int
from harness.sysref import SysrefDriver
from model.align_model import ChipClock, Grid, capture_edge, index_key, index_of, predict_lock

CHIPS = 4
ALWAYS = -(1 << 62)
VALUE_MOD = 4096

REG = {
    "CMD": 0x008,
    "STATUS": 0x00C,
    "IRQ_STATUS": 0x010,
    "IRQ_ENABLE": 0x014,
    "CH_IRQ_STATUS": 0x018,
    "CH_IRQ_ENABLE": 0x01C,
    "ALIGN_CTRL": 0x040,
    "FRAME_LEN": 0x044,
    "MFRAME_LEN": 0x048,
    "RELEASE": 0x04C,
    "SETTLE": 0x050,
    "SEARCH_TIMEOUT": 0x054,
    "ALIGN_STATUS": 0x060,
    "SYSREF_STATUS": 0x064,
    "LOCK_COUNT": 0x068,
}
CMD_ALIGN_START = 1 << 1
CMD_ALIGN_STOP = 1 << 2
CMD_RELOCK = 1 << 3
CMD_SYSREF_ARM = 1 << 4

IRQ_LOCKED = 1
IRQ_ALIGN_ERROR = 2
IRQ_PHASE_MOVE = 3
IRQ_MARGIN = 4
IRQ_PERIOD_ERROR = 5
IRQ_GAP = 6
IRQ_CONFIG_ERROR = 7
IRQ_LOCK_LOST = 8

CH_IRQ_LOST = 3

CHECK_FIELDS = (
    "beats",
    "key_errors",
    "data_errors",
    "order_errors",
    "sof_errors",
    "unaligned",
    "idle",
    "first_tuser",
    "bad_key",
)


def bits(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class AlignStatus:
    state: int
    cause: int
    locked: int
    aligned: int
    ref_lane: int
    edge_count: int
    tries: int

    @classmethod
    def decode(cls, word):
        return cls(bits(word, 0, 4), bits(word, 4, 4), bits(word, 8, 1), bits(word, 9, 1), bits(word, 12, 3), bits(word, 16, 4), bits(word, 20, 4))


@dataclass
class SysrefStatus:
    nominal_lane: int
    resolved_lane: int
    delta: int
    margin: int
    armed: int

    @classmethod
    def decode(cls, word):
        return cls(bits(word, 0, 3), bits(word, 4, 3), signed(bits(word, 8, 2), 2), bits(word, 12, 1), bits(word, 16, 1))


class ChipPorts:
    """Flat ports of one chip, under their rsl_top names."""

    def __init__(self, dut, number):
        self._dut = dut
        self._prefix = f"c{number}_"

    def __getattr__(self, name):
        return getattr(self._dut, self._prefix + name)


class Chip:
    def __init__(self, dut, number, channels, lanes, pair_en, seed=0):
        self.dut = dut
        self.number = number
        self.channels = channels
        self.lanes = lanes
        self.pair_en = pair_en
        self.grid = Grid(lanes)
        self.ports = ChipPorts(dut, number)
        self.random = random.Random(seed * 97 + number)
        self.clock = None
        self.adc_start = [0] * channels
        self.adc_latency = [0] * channels
        self.divider_phase = [0] * channels
        self._clocks = []
        self._adc_clocks = [getattr(self.ports, f"adc_clk{channel}") for channel in range(4)]
        self.apb = ApbMaster(self.ports, self.cycle)
        self.idle_ports()

    def idle_ports(self):
        ports = self.ports
        ports.clk.value = 0
        ports.rst_n.value = 0
        for handle in self._adc_clocks:
            handle.value = 0
        ports.adc_rst_n.value = 0
        ports.sysref_phase.value = 0
        ports.sysref_early.value = 0
        ports.sysref_late.value = 0
        ports.div_reset_ack.value = 0
        ports.m_axis_tready.value = (1 << self.channels) - 1
        ports.src_phase.value = 0
        ports.src_latency.value = 0
        ports.src_hold.value = 0
        ports.src_valid_from.value = ALWAYS & ((1 << 64) - 1)
        ports.chk_enable.value = 0
        ports.chk_key.value = 0
        ports.chk_modulus.value = 1
        ports.chk_period.value = 1
        ports.chk_frame.value = 1
        ports.chk_pair.value = 0

    # Time

    def cycle(self):
        return (int(get_sim_time("fs")) - self.clock.start_fs) // self.grid.core_fs

    def edge_fs(self, edge):
        return self.clock.edge_fs(edge)

    def cycle_of(self, time_fs):
        """Core clock edge nearest to time_fs, which names the cycle that a flop output changes in."""
        return (time_fs - self.clock.start_fs + self.grid.core_fs // 2) // self.grid.core_fs

    async def at_edge(self, edge):
        """Return just after the given rising edge of the core clock."""
        now = int(get_sim_time("fs"))
        target = self.clock.edge_fs(edge)
        if target < now:
            raise AssertionError(f"chip {self.number}: edge {edge} already passed")
        if target > now:
            await Timer(target - now, "fs")
        await ReadOnly()
        await Timer(1, "fs")

    async def cycles(self, count):
        await self.at_edge(self.cycle() + count)

    # Clocks and source

    def plan_clocks(self, start_fs, core_phase_fs=None, adc_phase_fs=None, latency_fs=None, divider_phase=None):
        """Draws the chip's clock phases and ADC latencies. Returns the clock start times."""
        core_fs = self.grid.core_fs
        pick = self.random.randrange
        core_phase_fs = pick(core_fs) if core_phase_fs is None else core_phase_fs
        self.clock = ChipClock(self.grid, start_fs + core_phase_fs)
        starts = [(self.clock.start_fs, self.ports.clk)]
        for channel in range(self.channels):
            phase = pick(core_fs) if adc_phase_fs is None else adc_phase_fs[channel]
            self.adc_start[channel] = start_fs + phase
            self.adc_latency[channel] = pick(core_fs // 2) if latency_fs is None else latency_fs[channel]
            self.divider_phase[channel] = pick(self.lanes) if divider_phase is None else divider_phase[channel]
            starts.append((self.adc_start[channel], self._adc_clocks[channel]))
        self.ports.src_latency.value = self._pack(self.adc_latency, 32)
        self.ports.src_phase.value = self._pack(self.divider_phase, 4)
        self.ports.src_valid_from.value = ALWAYS & ((1 << 64) - 1)
        self.ports.src_hold.value = 0
        return starts

    def stop_clocks(self):
        for clock in self._clocks:
            clock.stop()
        self._clocks = []
        self.ports.clk.value = 0
        for handle in self._adc_clocks:
            handle.value = 0

    def start_clock(self, handle):
        clock = Clock(handle, self.grid.core_fs, unit="fs")
        clock.start(start_high=True)
        self._clocks.append(clock)

    @staticmethod
    def _pack(values, width):
        word = 0
        for index, value in enumerate(values):
            word |= (value & ((1 << width) - 1)) << (width * index)
        return word

    def hold(self, on):
        self.ports.src_hold.value = int(on)

    def pair_channels(self, pair_mode):
        if not self.pair_en:
            return 0
        return sum(3 << (2 * group) for group in range(self.channels // 2) if pair_mode >> group & 1)

    def restart(self, nominal):
        self.divider_phase = [nominal % self.lanes] * self.channels
        self.ports.src_phase.value = self._pack(self.divider_phase, 4)
        self.ports.src_valid_from.value = nominal & ((1 << 64) - 1)
        self.ports.src_hold.value = 0

    def word_lane0(self, channel, time_fs):
        """Lane 0 instant of the word that the source computes at an ADC clock edge."""
        sample = self.grid.sample_fs
        phase = self.divider_phase[channel]
        ready = time_fs - self.adc_latency[channel] - (self.lanes - 1 + phase) * sample
        return phase + (ready // self.grid.core_fs) * self.lanes

    def restart_seen_fs(self, nominal):
        """Time of the chip's ADC clock edge that takes the restart word, latest channel."""
        core_fs = self.grid.core_fs
        now = int(get_sim_time("fs"))
        latest = 0
        for channel in range(self.channels):
            start = self.adc_start[channel]
            edge = max(0, (now - start) // core_fs + 1)
            while self.word_lane0(channel, start + edge * core_fs) < nominal:
                edge += 1
            latest = max(latest, start + (edge + 1) * core_fs)
        return latest

    # Resets

    def adc_reset(self, channel, active):
        value = read_int(self.ports.adc_rst_n)
        value = value & ~(1 << channel) if active else value | (1 << channel)
        self.ports.adc_rst_n.value = value

    # Registers

    async def write(self, name, value):
        """Returns the cycle in which the write completed (PREADY high)."""
        await self.at_edge(self.cycle() + 1)
        response = await self.apb.write(REG[name] if isinstance(name, str) else name, value)
        assert not response.error, f"chip {self.number}: PSLVERR on write to {name}"
        return response.cycle

    async def read(self, name, with_cycle=False):
        await self.at_edge(self.cycle() + 1)
        response = await self.apb.read(REG[name] if isinstance(name, str) else name)
        assert not response.error, f"chip {self.number}: PSLVERR on read of {name}"
        return (response.data, response.cycle) if with_cycle else response.data

    async def configure(self, config):
        for name, value in config.registers(self.channels, self.pair_en).items():
            await self.write(name, value)

    async def align_status(self):
        return AlignStatus.decode(await self.read("ALIGN_STATUS"))

    async def sysref_status(self):
        return SysrefStatus.decode(await self.read("SYSREF_STATUS"))

    async def take_irqs(self):
        """IRQ_STATUS, cleared after reading."""
        value = await self.read("IRQ_STATUS")
        if value:
            await self.write("IRQ_STATUS", value)
        return value

    async def wait_irq(self, limit_fs):
        """Wait for irq high, at most limit_fs. True if it rose."""
        if read_int(self.ports.irq):
            return True
        await First(RisingEdge(self.ports.irq), Timer(limit_fs, "fs"))
        return bool(read_int(self.ports.irq))

    # Beat checks

    def arm_checks(self, key, period, frame, pair_mode=0):
        """key is the channel instant minus the channel index, modulo P.

        Values wrap at 4096, so the checker compares value minus index modulo gcd(4096, P),
        or gcd(4096, 2P) on merged pair ports, whose values and indexes count half samples.
        """
        self.pair_mask = self.pair_channels(pair_mode)
        self.expected_keys, moduli = [], []
        for channel in range(self.channels):
            scale = 2 if self.pair_mask >> channel & 1 else 1
            moduli.append(math.gcd(VALUE_MOD, scale * period))
            self.expected_keys.append((scale * key) % moduli[-1])
        self.ports.chk_enable.value = 0
        self.ports.chk_key.value = self._pack(self.expected_keys, 32)
        self.ports.chk_modulus.value = self._pack(moduli, 32)
        self.ports.chk_period.value = period
        self.ports.chk_frame.value = frame
        self.ports.chk_pair.value = self.pair_mask

    def enable_checks(self, on=True):
        self.ports.chk_enable.value = int(on)

    def checks(self):
        """Per-channel counters and first-beat capture of the testbench checker."""
        result = []
        ports = self.ports
        raw = {name: getattr(ports, "chk_" + name).value.to_unsigned() for name in CHECK_FIELDS}
        first_fs = read_int(ports.chk_first_fs)
        bad_fs = read_int(ports.chk_bad_fs)
        first_value = read_int(ports.chk_first_value)
        for channel in range(self.channels):
            entry = {name: bits(raw[name], 32 * channel, 32) for name in CHECK_FIELDS}
            entry["first_fs"] = bits(first_fs, 64 * channel, 64)
            entry["bad_fs"] = bits(bad_fs, 64 * channel, 64)
            entry["first_value"] = bits(first_value, 16 * channel, 16)
            result.append(entry)
        return result


class Bench:
    """The chips of rsl_chip4_tb. Chips left out of `active` keep their clocks stopped."""

    def __init__(self, dut, channels, lanes, pair_en, active=range(CHIPS), seed=0):
        self.dut = dut
        self.seed = seed
        self.random = random.Random(seed)

        # A netlist build of the testbench has chip 0 only
        present = [number for number in range(CHIPS) if hasattr(dut, f"c{number}_clk")]
        missing = sorted(set(active) - set(present))
        assert not missing, f"chips {missing} are not in this build of the testbench"
        self.chips = [Chip(dut, number, channels, lanes, pair_en, seed) for number in present]
        self.active = [self.chips[number] for number in active]
        self.grid = self.chips[0].grid

    async def power_up(self, settings=None, reset_cycles=8):
        """Stops every clock, draws new phases, restarts the clocks and resets the active chips."""
        settings = settings or {}
        for chip in self.active:
            chip.stop_clocks()
            chip.ports.rst_n.value = 0
            chip.ports.adc_rst_n.value = 0
        # Start on a whole core period so that a chip's core phase alone sets its lanes
        core_fs = self.grid.core_fs
        start_fs = (int(get_sim_time("fs")) // core_fs + 3) * core_fs
        starts = []
        for chip in self.active:
            starts += [(time, chip, handle) for time, handle in chip.plan_clocks(start_fs, **settings.get(chip.number, {}))]
        for time, chip, handle in sorted(starts, key=lambda entry: entry[0]):
            now = int(get_sim_time("fs"))
            if time > now:
                await Timer(time - now, "fs")
            chip.start_clock(handle)
        for chip in self.active:
            await chip.at_edge(chip.cycle() + 1)
            chip.ports.rst_n.value = 0
        await self.active[0].cycles(reset_cycles)
        for chip in self.active:
            await chip.at_edge(chip.cycle() + 1)
            chip.ports.adc_rst_n.value = (1 << chip.channels) - 1
            chip.ports.rst_n.value = 1


class Cases:
    """RTL-against-specification disagreements found by one test."""

    def __init__(self, test, seed, log):
        self.test = test
        self.seed = seed
        self.log = log
        self.items = []

    def check(self, condition, cycle, expected, got, section, what=""):
        if not condition:
            line = f"{self.test} seed {self.seed} cycle {cycle}: {what} expected {expected}, got {got} ({section})"
            self.items.append(line)
            self.log.error(line)
        return condition

    def equal(self, expected, got, cycle, section, what=""):
        return self.check(expected == got, cycle, expected, got, section, what)

    def finish(self):
        assert not self.items, f"{len(self.items)} disagreements, first: {self.items[0]}"


class Alignment:
    """One chip's SYSREF driver and divider responder, and the lock that the model predicts."""

    def __init__(self, chip, plan, config, cases, responder=None, log=None):
        self.chip = chip
        self.plan = plan
        self.config = config
        self.cases = cases
        self.log = log
        self.driver = SysrefDriver(chip.ports, chip.clock, plan, log)
        self.responder = DividerResponder(chip, plan, seed=chip.number, **(responder or {}))
        self.responder.restarted = self._restarted
        self.predictions = []
        self.start_fs = None
        self.pair_mode = 0

    def start(self):
        self.driver.start()
        self.responder.start()
        return self

    def stop(self):
        self.driver.stop()
        self.responder.stop()
        self.cases.equal(0, self.driver.late_writes, self.chip.cycle(), "SYSREF capture words", f"chip {self.chip.number} SYSREF words written too late by the testbench")

    @property
    def prediction(self):
        return self.predictions[-1] if self.predictions else None

    def _restarted(self, record):
        divider = capture_edge(record.rise_fs, self.chip.grid, self.plan.window, self.config.margin_side)
        prediction = predict_lock(divider, self.config, self.chip.clock)
        self.predictions.append(prediction)
        self.chip.arm_checks(index_key(prediction.reference, self.config.period), self.config.period, self.config.frame, self.pair_mode)
        cocotb.start_soon(self._enable_later())

    async def _enable_later(self):
        await self.chip.cycles(2)
        self.chip.enable_checks(True)

    async def begin(self, irq_enable=(1 << IRQ_LOCKED) | (1 << IRQ_ALIGN_ERROR), command=CMD_ALIGN_START):
        """Configure and send the command. command_cycle is the command cycle t."""
        chip = self.chip
        self.pair_mode = self.config.pair_mode if chip.pair_en else 0
        chip.enable_checks(False)
        await chip.configure(self.config)
        await chip.write("IRQ_ENABLE", irq_enable)
        await chip.write("IRQ_STATUS", (1 << 9) - 1)
        self.command_cycle = await chip.write("CMD", command) + 1
        self.start_fs = int(get_sim_time("fs"))

    async def wait_lock(self, periods):
        """Wait for irq. Returns (IRQ_STATUS, time the irq rose or None)."""
        limit = periods * self.plan.period_fs
        rose = await self.chip.wait_irq(limit)
        when = int(get_sim_time("fs")) if rose else None
        return await self.chip.take_irqs(), when

    def search_edges(self):
        """Captured edges that SEARCH sees, from the first one after the start command."""
        guard = 4 * self.chip.grid.core_fs
        return [edge for edge in self.plan.edges(self.config.margin_side) if edge.rise_fs > self.start_fs + guard]

    def check_head(self, channels=None):
        """First beat of every enabled channel against the prediction."""
        chip, prediction, config = self.chip, self.prediction, self.config
        for channel, entry in enumerate(chip.checks()):
            if channels is not None and channel not in channels:
                continue
            pair = bool(self.pair_mode >> (channel // 2) & 1)
            second = pair and channel % 2 == 1
            if pair:
                lane0 = 2 * prediction.head_lane0 + (chip.lanes if second else 0)
            else:
                lane0 = prediction.head_lane0
            index = index_of(prediction.head_lane0, prediction.reference, config.period, pair, second, chip.lanes)
            lane = prediction.start_lane * (2 if pair else 1)
            user = entry["first_tuser"]
            where = f"chip {chip.number} ch {channel}"
            self.cases.equal(chip.edge_fs(prediction.tvalid_edge), entry["first_fs"], prediction.tvalid_edge, "Latency", f"{where} head beat time (fs)")
            self.cases.equal(lane0 % VALUE_MOD, entry["first_value"], prediction.tvalid_edge, "Alignment, START", f"{where} head beat lane 0 instant")
            self.cases.equal(index, bits(user, 0, 25), prediction.tvalid_edge, "Time, frames and indexes", f"{where} head INDEX")
            self.cases.equal(1, bits(user, 29, 1), prediction.tvalid_edge, "Ingress", f"{where} head SOF")
            self.cases.equal(lane, bits(user, 25, 4), prediction.tvalid_edge, "Ingress", f"{where} head LANE")

    def check_stream(self, channels=None, beats_min=1, aligned=True, idle=True):
        chip = self.chip
        cycle = chip.cycle()
        for channel, entry in enumerate(chip.checks()):
            if channels is not None and channel not in channels:
                continue
            where = f"chip {chip.number} ch {channel}"
            self.cases.check(entry["beats"] >= beats_min, cycle, f">= {beats_min}", entry["beats"], "Output stream", f"{where} beats")
            if entry["key_errors"]:
                bad_cycle = (entry["bad_fs"] - chip.clock.start_fs) // chip.grid.core_fs
                self.cases.equal(chip.expected_keys[channel], entry["bad_key"], bad_cycle, "Deterministic index", f"{where} instant minus index ({entry['key_errors']} beats)")
            self.cases.equal(0, entry["data_errors"], cycle, "Number formats", f"{where} beats with wrong lane values")
            self.cases.equal(0, entry["order_errors"], cycle, "Between lock events", f"{where} beats out of order")
            self.cases.equal(0, entry["sof_errors"], cycle, "Data frame markers", f"{where} wrong SOF or LANE")
            if aligned:
                self.cases.equal(0, entry["unaligned"], cycle, "Output stream", f"{where} beats without ALIGN")
            if idle:
                self.cases.equal(0, entry["idle"], cycle, "Output stream", f"{where} cycles without TVALID after release")

