"""Pair mode on the large build: merged stream order, indexes, frame starts and hold-and-drop per port."""

import os
import time

import cocotb
from cocotb.triggers import Edge, Timer

from harness.instants import bits, read_int
from model import align_model as am
from model.rsl_model import REG_DROP_COUNT, framer_trace
from test_align import WATCHDOG_US, Session, start_and_lock

BUILDS = ("large",)
TOPLEVEL = "rsl_chip4_tb"
EXTRA_SOURCES = ["dv/harness/rsl_chip4_tb.sv"]
TIMEOUT = 7200

# RSL_LONG=1 runs the 25-bit index variant, which CI leaves out
LONG = os.environ.get("RSL_LONG") == "1"
LONG_PERIOD = 1 << 24
LONG_FRAME = 1 << 12

GROUP = 0
CH_IRQ_DROP = 4


def watch_pair_select(session):
    """Every change of afe_pair_mode, with the cycle and div_reset_req at that moment."""
    chip, changes = session.chip, []

    async def watch():
        while True:
            await Edge(chip.ports.afe_pair_mode)
            changes.append((chip.cycle(), read_int(chip.ports.div_reset_req), read_int(chip.ports.afe_pair_mode)))

    session.tracers.append(cocotb.start_soon(watch()))
    return changes


def check_pair_select(session, alignment, changes, expected):
    """afe_pair_mode takes PAIR_MODE in the cycle after the request rises, and only then."""
    chip, cases = session.chip, session.cases
    cases.equal(expected, read_int(chip.ports.afe_pair_mode), chip.cycle(), "Pair-mode select", "afe_pair_mode after the alignment")
    cases.check(all(request for _, request, _ in changes), chip.cycle(), "changes only with div_reset_req high", changes, "Pair-mode select")
    resets = alignment.responder.resets
    if changes and resets:
        rise = chip.cycle_of(resets[0].request_fs)
        cases.equal(rise + 1, changes[0][0], changes[0][0], "Alignment timing, Divider reset request", "afe_pair_mode change cycle")


async def sample_ports(chip, channels, first, count, tready=None):
    """TVALID, TREADY, TUSER and TDATA of the given channels in cycles first .. first+count-1.

    tready maps a cycle to the TREADY word to drive in it.
    """
    lanes = chip.lanes
    trace = []
    for cycle in range(first, first + count):
        await chip.at_edge(cycle)
        if tready is not None:
            chip.ports.m_axis_tready.value = tready(cycle)
        valid = read_int(chip.ports.m_axis_tvalid)
        ready = read_int(chip.ports.m_axis_tready) if tready is None else tready(cycle)
        user = read_int(chip.ports.m_axis_tuser)
        data = read_int(chip.ports.m_axis_tdata)
        row = {}
        for channel in channels:
            row[channel] = (valid >> channel & 1, ready >> channel & 1, bits(user, 32 * channel, 32), bits(data, 16 * lanes * channel, 16 * lanes))
        trace.append((cycle, row))
    return trace


async def check_tready_drop(session, alignment, group=GROUP, held_port=1):
    """TREADY low on one port of a pair holds its beat and drops arrivals. The other port runs on."""
    chip, cases, config = session.chip, session.cases, alignment.config
    lanes, period = chip.lanes, alignment.config.period
    other, holding = 2 * group + 1 - held_port, 2 * group + held_port
    everything = (1 << chip.channels) - 1
    await chip.take_irqs()
    await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)
    for channel in (other, holding):
        await chip.write(REG_DROP_COUNT + 4 * channel, 0)
    chip.enable_checks(False)

    start = chip.cycle() + 4
    held = session.random.randrange(2, 12)
    hold_from = start + 4
    ready_cycles = set(range(hold_from, hold_from + held))

    def tready(cycle):
        return everything & ~(1 << holding) if cycle in ready_cycles else everything

    length = held + 12
    trace = await sample_ports(chip, (other, holding), start, length, tready)
    chip.ports.m_axis_tready.value = everything

    # Model of the port: one beat arrives every cycle after release
    model = framer_trace(range(start, start + length), lambda cycle: cycle not in ready_cycles, start, start + length - 1)
    visible = {cycle: row for cycle, row in trace}
    where = f"port {holding}"
    index0 = bits(visible[start][holding][2], 0, 25)
    first_seen = {}
    for cycle, beat in sorted(model.visible.items()):
        valid, _, user, data = visible[cycle][holding]
        cases.equal(1, valid, cycle, "Output stream", f"{where} TVALID")
        cases.equal((index0 + 2 * lanes * beat) % (2 * period), bits(user, 0, 25), cycle, "Output stream", f"{where} INDEX of the model's beat {beat}")
        if beat in first_seen:
            cases.equal(first_seen[beat], (user, data), cycle, "Output stream", f"{where} beat {beat} held unchanged")
        else:
            first_seen[beat] = (user, data)
    running = [row[other] for _, row in trace]
    cases.check(all(valid and ready for valid, ready, _, _ in running), start, "a beat taken every cycle", running, f"Output stream, port {other}")
    other_steps = {(bits(after[2], 0, 25) - bits(before[2], 0, 25)) % (2 * period) for before, after in zip(running, running[1:])}
    cases.equal({2 * lanes}, other_steps, start, "Pair mode", f"port {other} INDEX steps while port {holding} holds")

    await chip.cycles(4)
    drops = [await chip.read(REG_DROP_COUNT + 4 * channel) for channel in (other, holding)]
    cases.equal([0, len(model.dropped)], drops, chip.cycle(), "Output stream", f"DROP_COUNT of ports {other} and {holding} after {held} cycles without TREADY")
    session.log.info(f"port {holding} without TREADY for {held} cycles: DROP_COUNT {drops}, model drops {len(model.dropped)}")
    status = await chip.read("CH_IRQ_STATUS")
    cases.equal((0, 1), (status >> (8 * other + CH_IRQ_DROP) & 1, status >> (8 * holding + CH_IRQ_DROP) & 1), chip.cycle(), "Output stream", "CH_IRQ_DROP")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_pair_merge(dut):
    """Group 0 in pair mode: A0 B0 A1 B1 across ports 0 and 1, merged INDEX, LANE and SOF, channels 2 and 3 alone."""
    session = Session(dut, "test_pair_merge")
    config = session.config(pair_mode=1 << GROUP)
    changes = watch_pair_select(session)
    alignment, plan, first, when = await start_and_lock(session, config)
    if when is not None:
        await session.stream(alignment, periods=3)
        alignment.check_head()
        check_pair_select(session, alignment, changes, 1 << GROUP)
        chip = session.chip
        entries = chip.checks()
        session.cases.equal(entries[2 * GROUP]["first_fs"], entries[2 * GROUP + 1]["first_fs"], chip.cycle(), "Pair mode", "head beats of the pair in one cycle")

        # The merged index counts past P on both ports
        trace = await sample_ports(chip, (2 * GROUP, 2 * GROUP + 1), chip.cycle() + 1, config.period // chip.lanes + 2)
        highest = max(bits(row[channel][2], 0, 25) for _, row in trace for channel in row)
        session.cases.check(highest >= config.period, chip.cycle(), f"INDEX up to {2 * config.period - 1}", highest, "Pair mode", "merged INDEX range")

        await check_tready_drop(session, alignment)
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_pair_mode_off_again(dut):
    """Clearing PAIR_MODE while locked changes nothing until the next alignment, which returns to channel mode."""
    session = Session(dut, "test_pair_mode_off_again")
    config = session.config(pair_mode=1 << GROUP)
    changes = watch_pair_select(session)
    alignment, plan, first, when = await start_and_lock(session, config, train=40)
    if when is None:
        session.finish()
        return
    chip = session.chip
    check_pair_select(session, alignment, changes, 1 << GROUP)
    update = session.config(pair_mode=0)
    await chip.configure(update)
    await session.stream(alignment, periods=2)
    alignment.check_head()
    session.cases.equal(1 << GROUP, read_int(chip.ports.afe_pair_mode), chip.cycle(), "Pair-mode select", "afe_pair_mode while locked")

    changes.clear()
    alignment.config = update
    alignment.responder.resets.clear()
    await alignment.begin()
    when = await session.lock(alignment)
    if when is not None:
        await session.stream(alignment, periods=2)
        alignment.check_head()
        check_pair_select(session, alignment, changes, 0)
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_pair_both_groups_drop_lower(dut):
    """Both groups in pair mode, and TREADY dropped on port 2, the lower port of group 1."""
    session = Session(dut, "test_pair_both_groups_drop_lower")
    both = 3
    config = session.config(pair_mode=both)
    changes = watch_pair_select(session)
    alignment, plan, first, when = await start_and_lock(session, config)
    if when is not None:
        chip, cases = session.chip, session.cases
        await session.stream(alignment, periods=3)
        alignment.check_head()
        check_pair_select(session, alignment, changes, both)
        entries = chip.checks()
        for group in (0, 1):
            cases.equal(entries[2 * group]["first_fs"], entries[2 * group + 1]["first_fs"], chip.cycle(), "Pair mode", f"head beats of group {group} in one cycle")

        await check_tready_drop(session, alignment, group=1, held_port=0)
        drops = [await chip.read(REG_DROP_COUNT + 4 * channel) for channel in (0, 1)]
        cases.equal([0, 0], drops, chip.cycle(), "Output stream", "DROP_COUNT of group 0 while port 2 holds")

        # The merged streams run on in order once TREADY is back
        await chip.cycles(2)
        chip.enable_checks(True)
        await session.stream(alignment, periods=2)
        session.log.info(f"beats checked per port after the drop: {[entry['beats'] for entry in chip.checks()]}")
    session.finish()


async def progress(session, cycles=1 << 18):
    """Logs the cycle and the wall time now and then, because the long run takes about two hours."""
    chip, start = session.chip, time.monotonic()
    while True:
        await Timer(cycles * chip.grid.core_fs, "fs")
        session.log.info("cycle %d after %.0f s", chip.cycle(), time.monotonic() - start)


@cocotb.test(timeout_time=20 if LONG else 1, timeout_unit="ms", skip=not LONG)
async def test_pair_index_25_bits(dut):
    """P = 2^24 in one-shot mode, run until the merged INDEX passes 2^24."""
    session = Session(dut, "test_pair_index_25_bits")
    lanes = session.lanes
    config = session.config(period=LONG_PERIOD, frame=LONG_FRAME, mode=am.ONE_SHOT, edges_n=1, pair_mode=1 << GROUP, ack_timeout_units=64)
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin()
    chip = session.chip
    session.tracers.append(cocotb.start_soon(progress(session)))
    await chip.cycles(16)
    plan.one_shot(chip.edge_fs(chip.cycle() + 8) + plan.grid.sample_fs // 2)
    when = await session.lock(alignment, limit_periods=config.ref_periods + 2, check_search=False)
    if when is None:
        session.finish()
        return
    alignment.check_head()
    prediction = alignment.prediction
    head_cycle = prediction.tvalid_edge - 1
    head_index = 2 * prediction.head_index
    target = head_cycle + (LONG_PERIOD // 2) // lanes + 1024
    trace = await sample_ports(chip, (2 * GROUP, 2 * GROUP + 1), target, 4)
    for cycle, row in trace:
        for channel, (valid, ready, user, data) in row.items():
            expected = (head_index + 2 * lanes * (cycle - head_cycle) + (lanes if channel % 2 else 0)) % (2 * LONG_PERIOD)
            session.cases.equal(expected, bits(user, 0, 25), cycle, "Pair mode", f"port {channel} INDEX at cycle {cycle}")
            session.cases.equal(1, bits(user, 24, 1), cycle, "Pair mode", f"port {channel} INDEX bit 24")
    alignment.check_stream()
    session.finish()
