"""One-shot divider edge in the first cycles after the divider reset request, with a short gap in adc_valid."""

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer

from harness.instants import bits, read_int
from model import align_model as am
from test_align import ONE_SHOT_REQUEST, WATCHDOG_US, Session

BUILDS = ("small", "large")
TOPLEVEL = "rsl_chip4_tb"
EXTRA_SOURCES = ["dv/harness/rsl_chip4_tb.sv"]
TIMEOUT = 600

VALUE_MOD = 4096
PULSE_HIGH = 5
ACK_AFTER_RESTART = 3
ACK_TIMEOUT_PERIODS = 2
STREAM_PERIODS = 2

# The analog block may drop adc_valid up to four ADC cycles after the request rises
HOLD_LIMIT_CYCLES = 4

# ADC edges traced per channel from the request, enough to see the restart word of a pulse in r + 3
TRACE_EDGES = 14

# Cycles after the request by which the flushed beats have left every port
FLUSH_LIMIT = 48

# Pulses two and three cycles after the request, as (cycles after r, hold in cycles, index into lanes 0, L/2 and L - 1)
LATER_CASES = [(2, 0, 0), (2, 1, 1), (2, 2, 2), (3, 0, 1), (3, 1, 2), (3, 2, 0), (3, 3, 1)]


def one_shot_config(session):
    lanes = session.lanes
    period = 64 * lanes
    return session.config(
        period=period,
        frame=8 * lanes,
        mode=am.ONE_SHOT,
        edges_n=1,
        ref_periods=1,
        settle_units=0,
        ack_timeout_units=ACK_TIMEOUT_PERIODS * period // (16 * lanes),
        search_timeout=0,
    )


def clock_settings(session):
    """Random ADC phases, with every ADC latency at least one sample.

    A word is low from the hold until the ADC has taken the nominal sample and L - 1 more, so with
    a latency of a sample or more a hold that starts by the pulse's word cycle keeps at least one
    word low on every channel.
    """
    core, sample = session.grid.core_fs, session.grid.sample_fs
    return dict(latency_fs=[session.random.randrange(sample, core // 2) for _ in range(session.channels)])


async def trace_valid(chip, top, channel, rows):
    """(time the pins changed, adc_valid, lane 0) of each ADC word, read mid-cycle."""
    clock = getattr(chip.ports, f"adc_clk{channel}")
    half = chip.grid.core_fs // 2
    width = 12 * chip.lanes
    for _ in range(TRACE_EDGES):
        await FallingEdge(clock)
        data = read_int(top.adc_data) >> (width * channel)
        rows.append((int(get_sim_time("fs")) - half, read_int(top.adc_valid) >> channel & 1, bits(data, 0, 12)))


def valid_gap(rows):
    """First low word, number of low words and lane 0 of the next valid word, or None without a gap."""
    low = [number for number, row in enumerate(rows) if not row[1]]
    if not low:
        return None
    end = low[0]
    while end < len(rows) and not rows[end][1]:
        end += 1
    return rows[low[0]][0], end - low[0], rows[end][2] if end < len(rows) else None


def check_gaps(session, traces, request_fs, nominal, where):
    chip, cases = session.chip, session.cases
    core = chip.grid.core_fs
    summary = []
    for channel, rows in enumerate(traces):
        gap = valid_gap(rows)
        if not cases.check(gap is not None, chip.cycle(), "a gap in adc_valid", "none", "testbench", f"{where}: ch {channel}"):
            continue
        start_fs, words, restart = gap
        summary.append((round((start_fs - request_fs) / core, 2), words))
        cases.check(0 < start_fs - request_fs <= HOLD_LIMIT_CYCLES * core, chip.cycle(), f"adc_valid low within {HOLD_LIMIT_CYCLES} ADC cycles", start_fs - request_fs, "testbench", f"{where}: ch {channel} hold start (fs after the request)")
        cases.equal(nominal % VALUE_MOD, restart, chip.cycle(), "testbench", f"{where}: ch {channel} lane 0 of the restart word")
    session.log.info("%s: gap per channel (ADC cycles after the request, low words) %s", where, summary)


async def clear_checker(session, alignment, r, where):
    """Restarts the beat checker once the divider edge is known and the flushed beats have left every port.

    The harness arms the checker two cycles after the restart word, which is too early here, because
    the beats written before the flush are still on their way to the ports.
    """
    chip = session.chip
    while chip.cycle() < r + FLUSH_LIMIT:
        await chip.cycles(1)
        if alignment.prediction is not None and not read_int(chip.ports.m_axis_tvalid):
            chip.enable_checks(False)
            await chip.cycles(2)
            chip.enable_checks(True)
            return
    session.cases.check(False, chip.cycle(), f"TVALID low on every port by r+{FLUSH_LIMIT}", "high", "Ingress flush", where)


async def edge_after_request(session, after, hold, lane):
    """ALIGN_START in one-shot mode, then one pulse in word cycle r + after on a lane, adc_valid dropped hold cycles after r."""
    chip, cases, grid = session.chip, session.cases, session.grid
    where = f"pulse in r+{after} lane {lane}, hold {hold}"
    config = one_shot_config(session)
    await session.power_up(clock_settings(session))
    plan = session.plan(config)
    alignment = session.alignment(plan, config, responder=dict(hold_cycles=hold, ack_cycles=ACK_AFTER_RESTART))
    await alignment.begin()
    t = alignment.command_cycle

    # Request, then the pulse and the traces of adc_valid
    await First(RisingEdge(chip.ports.div_reset_req), Timer(3 * ONE_SHOT_REQUEST * grid.core_fs, "fs"))
    if not cases.equal(1, read_int(chip.ports.div_reset_req), chip.cycle(), "Alignment timing, Divider reset request", f"{where}: one-shot request"):
        return
    request_fs = int(get_sim_time("fs"))
    r = chip.cycle_of(request_fs)
    nominal = chip.clock.lane0(r + after + 1) + lane
    rise = plan.one_shot(nominal * grid.sample_fs - grid.sample_fs // 2, high=PULSE_HIGH)
    top = session.dut.g_chip[chip.number]
    traces = [[] for _ in range(session.channels)]
    for channel in range(session.channels):
        session.tracers.append(cocotb.start_soon(trace_valid(chip, top, channel, traces[channel])))
    cases.equal(t + ONE_SHOT_REQUEST, r, r, "Alignment timing, Divider reset request", f"{where}: div_reset_req rise cycle (t + 13)")

    edge = am.capture_edge(rise, grid, plan.window, config.margin_side)
    cases.equal((nominal, nominal, nominal, r + after), (edge.nominal, edge.early, edge.late, am.word_cycle(edge.nominal, chip.clock)), r, "testbench", f"{where}: nominal, early and late samples and word cycle of the pulse")

    await clear_checker(session, alignment, r, where)
    when = await session.lock(alignment)
    check_gaps(session, traces, request_fs, nominal, where)
    align = await chip.align_status()
    got = (align.state, align.cause, align.locked, align.tries)
    cases.equal((am.LOCKED, am.CAUSE_NONE, 1, 1), got, chip.cycle(), "Alignment timing, Divider reset request", f"{where}: STATE, CAUSE, LOCKED, DIVRESET_TRIES")
    resets = alignment.responder.done()
    cases.equal(1, alignment.responder.requests, chip.cycle(), "Alignment, DIVRESET", f"{where}: divider reset requests")
    cases.equal(rise, resets[0].rise_fs if resets else None, chip.cycle(), "Alignment timing, Divider reset request", f"{where}: divider edge rise (fs)")
    if when is None:
        return

    await session.stream(alignment, periods=STREAM_PERIODS)
    alignment.check_head()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_edge_in_the_cycle_after_the_request(dut):
    """The pulse in word cycle r + 1 on every lane, adc_valid dropped at the first ADC edge after the request or one cycle later."""
    session = Session(dut, "test_edge_in_the_cycle_after_the_request")
    for lane in range(session.lanes):
        for hold in (0, 1):
            await edge_after_request(session, 1, hold, lane)
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_edge_two_and_three_cycles_after_the_request(dut):
    """The pulse in word cycle r + 2 or r + 3, with adc_valid dropped from the first ADC edge after the request up to the pulse's own cycle."""
    session = Session(dut, "test_edge_two_and_three_cycles_after_the_request")
    lanes = (0, session.lanes // 2, session.lanes - 1)
    for after, hold, pick in LATER_CASES:
        await edge_after_request(session, after, hold, lanes[pick])
    session.finish()
