"""Alignment of one chip: SYSREF modes, policies, margin, timeouts, ADC resets and register timing."""

import os
import random
import zlib

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import Edge, First, RisingEdge, Timer

from harness.instants import (
    CH_IRQ_LOST,
    CMD_ALIGN_START,
    CMD_ALIGN_STOP,
    CMD_RELOCK,
    CMD_SYSREF_ARM,
    IRQ_ALIGN_ERROR,
    IRQ_CONFIG_ERROR,
    IRQ_GAP,
    IRQ_LOCK_LOST,
    IRQ_LOCKED,
    IRQ_MARGIN,
    IRQ_PERIOD_ERROR,
    IRQ_PHASE_MOVE,
    Alignment,
    Bench,
    Cases,
    bits,
    read_int,
)
from harness.sysref import SysrefPlan, phase_in_window
from model import align_model as am

BUILDS = ("small", "large")
TOPLEVEL = "rsl_chip4_tb"
EXTRA_SOURCES = ["dv/harness/rsl_chip4_tb.sv"]
TIMEOUT = 600

WATCHDOG_US = 300
ALL_IRQS = (1 << 9) - 1
EVENT_IRQS = (1 << IRQ_PHASE_MOVE) | (1 << IRQ_MARGIN) | (1 << IRQ_PERIOD_ERROR) | (1 << IRQ_GAP) | (1 << IRQ_LOCK_LOST)

CMD_COMMIT = 1 << 0
IRQ_COMMIT_DONE = 0

# Alignment timing, in cycles after the command cycle t
CHECK_CYCLES = 11
CHECK_FAILED_ERROR = 12
ONE_SHOT_REQUEST = 13
SEARCH_COUNT_START = 4

# irq is high two cycles after the first cycle of the event: one to set IRQ_STATUS, one for irq
IRQ_AFTER_STATE = 2

# A read returns the register as it was in one of the last three cycles of its access
READ_SPREAD = 2
RUNNING_LIMIT = 64
RESET_FRAME = 1024


def seed_of(name):
    base = int(os.environ.get("COCOTB_RANDOM_SEED") or os.environ.get("RANDOM_SEED") or 1)
    return (base * 1009 + zlib.crc32(name.encode())) % (1 << 32)


class Session:
    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.channels = len(dut.c0_adc_rst_n)
        self.lanes = len(dut.c0_sysref_phase)
        self.pair_en = 1 if self.channels == 4 else 0
        self.seed = seed_of(name)
        self.random = random.Random(self.seed)
        self.log = dut._log
        self.cases = Cases(name, self.seed, self.log)
        self.bench = Bench(dut, self.channels, self.lanes, self.pair_en, active=(0,), seed=self.seed)
        self.chip = self.bench.chips[0]
        self.grid = self.chip.grid
        self.alignments = []
        self.tracers = []

    def config(self, **fields):
        period = fields.pop("period", 64 * self.lanes)
        values = dict(lanes=self.lanes, period=period, frame=period // 4, settle_units=1, ack_timeout_units=16, search_timeout=8)
        values.update(fields)
        return am.AlignConfig(**values)

    def stop(self):
        for task in self.tracers:
            task.cancel()
        for alignment in self.alignments:
            alignment.stop()
        self.tracers = []
        self.alignments = []

    async def power_up(self, settings=None):
        self.stop()
        await self.bench.power_up({0: settings} if settings else None)
        await self.wait_running()

    async def wait_running(self):
        """Every write side runs once its ADC reset has ended, well within RUNNING_LIMIT cycles."""
        chip = self.chip
        everything = (1 << self.channels) - 1
        start = chip.cycle()
        running = 0
        while chip.cycle() - start < RUNNING_LIMIT:
            running = bits(await chip.read("STATUS"), 16, 4)
            if running == everything:
                return
        self.cases.equal(f"0x{everything:X}", f"0x{running:X}", chip.cycle(), "Ingress", "STATUS.CH_RUNNING after the ADC resets")

    def watch_irq(self):
        """Cycles in which irq rises, from now on."""
        rises = []

        async def watch():
            while True:
                await RisingEdge(self.chip.ports.irq)
                rises.append(self.chip.cycle())

        self.tracers.append(cocotb.start_soon(watch()))
        return rises

    async def states_through_check(self, alignment, during, after=None):
        """Reads STATE through the configuration check (t+1 .. t+11) and just after it."""
        chip, t = self.chip, alignment.command_cycle
        judged = 0
        while chip.cycle() < t + CHECK_FAILED_ERROR + 2 * READ_SPREAD:
            word, done = await chip.read("ALIGN_STATUS", with_cycle=True)
            state, first = bits(word, 0, 4), done - READ_SPREAD
            if first > t and done <= t + CHECK_CYCLES:
                self.cases.equal(during, state, done, "Alignment timing, Configuration check", f"STATE in cycles t+{first - t}..t+{done - t}")
                judged += 1
            elif after is not None and first >= t + CHECK_FAILED_ERROR:
                self.cases.equal(after, state, done, "Alignment timing, Configuration check", f"STATE in cycles t+{first - t}..t+{done - t}")
        self.cases.check(judged >= 2, chip.cycle(), "two reads inside the check", judged, "testbench")

    async def command_at(self, target, command):
        """Sends a CMD write whose command cycle is target."""
        chip = self.chip
        await chip.at_edge(target - 3)
        t = await chip.write("CMD", command) + 1
        self.cases.equal(target, t, t, "testbench", "command cycle")
        return t

    def lane_phase(self, instant, lane):
        """Core clock phase that puts the given instant on the given lane."""
        sample = self.grid.sample_fs
        return ((instant - 1 - lane) % self.lanes) * sample + self.random.randrange(sample)

    def plan(self, config, fraction=None, window=None, instant=None):
        """SYSREF grid whose rise sits mid-sample, or at fraction across the early/late window."""
        window = window or am.CaptureWindow()
        instant = instant if instant is not None else config.period + self.random.randrange(config.period)
        if fraction is not None:
            origin = phase_in_window(self.grid, window, instant, fraction)
        else:
            origin = instant * self.grid.sample_fs - self.grid.sample_fs // 2
        return SysrefPlan(self.grid, config.period, origin, window, seed=self.seed)

    def alignment(self, plan, config, responder=None):
        alignment = Alignment(self.chip, plan, config, self.cases, responder, self.log).start()
        self.alignments.append(alignment)
        if os.environ.get("RSL_ALIGN_TRACE"):
            self.tracers.append(cocotb.start_soon(self.trace()))
        return alignment

    async def trace(self):
        """Logs every change of ALIGN_STATUS, read every 8 cycles."""
        last = None
        while True:
            status = await self.chip.align_status()
            if status != last:
                self.log.info("cycle %d: %s", self.chip.cycle(), status)
                last = status
            await self.chip.cycles(8)

    def first_number(self, plan, periods=1):
        """Grid number of the first pulse, a random time after now (random SYSREF arrival)."""
        delay = int(self.random.uniform(0.3, periods) * plan.period_fs)
        return plan.number_after(int(get_sim_time("fs")) + delay)

    async def lock(self, alignment, limit_periods=None, check_search=True):
        """Wait for IRQ_LOCKED and check the lock against the model. Returns the irq time."""
        config, chip, cases = alignment.config, self.chip, self.cases
        limit = limit_periods or config.edges_n + config.ref_periods + 4
        already = read_int(chip.ports.irq)
        status, when = await alignment.wait_lock(limit)
        prediction = alignment.prediction
        if when is not None and not already and prediction is not None and status >> IRQ_LOCKED & 1:
            # LOCKED is set in c_rel + 2, and c_rel is one cycle before the edge that the model names
            expected = prediction.release_edge - 1 + IRQ_AFTER_STATE + 1
            cases.equal(expected, chip.cycle_of(when), chip.cycle_of(when), "Alignment timing, Interrupt latency", "irq rise for LOCKED")
        cycle = chip.cycle()
        if not cases.check(status >> IRQ_LOCKED & 1, cycle, "IRQ_LOCKED", f"IRQ_STATUS 0x{status:03X}", "Alignment", "lock"):
            align = await chip.align_status()
            self.log.error("ALIGN_STATUS %s", align)
            return None
        cases.check(prediction is not None, cycle, "a divider reset", "none", "Divider reset handshake")
        if prediction is None:
            return None
        align = await chip.align_status()
        cases.equal(am.LOCKED, align.state, cycle, "Alignment", "ALIGN_STATUS.STATE")
        cases.equal(1, align.locked, cycle, "Register map", "ALIGN_STATUS.LOCKED")
        cases.equal(prediction.ref_lane, align.ref_lane, cycle, "Latency", "ALIGN_STATUS.REF_LANE")
        if config.mode != am.ONE_SHOT and check_search:
            self.check_divider(alignment)
        return when

    def check_divider(self, alignment):
        """The request follows the N-th edge by half a period and the divider edge is the next one."""
        config, chip, cases = alignment.config, self.chip, self.cases
        edges = alignment.search_edges()
        result = am.search(edges, config)
        cycle = chip.cycle()
        if not cases.check(result is not None, cycle, f"{config.edges_n} good edges", "too few edges planned", "Alignment, SEARCH"):
            return
        later = [edge for edge in edges if edge.rise_fs > result.last.rise_fs]
        first = alignment.responder.resets[0]
        done = alignment.responder.done()
        request_edge = chip.cycle_of(first.request_fs)
        cases.equal(request_due(chip, result, config), request_edge, request_edge, "Alignment timing, Divider reset request", "div_reset_req rise cycle")
        if later and done:
            cases.equal(later[0].rise_fs, done[0].rise_fs, request_edge, "Alignment, DIVRESET", "divider edge rise (fs)")
            cases.check(
                am.on_grid(alignment.prediction.divider.resolved, result.last.resolved, config.period),
                request_edge,
                "divider edge on the SEARCH grid",
                alignment.prediction.divider.resolved,
                "Alignment, DIVRESET",
            )
        cases.equal(1, alignment.responder.requests, request_edge, "Alignment, DIVRESET", "divider reset requests")

    async def stream(self, alignment, periods=3, **checks):
        await Timer(periods * alignment.plan.period_fs, "fs")
        alignment.check_stream(**checks)

    async def expect_irqs(self, alignment, expected, mask=EVENT_IRQS, what="event interrupts"):
        status = await self.chip.take_irqs()
        self.cases.equal(f"0x{expected & mask:03X}", f"0x{status & mask:03X}", self.chip.cycle(), "Lock monitoring", what)
        return status

    def finish(self):
        self.stop()
        self.cases.finish()


def request_due(chip, result, config):
    """Cycle after the one whose capture word holds sample e + P/2.

    The word that holds an instant is sampled at the edge that edge_of names, so it is on the
    port in the cycle before, and the request is due in the cycle of that edge.
    """
    edge, _ = chip.clock.edge_of(result.last.resolved + config.period // 2)
    return edge


async def start_and_lock(session, config, plan_kwargs=None, responder=None, train=24, skip=(), shift=None, check=True, settings=None, command=CMD_ALIGN_START, check_states=False):
    await session.power_up(settings)
    plan = session.plan(config, **(plan_kwargs or {}))
    alignment = session.alignment(plan, config, responder)
    await alignment.begin(command=command)
    if check_states:
        await session.states_through_check(alignment, am.SEARCH, am.SEARCH)
    first = session.first_number(plan)
    plan.train(first, train, skip={first + number for number in skip}, shift={first + key: value for key, value in (shift or {}).items()})
    when = await session.lock(alignment, check_search=check)
    return alignment, plan, first, when


# Modes


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_periodic_lock(dut):
    session = Session(dut, "test_periodic_lock")
    config = session.config()
    alignment, plan, first, when = await start_and_lock(session, config, check_states=True)
    if when is not None:
        await session.stream(alignment)
        alignment.check_head()
        chip, prediction = session.chip, alignment.prediction
        session.cases.equal(1, await chip.read("LOCK_COUNT"), chip.cycle(), "Register map", "LOCK_COUNT")
        edge = prediction.divider
        status = await chip.sysref_status()
        nominal_lane = chip.clock.edge_of(edge.nominal + config.period)[1]
        session.cases.equal(nominal_lane, status.nominal_lane, chip.cycle(), "Register map", "SYSREF_STATUS.NOMINAL_LANE")
        session.cases.equal(0, status.margin, chip.cycle(), "SYSREF capture", "SYSREF_STATUS.MARGIN")
        await session.expect_irqs(alignment, 0)
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_gapped_lock(dut):
    session = Session(dut, "test_gapped_lock")
    config = session.config(mode=am.GAPPED)
    alignment, plan, first, when = await start_and_lock(session, config, train=30, skip=(1, 7, 8, 9, 12))
    if when is not None:
        await session.stream(alignment, periods=8)
        alignment.check_head()
        await session.expect_irqs(alignment, 0)
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_one_shot_lock(dut):
    session = Session(dut, "test_one_shot_lock")
    config = session.config(mode=am.ONE_SHOT, edges_n=1)
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin()
    chip = session.chip
    await session.states_through_check(alignment, am.DIVRESET)

    # The single pulse comes after the request, as software would fire it
    if not read_int(chip.ports.div_reset_req):
        await First(RisingEdge(chip.ports.div_reset_req), Timer(4 * plan.period_fs, "fs"))
    first = session.first_number(plan)
    plan.one_shot(plan.grid_fs(first))
    when = await session.lock(alignment)
    resets = alignment.responder.resets
    expected = alignment.command_cycle + ONE_SHOT_REQUEST
    got = chip.cycle_of(resets[0].request_fs) if resets else None
    session.cases.equal(expected, got, chip.cycle(), "Alignment timing, Divider reset request", "one-shot div_reset_req rise cycle")
    if when is not None:
        # Later pulses, on and off the grid, are ignored until the next arm
        offset = session.random.randrange(3, config.period // 2)
        plan.add(plan.grid_fs(first + 2) + offset * session.grid.sample_fs)
        plan.add(plan.grid_fs(first + 4))
        await session.stream(alignment, periods=6)
        alignment.check_head()
        await session.expect_irqs(alignment, 0, mask=(1 << IRQ_PHASE_MOVE) | (1 << IRQ_LOCK_LOST) | (1 << IRQ_PERIOD_ERROR))
    session.finish()


# Margin


async def margin_case(dut, name, margin_side):
    session = Session(dut, name)
    config = session.config(margin_side=margin_side)
    fraction = session.random.uniform(0.05, 0.95)
    alignment, plan, first, when = await start_and_lock(session, config, plan_kwargs=dict(fraction=fraction))
    if when is not None:
        await session.stream(alignment)
        alignment.check_head()
        chip, edge = session.chip, alignment.prediction.divider
        session.cases.check(edge.margin, chip.cycle(), "every edge flagged", edge, "SYSREF capture", "planned phase")
        status = await chip.sysref_status()
        session.cases.equal(1, status.margin, chip.cycle(), "SYSREF capture", "SYSREF_STATUS.MARGIN")
        session.cases.equal(edge.delta, status.delta, chip.cycle(), "Margin resolution", "SYSREF_STATUS.DELTA")
        session.cases.equal(chip.clock.edge_of(edge.resolved)[1], status.resolved_lane, chip.cycle(), "Margin resolution", "RESOLVED_LANE")
        await session.expect_irqs(alignment, 0)
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_margin_every_edge_late(dut):
    await margin_case(dut, "test_margin_every_edge_late", am.MARGIN_LATE)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_margin_every_edge_early(dut):
    await margin_case(dut, "test_margin_every_edge_early", am.MARGIN_EARLY)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_disagreeing_edges_after_lock(dut):
    """Flagged edges on the grid, one off by one, then MOVE_CONFIRM of them in a row."""
    session = Session(dut, "test_disagreeing_edges_after_lock")
    config = session.config(move_confirm=2)
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin()
    first = session.first_number(plan)
    window = plan.window
    locked_at = first + config.edges_n + config.ref_periods + 1

    def in_window(number, below):
        instant = am.capture_edge(plan.grid_fs(number), session.grid, window).resolved - below
        return phase_in_window(session.grid, window, instant, session.random.uniform(0.1, 0.9)) - plan.grid_fs(number)

    on_grid, single, pair = locked_at + 1, locked_at + 3, locked_at + 6
    shift = {on_grid: in_window(on_grid, 0), single: in_window(single, 1), pair: in_window(pair, 1), pair + 1: in_window(pair + 1, 1)}
    plan.train(first, 30, shift=shift)
    when = await session.lock(alignment)
    if when is not None:
        chip = session.chip
        monitor = am.LockMonitor(config, alignment.prediction.reference)
        checker = am.PeriodChecker(config.mode, config.period)
        events = []
        for edge in plan.edges(config.margin_side):
            if edge.rise_fs > plan.grid_fs(locked_at) - plan.period_fs // 2:
                events.append((edge, monitor.edge(edge), checker.edge(edge.resolved)))

        def expected_until(number):
            value = 0
            for edge, lock_event, period_event in events:
                if edge.rise_fs > plan.grid_fs(number) + plan.period_fs // 2:
                    break
                value |= (1 << IRQ_MARGIN) if lock_event.margin_irq else 0
                value |= (1 << IRQ_PHASE_MOVE) | (1 << IRQ_LOCK_LOST) if lock_event.phase_move else 0
                value |= (1 << IRQ_PERIOD_ERROR) if period_event.period_error else 0
            return value

        await chip.take_irqs()
        marks = [on_grid, single, pair + 1]
        seen = 0
        for number in marks:
            await Timer(plan.grid_fs(number) + plan.period_fs // 2 - int(get_sim_time("fs")), "fs")
            status = await chip.take_irqs()
            seen |= status
            session.cases.equal(f"0x{expected_until(number):03X}", f"0x{seen & EVENT_IRQS:03X}", chip.cycle(), "Lock monitoring", f"interrupts up to pulse {number - first}")
        align = await chip.align_status()
        session.cases.equal(am.LOCKED, align.state, chip.cycle(), "Lock monitoring", "alarm policy stays LOCKED")
        session.cases.equal(0, align.aligned, chip.cycle(), "Lock monitoring", "ALIGNED after phase move")
    session.finish()


# Lock monitoring


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_gap_and_period_error_after_lock(dut):
    session = Session(dut, "test_gap_and_period_error_after_lock")
    config = session.config()
    locked_at = config.edges_n + config.ref_periods + 1
    gap, moved = locked_at + 2, locked_at + 6

    # Grid edges on lane 0, so that the late edge shares a core cycle with sample P + 1
    instant = config.period + session.random.randrange(config.period)
    alignment, plan, first, when = await start_and_lock(
        session,
        config,
        plan_kwargs=dict(instant=instant),
        train=24,
        skip=(gap,),
        shift={moved: 3 * session.grid.sample_fs},
        settings=dict(core_phase_fs=session.lane_phase(instant, 0)),
    )
    if when is not None:
        chip = session.chip
        await chip.take_irqs()
        after = [edge for edge in plan.edges(config.margin_side) if edge.rise_fs > when]
        events = am.monitor_irqs(after, config, alignment.prediction.reference + config.period * ((after[0].resolved - alignment.prediction.reference) // config.period - 1), session.grid)
        start = int(get_sim_time("fs"))
        mark = plan.grid_fs(first + gap) + plan.period_fs // 2 + 4 * session.grid.core_fs
        await Timer(mark - start, "fs")
        alignment.check_stream()
        await session.expect_irqs(alignment, am.irqs_between(events, start, mark), what="after the missing edge")
        start, mark = mark, plan.grid_fs(first + moved + 1) + plan.period_fs // 2
        late = [edge for edge in after if edge.rise_fs > plan.grid_fs(first + moved) - plan.period_fs // 2][0]
        session.log.info(
            "moved edge at sample %d (lane %d), previous edge lane %d",
            late.resolved,
            chip.clock.edge_of(late.resolved)[1],
            chip.clock.edge_of(late.resolved - 3 - config.period)[1],
        )
        await Timer(mark - start, "fs")
        await session.expect_irqs(alignment, am.irqs_between(events, start, mark), what="after the moved edge")
        align = await chip.align_status()
        session.cases.equal(am.LOCKED, align.state, chip.cycle(), "Lock monitoring", "alarm policy stays LOCKED")
        session.cases.equal(0, align.aligned, chip.cycle(), "Lock monitoring", "ALIGNED after lock loss")
        chip.enable_checks(False)
        await chip.cycles(2)
        chip.enable_checks(True)
        await chip.cycles(16)
        for channel, entry in enumerate(chip.checks()):
            session.cases.equal(entry["beats"], entry["unaligned"], chip.cycle(), "Output stream", f"ch {channel} ALIGN cleared after lock loss")
            session.cases.equal(0, entry["order_errors"], chip.cycle(), "Lock monitoring", f"ch {channel} stream keeps running")
    session.finish()


async def policy_case(dut, name, policy):
    session = Session(dut, name)
    config = session.config(policy=policy)
    locked_at = config.edges_n + config.ref_periods + 1
    move = 5 * session.grid.sample_fs
    shift = {locked_at + 2 + number: move for number in range(40)}
    alignment, plan, first, when = await start_and_lock(session, config, train=40, shift=shift)
    if when is None:
        session.finish()
        return
    chip = session.chip
    await chip.take_irqs()
    await Timer(plan.grid_fs(first + locked_at + 2) + plan.period_fs // 2 - int(get_sim_time("fs")), "fs")
    status = await chip.take_irqs()
    session.cases.check(status >> IRQ_PHASE_MOVE & 1 and status >> IRQ_LOCK_LOST & 1, chip.cycle(), "PHASE_MOVE and LOCK_LOST", f"0x{status:03X}", "Lock monitoring")
    if policy == am.POLICY_ALARM:
        await Timer(4 * plan.period_fs, "fs")
        align = await chip.align_status()
        session.cases.equal(am.state_after_lock_loss(policy), align.state, chip.cycle(), "Lock monitoring", "alarm policy state")
        session.cases.equal(1, alignment.responder.requests, chip.cycle(), "Lock monitoring", "no divider reset under alarm")
    else:
        await chip.write("IRQ_STATUS", 0x1FF)
        when = await session.lock(alignment, limit_periods=config.edges_n + config.ref_periods + 6, check_search=False)
        if when is not None:
            reference = alignment.prediction.reference
            moved_grid = am.capture_edge(plan.grid_fs(first + locked_at + 2) + move, session.grid, plan.window).resolved
            session.cases.check(am.on_grid(reference, moved_grid, config.period), chip.cycle(), "reference on the moved grid", reference, "Lock monitoring")
            await session.stream(alignment)
            alignment.check_head()
            session.cases.equal(2, await chip.read("LOCK_COUNT"), chip.cycle(), "Register map", "LOCK_COUNT")
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_phase_move_alarm(dut):
    await policy_case(dut, "test_phase_move_alarm", am.POLICY_ALARM)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_phase_move_relock(dut):
    await policy_case(dut, "test_phase_move_relock", am.POLICY_RELOCK)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_divider_edge_off_grid(dut):
    """The edge after the request is off the SEARCH grid, so the request is dropped and repeated."""
    session = Session(dut, "test_divider_edge_off_grid")
    config = session.config()
    off_grid = config.edges_n
    alignment, plan, first, when = await start_and_lock(session, config, train=24, shift={off_grid: 5 * session.grid.sample_fs}, check=False)
    chip = session.chip
    if when is not None:
        resets = alignment.responder.done()
        session.cases.equal(2, alignment.responder.requests, chip.cycle(), "Alignment, DIVRESET", "divider reset requests")
        if len(resets) >= 2:
            session.cases.equal(plan.pulses[off_grid][0], resets[0].rise_fs, chip.cycle(), "Divider reset handshake", "first divider edge")
            session.cases.equal(plan.pulses[off_grid + 1][0], resets[1].rise_fs, chip.cycle(), "Alignment, DIVRESET", "repeated divider edge")
        align = await chip.align_status()
        session.cases.equal(2, align.tries, chip.cycle(), "Alignment, DIVRESET", "DIVRESET_TRIES")
        await session.stream(alignment)
        alignment.check_head()
    session.finish()


# Timeouts


async def expect_error(session, alignment, cause, limit_periods):
    """Wait for IRQ_ALIGN_ERROR and check the cause. Returns (IRQ_STATUS, irq time)."""
    chip = session.chip
    status, when = await alignment.wait_lock(limit_periods)
    cycle = chip.cycle()
    session.cases.check(status >> IRQ_ALIGN_ERROR & 1, cycle, "IRQ_ALIGN_ERROR", f"0x{status:03X}", "Alignment, ERROR")
    align = await chip.align_status()
    retrying = alignment.config.policy == am.POLICY_RELOCK and cause != am.CAUSE_CONFIG
    if retrying and align.state == am.SEARCH:
        return status, when
    session.cases.equal(am.ERROR, align.state, cycle, "Alignment", "ALIGN_STATUS.STATE")
    session.cases.equal(cause, align.cause, cycle, "Alignment", "ALIGN_STATUS.CAUSE")
    return status, when


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_search_timeout(dut):
    session = Session(dut, "test_search_timeout")
    config = session.config(search_timeout=2)
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin()
    rises = session.watch_irq()
    _, when = await expect_error(session, alignment, am.CAUSE_SEARCH_TIMEOUT, 6)
    expected = alignment.command_cycle + SEARCH_COUNT_START + config.search_timeout * config.period // session.lanes
    check_error_cycle(session, rises, expected, "Alignment timing, SEARCH", "search timeout")
    session.finish()


def check_error_cycle(session, rises, error_cycle, section, what):
    """ERROR entered in error_cycle shows as irq rising IRQ_AFTER_STATE cycles later."""
    got = rises[0] - IRQ_AFTER_STATE if rises else None
    session.cases.equal(error_cycle, got, session.chip.cycle(), section, f"{what}, first ERROR cycle")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_ack_timeout(dut):
    """No acknowledge, one that comes after the timeout, and ACK_TIMEOUT = 0."""
    session = Session(dut, "test_ack_timeout")
    for units, ack_cycles in ((4, None), (4, 4 * 16 + 24), (0, 8)):
        config = session.config(ack_timeout_units=units)
        await session.power_up()
        plan = session.plan(config)
        alignment = session.alignment(plan, config, responder=dict(ack_cycles=ack_cycles))
        await alignment.begin()
        rises = session.watch_irq()
        plan.train(session.first_number(plan), 12)
        _, when = await expect_error(session, alignment, am.CAUSE_ACK_TIMEOUT, 8)
        chip = session.chip
        session.cases.equal(0, read_int(chip.ports.div_reset_req), chip.cycle(), "Divider reset handshake", "request after timeout")
        result = am.search(alignment.search_edges(), config)
        if session.cases.check(result is not None, chip.cycle(), "a completed SEARCH", "too few edges planned", "testbench"):
            due = request_due(chip, result, config)
            error = due + max(units * 16, 1)
            check_error_cycle(session, rises, error, "Alignment timing, Acknowledge timeout", f"ACK_TIMEOUT {units}")
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_error_retry_relock(dut):
    """Under the relock policy an acknowledge timeout is retried from SEARCH and then locks."""
    session = Session(dut, "test_error_retry_relock")
    config = session.config(policy=am.POLICY_RELOCK, ack_timeout_units=4)
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config, responder=dict(ack_cycles=None))
    await alignment.begin()
    plan.train(session.first_number(plan), 30)
    await expect_error(session, alignment, am.CAUSE_ACK_TIMEOUT, 8)
    alignment.responder.ack_cycles = 8
    when = await session.lock(alignment, limit_periods=config.edges_n + config.ref_periods + 6, check_search=False)
    if when is not None:
        await session.stream(alignment)
        alignment.check_head()
        session.cases.equal(2, alignment.responder.requests, session.chip.cycle(), "Alignment, ERROR", "divider reset requests")
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_config_error(dut):
    """P not a multiple of F ends in ERROR with cause CONFIG, which waits for a command under either policy."""
    session = Session(dut, "test_config_error")
    config = session.config(policy=am.POLICY_RELOCK)
    config.frame = 3 * session.lanes
    session.cases.check(not config.legal(session.channels), 0, "an illegal setting", config, "Alignment")
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin(irq_enable=(1 << IRQ_ALIGN_ERROR) | (1 << IRQ_CONFIG_ERROR))
    rises = session.watch_irq()
    await session.states_through_check(alignment, am.SEARCH, am.ERROR)
    plan.train(session.first_number(plan), 8)
    status, _ = await expect_error(session, alignment, am.CAUSE_CONFIG, 4)
    session.cases.equal(1, status >> IRQ_CONFIG_ERROR & 1, session.chip.cycle(), "Alignment", "IRQ_CONFIG_ERROR")
    check_error_cycle(session, rises, alignment.command_cycle + CHECK_FAILED_ERROR, "Alignment timing, Configuration check", "failed check")
    await Timer(4 * plan.period_fs, "fs")
    align = await session.chip.align_status()
    session.cases.equal((am.ERROR, am.CAUSE_CONFIG), (align.state, align.cause), session.chip.cycle(), "Alignment, ERROR", "state after four periods")
    session.cases.equal(0, alignment.responder.requests, session.chip.cycle(), "Alignment", "divider reset requests")
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_stop_during_divreset(dut):
    """CMD.ALIGN_STOP with the request raised drops it and returns to IDLE, where the streams run free."""
    session = Session(dut, "test_stop_during_divreset")
    config = session.config()
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin()
    plan.train(session.first_number(plan), 20)
    chip = session.chip
    await First(RisingEdge(chip.ports.div_reset_req), Timer(4 * plan.period_fs, "fs"))
    session.cases.equal(1, read_int(chip.ports.div_reset_req), chip.cycle(), "Alignment, DIVRESET", "request")
    await chip.write("CMD", CMD_ALIGN_STOP)
    await chip.cycles(4)
    session.cases.equal(0, read_int(chip.ports.div_reset_req), chip.cycle(), "Collisions", "request after CMD.ALIGN_STOP")
    align = await chip.align_status()
    session.cases.equal(am.IDLE, align.state, chip.cycle(), "Collisions", "state after CMD.ALIGN_STOP")
    await Timer(plan.period_fs, "fs")
    chip.arm_checks(0, config.period, config.frame)
    await chip.cycles(2)
    chip.enable_checks(True)
    await Timer(2 * plan.period_fs, "fs")
    for channel, entry in enumerate(chip.checks()):
        where = f"ch {channel}"
        session.cases.check(entry["beats"] > 0, chip.cycle(), "beats in free mode", entry["beats"], "Alignment", where)
        session.cases.equal(0, entry["data_errors"], chip.cycle(), "Number formats", f"{where} lane values")
        session.cases.equal(0, entry["order_errors"], chip.cycle(), "Between lock events", f"{where} order")
        session.cases.equal(0, entry["idle"], chip.cycle(), "Output stream", f"{where} cycles without TVALID")
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_start_late(dut):
    """A settle time that runs past the start point."""
    session = Session(dut, "test_start_late")
    config = session.config()
    config.settle_units = config.ref_periods * config.period // session.lanes // 16 + 2
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin()
    rises = session.watch_irq()
    plan.train(session.first_number(plan), 12)
    await expect_error(session, alignment, am.CAUSE_START_LATE, 8)
    if session.cases.check(alignment.prediction is not None, session.chip.cycle(), "a divider reset", "none", "Divider reset handshake"):
        # SETTLE is still running in c_rel - 1, so ERROR follows in c_rel
        c_rel = alignment.prediction.release_edge - 1
        check_error_cycle(session, rises, c_rel, "Alignment timing, SETTLE, START and RELEASE", "START_LATE")
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_longest_settle_and_ack(dut):
    """Settle time and acknowledge delay close to their limits, with m = 15 and the shortest P."""
    session = Session(dut, "test_longest_settle_and_ack")
    period = 32 * session.lanes
    span = 15 * period // session.lanes
    ack_timeout_units = 16
    # The acknowledge timeout runs from the request, half a period before the divider edge
    ack_cycles = ack_timeout_units * 16 - period // session.lanes // 2 - 12
    settle_units = (span - ack_cycles - 32) // 16
    config = session.config(period=period, ref_periods=15, ack_timeout_units=ack_timeout_units, settle_units=settle_units)
    alignment, plan, first, when = await start_and_lock(session, config, responder=dict(ack_cycles=ack_cycles), train=30)
    if when is not None:
        await session.stream(alignment, periods=4)
        alignment.check_head()
        chip = session.chip
        session.cases.equal(0, await chip.read("CH_IRQ_STATUS"), chip.cycle(), "Ingress", "CH_IRQ_STATUS after lock")
    session.finish()


# Resets and commands


async def adc_reset_case(dut, name, policy):
    session = Session(dut, name)
    config = session.config(policy=policy)
    alignment, plan, first, when = await start_and_lock(session, config, train=40)
    if when is None:
        session.finish()
        return
    chip = session.chip
    held = session.channels - 1
    healthy = list(range(held))
    await chip.take_irqs()
    chip.enable_checks(False)
    await chip.cycles(2)
    chip.arm_checks(am.index_key(alignment.prediction.reference, config.period), config.period, config.frame)
    chip.enable_checks(True)
    requests = alignment.responder.requests
    chip.adc_reset(held, True)
    await Timer(8 * plan.period_fs, "fs")
    cycle = chip.cycle()
    session.cases.equal(requests, alignment.responder.requests, cycle, "Clocks, resets and domains", "divider resets while one ADC domain is held")
    alignment.check_stream(channels=healthy, aligned=False)
    if policy == am.POLICY_ALARM:
        for channel in healthy:
            session.cases.equal(0, chip.checks()[channel]["key_errors"], cycle, "Lock monitoring", f"ch {channel} index under alarm")
    lost = await chip.read("CH_IRQ_STATUS")
    session.cases.equal(1, lost >> (8 * held + CH_IRQ_LOST) & 1, cycle, "ADC reset of channel c alone", "CH_IRQ_LOST")
    align = await chip.align_status()
    session.cases.equal(am.state_after_lock_loss(policy), align.state, cycle, "Lock monitoring", "state while held")
    await chip.take_irqs()
    chip.adc_reset(held, False)
    if policy == am.POLICY_RELOCK:
        when = await session.lock(alignment, limit_periods=config.edges_n + config.ref_periods + 6, check_search=False)
        if when is not None:
            await session.stream(alignment)
            alignment.check_head()
            session.cases.equal(requests + 1, alignment.responder.requests, chip.cycle(), "Lock monitoring", "one divider reset after the hold")
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_adc_reset_hold_alarm(dut):
    await adc_reset_case(dut, "test_adc_reset_hold_alarm", am.POLICY_ALARM)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_adc_reset_hold_relock(dut):
    await adc_reset_case(dut, "test_adc_reset_hold_relock", am.POLICY_RELOCK)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_relock_during_divreset(dut):
    session = Session(dut, "test_relock_during_divreset")
    config = session.config()
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin()
    first = session.first_number(plan)
    plan.train(first, 20)
    chip = session.chip
    await RisingEdge(chip.ports.div_reset_req)
    await chip.write("CMD", CMD_RELOCK)
    session.cases.equal(1, read_int(chip.ports.div_reset_req), chip.cycle(), "Collisions", "request after CMD.RELOCK")
    when = await session.lock(alignment)
    if when is not None:
        await session.stream(alignment)
        alignment.check_head()
        align = await chip.align_status()
        session.cases.equal(1, align.tries, chip.cycle(), "Collisions", "DIVRESET_TRIES")
        session.cases.equal(1, await chip.read("LOCK_COUNT"), chip.cycle(), "Collisions", "LOCK_COUNT")
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_align_registers_while_locked(dut):
    """New N, P, F, R, m, policy and pair mode written while locked wait for the next alignment."""
    session = Session(dut, "test_align_registers_while_locked")
    config = session.config()
    alignment, plan, first, when = await start_and_lock(session, config, train=60)
    if when is None:
        session.finish()
        return
    chip = session.chip
    pair_changes = []

    async def watch_pair():
        while True:
            await Edge(chip.ports.afe_pair_mode)
            pair_changes.append((chip.cycle(), read_int(chip.ports.div_reset_req), read_int(chip.ports.afe_pair_mode)))

    watcher = cocotb.start_soon(watch_pair())
    lanes = session.lanes
    update = session.config(
        period=config.period,
        frame=config.period // 8,
        release=10 * lanes,
        ref_periods=2,
        edges_n=3,
        policy=am.POLICY_RELOCK,
        pair_mode=3 if session.pair_en else 0,
    )
    await chip.configure(update)
    await session.stream(alignment, periods=3)
    session.cases.equal([], pair_changes, chip.cycle(), "Pair-mode select", "afe_pair_mode changes while locked")

    # The next alignment takes them
    alignment.config = update
    alignment.responder.resets.clear()
    await alignment.begin()
    when = await session.lock(alignment, limit_periods=update.edges_n + update.ref_periods + 5)
    if when is not None:
        await session.stream(alignment)
        alignment.check_head()
        if session.pair_en:
            session.cases.equal(3, read_int(chip.ports.afe_pair_mode), chip.cycle(), "Pair-mode select", "afe_pair_mode after alignment")
            session.cases.check(all(request for _, request, _ in pair_changes), chip.cycle(), "changes only with the request high", pair_changes, "Pair-mode select")
    watcher.cancel()
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_flagged_edges_far_off_grid(dut):
    """Flagged edges two or more samples off the grid count towards MOVE_CONFIRM and raise no IRQ_MARGIN."""
    session = Session(dut, "test_flagged_edges_far_off_grid")
    config = session.config(move_confirm=3)
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin()
    first = session.first_number(plan)
    window = plan.window
    locked_at = first + config.edges_n + config.ref_periods + 1

    def in_window(number, offset):
        instant = am.capture_edge(plan.grid_fs(number), session.grid, window).resolved + offset
        return phase_in_window(session.grid, window, instant, session.random.uniform(0.1, 0.9)) - plan.grid_fs(number)

    # Two at +3, a clean edge that clears the count, then three at -2
    far = session.random.choice((3, 4, 5))
    offsets = {locked_at + 1: far, locked_at + 2: far, locked_at + 4: -2, locked_at + 5: -2, locked_at + 6: -2}
    plan.train(first, 30, shift={number: in_window(number, offset) for number, offset in offsets.items()})
    when = await session.lock(alignment)
    if when is None:
        session.finish()
        return
    chip = session.chip
    monitor = am.LockMonitor(config, alignment.prediction.reference)
    checker = am.PeriodChecker(config.mode, config.period)
    checker.last = monitor.last = alignment.prediction.reference
    expected = {}
    value = 0
    for number in range(locked_at - 1, locked_at + 8):
        edge = am.capture_edge(plan.pulses[number - first][0], session.grid, window, config.margin_side)
        if number >= locked_at:
            session.cases.check(edge.margin == (number in offsets), chip.cycle(), "flag as planned", edge, "testbench")
            lock_event = monitor.edge(edge)
            period_event = checker.edge(edge.resolved)
            value |= (1 << IRQ_MARGIN) if lock_event.margin_irq else 0
            value |= (1 << IRQ_PHASE_MOVE) | (1 << IRQ_LOCK_LOST) if lock_event.phase_move else 0
            value |= (1 << IRQ_PERIOD_ERROR) if period_event.period_error else 0
            value |= (1 << IRQ_GAP) if lock_event.gaps else 0
        else:
            checker.last = monitor.last = edge.resolved
        expected[number] = value
    session.cases.equal(0, expected[locked_at + 5] & ((1 << IRQ_PHASE_MOVE) | (1 << IRQ_MARGIN)), 0, "Lock monitoring", "model: no move before the third edge")
    session.cases.equal(1 << IRQ_PHASE_MOVE, expected[locked_at + 6] & ((1 << IRQ_PHASE_MOVE) | (1 << IRQ_MARGIN)), 0, "Lock monitoring", "model: move on the third edge")

    await chip.take_irqs()
    seen = 0
    for number in (locked_at + 2, locked_at + 5, locked_at + 6):
        await Timer(plan.grid_fs(number) + plan.period_fs // 2 - int(get_sim_time("fs")), "fs")
        seen |= await chip.take_irqs()
        session.cases.equal(f"0x{expected[number]:03X}", f"0x{seen & EVENT_IRQS:03X}", chip.cycle(), "Lock monitoring", f"interrupts up to pulse {number - first}")
        align = await chip.align_status()
        aligned = 0 if expected[number] >> IRQ_PHASE_MOVE & 1 else 1
        session.cases.equal((am.LOCKED, aligned), (align.state, align.aligned), chip.cycle(), "Lock monitoring", f"STATE and ALIGNED after pulse {number - first}")
    session.finish()


# Commands in each state


async def lock_with_targets(session, config, responder=None):
    """Starts an alignment and returns it once the model knows c_rel."""
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config, responder)
    await alignment.begin()
    plan.train(session.first_number(plan), 30)
    chip = session.chip
    await First(RisingEdge(chip.ports.div_reset_ack), Timer(6 * plan.period_fs, "fs"))
    ready = session.cases.check(alignment.prediction is not None and read_int(chip.ports.div_reset_ack), chip.cycle(), "a divider reset and acknowledge", "none", "Divider reset handshake")
    return alignment, plan, ready


def state_cycle(session, alignment, state):
    """A command cycle that lies in SETTLE, START or RELEASE."""
    c_rel = alignment.prediction.release_edge - 1
    if state == am.SETTLE:
        # SETTLE starts within a few cycles of the synchronized acknowledge and lasts 16 * SETTLE_TIME
        return session.chip.cycle() + 12
    return c_rel - 1 if state == am.START else c_rel


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_relock_ignored_in_settle_start_release(dut):
    session = Session(dut, "test_relock_ignored_in_settle_start_release")
    for state in (am.SETTLE, am.START, am.RELEASE):
        config = session.config(settle_units=2)
        alignment, plan, ready = await lock_with_targets(session, config)
        if not ready:
            break
        chip = session.chip
        await session.command_at(state_cycle(session, alignment, state), CMD_RELOCK)
        if state == am.SETTLE:
            align = await chip.align_status()
            session.cases.equal(am.SETTLE, align.state, chip.cycle(), "testbench", "state just after the command")
        when = await session.lock(alignment, check_search=False)
        if when is not None:
            await session.stream(alignment, periods=2)
            alignment.check_head()
            align = await chip.align_status()
            where = f"RELOCK in state {state}"
            session.cases.equal((am.LOCKED, 1, 1), (align.state, align.aligned, align.tries), chip.cycle(), "Collisions", f"{where}: STATE, ALIGNED, DIVRESET_TRIES")
            session.cases.equal(1, alignment.responder.requests, chip.cycle(), "Collisions", f"{where}: divider reset requests")
            session.cases.equal(1, await chip.read("LOCK_COUNT"), chip.cycle(), "Collisions", f"{where}: LOCK_COUNT")
    session.finish()


async def check_free_running(session, alignment, plan, label):
    """After ALIGN_STOP the channels run unaligned and in order."""
    chip, config = session.chip, alignment.config
    await Timer(plan.period_fs, "fs")
    chip.arm_checks(0, config.period, config.frame)
    await chip.cycles(2)
    chip.enable_checks(True)
    await Timer(2 * plan.period_fs, "fs")
    for channel, entry in enumerate(chip.checks()):
        where = f"{label} ch {channel}"
        session.cases.check(entry["beats"] > 0, chip.cycle(), "beats in free mode", entry["beats"], "Alignment", where)
        session.cases.equal(0, entry["data_errors"], chip.cycle(), "Number formats", f"{where} lane values")
        session.cases.equal(0, entry["order_errors"], chip.cycle(), "Between lock events", f"{where} order")
        session.cases.equal(0, entry["idle"], chip.cycle(), "Output stream", f"{where} cycles without TVALID")
        session.cases.equal(entry["beats"], entry["unaligned"], chip.cycle(), "Output stream", f"{where} ALIGN clear in free mode")


@cocotb.test(timeout_time=2 * WATCHDOG_US, timeout_unit="us")
async def test_stop_in_each_state(dut):
    """CMD.ALIGN_STOP returns to IDLE with CAUSE cleared from every state, and the streams run free."""
    session = Session(dut, "test_stop_in_each_state")
    names = {state: name for state, name in zip(range(8), ("IDLE", "SEARCH", "DIVRESET", "SETTLE", "START", "RELEASE", "LOCKED", "ERROR"))}
    for state in (am.IDLE, am.SEARCH, am.SETTLE, am.START, am.RELEASE, am.LOCKED, am.ERROR):
        label = f"ALIGN_STOP in {names[state]}"
        chip = session.chip
        config = session.config(settle_units=2)
        if state in (am.SETTLE, am.START, am.RELEASE):
            alignment, plan, ready = await lock_with_targets(session, config)
            if not ready:
                break
            await session.command_at(state_cycle(session, alignment, state), CMD_ALIGN_STOP)
        elif state == am.LOCKED:
            alignment, plan, first, when = await start_and_lock(session, config)
            if when is None:
                break
            await chip.write("CMD", CMD_ALIGN_STOP)
        else:
            if state == am.ERROR:
                config.frame = 3 * session.lanes
            await session.power_up()
            plan = session.plan(config)
            alignment = session.alignment(plan, config)
            if state == am.IDLE:
                await chip.configure(config)
            else:
                await alignment.begin()
                plan.train(session.first_number(plan), 4)
                await chip.cycles(CHECK_FAILED_ERROR + 8)
                align = await chip.align_status()
                session.cases.equal(state, align.state, chip.cycle(), "testbench", f"{label}: state before the command")
            await chip.write("CMD", CMD_ALIGN_STOP)
        requests = alignment.responder.requests
        await chip.cycles(2)
        session.cases.equal(0, read_int(chip.ports.div_reset_req), chip.cycle(), "Alignment", f"{label}: div_reset_req")
        align = await chip.align_status()
        session.cases.equal((am.IDLE, am.CAUSE_NONE, 0), (align.state, align.cause, align.aligned), chip.cycle(), "Alignment", f"{label}: STATE, CAUSE, ALIGNED")
        status = await chip.take_irqs()
        if state != am.LOCKED:
            session.cases.equal(0, status >> IRQ_LOCKED & 1, chip.cycle(), "Alignment", f"{label}: IRQ_LOCKED")
        await check_free_running(session, alignment, plan, label)
        session.cases.equal(requests, alignment.responder.requests, chip.cycle(), "Alignment", f"{label}: divider reset requests after the stop")
        session.cases.equal(am.IDLE, (await chip.align_status()).state, chip.cycle(), "Alignment", f"{label}: STATE later")
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_two_commands_in_one_write(dut):
    """COMMIT and SYSREF_ARM act beside other bits, ALIGN_STOP wins over ALIGN_START, which wins over RELOCK."""
    session = Session(dut, "test_two_commands_in_one_write")
    chip = session.chip

    # COMMIT with ALIGN_START and RELOCK from IDLE: a normal alignment and one commit
    config = session.config()
    command = CMD_COMMIT | CMD_ALIGN_START | CMD_RELOCK
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin(command=command)
    plan.train(session.first_number(plan), 24)
    await chip.cycles(CHECK_FAILED_ERROR + 2)
    align = await chip.align_status()
    session.cases.equal(am.SEARCH, align.state, chip.cycle(), "Collisions", "STATE after COMMIT|ALIGN_START|RELOCK in IDLE")

    # The local frames still have the reset F until the START re-phase
    await chip.at_edge(alignment.command_cycle + RESET_FRAME // session.lanes + 4)
    status = await chip.read("IRQ_STATUS")
    session.cases.equal(1, status >> IRQ_COMMIT_DONE & 1, chip.cycle(), "Collisions", "COMMIT_DONE after COMMIT|ALIGN_START|RELOCK")
    when = await session.lock(alignment)
    if when is not None:
        await session.stream(alignment, periods=2)
        alignment.check_head()

        # All three alignment commands while locked: ALIGN_STOP wins
        requests = alignment.responder.requests
        await chip.write("CMD", CMD_ALIGN_STOP | CMD_ALIGN_START | CMD_RELOCK)
        await Timer(2 * plan.period_fs, "fs")
        align = await chip.align_status()
        session.cases.equal((am.IDLE, am.CAUSE_NONE), (align.state, align.cause), chip.cycle(), "Collisions", "STATE, CAUSE after ALIGN_STOP|ALIGN_START|RELOCK")
        session.cases.equal(requests, alignment.responder.requests, chip.cycle(), "Collisions", "divider reset requests after ALIGN_STOP|ALIGN_START|RELOCK")

    # SYSREF_ARM beside ALIGN_STOP in one-shot mode
    config = session.config(mode=am.ONE_SHOT, edges_n=1)
    await chip.configure(config)
    await chip.write("CMD", CMD_ALIGN_STOP | CMD_SYSREF_ARM)
    await chip.cycles(2)
    status = await chip.sysref_status()
    align = await chip.align_status()
    session.cases.equal((am.IDLE, 1), (align.state, status.armed), chip.cycle(), "Collisions", "STATE, SYSREF_STATUS.ARMED after ALIGN_STOP|SYSREF_ARM")
    session.finish()
