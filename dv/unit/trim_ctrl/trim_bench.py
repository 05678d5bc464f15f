"""Clock, trim DAC model and cycle monitor for the trim controller testbench."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from trim_model import CENTER, TrimModel, is_boundary

STEP_W = 5
TRIM_W = 8
SYNC_CYCLES = 3


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, count, width):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


class Dac:
    """Trim DAC of one channel. ack_delay counts cycles from the first cycle
    with trim_load high to ack rising (None: never), hold from trim_load low,
    or from a late ack, to ack falling."""

    def __init__(self):
        self.ack_delay = 2
        self.hold = 1
        self.ack = 0
        self.codes = None
        self.rise_at = None
        self.fall_at = None
        self.rose_clock = None
        self.load_clock = None

    def busy(self):
        return self.ack or self.rise_at is not None


class Bench:
    def __init__(self, dut, frame_len=None):
        self.dut = dut
        self.lanes = int(dut.NUM_LANES.value)
        self.frame_len = frame_len or 3 * self.lanes + 1
        self.model = TrimModel(self.lanes)
        self.dacs = [Dac(), Dac()]
        self.clock = 0
        self.cycle = -1
        self.loads = []
        self.events = {"applied": [], "range": [], "timeout": []}
        self.high_cycles = [0, 0]
        self.load_lengths = []
        self.acknowledged = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.update.value = 0
        dut.update_ch.value = 0
        dut.pair_mode.value = 0
        dut.step.value = 0
        dut.cal_enable.value = 0
        dut.trim_center.value = CENTER
        dut.trim_min.value = 0
        dut.trim_max.value = 255
        dut.ack_timeout.value = 1
        dut.manual_code.value = pack([CENTER] * (2 * self.lanes), TRIM_W)
        dut.commit_applied.value = 0
        dut.frame_len.value = self.frame_len
        dut.ahead_hold.value = 0
        dut.trim_ack.value = 0
        cocotb.start_soon(self._drive())
        cocotb.start_soon(self._monitor())
        await self.reset(3)

    async def reset(self, cycles):
        """Holds rst_n low for `cycles` cycles; returns as the first cycle after reset starts."""
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()

    def config(self, center=CENTER, low=0, high=255, ack_timeout=1):
        self.dut.trim_center.value = center
        self.dut.trim_min.value = low
        self.dut.trim_max.value = high
        self.dut.ack_timeout.value = ack_timeout
        self.model.low, self.model.high = low, high

    # Per-cycle processes

    async def _drive(self):
        """Acknowledge changes, applied just after the rising edge that starts a cycle."""
        while True:
            await RisingEdge(self.dut.clk)
            now = self.clock + 1
            value = 0
            for ch, dac in enumerate(self.dacs):
                if dac.rise_at is not None and now >= dac.rise_at:
                    dac.ack, dac.rise_at, dac.rose_clock = 1, None, now
                elif dac.fall_at is not None and now >= dac.fall_at:
                    dac.ack, dac.fall_at = 0, None
                value |= dac.ack << ch
            self.dut.trim_ack.value = value

    async def _monitor(self):
        dut = self.dut
        previous_load = [0, 0]
        previous_codes = None
        while True:
            await FallingEdge(dut.clk)
            self.clock += 1
            load = int(dut.trim_load.value)
            if not int(dut.rst_n.value):
                # The first edge with rst_n low clears the registers
                assert load == 0 or self.cycle >= 0, "trim_load high during reset"
                self.cycle = -1
                previous_load = [0, 0]
                previous_codes = None
                continue
            self.cycle += 1
            cycle = self.cycle
            boundary = is_boundary(cycle, self.lanes, self.frame_len)
            assert int(dut.frame_boundary.value) == boundary, f"frame counter disagrees at cycle {cycle}"

            codes = unpack(int(dut.trim_code.value), 2 * self.lanes, TRIM_W)
            for name, signal in (("applied", dut.applied), ("range", dut.evt_range), ("timeout", dut.evt_timeout)):
                if int(signal.value):
                    self.events[name].append(cycle)

            for ch, dac in enumerate(self.dacs):
                high = load >> ch & 1
                channel_codes = codes[ch * self.lanes:(ch + 1) * self.lanes]
                if high and not previous_load[ch]:
                    assert boundary, f"trim_load[{ch}] rose in cycle {cycle}, not a frame boundary"
                    earlier = previous_codes[ch * self.lanes:(ch + 1) * self.lanes] if previous_codes else None
                    assert channel_codes == earlier, f"trim_code[{ch}] not on the bus in the cycle before the load rose in cycle {cycle}"
                    assert not dac.ack, f"trim_load[{ch}] rose in cycle {cycle} with the acknowledge high"
                    self.loads.append((cycle, ch, channel_codes))
                    self.high_cycles[ch] = 0
                    dac.codes = channel_codes
                    dac.load_clock = self.clock
                    if dac.ack_delay is not None:
                        dac.rise_at = self.clock + dac.ack_delay
                if high:
                    self.high_cycles[ch] += 1
                    assert channel_codes == dac.codes, f"trim_code[{ch}] changed while trim_load was high"
                elif previous_load[ch]:
                    self.load_lengths.append((ch, self.high_cycles[ch]))
                    # The acknowledge crosses two synchronizer flops, so a load it
                    # ends falls three cycles after the cycle in which it rose.
                    rose = dac.rose_clock
                    if rose is not None and dac.load_clock <= rose <= self.clock - SYNC_CYCLES:
                        assert self.clock - rose == SYNC_CYCLES, f"trim_load[{ch}] fell {self.clock - rose} cycles after the acknowledge"
                        self.model.acknowledged(ch, dac.codes)
                        self.acknowledged.append((cycle, ch, dac.codes))
                if not high and dac.busy() and dac.fall_at is None:
                    dac.fall_at = (dac.rise_at or self.clock) + dac.hold
                previous_load[ch] = high
            previous_codes = codes

            active = self.active()
            assert active == self.model.active, f"TRIM_ACTIVE {active} in cycle {cycle}, acknowledged {self.model.active}"

    # Helpers for tests

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def to_cycle(self, cycle):
        while self.cycle + 1 < cycle:
            await RisingEdge(self.dut.clk)

    async def next_boundary(self, after=0):
        """Waits until the cycle that is about to start is a boundary at least `after` cycles ahead."""
        await RisingEdge(self.dut.clk)
        target = self.cycle + 1 + after
        while not is_boundary(target, self.lanes, self.frame_len):
            target += 1
        await self.to_cycle(target)
        return target

    def active(self):
        return [unpack(int(self.dut.trim_active.value), 2 * self.lanes, TRIM_W)[ch * self.lanes:(ch + 1) * self.lanes] for ch in (0, 1)]

    async def pulse_update(self, steps, channels=(1, 1), pair=False, now=False):
        """Drives one update cycle, the current one if `now`. Returns (cycle,
        accepted) with accepted read from busy."""
        dut = self.dut
        if not now:
            await RisingEdge(dut.clk)
        cycle = self.cycle + 1
        dut.update.value = 1
        dut.update_ch.value = channels[0] | channels[1] << 1
        dut.pair_mode.value = int(pair)
        dut.step.value = pack([value for row in steps for value in row], STEP_W)
        await FallingEdge(dut.clk)
        accepted = not int(dut.busy.value)
        await RisingEdge(dut.clk)
        dut.update.value = 0
        dut.step.value = 0
        return cycle, accepted

    async def wait_for(self, name, since, limit=2000):
        for _ in range(limit):
            hits = [cycle for cycle in self.events[name] if cycle >= since]
            if hits:
                return hits[0]
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"no {name} within {limit} cycles of cycle {since}")

    async def wait_idle(self, limit=2000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            quiet = not int(self.dut.busy.value) and not int(self.dut.trim_load.value)
            if quiet and not any(dac.busy() for dac in self.dacs):
                return
        raise AssertionError("controller did not go idle")

    def codes(self):
        return [unpack(int(self.dut.trim_code.value), 2 * self.lanes, TRIM_W)[ch * self.lanes:(ch + 1) * self.lanes] for ch in (0, 1)]

    async def update(self, steps, channels=(1, 1), pair=False, now=False, blocked=None):
        """An accepted update, checked against the model once applied. A channel
        counts as blocked when its acknowledge is high as the update is driven,
        unless `blocked` says otherwise."""
        if blocked is None:
            blocked = tuple(bool(dac.ack) for dac in self.dacs)
        first_load = len(self.loads)
        cycle, accepted = await self.pulse_update(steps, channels, pair, now)
        assert accepted, f"update refused in cycle {cycle}"
        affected, hit = self.model.update(steps, channels, pair, blocked)
        done = await self.wait_for("applied", cycle + 1)
        loads = self.loads[first_load:]
        assert sorted(ch for _, ch, _ in loads) == sorted(affected), f"loads {loads}, model loads channels {affected}"
        assert len({when for when, _, _ in loads}) <= 1, "channels of one update loaded in different cycles"
        for _, ch, codes in loads:
            assert codes == self.model.trims[ch], f"channel {ch} loaded {codes}, model {self.model.trims[ch]}"
        assert int(self.dut.loaded.value) == int(bool(affected)), f"loaded {int(self.dut.loaded.value)}, model loads channels {affected}"
        assert self.codes() == self.model.trims, f"trim_code {self.codes()}, model {self.model.trims}"
        ranges = [when for when in self.events["range"] if cycle < when <= done]
        assert len(ranges) == int(hit), f"range events {ranges}, model clamp {hit}"
        return done

    def check_active(self):
        assert self.active() == self.model.active, f"TRIM_ACTIVE {self.active()}, model {self.model.active}"
