"""Register map, shadows, commit, collisions and interrupts at the top level."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from harness.env import Env
from model import rsl_model as rm

BUILDS = ("small", "large")
TIMEOUT = 600

# Cycles we let pass after a command before reading back the state it leads to
COMMAND_CYCLES = 64

# A one-shot request waits for the register check, so it rises no earlier than this after the command cycle
ONE_SHOT_REQUEST_MIN = 13


def regs_of(env):
    return rm.register_map(env.num_ch, env.num_lanes, env.pair_en)


async def first_high(env, signal, last):
    """First cycle up to last in which a signal reads non-zero, or None."""
    seen = None
    while env.cycle() < last:
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        if int(signal.value):
            seen = env.cycle()
            break
    await RisingEdge(env.dut.clk)
    return seen


async def irq_after_commit(env, complete_cycle):
    """Write CMD.COMMIT in a given cycle and return the cycle in which irq first reads high."""
    await env.write_in(complete_cycle, rm.REG_CMD, rm.CMD_COMMIT)
    boundary = env.next_boundary(complete_cycle)
    seen = await first_high(env, env.dut.irq, boundary + 8)
    return boundary, seen


async def safe_commit(env, margin=16):
    """CMD.COMMIT at least margin cycles ahead of the boundary that applies it."""
    now = env.cycle()
    boundary = env.next_boundary(now + 2)
    if boundary - now < margin:
        await env.until(boundary + 1)
    return await env.commit()


async def clear_irqs(env):
    await env.write(rm.REG_IRQ_STATUS, 0x1FF)
    await env.write(rm.REG_CH_IRQ_STATUS, 0xFFFFFFFF)
    await env.write(rm.REG_CAL_IRQ_STATUS, 0xFFFFFFFF)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_reset_values_and_access(dut):
    env = Env(dut, seed=11)
    await env.start(adc_released=False)
    regs = regs_of(env)
    errors = []

    # Reset values and reserved bits
    for reg in regs:
        value = await env.read(reg.addr)
        reset = 0 if reg.name == "STATUS" else reg.reset
        if reset is not None and value != reset:
            errors.append(f"{reg.name} 0x{reg.addr:03X}: reset 0x{value:08X}, expected 0x{reset:08X}")
        if value & ~reg.defined & 0xFFFFFFFF:
            errors.append(f"{reg.name} 0x{reg.addr:03X}: reserved bits set in 0x{value:08X}")

    # One wait state on reads, none on writes
    for reg in regs[:4]:
        read = await env.apb.read(reg.addr)
        write = await env.apb.write(rm.REG_SEARCH_TIMEOUT, 16)
        if read.waits != 1 or write.waits != 0:
            errors.append(f"wait states: read {read.waits}, write {write.waits}, expected 1 and 0")

    # Access types
    expected = {}
    for reg in regs:
        pattern = int(env.rng.integers(0, 1 << 32))
        if reg.access in ("RW", "RWS"):
            await env.write(reg.addr, pattern)
            expected[reg.addr] = pattern & reg.writable
            value = await env.read(reg.addr)
            if value != expected[reg.addr]:
                errors.append(f"{reg.name}: wrote 0x{pattern:08X}, read 0x{value:08X}, expected 0x{expected[reg.addr]:08X}")
        elif reg.access == "RO":
            before = await env.read(reg.addr)
            response = await env.apb.write(reg.addr, pattern)
            if not response.error:
                errors.append(f"{reg.name}: write to a read-only register gave no PSLVERR")
            after = await env.read(reg.addr)
            if after != before and reg.reset is not None:
                errors.append(f"{reg.name}: read-only register changed from 0x{before:08X} to 0x{after:08X}")
        elif reg.access == "WO":
            if await env.read(reg.addr) != 0:
                errors.append(f"{reg.name}: write-only register does not read 0")
        elif reg.access in ("W1C", "RC"):
            response = await env.apb.write(reg.addr, 0xFFFFFFFF)
            if response.error:
                errors.append(f"{reg.name}: write gave PSLVERR")
            if await env.read(reg.addr) != 0:
                errors.append(f"{reg.name}: not 0 after a clearing write")

    # Unmapped addresses, read and write, must change nothing
    for addr in rm.unmapped_addresses(env.num_ch, env.num_lanes):
        read = await env.apb.read(addr)
        write = await env.apb.write(addr, 0xA5A5A5A5)
        if not read.error or not write.error:
            errors.append(f"unmapped 0x{addr:04X}: PSLVERR read {int(read.error)} write {int(write.error)}")
    for base in (rm.REG_ID, rm.REG_SEARCH_TIMEOUT, rm.REG_COEF, rm.REG_IRQ_ENABLE):
        for addr in range(base + 1, base + 4):
            read = await env.apb.read(addr)
            write = await env.apb.write(addr, 0x5A5A5A5A)
            if not read.error or not write.error:
                errors.append(f"unaligned 0x{addr:04X}: PSLVERR read {int(read.error)} write {int(write.error)}")
    for reg in regs:
        if reg.addr in expected:
            value = await env.read(reg.addr)
            if value != expected[reg.addr]:
                errors.append(f"{reg.name}: 0x{value:08X} after unmapped writes, expected 0x{expected[reg.addr]:08X}")

    # Shadows stay out of the active set without a commit
    await env.cycles(3 * env.frame_len // env.num_lanes)
    for c in range(env.num_ch):
        for k in range(env.num_lanes):
            value = await env.read(rm.coef_addr(rm.REG_COEF_ACTIVE, c, k))
            if value != rm.GAIN_UNITY << 16:
                errors.append(f"COEF_ACTIVE[{c}][{k}] = 0x{value:08X} without a commit")
    status = await env.read(rm.REG_STATUS)
    if status & 1:
        errors.append("COMMIT_PENDING set without a commit")

    assert not errors, "\n".join(errors[:40])


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_strobes(dut):
    env = Env(dut, seed=12)
    await env.start(adc_released=False)
    errors = []
    targets = [r for r in regs_of(env) if r.access in ("RW", "RWS") and r.writable]
    for reg in targets:
        value = reg.reset
        for _ in range(3):
            pattern = int(env.rng.integers(0, 1 << 32))
            strobe = int(env.rng.integers(0, 16))
            await env.write(reg.addr, pattern, strobe)
            lanes = sum(0xFF << (8 * b) for b in range(4) if (strobe >> b) & 1)
            value = ((value & ~lanes) | (pattern & lanes)) & reg.writable
            got = await env.read(reg.addr)
            if got != value:
                errors.append(f"{reg.name}: data 0x{pattern:08X} strobe {strobe:04b} read 0x{got:08X}, expected 0x{value:08X}")
                value = got

    # A command byte without its strobe does nothing
    await env.write(rm.REG_CMD, rm.CMD_COMMIT, strb=0b1110)
    if (await env.read(rm.REG_STATUS)) & 1:
        errors.append("CMD.COMMIT acted with PSTRB[0] low")
    assert not errors, "\n".join(errors[:40])


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_commit_boundaries(dut):
    env = Env(dut, seed=13)
    await env.start(adc_released=True)
    frame_cycles = env.frame_len // env.num_lanes
    errors = []
    await env.write(rm.REG_IRQ_ENABLE, 1 << rm.IRQ_COMMIT_DONE)

    def coef(index):
        return rm.coef_word(index * 7 - 100, 16384 + 97 * index)

    async def active_after(boundary, register):
        # COEF_ACTIVE follows the correction, which takes a commit at the next data frame marker
        await env.until(max(env.cycle() + 1, boundary + frame_cycles + 24))
        return await env.read(register)

    addr = rm.coef_addr(rm.REG_COEF, 0, 1)
    active = rm.coef_addr(rm.REG_COEF_ACTIVE, 0, 1)

    # Boundaries from reset: local cycle 0 and every F/L cycles after it
    assert env.boundaries(env.zero, env.zero + 2 * frame_cycles) == [env.zero + j * frame_cycles for j in range(3)]

    # Commit at a random cycle
    await env.write(addr, coef(1))
    when = env.cycle() + 20 + int(env.rng.integers(0, frame_cycles))
    boundary, seen = await irq_after_commit(env, when)
    if seen != boundary + 2:
        errors.append(f"commit written in cycle {env.local(when)}: irq high in cycle {env.local(seen) if seen else None}, expected {env.local(boundary + 2)}")
    value = await active_after(boundary, active)
    if value != coef(1):
        errors.append(f"COEF_ACTIVE[0][1] 0x{value:08X} a frame after a commit, expected 0x{coef(1):08X}")
    await env.write(rm.REG_IRQ_STATUS, 1 << rm.IRQ_COMMIT_DONE)

    # Commit written in the boundary cycle waits for the next boundary
    await env.write(addr, coef(2))
    next_boundary = env.next_boundary(env.cycle() + 10)
    await env.write_in(next_boundary, rm.REG_CMD, rm.CMD_COMMIT)
    status = await env.read(rm.REG_STATUS)
    if not status & 1:
        errors.append("COMMIT_PENDING clear after a commit written in the boundary cycle")
    await env.until(next_boundary + frame_cycles - 8)
    value = await env.read(active)
    if value != coef(1):
        errors.append(f"commit written in the boundary cycle: COEF_ACTIVE[0][1] 0x{value:08X} before the next boundary, expected 0x{coef(1):08X}")
    seen = await first_high(env, dut.irq, next_boundary + frame_cycles + 8)
    if seen != next_boundary + frame_cycles + 2:
        errors.append(f"commit in boundary cycle: irq in cycle {env.local(seen) if seen else None}, expected {env.local(next_boundary + frame_cycles + 2)}")
    value = await active_after(next_boundary + frame_cycles, active)
    if value != coef(2):
        errors.append(f"commit written in the boundary cycle: COEF_ACTIVE[0][1] 0x{value:08X} after the next boundary, expected 0x{coef(2):08X}")
    await env.write(rm.REG_IRQ_STATUS, 1 << rm.IRQ_COMMIT_DONE)

    # Commit written the cycle before a boundary applies in it
    await env.write(addr, coef(3))
    next_boundary = env.next_boundary(env.cycle() + 10)
    boundary, seen = await irq_after_commit(env, next_boundary - 1)
    if boundary != next_boundary or seen != boundary + 2:
        errors.append(f"commit one cycle before a boundary: irq in cycle {env.local(seen) if seen else None}, expected {env.local(next_boundary + 2)}")
    await env.write(rm.REG_IRQ_STATUS, 1 << rm.IRQ_COMMIT_DONE)

    # Shadow writes around the boundary of a pending commit
    other = rm.coef_addr(rm.REG_COEF, env.num_ch - 1, env.num_lanes - 1)
    other_active = rm.coef_addr(rm.REG_COEF_ACTIVE, env.num_ch - 1, env.num_lanes - 1)
    next_boundary = await safe_commit(env)
    await env.write_in(next_boundary - 1, addr, coef(4))
    value = await active_after(next_boundary, active)
    if value != coef(4):
        errors.append(f"COEF written one cycle before the boundary: COEF_ACTIVE 0x{value:08X}, expected 0x{coef(4):08X}")
    next_boundary = await safe_commit(env)
    await env.write_in(next_boundary, other, coef(5))
    value = await active_after(next_boundary, other_active)
    if value != rm.GAIN_UNITY << 16:
        errors.append(f"COEF written in the boundary cycle: COEF_ACTIVE 0x{value:08X}, expected the old 0x{rm.GAIN_UNITY << 16:08X}")
    if await env.read(other) != coef(5):
        errors.append("shadow write completing in the boundary cycle was lost")
    boundary = await env.commit()
    value = await active_after(boundary, other_active)
    if value != coef(5):
        errors.append(f"COEF written in the boundary cycle, after the next commit: COEF_ACTIVE 0x{value:08X}, expected 0x{coef(5):08X}")

    # The same two cases seen through DP_CTRL, whose effect shows in the data as a ramp
    async def ramp_on():
        await env.cycles(frame_cycles // 2)
        cycle = max(env.monitor.beats[0])
        tdata, tuser = env.monitor.beats[0][cycle]
        index = tuser & rm.TUSER_INDEX_MASK
        return rm.unpack_lanes(tdata, env.num_lanes, signed_values=False) == [(index + k) % 4096 for k in range(env.num_lanes)]

    next_boundary = await safe_commit(env)
    await env.write_in(next_boundary - 1, rm.REG_DP_CTRL, 1)
    await env.until(next_boundary + 2)
    if not await ramp_on():
        errors.append("DP_CTRL written one cycle before the boundary of a pending commit did not take effect")
    await env.write(rm.REG_DP_CTRL, 0)
    boundary = await env.commit()
    await env.until(boundary + 2)
    if await ramp_on():
        errors.append("DP_CTRL cleared and committed, ramp still on")
    next_boundary = await safe_commit(env)
    await env.write_in(next_boundary, rm.REG_DP_CTRL, 1)
    await env.until(next_boundary + 2)
    if await ramp_on():
        errors.append("DP_CTRL written in the boundary cycle of a pending commit was copied")
    boundary = await env.commit()
    await env.until(boundary + 2)
    if not await ramp_on():
        errors.append("DP_CTRL written in the boundary cycle was not copied by the next commit")
    await env.write(rm.REG_DP_CTRL, 0)
    await env.commit()

    # Two commits while pending give one copy and one interrupt
    await env.write(rm.REG_IRQ_STATUS, 1 << rm.IRQ_COMMIT_DONE)
    await env.write(addr, coef(6))
    first = await safe_commit(env)
    second = await env.commit()
    if first != second:
        errors.append("test setup: two commits straddled a boundary")
    await env.until(first + 3)
    await env.write(rm.REG_IRQ_STATUS, 1 << rm.IRQ_COMMIT_DONE)
    await env.until(first + frame_cycles + 3)
    if (await env.read(rm.REG_IRQ_STATUS)) & 1:
        errors.append("second commit while pending raised a second COMMIT_DONE")
    if (await env.read(rm.REG_STATUS)) & 1:
        errors.append("COMMIT_PENDING still set one frame after the copy")

    # COMMIT in the copy cycle of a pending commit gives a second copy at the next boundary
    await env.write(rm.REG_IRQ_STATUS, 1 << rm.IRQ_COMMIT_DONE)
    await env.write(addr, coef(7))
    boundary = await safe_commit(env)
    await env.write_in(boundary, rm.REG_CMD, rm.CMD_COMMIT)
    await env.write(addr, coef(8))
    status, irq_status = await env.read(rm.REG_STATUS), await env.read(rm.REG_IRQ_STATUS)
    if not status & 1 or not irq_status & 1:
        errors.append(f"COMMIT in the copy cycle: after the first copy COMMIT_PENDING {status & 1} COMMIT_DONE {irq_status & 1}, expected 1 and 1")
    await env.write(rm.REG_IRQ_STATUS, 1 << rm.IRQ_COMMIT_DONE)
    second = env.next_boundary(boundary)
    if env.cycle() >= second - 2:
        errors.append("test setup: the second boundary passed before COMMIT_DONE was cleared")
    seen = await first_high(env, dut.irq, second + 8)
    if seen != second + 2:
        errors.append(f"COMMIT in the copy cycle: second irq in cycle {env.local(seen) if seen else None}, expected {env.local(second + 2)}")
    value = await active_after(second, active)
    if value != coef(8) or (await env.read(rm.REG_STATUS)) & 1:
        errors.append(f"COMMIT in the copy cycle: second copy gave COEF_ACTIVE 0x{value:08X}, expected 0x{coef(8):08X} with nothing pending")
    await env.write(rm.REG_IRQ_STATUS, 1 << rm.IRQ_COMMIT_DONE)

    # W1C in the cycle COMMIT_DONE fires leaves it set, one cycle later clears it
    boundary = await safe_commit(env)
    await env.write_in(boundary, rm.REG_IRQ_STATUS, 1 << rm.IRQ_COMMIT_DONE)
    if not (await env.read(rm.REG_IRQ_STATUS)) & 1:
        errors.append("W1C in the cycle COMMIT_DONE fired cleared it")
    await env.write(rm.REG_IRQ_STATUS, 1 << rm.IRQ_COMMIT_DONE)
    boundary = await safe_commit(env)
    await env.write_in(boundary + 1, rm.REG_IRQ_STATUS, 1 << rm.IRQ_COMMIT_DONE)
    if (await env.read(rm.REG_IRQ_STATUS)) & 1:
        errors.append("W1C one cycle after COMMIT_DONE fired did not clear it")

    assert not errors, "\n".join(errors)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_irq_and_commands(dut):
    env = Env(dut, seed=14)
    await env.start(adc_released=False)
    errors = []

    async def command(bits):
        await env.command(bits)
        await env.cycles(COMMAND_CYCLES)

    async def state():
        status = await env.read(rm.REG_STATUS)
        dut._log.info(f"STATUS 0x{status:08X} ALIGN_STATUS 0x{await env.read(rm.REG_ALIGN_STATUS):08X}")
        return (status >> 4) & 0xF

    # Illegal configuration: CONFIG_ERROR and ALIGN_ERROR, ERROR with cause CONFIG
    await env.write(rm.REG_FRAME_LEN, 2 * env.num_lanes - 2)
    await command(rm.CMD_ALIGN_START)
    status = await env.read(rm.REG_IRQ_STATUS)
    for bit in (rm.IRQ_CONFIG_ERROR, rm.IRQ_ALIGN_ERROR):
        if not (status >> bit) & 1:
            errors.append(f"F < 2L: IRQ_STATUS bit {bit} not set (0x{status:03X})")
    align = await env.read(rm.REG_ALIGN_STATUS)
    if align & 0xFF != rm.ALIGN_ERROR | (rm.CAUSE_CONFIG << 4):
        errors.append(f"F < 2L: ALIGN_STATUS 0x{align:08X}, expected state ERROR cause CONFIG")
    if int(dut.irq.value):
        errors.append("irq high with every enable clear")

    # Enable, disable and clear drive irq one cycle later
    response = await env.write(rm.REG_IRQ_ENABLE, 1 << rm.IRQ_CONFIG_ERROR)
    seen = await first_high(env, dut.irq, response.cycle + 6)
    if seen != response.cycle + 2:
        errors.append(f"irq rose in cycle {seen}, expected {response.cycle + 2} after IRQ_ENABLE")
    response = await env.write(rm.REG_IRQ_ENABLE, 0)
    await env.until(response.cycle + 2)
    await ReadOnly()
    if int(dut.irq.value):
        errors.append("irq still high after its enable was cleared")
    await RisingEdge(dut.clk)
    await env.write(rm.REG_IRQ_ENABLE, 1 << rm.IRQ_ALIGN_ERROR)
    response = await env.write(rm.REG_IRQ_STATUS, 0x1FF)
    await env.until(response.cycle + 2)
    await ReadOnly()
    if int(dut.irq.value):
        errors.append("irq still high after W1C of every status bit")
    await RisingEdge(dut.clk)
    if await env.read(rm.REG_IRQ_STATUS):
        errors.append("IRQ_STATUS not cleared by W1C")

    # ERROR with cause CONFIG waits for a command
    await env.cycles(50)
    if await state() != rm.ALIGN_ERROR:
        errors.append("ERROR with cause CONFIG left without a command")
    await env.write(rm.REG_FRAME_LEN, 1023)
    await command(rm.CMD_ALIGN_STOP)
    if await state() != rm.ALIGN_IDLE:
        errors.append("ALIGN_STOP did not return to IDLE")

    # RELOCK in IDLE is ignored
    await command(rm.CMD_RELOCK)
    if await state() != rm.ALIGN_IDLE:
        errors.append("RELOCK in IDLE was not ignored")

    # Two commands in one write: COMMIT acts, ALIGN_STOP wins over ALIGN_START
    await env.write(rm.REG_IRQ_STATUS, 0x1FF)
    await command(rm.CMD_COMMIT | rm.CMD_ALIGN_START | rm.CMD_ALIGN_STOP)
    if await state() != rm.ALIGN_IDLE:
        errors.append("ALIGN_STOP did not win over ALIGN_START")
    await env.until(env.next_boundary(env.cycle()) + 3)
    if not (await env.read(rm.REG_IRQ_STATUS) >> rm.IRQ_COMMIT_DONE) & 1:
        errors.append("COMMIT did not act in a write with other commands")

    # ALIGN_START wins over RELOCK; SEARCH waits without SYSREF
    await command(rm.CMD_ALIGN_START | rm.CMD_RELOCK)
    if await state() != rm.ALIGN_SEARCH:
        errors.append("ALIGN_START with RELOCK did not enter SEARCH")
    await command(rm.CMD_ALIGN_STOP)

    # One-shot waits for running write sides and for the configuration check
    ctrl = await env.read(rm.REG_ALIGN_CTRL)
    await env.write(rm.REG_ALIGN_CTRL, (ctrl & ~0x30) | (2 << 4))
    await command(rm.CMD_ALIGN_START)
    if await state() != rm.ALIGN_DIVRESET:
        errors.append("one-shot ALIGN_START did not enter DIVRESET")
    if int(dut.div_reset_req.value):
        errors.append("one-shot ALIGN_START raised div_reset_req with every ADC held in reset")
    await command(rm.CMD_ALIGN_STOP)

    # An illegal one-shot setting never raises the request
    env.adc.set_reset_all(True)
    await env.cycles(100)
    await env.write(rm.REG_FRAME_LEN, 2 * env.num_lanes - 2)
    response = await env.command(rm.CMD_ALIGN_START)
    seen = await first_high(env, dut.div_reset_req, response.cycle + COMMAND_CYCLES)
    if seen is not None:
        errors.append(f"one-shot ALIGN_START with F < 2L raised div_reset_req in cycle {seen - response.cycle - 1} after the command cycle")
    await env.write(rm.REG_FRAME_LEN, 1023)
    await command(rm.CMD_ALIGN_STOP)
    await env.write(rm.REG_IRQ_STATUS, 0x1FF)

    # RELOCK in DIVRESET is ignored, ALIGN_STOP drops a raised request
    response = await env.command(rm.CMD_ALIGN_START)
    seen = await first_high(env, dut.div_reset_req, response.cycle + COMMAND_CYCLES)
    if seen is None or seen < response.cycle + 1 + ONE_SHOT_REQUEST_MIN:
        errors.append(
            f"one-shot ALIGN_START: div_reset_req rose {None if seen is None else seen - response.cycle - 1} cycles after the command cycle, "
            f"expected {ONE_SHOT_REQUEST_MIN} or more"
        )
    await env.cycles(COMMAND_CYCLES)
    if await state() != rm.ALIGN_DIVRESET or not int(dut.div_reset_req.value):
        errors.append("one-shot ALIGN_START with the ADCs running did not raise div_reset_req in DIVRESET")
    await command(rm.CMD_RELOCK)
    if await state() != rm.ALIGN_DIVRESET or not int(dut.div_reset_req.value):
        errors.append("RELOCK in DIVRESET was not ignored")
    await command(rm.CMD_ALIGN_STOP)
    if await state() != rm.ALIGN_IDLE or int(dut.div_reset_req.value):
        errors.append("ALIGN_STOP with the request raised did not drop it and return to IDLE")
    await env.write(rm.REG_ALIGN_CTRL, ctrl)

    assert not errors, "\n".join(errors)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_channel_irqs_and_counters(dut):
    env = Env(dut, seed=15)
    await env.start(adc_released=True)
    errors = []
    channel = env.num_ch - 1
    await env.cycles(120)
    await clear_irqs(env)
    if not (await env.read(rm.REG_STATUS) >> 16) & (1 << channel):
        errors.append(f"CH_RUNNING[{channel}] clear with its ADC running")

    # Drops while TREADY is low, W1C and RC while the event repeats
    await env.write(rm.REG_CH_IRQ_ENABLE, 1 << (8 * channel + rm.CH_IRQ_DROP))
    env.monitor.set_ready(channel, 0.0)
    await env.cycles(40)
    if not int(dut.irq.value):
        errors.append("irq low with CH_IRQ_DROP enabled and set")
    await env.write(rm.REG_CH_IRQ_STATUS, 1 << (8 * channel + rm.CH_IRQ_DROP))
    if not (await env.read(rm.REG_CH_IRQ_STATUS) >> (8 * channel + rm.CH_IRQ_DROP)) & 1:
        errors.append("CH_IRQ_DROP cleared by a W1C while beats are being dropped")

    # A drop belongs to a cycle in which TREADY is low and the next beat arrives, and counts at the end of the next cycle
    def drops(first, last):
        return [c for c in range(first, last + 1) if c in env.monitor.beats[channel] and not env.monitor.tready(channel, c)]

    start = env.cycle() + 10
    stop = start + 40
    env.monitor.set_ready(channel, lambda cycle: not (start <= cycle <= stop))
    clear = await env.write_in(start + 25, rm.REG_DROP_COUNT + 4 * channel, 0xFFFFFFFF)
    await env.until(stop + 10)
    count = await env.read(rm.REG_DROP_COUNT + 4 * channel)
    expected = len([c for c in drops(start, stop) if c + 1 >= clear.cycle])
    if count != expected:
        errors.append(f"DROP_COUNT after a clear in cycle {env.local(clear.cycle)} of a drop burst: {count}, expected {expected}")

    # Clear in the cycle of the last increment reads 1, one cycle later 0
    for delay, result in ((1, 1), (2, 0)):
        await env.cycles(5)
        stop = env.cycle() + 30
        env.monitor.set_ready(channel, lambda cycle, stop=stop: cycle > stop)
        await env.write_in(stop + delay, rm.REG_DROP_COUNT + 4 * channel, 0)
        await env.cycles(10)
        count = await env.read(rm.REG_DROP_COUNT + 4 * channel)
        if drops(stop, stop) != [stop]:
            errors.append(f"test setup: no drop in cycle {env.local(stop)}")
        elif count != result:
            errors.append(f"DROP_COUNT cleared {delay} cycle(s) after the cycle of its last drop reads {count}, expected {result}")
    # A W1C one cycle after the last increment clears CH_IRQ_DROP
    await env.cycles(5)
    stop = env.cycle() + 30
    env.monitor.set_ready(channel, lambda cycle, stop=stop: cycle > stop)
    await env.write_in(stop + 2, rm.REG_CH_IRQ_STATUS, 1 << (8 * channel + rm.CH_IRQ_DROP))
    await env.cycles(10)
    if drops(stop, stop) == [stop] and (await env.read(rm.REG_CH_IRQ_STATUS) >> (8 * channel + rm.CH_IRQ_DROP)) & 1:
        errors.append("CH_IRQ_DROP still set after a W1C one cycle after the last increment")

    env.monitor.set_ready(channel, 1.0)
    for other in range(env.num_ch - 1):
        if await env.read(rm.REG_DROP_COUNT + 4 * other):
            errors.append(f"DROP_COUNT[{other}] counted with TREADY high")

    # ADC reset of one channel raises CH_IRQ_LOST for that channel only
    await clear_irqs(env)
    await env.write(rm.REG_CH_IRQ_ENABLE, 1 << (8 * channel + rm.CH_IRQ_LOST))
    env.adc.set_reset(channel, False)
    await env.cycles(40)
    status = await env.read(rm.REG_CH_IRQ_STATUS)
    if status != 1 << (8 * channel + rm.CH_IRQ_LOST):
        errors.append(f"ADC reset of channel {channel}: CH_IRQ_STATUS 0x{status:08X}")
    if not int(dut.irq.value):
        errors.append("irq low with CH_IRQ_LOST enabled and set")
    if (await env.read(rm.REG_STATUS) >> 16) & (1 << channel):
        errors.append(f"CH_RUNNING[{channel}] set while its ADC is in reset")
    env.adc.set_reset(channel, True)
    await env.cycles(60)
    await env.write(rm.REG_CH_IRQ_STATUS, 0xFFFFFFFF)
    await env.cycles(20)

    # Overflow from an ADC clock running fast
    env.adc.rate[0] = -12
    await env.cycles(8 * env.period // 12 * 2)
    env.adc.rate[0] = 0
    status = await env.read(rm.REG_CH_IRQ_STATUS)
    if not (status >> rm.CH_IRQ_OVERFLOW) & 1:
        errors.append(f"ADC clock 12 ps/cycle fast on channel 0 raised no overflow (CH_IRQ_STATUS 0x{status:08X})")
    await env.align_stop(rm.DEFAULT_FRAME, rm.DEFAULT_MFRAME)
    await env.cycles(100)
    await env.write(rm.REG_CH_IRQ_STATUS, 0xFFFFFFFF)

    # Underflow from missing ADC words
    gaps = env.adc.edge_count[0] + 20
    env.adc.valid_gaps[0].update(range(gaps, gaps + 12))
    await env.cycles(80)
    status = await env.read(rm.REG_CH_IRQ_STATUS)
    if not (status >> rm.CH_IRQ_UNDERFLOW) & 1:
        errors.append(f"12 missing ADC words on channel 0 raised no underflow (CH_IRQ_STATUS 0x{status:08X})")

    assert not errors, "\n".join(errors)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_access_after_core_reset(dut):
    env = Env(dut, seed=16)
    await env.start(adc_released=True)
    errors = []
    await env.write(rm.REG_SETTLE, 0x12345678)
    await env.write(rm.REG_COEF, rm.coef_word(5, 20000))
    await env.commit()
    await env.cycles(300)

    # Core reset in mid-traffic returns every register to its reset value
    await env.reset_core(6)
    zero = env.cycle()
    await ReadOnly()
    if int(dut.pready.value):
        errors.append("PREADY high in the first cycle after core reset")
    await RisingEdge(dut.clk)

    # Read started in cycle 1 and write started in the first cycle after reset
    response = await env.apb.read(rm.REG_SETTLE)
    if response.error or response.data != 16 | (256 << 16):
        errors.append(f"read after core reset: 0x{response.data:08X} error {int(response.error)}")
    await env.reset_core(6)
    zero = env.cycle()
    response = await env.apb.write(rm.REG_SEARCH_TIMEOUT, 77)
    if response.error or response.cycle > zero + 2:
        errors.append(f"write started in the first cycle after reset: completed in cycle {response.cycle - zero}, error {int(response.error)}")
    if await env.read(rm.REG_SEARCH_TIMEOUT) != 77:
        errors.append("write started in the first cycle after reset was lost")
    for reg in regs_of(env):
        if reg.access in ("RW", "RWS") and reg.addr != rm.REG_SEARCH_TIMEOUT:
            value = await env.read(reg.addr)
            if value != reg.reset:
                errors.append(f"{reg.name} 0x{value:08X} after core reset, expected 0x{reg.reset:08X}")
    if await env.read(rm.REG_COEF_ACTIVE) != rm.GAIN_UNITY << 16:
        errors.append("COEF_ACTIVE not back to unity after core reset")

    # SYSREF words: a pulse inside the last reset cycle is not seen, an edge in the first cycle is
    lanes = env.num_lanes
    full = (1 << lanes) - 1
    lane = int(env.rng.integers(1, lanes))
    for last, first, expected in (
        (0b11, [0, 0, 0], 0),
        (0, [full & ~((1 << lane) - 1), full, 0, 0], lane | (lane << 4)),
    ):
        await reset_with_sysref(env, last, first)
        await env.cycles(12)
        value = await env.read(rm.REG_SYSREF_STATUS)
        if value != expected:
            errors.append(f"SYSREF_STATUS 0x{value:08X} after a core reset with capture words {last:0{lanes}b} then {first[0]:0{lanes}b}, expected 0x{expected:08X}")

    assert not errors, "\n".join(errors[:40])


async def reset_with_sysref(env, last, first, cycles=6):
    """Core reset that drives the capture words in its last cycle and in the cycles after it."""
    dut = env.dut

    def drive(word):
        dut.sysref_phase.value = word
        dut.sysref_early.value = word
        dut.sysref_late.value = word

    await env.cycles(1)
    dut.rst_n.value = 0
    begin = env.cycle()
    await env.cycles(cycles - 1)
    drive(last)
    await env.cycles(1)
    drive(first[0])
    dut.rst_n.value = 1
    env.zero = env.frame_origin = env.cycle()
    env.frame_len = rm.DEFAULT_FRAME
    env.reset_windows.append((begin + 1, env.zero))
    for word in first[1:] + [0]:
        await env.cycles(1)
        drive(word)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_commit_after_align_stop(dut):
    env = Env(dut, seed=17)
    await env.start(adc_released=True)
    errors = []
    await env.write(rm.REG_IRQ_ENABLE, 1 << rm.IRQ_COMMIT_DONE)

    # ALIGN_STOP puts local sample 0 on lane 0 of the second cycle after the write, F not a multiple of L
    shifted = []
    for _ in range(3):
        lanes = env.num_lanes
        frame = int(env.rng.integers(2, 40)) * lanes + int(env.rng.integers(1, lanes))
        await env.align_stop(frame, frame * lanes * 8)
        for _ in range(4):
            await env.cycles(int(env.rng.integers(1, frame // lanes + 2)))
            when = env.cycle() + 2
            boundary, seen = await irq_after_commit(env, when)
            env.frame_origin -= 1
            early_boundary = env.next_boundary(when)
            env.frame_origin += 1
            shifted.append(seen == early_boundary + 2)
            if seen != boundary + 2:
                errors.append(
                    f"F = {frame}, frame origin {env.local(env.frame_origin)}: commit in cycle {env.local(when)}, "
                    f"irq in cycle {env.local(seen) if seen else None}, expected {env.local(boundary + 2)}"
                )
            await env.write(rm.REG_IRQ_STATUS, 1 << rm.IRQ_COMMIT_DONE)
    if errors and all(shifted):
        errors.insert(0, "every commit fits a local frame restarted one cycle after the ALIGN_STOP write instead of two")
    assert not errors, "\n".join(errors)
