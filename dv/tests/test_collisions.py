"""Collisions and resets at the top level that the other suites leave unchecked."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from harness.analog_drive import AnalogDrive, CalBench, cal_ctrl, tone_channels
from harness.env import Env
from model import align_model as am
from model import cal_model as cm
from model import rsl_model as rm
from test_cal_windows import FIRST_WINDOW_LIMIT, TONE, IrqWatch

BUILDS = ("small", "large")
TIMEOUT = 600

ALIGN_SEARCH = 1
ALIGN_DIVRESET = 2
ALIGN_ERROR = 7
CAUSE_NONE = 0
CAUSE_CONFIG = 1
CAUSE_SEARCH_TIMEOUT = 2
CAUSE_ACK_TIMEOUT = 3
MODE_ONE_SHOT = 2
CAL_TRIM_CTRL = 0x20
CAL_IRQ_TRIM_TIMEOUT = 4

# Alignment timing, in cycles after the command cycle t
SEARCH_COUNT_START = 4
ONE_SHOT_REQUEST_MIN = 13
CHECK_FAILED_ERROR = 12

# irq rises two cycles after the first ERROR cycle: one to set IRQ_STATUS, one for irq
IRQ_AFTER_ERROR = 2

# trim_load falls three cycles after the cycle in which trim_ack rises
LOAD_FALL_AFTER_ACK = 3

# div_reset_req rises at the second clock edge after the one that first samples div_reset_ack low
REQUEST_AFTER_ACK_LOW = 2

# A trim timeout reads set in CAL_IRQ_STATUS one cycle after trim_load is first low (f + 1), and a
# second one 16T cycles later. irq follows one cycle after the status bit.
TIMEOUT_STATUS_AFTER_FALL = 1
IRQ_AFTER_STATUS = 1

CAL_STATUS_SET_RUNNING = 0x3 << 16
STATUS_CH_RUNNING = 0xF << 16


class PortLog:
    """Output and handshake levels in every core cycle, sampled after the clock edge."""

    def __init__(self, env):
        self.env = env
        self.rows = {}

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.rows[self.env.cycle()] = dict(
                req=int(dut.div_reset_req.value),
                load=int(dut.trim_load.value),
                ack=int(dut.trim_ack.value),
                code=int(dut.trim_code.value),
                irq=int(dut.irq.value),
            )

    def level(self, cycle, name, bit=None):
        value = self.rows[cycle][name]
        return value if bit is None else (value >> bit) & 1

    def rises(self, name, first, last, bit=None):
        return [c for c in range(first, last + 1) if c - 1 in self.rows and c in self.rows and self.level(c, name, bit) and not self.level(c - 1, name, bit)]

    def falls(self, name, first, last, bit=None):
        return [c for c in range(first, last + 1) if c - 1 in self.rows and c in self.rows and not self.level(c, name, bit) and self.level(c - 1, name, bit)]

    def lanes(self, cycle, channel):
        lanes = self.env.num_lanes
        code = self.rows[cycle]["code"]
        return [(code >> (8 * (lanes * channel + k))) & 0xFF for k in range(lanes)]


async def start_top(dut, seed):
    """The top level out of reset with the ADC words flowing. Returns the bench, its port log and an empty error list."""
    env = Env(dut, seed=seed)
    await env.start(adc_released=True)
    log = PortLog(env)
    cocotb.start_soon(log.run())
    return env, log, []


def trim_set(env, base):
    return {(c, k): (base + 8 * c + 3 * k) & 0xFF for c in range(env.num_ch) for k in range(env.num_lanes)}


async def write_trims(env, codes):
    for (c, k), code in codes.items():
        await env.write(rm.coef_addr(rm.REG_TRIM, c, k), code)


async def manual_load(env, base):
    """Manual trims from trim_set and a commit. Returns the codes, the copy cycle and the boundary in which trim_load rises."""
    codes = trim_set(env, base)
    await write_trims(env, codes)
    copy = await safe_commit(env)
    return codes, copy, env.next_boundary(copy + 2)


async def align_state(env):
    value = await env.read(rm.REG_ALIGN_STATUS)
    return value & 0xF, (value >> 4) & 0xF


async def read_trim_active(env, channel):
    return [(await env.read(rm.coef_addr(rm.REG_TRIM_ACTIVE, channel, k))) & 0xFF for k in range(env.num_lanes)]


async def safe_commit(env, margin=12):
    """CMD.COMMIT well clear of the boundary that copies it. Returns the copy cycle."""
    now = env.cycle()
    boundary = env.next_boundary(now + 2)
    if boundary - now < margin:
        await env.until(boundary + 1)
    return await env.commit()


def trim_timeout_bits(env):
    """CAL_IRQ_TRIM_TIMEOUT of every group."""
    return sum(1 << (8 * g + CAL_IRQ_TRIM_TIMEOUT) for g in range(env.num_groups))


async def set_ack_timeout(env, units, timeout_bits):
    """ACK_TIMEOUT = units in every group, applied by a commit whose manual load the DAC model answers, then only the timeout interrupts enabled and clear."""
    for g in range(env.num_groups):
        await env.write(rm.REG_CAL + rm.CAL_STRIDE * g + CAL_TRIM_CTRL, (units << 24) | (0xFF << 16) | rm.TRIM_CENTER)
    copy = await safe_commit(env)
    await env.until(env.next_boundary(copy + 2) + 30)
    await env.write(rm.REG_CAL_IRQ_ENABLE, timeout_bits)
    await env.write(rm.REG_CAL_IRQ_STATUS, 0xFFFFFFFF)


def check_load(log, channel, rise, codes, errors, label):
    """Codes on the bus a cycle ahead of the rise and unchanged until the load falls."""
    falls = [c for c in log.falls("load", rise + 1, max(log.rows), channel)]
    if not falls:
        errors.append(f"{label}: trim_load[{channel}] rising in cycle {rise} never fell")
        return None
    for cycle in range(rise - 1, falls[0]):
        if log.lanes(cycle, channel) != codes:
            errors.append(f"{label}: trim_code[{channel}] {log.lanes(cycle, channel)} in cycle {cycle} of a load rising in {rise}, expected {codes}")
            break
    return falls[0]


async def reset_mid_cycle(env, cycles, errors):
    """Core reset asserted a quarter cycle after a clock edge, with the outputs checked from that moment on."""
    dut = env.dut
    await RisingEdge(dut.clk)
    await Timer(env.period // 4, "ps")
    before = int(dut.m_axis_tvalid.value)
    dut.rst_n.value = 0
    first = env.cycle()
    await Timer(1, "ps")
    after = int(dut.m_axis_tvalid.value)
    if not before:
        errors.append("test setup: TVALID low on every channel when the core reset was asserted")
    if after:
        errors.append(f"TVALID 0b{after:b} after rst_n fell in cycle {env.local(first)}, before the next clock edge")
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("m_axis_tvalid", "div_reset_req", "trim_load", "pready"):
            value = int(getattr(dut, name).value)
            if value:
                errors.append(f"{name} 0b{value:b} in cycle {env.local(env.cycle())} of the core reset")
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    env.zero = env.frame_origin = env.cycle()
    env.frame_len = rm.DEFAULT_FRAME
    env.reset_windows.append((first + 1, env.zero))
    return first


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_core_reset_in_handshakes(dut):
    """Core reset with a divider reset request and a trim load on the ports, a commit pending and events counted."""
    env, log, errors = await start_top(dut, 61)
    lanes, last_channel = env.num_lanes, env.num_ch - 1

    # A first manual load that the DAC acknowledges, with a one-frame skew window and a coefficient
    await env.write(rm.REG_SKEW_CTRL, 1 | (16 << 16))
    await env.write(rm.coef_addr(rm.REG_COEF, 0, 0), rm.coef_word(-77, 17000))
    first, copy, load = await manual_load(env, 100)
    await env.until(load + 24)
    for c in range(env.num_ch):
        if await read_trim_active(env, c) != [first[c, k] for k in range(lanes)]:
            errors.append(f"test setup: first manual load not taken on channel {c}")

    # Drops on the last channel, then a load that the DAC never acknowledges
    env.monitor.set_ready(last_channel, 0.0)
    await env.cycles(20)
    env.monitor.set_ready(last_channel, 1.0)
    env.trim_ack_delay = 10**7

    # Channel 0 alone takes part in the alignment, so the last channel keeps streaming through it
    await env.align_stop(rm.DEFAULT_FRAME, rm.DEFAULT_MFRAME, ch_enable=0b01)
    await env.cycles(40)
    ctrl = await env.read(rm.REG_ALIGN_CTRL)
    await env.write(rm.REG_ALIGN_CTRL, (ctrl & ~0x30) | (MODE_ONE_SHOT << 4))
    _, copy, load = await manual_load(env, 40)

    # One-shot ALIGN_START raises div_reset_req well before the load, and no acknowledge comes
    await env.until(load - 120)
    await env.write(rm.REG_CMD, rm.CMD_ALIGN_START)
    await env.until(load - 60)
    before = {
        "ALIGN_STATUS": await env.read(rm.REG_ALIGN_STATUS),
        "SYSREF_STATUS": await env.read(rm.REG_SYSREF_STATUS),
        "IRQ_STATUS": await env.read(rm.REG_IRQ_STATUS),
        "CH_IRQ_STATUS": await env.read(rm.REG_CH_IRQ_STATUS),
        "DROP_COUNT": await env.read(rm.REG_DROP_COUNT + 4 * last_channel),
        "SKEW_STAT": await env.read(rm.REG_SKEW_STAT + 4 * last_channel),
        "COEF_ACTIVE": await env.read(rm.REG_COEF_ACTIVE),
    }
    dut._log.info("before the core reset: " + ", ".join(f"{name} 0x{value:08X}" for name, value in before.items()))
    if before["ALIGN_STATUS"] & 0xF != ALIGN_DIVRESET or not before["DROP_COUNT"] or not before["SKEW_STAT"]:
        errors.append("test setup: DIVRESET, a drop count and a skew sample were not all reached before the core reset")
    await env.until(load + 1)
    if log.level(load, "load") != (1 << env.num_ch) - 1 or not log.level(load, "req"):
        errors.append(f"test setup: trim_load 0b{log.level(load, 'load'):b} and div_reset_req {log.level(load, 'req')} in the load cycle, expected both high")
    await env.write(rm.REG_CMD, rm.CMD_COMMIT)
    status = await env.read(rm.REG_STATUS)
    if not status & 1:
        errors.append("test setup: no commit pending at the core reset")

    # Core reset while both requests are up
    start = await reset_mid_cycle(env, 8, errors)
    zero = env.zero

    # Every status, counter and active register is back at its reset value
    regs = rm.register_map(env.num_ch, env.num_lanes, env.pair_en)
    stats = []
    for c in range(env.num_ch):
        response = await env.apb.read(rm.REG_SKEW_STAT + 4 * c)
        stats.append((c, response.data, response.cycle - 1))
    for reg in regs:
        if reg.addr in [rm.REG_SKEW_STAT + 4 * c for c in range(env.num_ch)] or reg.reset is None and reg.name != "STATUS":
            continue
        value = await env.read(reg.addr)
        if reg.name == "STATUS":
            value &= ~STATUS_CH_RUNNING
            expected = 0
        else:
            expected = reg.reset
        if reg.name.startswith("CAL_STATUS"):
            value &= ~CAL_STATUS_SET_RUNNING
        if value != expected:
            errors.append(f"{reg.name} 0x{value:08X} after a core reset in mid-handshake, expected 0x{expected:08X}")
    for c, value, first_access in stats:
        beats = env.monitor.valid_cycles(c, zero)
        if not beats or first_access > beats[0] - am.POP_TO_PORT:
            errors.append(f"test setup: SKEW_STAT[{c}] read in cycle {first_access - zero} after the reset, not ahead of the first beat")
        elif value:
            errors.append(f"SKEW_STAT[{c}] 0x{value:08X} in cycle {first_access - zero} after the core reset, expected 0")

    for c in range(env.num_ch):
        if log.lanes(zero, c) != [rm.TRIM_CENTER] * lanes:
            errors.append(f"trim_code[{c}] {log.lanes(zero, c)} in the first cycle after the core reset, expected 128 on every lane")

    # Nothing rises again on its own
    await env.cycles(20)
    now = env.cycle()
    for name in ("req", "load"):
        high = [c for c in range(zero, now) if log.level(c, name)]
        if high:
            errors.append(f"{'div_reset_req' if name == 'req' else 'trim_load'} high in cycle {high[0] - zero} after the core reset")

    # The acknowledge of the load that the reset cut short comes late and holds the next load of channel 0
    dut.trim_ack.value = 0b01
    acked_at = env.cycle()
    third, copy, first_load = await manual_load(env, 180)
    release = first_load + 100
    await env.until(release)
    dut.trim_ack.value = 0
    expected_rise = env.next_boundary(release)
    await env.until(expected_rise + 2)
    rises = log.rises("load", acked_at, expected_rise + 1, 0)
    if rises != [expected_rise]:
        errors.append(f"trim_load[0] rose in cycles {[c - zero for c in rises]} after the reset, expected {expected_rise - zero}, the first boundary after trim_ack[0] fell in {release - zero}")
    other = log.rises("load", acked_at, expected_rise + 1, 1)
    if len(other) != 1 or other[0] not in (first_load, expected_rise):
        errors.append(f"trim_load[1] rose in cycles {[c - zero for c in other]} after the reset, expected one rise on boundary {first_load - zero} or {expected_rise - zero}")

    # Channel 0 acknowledges five cycles after the rise, so the load falls three cycles after that
    rise = expected_rise
    await env.until(rise + 5)
    await Timer(313, "ps")
    dut.trim_ack.value = 0b01
    await env.until(rise + 7)
    response = await env.apb.read(rm.coef_addr(rm.REG_TRIM_ACTIVE, 0, 0))
    if response.cycle - 1 != rise + 8:
        errors.append(f"test setup: TRIM_ACTIVE read in cycle {response.cycle - 1 - rise} of the load, not 8")
    elif response.data != third[0, 0]:
        errors.append(f"TRIM_ACTIVE[0][0] {response.data} in cycle n+8 of a load acknowledged in n+5, expected {third[0, 0]}")
    dut.trim_ack.value = 0
    fall = check_load(log, 0, rise, [third[0, k] for k in range(lanes)], errors, "load after the reset")
    if fall is not None and fall != rise + 5 + LOAD_FALL_AFTER_ACK:
        errors.append(f"trim_load[0] high in cycles n to n+{fall - rise - 1} with trim_ack[0] rising in n+5, expected n to n+7")
    if any(log.level(c, "load", 0) and log.level(c, "ack", 0) and not log.level(c - 1, "load", 0) for c in range(acked_at, env.cycle())):
        errors.append("trim_load[0] rose with trim_ack[0] high")
    dut._log.info(f"core reset in cycle {start}, channel 0 reloaded in cycle {rise - zero} after it")
    assert not errors, "\n".join(errors[:30])


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_w1c_meets_event(dut):
    """A W1C write in the cycle its event fires leaves the bit set, one cycle later it clears it."""
    env, log, errors = await start_top(dut, 62)
    channel = env.num_ch - 1
    bit = 1 << (8 * channel + rm.CH_IRQ_DROP)
    await env.write(rm.REG_CH_IRQ_ENABLE, bit)
    await env.cycles(150)

    # One drop, with the W1C completing one cycle after the drop cycle (the event fires) or two (it shows)
    for delay, stays in ((1, True), (2, False)):
        await env.write(rm.REG_CH_IRQ_STATUS, 0xFFFFFFFF)
        await env.write(rm.REG_DROP_COUNT + 4 * channel, 0)
        drop = env.cycle() + 20
        env.monitor.set_ready(channel, lambda cycle, drop=drop: cycle != drop)
        await env.write_in(drop + delay, rm.REG_CH_IRQ_STATUS, bit)
        await env.cycles(6)
        drops = [c for c in env.monitor.valid_cycles(channel, drop - 4, drop + 4) if not env.monitor.tready(channel, c)]
        if drops != [drop]:
            errors.append(f"test setup: TREADY low in cycles {drops} with TVALID high, expected {drop} only")
            continue
        status = (await env.read(rm.REG_CH_IRQ_STATUS) >> (8 * channel + rm.CH_IRQ_DROP)) & 1
        count = await env.read(rm.REG_DROP_COUNT + 4 * channel)
        if status != int(stays):
            errors.append(f"CH_IRQ_DROP {status} after a W1C completing {delay} cycle(s) after the drop cycle, expected {int(stays)}")
        if count != 1:
            errors.append(f"DROP_COUNT[{channel}] {count} after one drop, expected 1")
        irq = [log.level(c, "irq") for c in range(drop + 2, drop + 6)]
        expected = [0, 1, 1, 1] if stays else [0, 1, 0, 0]
        if irq != expected:
            errors.append(f"irq {irq} in cycles d+2 to d+5 of a drop in d with a W1C in d+{delay}, expected {expected}")
        env.monitor.set_ready(channel, 1.0)

    # IRQ_CONFIG_ERROR of an ALIGN_STOP with F < 2L is set from t + 2
    await env.write(rm.REG_CH_IRQ_ENABLE, 0)
    await env.write(rm.REG_FRAME_LEN, 2 * env.num_lanes - 2)
    config = 1 << rm.IRQ_CONFIG_ERROR
    for delay, stays in ((1, True), (2, False)):
        await env.write(rm.REG_IRQ_STATUS, 0x1FF)
        await env.cycles(4)
        command = await env.write(rm.REG_CMD, rm.CMD_ALIGN_STOP)
        t = command.cycle + 1
        if delay == 1:
            clear = await env.write(rm.REG_IRQ_STATUS, config)
        else:
            clear = await env.write_in(t + delay, rm.REG_IRQ_STATUS, config)
        if clear.cycle != t + delay:
            errors.append(f"test setup: W1C completed in t+{clear.cycle - t}, not t+{delay}")
            continue
        await env.cycles(3)
        status = (await env.read(rm.REG_IRQ_STATUS) >> rm.IRQ_CONFIG_ERROR) & 1
        if status != int(stays):
            errors.append(f"IRQ_CONFIG_ERROR {status} after a W1C completing in t+{delay} of an ALIGN_STOP with F < 2L, expected {int(stays)}")
    if (await env.read(rm.REG_ALIGN_STATUS)) & 0xF:
        errors.append("ALIGN_STOP with F < 2L did not leave the FSM in IDLE")
    assert not errors, "\n".join(errors)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_align_start_restarts(dut):
    """ALIGN_START while an alignment runs restarts it, with the search and acknowledge timeouts counted from the new command."""
    env, log, errors = await start_top(dut, 63)
    lanes = env.num_lanes
    # P/L stays at 256 cycles on both builds, so the restart at t1 + 300 falls well inside the first timeout
    period = 256 * lanes
    timeout = 2
    search_cycles = SEARCH_COUNT_START + timeout * period // lanes
    await env.write(rm.REG_MFRAME_LEN, period - 1)
    await env.write(rm.REG_SEARCH_TIMEOUT, timeout)
    await env.write(rm.REG_IRQ_ENABLE, (1 << rm.IRQ_ALIGN_ERROR) | (1 << rm.IRQ_CONFIG_ERROR))

    async def command(bits):
        response = await env.write(rm.REG_CMD, bits)
        return response.cycle + 1

    def irq_rises(first, last):
        return log.rises("irq", first, last)

    # SEARCH without SYSREF, restarted 300 cycles in: the timeout counts from the second command
    t1 = await command(rm.CMD_ALIGN_START)
    await env.until(t1 + 300)
    t2 = await command(rm.CMD_ALIGN_START)
    await env.until(t1 + search_cycles + 20)
    state = await align_state(env)
    if state != (ALIGN_SEARCH, CAUSE_NONE):
        errors.append(f"STATE, CAUSE {state} {t1 + search_cycles + 20 - t2} cycles after an ALIGN_START in SEARCH, expected SEARCH and NONE")
    expected = t2 + search_cycles + IRQ_AFTER_ERROR
    await env.until(expected + 8)
    rises = irq_rises(t1, expected + 7)
    if rises != [expected]:
        errors.append(f"search timeout after ALIGN_START in SEARCH: irq rose in t2+{[c - t2 for c in rises]}, expected t2+{expected - t2}")
    state = await align_state(env)
    if state != (ALIGN_ERROR, CAUSE_SEARCH_TIMEOUT):
        errors.append(f"STATE, CAUSE {state} after the search timeout, expected ERROR and SEARCH_TIMEOUT")

    # ALIGN_START in ERROR clears CAUSE and searches again
    await env.write(rm.REG_IRQ_STATUS, 0x1FF)
    t3 = await command(rm.CMD_ALIGN_START)
    await env.cycles(3)
    state = await align_state(env)
    if state != (ALIGN_SEARCH, CAUSE_NONE):
        errors.append(f"STATE, CAUSE {state} after ALIGN_START in ERROR, expected SEARCH and NONE")
    expected = t3 + search_cycles + IRQ_AFTER_ERROR
    await env.until(expected + 8)
    rises = irq_rises(t3, expected + 7)
    if rises != [expected]:
        errors.append(f"search timeout after ALIGN_START in ERROR: irq rose in t3+{[c - t3 for c in rises]}, expected t3+{expected - t3}")

    # One-shot without an acknowledge: ALIGN_START with the request up restarts the acknowledge timer
    await command(rm.CMD_ALIGN_STOP)
    ack_units = 8
    ctrl = await env.read(rm.REG_ALIGN_CTRL)
    await env.write(rm.REG_ALIGN_CTRL, (ctrl & ~0x30) | (MODE_ONE_SHOT << 4))
    await env.write(rm.REG_SETTLE, 16 | (ack_units << 16))
    await env.cycles(8)
    await env.write(rm.REG_IRQ_STATUS, 0x1FF)
    t4 = await command(rm.CMD_ALIGN_START)
    await env.until(t4 + 60)
    rises = log.rises("req", t4, t4 + 59)
    if len(rises) != 1 or rises[0] < t4 + ONE_SHOT_REQUEST_MIN:
        errors.append(f"one-shot ALIGN_START: div_reset_req rose in t+{[c - t4 for c in rises]}, expected once from t+{ONE_SHOT_REQUEST_MIN} on")
    t5 = await command(rm.CMD_ALIGN_START)
    await env.until(t5 + 40)
    if not log.level(t5 + 39, "req"):
        errors.append("div_reset_req low 39 cycles after a one-shot ALIGN_START that restarted DIVRESET")
    state = await align_state(env)
    if state != (ALIGN_DIVRESET, CAUSE_NONE):
        errors.append(f"STATE, CAUSE {state} after a one-shot ALIGN_START in DIVRESET, expected DIVRESET and NONE")
    expected = t5 + 1 + 16 * ack_units + IRQ_AFTER_ERROR
    await env.until(expected + 8)
    rises = irq_rises(t4, expected + 7)
    if rises != [expected]:
        errors.append(f"acknowledge timeout after ALIGN_START in DIVRESET: irq rose in t5+{[c - t5 for c in rises]}, expected t5+{expected - t5}")
    state = await align_state(env)
    if state != (ALIGN_ERROR, CAUSE_ACK_TIMEOUT) or log.level(env.cycle() - 1, "req"):
        errors.append(f"STATE, CAUSE {state} and div_reset_req {log.level(env.cycle() - 1, 'req')} after the acknowledge timeout, expected ERROR, ACK_TIMEOUT and low")

    # A restart with an illegal F while the request is up ends in ERROR with cause CONFIG and drops the request
    await command(rm.CMD_ALIGN_STOP)
    await env.write(rm.REG_IRQ_STATUS, 0x1FF)
    t6 = await command(rm.CMD_ALIGN_START)
    await env.until(t6 + 40)
    await env.write(rm.REG_FRAME_LEN, 2 * lanes - 2)
    if not log.level(env.cycle() - 1, "req"):
        errors.append("test setup: one-shot request not up before the illegal restart")
    t7 = await command(rm.CMD_ALIGN_START)
    expected = t7 + CHECK_FAILED_ERROR + IRQ_AFTER_ERROR
    await env.until(expected + 40)
    rises = irq_rises(t7, expected + 39)
    if rises != [expected]:
        errors.append(f"failed check after ALIGN_START in DIVRESET: irq rose in t7+{[c - t7 for c in rises]}, expected t7+{expected - t7}")
    high = [c - t7 for c in range(t7 + 2, expected + 40) if log.level(c, "req")]
    if high:
        errors.append(f"div_reset_req high in cycles t7+{high[0]} to t7+{high[-1]} after ALIGN_START with F < 2L, expected low from t7+2")
    state = await align_state(env)
    if state != (ALIGN_ERROR, CAUSE_CONFIG):
        errors.append(f"STATE, CAUSE {state} after ALIGN_START with F < 2L, expected ERROR and CONFIG")
    assert not errors, "\n".join(errors)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_trim_load_meets_align_stop(dut):
    """An ALIGN_STOP restart between a commit and its trim load, and one while a load is on the bus."""
    env, log, errors = await start_top(dut, 64)
    lanes = env.num_lanes
    frames = ((16 * lanes, 64 * lanes), (5 * lanes, 40 * lanes))
    await env.align_stop(*frames[0])
    await env.cycles(40)

    # The restart boundary lies between the copy and the load. It is not announced, so the load
    # rises at the next boundary of the new grid.
    await env.write(rm.REG_FRAME_LEN, frames[1][0] - 1)
    await env.write(rm.REG_MFRAME_LEN, frames[1][1] - 1)
    codes, copy, old_grid = await manual_load(env, 60)
    stop = await env.write_in(copy + 6, rm.REG_CMD, rm.CMD_ALIGN_STOP)
    env.frame_origin, env.frame_len = stop.cycle + 2, frames[1][0]
    expected = env.next_boundary(env.frame_origin)
    await env.until(expected + 40)
    for c in range(env.num_ch):
        rises = log.rises("load", copy, expected + 39, c)
        if rises != [expected]:
            errors.append(
                f"trim_load[{c}] rose in copy+{[r - copy for r in rises]}, expected copy+{expected - copy}, the first boundary after the "
                f"ALIGN_STOP restart in copy+{env.frame_origin - copy} (the old grid had copy+{old_grid - copy})"
            )
            continue
        check_load(log, c, expected, [codes[c, k] for k in range(lanes)], errors, "load after a restart")
        if await read_trim_active(env, c) != [codes[c, k] for k in range(lanes)]:
            errors.append(f"TRIM_ACTIVE[{c}] does not hold the codes of the load after the restart")

    # A load on the bus when ALIGN_STOP restarts the timebase completes its handshake unchanged
    ack_cycles = 30
    env.trim_ack_delay = ack_cycles
    await env.write(rm.REG_FRAME_LEN, frames[0][0] - 1)
    await env.write(rm.REG_MFRAME_LEN, frames[0][1] - 1)
    codes, copy, rise = await manual_load(env, 200)
    stop = await env.write_in(rise + 10, rm.REG_CMD, rm.CMD_ALIGN_STOP)
    env.frame_origin, env.frame_len = stop.cycle + 2, frames[0][0]
    await env.until(rise + ack_cycles + 60)
    for c in range(env.num_ch):
        rises = log.rises("load", copy, rise + 1, c)
        if rises != [rise]:
            errors.append(f"test setup: trim_load[{c}] rose in copy+{[r - copy for r in rises]}, expected copy+{rise - copy}")
            continue
        fall = check_load(log, c, rise, [codes[c, k] for k in range(lanes)], errors, "load across ALIGN_STOP")
        if fall is not None and fall != rise + ack_cycles + LOAD_FALL_AFTER_ACK:
            errors.append(f"trim_load[{c}] fell in n+{fall - rise} with the ALIGN_STOP in n+10 and trim_ack rising in n+{ack_cycles}, expected n+{ack_cycles + LOAD_FALL_AFTER_ACK}")
        if await read_trim_active(env, c) != [codes[c, k] for k in range(lanes)]:
            errors.append(f"TRIM_ACTIVE[{c}] does not hold the codes of the load that crossed the ALIGN_STOP")
    assert not errors, "\n".join(errors)


def drive_sysref(env, word):
    env.dut.sysref_phase.value = word
    env.dut.sysref_early.value = word
    env.dut.sysref_late.value = word


async def sysref_pulse(env, cycle, lane, high_cycles=4):
    """A clean SYSREF pulse rising at the given lane of the given word cycle."""
    lanes = env.num_lanes
    await env.until(cycle)
    drive_sysref(env, ((1 << lanes) - 1) & ~((1 << lane) - 1))
    await env.until(cycle + 1)
    drive_sysref(env, (1 << lanes) - 1)
    await env.until(cycle + high_cycles)
    drive_sysref(env, 0)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_search_timeout_meets_last_edge(dut):
    """The search timeout and the N-th correct edge take effect in one cycle, and one cycle apart."""
    env, log, errors = await start_top(dut, 65)
    lanes = env.num_lanes
    period = 64 * lanes
    timeout = 2
    error_cycle = SEARCH_COUNT_START + timeout * period // lanes
    await env.write(rm.REG_FRAME_LEN, period // 4 - 1)
    await env.write(rm.REG_MFRAME_LEN, period - 1)
    await env.write(rm.REG_SEARCH_TIMEOUT, timeout)
    await env.write(rm.REG_IRQ_ENABLE, 1 << rm.IRQ_ALIGN_ERROR)
    await env.cycles(40)

    # The N-th edge (N = 2) ends SEARCH from w + 7, which is t + 132 when lead is 0
    for lead, state, cause in ((0, ALIGN_ERROR, CAUSE_SEARCH_TIMEOUT), (1, ALIGN_DIVRESET, CAUSE_NONE)):
        label = f"second edge deciding {lead} cycle(s) ahead of the timeout"
        await env.write(rm.REG_IRQ_STATUS, 0x1FF)
        response = await env.write(rm.REG_CMD, rm.CMD_ALIGN_START)
        t = response.cycle + 1
        second = t + error_cycle - 7 - lead
        first = second - period // lanes
        lane = 1
        await sysref_pulse(env, first, lane)
        await sysref_pulse(env, second, lane)
        await env.until(t + error_cycle + 40)
        got = await align_state(env)
        if got != (state, cause):
            errors.append(f"{label}: STATE, CAUSE {got}, expected {(state, cause)}")
        rises = log.rises("irq", t, env.cycle() - 1)
        expected = [t + error_cycle + IRQ_AFTER_ERROR] if state == ALIGN_ERROR else []
        if rises != expected:
            errors.append(f"{label}: irq rose in t+{[c - t for c in rises]}, expected {[c - t for c in expected]}")
        if state == ALIGN_ERROR:
            high = [c - t for c in range(t, env.cycle()) if log.level(c, "req")]
            if high:
                errors.append(f"{label}: div_reset_req high in t+{high[0]} after the timeout won")
        else:
            # Sample e + P/2 lies P/(2L) cycles after the word of the second edge, on the same lane
            due = second + period // (2 * lanes) + 1
            rises = log.rises("req", t, env.cycle() - 1)
            if rises != [due]:
                errors.append(f"{label}: div_reset_req rose in t+{[c - t for c in rises]}, expected t+{due - t}")
        await env.write(rm.REG_CMD, rm.CMD_ALIGN_STOP)
        await env.cycles(20)
    assert not errors, "\n".join(errors)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_request_waits_for_stale_ack(dut):
    """A divider reset acknowledge still high from an earlier handshake holds back a one-shot request."""
    env, log, errors = await start_top(dut, 66)
    ack_units = 16
    ctrl = await env.read(rm.REG_ALIGN_CTRL)
    await env.write(rm.REG_ALIGN_CTRL, (ctrl & ~0x30) | (MODE_ONE_SHOT << 4))
    await env.write(rm.REG_SETTLE, 16 | (ack_units << 16))
    await env.write(rm.REG_IRQ_ENABLE, 1 << rm.IRQ_ALIGN_ERROR)
    await env.cycles(20)

    # The acknowledge is high before the command and falls well after t + 13
    dut.div_reset_ack.value = 1
    await env.cycles(10)
    response = await env.write(rm.REG_CMD, rm.CMD_ALIGN_START)
    t = response.cycle + 1
    release = t + 60
    await env.until(release)
    await Timer(313, "ps")
    dut.div_reset_ack.value = 0
    await env.until(release + 10)

    # The acknowledge falls inside cycle release, so the edge that starts release + 1 first samples it low
    expected = release + 1 + REQUEST_AFTER_ACK_LOW
    rises = log.rises("req", t, release + 9)
    if rises != [expected]:
        errors.append(f"div_reset_req rose in t+{[c - t for c in rises]} with div_reset_ack falling in t+{release - t}, expected once in t+{expected - t}")
    early = [c - t for c in range(t, release + 2) if log.level(c, "req")]
    if early:
        errors.append(f"div_reset_req high in t+{early[0]} while div_reset_ack was high")
    state = await align_state(env)
    if state != (ALIGN_DIVRESET, CAUSE_NONE):
        errors.append(f"STATE, CAUSE {state} after the delayed request, expected DIVRESET and NONE")

    # The acknowledge timer runs from the due cycle t + 1, not from the late rise
    expected = t + 1 + 16 * ack_units + IRQ_AFTER_ERROR
    await env.until(expected + 8)
    irq = log.rises("irq", t, expected + 7)
    if irq != [expected]:
        errors.append(f"acknowledge timeout after a delayed one-shot request: irq rose in t+{[c - t for c in irq]}, expected t+{expected - t}")
    state = await align_state(env)
    if state != (ALIGN_ERROR, CAUSE_ACK_TIMEOUT):
        errors.append(f"STATE, CAUSE {state} after the acknowledge timeout, expected ERROR and ACK_TIMEOUT")
    await env.write(rm.REG_CMD, rm.CMD_ALIGN_STOP)
    assert not errors, "\n".join(errors)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_trim_ack_outlasts_timeout(dut):
    """A trim acknowledge that comes after the load timed out and stays high raises TRIM_TIMEOUT again and holds the next load."""
    env, log, errors = await start_top(dut, 67)
    lanes = env.num_lanes
    units = 2
    window = 16 * units
    timeout_bits = trim_timeout_bits(env)
    channels = (1 << env.num_ch) - 1

    await set_ack_timeout(env, units, timeout_bits)

    # A load that no acknowledge answers is high in cycles n to n+16T-1, so f = n+16T
    env.trim_ack_delay = 10**7
    before = {c: await read_trim_active(env, c) for c in range(env.num_ch)}
    _, copy, rise = await manual_load(env, 70)
    fall = rise + window
    await env.until(fall + 4)
    for c in range(env.num_ch):
        if log.rises("load", rise, rise, c) != [rise]:
            errors.append(f"test setup: trim_load[{c}] did not rise in cycle {rise}")
            continue
        falls = log.falls("load", rise + 1, fall + 3, c)
        if falls != [fall]:
            errors.append(f"trim_load[{c}] fell in n+{[f - rise for f in falls]} without an acknowledge, expected n+{window}")
    first_irq = fall + TIMEOUT_STATUS_AFTER_FALL + IRQ_AFTER_STATUS
    if log.rises("irq", rise, fall + 3) != [first_irq]:
        errors.append(f"irq rose in f+{[c - fall for c in log.rises('irq', rise, fall + 3)]} for the first CAL_IRQ_TRIM_TIMEOUT, expected f+{first_irq - fall}")

    # The acknowledge comes late, inside the watch, and stays up until the next load is due
    await Timer(313, "ps")
    dut.trim_ack.value = channels
    await env.write_in(fall + 8, rm.REG_CAL_IRQ_STATUS, timeout_bits)
    second_irq = first_irq + window
    await env.until(fall + window + 24)
    rises = log.rises("irq", fall + 10, fall + window + 23)
    if rises != [second_irq]:
        errors.append(f"irq rose in f+{[c - fall for c in rises]} with trim_ack high from f+4, expected once in f+{second_irq - fall} for the second CAL_IRQ_TRIM_TIMEOUT")
    status = await env.read(rm.REG_CAL_IRQ_STATUS)
    if status & timeout_bits != timeout_bits:
        errors.append(f"CAL_IRQ_STATUS 0x{status:08X} without TRIM_TIMEOUT in every group with trim_ack high {window} cycles after the load fell")
    for c in range(env.num_ch):
        active = await read_trim_active(env, c)
        if active != before[c]:
            errors.append(f"TRIM_ACTIVE[{c}] {active} after a timed-out load and a late acknowledge, expected the old codes {before[c]}")

    # Cleared once, it stays clear while the acknowledge holds, and a new load waits for the fall
    cleared = (await env.write(rm.REG_CAL_IRQ_STATUS, timeout_bits)).cycle
    third, copy, held_over = await manual_load(env, 150)
    release = held_over + 40
    await env.until(release)
    await Timer(313, "ps")
    dut.trim_ack.value = 0
    env.trim_ack_delay = 5
    expected = env.next_boundary(release)
    if expected - release < 8:
        expected = env.next_boundary(expected)
    again = log.rises("irq", cleared + 2, release)
    if again:
        errors.append(f"irq rose again in cycle {again[0] - fall} after the load fell, with the same acknowledge still high")
    await env.until(expected + 30)
    for c in range(env.num_ch):
        rises = log.rises("load", held_over - 1, expected + 1, c)
        if rises != [expected]:
            errors.append(f"trim_load[{c}] rose in cycles {[r - release for r in rises]} relative to the trim_ack fall, expected {expected - release}, the first boundary after it (a boundary with trim_ack high lay at {held_over - release})")
            continue
        check_load(log, c, expected, [third[c, k] for k in range(lanes)], errors, "load after the late acknowledge")
        if await read_trim_active(env, c) != [third[c, k] for k in range(lanes)]:
            errors.append(f"TRIM_ACTIVE[{c}] does not hold the codes of the load after the late acknowledge")
    assert not errors, "\n".join(errors)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_trim_ack_stuck_after_load(dut):
    """A trim acknowledge that answers in time but stays high 16T cycles after the load fell raises TRIM_TIMEOUT."""
    env, log, errors = await start_top(dut, 68)
    units = 2
    window = 16 * units
    timeout_bits = trim_timeout_bits(env)
    channels = (1 << env.num_ch) - 1
    await set_ack_timeout(env, units, timeout_bits)

    # The DAC acknowledges in n+5 and never lowers the acknowledge
    env.trim_ack_delay = 10**7
    codes, copy, rise = await manual_load(env, 90)
    await env.until(rise + 5)
    await Timer(313, "ps")
    dut.trim_ack.value = channels
    fall = rise + 5 + LOAD_FALL_AFTER_ACK
    await env.until(fall + window + 24)
    for c in range(env.num_ch):
        falls = log.falls("load", rise + 1, fall + 1, c)
        if falls != [fall]:
            errors.append(f"test setup: trim_load[{c}] fell in n+{[f - rise for f in falls]}, expected n+{fall - rise}")
    for c in range(env.num_ch):
        if await read_trim_active(env, c) != [codes[c, k] for k in range(env.num_lanes)]:
            errors.append(f"TRIM_ACTIVE[{c}] does not hold the acknowledged codes")
    expected = fall + window + TIMEOUT_STATUS_AFTER_FALL + IRQ_AFTER_STATUS
    rises = log.rises("irq", rise, fall + window + 23)
    if rises != [expected]:
        errors.append(f"irq rose in f+{[c - fall for c in rises]} with trim_ack high from n+5 on, expected once in f+{expected - fall} for CAL_IRQ_TRIM_TIMEOUT")
    status = await env.read(rm.REG_CAL_IRQ_STATUS)
    if status & timeout_bits != timeout_bits:
        errors.append(f"CAL_IRQ_STATUS 0x{status:08X} without TRIM_TIMEOUT in every group with trim_ack still high {window} cycles after the load fell")
    dut.trim_ack.value = 0
    assert not errors, "\n".join(errors)


async def start_idle_bench(dut, seed):
    """Free-running rsl_top with an idle input on every channel of the build."""
    num_ch = len(dut.adc_rst_n)
    lanes = len(dut.adc_ovr) // num_ch
    channels = tone_channels(num_ch, lanes, TONE * 575e6 * lanes, seed, amplitude=0.0, offset_range=0.0)
    env = Env(dut, seed, analog=channels)
    drive = AnalogDrive(env, channels)
    await drive.start()
    bench = CalBench(env, drive)
    await bench.wait_stream()
    return env, drive, bench


async def idle_window_run(dut, w1c_after_enable=None):
    """From reset to the first window of an idle input, whose FREEZE_ON marks its count cycle n.

    Returns (irq rise, enable copy cycle, FREEZE_ON after the run), with an optional W1C of
    FREEZE_ON completing the given number of cycles after the copy cycle.
    """
    env, drive, bench = await start_idle_bench(dut, 5)
    try:
        bit = 1 << cm.IRQ_FREEZE_ON
        await env.write(rm.REG_CAL_IRQ_ENABLE, bit)
        watch = IrqWatch(env)
        task = cocotb.start_soon(watch.run())
        enabled = await bench.commit(cal_ctrl())
        if w1c_after_enable is not None:
            await env.write_in(enabled + w1c_after_enable, rm.REG_CAL_IRQ_STATUS, bit)
        while watch.rise is None or env.cycle() < watch.rise + 8:
            assert env.cycle() < enabled + FIRST_WINDOW_LIMIT, f"irq did not rise within {FIRST_WINDOW_LIMIT} cycles of the ENABLE commit"
            await env.cycles(16)
        task.cancel()
        status = (await env.read(rm.REG_CAL_IRQ_STATUS) >> cm.IRQ_FREEZE_ON) & 1
        return watch.rise, enabled, status
    finally:
        drive.stop()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_cal_w1c_meets_window(dut):
    """A W1C of CAL_IRQ_FREEZE_ON in the cycle the window's event fires leaves it set, one cycle later clears it."""
    errors = []

    # A first run finds n, the first cycle that shows the count, from irq rising in n + 1
    rise, enabled, _ = await idle_window_run(dut)
    shows = rise - 1 - enabled

    # The event fires in n - 1, one cycle before it shows, as a counter increments a cycle before it reads
    for offset, stays in ((-1, True), (0, False)):
        again, enabled, status = await idle_window_run(dut, shows + offset)
        if again - enabled != shows + 1:
            errors.append(f"test setup: irq rose {again - enabled} cycles after the ENABLE copy, {shows + 1} in the first run")
            continue
        if status != int(stays):
            errors.append(f"CAL_IRQ_FREEZE_ON {status} after a W1C completing in n{offset:+d} of the window counted in n, expected {int(stays)}")
    assert not errors, "\n".join(errors)
