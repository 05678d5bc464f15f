"""Alignment at the edges of its settings: the top of R, the shortest frames, restarts beside an edge and a smaller P."""

import math

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import Edge, First, RisingEdge, Timer

from harness.instants import (
    CMD_ALIGN_START,
    CMD_ALIGN_STOP,
    IRQ_ALIGN_ERROR,
    IRQ_GAP,
    IRQ_LOCKED,
    IRQ_PERIOD_ERROR,
    bits,
    read_int,
)
from model import align_model as am
from model import rsl_model as rm
from test_align import EVENT_IRQS, WATCHDOG_US, Session
from test_align_corners import BeatLog, free_run_errors

BUILDS = ("small", "large")
TOPLEVEL = "rsl_chip4_tb"
EXTRA_SOURCES = ["dv/harness/rsl_chip4_tb.sv"]
TIMEOUT = 600

CH_IRQ_NAMES = ("SLIP", "OVERFLOW", "UNDERFLOW", "LOST", "DROP", "DRIFT")

# Lock losses of a channel, CH_IRQ bits 0 to 3
CH_IRQ_LOSSES = 0xF

IRQ_COMMIT_DONE = 0


def channel_irqs(word, channel, mask=0x3F):
    value = bits(word, 8 * channel, 8) & mask
    return "+".join(name for bit, name in enumerate(CH_IRQ_NAMES) if value >> bit & 1) or "none"


def watch_rises(session, handle):
    """(cycle, rising bits) for every rise of a port from now on."""
    chip = session.chip
    rises = []

    async def watch():
        previous = read_int(handle)
        while True:
            await Edge(handle)
            value = read_int(handle)
            if value & ~previous:
                rises.append((chip.cycle_of(int(get_sim_time("fs"))), value & ~previous))
            previous = value

    session.tracers.append(cocotb.start_soon(watch()))
    return rises


def holds_boundary(cycle, prediction, config, lanes):
    """True when a cycle holds a local frame boundary of the grid that the START re-phase sets up."""
    c_ref = prediction.ref_edge - 1
    return any(((cycle - c_ref) * lanes + lane - prediction.ref_lane) % config.frame == 0 for lane in range(lanes))


def first_boundary(after, prediction, config, lanes):
    cycle = after
    while not holds_boundary(cycle, prediction, config, lanes):
        cycle += 1
    return cycle


# Release at the top of the legal range of R

SUSTAIN_CYCLES = 3000
PHASE_STEPS = 6


def release_words(chip, prediction, channel):
    """Occupancy at release, ceil(n_rel - A) - 2 words, from the source timing. None if the head word is missing."""
    core_fs = chip.grid.core_fs
    start = chip.adc_start[channel]
    edge = max(0, (chip.edge_fs(prediction.ref_edge - 1) - start) // core_fs - 8)
    while chip.word_lane0(channel, start + edge * core_fs) < prediction.head_lane0:
        edge += 1
    if chip.word_lane0(channel, start + edge * core_fs) != prediction.head_lane0:
        return None

    # The source computes a word one ADC edge ahead of the edge that registers it at the pins
    arrival = start + (edge + 1) * core_fs
    delay = arrival - chip.edge_fs(prediction.ref_edge - 1)
    n_rel = prediction.release_edge - prediction.ref_edge
    return -((delay - n_rel * core_fs) // core_fs) - 2


async def release_case(session, config, settings, where):
    """One alignment. Returns 'locked', 'refused' or None when neither happened as specified."""
    chip, cases, lanes = session.chip, session.cases, session.lanes
    await session.power_up(settings)
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin()
    lock_periods = config.edges_n + config.ref_periods + 4
    plan.train(session.first_number(plan), lock_periods + SUSTAIN_CYCLES * lanes // config.period + 4)
    status, _ = await alignment.wait_lock(lock_periods)
    prediction = alignment.prediction
    if prediction is not None:
        words = [release_words(chip, prediction, channel) for channel in range(session.channels)]
        session.log.info("%s: reference lane %d, n_rel %d, occupancy at release %s words", where, prediction.ref_lane, prediction.release_edge - prediction.ref_edge, words)

    # A release that the buffer cannot sustain must fail its occupancy check
    if status >> IRQ_ALIGN_ERROR & 1:
        align = await chip.align_status()
        cases.equal((am.ERROR, am.CAUSE_OCCUPANCY), (align.state, align.cause), chip.cycle(), "Latency, Legal range of R", f"{where}: STATE, CAUSE of a refused release")
        return "refused"
    if not cases.check(status >> IRQ_LOCKED & 1, chip.cycle(), "IRQ_LOCKED or IRQ_ALIGN_ERROR", f"IRQ_STATUS 0x{status:03X}", "Alignment", where):
        return None

    # A release that passed its check holds
    await chip.at_edge(max(chip.cycle() + 1, prediction.tvalid_edge + 1))
    alignment.check_head()
    await chip.cycles(SUSTAIN_CYCLES)
    alignment.check_stream(beats_min=SUSTAIN_CYCLES)
    await session.expect_irqs(alignment, 0, what=f"{where}: event interrupts {SUSTAIN_CYCLES} cycles after the lock")
    word = await chip.read("CH_IRQ_STATUS")
    for channel in range(session.channels):
        cases.equal("none", channel_irqs(word, channel, CH_IRQ_LOSSES), chip.cycle(), "Lock monitoring", f"{where}: ch {channel} CH_IRQ_STATUS")
    align = await chip.align_status()
    cases.equal((am.LOCKED, 1, am.CAUSE_NONE), (align.state, align.aligned, align.cause), chip.cycle(), "Lock monitoring", f"{where}: STATE, ALIGNED, CAUSE")
    return "locked"


@cocotb.test(timeout_time=2 * WATCHDOG_US, timeout_unit="us")
async def test_release_at_the_top_of_r(dut):
    """R from 17L to 18L - 1 over ADC clock phases: a release either holds its lock or fails with cause OCCUPANCY."""
    session = Session(dut, "test_release_at_the_top_of_r")
    lanes, channels, core_fs = session.lanes, session.channels, session.grid.core_fs
    frame = 16 * lanes
    outcomes = []

    # A low R must lock at any phase, so that refusing every release cannot pass
    config = session.config(period=2 * frame, frame=frame, edges_n=1, ref_periods=3, settle_units=0, release=10 * lanes)
    outcome = await release_case(session, config, None, "R = 10L")
    session.cases.equal("locked", outcome, session.chip.cycle(), "Latency, Legal range of R", "R = 10L")

    for step in range(PHASE_STEPS):
        period, ref_periods = ((2 * frame, 3), (4 * frame, 2))[step % 2]
        extra = (0, lanes - 1)[step] if step < 2 else session.random.randrange(lanes)
        config = session.config(
            period=period,
            frame=frame,
            edges_n=1,
            ref_periods=ref_periods,
            settle_units=0,
            release=17 * lanes + extra,
            occ_min=1,
            occ_max=15,
        )
        base = (step + session.random.random()) / PHASE_STEPS
        phases = [int((base + channel / (channels * PHASE_STEPS)) % 1.0 * core_fs) for channel in range(channels)]
        where = f"R = 17L+{extra}, P = {period // lanes}L, m = {ref_periods}, ADC phases {[round(phase / core_fs, 3) for phase in phases]} cycle"
        outcomes.append(await release_case(session, config, dict(adc_phase_fs=phases), where))
    session.log.info("outcomes at the top of R: %s", outcomes)
    session.finish()


# Restart beside an edge in word cycle t - 2

RESTART_COMMANDS = ((CMD_ALIGN_START, "ALIGN_START"), (CMD_ALIGN_STOP, "ALIGN_STOP"))

# Command cycle minus word cycle. At 2 or less the edge has no predecessor.
DROPPED_LEAD = 2
CHECKED_LEAD = 3

JUDGE_AFTER = 16


async def restart_case(session, gap_form, command, name, lead):
    """Three edges on the grid, then one a sample late (or none), with the command placed by its word cycle."""
    chip, cases, lanes = session.chip, session.cases, session.lanes
    config = session.config(period=64 * lanes, frame=8 * lanes, edges_n=15, search_timeout=0)
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin()
    plan.train(session.first_number(plan), 3)
    last = plan.edges(config.margin_side)[-1].resolved
    sample = session.grid.sample_fs
    if gap_form:
        word = chip.clock.edge_of(last + config.period + 1)[0] - 1
        what = f"{name} in word cycle + {lead} of sample b + P + 1"
    else:
        late = last + config.period + 1
        plan.add(late * sample - sample // 2)
        edge = plan.edges(config.margin_side)[-1]
        cases.equal((late, False), (edge.resolved, edge.margin), chip.cycle(), "testbench", "late edge position and flag")
        word = chip.clock.edge_of(late)[0] - 1
        what = f"{name} in word cycle + {lead} of an edge at a - P - 1 and a"
    await chip.at_edge(word - config.period // lanes // 2)
    before = await chip.take_irqs()
    cases.equal("0x000", f"0x{before & EVENT_IRQS:03X}", chip.cycle(), "testbench", f"{what}: event interrupts of the grid edges")
    await session.command_at(word + lead, command)
    await chip.at_edge(word + JUDGE_AFTER)
    status = await chip.read("IRQ_STATUS")
    expected = 0 if lead <= DROPPED_LEAD else (1 << (IRQ_GAP if gap_form else IRQ_PERIOD_ERROR))
    mask = (1 << IRQ_GAP) | (1 << IRQ_PERIOD_ERROR)
    cases.equal(f"0x{expected:03X}", f"0x{status & mask:03X}", chip.cycle(), "Alignment timing, Edge reports", f"{what}: PERIOD_ERROR and GAP")


async def restart_cases(dut, name, gap_form):
    session = Session(dut, name)
    for command, command_name in RESTART_COMMANDS:
        for lead in (DROPPED_LEAD, CHECKED_LEAD):
            await restart_case(session, gap_form, command, command_name, lead)
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_restart_drops_an_edge_in_word_t_minus_2(dut):
    """An edge one sample late in word cycle t - 2 has no predecessor and raises no PERIOD_ERROR. In t - 3 it does."""
    await restart_cases(dut, "test_restart_drops_an_edge_in_word_t_minus_2", gap_form=False)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_restart_drops_a_gap_in_word_t_minus_2(dut):
    """A missing edge whose gap falls in word cycle t - 2 raises no GAP. In t - 3 it does."""
    await restart_cases(dut, "test_restart_drops_a_gap_in_word_t_minus_2", gap_form=True)


# Free channel under a smaller P

FREE_CYCLES = 400
OLD_PERIOD = 8192


def index_steps(run, lanes, old_period, new_period):
    """Beats whose INDEX breaks the rule for a channel that takes a smaller P while it runs.

    Until the index wraps under the new P each step adds L modulo the old P or the new one. The
    wrap is the first step down, and it must land below the new P. From then on the index counts
    modulo the new P.
    """
    wrong, wrapped = [], False
    for (_, before, last), (cycle, user, data) in zip(run, run[1:]):
        previous, index = bits(before, 0, 25), bits(user, 0, 25)
        under_new = index == (previous + lanes) % new_period
        if not (under_new or not wrapped and index == (previous + lanes) % old_period):
            wrong.append((cycle, previous, index))
        elif bits(data, 4, 12) != (bits(last, 4, 12) + lanes) % 4096:
            wrong.append((cycle, "lane 0 value", bits(data, 4, 12)))
        wrapped = wrapped or (under_new and index < previous)
    return wrong


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_free_channel_takes_a_smaller_period(dut):
    """Channel 0 out of CH_ENABLE runs free with P = 8192, then an alignment applies P = 32L, which its INDEX must follow."""
    session = Session(dut, "test_free_channel_takes_a_smaller_period")
    chip, cases, lanes = session.chip, session.cases, session.lanes
    free = 0
    enabled = [channel for channel in range(session.channels) if channel != free]
    mask = sum(1 << channel for channel in enabled)
    old = session.config(period=OLD_PERIOD, frame=8 * lanes, ch_enable=mask)
    new = session.config(period=32 * lanes, frame=8 * lanes, ch_enable=mask)
    await session.power_up()
    log = BeatLog(chip, free)
    session.tracers.append(log.task)

    # Free running under the old P
    await chip.configure(old)
    stopped = await chip.write("CMD", CMD_ALIGN_STOP) + 1
    await chip.at_edge(stopped + FREE_CYCLES)
    await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)

    plan = session.plan(new)
    alignment = session.alignment(plan, new)
    await alignment.begin()
    plan.train(session.first_number(plan), 24)
    when = await session.lock(alignment)
    if when is None:
        session.finish()
        return
    await session.stream(alignment, channels=enabled)
    alignment.check_head(channels=enabled)
    word = await chip.read("CH_IRQ_STATUS")
    cases.equal("UNDERFLOW", channel_irqs(word, free), chip.cycle(), "Collisions", f"ch {free} CH_IRQ_STATUS after the request")
    for channel in enabled:
        cases.equal("none", channel_irqs(word, channel, CH_IRQ_LOSSES), chip.cycle(), "Collisions", f"ch {channel} CH_IRQ_STATUS after the request")

    # The stretch that takes the new P, then the one that follows the underflow
    runs = [run for run in log.runs(0, chip.cycle()) if run[0][0] > stopped]
    session.log.info("ch %d stretches (first cycle, beats, first and last INDEX) %s", free, [(run[0][0], len(run), bits(run[0][1], 0, 25), bits(run[-1][1], 0, 25)) for run in runs])
    if not cases.equal(2, len(runs), chip.cycle(), "Ingress flush", f"ch {free} unbroken stretches from ALIGN_STOP on"):
        session.finish()
        return
    for number, run in enumerate(runs):
        period = OLD_PERIOD if number == 0 else new.period
        for kind, (count, first) in free_run_errors(run, lanes, new.frame, period, head=True).items():
            if kind != "order" or number > 0:
                cases.check(False, run[0][0], "free-mode output", f"{count} beats, first at {first}", "Disabled channels", f"ch {free} {kind} in stretch {number}")
    wrong = index_steps(runs[0], lanes, OLD_PERIOD, new.period)
    cases.equal([], wrong[:4], chip.cycle(), "Disabled channels, Sample index", f"ch {free} (cycle, INDEX before, INDEX) steps that follow neither P = {OLD_PERIOD} nor P = {new.period}")
    session.finish()


# Shortest frames with SETTLE_TIME = 0
#
# These cases come last in the module because a checker assertion that fires stops the simulator,
# and the tests after it would not run.

TRIM_CHANNEL, TRIM_LANE = 0, 0
COEF_CHANNEL, COEF_LANE = 0, 1
COEF_OFFSET, COEF_GAIN = -4, 16384

# Each case is (F - 2L, SETTLE_TIME, N, m, acknowledge delay after the restart word in cycles). An
# acknowledge that comes before the divider edge is decided puts the re-phase two cycles after that decision.
SHORT_FRAME_CASES = ((0, 0, 1, 1, 0), (0, 0, 2, 3, 0), (0, 0, 3, 1, 0), (2, 0, 2, 1, 0), (0, 0, 4, 2, 8), (0, 1, 1, 2, 0))


async def short_frame_case(session, frame_extra, settle_units, edges_n, ref_periods, ack_cycles):
    chip, cases, lanes = session.chip, session.cases, session.lanes
    channels = session.channels
    frame = 2 * lanes + frame_extra
    step = math.lcm(frame, lanes)
    period = -(-512 // step) * step
    where = f"F {frame}, P {period}, SETTLE_TIME {settle_units}, N {edges_n}, m {ref_periods}, acknowledge {ack_cycles} cycles after the restart word"
    config = session.config(period=period, frame=frame, edges_n=edges_n, ref_periods=ref_periods, settle_units=settle_units, ack_timeout_units=16)
    await session.power_up()
    log = BeatLog(chip, COEF_CHANNEL)
    session.tracers.append(log.task)
    irq_rises = watch_rises(session, chip.ports.irq)
    load_rises = watch_rises(session, chip.ports.trim_load)

    # Shadows written ahead, committed in the last SETTLE cycle
    code = session.random.choice([code for code in range(256) if code != 128])
    await chip.write(rm.coef_addr(rm.REG_TRIM, TRIM_CHANNEL, TRIM_LANE), code)
    await chip.write(rm.coef_addr(rm.REG_COEF, COEF_CHANNEL, COEF_LANE), rm.coef_word(COEF_OFFSET, COEF_GAIN))
    plan = session.plan(config)
    alignment = session.alignment(plan, config, responder=dict(ack_cycles=ack_cycles))
    await alignment.begin(irq_enable=(1 << IRQ_COMMIT_DONE) | (1 << IRQ_LOCKED) | (1 << IRQ_ALIGN_ERROR))
    plan.train(session.first_number(plan), config.edges_n + config.ref_periods + 8)
    await First(RisingEdge(chip.ports.div_reset_ack), Timer((config.edges_n + config.ref_periods + 4) * plan.period_fs, "fs"))
    if not cases.equal(1, read_int(chip.ports.div_reset_ack), chip.cycle(), "Divider reset handshake", f"{where}: div_reset_ack"):
        return
    acked = chip.cycle()
    prediction = alignment.prediction
    if not cases.check(prediction is not None, chip.cycle(), "a divider restart before the acknowledge", "none", "Divider reset handshake", where):
        return
    divider_word = chip.clock.edge_of(prediction.divider.nominal)[0] - 1

    # The request falls at the second edge after the one that first samples the acknowledge
    await chip.at_edge(acked + 2)
    cases.equal(1, read_int(chip.ports.div_reset_req), chip.cycle(), "Divider reset request", f"{where}: div_reset_req in the cycle after the acknowledge is first sampled")
    settle = max(acked + 2, divider_word + 6) + 2
    commit_cycle = settle + max(16 * settle_units, 1) - 1
    await chip.at_edge(commit_cycle - 1)
    cases.equal(0, read_int(chip.ports.div_reset_req), chip.cycle(), "Divider reset request", f"{where}: div_reset_req two cycles after the acknowledge is first sampled")
    response = await chip.apb.write(rm.REG_CMD, rm.CMD_COMMIT)
    cases.equal(commit_cycle, response.cycle, response.cycle, "testbench", f"{where}: COMMIT write cycle")

    # Copy at the first boundary of the re-phased grid, trim load at least three cycles later
    copy = first_boundary(commit_cycle + 1, prediction, config, lanes)
    await chip.at_edge(copy + 2 * config.frame // lanes + 8)
    done = [cycle - 2 for cycle, _ in irq_rises if cycle > commit_cycle]
    cases.equal(copy, done[0] if done else None, chip.cycle(), "Shadow registers and commit", f"{where}: copy cycle, from the irq of COMMIT_DONE")
    if done:
        copy = done[0]
    load = first_boundary(copy + 3, prediction, config, lanes)
    loads = [(cycle, rising) for cycle, rising in load_rises if cycle > commit_cycle]
    session.log.info("%s: SETTLE from %d, commit in %d, copy in %d, trim_load from %s", where, settle, commit_cycle, copy, [cycle for cycle, _ in loads[:1]])
    everyone = (1 << channels) - 1
    cases.equal((load, f"0x{everyone:X}"), (loads[0][0], f"0x{loads[0][1]:X}") if loads else None, chip.cycle(), "Trim load handshake", f"{where}: first trim_load rise after the commit, channels")
    await chip.take_irqs()
    await chip.cycles(3)

    # Lock, then the coefficient swap at the head marker
    when = await session.lock(alignment, check_search=False)
    if when is None:
        return
    await session.stream(alignment, periods=2, channels=[channel for channel in range(channels) if channel != COEF_CHANNEL])
    alignment.check_head()
    entry = chip.checks()[COEF_CHANNEL]
    for name in ("key_errors", "order_errors", "sof_errors", "unaligned", "idle"):
        cases.equal(0, entry[name], chip.cycle(), "Output stream", f"{where}: ch {COEF_CHANNEL} {name}")
    runs = log.runs(prediction.release_edge - 1, chip.cycle())
    if cases.check(runs, chip.cycle(), "beats after the release", "none", "Output stream", where):
        wrong = []
        for number, (cycle, user, data) in enumerate(runs[0]):
            value = (bits(data, 4, 12) + COEF_LANE) % 4096
            sample = rm.signed(value, 12)
            if number == 0:
                cases.equal((1, prediction.start_lane), (bits(user, 29, 1), bits(user, 25, 4)), cycle, "Ingress", f"{where}: head SOF, LANE")
            new = number > 0 or prediction.start_lane <= COEF_LANE
            expected = int(rm.correct([sample], [COEF_OFFSET], [COEF_GAIN])[0][0]) & 0xFFFF if new else value << 4
            got = bits(data, 16 * COEF_LANE, 16)
            if got != expected:
                wrong.append((number, f"0x{expected:04X}", f"0x{got:04X}"))
        cases.equal([], wrong[:4], chip.cycle(), "Correction", f"{where}: ch {COEF_CHANNEL} lane {COEF_LANE} (beat, expected, got) from the head beat on, head marker on lane {prediction.start_lane}")
    active = await chip.read(rm.coef_addr(rm.REG_COEF_ACTIVE, COEF_CHANNEL, COEF_LANE))
    cases.equal(rm.coef_fields(rm.coef_word(COEF_OFFSET, COEF_GAIN)), rm.coef_fields(active), chip.cycle(), "Register map", f"{where}: COEF_ACTIVE[{COEF_CHANNEL}][{COEF_LANE}]")
    trim = await chip.read(rm.coef_addr(rm.REG_TRIM_ACTIVE, TRIM_CHANNEL, TRIM_LANE))
    cases.equal(code, trim & 0xFF, chip.cycle(), "Trim load handshake", f"{where}: TRIM_ACTIVE[{TRIM_CHANNEL}][{TRIM_LANE}]")
    await session.expect_irqs(alignment, 0, what=f"{where}: event interrupts")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_short_frames_commit_in_settle(dut):
    """F from 2L: a commit in SETTLE is copied on the re-phased grid, loads the trims and swaps at the head marker."""
    session = Session(dut, "test_short_frames_commit_in_settle")
    for case in SHORT_FRAME_CASES:
        await short_frame_case(session, *case)
    session.finish()
