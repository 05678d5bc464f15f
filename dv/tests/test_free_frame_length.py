"""A channel that streams on while the ingress applies a new F: its frame starts, slips and lost words."""

import math
import os

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, First, ReadOnly, RisingEdge, Timer

from harness.instants import CMD_ALIGN_START, CMD_ALIGN_STOP, bits, read_int
from model import align_model as am
from model import rsl_model as rm
from test_align import ONE_SHOT_REQUEST, WATCHDOG_US, Session

BUILDS = ("small", "large")
TOPLEVEL = "rsl_chip4_tb"
EXTRA_SOURCES = ["dv/harness/rsl_chip4_tb.sv"]
TIMEOUT = 900

BUILD = os.environ.get("RSL_BUILD", "small")

CH_IRQ_NAMES = ("SLIP", "OVERFLOW", "UNDERFLOW", "LOST", "DROP", "DRIFT")
CH_IRQ_LOSSES = 0xF
VALUE_MOD = 4096
POP_TO_PORT = 7
FREE_CYCLES = 300

# The single SYSREF pulse lies in this word cycle after the request, so adc_valid is low for a few words
PULSE_AFTER_REQUEST = 2

# Where a running channel may change F
#
# The take is fixed relative to the offer, three or four adc_clk cycles after it. Counted from
# the start of the offer cycle a, the third ADC edge comes after a + 2 and the fourth by a + 4
# cycles, so the take lies in (a + 2, a + 4]. The specification gives no cycle for the apply
# that makes the offer, only that it waits for the flush handshake of every flushed channel,
# and that the flush starts in the request cycle r. We bound it by that handshake:
#
#   earliest r + 3, because the acknowledge crosses back through two synchronizer flops and
#     the read side then waits two cycles before it drains (one cycle of slack taken off)
#   latest r + 16, for the stop request into the ADC domain and the acknowledge back, each at
#     most four cycles with a late resolve (Path through the buffer), one ADC cycle for the
#     acknowledge, the two-cycle wait, the pointer set and a register stage at either end,
#     with two cycles of slack
#
# A channel that has popped a marker of its previous offer is offered the new F in the apply
# cycle. Otherwise the offer waits for that pop, which is POP_TO_PORT cycles before the beat
# reaches the port, and we allow two cycles for the offer to follow it. A frame start is
# placed by the edge that registers its word at the pins (e0) or by the storage write one
# edge later. The first frame start C of the new F is the first one placed at or after the
# take, and B the one before it, so some take in the window must satisfy
#
#   e0(B) < take <= e0(C) + 1 cycle
APPLY_EARLIEST = 3
APPLY_LATEST = 16
OFFER_AFTER_POP = 2
TAKE_AFTER_OFFER = (2, 4)

# ADC clock phases of channel 0, as fractions of the core period
PHASES = (0.05, 0.3, 0.55, 0.8)


def frame_period(lanes, *frames):
    """Shortest legal P that is a multiple of every F given."""
    step = math.lcm(lanes, *frames)
    return step * -(-32 * lanes // step)


def channel_irqs(word, channel, mask=0x3F):
    value = bits(word, 8 * channel, 8) & mask
    return "+".join(name for bit, name in enumerate(CH_IRQ_NAMES) if value >> bit & 1) or "none"


def adc_settings(session, phase):
    core = session.grid.core_fs
    phases = [int(phase * core)] + [session.random.randrange(core) for _ in range(session.channels - 1)]
    return dict(adc_phase_fs=phases)


class PortLog:
    """(cycle, TUSER, TDATA) of one port in every cycle with TVALID high, read after the edge."""

    def __init__(self, session, channel):
        self.chip = session.chip
        self.channel = channel
        self.beats = []
        session.tracers.append(cocotb.start_soon(self.run()))

    async def run(self):
        ports, channel, width = self.chip.ports, self.channel, 16 * self.chip.lanes
        while True:
            await RisingEdge(ports.clk)
            await ReadOnly()
            if read_int(ports.m_axis_tvalid) >> channel & 1:
                user = bits(read_int(ports.m_axis_tuser), 32 * channel, 32)
                data = bits(read_int(ports.m_axis_tdata), width * channel, width)
                self.beats.append((self.chip.cycle(), user, data))

    def stretches(self, after):
        """Unbroken runs of beats whose first beat comes after the given cycle."""
        runs = []
        for beat in self.beats:
            if runs and runs[-1][-1][0] == beat[0] - 1:
                runs[-1].append(beat)
            else:
                runs.append([beat])
        return [run for run in runs if run[0][0] > after]


class AdcWords:
    """Words that one channel's pins register with adc_valid high, with the time e0 of that edge."""

    def __init__(self, session, channel):
        self.chip = session.chip
        self.channel = channel
        self.times = []
        self.words = []
        top = session.dut.g_chip[self.chip.number]
        clock = getattr(self.chip.ports, f"adc_clk{channel}")
        session.tracers.append(cocotb.start_soon(self.run(clock, top.adc_valid, top.adc_data)))

    async def run(self, clock, valid, data):
        lanes, channel = self.chip.lanes, self.channel
        half = self.chip.grid.core_fs // 2
        while True:
            await FallingEdge(clock)
            if read_int(valid) >> channel & 1:
                word = read_int(data) >> (12 * lanes * channel)
                self.times.append(int(get_sim_time("fs")) + half)
                self.words.append(tuple(bits(word, 12 * lane, 12) for lane in range(lanes)))

    def find(self, word, earliest, latest):
        """Latest number of a word registered between two times, or None."""
        for number in range(len(self.words) - 1, -1, -1):
            if self.times[number] < earliest:
                return None
            if self.times[number] <= latest and self.words[number] == word:
                return number
        return None


def raw_lanes(data, lanes):
    """12-bit codes of a beat with unity coefficients, or None when a lane is not 16 times a code."""
    values = [bits(data, 16 * lane, 16) for lane in range(lanes)]
    if any(value & 0xF for value in values):
        return None
    return tuple(value >> 4 for value in values)


def adc_numbers(items, record, chip):
    """Number of the ADC word behind each beat, and the beats that do not follow the word before.

    items holds (port cycle, codes). A beat leaves at least POP_TO_PORT + 2 cycles after e0.
    """
    core = chip.grid.core_fs
    numbers, wrong = [], []
    for cycle, codes in items:
        number = numbers[-1] + 1 if numbers and numbers[-1] is not None else None
        if number is None or number >= len(record.words) or record.words[number] != codes:
            port = chip.edge_fs(cycle)
            found = record.find(codes, port - 64 * core, port - (POP_TO_PORT + 2) * core)
            if numbers or found is None:
                wrong.append((cycle, "word after number", numbers[-1] if numbers else None, "found as", found))
            number = found
        numbers.append(number)
    return numbers, wrong


def ramp_numbers(run, lanes):
    """Ramp word number n of each beat, and the beats that break the ramp.

    A ramp lane holds its 12-bit value with four zero bits above it, and the tap adds nothing
    while every s is 0.
    """
    numbers, wrong, previous = [], [], None
    for cycle, _, data in run:
        codes = [bits(data, 16 * lane, 16) for lane in range(lanes)]
        if any(code != (codes[0] + lane) % VALUE_MOD for lane, code in enumerate(codes)) or codes[0] % lanes:
            wrong.append((cycle, "lanes", f"0x{data:X}"))
        if previous is None:
            numbers.append(codes[0] // lanes)
        else:
            step = (codes[0] - previous) % VALUE_MOD // lanes
            if step != 1:
                wrong.append((cycle, "ramp value after", previous, codes[0]))
            numbers.append(numbers[-1] + step)
        previous = codes[0]
    return numbers, wrong


def frame_starts(run, numbers, lanes, scale=1):
    """(sample position from the head beat, beat number) of every frame start of a run."""
    head = numbers[0]
    return [((number - head) * lanes + bits(user, 25, 4) // scale, beat) for beat, ((_, user, _), number) in enumerate(zip(run, numbers)) if bits(user, 29, 1)]


def index_errors(run, numbers, lanes, period):
    """Beats whose INDEX is not their distance from the head beat modulo P."""
    head = numbers[0]
    return [(cycle, (number - head) * lanes % period, bits(user, 0, 25)) for (cycle, user, _), number in zip(run, numbers) if bits(user, 0, 25) != (number - head) * lanes % period]


def segments(positions, frames):
    """Splits the frame-start spacings into runs of the given lengths, in that order.

    Returns the numbers of the frame starts that begin each later length, and a problem or None.
    Every length must show at least one spacing.
    """
    gaps = [later - earlier for earlier, later in zip(positions, positions[1:])]
    changes, part = [], 0
    for number, gap in enumerate(gaps):
        if gap == frames[part]:
            continue
        if part + 1 < len(frames) and gap == frames[part + 1]:
            part += 1
            changes.append(number)
            continue
        wanted = frames[part : part + 2]
        return changes, f"spacing {gap} after the frame start at sample {positions[number]}, expected {' or '.join(map(str, wanted))}"
    if part + 1 < len(frames):
        return changes, f"spacings {gaps} never reach F = {frames[part + 1]}"
    if changes and changes[0] == 0:
        return changes, f"the first spacing {gaps[0]} already has F = {frames[1]}"
    return changes, None


def take_window(chip, offer_first, offer_last):
    core = chip.grid.core_fs
    return chip.edge_fs(offer_first) + TAKE_AFTER_OFFER[0] * core, chip.edge_fs(offer_last) + TAKE_AFTER_OFFER[1] * core


def offer_cycles(request, pop=None):
    """First and last cycle of the offer, from the request and the pop that it may wait for."""
    first, last = request + APPLY_EARLIEST, request + APPLY_LATEST
    if pop is None:
        return first, last
    return max(first, pop), max(last, pop + OFFER_AFTER_POP)


def check_crossing(session, record, run, numbers, starts, change, offers, where):
    """The frame start that begins the new F lies where a take in the window puts it."""
    chip, cases = session.chip, session.cases
    core = chip.grid.core_fs
    low, high = take_window(chip, *offers)
    before = record.times[numbers[starts[change - 1][1]]]
    first = record.times[numbers[starts[change][1]]]
    base = chip.edge_fs(offers[0])

    def cycles(time):
        return round((time - base) / core, 2)

    got = f"e0 of the last old frame start {cycles(before)}, of the first new one {cycles(first)}"
    wanted = f"a take in ({cycles(low)}, {cycles(high)}] after e0 of the old one and by 1 past e0 of the new one"
    session.log.info("%s: %s, %s", where, got, wanted)
    cases.check(before < high and first + core > low, run[starts[change][1]][0], wanted, got, "Frame length crossing", f"{where}: cycles from the first offer cycle {offers[0]}")


async def ramp_on(session, mask):
    """RAMP_EN committed for the channels in mask. The commit waits for a local frame boundary."""
    chip, cases = session.chip, session.cases
    await chip.write(rm.REG_DP_CTRL, mask)
    await chip.write("CMD", rm.CMD_COMMIT)
    start = chip.cycle()
    while bits(await chip.read("STATUS"), 0, 1):
        if chip.cycle() - start > 8192 // session.lanes:
            cases.check(False, chip.cycle(), "COMMIT_PENDING clear", "still pending", "Shadow registers and commit", "RAMP_EN")
            return


async def one_shot(session, alignment, lock=True):
    """Sends ALIGN_START and the single pulse two cycles after the request. Returns the request cycle."""
    chip, lanes = session.chip, session.lanes
    await alignment.begin()
    await First(RisingEdge(chip.ports.div_reset_req), Timer(64 * session.grid.core_fs, "fs"))
    if not session.cases.check(read_int(chip.ports.div_reset_req), chip.cycle(), "div_reset_req", "low", "Alignment", "one-shot request"):
        return None
    request = chip.cycle_of(int(get_sim_time("fs")))
    instant = chip.clock.lane0(request + PULSE_AFTER_REQUEST + 1) + lanes // 2
    alignment.plan.one_shot(instant * session.grid.sample_fs - session.grid.sample_fs // 2)
    if lock:
        await session.lock(alignment)
    return request


async def start_with_early_pulse(session, alignment, command_cycle):
    """Plans the pulse in the request cycle t + 13, which keeps the gap in adc_valid to a word or two."""
    chip, lanes = session.chip, session.lanes
    expected = command_cycle + ONE_SHOT_REQUEST
    instant = chip.clock.lane0(expected + 1) + lanes // 2
    alignment.plan.one_shot(instant * session.grid.sample_fs - session.grid.sample_fs // 2, high=4 * lanes)
    await First(RisingEdge(chip.ports.div_reset_req), Timer(64 * session.grid.core_fs, "fs"))
    request = chip.cycle_of(int(get_sim_time("fs"))) if read_int(chip.ports.div_reset_req) else None
    session.cases.equal(expected, request, chip.cycle(), "Alignment", "one-shot request cycle t + 13")
    return request


def check_losses(session, word, channels, where):
    for channel in channels:
        session.cases.equal("none", channel_irqs(word, channel, CH_IRQ_LOSSES), session.chip.cycle(), "Lock monitoring", f"{where}: ch {channel} CH_IRQ_STATUS")


def analyse(session, log, record, after, lanes, period, where, ramp):
    """The single run of channel 0 after a flush: word numbers, frame starts and INDEX.

    Returns (run, numbers, frame starts) or None when there is not exactly one run.
    """
    chip, cases = session.chip, session.cases
    runs = log.stretches(after)
    session.log.info("%s: stretches (first cycle, beats) %s", where, [(run[0][0], len(run)) for run in runs])
    if not cases.equal(1, len(runs), chip.cycle(), "Output stream", f"{where}: unbroken TVALID stretches after the flush"):
        return None
    run = runs[0]
    if ramp:
        numbers, wrong = ramp_numbers(run, lanes)
        cases.equal(0, numbers[0], run[0][0], "Ramp test mode", f"{where}: ramp word of the head beat")
    else:
        numbers, wrong = adc_numbers([(cycle, raw_lanes(data, lanes)) for cycle, _, data in run], record, chip)
    cases.equal([], wrong[:4], chip.cycle(), "Ingress", f"{where}: beats that do not carry the next valid word")
    if None in numbers:
        return None
    cases.equal([], index_errors(run, numbers, lanes, period)[:4], chip.cycle(), "Disabled channels", f"{where}: (cycle, expected, INDEX)")
    starts = frame_starts(run, numbers, lanes)
    cases.check(starts and starts[0] == (0, 0), run[0][0], "a frame start on lane 0 of the head beat", starts[:1], "Ingress", where)
    return run, numbers, starts


async def free_channel_change(session, old_frame, new_frame, ramp, settings=None):
    """Channel 0 out of CH_ENABLE streams with old_frame while a one-shot alignment applies new_frame."""
    chip, cases, lanes = session.chip, session.cases, session.lanes
    period = frame_period(lanes, old_frame, new_frame)
    mask = (1 << session.channels) - 2
    old = session.config(period=period, frame=old_frame, ch_enable=mask)
    new = session.config(period=period, frame=new_frame, ch_enable=mask, mode=am.ONE_SHOT, edges_n=1)
    where = f"F {old_frame} to {new_frame}, P {period}, {'ramp' if ramp else 'ADC words'}"

    await session.power_up(settings)
    log = PortLog(session, 0)
    record = AdcWords(session, 0)
    await chip.configure(old)
    if ramp:
        await ramp_on(session, 1)
    stopped = await chip.write("CMD", CMD_ALIGN_STOP) + 1
    await chip.at_edge(stopped + FREE_CYCLES + session.random.randrange(-(-old_frame // lanes)))
    await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)

    alignment = session.alignment(session.plan(new), new)
    request = await one_shot(session, alignment)
    if request is None:
        return
    await chip.at_edge(max(chip.cycle() + 1, request + 40 + 8 * -(-max(old_frame, new_frame) // lanes)))
    word = await chip.read("CH_IRQ_STATUS")
    cases.equal("none", channel_irqs(word, 0), chip.cycle(), "Frame length crossing", f"{where}: ch 0 CH_IRQ_STATUS")
    check_losses(session, word, range(1, session.channels), where)

    found = analyse(session, log, record, stopped, lanes, period, f"{where}, ch 0", ramp)
    if found is None:
        return
    run, numbers, starts = found
    changes, problem = segments([position for position, _ in starts], (old_frame, new_frame))
    session.log.info("%s: request in cycle %d, frame starts (port cycle, sample) from the request on %s", where, request, [(run[beat][0], position) for position, beat in starts if run[beat][0] >= request])
    if not cases.check(problem is None, chip.cycle(), f"F {old_frame} up to one frame start, then F {new_frame}", problem, "Frame length crossing", f"{where}, ch 0"):
        return
    if not ramp:
        check_crossing(session, record, run, numbers, starts, changes[0], offer_cycles(request), f"{where}, ch 0")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_reported_change_from_8l_to_6l(dut):
    """Channel 0 out of CH_ENABLE, F 8L to 6L through a one-shot alignment, in ramp mode and with the ADC words."""
    session = Session(dut, "test_reported_change_from_8l_to_6l")
    lanes = session.lanes
    for ramp in (True, False):
        await free_channel_change(session, 8 * lanes, 6 * lanes, ramp)
    session.finish()


# (L multiple, extra samples) of the old and the new F
FRAME_PAIRS = {"smaller": (8, 0, 6, 0), "larger": (6, 0, 16, 0), "shortest": (2, 0, 3, 0), "off_lane": (3, 2, 2, 2)}


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@cocotb.parametrize(pair=list(FRAME_PAIRS))
async def test_change_at_adc_phases(dut, pair):
    """A larger or smaller F on the free channel at several ADC clock phases, checked against the ADC words."""
    session = Session(dut, f"test_change_at_adc_phases/pair={pair}")
    lanes = session.lanes
    old_lanes, old_extra, new_lanes, new_extra = FRAME_PAIRS[pair]
    for phase in PHASES:
        session.log.info("ADC phase %.2f of the core period", phase)
        await free_channel_change(session, old_lanes * lanes + old_extra, new_lanes * lanes + new_extra, False, adc_settings(session, phase))
    session.finish()


# Two changes in quick succession


async def wait_frame_start(session, log, limit):
    """Returns once a beat with a frame start reaches the port."""
    chip = session.chip
    start, seen = chip.cycle(), len(log.beats)
    while chip.cycle() - start < limit:
        if any(bits(user, 29, 1) for _, user, _ in log.beats[seen:]):
            return
        await chip.cycles(1)
    session.cases.check(False, chip.cycle(), "a frame start on the port", "none", "testbench", "start of the first alignment")


async def two_starts(session, old_frame, first_frame, second_frame):
    """Two one-shot alignments apply two F values to the free channel, the second before the first has reached it.

    The first ALIGN_START follows a frame start at the port, so the first frame start of the first
    new F is placed late and the second F has to wait for its pop.
    """
    chip, cases, lanes = session.chip, session.cases, session.lanes
    period = frame_period(lanes, old_frame, first_frame, second_frame)
    mask = (1 << session.channels) - 2
    old = session.config(period=period, frame=old_frame, ch_enable=mask, mode=am.ONE_SHOT, edges_n=1)
    first = session.config(period=period, frame=first_frame, ch_enable=mask, mode=am.ONE_SHOT, edges_n=1)
    where = f"ALIGN_START twice, F {old_frame} to {first_frame} to {second_frame}"

    await session.power_up()
    log = PortLog(session, 0)
    record = AdcWords(session, 0)
    await chip.configure(old)
    stopped = await chip.write("CMD", CMD_ALIGN_STOP) + 1
    await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)
    await chip.configure(first)
    alignment = session.alignment(session.plan(first), first)
    await chip.at_edge(stopped + FREE_CYCLES)
    await wait_frame_start(session, log, -(-old_frame // lanes) + 32)

    first_request = await start_with_early_pulse(session, alignment, await chip.write("CMD", CMD_ALIGN_START) + 1)
    if first_request is None:
        return
    await chip.at_edge(first_request + APPLY_LATEST + TAKE_AFTER_OFFER[1] + 1)
    await chip.write("FRAME_LEN", second_frame - 1)
    second_request = await start_with_early_pulse(session, alignment, await chip.write("CMD", CMD_ALIGN_START) + 1)
    if second_request is None:
        return
    await chip.at_edge(second_request + 40 + -(-old_frame // lanes) + 8 * -(-max(first_frame, second_frame) // lanes))
    word = await chip.read("CH_IRQ_STATUS")
    cases.equal("none", channel_irqs(word, 0), chip.cycle(), "Frame length crossing", f"{where}: ch 0 CH_IRQ_STATUS")

    found = analyse(session, log, record, stopped, lanes, period, f"{where}, ch 0", False)
    if found is None:
        return
    run, numbers, starts = found
    session.log.info("%s: requests in cycles %d and %d, frame starts (port cycle, sample) from the first on %s", where, first_request, second_request, [(run[beat][0], position) for position, beat in starts if run[beat][0] >= first_request])
    changes, problem = segments([position for position, _ in starts], (old_frame, first_frame, second_frame))
    if not cases.check(problem is None, chip.cycle(), f"F {old_frame}, then {first_frame} for one frame or more, then {second_frame}", problem, "Frame length crossing", where):
        return
    check_crossing(session, record, run, numbers, starts, changes[0], offer_cycles(first_request), f"{where}, first F")
    pop = run[starts[changes[0]][1]][0] - POP_TO_PORT
    cases.check(pop > second_request + APPLY_LATEST, chip.cycle(), f"the first F popped after cycle {second_request + APPLY_LATEST}", pop, "testbench", f"{where}: second F applied while the first is on its way")
    check_crossing(session, record, run, numbers, starts, changes[1], offer_cycles(second_request, pop), f"{where}, second F")


async def stop_then_start(session, old_frame, first_frame, second_frame):
    """ALIGN_STOP applies one F to the flushed channel and an ALIGN_START a few cycles later applies the next."""
    chip, cases, lanes = session.chip, session.cases, session.lanes
    period = frame_period(lanes, old_frame, first_frame, second_frame)
    mask = (1 << session.channels) - 2
    old = session.config(period=period, frame=old_frame, ch_enable=mask, mode=am.ONE_SHOT, edges_n=1)
    where = f"ALIGN_STOP then ALIGN_START, F {old_frame} to {first_frame} to {second_frame}"

    await session.power_up()
    log = PortLog(session, 0)
    record = AdcWords(session, 0)
    await chip.configure(old)
    await chip.write("CMD", CMD_ALIGN_STOP)
    await chip.cycles(FREE_CYCLES)
    await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)
    await chip.write("FRAME_LEN", first_frame - 1)
    stopped = await chip.write("CMD", CMD_ALIGN_STOP) + 1

    second = session.config(period=period, frame=second_frame, ch_enable=mask, mode=am.ONE_SHOT, edges_n=1)
    alignment = session.alignment(session.plan(second), second)
    await chip.write("FRAME_LEN", second_frame - 1)
    started = await chip.write("CMD", CMD_ALIGN_START) + 1
    session.log.info("%s: ALIGN_STOP in cycle %d, ALIGN_START in cycle %d", where, stopped, started)
    await First(RisingEdge(chip.ports.div_reset_req), Timer(64 * session.grid.core_fs, "fs"))
    if not cases.check(read_int(chip.ports.div_reset_req), chip.cycle(), "div_reset_req", "low", "Alignment", where):
        return
    request = chip.cycle_of(int(get_sim_time("fs")))
    instant = chip.clock.lane0(request + PULSE_AFTER_REQUEST + 1) + lanes // 2
    alignment.plan.one_shot(instant * session.grid.sample_fs - session.grid.sample_fs // 2)
    await chip.at_edge(request + 60 + 8 * -(-max(first_frame, second_frame) // lanes))
    word = await chip.read("CH_IRQ_STATUS")
    cases.equal("none", channel_irqs(word, 0), chip.cycle(), "Frame length crossing", f"{where}: ch 0 CH_IRQ_STATUS")

    found = analyse(session, log, record, stopped, lanes, period, f"{where}, ch 0", False)
    if found is None:
        return
    run, numbers, starts = found
    session.log.info("%s: request in cycle %d, frame starts (port cycle, sample) %s", where, request, [(run[beat][0], position) for position, beat in starts[:24]])
    changes, problem = segments([position for position, _ in starts], (first_frame, second_frame))
    if not cases.check(problem is None, chip.cycle(), f"F {first_frame} from the head for one frame or more, then {second_frame}", problem, "Frame length crossing", where):
        return
    pop = run[0][0] - POP_TO_PORT
    check_crossing(session, record, run, numbers, starts, changes[0], offer_cycles(request, pop), f"{where}, second F")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_two_quick_changes_keep_their_order(dut):
    """Two F values in quick succession on a running free channel show two frame-start changes, in order."""
    session = Session(dut, "test_two_quick_changes_keep_their_order")
    lanes = session.lanes
    await two_starts(session, 128 * lanes, 24 * lanes, 6 * lanes)
    await two_starts(session, 128 * lanes, 2 * lanes, 5 * lanes)
    await stop_then_start(session, 8 * lanes, 16 * lanes, 6 * lanes)
    await stop_then_start(session, 8 * lanes, 2 * lanes, 3 * lanes + 2)
    session.finish()


# Every channel flushed by ALIGN_STOP


def check_flushed_runs(session, log, after, last_stop, lengths, where):
    """Ramp runs of one channel after the first of one or two ALIGN_STOPs.

    lengths holds (F, P) of the first stop and of the last. Each run starts at ramp word 0 with a
    frame start on lane 0. The run after the last stop has the last F and P throughout, and a run
    that began before it has the first.
    """
    chip, cases, lanes = session.chip, session.cases, session.lanes
    runs = log.stretches(after)
    session.log.info("%s: stretches (first cycle, beats) %s", where, [(run[0][0], len(run)) for run in runs])
    if not cases.check(runs and len(runs) <= 2 and runs[-1][0][0] > last_stop, chip.cycle(), f"one or two runs, the last after the stop in cycle {last_stop}", [run[0][0] for run in runs], "Output stream", where):
        return
    for number, run in enumerate(runs):
        frame, period = lengths[-1] if number == len(runs) - 1 else lengths[0]
        numbers, wrong = ramp_numbers(run, lanes)
        cases.equal([], wrong[:4], run[0][0], "Ingress", f"{where}: run {number} beats off the ramp")
        cases.equal(0, numbers[0], run[0][0], "Ramp test mode", f"{where}: run {number} head ramp word")
        cases.equal([], index_errors(run, numbers, lanes, period)[:4], run[0][0], "Disabled channels", f"{where}: run {number} (cycle, expected, INDEX)")
        positions = [position for position, _ in frame_starts(run, numbers, lanes)]
        expected = list(range(0, (numbers[-1] - numbers[0] + 1) * lanes, frame))
        wrong_starts = sorted(set(positions) ^ set(expected))
        cases.equal([], wrong_starts[:4], run[0][0], "Frame length crossing", f"{where}: run {number} frame starts off the multiples of F = {frame} (samples)")


async def flush_into(session, frame, period, settle_cycles):
    """ALIGN_STOP with a new F and P. Returns its command cycle."""
    chip = session.chip
    await chip.write("FRAME_LEN", frame - 1)
    await chip.write("MFRAME_LEN", period - 1)
    stopped = await chip.write("CMD", CMD_ALIGN_STOP) + 1
    await chip.at_edge(stopped + settle_cycles)
    return stopped


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_stop_flushes_into_the_new_frame_length(dut):
    """ALIGN_STOP with a new F on channels that run free: the first frame after the flush has the new F on every channel."""
    session = Session(dut, "test_stop_flushes_into_the_new_frame_length")
    chip, cases, lanes = session.chip, session.cases, session.lanes
    everyone = (1 << session.channels) - 1
    frames = [8 * lanes, 6 * lanes, 16 * lanes, 2 * lanes, 3 * lanes, 3 * lanes + 2, 64 * lanes, 2 * lanes + 1]
    for phase in PHASES[1::2]:
        await session.power_up(adc_settings(session, phase))
        logs = [PortLog(session, channel) for channel in range(session.channels)]
        await ramp_on(session, everyone)
        previous = None
        for frame in frames:
            period = frame_period(lanes, frame)
            if previous is None:
                await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)
            stopped = await flush_into(session, frame, period, 40 + session.random.randrange(8) + 6 * -(-frame // lanes))
            if previous is not None:
                where = f"ADC phase {phase}, ALIGN_STOP from F {previous[0]} to {frame}"
                for channel, log in enumerate(logs):
                    check_flushed_runs(session, log, previous[2], stopped, [previous[:2], (frame, period)], f"{where}, ch {channel}")
            previous = (frame, period, stopped)
        word = await chip.read("CH_IRQ_STATUS")
        for channel in range(session.channels):
            cases.equal("none", channel_irqs(word, channel), chip.cycle(), "Ingress flush", f"ADC phase {phase}: ch {channel} CH_IRQ_STATUS after the stops")
    session.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_two_quick_stops(dut):
    """Two ALIGN_STOPs a few cycles apart, each with its own F: every channel ends on the second F from its head."""
    session = Session(dut, "test_two_quick_stops")
    chip, cases, lanes = session.chip, session.cases, session.lanes
    everyone = (1 << session.channels) - 1
    await session.power_up()
    logs = [PortLog(session, channel) for channel in range(session.channels)]
    await ramp_on(session, everyone)
    await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)
    triples = [(8 * lanes, 6 * lanes, 16 * lanes), (16 * lanes, 2 * lanes, 3 * lanes), (3 * lanes, 24 * lanes, 2 * lanes + 2), (2 * lanes + 2, 5 * lanes, 8 * lanes)]
    for (old_frame, first_frame, second_frame), spacing in zip(triples, (0, 2, 5, 11)):
        await flush_into(session, old_frame, frame_period(lanes, old_frame), 60 + 4 * -(-old_frame // lanes))
        first_period, second_period = frame_period(lanes, first_frame), frame_period(lanes, second_frame)
        first_stop = await flush_into(session, first_frame, first_period, spacing)
        second_stop = await flush_into(session, second_frame, second_period, 60 + 8 * -(-max(first_frame, second_frame) // lanes))
        where = f"ALIGN_STOPs in cycles {first_stop} and {second_stop}, F {old_frame} to {first_frame} to {second_frame}"
        for channel, log in enumerate(logs):
            check_flushed_runs(session, log, first_stop, second_stop, [(first_frame, first_period), (second_frame, second_period)], f"{where}, ch {channel}")
    word = await chip.read("CH_IRQ_STATUS")
    for channel in range(session.channels):
        cases.equal("none", channel_irqs(word, channel), chip.cycle(), "Ingress flush", f"ch {channel} CH_IRQ_STATUS after the stops")
    session.finish()


# A free pair


async def free_pair_change(session, old_frame, new_frame, settings):
    """Group 0 in pair mode with both channels out of CH_ENABLE, while a one-shot alignment of group 1 applies new_frame."""
    chip, cases, lanes = session.chip, session.cases, session.lanes
    half = lanes // 2
    period = frame_period(lanes, old_frame, new_frame)
    mask = 0b1100
    old = session.config(period=period, frame=old_frame, ch_enable=mask, pair_mode=1, mode=am.ONE_SHOT, edges_n=1)
    new = session.config(period=period, frame=new_frame, ch_enable=mask, pair_mode=1, mode=am.ONE_SHOT, edges_n=1)
    where = f"free pair, F {old_frame} to {new_frame}"

    await session.power_up(settings)
    logs = [PortLog(session, channel) for channel in (0, 1)]
    records = [AdcWords(session, channel) for channel in (0, 1)]
    await chip.configure(old)
    stopped = await chip.write("CMD", CMD_ALIGN_STOP) + 1
    await chip.at_edge(stopped + 40)

    # Pair mode from the first request, with the same F
    alignment = session.alignment(session.plan(old), old)
    first_request = await one_shot(session, alignment)
    if first_request is None:
        return
    cases.equal(1, read_int(chip.ports.afe_pair_mode) & 1, chip.cycle(), "Pair-mode select", f"{where}: afe_pair_mode[0]")
    await chip.at_edge(first_request + FREE_CYCLES + session.random.randrange(-(-old_frame // lanes)))
    await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)
    cleared = chip.cycle()

    alignment.config = new
    request = await one_shot(session, alignment)
    if request is None:
        return
    await chip.at_edge(max(chip.cycle() + 1, request + 40 + 8 * -(-max(old_frame, new_frame) // lanes)))
    word = await chip.read("CH_IRQ_STATUS")
    for channel in (0, 1):
        cases.equal("none", channel_irqs(word, channel), chip.cycle(), "Frame length crossing", f"{where}: ch {channel} CH_IRQ_STATUS")
    check_losses(session, word, range(2, session.channels), where)

    # Both ports run on through the change, and each channel's words come out in order
    low = [beat for beat in logs[0].beats if cleared <= beat[0] < chip.cycle() - 2]
    high = {beat[0]: beat for beat in logs[1].beats}
    cycles = [cycle for cycle, _, _ in low]
    cases.equal(list(range(cleared, cleared + len(cycles))), cycles, chip.cycle(), "Output stream", f"{where}: port 0 TVALID without a gap from cycle {cleared}")
    beats = [(beat, high.get(beat[0])) for beat in low]
    cases.equal([], [beat[0] for beat, other in beats if other is None][:4], chip.cycle(), "Pair mode", f"{where}: cycles with port 0 valid and port 1 not")
    beats = [(beat, other) for beat, other in beats if other is not None]
    cases.equal([], [beat[0] for beat, other in beats if bits(beat[1], 25, 5) != bits(other[1], 25, 5)][:4], chip.cycle(), "Pair mode", f"{where}: cycles whose SOF and LANE differ between the ports")
    for channel, record in enumerate(records):
        items = []
        for beat, other in beats:
            merged = raw_lanes(beat[2], lanes), raw_lanes(other[2], lanes)
            if None in merged:
                items.append((beat[0], None))
                continue
            items.append((beat[0], tuple(merged[0][2 * lane + channel] for lane in range(half)) + tuple(merged[1][2 * lane + channel] for lane in range(half))))
        numbers, wrong = adc_numbers(items, record, chip)
        cases.equal([], wrong[:4], chip.cycle(), "Ingress", f"{where}: ch {channel} beats that do not carry the next valid word")
        if channel == 0 and None not in numbers:
            run = [beat for beat, _ in beats]
            starts = frame_starts(run, numbers, lanes, scale=2)
            session.log.info("%s: request in cycle %d, pair frame starts (port cycle, channel 0 sample) %s", where, request, [(run[beat][0], position) for position, beat in starts if run[beat][0] >= request - 40][:16])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=BUILD != "large")
async def test_free_pair_takes_a_new_frame_length(dut):
    """Group 0 in pair mode with both channels out of CH_ENABLE takes a new F: no slip on either channel, no lost word."""
    session = Session(dut, "test_free_pair_takes_a_new_frame_length")
    lanes = session.lanes
    if session.cases.check(session.pair_en, 0, "PAIR_EN", 0, "Configurations", "pair mode in the build"):
        for old_frame, new_frame in ((8 * lanes, 6 * lanes), (6 * lanes, 16 * lanes)):
            for phase in PHASES:
                session.log.info("ADC phase %.2f of the core period", phase)
                await free_pair_change(session, old_frame, new_frame, adc_settings(session, phase))
    session.finish()
