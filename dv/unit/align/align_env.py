"""Cycle harness of the alignment unit: analog SYSREF and divider responder,
a small stand-in for the ingress status signals, and monitors."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from align_model import AlignConfig, SysrefSource, capture

IRQ_NAMES = {1: "LOCKED", 2: "ALIGN_ERROR", 3: "PHASE_MOVE", 4: "MARGIN",
             5: "PERIOD_ERROR", 6: "GAP", 7: "CONFIG_ERROR", 8: "LOCK_LOST"}
STATES = ["IDLE", "SEARCH", "DIVRESET", "SETTLE", "START", "RELEASE", "LOCKED", "ERROR"]
CAUSES = ["NONE", "CONFIG", "SEARCH_TIMEOUT", "ACK_TIMEOUT", "START_LATE", "HEAD_WORD",
          "OCCUPANCY", "LOCK_LOST"]
OCC_W = 5


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.lanes = len(dut.sysref_phase)
        self.channels = len(dut.wr_running)
        self.all_channels = (1 << self.channels) - 1
        self.cycle = -1
        self.source = SysrefSource(self.lanes)
        self.cfg = AlignConfig(ch_enable=self.all_channels)

        # Analog divider block
        self.ack_enabled = True
        self.ack_delay = 6
        self.ack_fall_delay = 3
        self.ack_extra_hold = 0
        self.req_prev = 0
        self.req_rise = None
        self.ack = 0
        self.ack_at = None
        self.ack_fall_at = None
        self.divider_edges = []

        # Ingress stand-in
        self.running = self.all_channels
        self.flush_delay = 3
        self.flush_age = [0] * self.channels
        self.flushed = [0] * self.channels
        self.late = False
        self.start_age = 0
        self.head_first = self.all_channels
        self.occupancy = [6] * self.channels
        self.ingress_events = {}

        # Core reset in mid-run, counted down in cycles
        self.reset_cycles = 0
        self.released_at = None

        # Commands, one cycle each
        self.pending_commands = set()
        self.commands = []

        # Records
        self.irqs = []
        self.req_rises = []
        self.req_falls = []
        self.releases = []
        self.lock_events = []
        self.evt_locks = []
        self.start_points = []
        self.states = []
        self.causes = []
        self.aligned_status = []
        self.aligned_flag = []
        self.running_history = []
        self.arm_history = []
        self.edge_reports = []
        self.boundaries = []
        self.flush_rises = []
        self.start_valid_prev = 0
        self.flush_prev = 0
        self.status = {}
        self.sysref_status = {}
        self.pair_prev = (0, 0)
        self.pair_changes = []

    async def start(self, reset_cycles=5):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(reset_cycles):
            await FallingEdge(dut.clk)
        cocotb.start_soon(self.run())
        await FallingEdge(dut.clk)

    def drive_idle(self):
        dut = self.dut
        dut.sysref_phase.value = 0
        dut.sysref_early.value = 0
        dut.sysref_late.value = 0
        dut.div_reset_ack.value = 0
        dut.align_cfg.value = self.cfg.pack()
        for name in ("cmd_align_start", "cmd_align_stop", "cmd_relock", "cmd_sysref_arm"):
            getattr(dut, name).value = 0
        for name in ("wr_running", "wr_flushed", "wr_restarted", "wr_writing", "wr_late",
                     "rd_released", "rd_head_first", "rd_occupancy", "evt_slip",
                     "evt_overflow", "evt_underflow", "evt_lost"):
            getattr(dut, name).value = 0

    def set_config(self, **fields):
        for key, value in fields.items():
            setattr(self.cfg, key, value)
        self.dut.align_cfg.value = self.cfg.pack()

    def command(self, name):
        self.pending_commands.add(name)

    def ingress_event(self, cycle, kind, channel):
        self.ingress_events.setdefault(cycle, []).append((kind, channel))

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def wait_for(self, predicate, limit):
        for _ in range(limit):
            if predicate():
                return True
            await FallingEdge(self.dut.clk)
        return predicate()

    async def wait_state(self, state, limit):
        return await self.wait_for(lambda: self.status.get("state") == state, limit)

    # Per-cycle work, at the falling edge in the middle of each cycle
    async def run(self):
        dut = self.dut
        while True:
            self.cycle += 1
            if self.cycle == 0:
                dut.rst_n.value = 1
            if self.reset_cycles:
                self.reset_cycles -= 1
                dut.rst_n.value = int(self.reset_cycles == 0)
                if self.reset_cycles == 0:
                    self.released_at = self.cycle
            self.observe()
            self.analog()
            self.ingress()
            for name in ("align_start", "align_stop", "relock", "sysref_arm"):
                getattr(dut, "cmd_" + name).value = int(name in self.pending_commands)
                if name in self.pending_commands:
                    self.commands.append((self.cycle, name))
            self.pending_commands.clear()
            nominal, early, late = self.source.words(self.cycle)
            dut.sysref_phase.value = nominal
            dut.sysref_early.value = early
            dut.sysref_late.value = late
            await FallingEdge(dut.clk)

    def observe(self):
        dut = self.dut
        c = self.cycle
        status = int(dut.align_status.value)
        self.status = {
            "state": STATES[(status >> 17) & 0xF] if ((status >> 17) & 0xF) < 8 else "?",
            "cause": CAUSES[(status >> 13) & 0xF] if ((status >> 13) & 0xF) < 8 else "?",
            "locked": (status >> 12) & 1,
            "aligned": (status >> 11) & 1,
            "ref_lane": (status >> 8) & 7,
            "edge_count": (status >> 4) & 0xF,
            "tries": status & 0xF,
        }
        sstat = int(dut.sysref_status.value)
        delta = (sstat >> 2) & 3
        self.sysref_status = {
            "nominal": (sstat >> 7) & 7, "resolved": (sstat >> 4) & 7,
            "delta": delta - 4 if delta & 2 else delta, "margin": (sstat >> 1) & 1,
            "armed": sstat & 1,
        }
        self.states.append(self.status["state"])
        self.causes.append(self.status["cause"])
        self.aligned_status.append(self.status["aligned"])
        self.aligned_flag.append(int(dut.aligned.value))
        self.arm_history.append(int(dut.restart_arm.value))
        events = int(dut.evt_global.value)
        for bit, name in IRQ_NAMES.items():
            if events >> bit & 1:
                self.irqs.append((c, name))
        if events & 1:
            self.irqs.append((c, "BIT0"))
        req = int(dut.div_reset_req.value)
        if req and not self.req_prev:
            self.req_rises.append(c)
        if self.req_prev and not req:
            self.req_falls.append(c)
        if int(dut.release_pulse.value):
            self.releases.append(c)
        if int(dut.lock_event.value):
            self.lock_events.append(c)
        if int(dut.evt_lock.value):
            self.evt_locks.append(c)
        start_valid = int(dut.start_valid.value)
        if start_valid and not self.start_valid_prev:
            self.start_points.append((c, int(dut.start_point.value)))
        self.start_valid_prev = start_valid
        flush = int(dut.flush.value)
        if flush & ~self.flush_prev:
            self.flush_rises.append((c, flush))
        self.flush_prev = flush
        pair = (int(dut.afe_pair_mode.value), int(dut.pair_mode.value))
        if pair != self.pair_prev:
            self.pair_changes.append((c, pair, req))
        self.pair_prev = pair
        if int(dut.frame_boundary.value):
            self.boundaries.append(c)
        if int(dut.edge_valid.value):
            d = int(dut.edge_delta.value)
            self.edge_reports.append((c, int(dut.edge_margin.value), d - 4 if d & 2 else d))

    def analog(self):
        dut = self.dut
        c = self.cycle
        lanes = self.lanes
        req = int(dut.div_reset_req.value)
        if req and not self.req_prev:
            self.req_rise = c
        if not req:
            self.req_rise = None
        if self.req_rise is not None and self.ack_at is None and not self.ack:
            for t in self.source.edges:
                n = SysrefSource.nominal_position(t)
                if n >= self.req_rise * lanes and n < (c + 1) * lanes:
                    if not self.divider_edges or self.divider_edges[-1][1] != n:
                        self.divider_edges.append((c, n))
                        self.ack_at = n // lanes + self.ack_delay
                    break
        if self.ack_at is not None and c >= self.ack_at:
            self.ack_at = None
            if req and self.ack_enabled:
                self.ack = 1
        if self.ack and not req:
            if self.ack_fall_at is None:
                self.ack_fall_at = c + self.ack_fall_delay + self.ack_extra_hold
            if c >= self.ack_fall_at:
                self.ack = 0
                self.ack_fall_at = None
        if not req and self.ack_at is not None and self.req_prev:
            self.ack_at = None
        self.req_prev = req
        dut.div_reset_ack.value = self.ack

    def ingress(self):
        dut = self.dut
        c = self.cycle
        flush = int(dut.flush.value)
        flushed = 0
        for ch in range(self.channels):
            if flush >> ch & 1:
                self.flush_age[ch] = max(self.flush_age[ch], 0) + 1
                if self.flush_age[ch] > self.flush_delay:
                    self.flushed[ch] = 1
            else:
                self.flush_age[ch] = min(self.flush_age[ch], 0) - 1
                if -self.flush_age[ch] > self.flush_delay:
                    self.flushed[ch] = 0
            flushed |= self.flushed[ch] << ch
        start_valid = int(dut.start_valid.value)
        self.start_age = self.start_age + 1 if start_valid else 0
        late = self.all_channels if (self.late and self.start_age > 3) else 0
        occupancy = 0
        for ch in range(self.channels):
            occupancy |= (self.occupancy[ch] & ((1 << OCC_W) - 1)) << (OCC_W * ch)
        masks = {"slip": 0, "overflow": 0, "underflow": 0, "lost": 0}
        for kind, ch in self.ingress_events.get(c, []):
            masks[kind] |= 1 << ch
        dut.wr_running.value = self.running
        self.running_history.append(self.running)
        dut.wr_flushed.value = flushed & self.running
        dut.wr_late.value = late
        dut.rd_head_first.value = self.head_first
        dut.rd_occupancy.value = occupancy
        dut.evt_slip.value = masks["slip"]
        dut.evt_overflow.value = masks["overflow"]
        dut.evt_underflow.value = masks["underflow"]
        dut.evt_lost.value = masks["lost"]

    # Model views
    def sample_bits(self, samples):
        """Sample-level levels of the three copies up to a sample count."""
        src = self.source
        bits = ([], [], [])
        for n in range(samples):
            for copy, shift in enumerate((0.0, -src.skew, src.skew)):
                bits[copy].append(src.level(n + shift))
        return bits

    def model_capture(self, mode=None, margin_side=None, period=None, arm_words=()):
        cfg = self.cfg
        samples = (self.cycle + 1) * self.lanes
        nominal, early, late = self.sample_bits(samples)
        return capture(nominal, early, late, self.lanes,
                       cfg.mode if mode is None else mode,
                       cfg.margin_side if margin_side is None else margin_side,
                       cfg.period if period is None else period, arm_words=arm_words)

    def irq_cycles(self, name, after=0):
        return [c for c, n in self.irqs if n == name and c >= after]

    def first_cycle(self, state, after=0):
        for c in range(after, len(self.states)):
            if self.states[c] == state:
                return c
        return None
