"""Directed top-level cases for cover points that the other suites do not reach."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from harness.env import Env
from model import rsl_model as rm

BUILDS = ("small", "large")
TIMEOUT = 600

RSL_ID = 0x52534C01
CAL_TRIM_CTRL = 0x20
CAL_IRQ_TRIM_TIMEOUT = 4
RUNNING_LIMIT = 64


async def read_until(env, stop, errors, label):
    """Back-to-back reads of ID, which keep PSEL high in every cycle, until stop() holds."""
    while not stop():
        response = await env.apb.read(rm.REG_ID)
        if response.error or response.data != RSL_ID:
            errors.append(f"{label}: ID read in cycle {env.local(response.cycle)} gave 0x{response.data:08X}, error {int(response.error)}")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_apb_after_adc_reset(dut):
    """Each ADC reset alone in mid-traffic, with APB reads running through the cycle in which it ends."""
    env = Env(dut, seed=41)
    await env.start(adc_released=True)
    errors = []
    await env.cycles(200)

    for channel in range(env.num_ch):
        env.adc.set_reset(channel, False)
        await env.cycles(24)
        if (await env.read(rm.REG_STATUS) >> 16) & (1 << channel):
            errors.append(f"CH_RUNNING[{channel}] set while its ADC is in reset")

        release = env.cycle() + 8
        reader = cocotb.start_soon(read_until(env, lambda: env.cycle() > release + 16, errors, f"ADC reset {channel}"))
        await env.until(release)
        env.adc.set_reset(channel, True)
        await reader

        # The channel runs again within the limit, the others never stopped
        running = 0
        for _ in range(RUNNING_LIMIT // 8):
            running = await env.read(rm.REG_STATUS) >> 16
            if running & (1 << channel):
                break
            await env.cycles(8)
        if running & ((1 << env.num_ch) - 1) != (1 << env.num_ch) - 1:
            errors.append(f"CH_RUNNING 0x{running & 0xF:X} {RUNNING_LIMIT} cycles after the ADC reset of channel {channel} ended")
        await env.cycles(100)

    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_trim_ack_timeout(dut):
    """A manual trim load that the DAC never acknowledges falls after 16T cycles and raises CAL_IRQ_TRIM_TIMEOUT."""
    env = Env(dut, seed=42)
    env.trim_ack_delay = 10**7
    await env.start(adc_released=True)
    errors = []
    timeout_units = 2
    window = 16 * timeout_units

    # Load cycles per channel, counted at every clock edge
    high = [0] * env.num_ch
    longest = [0] * env.num_ch

    async def count_load():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            load = int(dut.trim_load.value)
            for channel in range(env.num_ch):
                if (load >> channel) & 1:
                    high[channel] += 1
                    longest[channel] = max(longest[channel], high[channel])
                else:
                    high[channel] = 0

    cocotb.start_soon(count_load())
    await env.cycles(50)
    await env.write(rm.REG_CAL + CAL_TRIM_CTRL, (timeout_units << 24) | (0xFF << 16) | (0 << 8) | rm.TRIM_CENTER)
    for channel in range(2):
        for lane in range(env.num_lanes):
            await env.write(rm.coef_addr(rm.REG_TRIM, channel, lane), 100 + 8 * channel + lane)
    copy = await env.commit()
    load_boundary = env.next_boundary(copy + 1)
    await env.until(load_boundary + window + 40)

    loads = [entry for entry in env.trim_loads if entry[1] < 2]
    if {entry[1] for entry in loads} != {0, 1}:
        errors.append(f"manual trim loads seen on channels {sorted({entry[1] for entry in loads})}, expected 0 and 1")
    for channel in range(2):
        if longest[channel] == 0 or longest[channel] > window:
            errors.append(f"trim_load[{channel}] high for {longest[channel]} cycles, expected 1 to {window}")
        if high[channel]:
            errors.append(f"trim_load[{channel}] still high {window + 40} cycles after its boundary")
        for lane in range(env.num_lanes):
            active = await env.read(rm.coef_addr(rm.REG_TRIM_ACTIVE, channel, lane))
            if active != rm.TRIM_CENTER:
                errors.append(f"TRIM_ACTIVE[{channel}][{lane}] {active} after an unacknowledged load, expected {rm.TRIM_CENTER}")
    status = await env.read(rm.REG_CAL_IRQ_STATUS)
    if not (status >> CAL_IRQ_TRIM_TIMEOUT) & 1:
        errors.append(f"CAL_IRQ_STATUS 0x{status:08X} without TRIM_TIMEOUT of group 0")

    assert not errors, "\n".join(errors[:20])
