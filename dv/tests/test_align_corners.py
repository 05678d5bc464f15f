"""Alignment corners on the alignment harness: cover points that the alignment suite misses, and a channel left out of CH_ENABLE."""

import cocotb
from cocotb.triggers import RisingEdge, Timer

from harness.instants import CH_IRQ_LOST, CMD_RELOCK, bits, read_int
from model import align_model as am
from test_align import WATCHDOG_US, Session, expect_error, start_and_lock

BUILDS = ("small", "large")
TOPLEVEL = "rsl_chip4_tb"
EXTRA_SOURCES = ["dv/harness/rsl_chip4_tb.sv"]
TIMEOUT = 600


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_occupancy_error(dut):
    """An occupancy window that the release point cannot meet ends in ERROR with cause OCCUPANCY."""
    session = Session(dut, "test_occupancy_error")
    config = session.config(occ_min=15, occ_max=15)
    session.cases.check(config.legal(session.channels), 0, "a legal setting", config, "Alignment")
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin()
    plan.train(session.first_number(plan), 12)
    await expect_error(session, alignment, am.CAUSE_OCCUPANCY, 8)
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_margin_both_copies_both_sides(dut):
    """A SYSREF phase near each end of the early/late window, so that each copy disagrees, under each MARGIN_SIDE."""
    session = Session(dut, "test_margin_both_copies_both_sides")
    for margin_side in (am.MARGIN_EARLY, am.MARGIN_LATE):
        for fraction in (0.1, 0.9):
            config = session.config(margin_side=margin_side)
            alignment, _, _, when = await start_and_lock(session, config, plan_kwargs=dict(fraction=fraction))
            where = f"MARGIN_SIDE {margin_side}, phase {fraction} of the window"
            if session.cases.check(when is not None, session.chip.cycle(), "lock", "none", "Alignment", where):
                await session.stream(alignment)
                alignment.check_head()
                chip, edge = session.chip, alignment.prediction.divider
                session.cases.check(edge.margin, chip.cycle(), "every edge flagged", edge, "SYSREF capture", where)
                status = await chip.sysref_status()
                session.cases.equal(1, status.margin, chip.cycle(), "SYSREF capture", f"{where}: SYSREF_STATUS.MARGIN")
                session.cases.equal(edge.delta, status.delta, chip.cycle(), "Margin resolution", f"{where}: SYSREF_STATUS.DELTA")
    session.finish()


# Channel left out of CH_ENABLE

CH_IRQ_FIELDS = ("SLIP", "OVERFLOW", "UNDERFLOW", "LOST", "DROP", "DRIFT")
CH_IRQ_UNDERFLOW = 2
CAL_STATUS = 0x424
CAL_GROUP_STRIDE = 0x40
FREE_FRAME, FREE_PERIOD = 1024, 8192
VALUE_MOD = 4096
RELEASE_WORDS = 8


class BeatLog:
    """TVALID, TUSER and TDATA of one channel at every core clock edge."""

    def __init__(self, chip, channel):
        self.chip = chip
        self.channel = channel
        self.samples = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        ports, channel = self.chip.ports, self.channel
        width = 16 * self.chip.lanes
        while True:
            await RisingEdge(ports.clk)
            valid = read_int(ports.m_axis_tvalid) >> channel & 1
            user = bits(read_int(ports.m_axis_tuser), 32 * channel, 32) if valid else 0
            data = bits(read_int(ports.m_axis_tdata), width * channel, width) if valid else 0
            self.samples.append((self.chip.cycle(), valid, user, data))

    def runs(self, start, end):
        """Unbroken stretches of beats between two cycles, each a list of (cycle, TUSER, TDATA)."""
        stretches, current = [], None
        for cycle, valid, user, data in self.samples:
            if cycle < start or cycle >= end:
                continue
            if valid:
                if current is None:
                    current = []
                    stretches.append(current)
                current.append((cycle, user, data))
            else:
                current = None
        return stretches


def free_run_errors(run, lanes, frame, period, head):
    """Disagreements of one stretch with free-mode output (Ingress, Output stream).

    Lane values come from the instant-number source, so lane k holds lane 0 plus k, and
    every beat moves on by L samples in value and in index.
    """
    found = {}

    def note(kind, cycle, text):
        found.setdefault(kind, [0, f"cycle {cycle}: {text}"])[0] += 1

    if head and bits(run[0][1], 0, 25) != 0:
        note("head", run[0][0], f"head INDEX {bits(run[0][1], 0, 25)}, expected 0")
    previous = None
    for cycle, user, data in run:
        index = bits(user, 0, 25)
        value = bits(data, 4, 12)
        if user >> 30 & 1:
            note("align", cycle, "TUSER.ALIGN set")
        if any(bits(data, 16 * lane, 16) != ((value + lane) % VALUE_MOD) << 4 for lane in range(lanes)):
            note("data", cycle, f"lanes 0x{data:X}")
        starts = [lane for lane in range(lanes) if (index + lane) % frame == 0]
        sof, sof_lane = bits(user, 29, 1), bits(user, 25, 4)
        if sof != bool(starts) or (starts and sof_lane != starts[0]):
            note("sof", cycle, f"SOF {sof} LANE {sof_lane} at INDEX {index}, expected frame start {starts}")
        if previous is not None and (index != (previous[0] + lanes) % period or value != (previous[1] + lanes) % VALUE_MOD):
            note("order", cycle, f"INDEX {index} value {value} after INDEX {previous[0]} value {previous[1]}")
        previous = (index, value)
    return found


async def poll_until_locked(session, limit):
    """Reads STATUS until ALIGN_STATE is LOCKED or ERROR. Returns the states seen and the CH_RUNNING values read."""
    chip = session.chip
    start, states, running = chip.cycle(), [], set()
    while chip.cycle() - start < limit:
        word = await chip.read("STATUS")
        state = bits(word, 4, 4)
        running.add(bits(word, 16, 4))
        if not states or states[-1] != state:
            states.append(state)
        if state in (am.LOCKED, am.ERROR):
            break
    return states, running


async def disabled_channel_case(dut, name, judge_align):
    """Channel 1 left out of CH_ENABLE through an alignment, a relock and its own ADC reset."""
    session = Session(dut, name)
    chip, cases = session.chip, session.cases
    lanes, groups = session.lanes, session.channels // 2
    off = 1
    enabled = [channel for channel in range(session.channels) if channel != off]
    built = (1 << session.channels) - 1
    mask = built & ~(1 << off)
    config = session.config(ch_enable=mask, policy=am.POLICY_RELOCK)
    period_cycles = config.period // lanes
    limit = (config.edges_n + config.ref_periods + 6) * period_cycles

    await session.power_up()
    log = BeatLog(chip, off)
    session.tracers.append(log.task)
    await chip.cycles(4 * RELEASE_WORDS)

    async def expect_running(value, what):
        cases.equal(f"0x{value:X}", f"0x{bits(await chip.read('STATUS'), 16, 4):X}", chip.cycle(), "Register map", f"STATUS.CH_RUNNING {what}")

    async def expect_sets(channels_enabled, what):
        for group in range(groups):
            word = await chip.read(CAL_STATUS + CAL_GROUP_STRIDE * group)
            cases.equal(channels_enabled >> 2 * group & 3, bits(word, 16, 2), chip.cycle(), "Calibration status", f"group {group} SET_RUNNING {what}")

    async def expect_channel_irqs(expected, what):
        word = await chip.read("CH_IRQ_STATUS")
        for channel in range(session.channels):
            got = bits(word, 8 * channel, len(CH_IRQ_FIELDS))
            want = expected.get(channel, 0)
            names = lambda value: "+".join(name for bit, name in enumerate(CH_IRQ_FIELDS) if value >> bit & 1) or "none"
            cases.equal(names(want), names(got), chip.cycle(), "Interrupts", f"ch {channel} CH_IRQ_STATUS {what}")
        await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)

    def expect_stream(start, end, disturbance, frame_period, what):
        """The disabled channel's beats: free mode, and one break, which follows the disturbance."""
        runs = log.runs(start, end)
        session.log.info("ch %d %s: stretches (first cycle, beats, head INDEX) %s", off, what, [(run[0][0], len(run), bits(run[0][1], 0, 25)) for run in runs])
        cases.equal(2, len(runs), end, "Ingress", f"ch {off} unbroken stretches {what}")
        if runs:
            cases.check(runs[0][-1][0] >= disturbance, runs[0][-1][0], f"TVALID until cycle {disturbance} at least", "earlier fall", "Output stream", f"ch {off} {what}")
        for number, run in enumerate(runs):
            frame, period = frame_period(run[0][0])
            head = number > 0 or run[0][0] > start
            for kind, (count, first) in free_run_errors(run, lanes, frame, period, head).items():
                if kind != "align" or judge_align:
                    cases.check(False, run[0][0], "free-mode output", f"{count} beats, first at {first}", "Output stream", f"ch {off} {kind} {what}")

    # Before: every channel runs free, and the applied CH_ENABLE is still the reset one
    await expect_running(built, "before the alignment")
    await expect_sets(built, "before the alignment")
    await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)
    before = chip.cycle()

    # First alignment, which flushes channel 1 because the previous CH_ENABLE held it
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin()
    plan.train(session.first_number(plan), 60)
    states, running = await poll_until_locked(session, limit)
    cases.equal([f"0x{built:X}"], [f"0x{value:X}" for value in sorted(running)], chip.cycle(), "Register map", "STATUS.CH_RUNNING during the alignment")
    cases.check(am.SETTLE in states or am.DIVRESET in states, chip.cycle(), "SEARCH to LOCKED seen", states, "testbench")
    when = await session.lock(alignment)
    if when is None:
        session.finish()
        return
    first_request = chip.cycle_of(alignment.responder.resets[0].request_fs)
    await session.stream(alignment, channels=enabled)
    alignment.check_head(channels=enabled)
    await session.expect_irqs(alignment, 0, what="event interrupts after the first alignment")
    await expect_channel_irqs({}, "after the first alignment")
    await expect_running(built, "when locked")
    await expect_sets(mask, "when locked")
    align = await chip.align_status()
    cases.equal((am.LOCKED, 1, am.CAUSE_NONE), (align.state, align.aligned, align.cause), chip.cycle(), "Lock monitoring", "STATE, ALIGNED, CAUSE")
    after_first = chip.cycle()

    def frame_period(cycle):
        return (FREE_FRAME, FREE_PERIOD) if cycle < first_request else (config.frame, config.period)

    expect_stream(before, after_first, first_request, frame_period, "through the first alignment")

    # Relock. Channel 1 is in neither CH_ENABLE, so it is not flushed and the ADC gap underflows it.
    await chip.write("IRQ_STATUS", 0x1FF)
    await chip.write("CMD", CMD_RELOCK)
    await chip.cycles(4)
    states, running = await poll_until_locked(session, limit)
    cases.equal([f"0x{built:X}"], [f"0x{value:X}" for value in sorted(running)], chip.cycle(), "Register map", "STATUS.CH_RUNNING during the relock")
    when = await session.lock(alignment, check_search=False)
    if when is None:
        session.finish()
        return
    reset = alignment.responder.resets[-1]
    gap = (reset.restart_fs - reset.request_fs) // chip.grid.core_fs
    cases.check(gap > RELEASE_WORDS + 2, chip.cycle(), f"an ADC gap longer than {RELEASE_WORDS + 2} cycles", gap, "testbench")
    await session.stream(alignment, channels=enabled)
    alignment.check_head(channels=enabled)
    await session.expect_irqs(alignment, 0, what="event interrupts after the relock")
    await expect_channel_irqs({off: 1 << CH_IRQ_UNDERFLOW}, "after the relock")
    cases.equal(2, alignment.responder.requests, chip.cycle(), "Lock monitoring", "divider resets")
    cases.equal(2, await chip.read("LOCK_COUNT"), chip.cycle(), "Register map", "LOCK_COUNT")
    after_relock = chip.cycle()
    expect_stream(after_first, after_relock, chip.cycle_of(reset.request_fs), frame_period, "through the relock")

    # ADC reset of channel 1 while locked, under the relock policy
    chip.enable_checks(False)
    await chip.cycles(2)
    chip.enable_checks(True)
    chip.adc_reset(off, True)
    held = chip.cycle()
    await chip.cycles(64)
    await expect_running(mask, f"with ch {off} in ADC reset")
    chip.adc_reset(off, False)
    await Timer(2 * plan.period_fs, "fs")
    await expect_running(built, f"after the ADC reset of ch {off}")
    alignment.check_stream(channels=enabled)
    await session.expect_irqs(alignment, 0, what=f"event interrupts after the ADC reset of ch {off}")
    await expect_channel_irqs({off: 1 << CH_IRQ_LOST}, f"after the ADC reset of ch {off}")
    align = await chip.align_status()
    cases.equal((am.LOCKED, 1, am.CAUSE_NONE), (align.state, align.aligned, align.cause), chip.cycle(), "Lock monitoring", f"STATE, ALIGNED, CAUSE after the ADC reset of ch {off}")
    cases.equal(2, alignment.responder.requests, chip.cycle(), "Lock monitoring", f"divider resets after the ADC reset of ch {off}")
    after_reset = chip.cycle()
    expect_stream(after_relock, after_reset, held, frame_period, "through its ADC reset")

    # Relock with channel 1 in ADC reset, which SEARCH and DIVRESET must not wait for
    chip.adc_reset(off, True)
    held = chip.cycle()
    await chip.cycles(16)
    await chip.write("IRQ_STATUS", 0x1FF)
    await chip.write("CMD", CMD_RELOCK)
    await chip.cycles(4)
    states, running = await poll_until_locked(session, limit)
    cases.equal([f"0x{mask:X}"], [f"0x{value:X}" for value in sorted(running)], chip.cycle(), "Register map", f"STATUS.CH_RUNNING during a relock with ch {off} in ADC reset")
    when = await session.lock(alignment, check_search=False)
    if when is None:
        session.finish()
        return
    await session.stream(alignment, channels=enabled)
    alignment.check_head(channels=enabled)
    await session.expect_irqs(alignment, 0, what=f"event interrupts after a relock with ch {off} in ADC reset")
    cases.equal(3, alignment.responder.requests, chip.cycle(), "Lock monitoring", f"divider resets after a relock with ch {off} in ADC reset")
    chip.adc_reset(off, False)
    await Timer(2 * plan.period_fs, "fs")
    await expect_running(built, f"after the second ADC reset of ch {off}")
    await expect_channel_irqs({off: 1 << CH_IRQ_LOST}, f"after a relock with ch {off} in ADC reset")
    align = await chip.align_status()
    cases.equal((am.LOCKED, 1, am.CAUSE_NONE), (align.state, align.aligned, align.cause), chip.cycle(), "Lock monitoring", f"STATE, ALIGNED, CAUSE after the second ADC reset of ch {off}")
    expect_stream(after_reset, chip.cycle(), held, frame_period, "through a relock in ADC reset")
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_disabled_channel(dut):
    """A disabled channel streams in free mode and leaves the lock of the others alone."""
    await disabled_channel_case(dut, "test_disabled_channel", judge_align=False)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_disabled_channel_align_flag(dut):
    """The same sequence, judging TUSER.ALIGN of the disabled channel as well, which must stay clear."""
    await disabled_channel_case(dut, "test_disabled_channel_align_flag", judge_align=True)
