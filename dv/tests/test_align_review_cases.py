"""Alignment and ingress cases around restarts, arming, illegal settings and frame length changes."""

import dataclasses

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import First, RisingEdge, Timer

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
    IRQ_PERIOD_ERROR,
    REG,
    bits,
    read_int,
)
from model import align_model as am
from test_align import (
    CHECK_FAILED_ERROR,
    CMD_COMMIT,
    IRQ_COMMIT_DONE,
    ONE_SHOT_REQUEST,
    WATCHDOG_US,
    Session,
    check_error_cycle,
    request_due,
    start_and_lock,
)
from test_align_corners import BeatLog, free_run_errors
from test_align_limits import channel_irqs

BUILDS = ("small", "large")
TOPLEVEL = "rsl_chip4_tb"
EXTRA_SOURCES = ["dv/harness/rsl_chip4_tb.sv"]
TIMEOUT = 600

REPORT_MASK = (1 << IRQ_PERIOD_ERROR) | (1 << IRQ_GAP)
CH_IRQ_SLIP = 0
CH_IRQ_UNDERFLOW = 2

# A checkpoint read and its W1C take this many cycles, so no report may be decided in them
CLEAR_SPAN = 6
AFTER_DECISION = 8

# SYSREF_STATUS shows an edge to reads from w + 5 on
STATUS_AFTER_WORD = 5

# The specification gives no cycle from which ARMED reads set after an arm, so the reads come a
# few cycles later
ARM_SHOWN = 4

# With P = 32L and one reference period, SETTLE can end just after the write sides pass their start
# point and the lock fails with START_LATE, so the locks on the shortest P take two
SHORT_PERIOD_REFS = 2

# High time of the pulses that one-shot requests meet, in cycles, so that they may follow closely
SHORT_HIGH = 2


def word_of(chip):
    """Word cycle that holds a sample: the cycle before the edge that samples its capture word."""
    return lambda sample: chip.clock.edge_of(sample)[0] - 1


def instant_fs(session, instant):
    """Rise time that puts an unflagged edge on the given sample."""
    sample = session.grid.sample_fs
    return instant * sample - sample // 2


async def read_from(chip, name, first):
    """Register read whose first access cycle (PREADY low) is `first`."""
    await chip.at_edge(first - 2)
    value, done = await chip.read(name, with_cycle=True)
    assert done == first + 1, f"read of {name} had its first access in cycle {done - 1}, not {first}"
    return value


async def checkpoint(session, reports, first, what):
    """Reads IRQ_STATUS with its first access in cycle `first` and clears what it read."""
    chip = session.chip
    close = [cycle for cycle in am.report_cycles(reports) if first - 1 <= cycle <= first + CLEAR_SPAN]
    session.cases.equal([], close, first, "testbench", f"{what}: decisions beside the checkpoint in cycle {first}")
    value = await read_from(chip, "IRQ_STATUS", first)
    if value:
        await chip.write("IRQ_STATUS", value)
    return value


async def judge_reports(session, reports, since, checkpoints, section, what):
    """PERIOD_ERROR and GAP at each checkpoint against the reports decided since the one before."""
    previous = since
    for first in checkpoints:
        value = await checkpoint(session, reports, first, what)
        expected = am.report_irqs(reports, previous + 1, first)
        session.cases.equal(f"0x{expected:03X}", f"0x{value & REPORT_MASK:03X}", first, section, f"{what}: PERIOD_ERROR and GAP decided in cycles {previous + 1}..{first}")
        previous = first


def log_reports(session, reports, origin, what):
    rows = [(report.word - origin, report.period, int(report.checked), int(report.period_error), [word - origin for word in report.gap_words]) for report in reports]
    session.log.info("%s: reports (word - t, P, checked, period error, gap words - t) %s", what, rows)


def grid_word(chip, plan, number):
    """Word cycle of the pulse on a grid number."""
    return word_of(chip)(am.capture_edge(plan.grid_fs(number), chip.grid, plan.window).nominal)


def grid_number_after(chip, plan, cycle):
    """First grid number whose word cycle is at or after the given cycle."""
    number = plan.number_after(chip.edge_fs(cycle) - plan.period_fs // 2)
    while grid_word(chip, plan, number) < cycle:
        number += 1
    return number


class GridTrain:
    """Periodic pulses on a plan's grid numbers, added a few at a time so that they can stop anywhere."""

    def __init__(self, plan, first):
        self.plan = plan
        self.next = first

    def extend(self, last):
        if last >= self.next:
            self.plan.train(self.next, last - self.next + 1)
            self.next = last + 1


# Arming around a one-shot start


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_one_shot_start_beside_an_edge(dut):
    """ALIGN_START to one-shot mode from LOCKED with an edge in word cycle t - 1 or t - 2: the request arms the capture again, and the pulse after it locks."""
    session = Session(dut, "test_one_shot_start_beside_an_edge")
    chip, cases, lanes = session.chip, session.cases, session.lanes
    for lead in (1, 2):
        where = f"edge in word cycle t - {lead}"
        config = session.config()
        one_shot = dataclasses.replace(config, mode=am.ONE_SHOT, edges_n=1)
        await session.power_up()
        plan = session.plan(config)
        plan.high = SHORT_HIGH * lanes
        alignment = session.alignment(plan, config)
        await alignment.begin()
        train = GridTrain(plan, session.first_number(plan))
        train.extend(train.next + config.edges_n + config.ref_periods + 3)
        when = await session.lock(alignment)
        if when is None:
            break

        # The periodic SYSREF runs on up to the edge beside the command and stops there
        last = max(grid_number_after(chip, plan, chip.cycle() + 40), train.next - 1)
        train.extend(last)
        word = grid_word(chip, plan, last)
        await chip.write("ALIGN_CTRL", one_shot.registers(session.channels, session.pair_en)["ALIGN_CTRL"])
        await chip.take_irqs()
        alignment.config = one_shot
        t = await session.command_at(word + lead, CMD_ALIGN_START)

        # The edge disarms, the request arms again
        status = await read_from(chip, "SYSREF_STATUS", word + STATUS_AFTER_WORD + 2)
        cases.equal(0, bits(status, 16, 1), chip.cycle(), "SYSREF capture, Period check", f"{where}: SYSREF_STATUS.ARMED after the edge, before the request")
        await First(RisingEdge(chip.ports.div_reset_req), Timer(3 * ONE_SHOT_REQUEST * session.grid.core_fs, "fs"))
        if not cases.equal(1, read_int(chip.ports.div_reset_req), chip.cycle(), "Alignment", f"{where}: one-shot request"):
            continue
        request = chip.cycle_of(int(get_sim_time("fs")))
        cases.equal(t + ONE_SHOT_REQUEST, request, request, "Alignment timing, Divider reset request", f"{where}: one-shot div_reset_req rise cycle")
        pulse_word = request + 16 + session.random.randrange(8)
        plan.one_shot(instant_fs(session, chip.clock.lane0(pulse_word + 1) + session.random.randrange(lanes)))
        status = await read_from(chip, "SYSREF_STATUS", request + ARM_SHOWN)
        cases.equal(1, bits(status, 16, 1), chip.cycle(), "SYSREF capture, Period check", f"{where}: SYSREF_STATUS.ARMED after the request rose")

        when = await session.lock(alignment)
        if when is None:
            continue
        divider = alignment.prediction.divider
        cases.equal(plan.pulses[-1][0], divider.rise_fs, chip.cycle(), "SYSREF capture, Period check", f"{where}: divider edge is the pulse after the request")
        await session.stream(alignment, periods=2)
        alignment.check_head()
        status = await chip.sysref_status()
        cases.equal(0, status.armed, chip.cycle(), "SYSREF capture, Period check", f"{where}: SYSREF_STATUS.ARMED after the divider edge")

        # CMD.SYSREF_ARM, then an edge on the grid disarms
        armed_at = await chip.write("CMD", CMD_SYSREF_ARM) + 1
        status = await read_from(chip, "SYSREF_STATUS", armed_at + ARM_SHOWN)
        cases.equal(1, bits(status, 16, 1), chip.cycle(), "SYSREF capture, Period check", f"{where}: SYSREF_STATUS.ARMED after CMD.SYSREF_ARM")
        periods = (chip.clock.lane0(chip.cycle() + 24) - divider.resolved) // config.period + 1
        on_grid = divider.resolved + periods * config.period
        plan.add(instant_fs(session, on_grid))
        next_word = word_of(chip)(on_grid)
        status = await read_from(chip, "SYSREF_STATUS", next_word - 4)
        cases.equal(1, bits(status, 16, 1), chip.cycle(), "SYSREF capture, Period check", f"{where}: SYSREF_STATUS.ARMED before the next edge")
        status = await read_from(chip, "SYSREF_STATUS", next_word + STATUS_AFTER_WORD + 1)
        cases.equal(0, bits(status, 16, 1), chip.cycle(), "SYSREF capture, Period check", f"{where}: SYSREF_STATUS.ARMED after the next nominal edge")
        await chip.cycles(8)
        await session.expect_irqs(alignment, 0, what=f"{where}: event interrupts after the armed edge on the grid")
        align = await chip.align_status()
        cases.equal((am.LOCKED, 1), (align.state, align.aligned), chip.cycle(), "Lock monitoring", f"{where}: STATE and ALIGNED")
    session.finish()


# Illegal mode 3


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_illegal_mode_is_judged_as_gapped(dut):
    """ALIGN_START with MODE 3 fails its check in cycle t + 12, and the capture then judges edges as gapped mode."""
    session = Session(dut, "test_illegal_mode_is_judged_as_gapped")
    chip, cases, lanes = session.chip, session.cases, session.lanes
    config = session.config(period=32 * lanes, frame=8 * lanes, mode=3)
    cases.check(not config.legal(session.channels), 0, "an illegal setting", config, "testbench")
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin(irq_enable=(1 << IRQ_ALIGN_ERROR) | (1 << IRQ_CONFIG_ERROR))
    t = alignment.command_cycle
    rises = session.watch_irq()
    await session.states_through_check(alignment, am.SEARCH, am.ERROR)
    check_error_cycle(session, rises, t + CHECK_FAILED_ERROR, "Alignment timing, Configuration check", "MODE 3")

    # Two edges P apart, one 2P later, one P + L later, then P and 2P again
    first = grid_number_after(chip, plan, chip.cycle() + 40)
    sample = session.grid.sample_fs
    numbers = (first, first + 1, first + 3, first + 4, first + 5, first + 7)
    for number in numbers:
        plan.add(plan.grid_fs(number) + (lanes * sample if number >= first + 4 else 0))
    reports = am.EdgeReports(am.PERIODIC, reset_period(), word_of(chip))
    reports.restart(t, config.mode, config.period)
    rows = reports.reports(plan.edges(config.margin_side))
    log_reports(session, rows, t, "MODE 3")
    errors = [report.period_error for report in rows]
    cases.equal([False, False, False, True, False, False], errors, t, "Period check", "model: period errors of the six edges")
    since = rows[0].word - 4
    await checkpoint(session, rows, since, "MODE 3")
    checkpoints = [report.word + am.REPORT_DELAY + AFTER_DECISION for report in rows]
    await judge_reports(session, rows, since, checkpoints, "SYSREF capture, Period check", "MODE 3")
    align = await chip.align_status()
    cases.equal((am.ERROR, am.CAUSE_CONFIG), (align.state, align.cause), chip.cycle(), "Alignment", "STATE and CAUSE after the edges")
    cases.equal(0, alignment.responder.requests, chip.cycle(), "Configuration check", "divider reset requests")
    session.finish()


def reset_period():
    """P after a core reset (MFRAME_LEN 8191)."""
    return am.AlignConfig(lanes=1).period


# P at a restart


async def lock_on_short_period(session, config):
    """Locks with a periodic SYSREF and returns (alignment, plan, train, t of the start)."""
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin()
    train = GridTrain(plan, session.first_number(plan))
    train.extend(train.next + config.edges_n + config.ref_periods + 3)
    when = await session.lock(alignment)
    return (alignment, plan, train, alignment.command_cycle) if when is not None else None


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_period_at_a_restart(dut):
    """A new P taken by ALIGN_STOP or RELOCK checks the edges from word cycle t - 2 on, and older edges keep the old P."""
    session = Session(dut, "test_period_at_a_restart")
    chip, cases, lanes = session.chip, session.cases, session.lanes
    short, long = 32 * lanes, 64 * lanes
    config = session.config(period=short, frame=8 * lanes, ref_periods=SHORT_PERIOD_REFS)

    # ALIGN_STOP with P = 2 P0, then SYSREF every 2 P0 in IDLE
    locked = await lock_on_short_period(session, config)
    if locked is not None:
        alignment, plan, train, start = locked
        last = max(grid_number_after(chip, plan, chip.cycle() + 40), train.next - 1)
        train.extend(last)
        word = grid_word(chip, plan, last)
        for number in range(last + 2, last + 12, 2):
            plan.train(number, 1)
        await chip.write("MFRAME_LEN", long - 1)
        reports = am.EdgeReports(am.PERIODIC, reset_period(), word_of(chip))
        reports.restart(start, am.PERIODIC, short)
        rows = reports.reports(plan.edges(config.margin_side))
        since = word - 12
        await checkpoint(session, rows, since, "ALIGN_STOP to 2 P0")
        t = await session.command_at(word + 2, CMD_ALIGN_STOP)
        reports.restart(t, None, long)
        rows = reports.reports(plan.edges(config.margin_side))
        log_reports(session, rows, t, "ALIGN_STOP to 2 P0")
        after = [report for report in rows if report.word >= t - 2]
        cases.equal(0, am.report_irqs(rows, since, after[-1].word + 8), t, "Alignment timing, Edge reports", "model: no PERIOD_ERROR or GAP after the stop")
        checkpoints = [report.word + am.REPORT_DELAY + AFTER_DECISION for report in after]
        await judge_reports(session, rows, since, checkpoints, "Alignment timing, Edge reports", "ALIGN_STOP to 2 P0")
        align = await chip.align_status()
        cases.equal(am.IDLE, align.state, chip.cycle(), "Alignment", "STATE after the stop")

    # RELOCK with P = 2 P0 while SYSREF stays P0-spaced
    for lead in (1, 3):
        where = f"RELOCK to 2 P0 with an edge in word cycle t - {lead}"
        locked = await lock_on_short_period(session, config)
        if locked is None:
            break
        alignment, plan, train, start = locked
        last = max(grid_number_after(chip, plan, chip.cycle() + 40), train.next - 1)
        train.extend(last + 5)
        word = grid_word(chip, plan, last)
        await chip.write("MFRAME_LEN", long - 1)
        reports = am.EdgeReports(am.PERIODIC, reset_period(), word_of(chip))
        reports.restart(start, am.PERIODIC, short)
        since = word - 12
        await checkpoint(session, reports.reports(plan.edges(config.margin_side)), since, where)
        t = await session.command_at(word + lead, CMD_RELOCK)
        reports.restart(t, am.PERIODIC, long)
        rows = reports.reports(plan.edges(config.margin_side))
        log_reports(session, rows, t, where)
        after = [report for report in rows if report.word >= word]
        expected = [lead == 3, lead == 1, True, True]
        cases.equal(expected, [report.checked for report in after[:4]], t, "Alignment timing, Edge reports", f"model: {where}, checked edges")
        checkpoints = [report.word + am.REPORT_DELAY + AFTER_DECISION for report in after[:5]]
        await judge_reports(session, rows, since, checkpoints, "Alignment timing, Edge reports", where)
        align = await chip.align_status()
        cases.equal(am.SEARCH, align.state, chip.cycle(), "Alignment", f"{where}: STATE")
    session.finish()


# Relock cycle after a lock loss in the ingress

UNDERFLOW_HOLD = 16
READ_LIMIT = 96
STATE_JUDGED = 12


async def underflow_trial(session, alignment, hold_cycle, read_shift):
    """Holds adc_valid low from hold_cycle and reads ALIGN_STATUS back to back from hold_cycle + read_shift.

    Returns (t, [(first access cycle, ALIGN_STATUS)], first cycle with div_reset_req high), or
    None when irq did not rise.
    """
    chip = session.chip
    await chip.write("IRQ_ENABLE", 1 << IRQ_LOCK_LOST)
    await chip.write("IRQ_STATUS", (1 << 9) - 1)
    await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)
    requests = alignment.responder.requests
    rises = []

    async def watch():
        await RisingEdge(chip.ports.irq)
        rises.append(chip.cycle())

    async def hold():
        await chip.at_edge(hold_cycle)
        chip.hold(True)
        await chip.at_edge(hold_cycle + UNDERFLOW_HOLD)
        chip.hold(False)

    watcher = cocotb.start_soon(watch())
    holder = cocotb.start_soon(hold())
    reads = []
    await chip.at_edge(hold_cycle + read_shift)
    while chip.cycle() < hold_cycle + READ_LIMIT and not (rises and chip.cycle() > rises[0] + STATE_JUDGED):
        response = await chip.apb.read(REG["ALIGN_STATUS"])
        reads.append((response.cycle - 1, response.data))
    await holder
    watcher.cancel()
    if not rises:
        return None

    # LOCK_LOST reads set from t + 2, and irq follows one cycle later
    t = rises[0] - 3
    await chip.write("IRQ_ENABLE", (1 << IRQ_LOCKED) | (1 << IRQ_ALIGN_ERROR))
    await chip.write("IRQ_STATUS", (1 << 9) - 1)
    limit = 8 * alignment.plan.period_fs
    while alignment.responder.requests == requests and int(get_sim_time("fs")) < chip.edge_fs(t) + limit:
        await Timer(chip.grid.core_fs, "fs")
    request = chip.cycle_of(alignment.responder.resets[-1].request_fs) if alignment.responder.requests > requests else None
    return t, reads, request


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_relock_cycle_after_an_underflow(dut):
    """Under the relock policy an underflow of the enabled channels restarts SEARCH from t + 1, t being two cycles before LOCK_LOST reads set."""
    session = Session(dut, "test_relock_cycle_after_an_underflow")
    chip, cases, lanes = session.chip, session.cases, session.lanes
    config = session.config(period=32 * lanes, frame=8 * lanes, ref_periods=SHORT_PERIOD_REFS, policy=am.POLICY_RELOCK, search_timeout=0)
    everyone = (1 << session.channels) - 1
    alignment, plan, first, when = await start_and_lock(session, config, train=120)
    if when is None:
        session.finish()
        return
    edges = plan.edges(config.margin_side)

    # The first trial measures the span from the hold to t, the others place t beside a grid edge
    span = None
    trials = [(None, 0), (2, 0), (3, 1), (2, 1), (3, 0)]
    covered = set()
    for lead, offset in trials:
        if span is None:
            hold_cycle = chip.cycle() + 40
            read_shift = 0
        else:
            number = grid_number_after(chip, plan, chip.cycle() + span + 40)
            hold_cycle = grid_word(chip, plan, number) + lead - span
            read_shift = (span - 1 + offset) % 3
        result = await underflow_trial(session, alignment, hold_cycle, read_shift)
        where = f"hold from cycle {hold_cycle}" + (f", aimed at a grid edge in word cycle t - {lead}" if lead else "")
        if not cases.check(result is not None, chip.cycle(), "irq for LOCK_LOST", "none", "Lock monitoring", where):
            break
        t, reads, request = result
        if span is None:
            span = t - hold_cycle
        counted = [edge for edge in edges if word_of(chip)(edge.nominal) >= t - 2]
        beside = [word_of(chip)(edge.nominal) - t for edge in edges if -4 <= word_of(chip)(edge.nominal) - t <= 0]
        session.log.info("%s: t = %d (hold + %d), grid edges in word cycles t %s, reads (first access - t, STATE, EDGE_COUNT) %s", where, t, t - hold_cycle, beside, [(first - t, bits(word, 0, 4), bits(word, 16, 4)) for first, word in reads])

        # STATE and EDGE_COUNT around t
        decided = [word_of(chip)(edge.nominal) + am.REPORT_DELAY for edge in counted]
        for first, word in reads:
            if first > t + STATE_JUDGED:
                continue
            state = am.LOCKED if first <= t else am.SEARCH
            cases.equal(state, bits(word, 0, 4), first, "Alignment timing, Configuration check", f"{where}: STATE in cycle t{first - t:+d}")
            covered.add(first - t)
            if first > t and not any(first - 1 <= cycle <= first + 1 for cycle in decided):
                count = len([cycle for cycle in decided if cycle < first])
                cases.equal(count, bits(word, 16, 4), first, "Alignment timing, SEARCH", f"{where}: EDGE_COUNT in cycle t{first - t:+d}")

        # The request follows the N-th edge counted from word cycle t - 2 on
        result = am.search(counted, config)
        if cases.check(result is not None and request is not None, chip.cycle(), "a completed SEARCH and a request", (result, request), "testbench", where):
            expected = max(request_due(chip, result, config), t + ONE_SHOT_REQUEST)
            cases.equal(expected, request, request, "Alignment timing, SEARCH", f"{where}: div_reset_req rise cycle, t = {t}")
        word = await chip.read("CH_IRQ_STATUS")
        for channel in range(session.channels):
            cases.equal("UNDERFLOW", channel_irqs(word, channel, 0xF), chip.cycle(), "Ingress", f"{where}: ch {channel} CH_IRQ_STATUS")
        when = await session.lock(alignment, check_search=False)
        if when is None:
            break
        running = bits(await chip.read("STATUS"), 16, 4)
        cases.equal(f"0x{everyone:X}", f"0x{running:X}", chip.cycle(), "Ingress", f"{where}: STATUS.CH_RUNNING after the relock")
    cases.check({0, 1} <= covered, chip.cycle(), "reads in cycles t and t + 1", sorted(covered), "testbench")
    session.finish()


# ALIGN_STOP with an illegal F while the ingress takes a request


def frame_log(session, channels):
    logs = [BeatLog(session.chip, channel) for channel in channels]
    session.tracers += [log.task for log in logs]
    return logs


def free_runs_after(session, log, start, end, frame, period, what):
    """Beats of a channel from start to end: one stretch in free mode with frames of F."""
    cases, lanes = session.cases, session.lanes
    runs = [run for run in log.runs(start, end) if run[0][0] > start]
    session.log.info("%s: stretches (first cycle, beats, head INDEX, frame starts) %s", what, [(run[0][0], len(run), bits(run[0][1], 0, 25), frame_starts(run, lanes)[:6]) for run in runs])
    if not cases.equal(1, len(runs), end, "Ingress", f"{what}: unbroken stretches"):
        return None
    for kind, (count, first) in free_run_errors(runs[0], lanes, frame, period, head=True).items():
        cases.check(False, runs[0][0][0], f"free-mode beats with F = {frame}", f"{count} beats off, first at {first}", "Frame length crossing", f"{what}: {kind}")
    return runs[0]


def frame_starts(run, lanes):
    """Sample positions of the frame starts in one stretch, counted from its head beat."""
    return [number * lanes + bits(user, 25, 4) for number, (_, user, _) in enumerate(run) if user >> 29 & 1]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_illegal_stop_during_a_pending_apply(dut):
    """ALIGN_STOP with F < 2L two cycles after the request rises: IRQ_CONFIG_ERROR, and the channels stream the applied F, not the F of the dropped request."""
    session = Session(dut, "test_illegal_stop_during_a_pending_apply")
    chip, cases, lanes = session.chip, session.cases, session.lanes
    period = 48 * lanes
    applied = session.config(period=period, frame=8 * lanes, edges_n=1)
    started = dataclasses.replace(applied, frame=6 * lanes)
    await session.power_up()
    logs = frame_log(session, range(session.channels))
    await chip.configure(applied)
    origin = await chip.write("CMD", CMD_ALIGN_STOP) + 2
    await chip.cycles(64)
    await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)

    plan = session.plan(started)
    alignment = session.alignment(plan, started)
    await alignment.begin(irq_enable=1 << IRQ_CONFIG_ERROR)
    t = alignment.command_cycle
    rises = session.watch_irq()
    plan.train(grid_number_after(chip, plan, t + 16), 4)
    counted = [edge for edge in plan.edges(started.margin_side) if word_of(chip)(edge.nominal) >= t - 2]
    request = max(request_due(chip, am.search(counted, started), started), t + ONE_SHOT_REQUEST)
    await chip.at_edge(t + CHECK_FAILED_ERROR)
    await chip.write("FRAME_LEN", lanes - 1)
    stop = await session.command_at(request + 2, CMD_ALIGN_STOP)
    resets = alignment.responder.resets
    cases.equal(request, chip.cycle_of(resets[0].request_fs) if resets else None, stop, "Alignment timing, Divider reset request", "div_reset_req rise cycle")

    await chip.cycles(8)
    irq_rises = [cycle for cycle in rises if cycle > stop]
    cases.equal(stop + 3, irq_rises[0] if irq_rises else None, chip.cycle(), "Alignment timing, Interrupt latency", "irq for CONFIG_ERROR of the stop (t + 2, irq one cycle later)")
    align = await chip.align_status()
    cases.equal((am.IDLE, am.CAUSE_NONE), (align.state, align.cause), chip.cycle(), "Lengths and ALIGN_STOP", "STATE and CAUSE after the stop")
    await chip.cycles(40 + 4 * applied.frame // lanes)
    end = chip.cycle()
    for channel, log in enumerate(logs):
        free_runs_after(session, log, stop, end, applied.frame, period, f"ch {channel} after the stop")
    word = await chip.read("CH_IRQ_STATUS")
    for channel in range(session.channels):
        cases.equal("none", channel_irqs(word, channel), chip.cycle(), "Lengths and ALIGN_STOP", f"ch {channel} CH_IRQ_STATUS")

    # The local frame phase runs on with the applied F from the first stop
    await chip.write("IRQ_ENABLE", 1 << IRQ_COMMIT_DONE)
    await chip.write("IRQ_STATUS", (1 << 9) - 1)
    commit = await chip.write("CMD", CMD_COMMIT)
    step = applied.frame // lanes
    copy = origin + -(-(commit + 1 - origin) // step) * step
    await chip.at_edge(copy + step + 4)
    done = [cycle - 2 for cycle in rises if cycle > commit]
    cases.equal(copy, done[0] if done else None, chip.cycle(), "Lengths and ALIGN_STOP", "commit copy cycle on the frame phase of the applied F")
    session.finish()


# ADC reset of a free channel after a new F

RESET_CYCLES = 4
FIRST_WORDS = (5, 6)

# Cycles between the first word after a stop's flush and the ADC reset that must miss the flush
FLUSH_MARGIN = 3

# ADC resets this many cycles after the command cycle of a stop meet its flush
FLUSH_RESET_DELAYS = (2, 5, 8)


def adc_edges_after(chip, channel, time_fs):
    """Times of the ADC clock edges of a channel after time_fs."""
    core_fs, start = chip.grid.core_fs, chip.adc_start[channel]
    first = max(0, (time_fs - start) // core_fs + 1)
    return lambda number: start + (first + number) * core_fs


def word_value(chip, channel, edge_fs):
    """Lane 0 value of the word that an ADC edge samples, which the source computed one edge earlier."""
    return chip.word_lane0(channel, edge_fs - chip.grid.core_fs) % 4096


def first_written_edge(chip, channel, value, after_fs, limit=64):
    """The ADC edge after after_fs that sampled the word with this lane 0 value."""
    edge = adc_edges_after(chip, channel, after_fs)
    for number in range(limit):
        if word_value(chip, channel, edge(number)) == value:
            return edge(number)
    return None


async def reset_channel(chip, channel, cycle):
    """adc_rst_n low from cycle for RESET_CYCLES cycles. Returns the time it rose again."""
    await chip.at_edge(cycle)
    chip.adc_reset(channel, True)
    await chip.at_edge(cycle + RESET_CYCLES)
    chip.adc_reset(channel, False)
    return int(get_sim_time("fs"))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_adc_reset_keeps_the_new_frame_length(dut):
    """A free channel restarts from its ADC reset with the F applied last, also when the reset closely follows the ALIGN_STOP that applied it."""
    session = Session(dut, "test_adc_reset_keeps_the_new_frame_length")
    chip, cases, lanes = session.chip, session.cases, session.lanes
    free = 1
    period = 48 * lanes
    first = session.config(period=period, frame=8 * lanes, ch_enable=1)
    second = dataclasses.replace(first, frame=6 * lanes)
    await session.power_up()
    log, = frame_log(session, [free])
    await chip.configure(first)
    t = await chip.write("CMD", CMD_ALIGN_STOP) + 1
    await chip.cycles(24 + 4 * first.frame // lanes)

    # How long the stop's flush holds the write side, from its first word
    run = free_runs_after(session, log, t, chip.cycle(), first.frame, period, f"ch {free} after the first stop")
    flush_cycles = None
    if run is not None:
        edge = first_written_edge(chip, free, bits(run[0][2], 4, 12), chip.edge_fs(t))
        if cases.check(edge is not None, chip.cycle(), "the first word after the stop", bits(run[0][2], 4, 12), "testbench"):
            flush_cycles = -(-(edge - chip.edge_fs(t)) // chip.grid.core_fs)
            session.log.info("first word after the stop sampled %d cycles after the start of cycle t", flush_cycles)

    async def judge(start, released_fs, frame, what, first_word=True, lost=True):
        await chip.cycles(40 + 4 * frame // lanes)
        run = free_runs_after(session, log, start, chip.cycle(), frame, period, what)
        word = await chip.read("CH_IRQ_STATUS")
        await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)
        got = bits(word, 8 * free, 8)
        cases.equal(0, got & (1 << CH_IRQ_SLIP | 1 << CH_IRQ_UNDERFLOW), chip.cycle(), "Frame length crossing", f"{what}: SLIP and UNDERFLOW, CH_IRQ_STATUS {channel_irqs(word, free)}")
        cases.equal("none", channel_irqs(word, 0), chip.cycle(), "Ingress", f"{what}: ch 0 CH_IRQ_STATUS")
        if lost:
            cases.equal(1, got >> CH_IRQ_LOST & 1, chip.cycle(), "ADC reset of channel c alone", f"{what}: CH_IRQ_LOST")
        if run is None:
            return
        edge = adc_edges_after(chip, free, released_fs)
        allowed = [word_value(chip, free, edge(number - 1)) for number in FIRST_WORDS]
        head = bits(run[0][2], 4, 12)
        session.log.info("%s: head value %d, words 1 to 8 after the reset %s", what, head, [word_value(chip, free, edge(number)) for number in range(8)])
        if first_word:
            cases.check(head in allowed, run[0][0], f"word 5 or 6 ({allowed})", head, "Flush handshake", f"{what}: first word after the reset")

    # ADC reset long after the stop
    await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)
    start = chip.cycle() + 2
    released = await reset_channel(chip, free, start)
    await judge(start, released, first.frame, f"ch {free} reset with F = {first.frame}")

    # ALIGN_STOP to a new F, and the reset just after the flush has ended
    frame = first.frame
    if flush_cycles is not None:
        frame = second.frame
        await chip.write("FRAME_LEN", frame - 1)
        t = await chip.write("CMD", CMD_ALIGN_STOP) + 1
        start = t + flush_cycles + FLUSH_MARGIN
        released = await reset_channel(chip, free, start)
        await judge(start, released, frame, f"ch {free} reset {start - t} cycles after a stop to F = {frame}")

    # ALIGN_STOP to a new F, and the reset meeting its flush, where the first word is not ruled
    for delay in FLUSH_RESET_DELAYS:
        frame = second.frame if frame == first.frame else first.frame
        await chip.write("FRAME_LEN", frame - 1)
        t = await chip.write("CMD", CMD_ALIGN_STOP) + 1
        released = await reset_channel(chip, free, t + delay)
        await judge(t + delay, released, frame, f"ch {free} reset {delay} cycles after a stop to F = {frame}, in its flush", first_word=False, lost=False)
    session.finish()


# Quick F changes on a free channel

# Old, first, middle and latest F in units of L, with P = 192L. The old frame that runs on through
# the three changes leaves the middle F no time to be offered, the short one does.
FRAME_SEQUENCES = (("long old frames", (192, 8, 6, 12)), ("short old frames", (32, 12, 6, 8)))
FREE_PERIOD_UNITS = 192

# Cycles from a request to the next start, so that the ingress has taken the request's F
CHANGE_SPACING = 32
LATEST_FRAMES = 8


def spacing_runs(spacings):
    """Consecutive equal spacings as [value, count]."""
    runs = []
    for spacing in spacings:
        if runs and runs[-1][0] == spacing:
            runs[-1][1] += 1
        else:
            runs.append([spacing, 1])
    return runs


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_quick_frame_length_changes_on_a_free_channel(dut):
    """Three one-shot starts in quick succession give a disabled channel three new F: its frames go from the old F to the first and on to the latest, never slipping."""
    session = Session(dut, "test_quick_frame_length_changes_on_a_free_channel")
    chip, cases, lanes = session.chip, session.cases, session.lanes
    period = FREE_PERIOD_UNITS * lanes
    free = list(range(1, session.channels))
    for name, units in FRAME_SEQUENCES:
        frames = [unit * lanes for unit in units]
        config = session.config(period=period, frame=frames[0], ch_enable=1, mode=am.ONE_SHOT, edges_n=1, settle_units=1)
        await session.power_up()
        logs = frame_log(session, free)
        await chip.configure(config)
        await chip.write("CMD", CMD_ALIGN_STOP)
        await chip.cycles(40 + 3 * frames[0] // lanes)
        await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)
        start = chip.cycle()
        plan = session.plan(config)
        plan.high = SHORT_HIGH * lanes

        # The restart word follows the request before the analog block would drop adc_valid
        alignment = session.alignment(plan, config, responder=dict(hold_cycles=3))
        await chip.write("FRAME_LEN", frames[1] - 1)

        # The first start just after a frame start of channel 1 leaves its frame the most time to run
        while not (logs[0].samples and logs[0].samples[-1][2] >> 29 & 1):
            await chip.cycles(1)
        requests = []
        for number, frame in enumerate(frames[1:]):
            if number:
                await chip.write("FRAME_LEN", frame - 1)
                await chip.at_edge(requests[-1] + CHANGE_SPACING - 1)
            t = await chip.write("CMD", CMD_ALIGN_START) + 1
            await First(RisingEdge(chip.ports.div_reset_req), Timer(3 * ONE_SHOT_REQUEST * session.grid.core_fs, "fs"))
            if not cases.equal(1, read_int(chip.ports.div_reset_req), chip.cycle(), "Alignment", f"{name}: request of start {number + 1}"):
                break
            request = chip.cycle_of(int(get_sim_time("fs")))
            requests.append(request)
            plan.one_shot(instant_fs(session, chip.clock.lane0(request + 2) + lanes // 2))
            session.log.info("%s: start %d with F = %d, t = %d, request in cycle %d", name, number + 1, frame, t, request)
        await chip.cycles(200 + LATEST_FRAMES * frames[-1] // lanes + 2 * frames[0] // lanes)
        end = chip.cycle()
        word = await chip.read("CH_IRQ_STATUS")

        for channel, log in zip(free, logs):
            where = f"{name}, ch {channel}"
            cases.equal("none", channel_irqs(word, channel), chip.cycle(), "Frame length crossing", f"{where}: CH_IRQ_STATUS")
            runs = log.runs(start, end)
            if not cases.equal(1, len(runs), end, "Ingress flush", f"{where}: unbroken stretches through the three requests"):
                session.log.info("%s: stretches (first cycle, beats) %s", where, [(run[0][0], len(run)) for run in runs])
                continue
            starts = frame_starts(runs[0], lanes)
            spacings = [later - earlier for earlier, later in zip(starts, starts[1:])]
            seen = spacing_runs(spacings)
            session.log.info("%s: frame lengths in order (F, frames) %s", where, seen)
            values = [value for value, _ in seen]
            allowed = ([frames[0], frames[1], frames[3]], [frames[0], frames[1], frames[2], frames[3]])
            cases.check(values in allowed, end, f"one of {allowed}", values, "Frame length crossing", f"{where}: sequence of frame lengths")
            cases.check(seen and seen[-1][1] >= LATEST_FRAMES, end, f"{LATEST_FRAMES} or more frames of the latest F", seen[-1] if seen else None, "Frame length crossing", f"{where}: frames at the end")
    session.finish()
