"""Window start after the manual trim load at ENABLE, and CAL_WINDOWS timing against the window's interrupts."""

import cocotb
from cocotb.simtime import get_sim_time

from harness.analog_drive import CAL_WINDOWS, TRIM_CENTER, AnalogDrive, CalBench, EnableCounter, cal_ctrl, resolve, tone_channels
from harness.env import Env
from model import cal_model as cm
from model import rsl_model as rm

BUILDS = ("small",)
TIMEOUT = 600

LANES = 4
FS = 575e6 * LANES
TONE = 0.3131
SETTLE_CYCLES = 256

# Manual trims that differ from the codes the trim DAC model holds after reset (128 on every lane)
MANUAL_TRIMS = ([140, 120, 133, 126], [118, 137, 129, 122])

# First window of a run, with the manual load and the 256-cycle wait in front of it
FIRST_WINDOW_LIMIT = 12000

LANE_ACTIVE = "g_group[0].u_stats.lane_active"


async def start_bench(dut, seed, amplitude=1825.0, offset_range=32.0):
    channels = tone_channels(2, LANES, TONE * FS, seed, amplitude=amplitude, offset_range=offset_range)
    env = Env(dut, seed, analog=channels)
    drive = AnalogDrive(env, channels)
    await drive.start()
    bench = CalBench(env, drive)
    await bench.wait_stream()
    return env, drive, bench


@cocotb.test()
async def test_enable_trim_wait(dut):
    """No statistics window starts before 256 cycles have passed after the ENABLE commit's trim load."""
    env, drive, bench = await start_bench(dut, 3)
    try:
        for c, codes in enumerate(MANUAL_TRIMS):
            for k, code in enumerate(codes):
                await env.write(rm.coef_addr(rm.REG_TRIM, c, k), code)
        counter = EnableCounter(env, [resolve(dut, LANE_ACTIVE)])
        counter.start()
        enabled = await bench.commit(cal_ctrl())

        # Wait for the first window to take beats
        limit = enabled + FIRST_WINDOW_LIMIT
        while not counter.rises(0, enabled, limit) and env.cycle() < limit:
            await env.cycles(64)
        rises = counter.rises(0, enabled, limit)
        assert rises, f"no statistics window within {FIRST_WINDOW_LIMIT} cycles of the ENABLE commit"
        start = rises[0] - 1  # the lanes take the marker beat one cycle after it reaches the tap
        await env.cycles(64)

        loads = [record for record in drive.trim_loads if record["load"] >= enabled - 2]
        for c, codes in enumerate(MANUAL_TRIMS):
            mine = [record for record in loads if record["channel"] == c]
            assert len(mine) == 1, f"channel {c}: {len(mine)} trim loads after the ENABLE commit, expected the manual load"
            record = mine[0]
            assert record["codes"] == list(codes), f"channel {c}: manual load carried {record['codes']}, expected {list(codes)}"
            assert record["ack"] is not None and record["release"] is not None, f"channel {c}: manual load not completed: {record}"
            assert start >= record["release"] + SETTLE_CYCLES, (
                f"channel {c}: window started in cycle {start}, {start - record['release']} cycles after trim_ack fell "
                f"in cycle {record['release']}, inside the {SETTLE_CYCLES}-cycle wait"
            )
            active = [await env.read(rm.coef_addr(rm.REG_TRIM_ACTIVE, c, k)) & 0xFF for k in range(LANES)]
            assert active == list(codes), f"channel {c}: TRIM_ACTIVE {active}, expected {list(codes)}"
            assert list(drive.channels[c].trims + TRIM_CENTER) == list(codes), f"channel {c}: DAC model holds {drive.channels[c].trims + TRIM_CENTER}"
        release = max(record["release"] for record in loads)
        dut._log.info(
            f"RESULT cal_windows enable load: ENABLE copy cycle {enabled}, last trim_ack fall {release}, "
            f"first window start {start} ({start - release} cycles after the fall)"
        )
    finally:
        drive.stop()


class IrqWatch:
    """Cycle in which irq rises, from its value changes."""

    def __init__(self, env):
        self.env = env
        self.rise = None

    async def run(self):
        dut, env = self.env.dut, self.env
        while True:
            await dut.irq.value_change
            if int(dut.irq.value) and self.rise is None:
                self.rise = (int(get_sim_time("ps")) - env.origin + env.period // 2) // env.period


async def count_run(dut, seed, phase):
    """One run from reset to the first window with an idle input. Returns (irq rise, [(sample cycle, name, value)])."""
    env, drive, bench = await start_bench(dut, seed, amplitude=0.0, offset_range=0.0)
    try:
        irq_bit = 1 << cm.IRQ_FREEZE_ON
        await env.write(rm.REG_CAL_IRQ_ENABLE, irq_bit)
        watch = IrqWatch(env)
        task = cocotb.start_soon(watch.run())
        enabled = await bench.commit(cal_ctrl())
        await env.cycles(phase + 1)
        samples = []
        registers = (("CAL_WINDOWS", bench.addr(CAL_WINDOWS)), ("CAL_IRQ_STATUS", rm.REG_CAL_IRQ_STATUS))
        turn = 0
        while watch.rise is None or env.cycle() < watch.rise + 12:
            assert env.cycle() < enabled + FIRST_WINDOW_LIMIT, f"irq did not rise within {FIRST_WINDOW_LIMIT} cycles of the ENABLE commit"
            name, addr = registers[turn % 2]
            response = await env.apb.read(addr)
            assert not response.error, f"read of {name} raised PSLVERR"
            samples.append((response.cycle - 1, name, response.data))
            turn += 1
        task.cancel()
        return watch.rise, samples
    finally:
        drive.stop()


@cocotb.test()
async def test_window_count_timing(dut):
    """CAL_WINDOWS and the window's CAL_IRQ_STATUS bit change in one cycle, and irq rises one cycle later."""
    wanted = {(name, offset) for name in ("CAL_WINDOWS", "CAL_IRQ_STATUS") for offset in (-2, -1)}
    seen = set()
    errors = []
    runs = 0
    for phase in range(8):
        rise, samples = await count_run(dut, 5, phase)
        runs += 1
        for cycle, name, value in samples:
            new = cycle >= rise - 1
            if name == "CAL_WINDOWS":
                good = value == (1 if new else 0)
            else:
                good = bool(value & (1 << cm.IRQ_FREEZE_ON)) == new
            if not good:
                errors.append(f"phase {phase}: {name} read 0x{value:X} with first access cycle {cycle}, irq rose in cycle {rise}")
            if cycle - rise in (-2, -1):
                seen.add((name, cycle - rise))
        if seen == wanted:
            break
    assert not errors, "; ".join(errors[:6])
    assert seen == wanted, f"reads at irq - 2 and irq - 1 of both registers not obtained in {runs} runs: missing {sorted(wanted - seen)}"
    dut._log.info(f"RESULT cal_windows count timing: both registers read old at irq - 2 and new at irq - 1 over {runs} runs")
