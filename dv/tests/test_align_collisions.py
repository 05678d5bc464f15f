"""Resets and restarts that meet a running or finished alignment, on the alignment harness."""

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from harness.instants import CH_IRQ_LOST, CMD_ALIGN_START, IRQ_ALIGN_ERROR, bits, read_int
from model import align_model as am
from test_align import WATCHDOG_US, Session, check_free_running, request_due, start_and_lock

BUILDS = ("small", "large")
TOPLEVEL = "rsl_chip4_tb"
EXTRA_SOURCES = ["dv/harness/rsl_chip4_tb.sv"]
TIMEOUT = 600

CH_IRQ_EVENTS = 0x3F
RESET_CYCLES = 8

# An ADC reset asserted this many cycles ahead of c_rel lies in START with the default settle time
START_LEAD = 14

# The core sees an ADC reset through the running flop and a two-flop synchronizer, well within this
STOP_SEEN_CYCLES = 6

# The aligned flag falls in t + 1, and a beat carries the flag of its pop cycle
ALIGNED_FALL = 1

# ALIGN_ERROR reads set one cycle after the first ERROR cycle, and irq follows one cycle later
IRQ_AFTER_ERROR = 2


class BeatLog:
    """TVALID and TUSER of every channel in every core cycle."""

    def __init__(self, chip):
        self.chip = chip
        self.rows = {}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        ports = self.chip.ports
        while True:
            await RisingEdge(ports.clk)
            await ReadOnly()
            self.rows[self.chip.cycle()] = (read_int(ports.m_axis_tvalid), read_int(ports.m_axis_tuser), read_int(ports.div_reset_req))

    def beat(self, cycle, channel):
        valid, user, _ = self.rows[cycle]
        return bits(user, 32 * channel, 32) if valid >> channel & 1 else None

    def request(self, cycle):
        return self.rows[cycle][2]

    def stop(self):
        self.task.cancel()


async def hold_core_reset(session, cycles):
    """rst_n low from a quarter cycle after an edge, with the outputs checked in every reset cycle."""
    chip, cases = session.chip, session.cases
    ports = chip.ports
    await RisingEdge(ports.clk)
    await Timer(chip.grid.core_fs // 4, "fs")
    ports.rst_n.value = 0
    start = chip.cycle()
    await Timer(1, "fs")
    cases.equal(0, read_int(ports.m_axis_tvalid), start, "Top-level ports", "TVALID right after rst_n fell")
    for _ in range(cycles):
        await RisingEdge(ports.clk)
        await ReadOnly()
        for name in ("m_axis_tvalid", "div_reset_req", "trim_load", "pready"):
            cases.equal(0, read_int(getattr(ports, name)), chip.cycle(), "Core reset alone", f"{name} during the core reset")
    await RisingEdge(ports.clk)
    ports.rst_n.value = 1
    return start


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_core_reset_while_locked(dut):
    """A core reset while LOCKED clears the alignment, the streams run free after it, and a new ALIGN_START locks cleanly."""
    session = Session(dut, "test_core_reset_while_locked")
    config = session.config()
    alignment, plan, first, when = await start_and_lock(session, config, train=60)
    if when is None:
        session.finish()
        return
    chip, cases = session.chip, session.cases
    await session.stream(alignment, periods=1)
    alignment.check_stream()
    chip.enable_checks(False)
    cases.equal(1, read_int(chip.ports.m_axis_tvalid) & 1, chip.cycle(), "testbench", "TVALID before the core reset")

    await hold_core_reset(session, RESET_CYCLES)
    await chip.cycles(4)
    align = await chip.align_status()
    cycle = chip.cycle()
    got = (align.state, align.cause, align.locked, align.aligned, align.edge_count, align.tries)
    cases.equal((am.IDLE, am.CAUSE_NONE, 0, 0, 0, 0), got, cycle, "Core reset alone", "STATE, CAUSE, LOCKED, ALIGNED, EDGE_COUNT, DIVRESET_TRIES after the core reset")
    cases.equal(0, await chip.read("LOCK_COUNT"), cycle, "Register map", "LOCK_COUNT after the core reset")
    cases.equal(0, await chip.read("IRQ_STATUS"), cycle, "Register map", "IRQ_STATUS after the core reset")
    cases.equal(0, bits(await chip.read("STATUS"), 8, 2), cycle, "Register map", "STATUS.LOCKED and ALIGNED after the core reset")
    requests = alignment.responder.requests
    await check_free_running(session, alignment, plan, "after the core reset")
    cases.equal(requests, alignment.responder.requests, chip.cycle(), "Core reset alone", "divider reset requests after the core reset")

    # A clean alignment from the reset defaults
    alignment.responder.resets.clear()
    await alignment.begin()
    when = await session.lock(alignment, limit_periods=config.edges_n + config.ref_periods + 6)
    if when is not None:
        await session.stream(alignment)
        alignment.check_head()
        align = await chip.align_status()
        cases.equal((am.LOCKED, 1, 1), (align.state, align.aligned, align.tries), chip.cycle(), "Alignment", "STATE, ALIGNED, DIVRESET_TRIES after the re-alignment")
        cases.equal(1, await chip.read("LOCK_COUNT"), chip.cycle(), "Register map", "LOCK_COUNT after the re-alignment")
        await session.expect_irqs(alignment, 0)
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_align_start_while_locked(dut):
    """ALIGN_START in LOCKED searches again, clears TUSER.ALIGN, keeps the index running until the request and locks again."""
    session = Session(dut, "test_align_start_while_locked")
    config = session.config()
    alignment, plan, first, when = await start_and_lock(session, config, train=60)
    if when is None:
        session.finish()
        return
    chip, cases = session.chip, session.cases
    lanes, period = session.lanes, config.period
    await session.stream(alignment, periods=1)
    alignment.check_stream()
    await chip.take_irqs()
    log = BeatLog(chip)
    alignment.responder.resets.clear()
    chip.enable_checks(False)
    t = await chip.write("CMD", CMD_ALIGN_START) + 1
    alignment.start_fs = int(get_sim_time("fs"))
    alignment.command_cycle = t
    await chip.cycles(4)
    align = await chip.align_status()
    cases.equal((am.SEARCH, am.CAUSE_NONE, 0), (align.state, align.cause, align.locked), chip.cycle(), "Alignment", "STATE, CAUSE, LOCKED after ALIGN_START in LOCKED")

    when = await session.lock(alignment, limit_periods=config.edges_n + config.ref_periods + 6)
    if when is not None:
        resets = alignment.responder.resets
        request = chip.cycle_of(resets[0].request_fs) if resets else None
        release = alignment.prediction.release_edge - 1
        for channel in range(session.channels):
            where = f"ch {channel}"
            gaps = [c - t for c in range(t, request) if log.beat(c, channel) is None]
            cases.equal([], gaps, chip.cycle(), "Ingress flush", f"{where} cycles without TVALID between ALIGN_START (t) and the request in t+{request - t}")
            jumps = []
            previous = None
            for c in range(t, request):
                user = log.beat(c, channel)
                if user is None:
                    continue
                index = bits(user, 0, 25)
                if previous is not None and index != (previous + lanes) % period:
                    jumps.append(c - t)
                previous = index
            cases.equal([], jumps[:4], chip.cycle(), "Sample index", f"{where} INDEX steps other than L before the request")
            clear_from = t + ALIGNED_FALL + am.POP_TO_PORT
            wrong = [c - t for c in range(t, release) if log.beat(c, channel) is not None and bits(log.beat(c, channel), 30, 1) != (c < clear_from)]
            cases.equal([], wrong[:4], chip.cycle(), "Output stream", f"{where} beats whose TUSER.ALIGN is not set before t+{clear_from - t} and clear from then until the new release")
        await session.stream(alignment)
        alignment.check_head()
        align = await chip.align_status()
        cases.equal((am.LOCKED, 1, 1, am.CAUSE_NONE), (align.state, align.aligned, align.tries, align.cause), chip.cycle(), "Alignment", "STATE, ALIGNED, DIVRESET_TRIES, CAUSE after the restart")
        cases.equal(2, await chip.read("LOCK_COUNT"), chip.cycle(), "Register map", "LOCK_COUNT after the restart")
        cases.equal(1, alignment.responder.requests, chip.cycle(), "Alignment", "divider reset requests of the restart")
    log.stop()
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_adc_reset_holds_request(dut):
    """An ADC reset of one enabled channel across the due cycle delays the request until its write side runs again."""
    session = Session(dut, "test_adc_reset_holds_request")
    config = session.config(period=128 * session.lanes, frame=32 * session.lanes)
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin()
    plan.train(session.first_number(plan), 30)
    chip, cases = session.chip, session.cases
    result = am.search(alignment.search_edges(), config)
    if not cases.check(result is not None, chip.cycle(), "a completed SEARCH", "too few edges planned", "testbench"):
        session.finish()
        return
    due = request_due(chip, result, config)
    held = session.channels - 1
    log = BeatLog(chip)

    # DIVRESET starts P/(2L) - 1 cycles ahead of the due cycle
    await chip.at_edge(due - 12)
    chip.adc_reset(held, True)
    await chip.at_edge(due + RESET_CYCLES)
    chip.adc_reset(held, False)
    released = chip.cycle()
    when = await session.lock(alignment, check_search=False)
    resets = alignment.responder.resets
    request = chip.cycle_of(resets[0].request_fs) if resets else None
    cases.check(request is not None and request > released, chip.cycle(), f"a request after the ADC reset ended in {released}", request, "Divider reset request", "div_reset_req rise cycle")
    early = [c for c in range(due - 12, released) if log.request(c)]
    cases.equal([], early[:1], chip.cycle(), "Divider reset request", "div_reset_req high with an enabled write side in ADC reset")
    session.log.info("request due in %d, ADC reset %d to %d, request rose in %s", due, due - 12, released, request)
    if when is not None:
        cases.equal(1, alignment.responder.requests, chip.cycle(), "Alignment, DIVRESET", "divider reset requests")
        await session.stream(alignment)
        alignment.check_head()
        alignment.check_stream()
        lost = await chip.read("CH_IRQ_STATUS")
        cases.equal(1, lost >> (8 * held + CH_IRQ_LOST) & 1, chip.cycle(), "ADC reset of channel c alone", f"ch {held} CH_IRQ_LOST")
        cases.equal(0, lost & CH_IRQ_EVENTS, chip.cycle(), "ADC reset of channel c alone", "ch 0 CH_IRQ bits")
    log.stop()
    session.finish()


async def reset_in_state(session, label, wait_for):
    """One alignment with the last channel's ADC reset placed by wait_for, which must end in ERROR with cause START_LATE from c_rel."""
    config = session.config()
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    rises = session.watch_irq()
    await alignment.begin(irq_enable=1 << IRQ_ALIGN_ERROR)
    plan.train(session.first_number(plan), 30)
    chip, cases = session.chip, session.cases
    held = session.channels - 1
    at = await wait_for(chip, alignment)
    if at is None:
        cases.check(False, chip.cycle(), f"{label}: the state to reset in", "not reached", "testbench")
        return
    chip.adc_reset(held, True)
    await chip.cycles(RESET_CYCLES)
    chip.adc_reset(held, False)

    await Timer(config.ref_periods * plan.period_fs + 4 * plan.period_fs, "fs")
    cycle = chip.cycle()
    align = await chip.align_status()
    status = await chip.read("CH_IRQ_STATUS")
    cases.equal(1, status >> (8 * held + CH_IRQ_LOST) & 1, cycle, "ADC reset of channel c alone", f"{label}: ch {held} CH_IRQ_LOST")
    cases.equal(0, status & CH_IRQ_EVENTS, cycle, "ADC reset of channel c alone", f"{label}: ch 0 CH_IRQ bits")
    got = (align.state, align.cause, align.aligned, alignment.responder.requests)
    cases.equal((am.ERROR, am.CAUSE_START_LATE, 0, 1), got, cycle, "Alignment timing, SETTLE, START and RELEASE", f"{label}: STATE, CAUSE, ALIGNED, divider reset requests")
    if cases.check(alignment.prediction is not None, cycle, "a divider edge", "none", "testbench", label):
        c_rel = alignment.prediction.release_edge - 1
        cases.check(at + STOP_SEEN_CYCLES <= c_rel - 1, cycle, f"the ADC reset from cycle {at} seen by c_rel - 1 = {c_rel - 1}", at, "testbench", label)
        cases.equal([c_rel + IRQ_AFTER_ERROR], rises, cycle, "Alignment timing, SETTLE, START and RELEASE", f"{label}: irq rises for ALIGN_ERROR, c_rel {c_rel}")
    alignment.stop()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_adc_reset_in_flush_and_settle(dut):
    """An ADC reset of one enabled channel while the request's flush runs, during SETTLE and during START."""
    session = Session(dut, "test_adc_reset_in_flush_and_settle")

    async def after_request(chip, alignment):
        await RisingEdge(chip.ports.div_reset_req)
        await chip.cycles(1)
        return chip.cycle()

    async def in_settle(chip, alignment):
        await RisingEdge(chip.ports.div_reset_ack)
        await chip.cycles(4)
        align = await chip.align_status()
        return chip.cycle() if align.state == am.SETTLE else None

    async def in_start(chip, alignment):
        await RisingEdge(chip.ports.div_reset_ack)
        if alignment.prediction is None:
            return None
        await chip.at_edge(alignment.prediction.release_edge - 1 - START_LEAD)
        align = await chip.align_status()
        return chip.cycle() if align.state == am.START else None

    placements = (("ADC reset in the ingress flush", after_request), ("ADC reset in SETTLE", in_settle), ("ADC reset in START", in_start))
    for label, wait_for in placements:
        await reset_in_state(session, label, wait_for)
    session.finish()
