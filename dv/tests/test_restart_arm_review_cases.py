"""Restart arm review cases: CH_ENABLE changes, free writing up to the flush, commands, ADC resets and pair mode beside a divider edge right after the request."""

import dataclasses
import os

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, First, ReadOnly, RisingEdge, Timer

from harness.instants import CMD_ALIGN_START, CMD_ALIGN_STOP, IRQ_ALIGN_ERROR, IRQ_CONFIG_ERROR, bits, read_int
from model import align_model as am
from test_align import CHECK_FAILED_ERROR, EVENT_IRQS, ONE_SHOT_REQUEST, READ_SPREAD, WATCHDOG_US, Session, check_error_cycle, request_due
from test_align_corners import FREE_FRAME, FREE_PERIOD, free_run_errors
from test_align_limits import channel_irqs
from test_divider_edge_after_request import ACK_AFTER_RESTART, PULSE_HIGH, clear_checker, clock_settings, one_shot_config
from test_pair_mode import check_pair_select, watch_pair_select

BUILDS = ("small", "large")
TOPLEVEL = "rsl_chip4_tb"
EXTRA_SOURCES = ["dv/harness/rsl_chip4_tb.sv"]
TIMEOUT = 600

BUILD = os.environ.get("RSL_BUILD", "small")

VALUE_MOD = 4096
ALL_CHANNEL_IRQS = 0xFFFFFFFF
CH_IRQ_EVENTS = 0x3F
CH_IRQ_UNDERFLOW = 2
CH_IRQ_LOST = 3
STREAM_PERIODS = 2

# Cycles after the power-up reset by which every channel streams in free mode
FREE_STREAM_CYCLES = 48

# The restart arm rises six cycles before the request can first rise
ARM_LEAD = 6

# An ADC reset that spans the arm's rise: low from 12 cycles before the due cycle to 2 before it
RESET_START_LEAD = 12
RESET_END_LEAD = 2

# Cycles for which STATUS is polled after the ADC reset ends
RUNNING_POLL_LIMIT = 64

# The acknowledge of a held request falls during cycle n and the request is high from n + 3
ACK_TO_REQUEST = 3

# Cycles after the due cycle for which a stale acknowledge holds the request, well short of the
# next grid edge P/2 later
ACK_HOLD_RANGE = (24, 48)

# An acknowledge that outlasts the lock and the next command
STALE_RELEASE_CYCLES = 1 << 20

# One-shot pulse of a first alignment that a command then ends, late enough for any restart tracking
FIRST_PULSE_AFTER = 8

# Acknowledge delay that keeps the first request high while the command arrives
LONG_ACK_CYCLES = 24

# Command cycle after the restart word of the first alignment, or before its release
COMMAND_AFTER_RESTART = 4
COMMAND_BEFORE_RELEASE = 2

# Cycles watched after a failed configuration check
CONFIG_WATCH_CYCLES = 96


class PortLog:
    """TVALID, TUSER and TDATA of every channel, read after each core clock edge."""

    def __init__(self, session):
        self.chip = session.chip
        self.rows = {}
        session.tracers.append(cocotb.start_soon(self.run()))

    async def run(self):
        ports = self.chip.ports
        while True:
            await RisingEdge(ports.clk)
            await ReadOnly()
            self.rows[self.chip.cycle()] = (read_int(ports.m_axis_tvalid), read_int(ports.m_axis_tuser), read_int(ports.m_axis_tdata))

    def stretches(self, channel, start, end):
        """Unbroken stretches of beats in cycles start..end - 1, each a list of (cycle, TUSER, TDATA)."""
        width = 16 * self.chip.lanes
        result, current = [], None
        for cycle in range(start, end):
            row = self.rows.get(cycle)
            if row is not None and row[0] >> channel & 1:
                if current is None:
                    current = []
                    result.append(current)
                current.append((cycle, bits(row[1], 32 * channel, 32), bits(row[2], width * channel, width)))
            else:
                current = None
        return result


def report_free_errors(session, run, frame, period, head, what, judge_align=True):
    for kind, (count, first) in free_run_errors(run, session.lanes, frame, period, head).items():
        if kind != "align" or judge_align:
            session.cases.check(False, run[0][0], f"free-mode beats with F = {frame}, P = {period}", f"{count} beats off, first at {first}", "Ingress", f"{what}: {kind}")


def check_unbroken(session, log, start, end, frame, period, what, judge_align=True):
    """Every channel has a beat in every cycle from start to end, in order and with its frame starts."""
    for channel in range(session.channels):
        runs = log.stretches(channel, start, end + 1)
        spans = [(run[0][0], run[-1][0]) for run in runs]
        where = f"{what}: ch {channel}"
        session.log.info("%s: stretches %s in cycles %d..%d", where, spans, start, end)
        if session.cases.equal([(start, end)], spans, end, "Ingress", f"{where} stretches of TVALID in cycles {start}..{end}"):
            report_free_errors(session, runs[0], frame, period, False, where, judge_align)


async def expect_channel_irqs(session, what, required=None, optional=None):
    """CH_IRQ_STATUS, cleared after reading: the bits that required gives a channel set, those in optional free, no others."""
    chip, cases = session.chip, session.cases
    required, optional = required or {}, optional or {}
    word = await chip.read("CH_IRQ_STATUS")
    for channel in range(session.channels):
        got = bits(word, 8 * channel, 8) & CH_IRQ_EVENTS & ~optional.get(channel, 0)
        cases.equal(channel_irqs(required.get(channel, 0), 0), channel_irqs(got, 0), chip.cycle(), "Interrupts", f"{what}: ch {channel} CH_IRQ_STATUS")
    await chip.write("CH_IRQ_STATUS", ALL_CHANNEL_IRQS)


async def wait_request(session, where, limit_cycles=3 * ONE_SHOT_REQUEST):
    """The cycle in which div_reset_req rises, within limit_cycles, or None."""
    chip = session.chip
    if not read_int(chip.ports.div_reset_req):
        await First(RisingEdge(chip.ports.div_reset_req), Timer(limit_cycles * chip.grid.core_fs, "fs"))
    if not session.cases.equal(1, read_int(chip.ports.div_reset_req), chip.cycle(), "Alignment timing, Divider reset request", f"{where}: request"):
        return None
    return chip.cycle_of(int(get_sim_time("fs")))


def instant_fs(session, instant):
    """Rise time that puts an unflagged edge on the given sample."""
    sample = session.grid.sample_fs
    return instant * sample - sample // 2


async def pulse_after_request(session, alignment, after, lane, where):
    """Waits for the one-shot request and places the pulse in word cycle r + after on a lane. Returns (r, rise) or None."""
    chip = session.chip
    r = await wait_request(session, where)
    if r is None:
        return None
    nominal = chip.clock.lane0(r + after + 1) + lane
    rise = alignment.plan.one_shot(instant_fs(session, nominal), high=PULSE_HIGH)
    edge = am.capture_edge(rise, session.grid, alignment.plan.window, alignment.config.margin_side)
    session.cases.equal((nominal, r + after), (edge.resolved, am.word_cycle(edge.nominal, chip.clock)), r, "testbench", f"{where}: resolved sample and word cycle of the pulse")
    t = alignment.command_cycle
    session.cases.equal(t + ONE_SHOT_REQUEST, r, r, "Alignment timing, Divider reset request", f"{where}: one-shot div_reset_req rise cycle (t + 13)")
    return r, rise


async def check_lock(session, alignment, rise, tries, lock_count, where, channels=None, divider=True):
    """Lock on the given divider edge, status, head beats and stream. True when it locked."""
    chip, cases = session.chip, session.cases
    when = await session.lock(alignment, check_search=False)
    align = await chip.align_status()
    got = (align.state, align.cause, align.locked, align.tries)
    cases.equal((am.LOCKED, am.CAUSE_NONE, 1, tries), got, chip.cycle(), "Alignment timing, Restart arm", f"{where}: STATE, CAUSE, LOCKED, DIVRESET_TRIES")
    done = alignment.responder.done()
    if divider:
        cases.equal(rise, done[-1].rise_fs if done else None, chip.cycle(), "Alignment timing, Divider reset request", f"{where}: divider edge rise (fs)")
    if when is None:
        return False
    await session.stream(alignment, periods=STREAM_PERIODS, channels=channels)
    alignment.check_head(channels=channels)
    cases.equal(lock_count, await chip.read("LOCK_COUNT"), chip.cycle(), "Register map", f"{where}: LOCK_COUNT")
    return True


def random_placement(session):
    """Lane of the pulse and the ADC cycles from the request to the drop of adc_valid."""
    return session.random.randrange(session.lanes), session.random.randrange(2)


# CH_ENABLE taken by the alignment


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_channel_enable_changes_with_the_alignment(dut):
    """One-shot ALIGN_START from reset with CH_ENABLE = 0b01, then with every channel, each with its pulse in r + 1."""
    session = Session(dut, "test_channel_enable_changes_with_the_alignment")
    chip, cases, lanes = session.chip, session.cases, session.lanes
    free = list(range(1, session.channels))
    single = dataclasses.replace(one_shot_config(session), ch_enable=1)
    everyone = dataclasses.replace(single, ch_enable=(1 << session.channels) - 1)
    await session.power_up(clock_settings(session))
    log = PortLog(session)
    await chip.cycles(FREE_STREAM_CYCLES)
    await chip.write("CH_IRQ_STATUS", ALL_CHANNEL_IRQS)

    # Channel 0 alone
    lane, hold = random_placement(session)
    where = f"CH_ENABLE 0b01, pulse in r+1 lane {lane}, hold {hold}"
    plan = session.plan(single)
    alignment = session.alignment(plan, single, responder=dict(hold_cycles=hold, ack_cycles=ACK_AFTER_RESTART))
    await alignment.begin()
    t = alignment.command_cycle
    placed = await pulse_after_request(session, alignment, 1, lane, where)
    if placed is None:
        session.finish()
        return
    r, rise = placed
    await clear_checker(session, alignment, r, where)
    locked = await check_lock(session, alignment, rise, 1, 1, where, channels=[0])
    await session.expect_irqs(alignment, 0, what=f"{where}: event interrupts")
    await expect_channel_irqs(session, where)

    # The disabled channels are flushed by the request and start over at INDEX 0 from the restart word on
    end = chip.cycle()
    done = alignment.responder.done()
    nominal = done[-1].nominal if done else None
    for channel in free:
        what = f"{where}: disabled ch {channel}"
        runs = log.stretches(channel, t, end)
        session.log.info("%s: stretches (first cycle, last cycle, head INDEX) %s", what, [(run[0][0], run[-1][0], bits(run[0][1], 0, 25)) for run in runs])
        if not cases.equal(2, len(runs), end, "Disabled channels", f"{what}: stretches of TVALID from t"):
            continue
        before, after = runs
        cases.check(before[-1][0] >= r - 1, before[-1][0], f"TVALID up to the request in cycle {r}", "an earlier fall", "Ingress", what)
        report_free_errors(session, before, FREE_FRAME, FREE_PERIOD, False, f"{what} before the request")
        report_free_errors(session, after, single.frame, single.period, True, f"{what} after the restart")
        if nominal is not None:
            head = bits(after[0][2], 4, 12)
            offset = (head - nominal) % VALUE_MOD
            cases.check(offset < VALUE_MOD // 2 and offset % lanes == 0, after[0][0], f"a word from the restart word (lane 0 {nominal % VALUE_MOD}) on", head, "Disabled channels", f"{what}: lane 0 of the head beat")
    if not locked:
        session.finish()
        return

    # Every channel, so the channels that ran free are counted from the new restart word
    lane, hold = random_placement(session)
    where = f"every channel after 0b01, pulse in r+1 lane {lane}, hold {hold}"
    alignment.config = everyone
    alignment.responder.hold_cycles = hold
    alignment.responder.resets.clear()
    await alignment.begin()
    placed = await pulse_after_request(session, alignment, 1, lane, where)
    if placed is not None:
        r, rise = placed
        await clear_checker(session, alignment, r, where)
        await check_lock(session, alignment, rise, 1, 2, where)
        await session.expect_irqs(alignment, 0, what=f"{where}: event interrupts")
        await expect_channel_irqs(session, where)
    session.finish()


# Writing stops only at the request's flush


class ValidTrace:
    """adc_valid and lane 0 of every word of one channel, read mid-cycle at the falling ADC clock edge."""

    def __init__(self, session, channel):
        self.chip = session.chip
        self.channel = channel
        self.top = session.dut.g_chip[self.chip.number]
        self.rows = []
        session.tracers.append(cocotb.start_soon(self.run()))

    async def run(self):
        chip, channel = self.chip, self.channel
        clock = getattr(chip.ports, f"adc_clk{channel}")
        half = chip.grid.core_fs // 2
        width = 12 * chip.lanes
        while True:
            await FallingEdge(clock)
            data = read_int(self.top.adc_data) >> (width * channel)
            self.rows.append((int(get_sim_time("fs")) - half, read_int(self.top.adc_valid) >> channel & 1, bits(data, 0, 12)))

    def last_before_gap(self, after_fs):
        """Lane 0 of the last valid word before the first gap in adc_valid after after_fs, or None."""
        previous = None
        for time_fs, valid, lane0 in self.rows:
            if valid:
                previous = lane0
            elif time_fs > after_fs:
                return previous
        return None


async def free_start_from_reset(session, log, config):
    """Periodic ALIGN_START from reset: the streams run unbroken up to the request, with no event."""
    chip = session.chip
    where = "periodic start from reset"
    plan = session.plan(config)
    alignment = session.alignment(plan, config, responder=dict(release_cycles=STALE_RELEASE_CYCLES))
    await alignment.begin()
    t = alignment.command_cycle
    plan.train(session.first_number(plan), 40)
    result = am.search(alignment.search_edges(), config)
    when = await session.lock(alignment)
    resets = alignment.responder.resets
    r = chip.cycle_of(resets[0].request_fs) if resets else None
    session.log.info("%s: t %d, DIVRESET from %d, request due %d, rose %s", where, t, am.word_cycle(result.last.nominal, chip.clock) + 7, request_due(chip, result, config), r)
    if r is not None:
        check_unbroken(session, log, t, r - 1, FREE_FRAME, FREE_PERIOD, where)
    if when is None:
        return None
    await session.stream(alignment, periods=STREAM_PERIODS)
    alignment.check_head()
    await session.expect_irqs(alignment, 0, what=f"{where}: event interrupts")
    await expect_channel_irqs(session, where)
    return alignment


async def start_with_stale_acknowledge(session, log, alignment):
    """ALIGN_START from LOCKED while the acknowledge of the last request is still high.

    The request waits for the acknowledge while the arm is up, so the words written after the arm
    reach the ports before the request. Beats stop at the port from the request cycle on for a
    stream that the FSM released, so the stream is judged up to the cycle before it.
    """
    chip, cases, config, plan = session.chip, session.cases, alignment.config, alignment.plan
    where = "periodic start with a stale acknowledge"
    cases.equal(1, read_int(chip.ports.div_reset_ack), chip.cycle(), "testbench", f"{where}: acknowledge still high")
    responder = alignment.responder
    responder.resets.clear()
    await alignment.begin()
    t = alignment.command_cycle
    result = am.search(alignment.search_edges(), config)
    due = request_due(chip, result, config)
    fall = due + session.random.randrange(*ACK_HOLD_RANGE)
    await chip.at_edge(fall)
    await Timer(chip.grid.core_fs // 4, "fs")
    cases.equal(0, read_int(chip.ports.div_reset_req), chip.cycle(), "Alignment timing, Divider reset request", f"{where}: request while the acknowledge is high")
    responder.stop()
    responder.release_cycles = 2
    responder.start()
    r = await wait_request(session, where)
    session.log.info("%s: t %d, request due %d, acknowledge fell in %d, request rose %s", where, t, due, fall, r)
    if r is None:
        return
    cases.equal(fall + ACK_TO_REQUEST, r, r, "Alignment timing, Divider reset request", f"{where}: request rise after the acknowledge fell in cycle {fall}")
    check_unbroken(session, log, t, r - 1, config.frame, config.period, where, judge_align=False)
    later = [edge for edge in plan.edges(config.margin_side) if edge.nominal >= chip.clock.lane0(r + 1)]
    if await check_lock(session, alignment, later[0].rise_fs if later else None, 1, 2, where):
        await session.expect_irqs(alignment, 0, what=f"{where}: event interrupts")
        await expect_channel_irqs(session, where)


async def start_beside_a_disabled_channel(session, log, config):
    """Periodic ALIGN_START with a channel disabled before and after: it is not flushed, so its port shows every word up to the gap."""
    chip, cases, lanes = session.chip, session.cases, session.lanes
    free = list(range(1, session.channels))
    config = dataclasses.replace(config, ch_enable=1)
    where = "periodic start beside disabled channels"
    await chip.configure(config)
    await chip.write("CMD", CMD_ALIGN_STOP)
    await chip.cycles(2 * config.period // lanes)
    await chip.write("CH_IRQ_STATUS", ALL_CHANNEL_IRQS)
    traces = {channel: ValidTrace(session, channel) for channel in free}
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin()
    t = alignment.command_cycle
    plan.train(session.first_number(plan), 24)
    if not await check_lock(session, alignment, None, 1, 1, where, channels=[0], divider=False):
        return
    session.check_divider(alignment)
    resets = alignment.responder.resets
    r = chip.cycle_of(resets[0].request_fs)
    end = chip.cycle()
    for channel in free:
        what = f"{where}: ch {channel}"
        runs = log.stretches(channel, t, end)
        last = traces[channel].last_before_gap(resets[0].request_fs)
        session.log.info("%s: request %d, stretches %s, last word before the gap %s", what, r, [(run[0][0], run[-1][0]) for run in runs], last)
        if not cases.equal(2, len(runs), end, "Ingress flush", f"{what}: stretches of TVALID from t"):
            continue
        before, after = runs
        cases.check(before[-1][0] > r, before[-1][0], f"TVALID after the request in cycle {r}", "an earlier fall", "Ingress flush", what)
        cases.equal(last, bits(before[-1][2], 4, 12), before[-1][0], "Ingress", f"{what}: lane 0 of the last beat before the underflow, the last word before the gap")
        report_free_errors(session, before, config.frame, config.period, False, f"{what} before the underflow")
        report_free_errors(session, after, config.frame, config.period, True, f"{what} after the underflow")
    await expect_channel_irqs(session, where, required={channel: 1 << CH_IRQ_UNDERFLOW for channel in free})


async def failed_one_shot_check(session, log):
    """One-shot ALIGN_START with P not a multiple of F: ERROR CONFIG in t + 12, no request, and no word lost."""
    chip, cases, lanes = session.chip, session.cases, session.lanes
    config = dataclasses.replace(one_shot_config(session), frame=3 * lanes)
    cases.check(not config.legal(session.channels), 0, "an illegal setting", config, "testbench")
    where = "one-shot start with F = 3L"
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin(irq_enable=(1 << IRQ_ALIGN_ERROR) | (1 << IRQ_CONFIG_ERROR))
    t = alignment.command_cycle
    rises = session.watch_irq()
    await chip.at_edge(t + CONFIG_WATCH_CYCLES)
    end = chip.cycle()
    check_error_cycle(session, rises, t + CHECK_FAILED_ERROR, "Alignment timing, Configuration check", where)
    cases.equal(0, alignment.responder.requests, end, "Alignment timing, Configuration check", f"{where}: divider reset requests")
    check_unbroken(session, log, t, end - 1, FREE_FRAME, FREE_PERIOD, where)
    align = await chip.align_status()
    cases.equal((am.ERROR, am.CAUSE_CONFIG), (align.state, align.cause), chip.cycle(), "Alignment", f"{where}: STATE and CAUSE")
    status = await chip.read("IRQ_STATUS")
    expected = (1 << IRQ_ALIGN_ERROR) | (1 << IRQ_CONFIG_ERROR)
    cases.equal(f"0x{expected:03X}", f"0x{status & (EVENT_IRQS | expected):03X}", chip.cycle(), "Alignment timing, Restart arm", f"{where}: IRQ_STATUS")
    await expect_channel_irqs(session, where)


async def fresh_streams(session):
    """Power-up, and a port log once every channel streams in free mode."""
    await session.power_up()
    log = PortLog(session)
    await session.chip.cycles(FREE_STREAM_CYCLES)
    await session.chip.write("CH_IRQ_STATUS", ALL_CHANNEL_IRQS)
    return log


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_writing_stops_only_at_the_flush(dut):
    """Free-mode writing runs through the arm up to the request's flush: periodic starts from reset, beside disabled channels and with a stale acknowledge, and a one-shot start whose check fails."""
    session = Session(dut, "test_writing_stops_only_at_the_flush")
    config = session.config(period=128 * session.lanes, frame=8 * session.lanes)
    log = await fresh_streams(session)
    alignment = await free_start_from_reset(session, log, config)
    if alignment is not None:
        await start_with_stale_acknowledge(session, log, alignment)
    log = await fresh_streams(session)
    await start_beside_a_disabled_channel(session, log, config)
    log = await fresh_streams(session)
    await failed_one_shot_check(session, log)
    session.finish()


# The arm falls on commands


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_align_start_after_a_counted_restart(dut):
    """A one-shot alignment whose restart word was counted, ended by ALIGN_START in DIVRESET or just before the release, then a pulse in r + 1."""
    session = Session(dut, "test_align_start_after_a_counted_restart")
    chip, cases = session.chip, session.cases
    for placement in ("after the restart word", "before the release"):
        config = one_shot_config(session)
        await session.power_up(clock_settings(session))
        ack_cycles = LONG_ACK_CYCLES if placement == "after the restart word" else ACK_AFTER_RESTART
        plan = session.plan(config)
        alignment = session.alignment(plan, config, responder=dict(ack_cycles=ack_cycles))
        await chip.write("CH_IRQ_STATUS", ALL_CHANNEL_IRQS)
        await alignment.begin()
        where = f"ALIGN_START {placement}"
        placed = await pulse_after_request(session, alignment, FIRST_PULSE_AFTER, session.random.randrange(session.lanes), f"{where}, first alignment")
        if placed is None:
            continue

        # Wait until the first restart word is taken
        responder = alignment.responder
        limit = chip.cycle() + 4 * FIRST_PULSE_AFTER
        while not responder.done() and chip.cycle() < limit:
            await chip.cycles(1)
        if not cases.check(responder.done(), chip.cycle(), "a restart of the first alignment", "none", "testbench", where):
            continue
        first = responder.done()[-1]
        if placement == "after the restart word":
            states = (am.DIVRESET,)
            target = max(chip.cycle_of(first.restart_fs), chip.cycle() + 4) + COMMAND_AFTER_RESTART
        else:
            states = (am.SETTLE, am.START)
            target = alignment.prediction.release_edge - 1 - COMMAND_BEFORE_RELEASE
            await chip.at_edge(target - 8)
        align = await chip.align_status()
        cases.check(align.state in states, chip.cycle(), f"STATE in {states} a few cycles before the command", align.state, "testbench", where)
        chip.enable_checks(False)
        t = await session.command_at(target, CMD_ALIGN_START)
        alignment.command_cycle = t
        alignment.start_fs = int(get_sim_time("fs"))
        align = await chip.align_status()
        cases.equal(am.DIVRESET, align.state, chip.cycle(), "Alignment", f"{where}: STATE after the command")
        session.log.info("%s: first request %d, restart word by %d, command cycle %d, first c_rel %d", where, placed[0], chip.cycle_of(first.restart_fs), t, alignment.prediction.release_edge - 1)

        lane, hold = random_placement(session)
        where = f"{where}, pulse in r+1 lane {lane}, hold {hold}"
        responder.hold_cycles = hold
        placed = await pulse_after_request(session, alignment, 1, lane, where)
        if placed is None:
            continue
        r, rise = placed
        await clear_checker(session, alignment, r, where)
        if await check_lock(session, alignment, rise, 1, 1, where):
            await session.expect_irqs(alignment, 0, what=f"{where}: event interrupts")
            await expect_channel_irqs(session, where)
    session.finish()


# ADC reset across the arm's rise


async def reset_across_arm(session, held, due, what):
    """ADC reset of one channel from due - 12 to due - 2, and STATUS polled until every write side runs again.

    Returns (end of the reset, earliest and latest cycle x in which every write side runs again), or None.
    """
    chip, cases = session.chip, session.cases
    everyone = (1 << session.channels) - 1
    start, end = due - RESET_START_LEAD, due - RESET_END_LEAD

    async def drive():
        await chip.at_edge(start)
        chip.adc_reset(held, True)
        await chip.at_edge(end)
        chip.adc_reset(held, False)

    session.tracers.append(cocotb.start_soon(drive()))
    await chip.at_edge(start + 4)
    reads = []
    while chip.cycle() < end + RUNNING_POLL_LIMIT:
        word, done = await chip.read("STATUS", with_cycle=True)
        reads.append((done, bits(word, 16, 4) == everyone))
        if reads[-1][1] and done > end:
            break
    stopped = [done for done, running in reads if not running]
    if not cases.check(stopped, chip.cycle(), "STATUS.CH_RUNNING low during the ADC reset", reads, "testbench", what):
        return None
    running = [done for done, running in reads if running and done > stopped[-1]]
    if not cases.check(running, chip.cycle(), "STATUS.CH_RUNNING back after the ADC reset", reads, "Clocks, resets and domains", what):
        return None
    session.log.info("%s: ADC reset %d to %d, STATUS reads (done, all running) %s", what, start, end, reads)
    return end, stopped[-1] - READ_SPREAD + 1, running[0]


async def request_cycles(session, alignment, count, limit):
    """Rise cycles of the alignment's requests once there are count of them, or at cycle limit."""
    chip, resets = session.chip, alignment.responder.resets
    while len(resets) < count and chip.cycle() < limit:
        await chip.cycles(1)
    return [chip.cycle_of(reset.request_fs) for reset in resets]


def check_held_request(session, r, due, bounds, what):
    """The request rises in x + 6, x being the first cycle in which every enabled write side runs again."""
    _, low, high = bounds
    earliest, latest = max(due, low + ARM_LEAD), max(due, high + ARM_LEAD)
    session.cases.check(
        r is not None and earliest <= r <= latest,
        r,
        f"x + 6 for x in {low}..{high} (STATUS reads), or the due cycle {due}",
        r,
        "Alignment timing, Restart arm",
        f"{what}: div_reset_req rise cycle",
    )


def word_of_number(session, plan, number):
    return am.word_cycle(am.capture_edge(plan.grid_fs(number), session.grid, plan.window).nominal, session.chip.clock)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_adc_reset_across_the_arm(dut):
    """An ADC reset of one enabled channel across the arm's rise that ends before the due cycle, then the same with the divider edge in r + 1.

    The grid edge lies P/2 after the due cycle, so the second alignment moves the due cycle with an
    off-grid divider edge, whose repeat is due P/2 after it, and ends the reset so that the request,
    held until x + 6, rises one cycle before the next grid edge. The cycles from the end of the
    reset to the request are taken from the first alignment on the same clocks.
    """
    session = Session(dut, "test_adc_reset_across_the_arm")
    chip, cases, lanes = session.chip, session.cases, session.lanes
    held = session.channels - 1
    config = session.config(period=64 * lanes, frame=8 * lanes)
    await session.power_up(clock_settings(session))

    # Due cycle from the SEARCH grid
    where = f"ch {held} in ADC reset across the arm"
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await chip.write("CH_IRQ_STATUS", ALL_CHANNEL_IRQS)
    await alignment.begin()
    first = session.first_number(plan)
    train = config.edges_n + config.ref_periods + 5
    plan.train(first, train)
    result = am.search(alignment.search_edges(), config)
    due = request_due(chip, result, config)
    bounds = await reset_across_arm(session, held, due, where)
    if bounds is None:
        session.finish()
        return
    rises = await request_cycles(session, alignment, 1, due + RUNNING_POLL_LIMIT)
    r = rises[0] if rises else None
    session.log.info("%s: request due %d, rose %s", where, due, r)
    check_held_request(session, r, due, bounds, where)
    later = [edge for edge in plan.edges(config.margin_side) if r is not None and edge.nominal >= chip.clock.lane0(r + 1)]
    if r is None or not await check_lock(session, alignment, later[0].rise_fs if later else None, 1, 1, where):
        session.finish()
        return
    await expect_channel_irqs(session, where, required={held: 1 << CH_IRQ_LOST})
    reset_to_request = r - bounds[0]

    # Second alignment once the first train has passed
    await Timer(max(1, plan.grid_fs(first + train) - int(get_sim_time("fs"))), "fs")
    alignment.responder.resets.clear()
    await alignment.begin()
    t = alignment.command_cycle
    number = plan.number_after(int(get_sim_time("fs")))
    while word_of_number(session, plan, number) < chip.cycle() + 16:
        number += 1
    plan.train(number, config.edges_n)
    result = am.search(alignment.search_edges(), config)
    last = number + config.edges_n - 1
    if not cases.equal(plan.grid_fs(last), result.last.rise_fs if result else None, t, "testbench", "last SEARCH edge"):
        session.finish()
        return
    first_due = request_due(chip, result, config)

    # Off-grid edge whose repeat is due so that the held request rises one cycle before the grid edge
    grid_number = last + 2
    grid_word = word_of_number(session, plan, grid_number)
    due = grid_word - 1 + RESET_END_LEAD - reset_to_request
    half = config.period // 2
    candidates = [chip.clock.lane0(due) + lane - half for lane in range(lanes)]
    off_grid = next(instant for instant in candidates if not am.on_grid(instant, result.last.resolved, config.period))
    off_rise = plan.add(instant_fs(session, off_grid), high=PULSE_HIGH)
    grid_rise = plan.grid_fs(grid_number)
    plan.train(grid_number, 4)
    off_word = am.word_cycle(off_grid, chip.clock)
    cases.check(first_due < off_word and off_word + 7 < due - ARM_LEAD - 3, t, f"the off-grid edge after {first_due} and its drop before {due - ARM_LEAD - 3}", off_word, "testbench", where)
    where = f"ch {held} in ADC reset across the arm of a repeat"
    session.log.info("%s: t %d, first request due %d, off-grid edge in word cycle %d, repeat due %d, grid edge in word cycle %d", where, t, first_due, off_word, due, grid_word)

    bounds = await reset_across_arm(session, held, due, where)
    if bounds is None:
        session.finish()
        return
    requests = alignment.responder.resets
    rises = await request_cycles(session, alignment, 2, grid_word)
    cases.equal(first_due, rises[0] if rises else None, chip.cycle(), "Alignment timing, Divider reset request", f"{where}: first request")
    r = rises[1] if len(rises) > 1 else None
    check_held_request(session, r, due, bounds, where)
    cases.equal(grid_word, r + 1 if r is not None else None, chip.cycle(), "testbench", f"{where}: grid edge in the cycle after the repeat request")
    done = requests[0] if requests else None
    cases.equal(off_rise, done.rise_fs if done else None, chip.cycle(), "Alignment timing, Divider reset request", f"{where}: divider edge of the first request")
    await clear_checker(session, alignment, r if r is not None else chip.cycle(), where)
    if await check_lock(session, alignment, grid_rise, 2, 2, where):
        await expect_channel_irqs(session, where, optional={held: 1 << CH_IRQ_LOST})
    session.finish()


# Pair mode


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=BUILD != "large")
async def test_pair_mode_with_the_pulse_after_the_request(dut):
    """One-shot alignment with PAIR_MODE set for group 0 and the pulse in r + 1: both channels of the pair lock and the merged stream is in order."""
    session = Session(dut, "test_pair_mode_with_the_pulse_after_the_request")
    chip, cases = session.chip, session.cases
    for lane, hold in ((0, 0), (session.lanes - 1, 1), random_placement(session)):
        where = f"pair mode, pulse in r+1 lane {lane}, hold {hold}"
        config = dataclasses.replace(one_shot_config(session), pair_mode=1)
        await session.power_up(clock_settings(session))
        changes = watch_pair_select(session)
        plan = session.plan(config)
        alignment = session.alignment(plan, config, responder=dict(hold_cycles=hold, ack_cycles=ACK_AFTER_RESTART))
        await chip.write("CH_IRQ_STATUS", ALL_CHANNEL_IRQS)
        await alignment.begin()
        placed = await pulse_after_request(session, alignment, 1, lane, where)
        if placed is None:
            continue
        r, rise = placed
        await clear_checker(session, alignment, r, where)
        if not await check_lock(session, alignment, rise, 1, 1, where):
            continue
        check_pair_select(session, alignment, changes, 1)
        entries = chip.checks()
        cases.equal(entries[0]["first_fs"], entries[1]["first_fs"], chip.cycle(), "Pair mode", f"{where}: head beats of the pair in one cycle")
        await session.expect_irqs(alignment, 0, what=f"{where}: event interrupts")
        await expect_channel_irqs(session, where)
    session.finish()
