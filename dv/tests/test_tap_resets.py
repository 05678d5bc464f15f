"""Core and ADC resets around the bandwidth loop at the top level."""

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from harness.analog_drive import (
    CAL_CTRL,
    CAL_GEAR_TAP,
    CAL_IRQ_TAP_RANGE,
    CAL_REVERSALS,
    CAL_STATUS,
    CAL_TAP_CTRL,
    CAL_WINDOWS,
    CTRL_OFFSET_EN,
    STATE_ACQUIRE,
    cal_ctrl,
    cal_status_fields,
    resolve,
    tap_ctrl,
)
from model import bandwidth
from model import rsl_model as rm
from test_cal_tap_loop import FAST_LOOP, LANES, NO_CONVERGENCE, TRACK_GAP, fast_bench, signed_taps

BUILDS = ("small",)
TIMEOUT = 600

GROUP = 0
RULE_BUSY = "g_group[0].rule_bus.busy"

# A commit swaps at the first SOF beat whose TVALID cycle is at least this far after the copy cycle
SWAP_DELAY = 7

FRAME_CYCLES = rm.DEFAULT_FRAME // LANES
WINDOW_CYCLES = 2600

# Steps of gear 0 in the default CAL_GEAR_TAP
FIRST_STEP = 8

# The rule forms no numerator before every lag has a value, in the 11th bandwidth window. With the
# rotation qualifier, squares, adjacent, bandwidth that is window 44 from ENABLE.
FIRST_NUMERATOR_WINDOW = 44

# CAL_REVERSALS with SHIFT 1, CONVERGE 255 and SKEW_AVERAGE 2
QUICK_GEARS = 0x02FF01

# Taps whose set sums to zero, so that no step re-centers them, and nonzero on every lane
MANUAL_TAPS = [40, -56, 48, -32, -24, 64, -72, 32]
WIDE_TAPS = [100, -100, 100, -100, -100, 100, -100, 100]


def cal(offset):
    return rm.REG_CAL + rm.CAL_STRIDE * GROUP + offset


def loop_registers():
    """The loop's registers of the group and both channels' tap and coefficient registers, with their reset values."""
    group_names = {"CAL_CTRL", "CAL_GEAR_TAP", "CAL_TAP_CTRL", "CAL_STATUS", "CAL_WINDOWS"}
    channel_names = {"TAP", "TAP_ACTIVE", "COEF_ACTIVE"}
    chosen = []
    for reg in rm.register_map(2, LANES, 0):
        base, _, rest = reg.name.partition("[")
        index = int(rest.split("]")[0]) if rest else None
        if base == "CAL_IRQ_STATUS" or base in group_names and index == GROUP or base in channel_names and index // 2 == GROUP:
            chosen.append(reg)
    return chosen


# Resets with an APB transfer at their end


async def core_reset_with_access(env, cycles, addr, write=False, data=0, held=False):
    """Core reset with one APB transfer around the first cycle after it.

    held puts the transfer on the bus in the last reset cycles, so its access phase is under way
    as the reset ends. Otherwise the setup phase is the first cycle after the reset.
    Returns (zero, PREADY per cycle from zero, completion cycle, PRDATA, PSLVERR).
    """
    dut = env.dut
    async with env.apb.lock:
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        first = env.cycle()
        await ReadOnly()
        assert int(dut.m_axis_tvalid.value) == 0, "TVALID high in the first moment of a core reset"
        for index in range(cycles):
            await RisingEdge(dut.clk)
            if held and index == cycles - 2:
                drive_setup(dut, addr, write, data)
            if held and index == cycles - 1:
                dut.penable.value = 1
            await ReadOnly()
            if env.cycle() > first:
                assert int(dut.pready.value) == 0, "PREADY high during core reset"
                assert int(dut.m_axis_tvalid.value) == 0, "TVALID high during core reset"
                assert int(dut.trim_load.value) == 0, "trim_load high during core reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        zero = env.cycle()
        env.zero = env.frame_origin = zero
        env.frame_len = rm.DEFAULT_FRAME
        env.reset_windows.append((first + 1, zero))
        if not held:
            drive_setup(dut, addr, write, data)

        ready = []
        while True:
            await ReadOnly()
            ready.append(int(dut.pready.value))
            if ready[-1] and int(dut.penable.value):
                break
            if len(ready) > 8:
                raise AssertionError(f"APB access to 0x{addr:04X} got no PREADY by cycle {zero + len(ready) - 1}")
            await RisingEdge(dut.clk)
            dut.penable.value = 1
        done = env.cycle()
        result = (zero, ready, done, int(dut.prdata.value), int(dut.pslverr.value))
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
    return result


def drive_setup(dut, addr, write, data):
    dut.paddr.value = addr
    dut.pwrite.value = int(write)
    dut.pwdata.value = data if write else 0
    dut.pstrb.value = 0xF if write else 0
    dut.psel.value = 1
    dut.penable.value = 0


def access_errors(label, result, write, expected=None):
    """The first-cycle access against the APB collision rule of the interface specification."""
    zero, ready, done, data, error = result
    errors = []
    if ready[0]:
        errors.append(f"{label}: PREADY high in the first cycle after the core reset")
    wanted = zero + (1 if write else 2)
    if done != wanted:
        errors.append(f"{label}: {'write' if write else 'read'} completed in cycle {done - zero} after the reset, expected {wanted - zero}")
    if error:
        errors.append(f"{label}: PSLVERR on the first access after the core reset")
    if expected is not None and data != expected:
        errors.append(f"{label}: read 0x{data:08X} in the first access after the core reset, expected 0x{expected:08X}")
    return errors


async def register_errors(env, label):
    errors = []
    for reg in loop_registers():
        value = await env.read(reg.addr)
        expected = reg.reset
        if reg.name.startswith("CAL_STATUS"):
            # SET_RUNNING follows the write sides, which run again by now
            expected |= 3 << 16
        if value != expected:
            errors.append(f"{label}: {reg.name} reads 0x{value:08X}, reset value 0x{expected:08X}")
    return errors


# Stream against the datapath model


def runs_of(drive, channel):
    """Captured beats of one channel split at TVALID gaps, as (cycles, samples, tuser) per run."""
    cycles, samples, user = drive.beats(channel)
    if len(cycles) == 0:
        return []
    breaks = np.flatnonzero(np.diff(cycles) != 1) + 1
    edges = [0, *breaks.tolist(), len(cycles)]
    return [(cycles[a:b], samples[a:b], user[a:b]) for a, b in zip(edges, edges[1:])]


def run_after_reset_errors(drive, channel, run, commits, label):
    """A free-mode run that starts at reset coefficients, checked beat by beat against rsl_model.

    commits holds (copy cycle, offsets, gains, taps) of manual offers. The last beat is left out,
    because its right neighbour was not captured.
    """
    cycles, samples, user = run
    word = drive.locate(channel, samples)
    if word is None:
        return [f"{label} channel {channel}: head beat {samples[0].tolist()} in cycle {cycles[0]} is no presented word at unity and zero taps"]
    count = len(cycles)
    codes, ovr = drive.played(channel, word, count + 1)
    beats = rm.free_mode_beats(codes, ovr, LANES)
    marks = np.flatnonzero(beats.mark[:count])
    swaps = []
    for copy, offsets, gains, taps in commits:
        after = [int(m) for m in marks if cycles[m] >= copy + SWAP_DELAY]
        if after:
            swaps.append(rm.Swap(after[0], np.array(offsets), np.array(gains), np.array(taps)))
    if len(swaps) != len(commits):
        return [f"test setup: {label} channel {channel}: the run ends in cycle {cycles[-1]}, before the swap of every commit"]
    y, tuser = rm.corrected_beats(beats, LANES, swaps)
    errors = []
    drive.env.dut._log.info(f"{label} channel {channel}: {count - 1} beats against the model, taps swapped in at cycle {cycles[swaps[0].beat]}")
    for beat in range(count - 1):
        got_user = int(user[beat]) if user[beat] & rm.TUSER_SOF else int(user[beat]) & ~rm.TUSER_LANE_MASK
        if list(samples[beat]) != list(y[beat]) or got_user != int(tuser[beat]):
            errors.append(
                f"{label} channel {channel} cycle {cycles[beat]} (beat {beat} of the run, word {word + beat}): "
                f"TDATA {samples[beat].tolist()} TUSER 0x{int(user[beat]):08X}, model {y[beat].tolist()} 0x{int(tuser[beat]):08X}"
            )
            if len(errors) >= 4:
                break
    return errors


NEAREST = sorted(((dg, do, dh) for dg in range(-2, 3) for do in range(-2, 3) for dh in range(-3, 4)), key=lambda v: abs(v[0]) + abs(v[1]) + abs(v[2]))


def corrected(x, d, offset, gain, folded):
    value = ((((4 * x - offset) * gain) << 2) + folded * d + (1 << 13)) >> 14
    return np.clip(value, rm.OUT_MIN, rm.OUT_MAX)


def fit_lane(x, d, y):
    """Offset, gain and folded tap that turn x and d into y exactly, or None."""
    inside = np.abs(y) < 32000
    if inside.sum() < 8:
        return None
    terms = np.column_stack([x[inside], np.ones(inside.sum()), d[inside]]).astype(float)
    slope, intercept, tap_term = np.linalg.lstsq(terms, y[inside].astype(float), rcond=None)[0]
    g0 = int(round(slope * 1024))
    o0 = int(round(-intercept * 4096 / g0)) if g0 else 0
    h0 = int(round(tap_term * 16384))
    for dg, do, dh in NEAREST:
        g, o, h = g0 + dg, o0 + do, h0 + dh
        if -512 <= o <= 511 and 0 <= g <= 65535 and np.array_equal(corrected(x, d, o, g, h), y):
            return o, g, h
    return None


class RunFit:
    """One run of a channel mapped to its words, with a set of offset, gain and folded tap per frame.

    closed_start and closed_end say whether the run begins or ends at a stop, where the model has
    no neighbour; otherwise the played word beyond the capture is the neighbour.
    """

    def __init__(self, drive, channel, run, closed_start, closed_end):
        self.drive = drive
        self.channel = channel
        self.cycles, self.samples, self.user = run
        self.closed_start = closed_start
        self.closed_end = closed_end
        self.y = self.samples.reshape(-1)
        sof = np.flatnonzero(self.user & rm.TUSER_SOF)
        self.markers = sof * LANES + ((self.user[sof] >> rm.TUSER_LANE_LSB) & 0xF)
        self.word = None

    def differences(self, word):
        count = len(self.cycles)
        first = word - (0 if self.closed_start else 1)
        last = word + count + (0 if self.closed_end else 1)
        if first < 0 or last > self.drive.next_word:
            return None, None
        codes, _ = self.drive.played(self.channel, first, last - first)
        x = rm.signed_array(codes, rm.SAMPLE_BITS).reshape(-1)
        d = bandwidth.second_difference(x)
        if not self.closed_start:
            x, d = x[LANES:], d[LANES:]
        if not self.closed_end:
            x, d = x[:-LANES], d[:-LANES]
        return x, d

    def frames(self):
        """Sample ranges between markers, the part before the first marker and after the last included."""
        edges = [0, *[int(m) for m in self.markers if 0 < m < len(self.y)], len(self.y)]
        return [(a, b) for a, b in zip(edges, edges[1:]) if b > a]

    def fit_frame(self, x, d, first, last, skip=()):
        """Per lane (offset, gain, folded tap) of one frame, fitted without the positions in skip."""
        found = []
        for k in range(LANES):
            position = np.arange(first, last)
            position = position[(position % LANES == k) & ~np.isin(position, skip)]
            result = fit_lane(x[position], d[position], self.y[position])
            if result is None:
                return None
            found.append(result)
        return found

    def locate(self, candidates):
        """The first word of the run, as the candidate whose first whole frame fits exactly."""
        frames = self.frames()
        whole = [f for f in frames if f[1] - f[0] >= 64 * LANES]
        if not whole:
            return None
        first, last = whole[0]
        for word in candidates:
            x, d = self.differences(word)
            if x is not None and self.fit_frame(x, d, first, last) is not None:
                self.word = word
                return word
        return None

    def edge_errors(self, label, at_end):
        """The beat at the stop against the model with d = 0 at its missing neighbour.

        The frame's set is fitted from its other samples. Returns (errors, folded tap of the lane
        without a neighbour).
        """
        x, d = self.differences(self.word)
        count = len(self.y)
        edge = count - 1 if at_end else 0
        frames = self.frames()
        index = next(i for i, (a, b) in enumerate(frames) if a <= edge < b)
        beat = np.arange(count - LANES, count) if at_end else np.arange(LANES)

        # A frame too short to fit borrows the set of the frame beside it
        if frames[index][1] - frames[index][0] < 16 * LANES and len(frames) > 1:
            index += -1 if at_end else 1
        frame = frames[index]
        found = self.fit_frame(x, d, frame[0], frame[1], skip=beat)
        if found is None:
            return [f"{label}: the frame at samples {frame[0]}..{frame[1] - 1} fits no offset, gain and tap away from the stop"], None
        errors = []
        for position in beat:
            k = int(position % LANES)
            offset, gain, folded = found[k]
            expected = int(corrected(x[position], d[position], offset, gain, folded))
            if int(self.y[position]) != expected:
                neighbour = "right" if at_end else "left"
                errors.append(
                    f"{label}: lane {k} of the {'last' if at_end else 'first'} beat (cycle {self.cycles[position // LANES]}) reads {int(self.y[position])}, "
                    f"model {expected} with offset {offset}, gain {gain}, h {folded} and no {neighbour} neighbour at the stop"
                )
        lane = LANES - 1 if at_end else 0
        return errors, found[lane][2]

    def frame_errors(self, label):
        x, d = self.differences(self.word)
        wrong = [(a, b) for a, b in self.frames() if b - a >= 16 * LANES and self.fit_frame(x, d, a, b) is None]
        return [f"{label}: samples {a}..{b - 1} fit no offset, gain and tap under the model" for a, b in wrong[:3]]


# Loop helpers


async def wait_rule(env, handle, limit):
    """Cycle in which the rule engine's busy is first seen high, used as a trigger only."""
    end = env.cycle() + limit
    while env.cycle() < end:
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        if int(handle.value):
            await RisingEdge(env.dut.clk)
            return env.cycle() - 1
    raise AssertionError(f"the rule engine did not start within {limit} cycles with the loop due")


async def wait_rule_done(env, handle, limit):
    end = env.cycle() + limit
    while env.cycle() < end:
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        if not int(handle.value):
            await RisingEdge(env.dut.clk)
            return env.cycle() - 1
    raise AssertionError(f"the rule engine stayed busy for {limit} cycles")


async def until_taps(bench, wanted, windows, label):
    """Run windows until TAP_ACTIVE reads the wanted taps."""
    for count in range(bench.bench.windows + 1, bench.bench.windows + windows + 1):
        await bench.run(count)
        if bench.tap_reads[-1][2] == wanted:
            return count
    raise AssertionError(f"{label}: TAP_ACTIVE {bench.tap_reads[-1][2]} after {windows} windows, expected the loaded taps {wanted}")


async def until_gear(bench, gear, windows):
    """Run windows until CAL_STATUS.GEAR_TAP reaches gear. Returns CAL_WINDOWS."""
    for count in range(bench.bench.windows + 1, bench.bench.windows + windows + 1):
        await bench.run(count)
        if cal_status_fields(await bench.env.read(cal(CAL_STATUS)))["gear_tap"] >= gear:
            return count
    raise AssertionError(f"test setup: GEAR_TAP below {gear} after {windows} windows with the loop due")


async def until_step(bench, start, windows, label):
    """Run windows until TAP_ACTIVE leaves start. Returns (CAL_WINDOWS, taps)."""
    for count in range(bench.bench.windows + 1, bench.bench.windows + windows + 1):
        await bench.run(count)
        taps = bench.tap_reads[-1][2]
        if taps != start:
            return count, taps
    raise AssertionError(f"{label}: TAP_ACTIVE stayed at {start} for {windows} windows with the loop due")


# Tests


@cocotb.test(timeout_time=20, timeout_unit="ms")
@cocotb.parametrize(moment=("rule", "window"))
async def test_core_reset_in_the_loop(dut, moment):
    """Core reset while the rule engine runs or in a bandwidth window: every loop register at reset, the first-cycle APB access, and zero tap terms until taps are offered again."""
    bench = fast_bench(dut, 21 if moment == "rule" else 22)
    env, drive = bench.env, bench.drive
    busy = resolve(dut, RULE_BUSY)
    errors = []
    try:
        await bench.start(reversals=NO_CONVERGENCE)
        await bench.write_taps(MANUAL_TAPS)
        await bench.bench.commit(FAST_LOOP)
        await until_taps(bench, MANUAL_TAPS, 8, "before the reset")

        taps_at_reset = await bench.taps()

        # The loop is due from the first adjacent window, since gain and skew are off
        started = await wait_rule(env, busy, 4 * WINDOW_CYCLES)
        if moment == "rule":
            await env.cycles(int(env.rng.integers(2, 12)))
            windows_at_reset = None
        else:
            # Wait for an adjacent window's share, so that a bandwidth window comes next
            for _ in range(4):
                await wait_rule_done(env, busy, 2048)
                await env.cycles(8)
                windows_at_reset = await env.read(cal(CAL_WINDOWS))
                if windows_at_reset % 4 == 3:
                    break
                started = await wait_rule(env, busy, 2 * WINDOW_CYCLES)
            await env.cycles(FRAME_CYCLES + int(env.rng.integers(200, 600)))
        busy_at_reset = int(busy.value)

        # Core reset, with the first access on the bus as it ends
        drive.start_capture()
        irq_enable = 1 << (8 * GROUP + CAL_IRQ_TAP_RANGE)
        if moment == "rule":
            access = await core_reset_with_access(env, 8, rm.REG_CAL_IRQ_ENABLE, write=True, data=irq_enable, held=True)
            errors += access_errors("CAL_IRQ_ENABLE write held through the reset", access, True)
            if await env.read(rm.REG_CAL_IRQ_ENABLE) != irq_enable:
                errors.append("CAL_IRQ_ENABLE write held through the core reset was lost")
        else:
            address = rm.coef_addr(rm.REG_TAP_ACTIVE, 2 * GROUP + 1, LANES - 1)
            access = await core_reset_with_access(env, 8, address)
            errors += access_errors("TAP_ACTIVE read set up in the first cycle", access, False, expected=0)
        zero = access[0]
        bench.bench.windows = 0
        await bench.bench.wait_stream()
        await env.cycles(64)
        errors += await register_errors(env, f"after a core reset ({moment})")
        if int(dut.irq.value):
            errors.append("irq high after the core reset")

        # Manual taps offered again with the loop off
        await env.until(zero + 6 * FRAME_CYCLES + int(env.rng.integers(0, FRAME_CYCLES)))
        await bench.write_taps(MANUAL_TAPS)
        copy = await env.commit()
        await env.until(copy + 3 * FRAME_CYCLES)
        drive.stop_capture()
        offered = await bench.taps()

        # The loop from its own restart
        await bench.bench.commit(FAST_LOOP)
        await bench.run(4)
        restarted = cal_status_fields(await env.read(cal(CAL_STATUS)))
        restarted_taps = await bench.taps()
    finally:
        bench.stop()

    if not any(taps_at_reset):
        errors.append(f"test setup: TAP_ACTIVE {taps_at_reset} at the reset, expected nonzero taps")
    if moment == "rule" and not busy_at_reset:
        errors.append("test setup: the rule engine was no longer busy as the reset began")
    if moment == "window" and windows_at_reset % 4 != 3:
        errors.append(f"test setup: CAL_WINDOWS {windows_at_reset} at the reset, so the window in progress is no bandwidth window")
    if offered != MANUAL_TAPS:
        errors.append(f"TAP_ACTIVE {offered} after the manual commit, expected {MANUAL_TAPS}")
    if restarted["gear_tap"] or restarted_taps != MANUAL_TAPS:
        errors.append(f"4 windows after ENABLE again: GEAR_TAP {restarted['gear_tap']}, TAP_ACTIVE {restarted_taps}, expected 0 and {MANUAL_TAPS}")

    unity = [rm.GAIN_UNITY] * LANES
    for index, c in enumerate((2 * GROUP, 2 * GROUP + 1)):
        runs = [run for run in runs_of(drive, c) if run[0][0] >= zero]
        if len(runs) != 1:
            errors.append(f"channel {c}: {len(runs)} runs from the reset to the end of the capture, expected one")
            continue
        taps = MANUAL_TAPS[index * LANES : (index + 1) * LANES]
        errors += run_after_reset_errors(drive, c, runs[0], [(copy, [0] * LANES, unity, taps)], f"after the core reset ({moment})")

    dut._log.info(
        f"RESULT tap_resets core reset ({moment}): rule engine started in cycle {started}, busy {busy_at_reset} and CAL_WINDOWS "
        f"{windows_at_reset} at the reset, TAP_ACTIVE {taps_at_reset}; PREADY from cycle 0 {access[1]}"
    )
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_adc_reset_in_the_loop(dut):
    """ADC reset of channel 2g+1 alone with the loop running on nonzero taps: zero tap terms at the stop and the restart, the set's state kept, core registers unchanged."""
    bench = fast_bench(dut, 23)
    env, drive = bench.env, bench.drive
    channel = 2 * GROUP + 1
    errors = []

    async def core_view():
        view = {}
        for name, offset in (("CAL_CTRL", CAL_CTRL), ("CAL_REVERSALS", CAL_REVERSALS), ("CAL_GEAR_TAP", CAL_GEAR_TAP), ("CAL_TAP_CTRL", CAL_TAP_CTRL)):
            view[name] = await env.read(cal(offset))
        for c in (2 * GROUP, channel):
            for k in range(LANES):
                view[f"TAP[{c}][{k}]"] = await env.read(rm.coef_addr(rm.REG_TAP, c, k))
                view[f"COEF[{c}][{k}]"] = await env.read(rm.coef_addr(rm.REG_COEF, c, k))
        for k in range(LANES):
            view[f"TAP_ACTIVE[{channel}][{k}]"] = await env.read(rm.coef_addr(rm.REG_TAP_ACTIVE, channel, k))
            view[f"COEF_ACTIVE[{channel}][{k}]"] = await env.read(rm.coef_addr(rm.REG_COEF_ACTIVE, channel, k))
        return view

    def compare(label, before, now):
        return [f"{label}: {name} reads 0x{now[name]:08X}, was 0x{value:08X}" for name, value in before.items() if now[name] != value]

    try:
        # SHIFT 1, so the tap gear leaves 0 after the first reversals
        await bench.start(reversals=QUICK_GEARS)
        await bench.write_taps(MANUAL_TAPS)
        await bench.bench.commit(FAST_LOOP)
        await until_taps(bench, MANUAL_TAPS, 8, "before the ADC reset")
        geared = await until_gear(bench, 1, 100)

        # Mid-window, once the offers of the last count are taken
        drive.start_capture()
        capture_word = drive.next_word
        counted = bench.bench.windows
        await bench.run(counted + 1, poll=32)
        await env.cycles(FRAME_CYCLES + 48)
        before = await core_view()
        status_before = cal_status_fields(await env.read(cal(CAL_STATUS)))
        windows_before = await env.read(cal(CAL_WINDOWS))
        await env.write(rm.REG_CH_IRQ_STATUS, 0xFFFFFFFF)

        stop = env.cycle()
        dut.adc_rst_n.value = drive.all_channels & ~(1 << channel)
        await env.cycles(24)
        running_word = await env.read(cal(CAL_STATUS))
        during_status = cal_status_fields(running_word)
        during_running = running_word >> 16 & 3
        await bench.run(windows_before + 4)
        windows_during = await env.read(cal(CAL_WINDOWS))
        during = await core_view()

        # Release, with a read set up in the cycle whose ADC edge first sees the reset high. The
        # quarter cycle lets the drive present this cycle's word first, so that word is word 1.
        await RisingEdge(dut.clk)
        await Timer(env.period // 4, "ps")
        dut.adc_rst_n.value = drive.all_channels
        release = env.cycle()
        release_word = drive.next_word - 1
        response = await env.apb.read(rm.coef_addr(rm.REG_TAP_ACTIVE, channel, 0))
        after_release = await core_view()
        await env.cycles(400)
        running_after = await env.read(cal(CAL_STATUS)) >> 16 & 3

        # Channel 2g+1's active set, window by window, from the release on
        released_at = bench.bench.windows
        sets_after = []

        async def record(count):
            coefs = [await env.read(rm.coef_addr(rm.REG_COEF_ACTIVE, channel, k)) for k in range(LANES)]
            taps = [await env.read(rm.coef_addr(rm.REG_TAP_ACTIVE, channel, k)) for k in range(LANES)]
            sets_after.append((count, coefs, taps))

        await bench.run(released_at + 6, on_window=record)
        drive.stop_capture()
        status_after = cal_status_fields(await env.read(cal(CAL_STATUS)))
        lost = await env.read(rm.REG_CH_IRQ_STATUS)
        tap_range = await bench.tap_range()
    finally:
        bench.stop()

    # Registers
    errors += compare("during the ADC reset", before, during)
    errors += compare("in the first cycles after the ADC reset", before, after_release)
    if response.cycle != release + 2 or response.error or response.data != before[f"TAP_ACTIVE[{channel}][0]"]:
        errors.append(
            f"TAP_ACTIVE read set up in the first cycle after the ADC reset: 0x{response.data:08X} in cycle {response.cycle - release}, "
            f"error {int(response.error)}, expected 0x{before[f'TAP_ACTIVE[{channel}][0]']:08X} in cycle 2"
        )
    if during_running != 1 or running_after != 3:
        errors.append(f"SET_RUNNING {during_running:02b} during and {running_after:02b} after the ADC reset of channel {channel}, expected 01 and 11")
    for label, status in (("before", status_before), ("during", during_status), ("after", status_after)):
        if status["state"] != STATE_ACQUIRE:
            errors.append(f"CAL_STATUS.STATE {status['state']} {label} the ADC reset, expected ACQUIRE")
    gears = [status_before["gear_tap"], during_status["gear_tap"], status_after["gear_tap"]]
    if not status_before["gear_tap"]:
        errors.append("test setup: GEAR_TAP 0 before the ADC reset, so a gear lost in the reset would not show")
    if gears != sorted(gears):
        errors.append(f"GEAR_TAP read {gears} before, during and after the ADC reset; the stopped set keeps its gear, so it cannot fall")
    if windows_during < windows_before + 4:
        errors.append(f"CAL_WINDOWS {windows_before} then {windows_during} with channel {channel} in reset, expected windows of channel {2 * GROUP} alone")
    lost_bits = [(lost >> (8 * c + rm.CH_IRQ_LOST)) & 1 for c in range(2)]
    if lost_bits != [int(c == channel) for c in range(2)]:
        errors.append(f"CH_IRQ_LOST per channel {lost_bits}, expected channel {channel} alone")
    if tap_range:
        errors.append("CAL_IRQ_TAP_RANGE raised with taps far inside CLAMP")

    # No update of the restarted set before its next qualifier window, windows 4n+1 in the rotation
    held = [before[f"COEF_ACTIVE[{channel}][{k}]"] for k in range(LANES)], [before[f"TAP_ACTIVE[{channel}][{k}]"] for k in range(LANES)]
    qualifier = next((count for count, _, _ in sets_after if count % 4 == 1), None)
    if qualifier is None:
        errors.append(f"test setup: no qualifier window among CAL_WINDOWS {[c for c, _, _ in sets_after]} after the release")
    for count, coefs, taps in sets_after:
        if qualifier is not None and count <= qualifier and (coefs, taps) != held:
            errors.append(
                f"channel {channel} updated at CAL_WINDOWS {count}, before its qualifier window {qualifier} after the ADC reset: "
                f"COEF_ACTIVE {[hex(v) for v in coefs]} TAP_ACTIVE {signed_taps(taps)}"
            )
            break

    # The other channel runs on
    partner_runs = runs_of(drive, 2 * GROUP)
    if len(partner_runs) != 1:
        errors.append(f"channel {2 * GROUP}: TVALID gaps at {[int(run[0][0]) for run in partner_runs[1:]]} during the ADC reset of channel {channel}")

    # The stopped channel's stream at the stop and at the restart
    runs = runs_of(drive, channel)
    folded = {}
    if len(runs) != 2:
        errors.append(f"channel {channel}: {len(runs)} runs in the capture, expected one before and one after the ADC reset")
    else:
        ahead = RunFit(drive, channel, runs[0], closed_start=False, closed_end=True)
        if ahead.locate(range(max(capture_word - 48, 1), capture_word + 4)) is None:
            errors.append(f"channel {channel}: the run before the ADC reset matches no presented words")
        else:
            found, folded["stop"] = ahead.edge_errors(f"channel {channel} at the ADC reset", at_end=True)
            errors += found + ahead.frame_errors(f"channel {channel} before the ADC reset")
            if ahead.cycles[-1] < stop:
                errors.append(f"channel {channel}: the stream stopped in cycle {ahead.cycles[-1]}, before its ADC reset in cycle {stop}")

        behind = RunFit(drive, channel, runs[1], closed_start=True, closed_end=False)
        head = int(runs[1][2][0])
        if head & rm.TUSER_INDEX_MASK or not head & rm.TUSER_SOF or head & rm.TUSER_LANE_MASK:
            errors.append(f"channel {channel}: head beat after the ADC reset has TUSER 0x{head:08X}, expected INDEX 0 and SOF on lane 0")
        if behind.locate(range(release_word, release_word + 24)) is None:
            errors.append(f"channel {channel}: the run after the ADC reset matches no word from the release on")
        else:
            found, folded["restart"] = behind.edge_errors(f"channel {channel} after the ADC reset", at_end=False)
            errors += found + behind.frame_errors(f"channel {channel} after the ADC reset")
            written = behind.word - release_word
            if written not in (4, 5):
                errors.append(f"channel {channel}: first word written is word {written + 1} after the release, expected word 5 or 6")
    blind = [where for where, h in folded.items() if h == 0]
    if blind:
        errors.append(f"test setup: the lane without a neighbour has h = 0 at the {', '.join(blind)}, so the edge check is blind")

    dut._log.info(
        f"RESULT tap_resets ADC reset of channel {channel}: GEAR_TAP 1 at CAL_WINDOWS {geared}, CAL_WINDOWS {windows_before} to {windows_during} in reset, "
        f"GEAR_TAP {gears}, h at the stop and restart {folded}, TAP_ACTIVE {signed_taps([before[f'TAP_ACTIVE[{channel}][{k}]'] for k in range(LANES)])}"
    )
    assert not errors, "\n".join(errors[:20])


async def reset_in_the_loop(bench):
    """A few windows of the loop, then a core reset in mid-traffic. Returns the first cycle after it."""
    await bench.start(reversals=NO_CONVERGENCE)
    await bench.write_taps(MANUAL_TAPS)
    await bench.bench.commit(FAST_LOOP)
    await bench.run(3)
    await bench.env.cycles(int(bench.env.rng.integers(100, 900)))
    await bench.env.reset_core(8)
    zero = bench.env.cycle()
    bench.bench.windows = 0
    return zero


def step_errors(label, start, taps, clamp):
    """Taps after one step of gear 0 from start, held within clamp."""
    errors = []
    moved = [b - a for a, b in zip(start, taps)]
    if any(abs(m) not in (0, FIRST_STEP) for m in moved):
        errors.append(f"{label}: TAP_ACTIVE {start} then {taps}, moves {moved}, expected 0 or +-{FIRST_STEP} per tap")
    if max(map(abs, taps)) > clamp:
        errors.append(f"{label}: TAP_ACTIVE {taps} outside +-{clamp}")
    return errors


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_tap_enable_at_the_first_window_after_reset(dut):
    """After a core reset, ENABLE with TAP_EN clear for the first window start and set for the second: GEAR_TAP 0 meanwhile, and the loop then steps as from ENABLE."""
    bench = fast_bench(dut, 24)
    env, drive = bench.env, bench.drive
    errors = []
    try:
        await reset_in_the_loop(bench)
        await bench.bench.wait_stream()
        await bench.write_taps(MANUAL_TAPS)
        loads = len(drive.trim_loads)
        enable = await bench.bench.commit(cal_ctrl(quantities=CTRL_OFFSET_EN, tap=False))

        # The first window waits for the manual trim load and 256 cycles, then starts at a marker
        for _ in range(64):
            done = [r for r in drive.trim_loads[loads:] if r["release"] is not None]
            if len(done) == 2:
                break
            await env.cycles(16)
        if len(done) != 2:
            raise AssertionError(f"test setup: the manual trim load of the ENABLE commit in cycle {enable} did not complete")
        released = max(r["release"] for r in done)
        target = env.next_boundary(released + 256 + FRAME_CYCLES + 16)
        await env.until(target - 24)
        gear_clear = cal_status_fields(await env.read(cal(CAL_STATUS)))["gear_tap"]
        await env.write(cal(CAL_CTRL), FAST_LOOP)
        copy = await env.commit()
        await env.until(copy + 2)
        windows_at_copy = await env.read(cal(CAL_WINDOWS))

        await until_taps(bench, MANUAL_TAPS, 8, "after ENABLE")
        windows, taps = await until_step(bench, MANUAL_TAPS, 90, "after TAP_EN was set")
        gear = cal_status_fields(await env.read(cal(CAL_STATUS)))["gear_tap"]
        tap_range = await bench.tap_range()
    finally:
        bench.stop()

    if copy != target:
        errors.append(f"test setup: the commit that sets TAP_EN copied in cycle {copy}, not {target}")
    if windows_at_copy:
        errors.append(f"test setup: CAL_WINDOWS {windows_at_copy} as TAP_EN was set, so the first window was already counted")
    if gear_clear:
        errors.append(f"CAL_STATUS.GEAR_TAP {gear_clear} with TAP_EN clear, expected 0")
    if windows < FIRST_NUMERATOR_WINDOW:
        errors.append(f"TAP_ACTIVE stepped at CAL_WINDOWS {windows}, before the first numerator in window {FIRST_NUMERATOR_WINDOW}")
    errors += step_errors("first step", MANUAL_TAPS, taps, 512)
    if tap_range:
        errors.append("CAL_IRQ_TAP_RANGE raised with taps far inside CLAMP")
    dut._log.info(
        f"RESULT tap_resets TAP_EN clear then set at the first window: trims released in cycle {released}, TAP_EN copied in cycle {copy}, "
        f"first step at CAL_WINDOWS {windows} to {taps}, GEAR_TAP {gear}"
    )
    assert not errors, "\n".join(errors)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_tap_ctrl_on_the_boundary_after_reset(dut):
    """CAL_TAP_CTRL written in the copy cycle of a commit at the first frame boundary after a core reset: not copied, so the loop steps under CLAMP 512 until another commit takes it."""
    bench = fast_bench(dut, 25)
    env = bench.env
    clamp = 2
    errors = []
    try:
        zero = await reset_in_the_loop(bench)
        await bench.write_taps(WIDE_TAPS)
        await env.write(cal(CAL_CTRL), FAST_LOOP)
        response = await env.command(rm.CMD_COMMIT)
        copy = env.next_boundary(response.cycle)
        pending = await env.read(rm.REG_STATUS) & 1
        await env.write_in(copy, cal(CAL_TAP_CTRL), tap_ctrl(clamp=clamp))
        shadow = await env.read(cal(CAL_TAP_CTRL))
        pending_after = await env.read(rm.REG_STATUS) & 1
        done = await env.read(rm.REG_IRQ_STATUS) >> rm.IRQ_COMMIT_DONE & 1

        # The loop steps under the copied CLAMP
        await until_taps(bench, WIDE_TAPS, 8, "after ENABLE")
        windows, taps = await until_step(bench, WIDE_TAPS, 90, "with CLAMP 512")
        range_first = await bench.tap_range()

        # Another commit takes the shadow, and the next step pulls every tap in. The sets are in
        # TRACK by now, where the tracking gap and a window's processing, the rule engine's
        # included, take longer than the default stall limit.
        await env.write(rm.REG_CAL_IRQ_STATUS, 1 << (8 * GROUP + CAL_IRQ_TAP_RANGE))
        await bench.bench.commit(FAST_LOOP)
        pulled = None
        for count in range(bench.bench.windows + 1, bench.bench.windows + 41):
            await bench.run(count, stall_limit=3 * TRACK_GAP)
            if max(map(abs, bench.tap_reads[-1][2])) <= clamp:
                pulled = count
                break
        last = bench.tap_reads[-1][2]
        range_second = await bench.tap_range()
    finally:
        bench.stop()

    if copy != zero + FRAME_CYCLES or not pending:
        errors.append(f"test setup: commit pending {pending}, copy due in cycle {copy - zero} after the reset, expected {FRAME_CYCLES}")
    if shadow != tap_ctrl(clamp=clamp):
        errors.append(f"CAL_TAP_CTRL shadow reads 0x{shadow:08X} after a write in the copy cycle, expected 0x{tap_ctrl(clamp=clamp):08X}")
    if pending_after or not done:
        errors.append(f"COMMIT_PENDING {pending_after} and COMMIT_DONE {done} after the copy cycle, expected 0 and 1")
    errors += step_errors("first step after the commit at the boundary", WIDE_TAPS, taps, 512)
    if range_first:
        errors.append(f"CAL_IRQ_TAP_RANGE raised by the first step to {taps}, so the CLAMP written in the copy cycle was taken by that copy")
    if pulled is None:
        errors.append(f"TAP_ACTIVE {last} 40 windows after a second commit of CLAMP {clamp}")
    if not range_second:
        errors.append(f"CAL_IRQ_TAP_RANGE not raised when CLAMP {clamp} pulled in the taps {taps}")
    dut._log.info(
        f"RESULT tap_resets CAL_TAP_CTRL in the copy cycle after reset: first step at CAL_WINDOWS {windows} to {taps}, "
        f"TAP_RANGE {range_first}; after the second commit {last} at CAL_WINDOWS {pulled}, TAP_RANGE {range_second}"
    )
    assert not errors, "\n".join(errors)
