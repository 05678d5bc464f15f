"""Divider reset requests held back by the acknowledge or by a stopped write side, and requests that nothing holds back."""

import cocotb

from harness.divider import DividerResponder
from harness.instants import CH_IRQ_LOST, REG, bits
from model import align_model as am
from test_align import WATCHDOG_US, Session

BUILDS = ("small", "large")
TOPLEVEL = "rsl_chip4_tb"
EXTRA_SOURCES = ["dv/harness/rsl_chip4_tb.sv"]
TIMEOUT = 600

CH_IRQ_EVENTS = 0x3F

# adc_valid drops at the first ADC edge after the request rises, the earliest that the contract allows
EARLIEST_HOLD = 0

# The first acknowledge rises in w + 5 of the off-grid divider edge, so it is first sampled in w + 6
# and the off-grid decision drops the request before the acknowledge could
FIRST_ACK_AFTER_WORD = 5

# Cycles from the end of an ADC reset to the first cycle in which STATUS.CH_RUNNING reads it
# running, a first guess that the calibration run corrects
RUNNING_GUESS = 2

# Back-to-back STATUS reads, one first access cycle every three cycles
POLL_STEP = 3

# Cycles after the last pre-flush beat could reach the port
FLUSH_DRAIN = 3

# The ADC reset starts this many cycles ahead of the due cycle, after SEARCH has ended
RESET_LEAD = 12

MODES = {"periodic": am.PERIODIC, "gapped": am.GAPPED}


class HeldResponder(DividerResponder):
    """Divider responder whose acknowledge of chosen requests rises and falls in given cycles.

    timing maps a request number to (rise cycle, fall cycle). The acknowledge rises inside the rise
    cycle, or at the restart word when that comes later, and falls inside the fall cycle, or as soon
    as the request has fallen when that comes later.
    """

    def __init__(self, chip, plan, timing, **kwargs):
        super().__init__(chip, plan, **kwargs)
        self.timing = timing
        self.ack_low = {}

    def inside(self, cycle):
        core_fs = self.chip.grid.core_fs
        return self.chip.edge_fs(cycle) + core_fs // 4 + self.random.randrange(core_fs // 2)

    def _ack_fs(self, number, record):
        rise_cycle, _ = self.timing.get(number, (None, None))
        if rise_cycle is None:
            return super()._ack_fs(number, record)
        return max(record.restart_fs, self.inside(rise_cycle))

    def _ack_low_fs(self, number, record):
        _, fall_cycle = self.timing.get(number, (None, None))
        if fall_cycle is None:
            low_fs = super()._ack_low_fs(number, record)
        else:
            low_fs = max(record.release_fs + self.chip.grid.core_fs // 4, self.inside(fall_cycle))
        self.ack_low[number] = low_fs
        return low_fs


def held_alignment(session, plan, config, timing=None):
    """Alignment whose divider responder drops adc_valid at once and acknowledges on the given timing."""
    chip = session.chip
    alignment = session.alignment(plan, config, responder=dict(hold_cycles=EARLIEST_HOLD))
    if timing is not None:
        alignment.responder.stop()
        responder = HeldResponder(chip, plan, timing, hold_cycles=EARLIEST_HOLD, seed=chip.number)
        responder.restarted = alignment._restarted
        alignment.responder = responder.start()

    # With the divider edge right after the request, beats popped before the flush are still on
    # their way to the port at the restart, so the beat checks start once they are out
    async def enable_after_flush():
        request = chip.cycle_of(alignment.responder.resets[-1].request_fs)
        await chip.at_edge(max(chip.cycle() + 2, request + am.POP_TO_PORT + FLUSH_DRAIN))
        chip.enable_checks(True)

    alignment._enable_later = enable_after_flush
    return alignment


def short_config(session, units, **fields):
    """P = units * L. With P = 32L the lock takes two reference periods, so that SETTLE ends before the start point."""
    values = dict(period=units * session.lanes, frame=8 * session.lanes, edges_n=2, ref_periods=2 if units < 64 else 1)
    values.update(fields)
    return session.config(**values)


def cycle_inside(chip, time_fs):
    """Cycle that a time lies in, from the clock edge that starts it."""
    return (time_fs - chip.clock.start_fs) // chip.grid.core_fs


async def check_locked(session, alignment, tries, what, limit_periods=None):
    """Lock with the head beat and stream of every channel against the model. True when it locked."""
    chip, cases, config = session.chip, session.cases, alignment.config
    when = await session.lock(alignment, limit_periods=limit_periods, check_search=False)
    align = await chip.align_status()
    if when is None:
        cases.check(False, chip.cycle(), "LOCKED", f"STATE {align.state}, CAUSE {align.cause}", "Alignment timing, Divider reset request", f"{what}: alignment result")
        return False
    got = (align.state, align.cause, align.aligned, align.tries)
    cases.equal((am.LOCKED, am.CAUSE_NONE, 1, tries), got, chip.cycle(), "Alignment timing, Divider reset request", f"{what}: STATE, CAUSE, ALIGNED, DIVRESET_TRIES")
    await session.stream(alignment, periods=max(2, 256 * session.lanes // config.period))
    alignment.check_head()
    return True


def first_request_plan(session, alignment, config, t):
    """Planned edges, the model's SEARCH result, and the due and rise cycles of the first request (result None when SEARCH cannot end)."""
    edges = alignment.search_edges()
    result = am.search(edges, config)
    if not session.cases.check(result is not None, t, "a completed SEARCH", "too few edges planned", "testbench"):
        return edges, None, None, None
    due = am.request_due(result.last.resolved, config.period, session.chip.clock)
    return edges, result, due, am.request_cycle(due, check_end=t + am.REQUEST_AFTER_COMMAND)


def request_rise(chip, record):
    return chip.cycle_of(record.request_fs)


# Repeat held back by the acknowledge


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@cocotb.parametrize(units=(32, 64), lead=(1, 2))
async def test_repeat_held_by_acknowledge(dut, units, lead):
    """An off-grid divider edge drops the request, and the repeat, held back by a high acknowledge, rises lead cycles before the word cycle of the next edge."""
    name = f"test_repeat_held_by_acknowledge[{units}-{lead}]"
    session = Session(dut, name)
    chip, cases, lanes = session.chip, session.cases, session.lanes
    config = short_config(session, units)
    what = f"P = {units}L, next edge in n + {lead}"
    await session.power_up()
    plan = session.plan(config)
    timing = {}
    alignment = held_alignment(session, plan, config, timing)
    await alignment.begin()
    t = alignment.command_cycle

    # The edge after the N-th one is moved off the grid
    first = session.first_number(plan)
    off = first + config.edges_n
    shift = session.random.randrange(2, 2 * lanes + 1)
    plan.train(first, 12, shift={off: shift * session.grid.sample_fs})

    edges, result, due, first_request = first_request_plan(session, alignment, config, t)
    if result is None:
        session.finish()
        return
    moved = am.divider_edge(edges, first_request, chip.clock)
    usable = moved is not None and moved.rise_fs == plan.pulses[off - first][0] and not am.on_grid(moved.resolved, result.last.resolved, config.period)
    if not cases.check(usable, t, "the moved edge off the grid as the first divider edge", moved, "testbench", what):
        session.finish()
        return
    word = am.word_cycle(moved.nominal, chip.clock)
    repeat_due = am.request_due(moved.resolved, config.period, chip.clock)
    repeat_divider = next(edge for edge in edges if edge.rise_fs > moved.rise_fs)
    repeat_word = am.word_cycle(repeat_divider.nominal, chip.clock)
    repeat = repeat_word - lead
    ack_fall = repeat - am.ACK_LOW_TO_REQUEST

    # The acknowledge must still be high, as seen through the synchronizer, in the repeat's due cycle
    cases.check(repeat_due <= ack_fall + am.ACK_LOW_TO_REQUEST - 1 and ack_fall > word + am.OFF_GRID_DROP, t, f"due cycle {repeat_due} held back, acknowledge falling in {ack_fall}", (word, repeat_due, repeat), "testbench", what)
    timing[0] = (word + FIRST_ACK_AFTER_WORD, ack_fall)
    session.log.info("%s: SEARCH edge resolved %d, first request due %d, moved edge (shift %d) word %d, repeat due %d, acknowledge low in %d, next edge word %d", what, result.last.resolved, due, shift, word, repeat_due, ack_fall, repeat_word)

    # DIVRESET_TRIES between the drop and the repeat's due cycle
    tries_read = word + am.OFF_GRID_DROP + (repeat_due - word - am.OFF_GRID_DROP) // 2
    await chip.at_edge(tries_read - 2)
    status, done = await chip.read("ALIGN_STATUS", with_cycle=True)
    got = (bits(status, 0, 4), bits(status, 20, 4))
    cases.equal((am.DIVRESET, 1), got, done, "Alignment timing, Divider reset request", f"{what}: STATE and DIVRESET_TRIES in cycle {done - 1}, between the drop and the repeat")

    locked = await check_locked(session, alignment, 2, what, limit_periods=config.edges_n + config.ref_periods + 6)
    responder = alignment.responder
    resets = responder.resets
    cases.equal(2, len(resets), chip.cycle(), "Alignment timing, Divider reset request", f"{what}: divider reset requests")
    if resets:
        cases.equal(first_request, request_rise(chip, resets[0]), chip.cycle(), "Alignment timing, Divider reset request", f"{what}: first div_reset_req rise cycle")
        cases.equal(moved.rise_fs, resets[0].rise_fs, chip.cycle(), "Divider reset handshake", f"{what}: first divider edge")
        fall = chip.cycle_of(resets[0].release_fs) if resets[0].release_fs is not None else None
        cases.equal(word + am.OFF_GRID_DROP, fall, chip.cycle(), "Alignment timing, Divider reset request", f"{what}: first cycle with the request low after the off-grid edge")
        cases.check(resets[0].ack_fs is not None and resets[0].ack_fs < resets[0].release_fs, chip.cycle(), "the acknowledge raised while the first request was high", resets[0].ack_fs, "testbench", what)
    if len(resets) >= 2 and 0 in responder.ack_low:
        low = cycle_inside(chip, responder.ack_low[0])
        cases.equal(ack_fall, low, chip.cycle(), "testbench", f"{what}: cycle in which the acknowledge fell")
        expected = am.request_cycle(repeat_due, acknowledge_fall=low)
        cases.equal(expected, request_rise(chip, resets[1]), chip.cycle(), "Alignment timing, Divider reset request", f"{what}: repeated div_reset_req rise cycle (acknowledge low in {low}, due {repeat_due})")
        cases.equal(repeat_divider.rise_fs, resets[1].rise_fs, chip.cycle(), "Alignment timing, Divider reset request", f"{what}: repeated divider edge")
        cases.equal(repeat_word - lead, request_rise(chip, resets[1]), chip.cycle(), "testbench", f"{what}: repeat in the cycle {lead} before the next edge's word cycle")
    if locked:
        cases.equal(repeat_divider.rise_fs, alignment.prediction.divider.rise_fs, chip.cycle(), "Alignment, START", f"{what}: lock from the repeat's divider edge")
    session.finish()


# Request held back by a stopped write side


def clock_settings(session):
    """Clock phases for power-ups that must repeat one another cycle for cycle."""
    pick, core_fs, channels = session.random.randrange, session.grid.core_fs, session.channels
    return dict(
        core_phase_fs=pick(core_fs),
        adc_phase_fs=[pick(core_fs) for _ in range(channels)],
        latency_fs=[pick(core_fs // 2) for _ in range(channels)],
        divider_phase=[pick(session.lanes) for _ in range(channels)],
    )


async def poll_running(chip, first, stop_after):
    """Back-to-back STATUS reads from first access cycle `first`, as (first access cycle, CH_RUNNING).

    A read returns the register as it is in its first access cycle. The reads go on until every
    channel has read running in stop_after or later.
    """
    everyone = (1 << chip.channels) - 1
    samples = []
    await chip.at_edge(first - 1)
    while True:
        response = await chip.apb.access(REG["STATUS"], False)
        assert response.waits == 1, f"STATUS read with {response.waits} wait states"
        samples.append((response.cycle - 1, bits(response.data, 16, 4)))
        if samples[-1][0] >= stop_after and samples[-1][1] == everyone:
            return samples


def running_bracket(samples, everyone):
    """(last cycle read with a write side stopped, first later cycle read with all running)."""
    stopped = [cycle for cycle, running in samples if running != everyone]
    if not stopped:
        return None
    after = [cycle for cycle, running in samples if cycle > stopped[-1] and running == everyone]
    return (stopped[-1], after[0]) if after else None


async def held_reset_run(session, config, settings, rel_instant, held, release_shift, poll_offset, lead, what):
    """One alignment with an ADC reset of channel `held` across the due cycle.

    Returns a dict of the cycles seen, counted from the chip's clock start.
    """
    chip, cases = session.chip, session.cases
    await session.power_up(settings)
    base = (chip.clock.start_fs - settings["core_phase_fs"]) // session.grid.sample_fs
    plan = session.plan(config, instant=base + rel_instant)
    alignment = held_alignment(session, plan, config)
    await alignment.begin()
    t = alignment.command_cycle
    plan.train(plan.number_after(chip.edge_fs(t + 8)), 12)

    edges = alignment.search_edges()
    result = am.search(edges, config)
    due = am.request_due(result.last.resolved, config.period, chip.clock)
    after_due = am.divider_edge(edges, due, chip.clock)
    edge_word = am.word_cycle(after_due.nominal, chip.clock)
    release = edge_word - lead - am.ARM_LEAD - RUNNING_GUESS + release_shift
    seen = dict(t=t, due=due, edge_word=edge_word, release=release)

    async def reset():
        await chip.at_edge(due - RESET_LEAD)
        chip.adc_reset(held, True)
        await chip.at_edge(release)
        chip.adc_reset(held, False)

    cocotb.start_soon(reset())
    everyone = (1 << session.channels) - 1
    samples = await poll_running(chip, release - 2 * POLL_STEP + poll_offset, release + 2 * POLL_STEP)
    seen["bracket"] = running_bracket(samples, everyone)
    session.log.info("%s: t %d, due %d, ADC reset %d to %d, STATUS.CH_RUNNING reads %s", what, t, due, due - RESET_LEAD, release, samples)

    locked = await check_locked(session, alignment, 1, what)
    resets = alignment.responder.resets
    seen["request"] = request_rise(chip, resets[0]) if resets else None
    cases.equal(1, len(resets), chip.cycle(), "Alignment timing, Divider reset request", f"{what}: divider reset requests")
    if locked:
        cases.equal(after_due.rise_fs, alignment.prediction.divider.rise_fs, chip.cycle(), "Alignment timing, Divider reset request", f"{what}: divider edge")
        alignment.check_stream()
        status = await chip.read("CH_IRQ_STATUS")
        for channel in range(session.channels):
            expected = 1 << CH_IRQ_LOST if channel == held else 0
            cases.equal(expected, bits(status, 8 * channel, 8) & CH_IRQ_EVENTS, chip.cycle(), "ADC reset of channel c alone", f"{what}: ch {channel} CH_IRQ bits")
    session.log.info("%s: request rose in %s, %s", what, seen["request"], seen)
    return seen


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@cocotb.parametrize(lead=(1, 2))
async def test_request_held_by_stopped_write_side(dut, lead):
    """An ADC reset of one enabled channel across the due cycle holds the request until x + 6, placed lead cycles before the word cycle of the next edge.

    x is the first cycle in which STATUS.CH_RUNNING reads every enabled write side running. A
    calibration run finds where the request rises. Three more runs repeat it cycle for cycle with the
    STATUS reads one cycle apart, so that together they give x exactly.
    """
    name = f"test_request_held_by_stopped_write_side[{lead}]"
    session = Session(dut, name)
    cases = session.cases
    config = short_config(session, 64)
    settings = clock_settings(session)
    rel_instant = config.period + session.random.randrange(config.period)
    held = session.random.randrange(session.channels)
    what = f"ch {held} held in ADC reset, next edge in r + {lead}"

    calibration = await held_reset_run(session, config, settings, rel_instant, held, 0, 0, lead, f"{what}, calibration")
    if calibration["request"] is None:
        session.finish()
        return
    release_shift = calibration["edge_word"] - lead - calibration["request"]

    runs = []
    for offset in range(POLL_STEP):
        runs.append(await held_reset_run(session, config, settings, rel_instant, held, release_shift, offset, lead, f"{what}, reads at offset {offset}"))
    chip = session.chip
    cycle = chip.cycle()
    same = {(run["t"], run["due"], run["edge_word"], run["request"]) for run in runs}
    cases.equal(1, len(same), cycle, "testbench", f"{what}: runs repeat one another (t, due, edge word, request) {sorted(same, key=str)}")
    brackets = [run["bracket"] for run in runs]
    if not cases.check(all(brackets), cycle, "a stop and a restart in every run's STATUS reads", brackets, "testbench", what):
        session.finish()
        return
    low, high = max(stopped for stopped, _ in brackets) + 1, min(running for _, running in brackets)
    if not cases.equal(low, high, cycle, "testbench", f"{what}: x from the three runs (first cycle read running after {[b[0] for b in brackets]}, at {[b[1] for b in brackets]})"):
        session.finish()
        return
    x = low
    due, edge_word = runs[0]["due"], runs[0]["edge_word"]
    session.log.info("%s: x %d, due %d, requests %s, edge word %d", what, x, due, [run["request"] for run in runs], edge_word)
    cases.check(x > due, cycle, f"x after the due cycle {due}", x, "testbench", what)
    expected = am.request_cycle(due, running=x)
    for run in runs:
        request = run["request"]
        cases.equal(edge_word - lead, request, cycle, "testbench", f"{what}: request {lead} cycle(s) before the next edge's word cycle")
        cases.equal(f"x + {expected - x}", f"x + {request - x}" if request is not None else None, cycle, "Alignment timing, Restart arm", f"{what}: div_reset_req rise cycle, x = {x}, due {due}")
    session.finish()


# First request with nothing held back


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@cocotb.parametrize(units=(32, 96), mode=("periodic", "gapped"))
async def test_first_request_on_time(dut, units, mode):
    """With the acknowledge low and every write side running, the first request rises exactly in its due cycle."""
    name = f"test_first_request_on_time[{units}-{mode}]"
    session = Session(dut, name)
    chip, cases = session.chip, session.cases
    config = short_config(session, units, mode=MODES[mode])
    what = f"P = {units}L, mode {mode}"
    await session.power_up()
    plan = session.plan(config)
    alignment = held_alignment(session, plan, config)
    await alignment.begin()
    t = alignment.command_cycle
    plan.train(session.first_number(plan), 12)

    edges, result, due, expected = first_request_plan(session, alignment, config, t)
    if result is None:
        session.finish()
        return
    divider = am.divider_edge(edges, expected, chip.clock)
    locked = await check_locked(session, alignment, 1, what)
    resets = alignment.responder.resets
    cases.equal(1, len(resets), chip.cycle(), "Alignment timing, Divider reset request", f"{what}: divider reset requests")
    if resets:
        cases.equal(f"due + {expected - due}", f"due + {request_rise(chip, resets[0]) - due}", chip.cycle(), "Alignment timing, Divider reset request", f"{what}: div_reset_req rise cycle, due {due}")
        cases.equal(divider.rise_fs, resets[0].rise_fs, chip.cycle(), "Alignment timing, Divider reset request", f"{what}: divider edge")
    if locked:
        alignment.check_stream()
    session.finish()
