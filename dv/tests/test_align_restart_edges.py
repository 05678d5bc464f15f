"""Settings of a restart's first edges: ALIGN_START, RELOCK and an automatic relock beside an edge in word cycle t - 3 to t - 1."""

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import First, RisingEdge, Timer

from harness.instants import CMD_ALIGN_START, CMD_RELOCK, IRQ_ALIGN_ERROR, IRQ_GAP, IRQ_LOCKED, SysrefStatus
from harness.sysref import phase_in_window
from model import align_model as am
from test_align import ALL_IRQS, EVENT_IRQS, IRQ_AFTER_STATE, READ_SPREAD, WATCHDOG_US, Session

BUILDS = ("small", "large")
TOPLEVEL = "rsl_chip4_tb"
EXTRA_SOURCES = ["dv/harness/rsl_chip4_tb.sv"]
TIMEOUT = 600

# Command cycle t minus the word cycle of the edge beside it
LEADS = (3, 2, 1)

SIDE_CHANGES = {
    "late_to_early": (am.MARGIN_LATE, am.MARGIN_EARLY),
    "early_to_late": (am.MARGIN_EARLY, am.MARGIN_LATE),
}

MODE_CHANGES = {
    "periodic_to_gapped": (am.PERIODIC, am.GAPPED),
    "gapped_to_periodic": (am.GAPPED, am.PERIODIC),
    "one_shot_to_periodic": (am.ONE_SHOT, am.PERIODIC),
}

# A rise in this part of the early/late window lies just ahead of its sample, so the nominal and
# late copies rise on that sample and the early copy one sample later
AHEAD_OF_SAMPLE = (0.05, 0.45)

TRAIN = 16
LOCK_PERIODS = 8
STREAM_PERIODS = 2

# Pulse beside the restart, counted from the first one. The first lock and its stream checks end
# about 4.5 periods after the first pulse.
RESTART_PULSE = 6

# An unflagged edge this many samples off the grid ends the first lock with a phase move
LOSS_OFFSET = 5

# SYSREF_STATUS shows an edge to a read whose first access cycle is w + 5
STATUS_AFTER_WORD = 5

# First access cycle of the EDGE_COUNT read after an edge's word cycle, clear of its decision in w + 6
COUNT_READ_AFTER = 10

LOCK_IRQS = (1 << IRQ_LOCKED) | (1 << IRQ_ALIGN_ERROR)


def named(keys):
    return [cocotb.Param(key, key) for key in keys]


def restart_config(session, **fields):
    lanes = session.lanes
    values = dict(period=64 * lanes, frame=8 * lanes, edges_n=1, ref_periods=1, settle_units=0, ack_timeout_units=16, search_timeout=0)
    values.update(fields)
    return session.config(**values)


def flagged_plan(session, config):
    """SYSREF grid on which every edge is flagged, the early copy one sample after the nominal one."""
    fraction = session.random.uniform(*AHEAD_OF_SAMPLE)
    plan = session.plan(config, fraction=fraction)
    edge = am.capture_edge(plan.grid_fs(0), session.grid, plan.window)
    session.cases.check((edge.late, edge.early) == (edge.nominal, edge.nominal + 1), 0, "late copy on the nominal sample, early copy one later", edge, "testbench")
    return plan, fraction


def pulse_word(session, plan, number):
    return am.word_cycle(am.capture_edge(plan.grid_fs(number), session.grid, plan.window).nominal, session.chip.clock)


async def configure(session, alignment):
    """Registers and interrupts as Alignment.begin writes them, without the command."""
    chip = session.chip
    alignment.pair_mode = alignment.config.pair_mode if chip.pair_en else 0
    chip.enable_checks(False)
    await chip.configure(alignment.config)
    await chip.write("IRQ_ENABLE", LOCK_IRQS)
    await chip.write("IRQ_STATUS", ALL_IRQS)


async def command_at(session, alignment, cycle, command):
    session.chip.enable_checks(False)
    t = await session.command_at(cycle, command)
    alignment.command_cycle = t
    alignment.start_fs = int(get_sim_time("fs"))
    return t


def restart_model(session, alignment, t, previous_side):
    """Every planned edge with the MARGIN_SIDE of its own alignment, and the lock the restart makes."""
    chip, plan, config = session.chip, alignment.plan, alignment.config
    rises = [rise for rise, _ in plan.pulses]
    edges = am.restart_edges(rises, session.grid, plan.window, chip.clock, t, previous_side, config.margin_side)
    model = am.predict_restart(edges, config, chip.clock, t)
    session.cases.check(model is not None and model.on_grid, t, "a lock on the planned pulses", model, "testbench")
    return edges, model


async def check_sysref_status(session, item, t, what):
    chip, cases = session.chip, session.cases
    first_access = item.word + STATUS_AFTER_WORD
    await chip.at_edge(first_access - 2)
    word, done = await chip.read("SYSREF_STATUS", with_cycle=True)
    cases.equal(first_access + 1, done, done, "testbench", f"{what}: SYSREF_STATUS read cycle")
    status = SysrefStatus.decode(word)
    edge = item.edge
    expected = (chip.clock.edge_of(edge.nominal)[1], chip.clock.edge_of(edge.resolved)[1], edge.delta, int(edge.margin))
    got = (status.nominal_lane, status.resolved_lane, status.delta, status.margin)
    cases.equal(expected, got, done, "Alignment timing, Edge reports", f"{what}: SYSREF_STATUS NOMINAL_LANE, RESOLVED_LANE, DELTA, MARGIN of the edge in word cycle t{item.word - t:+d}")


async def check_counts(session, model, t, what):
    """STATE and EDGE_COUNT after each SEARCH edge but the last."""
    chip, cases = session.chip, session.cases
    for item, count in zip(model.search_edges()[:-1], model.counts):
        await chip.at_edge(item.word + COUNT_READ_AFTER - 2)
        align = await chip.align_status()
        cases.equal((am.SEARCH, count), (align.state, align.edge_count), chip.cycle(), "Alignment timing, SEARCH", f"{what}: STATE and EDGE_COUNT after the edge in word cycle t{item.word - t:+d}")


async def check_lock(session, alignment, model, what, requests_before, cause, lock_count, extra_irqs=0):
    """Lock, request, divider edge, status and head beat against the model. True when it locked."""
    chip, cases, plan, config = session.chip, session.cases, alignment.plan, alignment.config
    rose = await chip.wait_irq(LOCK_PERIODS * plan.period_fs)
    irq_cycle = chip.cycle_of(int(get_sim_time("fs"))) if rose else None
    status, done = await chip.read("IRQ_STATUS", with_cycle=True)
    await chip.write("IRQ_STATUS", status)
    if not status >> IRQ_LOCKED & 1:
        align = await chip.align_status()
        cases.check(False, done, "IRQ_LOCKED", f"IRQ_STATUS 0x{status:03X}, {align}", "Alignment timing, Edge reports", f"{what}: lock")
        return False
    if model is None:
        return False

    # IRQ_STATUS.LOCKED is set in c_rel + 2, c_rel being one cycle before the edge that the model names
    cases.equal(model.lock.release_edge - 1 + IRQ_AFTER_STATE + 1, irq_cycle, irq_cycle, "Alignment timing, Interrupt latency", f"{what}: irq rise for LOCKED")

    resets = alignment.responder.resets[requests_before:]
    cases.equal(1, len(resets), done, "Alignment, DIVRESET", f"{what}: divider reset requests")
    if resets:
        cases.equal(model.request, chip.cycle_of(resets[0].request_fs), done, "Alignment timing, Divider reset request", f"{what}: div_reset_req rise cycle")
        cases.equal(model.divider.rise_fs, resets[0].rise_fs, done, "Alignment timing, Divider reset request", f"{what}: divider edge rise (fs)")

    align = await chip.align_status()
    expected = (am.LOCKED, cause, 1, 1, model.lock.ref_lane, 1)
    got = (align.state, align.cause, align.locked, align.aligned, align.ref_lane, align.tries)
    cases.equal(expected, got, chip.cycle(), "Alignment", f"{what}: STATE, CAUSE, LOCKED, ALIGNED, REF_LANE, DIVRESET_TRIES")
    irqs = model.period_irqs(config, done - READ_SPREAD) | extra_irqs
    cases.equal(f"0x{irqs:03X}", f"0x{status & EVENT_IRQS:03X}", done, "Alignment timing, Period check and gaps", f"{what}: event interrupts up to the lock")

    await Timer(STREAM_PERIODS * plan.period_fs, "fs")
    alignment.check_stream()
    alignment.check_head()
    cases.equal(lock_count, await chip.read("LOCK_COUNT"), chip.cycle(), "Register map", f"{what}: LOCK_COUNT")
    return True


async def first_lock(session, alignment):
    """The alignment that Alignment.begin started after reset, with its pulses well after t."""
    _, model = restart_model(session, alignment, alignment.command_cycle, am.MARGIN_LATE)
    return await check_lock(session, alignment, model, "first alignment", 0, am.CAUSE_NONE, 1)


async def new_settings(session, alignment, config):
    chip = session.chip
    await chip.write("ALIGN_CTRL", config.registers(session.channels, session.pair_en)["ALIGN_CTRL"])
    await chip.write("IRQ_STATUS", ALL_IRQS)
    alignment.config = config


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@cocotb.parametrize(lead=LEADS)
async def test_start_resolves_its_first_edge_early(dut, lead):
    """ALIGN_START after reset with MARGIN_SIDE early and N = 1, t - lead being the word cycle of the first SYSREF edge."""
    session = Session(dut, f"test_start_resolves_its_first_edge_early[{lead}]")
    config = restart_config(session, margin_side=am.MARGIN_EARLY)
    await session.power_up()
    plan, _ = flagged_plan(session, config)
    alignment = session.alignment(plan, config)
    await configure(session, alignment)
    first = session.first_number(plan)
    plan.train(first, TRAIN)

    what = f"ALIGN_START after reset in word cycle + {lead} of the first edge"
    t = await command_at(session, alignment, pulse_word(session, plan, first) + lead, CMD_ALIGN_START)
    edges, model = restart_model(session, alignment, t, am.MARGIN_LATE)
    await check_sysref_status(session, edges[0], t, what)
    await check_lock(session, alignment, model, what, 0, am.CAUSE_NONE, 1)
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@cocotb.parametrize(sides=named(SIDE_CHANGES), lead=LEADS)
async def test_relock_takes_the_new_margin_side(dut, sides, lead):
    """RELOCK from LOCKED after MARGIN_SIDE was changed, t - lead being the word cycle of a flagged edge."""
    session = Session(dut, f"test_relock_takes_the_new_margin_side[{sides}-{lead}]")
    previous_side, taken_side = SIDE_CHANGES[sides]
    await session.power_up()
    config = restart_config(session, margin_side=previous_side)
    plan, _ = flagged_plan(session, config)
    alignment = session.alignment(plan, config)
    await alignment.begin(irq_enable=LOCK_IRQS)
    first = session.first_number(plan)
    plan.train(first, TRAIN)
    if await first_lock(session, alignment):
        await new_settings(session, alignment, restart_config(session, margin_side=taken_side))
        what = f"RELOCK {sides.replace('_', ' ')} in word cycle + {lead} of an edge"
        requests = alignment.responder.requests
        t = await command_at(session, alignment, pulse_word(session, plan, first + RESTART_PULSE) + lead, CMD_RELOCK)
        edges, model = restart_model(session, alignment, t, previous_side)
        await check_sysref_status(session, next(item for item in edges if item.word == t - lead), t, what)
        await check_lock(session, alignment, model, what, requests, am.CAUSE_NONE, 2)
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@cocotb.parametrize(sides=named(SIDE_CHANGES), lead=LEADS)
async def test_automatic_relock_takes_the_new_margin_side(dut, sides, lead):
    """A phase move under the relock policy after MARGIN_SIDE was changed, with a flagged edge in word cycle t - lead."""
    session = Session(dut, f"test_automatic_relock_takes_the_new_margin_side[{sides}-{lead}]")
    previous_side, taken_side = SIDE_CHANGES[sides]
    chip, grid, lanes = session.chip, session.grid, session.lanes
    await session.power_up()
    config = restart_config(session, margin_side=previous_side, policy=am.POLICY_RELOCK)
    plan, fraction = flagged_plan(session, config)
    alignment = session.alignment(plan, config)
    await alignment.begin(irq_enable=LOCK_IRQS)
    first = session.first_number(plan)
    plan.train(first, RESTART_PULSE)
    if await first_lock(session, alignment):
        await new_settings(session, alignment, restart_config(session, margin_side=taken_side, policy=am.POLICY_RELOCK))

        # An unflagged edge off the grid in place of the next pulse, a short pulse so that the next edge can follow within a few words
        last = am.capture_edge(plan.grid_fs(first + RESTART_PULSE - 1), grid, plan.window, previous_side)
        nominal = am.capture_edge(plan.grid_fs(first + RESTART_PULSE), grid, plan.window).nominal + LOSS_OFFSET
        loss_rise = plan.add(nominal * grid.sample_fs - grid.sample_fs // 2, high=lanes)
        loss = am.capture_edge(loss_rise, grid, plan.window, previous_side)
        session.cases.check(not loss.margin, chip.cycle(), "an unflagged edge", loss, "testbench")
        extra = 0
        for _, mask in am.monitor_irqs([loss], config, last.resolved, grid):
            extra |= mask

        # The relock is decided with the edge, and the flagged edge lies in word cycle t - lead
        t = am.word_cycle(loss.nominal, chip.clock) + am.DECIDE_AFTER_WORD
        instant = chip.clock.lane0(t - lead + 1) + session.random.randrange(lanes)
        rise = phase_in_window(grid, plan.window, instant, fraction)
        for number in range(TRAIN - RESTART_PULSE):
            plan.add(rise + number * plan.period_fs)
        alignment.command_cycle = t

        what = f"automatic relock {sides.replace('_', ' ')} in word cycle + {lead} of an edge"
        requests = alignment.responder.requests
        edges, model = restart_model(session, alignment, t, previous_side)
        item = next(item for item in edges if item.edge.rise_fs == rise)
        session.cases.equal(t - lead, item.word, chip.cycle(), "testbench", f"{what}: word cycle of the flagged edge")
        await check_sysref_status(session, item, t, what)
        await check_lock(session, alignment, model, what, requests, am.CAUSE_LOCK_LOST, 2, extra)
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@cocotb.parametrize(change=named(MODE_CHANGES), lead=LEADS)
async def test_relock_takes_the_new_mode(dut, change, lead):
    """RELOCK from LOCKED into another SYSREF mode with N = 2, t - lead being the word cycle of an edge.

    In periodic and gapped mode the pulse after that edge is missing. The SYSREF of the one-shot
    lock is a single pulse, and a periodic train starts with the edge beside the command.
    """
    session = Session(dut, f"test_relock_takes_the_new_mode[{change}-{lead}]")
    previous_mode, taken_mode = MODE_CHANGES[change]
    chip = session.chip
    await session.power_up()
    config = restart_config(session, mode=previous_mode)
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin(irq_enable=LOCK_IRQS)
    if previous_mode == am.ONE_SHOT:
        await First(RisingEdge(chip.ports.div_reset_req), Timer(4 * plan.period_fs, "fs"))
        plan.one_shot(plan.grid_fs(session.first_number(plan)))
        locked = await session.lock(alignment) is not None
    else:
        first = session.first_number(plan)
        plan.train(first, TRAIN, skip={first + RESTART_PULSE + 1})
        locked = await first_lock(session, alignment)
    if locked:
        await new_settings(session, alignment, restart_config(session, mode=taken_mode, edges_n=2))
        if previous_mode == am.ONE_SHOT:
            number = plan.number_after(int(get_sim_time("fs")) + plan.period_fs // 2)
            plan.train(number, TRAIN - RESTART_PULSE)
        else:
            number = first + RESTART_PULSE
        what = f"RELOCK {change.replace('_', ' ')} in word cycle + {lead} of an edge"
        requests = alignment.responder.requests
        t = await command_at(session, alignment, pulse_word(session, plan, number) + lead, CMD_RELOCK)
        _, model = restart_model(session, alignment, t, am.MARGIN_LATE)
        if model is not None:
            await check_counts(session, model, t, what)
        await check_lock(session, alignment, model, what, requests, am.CAUSE_NONE, 2)
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@cocotb.parametrize(change=named(("periodic_to_gapped", "gapped_to_periodic")), lead=(3, 2))
async def test_relock_takes_the_new_mode_beside_a_gap(dut, change, lead):
    """RELOCK into another SYSREF mode with t - lead being the word cycle in which a missing edge counts as a gap.

    The gap of word cycle t - 3 is judged in the previous mode, so it raises IRQ_GAP after a
    periodic lock and nothing after a gapped one. The gap of word cycle t - 2 is never counted.
    """
    session = Session(dut, f"test_relock_takes_the_new_mode_beside_a_gap[{change}-{lead}]")
    previous_mode, taken_mode = MODE_CHANGES[change]
    chip = session.chip
    await session.power_up()
    config = restart_config(session, mode=previous_mode)
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin(irq_enable=LOCK_IRQS)
    first = session.first_number(plan)
    plan.train(first, TRAIN, skip={first + RESTART_PULSE})
    if await first_lock(session, alignment):
        await new_settings(session, alignment, restart_config(session, mode=taken_mode, edges_n=2))
        last = am.capture_edge(plan.grid_fs(first + RESTART_PULSE - 1), session.grid, plan.window)
        word = am.word_cycle(last.resolved + config.period + 1, chip.clock)
        what = f"RELOCK {change.replace('_', ' ')} in word cycle + {lead} of a gap"
        requests = alignment.responder.requests
        t = await command_at(session, alignment, word + lead, CMD_RELOCK)
        _, model = restart_model(session, alignment, t, am.MARGIN_LATE)
        counted = lead > am.RESTART_WORD_LEAD and previous_mode == am.PERIODIC
        if model is not None:
            await check_counts(session, model, t, what)
        await check_lock(session, alignment, model, what, requests, am.CAUSE_NONE, 2, (1 << IRQ_GAP) if counted else 0)
    session.finish()
