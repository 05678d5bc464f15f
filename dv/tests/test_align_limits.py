"""Alignment at the edges of its settings: the top of R, the shortest frames, restarts beside an edge, and new lengths on a free channel."""

import math
from fractions import Fraction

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
from test_align_corners import BeatLog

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
PHASE_STEPS = 4

# ADC clock phases stay this far from the core clock edges, so that no synchronizer resolves late
EDGE_GUARD = 0.1


def arrival_cycles(chip, channel, reference):
    """A of one channel: start of cycle c_ref to the ADC edge that registers the reference word, in cycles.

    The reference word starts at the reference sample (d = 0). The source computes a word at the
    first ADC edge once its last sample is taken and the ADC latency has passed, and the pins
    register it one edge later.
    """
    core_fs, sample_fs, lanes = chip.grid.core_fs, chip.grid.sample_fs, chip.lanes
    ready = (reference + lanes - 1) * sample_fs + chip.adc_latency[channel]
    computed = chip.adc_start[channel] + am.ceil_div(ready - chip.adc_start[channel], core_fs) * core_fs
    ref_edge, _ = chip.clock.edge_of(reference)
    return Fraction(computed + core_fs - chip.edge_fs(ref_edge - 1), core_fs)


class ReleasePlan:
    """Reference sample and per-channel A of one power-up, ahead of the alignment."""

    def __init__(self, session, config, lane):
        chip, lanes = session.chip, session.lanes
        base = config.period + session.random.randrange(config.period // lanes) * lanes
        instant = base + (chip.clock.lane0(0) + lane) % lanes
        self.plan = session.plan(config, instant=instant)
        number = self.plan.number_after(int(get_sim_time("fs")))
        self.reference = instant + (number + config.ref_periods) * config.period
        self.lane = chip.clock.edge_of(self.reference)[1]
        self.arrivals = [arrival_cycles(chip, channel, self.reference) for channel in range(session.channels)]


async def release_case(session, config, settings, lane, where):
    """One alignment whose outcome the release check decides from the predicted occupancies."""
    chip, cases, lanes = session.chip, session.cases, session.lanes
    await session.power_up(settings)
    release = ReleasePlan(session, config, lane)
    n_rel = (release.lane + config.release) // lanes
    words = [am.release_occupancy(n_rel, arrival) for arrival in release.arrivals]
    cause = am.release_cause(words, config)
    where = f"{where}, R = {config.release}, OCC_MAX {config.occ_max}, reference lane {release.lane}"
    session.log.info("%s: A %s cycles, n_rel %d, occupancy at release %s words, expected cause %d", where, [f"{float(a):.3f}" for a in release.arrivals], n_rel, words, cause)

    alignment = session.alignment(release.plan, config)
    await alignment.begin()
    lock_periods = config.edges_n + config.ref_periods + 4
    release.plan.train(session.first_number(release.plan), lock_periods + SUSTAIN_CYCLES * lanes // config.period + 4)
    status, _ = await alignment.wait_lock(lock_periods)
    prediction = alignment.prediction
    if not cases.check(prediction is not None, chip.cycle(), "a divider restart", "none", "Divider reset handshake", where):
        return None
    if not cases.equal((release.reference % config.period, release.lane), (prediction.reference % config.period, prediction.ref_lane), chip.cycle(), "testbench", f"{where}: reference modulo P and lane"):
        return None

    # Refused with cause OCCUPANCY
    align = await chip.align_status()
    if cause != am.CAUSE_NONE:
        cases.equal(1, status >> IRQ_ALIGN_ERROR & 1, chip.cycle(), "Latency, Legal range of R", f"{where}: IRQ_ALIGN_ERROR, IRQ_STATUS 0x{status:03X}")
        cases.equal((am.ERROR, cause), (align.state, align.cause), chip.cycle(), "Latency, Legal range of R", f"{where}: STATE, CAUSE")
        return "refused"

    # Locked, and held with no word lost
    if not cases.equal((1, am.LOCKED), (status >> IRQ_LOCKED & 1, align.state), chip.cycle(), "Latency, Legal range of R", f"{where}: IRQ_LOCKED and STATE, IRQ_STATUS 0x{status:03X} CAUSE {align.cause}"):
        return None
    await chip.at_edge(max(chip.cycle() + 1, prediction.tvalid_edge + 1))
    alignment.check_head()
    await chip.cycles(SUSTAIN_CYCLES)
    alignment.check_stream(beats_min=SUSTAIN_CYCLES)
    await session.expect_irqs(alignment, 0, what=f"{where}: event interrupts {SUSTAIN_CYCLES} cycles after the lock")
    word = await chip.read("CH_IRQ_STATUS")
    for channel in range(session.channels):
        cases.equal("none", channel_irqs(word, channel), chip.cycle(), "Lock monitoring", f"{where}: ch {channel} CH_IRQ_STATUS")
        stat = await chip.read(rm.REG_SKEW_STAT + 4 * channel)
        cases.equal((words[channel] * lanes,) * 2, (bits(stat, 16, 8), bits(stat, 24, 8)), chip.cycle(), "Marker occupancy", f"{where}: ch {channel} SKEW_STAT LOCK_REF and LAST")
    align = await chip.align_status()
    cases.equal((am.LOCKED, 1, am.CAUSE_NONE), (align.state, align.aligned, align.cause), chip.cycle(), "Lock monitoring", f"{where}: STATE, ALIGNED, CAUSE")
    return "locked"


def clock_settings(session, step):
    """Core clock on the sample grid, ADC clock phases spread over the cycle clear of its edges, fixed ADC latencies."""
    channels, core_fs = session.channels, session.grid.core_fs
    span = 1 - 2 * EDGE_GUARD
    base = (step + session.random.random()) / PHASE_STEPS
    phases = [int((EDGE_GUARD + span * ((base + channel / (channels * PHASE_STEPS)) % 1.0)) * core_fs) for channel in range(channels)]
    latencies = [session.random.randrange(core_fs // 2) for _ in range(channels)]
    return dict(core_phase_fs=0, adc_phase_fs=phases, latency_fs=latencies)


@cocotb.test(timeout_time=2 * WATCHDOG_US, timeout_unit="us")
async def test_release_at_the_top_of_r(dut):
    """R at the top of its legal range and above it, over ADC clock phases: the release locks and holds, or fails with cause OCCUPANCY, as predicted."""
    session = Session(dut, "test_release_at_the_top_of_r")
    lanes = session.lanes
    frame = 16 * lanes
    outcomes = []

    def config_for(period, release, occ_max):
        ref_periods = -(-70 * lanes // period)
        return session.config(period=period, frame=frame, edges_n=1, ref_periods=ref_periods, settle_units=0, ack_timeout_units=16, release=release, occ_min=1, occ_max=occ_max)

    # A low R locks at any phase
    settings = clock_settings(session, 0)
    outcomes.append(await release_case(session, config_for(2 * frame, 10 * lanes, 11), settings, session.random.randrange(lanes), "R = 10L"))

    for step in range(PHASE_STEPS):
        period = (2 * frame, 4 * frame)[step % 2]
        occ_max = (11, 15)[step % 2]
        settings = clock_settings(session, step)
        phases = [round(phase / session.grid.core_fs, 3) for phase in settings["adc_phase_fs"]]
        where = f"P = {period // lanes}L, ADC phases {phases} cycle"

        # Top of the legal range, R = L (13 + floor(A_min)) with A_min over channels and reference lanes
        await session.power_up(settings)
        probe = config_for(period, 8 * lanes, occ_max)
        arrivals = [ReleasePlan(session, probe, lane).arrivals for lane in range(lanes)]
        top = lanes * (am.OCC_SUSTAIN_MAX + 2 + math.floor(min(min(row) for row in arrivals)))
        outcomes.append(await release_case(session, config_for(period, top, occ_max), settings, session.random.randrange(lanes), where))

        # The first R above it that a reference lane refuses
        def refused(release, lane):
            words = [am.release_occupancy((lane + release) // lanes, arrival) for arrival in arrivals[lane]]
            return am.release_cause(words, probe) != am.CAUSE_NONE

        release, lane = next((release, lane) for release in range(top + 1, top + lanes + 1) for lane in range(lanes) if refused(release, lane))
        outcomes.append(await release_case(session, config_for(period, release, occ_max), settings, lane, where))

        # Well above the range, 17L to 18L - 1
        extra = (0, lanes - 1)[step] if step < 2 else session.random.randrange(lanes)
        outcomes.append(await release_case(session, config_for(period, 17 * lanes + extra, occ_max), settings, session.random.randrange(lanes), where))

    session.log.info("outcomes: %s", outcomes)
    session.cases.check(outcomes.count("locked") >= 1 + PHASE_STEPS and outcomes.count("refused") >= 2 * PHASE_STEPS, session.chip.cycle(), "locks at the top of R and refusals above it", outcomes, "testbench")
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


# Free channel under a new P or F

FREE_CYCLES = 400
OLD_PERIOD = 8192

# Beats reach the port 7 cycles after their pop, and the ingress takes the new lengths a few
# cycles after the request rises. A wrap inside this many cycles after the request could fall
# on either side of it, so the tests keep their wraps out of it.
APPLY_SPAN = 40

# The one-shot pulse lies in this word cycle after the request, so the gap in adc_valid is a few
# words and the free channel streams on through the divider reset.
PULSE_AFTER_REQUEST = 2

# Cycles between the request and the wrap of the old P in the one-shot case
WRAP_AFTER_REQUEST = 120


def beat_errors(run, lanes, frame, step_period, jumps=0):
    """Disagreements of one stretch of a free channel with the INDEX sequence of step_period.

    step_period(cycle, index) gives the P under which the index steps on from that beat. The
    head beat has INDEX 0, frame starts lie where the index is a multiple of F, ALIGN is clear
    and lane k holds lane 0 plus k. Lane 0 moves on by L per beat except at up to `jumps` beats.
    """
    wrong, expected, seen_jumps, previous_value = [], 0, 0, None
    for cycle, user, data in run:
        index, value = bits(user, 0, 25), bits(data, 4, 12)
        starts = [lane for lane in range(lanes) if (expected + lane) % frame == 0]
        got = (index, bits(user, 29, 1), bits(user, 25, 4) if starts else 0, bits(user, 30, 1))
        want = (expected, int(bool(starts)), starts[0] if starts else 0, 0)
        if got != want:
            wrong.append((cycle, "INDEX SOF LANE ALIGN", want, got))
        if any(bits(data, 16 * lane, 16) != ((value + lane) % 4096) << 4 for lane in range(lanes)):
            wrong.append((cycle, "lanes", f"0x{data:X}"))
        if previous_value is not None and value != (previous_value + lanes) % 4096:
            seen_jumps += 1
            if seen_jumps > jumps:
                wrong.append((cycle, "lane 0 value", previous_value, value))
        previous_value = value
        expected = (expected + lanes) % step_period(cycle, expected)
    return wrong


def wraps_of(run, lanes):
    """Port cycles of the beats whose INDEX steps down."""
    return [cycle for (_, before, _), (cycle, user, _) in zip(run, run[1:]) if bits(user, 0, 25) < bits(before, 0, 25)]


async def free_channel_run(session, old, new, one_shot, ready=None, run_cycles=0):
    """Channel 0 out of CH_ENABLE runs free under `old` from an ALIGN_STOP, then the other channels align under `new`.

    ready(log) returns True once the free run is where the alignment should start. The run goes
    on for at least run_cycles after the request. Returns
    (log, cycle of the ALIGN_STOP write, first cycle with div_reset_req high, CH_IRQ_STATUS
    cleared before the start and read at the end).
    """
    chip, cases, lanes = session.chip, session.cases, session.lanes
    await session.power_up()
    log = BeatLog(chip, 0)
    session.tracers.append(log.task)
    await chip.configure(old)
    stopped = await chip.write("CMD", CMD_ALIGN_STOP)
    await chip.at_edge(stopped + FREE_CYCLES)
    while ready is not None and not ready(log):
        await chip.cycles(4)
    await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)

    plan = session.plan(new)
    alignment = session.alignment(plan, new)
    await alignment.begin()
    if one_shot:
        await First(RisingEdge(chip.ports.div_reset_req), Timer(64 * session.grid.core_fs, "fs"))
        request = chip.cycle_of(int(get_sim_time("fs")))
        instant = chip.clock.lane0(request + PULSE_AFTER_REQUEST + 1) + lanes // 2
        plan.one_shot(instant * session.grid.sample_fs - session.grid.sample_fs // 2)
    else:
        plan.train(session.first_number(plan), 24)
    when = await session.lock(alignment)
    resets = alignment.responder.resets
    request = chip.cycle_of(resets[0].request_fs) if resets else None

    # The one-shot pulse comes before the last beats of the flushed channels leave, so their stream checks would see them
    if when is not None and not one_shot:
        await session.stream(alignment, channels=[channel for channel in range(1, session.channels)])
        alignment.check_head(channels=range(1, session.channels))
    if request is not None:
        await chip.at_edge(max(chip.cycle() + 1, request + run_cycles))
    return log, stopped, request, await chip.read("CH_IRQ_STATUS")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_free_channel_takes_a_smaller_period(dut):
    """Channel 0 out of CH_ENABLE runs free with P = 8192 while an alignment applies P = 32L: its INDEX finishes the old multiframe, then counts modulo 32L."""
    session = Session(dut, "test_free_channel_takes_a_smaller_period")
    chip, cases, lanes = session.chip, session.cases, session.lanes
    mask = (1 << session.channels) - 2
    frame = 8 * lanes

    def steps(request, old_period, new_period):
        """P of each step. The new P takes over at the first wrap that the port shows after the ingress took it."""
        taken = []

        def period(cycle, index):
            if taken:
                return new_period
            if index + lanes == old_period and cycle > request + APPLY_SPAN:
                taken.append(cycle)
            return old_period

        return period

    for one_shot in (False, True):
        mode = am.ONE_SHOT if one_shot else am.PERIODIC
        old = session.config(period=OLD_PERIOD, frame=frame, ch_enable=mask)
        new = session.config(period=32 * lanes, frame=frame, ch_enable=mask, mode=mode, edges_n=1 if one_shot else 2)
        where = "one-shot" if one_shot else "periodic"

        def ready(log):
            """In the one-shot case the alignment starts so that the old P wraps after the request."""
            if not one_shot or not log.samples:
                return True
            cycle, _, user, _ = log.samples[-1]
            left = (OLD_PERIOD - bits(user, 0, 25)) // lanes
            return left <= WRAP_AFTER_REQUEST + 60

        run_cycles = WRAP_AFTER_REQUEST + 3 * new.period // lanes + 60
        log, stopped, request, word = await free_channel_run(session, old, new, one_shot, ready, run_cycles)
        if not cases.check(request is not None, chip.cycle(), "a divider reset request", "none", "Divider reset handshake", where):
            continue
        runs = [run for run in log.runs(stopped + 2, chip.cycle()) if run[0][0] > stopped + 2]
        session.log.info("%s: request in cycle %d, ch 0 stretches (first cycle, beats, first and last INDEX) %s", where, request, [(run[0][0], len(run), bits(run[0][1], 0, 25), bits(run[-1][1], 0, 25)) for run in runs])
        wraps = [cycle for run in runs[:1] for cycle in wraps_of(run, lanes)]
        cases.check(not any(request <= cycle <= request + APPLY_SPAN for cycle in wraps), chip.cycle(), f"no wrap in cycles {request} to {request + APPLY_SPAN}", wraps, "testbench", where)

        if one_shot:
            # One stretch through the divider reset, the old P up to its wrap, then 32L
            if not cases.equal((1, "none"), (len(runs), channel_irqs(word, 0)), chip.cycle(), "Ingress flush", f"{where}: ch 0 stretches and CH_IRQ_STATUS"):
                continue
            period = steps(request, OLD_PERIOD, new.period)
            wrong = beat_errors(runs[0], lanes, frame, period, jumps=1)
            cases.equal([], wrong[:4], chip.cycle(), "Disabled channels, Sample index", f"{where}: ch 0 beats off the rule")
            cases.check(len([cycle for cycle in wraps if cycle > request + APPLY_SPAN]) >= 3, chip.cycle(), "the wrap of P = 8192 and two of P = 32L", wraps, "testbench", where)
        else:
            # The underflow of the divider reset ends the stretch under the old P, and the next one counts modulo 32L
            if not cases.equal((2, "UNDERFLOW"), (len(runs), channel_irqs(word, 0)), chip.cycle(), "Ingress flush", f"{where}: ch 0 stretches and CH_IRQ_STATUS"):
                continue
            for number, run in enumerate(runs):
                period = steps(request, OLD_PERIOD, new.period) if number == 0 else (lambda cycle, index: new.period)
                wrong = beat_errors(run, lanes, frame, period)
                cases.equal([], wrong[:4], chip.cycle(), "Disabled channels, Sample index", f"{where}: ch 0 beats off the rule in stretch {number}")
        for channel in range(1, session.channels):
            cases.equal("none", channel_irqs(word, channel, CH_IRQ_LOSSES), chip.cycle(), "Lock monitoring", f"{where}: ch {channel} CH_IRQ_STATUS")
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_free_channel_takes_a_new_frame_length(dut):
    """Channel 0 out of CH_ENABLE runs free while an alignment changes F from 8L to 6L: the request slips none of its frames."""
    session = Session(dut, "test_free_channel_takes_a_new_frame_length")
    chip, cases, lanes = session.chip, session.cases, session.lanes
    mask = (1 << session.channels) - 2
    period = 48 * lanes
    for one_shot in (False, True):
        mode = am.ONE_SHOT if one_shot else am.PERIODIC
        old = session.config(period=period, frame=8 * lanes, ch_enable=mask)
        new = session.config(period=period, frame=6 * lanes, ch_enable=mask, mode=mode, edges_n=1 if one_shot else 2)
        where = "one-shot" if one_shot else "periodic"
        log, stopped, request, word = await free_channel_run(session, old, new, one_shot)
        runs = [run for run in log.runs(stopped + 2, chip.cycle()) if run[0][0] > stopped + 2]
        session.log.info("%s: request in cycle %s, ch 0 stretches (first cycle, beats) %s, CH_IRQ_STATUS 0x%08X", where, request, [(run[0][0], len(run)) for run in runs], word)

        frame_starts = [(cycle, bits(user, 0, 25), bits(user, 25, 4)) for run in runs for cycle, user, _ in run if user >> 29 & 1 and request is not None and request - 8 <= cycle <= request + 80]
        session.log.info("%s: ch 0 frame starts (cycle, INDEX, LANE) around the request %s", where, frame_starts)

        # A gap in adc_valid or a new F is no cause of a slip, and the divider reset underflows the channel only in periodic mode
        expected = "none" if one_shot else "UNDERFLOW"
        cases.equal(expected, channel_irqs(word, 0), chip.cycle(), "Ingress", f"{where}: ch 0 CH_IRQ_STATUS after F changed while it ran")
        if not one_shot and len(runs) == 2:
            wrong = beat_errors(runs[1], lanes, new.frame, lambda cycle, index: period)
            cases.equal([], wrong[:4], chip.cycle(), "Disabled channels", f"{where}: ch 0 beats after the underflow")
        for channel in range(1, session.channels):
            cases.equal("none", channel_irqs(word, channel, CH_IRQ_LOSSES), chip.cycle(), "Lock monitoring", f"{where}: ch {channel} CH_IRQ_STATUS")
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
