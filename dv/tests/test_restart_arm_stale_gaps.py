"""Restart arm against a stale gap in adc_valid: dropped one-shot requests, late restart words of an off-grid divider edge, and a relock after an acknowledge timeout."""

import random
from fractions import Fraction

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer

from harness.instants import CMD_ALIGN_START, CMD_ALIGN_STOP, IRQ_ALIGN_ERROR, read_int
from model import align_model as am
from test_align import IRQ_AFTER_STATE, ONE_SHOT_REQUEST, WATCHDOG_US, Session, request_due
from test_align_limits import arrival_cycles

BUILDS = ("small", "large")
TOPLEVEL = "rsl_chip4_tb"
EXTRA_SOURCES = ["dv/harness/rsl_chip4_tb.sv"]
TIMEOUT = 600

# One-shot arm in t + 7, six cycles ahead of the request, and the arm of a repeat six cycles before it is due
ONE_SHOT_ARM = 7
ARM_LEAD = 6

# The analog block drops adc_valid right after the request rises. A later hold can miss a pulse in
# r + 1 on a channel whose restart word is taken by the first ADC edge that sees the hold.
HOLD_CYCLES = 0

# The command that drops the first one-shot request comes this many cycles after it rose, with adc_valid held
DROP_AFTER_REQUEST = 4

# Cycles for which the analog block still holds adc_valid after a dropped request falls
RELEASE_DELAYS = tuple(range(9))

# Word cycle of the one-shot pulse, in cycles after the request
PULSE_AFTER_REQUEST = (1, 3)

DROPS = ("align_start", "align_stop_then_start")

REQUEST_LIMIT = 64

# Acknowledge timeout of the relock case, 32 cycles from the one-shot due cycle t + 1
ACK_UNITS = 2

# Off-grid divider edge of the repeat cases, with the shortest P
PERIOD_UNITS = 32
OFF_GRID_SAMPLES = 5
SEARCH_EDGES = 2
REF_PERIODS = 2

# Cycles from the arm's rise to the ADC edge that takes the stale restart word, earliest channel
LATE_OFFSET = Fraction(7, 2)
SWEEP_OFFSETS = (-2, -1, 0, 1, 2, 3, 4, 5)

# The repeat holds adc_valid from cycle a + 7, so the stale restart word must be taken before it
LATEST_OFFSET = 6

# ADC latencies tried, in quarter-cycle steps up to 24 cycles
LATENCY_STEPS = 4 * 24

# A < latency + 4 cycles, so n_rel = ceil(latency) + 8 keeps the head word readable and the occupancy legal
RELEASE_MARGIN = 8


def named(keys):
    return [cocotb.Param(key, key) for key in keys]


def now_fs():
    return int(get_sim_time("fs"))


def instant_fs(session, instant):
    """Rise time that puts an unflagged edge on the given sample."""
    sample = session.grid.sample_fs
    return instant * sample - sample // 2


async def request_low(chip, limit=REQUEST_LIMIT):
    """True once div_reset_req is low, False if it stays high for limit cycles."""
    if read_int(chip.ports.div_reset_req):
        await First(FallingEdge(chip.ports.div_reset_req), Timer(limit * chip.grid.core_fs, "fs"))
    return not read_int(chip.ports.div_reset_req)


def valid_back(chip, unhold_fs, cycle):
    """Per channel, cycles from the start of a cycle to the ADC edge that first samples adc_valid high after the hold ends."""
    if unhold_fs is None:
        return None
    core_fs = chip.grid.core_fs
    offsets = []
    for start in chip.adc_start[: chip.channels]:
        registered = start + ((unhold_fs - start) // core_fs + 1) * core_fs
        offsets.append(round((registered + core_fs - chip.edge_fs(cycle)) / core_fs, 2))
    return offsets


def restart_gaps(chip, record, cycle):
    """Per channel, cycles from the start of a cycle to the first ADC edge that samples adc_valid low and to the one that takes the restart word."""
    if record.hold_fs is None or record.nominal is None:
        return None
    core_fs = chip.grid.core_fs
    gaps = []
    for channel, start in enumerate(chip.adc_start[: chip.channels]):
        low = start + ((record.hold_fs - start) // core_fs + 2) * core_fs
        ready = (record.nominal + chip.lanes - 1) * chip.grid.sample_fs + chip.adc_latency[channel]
        back = start + (am.ceil_div(ready - start, core_fs) + 1) * core_fs
        gaps.append((round((low - chip.edge_fs(cycle)) / core_fs, 2), round((back - chip.edge_fs(cycle)) / core_fs, 2)))
    return gaps


async def next_request(chip, limit=REQUEST_LIMIT):
    """Cycle in which div_reset_req rises next, or None within limit cycles."""
    if not read_int(chip.ports.div_reset_req):
        await First(RisingEdge(chip.ports.div_reset_req), Timer(limit * chip.grid.core_fs, "fs"))
    if not read_int(chip.ports.div_reset_req):
        return None
    return chip.cycle_of(now_fs())


def add_pulse(session, plan, request, after):
    """Single pulse on a random lane of word cycle request + after."""
    chip = session.chip
    instant = chip.clock.lane0(request + after + 1) + session.random.randrange(session.lanes)
    return plan.one_shot(instant_fs(session, instant))


def cycles_after(chip, time_fs, cycle):
    """Time in cycles from the start of a cycle, two decimals, for the log."""
    if time_fs is None:
        return None
    return round((time_fs - chip.edge_fs(cycle)) / chip.grid.core_fs, 2)


async def check_one_shot_lock(session, alignment, pulse_rise, cause, what):
    """Lock on the planned pulse, head beat and stream. True when it locked."""
    chip, cases = session.chip, session.cases
    when = await session.lock(alignment)
    record = alignment.responder.resets[-1]
    request = chip.cycle_of(record.request_fs)
    gaps = restart_gaps(chip, record, request)
    session.log.info("%s: restart gap per channel, first low word and restart word, in cycles after r = %d: %s", what, request, gaps)
    cases.check(gaps is not None and all(low < back for low, back in gaps), request, "a gap in adc_valid before the restart word on every channel", gaps, "testbench", what)
    if when is None:
        return False
    cases.equal(pulse_rise, alignment.prediction.divider.rise_fs, chip.cycle(), "Alignment, DIVRESET", f"{what}: divider edge is the pulse after the request")
    await session.stream(alignment, periods=2)
    alignment.check_head()
    align = await chip.align_status()
    cases.equal((am.LOCKED, cause, 1), (align.state, align.cause, align.aligned), chip.cycle(), "Alignment", f"{what}: STATE, CAUSE, ALIGNED")
    cases.equal(1, await chip.read("LOCK_COUNT"), chip.cycle(), "Register map", f"{what}: LOCK_COUNT")
    cases.equal(1, len(alignment.responder.done()), chip.cycle(), "Divider reset handshake", f"{what}: divider restarts")
    await session.expect_irqs(alignment, 0, what=f"{what}: event interrupts")
    return True


# One-shot request dropped by a command


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@cocotb.parametrize(drop=named(DROPS), delay=RELEASE_DELAYS, pulse=PULSE_AFTER_REQUEST)
async def test_one_shot_restart_after_a_dropped_request(dut, drop, delay, pulse):
    """A one-shot request dropped with adc_valid held, the hold ending 0 to 8 cycles after the request falls, then a new one-shot start whose pulse follows its request."""
    session = Session(dut, f"test_one_shot_restart_after_a_dropped_request[{drop}-{delay}-{pulse}]")
    chip, cases = session.chip, session.cases
    what = f"{drop.replace('_', ' ')}, hold {delay} cycles past the fall, pulse in r + {pulse}"
    config = session.config(mode=am.ONE_SHOT, edges_n=1)
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config, responder=dict(hold_cycles=HOLD_CYCLES, dropped_hold_cycles=delay))
    await alignment.begin()
    first_start = alignment.command_cycle

    # First request, held and never given an edge
    request = await next_request(chip)
    if not cases.check(request is not None, chip.cycle(), "a request", "none", "Alignment", f"{what}: first request"):
        session.finish()
        return
    cases.equal(first_start + ONE_SHOT_REQUEST, request, request, "Alignment timing, Divider reset request", f"{what}: first one-shot div_reset_req rise cycle")
    if drop == "align_start":
        t = await session.command_at(request + DROP_AFTER_REQUEST, CMD_ALIGN_START)
    else:
        await session.command_at(request + DROP_AFTER_REQUEST, CMD_ALIGN_STOP)
        t = await chip.write("CMD", CMD_ALIGN_START) + 1
    alignment.command_cycle = t
    alignment.start_fs = now_fs()
    dropped = alignment.responder.resets[0]
    cases.check(await request_low(chip), chip.cycle(), "the request dropped", "still high", "Alignment", f"{what}: request after the command")
    cases.check(dropped.hold_fs is not None and dropped.hold_fs < chip.edge_fs(t), t, "adc_valid held before the command", cycles_after(chip, dropped.hold_fs, t), "testbench", what)

    # New request, with the pulse right after it
    request = await next_request(chip)
    if not cases.check(request is not None, chip.cycle(), "a request", "none", "Alignment", f"{what}: request of the new start"):
        session.finish()
        return
    rise = add_pulse(session, plan, request, pulse)
    cases.equal(t + ONE_SHOT_REQUEST, request, request, "Alignment timing, Divider reset request", f"{what}: one-shot div_reset_req rise cycle")
    session.log.info(
        "%s: t = %d, dropped request fell at t + %s, hold ended at t + %s, new request in t + %d, adc_valid sampled high again at a + %s per channel (arm a = t + %d)",
        what, t, cycles_after(chip, dropped.release_fs, t), cycles_after(chip, dropped.unhold_fs, t), request - t, valid_back(chip, dropped.unhold_fs, t + ONE_SHOT_ARM), ONE_SHOT_ARM,
    )
    cases.check(dropped.unhold_fs is not None and dropped.unhold_fs < chip.edge_fs(request), request, "the stale hold over before the new request", cycles_after(chip, dropped.unhold_fs, t), "testbench", what)
    await check_one_shot_lock(session, alignment, rise, am.CAUSE_NONE, what)
    align = await chip.align_status()
    cases.equal(1, align.tries, chip.cycle(), "Alignment timing, Divider reset request", f"{what}: DIVRESET_TRIES")
    session.finish()


# Relock from ERROR after an acknowledge timeout


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@cocotb.parametrize(delay=RELEASE_DELAYS, pulse=PULSE_AFTER_REQUEST)
async def test_relock_after_an_ack_timeout_with_valid_held(dut, delay, pulse):
    """Relock policy in one-shot mode: a request without a pulse times out while adc_valid is held, the hold ends 0 to 8 cycles after the fall, and the relock's request locks on the pulse after it."""
    session = Session(dut, f"test_relock_after_an_ack_timeout_with_valid_held[{delay}-{pulse}]")
    chip, cases = session.chip, session.cases
    what = f"hold {delay} cycles past the timeout, pulse in r + {pulse}"
    config = session.config(mode=am.ONE_SHOT, edges_n=1, policy=am.POLICY_RELOCK, ack_timeout_units=ACK_UNITS)
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config, responder=dict(hold_cycles=HOLD_CYCLES, dropped_hold_cycles=delay))
    rises = session.watch_irq()
    await alignment.begin()
    t = alignment.command_cycle

    request = await next_request(chip)
    if not cases.check(request is not None, chip.cycle(), "a request", "none", "Alignment", f"{what}: first request"):
        session.finish()
        return
    cases.equal(t + ONE_SHOT_REQUEST, request, request, "Alignment timing, Divider reset request", f"{what}: one-shot div_reset_req rise cycle")
    error = t + 1 + ACK_UNITS * 16

    # The relock's request, and its pulse
    await request_low(chip, error - request + REQUEST_LIMIT)
    relock_request = await next_request(chip, error - request + REQUEST_LIMIT)
    if not cases.check(relock_request is not None, chip.cycle(), "a request after the timeout", "none", "Alignment, ERROR", f"{what}: relock request"):
        session.finish()
        return
    rise = add_pulse(session, plan, relock_request, pulse)
    timed_out = alignment.responder.resets[0]
    cases.equal(error + IRQ_AFTER_STATE, rises[0] if rises else None, relock_request, "Alignment timing, Acknowledge timeout", f"{what}: irq rise for ALIGN_ERROR (ERROR in t + 1 + 16 ACK_TIMEOUT)")
    cases.check(timed_out.hold_fs is not None and timed_out.hold_fs < chip.edge_fs(error), relock_request, "adc_valid held before the timeout", cycles_after(chip, timed_out.hold_fs, error), "testbench", what)
    session.log.info(
        "%s: t = %d, ERROR in t + %d, request fell at t + %s, hold ended at t + %s, relock request in t + %d, adc_valid sampled high again at a + %s per channel (arm a six cycles before the request)",
        what, t, error - t, cycles_after(chip, timed_out.release_fs, t), cycles_after(chip, timed_out.unhold_fs, t), relock_request - t, valid_back(chip, timed_out.unhold_fs, relock_request - ARM_LEAD),
    )
    cases.check(timed_out.unhold_fs is not None and timed_out.unhold_fs < chip.edge_fs(relock_request), relock_request, "the stale hold over before the relock request", cycles_after(chip, timed_out.unhold_fs, relock_request), "testbench", what)
    status = await chip.take_irqs()
    cases.equal(1, status >> IRQ_ALIGN_ERROR & 1, chip.cycle(), "Alignment, ERROR", f"{what}: IRQ_ALIGN_ERROR")
    await chip.cycles(2)

    # CAUSE keeps the acknowledge timeout through the relock
    await check_one_shot_lock(session, alignment, rise, am.CAUSE_ACK_TIMEOUT, what)
    cases.equal(2, alignment.responder.requests, chip.cycle(), "Alignment, ERROR", f"{what}: divider reset requests")
    session.finish()


# Off-grid divider edge with a late restart word


def stale_offsets(grid, core_start_fs, adc_starts_fs, latency_fs, nominal, period):
    """Cycles from the start of the repeat's arm cycle to the ADC edge that takes each channel's restart word of an edge at sample nominal."""
    clock = am.ChipClock(grid, core_start_fs)
    due = clock.edge_of(nominal + period // 2)[0]
    arm_fs = clock.edge_fs(due - ARM_LEAD)
    core_fs = grid.core_fs
    ready = (nominal + grid.lanes - 1) * grid.sample_fs + latency_fs
    offsets = []
    for start in adc_starts_fs:
        computed = start + am.ceil_div(ready - start, core_fs) * core_fs
        offsets.append(Fraction(computed + core_fs - arm_fs, core_fs))
    return offsets


def late_settings(session, target):
    """Clock phases and one ADC latency for every channel that put the earliest stale restart word near target."""
    grid, lanes, channels = session.grid, session.lanes, session.channels
    core_fs = grid.core_fs
    pick = random.Random(session.seed + 7)
    core_phase = pick.randrange(core_fs)
    adc_phases = [pick.randrange(core_fs) for _ in range(channels)]
    period = PERIOD_UNITS * lanes

    # Bench clocks start on a whole core period, so a start of 0 gives the same offsets
    best = None
    for step in range(LATENCY_STEPS):
        latency = step * core_fs // 4
        for lane in range(lanes):
            offsets = stale_offsets(grid, core_phase, adc_phases, latency, 1000 * period + lane, period)
            score = abs(min(offsets) - target)
            if best is None or score < best[0]:
                best = (score, latency)
    latency = best[1]
    return dict(core_phase_fs=core_phase, adc_phase_fs=adc_phases, latency_fs=[latency] * channels), latency


def pick_instant(session, latency, target):
    """SYSREF grid instant whose off-grid edge puts the earliest stale restart word nearest to target on this power-up."""
    chip, lanes = session.chip, session.lanes
    period = PERIOD_UNITS * lanes
    base = period + session.random.randrange(period // lanes) * lanes

    def score(lane):
        offsets = stale_offsets(chip.grid, chip.clock.start_fs, chip.adc_start, latency, base + lane + OFF_GRID_SAMPLES + 1000 * period, period)
        return abs(min(offsets) - target)

    return base + min(range(lanes), key=score)


async def off_grid_repeat(session, target, what):
    """SEARCH, an off-grid divider edge whose restart word arrives about target cycles after the repeat's arm rises, then the repeat and its lock."""
    chip, cases, lanes = session.chip, session.cases, session.lanes
    settings, latency = late_settings(session, target)
    latency_cycles = -(-latency // session.grid.core_fs)
    period = PERIOD_UNITS * lanes
    config = session.config(
        period=period, frame=8 * lanes, edges_n=SEARCH_EDGES, ref_periods=REF_PERIODS, settle_units=0, ack_timeout_units=16, release=(latency_cycles + RELEASE_MARGIN) * lanes
    )
    await session.power_up(settings)
    plan = session.plan(config, instant=pick_instant(session, latency, target))
    alignment = session.alignment(plan, config)
    await alignment.begin()
    first = session.first_number(plan)
    plan.train(first, 24, shift={first + SEARCH_EDGES: OFF_GRID_SAMPLES * session.grid.sample_fs})

    # What the first request and its repeat should meet
    edges = alignment.search_edges()
    result = am.search(edges, config)
    if not cases.check(result is not None, chip.cycle(), "a completed SEARCH", "too few edges planned", "testbench", what):
        return
    due = request_due(chip, result, config)
    stale = next(edge for edge in edges if edge.nominal >= chip.clock.lane0(due + 1))
    repeat_due = chip.clock.edge_of(stale.resolved + period // 2)[0]
    divider = next(edge for edge in edges if edge.nominal >= chip.clock.lane0(repeat_due + 1))
    cases.equal(plan.pulses[SEARCH_EDGES][0], stale.rise_fs, chip.cycle(), "testbench", f"{what}: the first divider edge is the shifted pulse")
    cases.check(not am.on_grid(stale.resolved, result.last.resolved, period), chip.cycle(), "an off-grid first divider edge", stale, "testbench", what)
    cases.check(am.on_grid(divider.resolved, result.last.resolved, period), chip.cycle(), "an on-grid repeat divider edge", divider, "testbench", what)
    offsets = stale_offsets(chip.grid, chip.clock.start_fs, chip.adc_start, latency, stale.nominal, period)
    session.log.info(
        "%s: ADC latency %.2f cycles, R = %d, request due in %d, off-grid edge in word cycle %d, repeat due in %d (arm in %d), stale restart words taken %s cycles after the arm rises",
        what, latency / session.grid.core_fs, config.release, due, am.word_cycle(stale.nominal, chip.clock), repeat_due, repeat_due - ARM_LEAD, [round(float(value), 2) for value in offsets],
    )
    cases.check(abs(min(offsets) - target) <= Fraction(1, 2), chip.cycle(), f"earliest stale restart word within half a cycle of a{float(target):+}", offsets, "testbench", what)
    cases.check(max(offsets) < LATEST_OFFSET, chip.cycle(), f"stale restart words before the repeat's hold in a + {LATEST_OFFSET + 1}", offsets, "testbench", what)

    # Lock on the repeat
    when = await session.lock(alignment, limit_periods=SEARCH_EDGES + REF_PERIODS + 8, check_search=False)
    resets = alignment.responder.resets
    requests = [chip.cycle_of(reset.request_fs) for reset in resets]
    cases.equal([due, repeat_due], requests, chip.cycle(), "Alignment timing, Divider reset request", f"{what}: div_reset_req rise cycles of the request and its repeat")
    cases.equal([stale.rise_fs, divider.rise_fs], [reset.rise_fs for reset in resets], chip.cycle(), "Alignment, DIVRESET", f"{what}: divider edges of the request and its repeat")
    if when is None:
        return
    prediction = alignment.prediction
    cases.equal(divider.rise_fs, prediction.divider.rise_fs, chip.cycle(), "Alignment, DIVRESET", f"{what}: divider edge of the lock")

    # The release check must pass with this latency and R
    n_rel = (prediction.ref_lane + config.release) // lanes
    words = [am.release_occupancy(n_rel, arrival_cycles(chip, channel, prediction.reference)) for channel in range(session.channels)]
    causes = [am.release_cause([count - late for count in words], config) for late in (0, 1)]
    cases.equal([am.CAUSE_NONE] * 2, causes, chip.cycle(), "testbench", f"{what}: R legal for the latency, occupancies {words} words")

    await session.stream(alignment, periods=3)
    alignment.check_head()
    align = await chip.align_status()
    got = (align.state, align.cause, align.aligned, align.tries)
    cases.equal((am.LOCKED, am.CAUSE_NONE, 1, 2), got, chip.cycle(), "Alignment timing, Divider reset request", f"{what}: STATE, CAUSE, ALIGNED, DIVRESET_TRIES")
    cases.equal(1, await chip.read("LOCK_COUNT"), chip.cycle(), "Register map", f"{what}: LOCK_COUNT")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_off_grid_repeat_with_a_late_restart_word(dut):
    """Periodic mode with a large ADC latency and R to match: the off-grid edge's restart word comes after the repeat's arm has risen, and the repeat locks."""
    session = Session(dut, "test_off_grid_repeat_with_a_late_restart_word")
    await off_grid_repeat(session, LATE_OFFSET, f"stale restart word {float(LATE_OFFSET)} cycles after the arm")
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@cocotb.parametrize(offset=SWEEP_OFFSETS)
async def test_off_grid_repeat_stale_word_sweep(dut, offset):
    """The off-grid edge's restart word taken from two cycles before to five cycles after the repeat's arm rises, through the moment the re-armed write side sees it."""
    session = Session(dut, f"test_off_grid_repeat_stale_word_sweep[{offset}]")
    await off_grid_repeat(session, offset, f"stale restart word near a{offset:+d}")
    session.finish()
