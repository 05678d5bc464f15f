"""TAP_EN cleared while an adjacent window runs the bandwidth rule's share, on the large build."""

import cocotb

from harness.analog_drive import (
    CAL_REVERSALS,
    CAL_WINDOWS,
    CTRL_QUANTITIES,
    STATE_ACQUIRE,
    AnalogDrive,
    CalBench,
    cal_ctrl,
    front_ends,
    multi_tone_channels,
)
from harness.env import Env
from model import rsl_model as rm

BUILDS = ("large",)
TIMEOUT = 1200

GROUP = 0
LANES = 8

# Clear of the qualifier bands and of each other's images for eight sub-ADCs
TONES = (0.0891, 0.1945, 0.3955)
TONE_AMPLITUDE = 420.0

# SHIFT 1, CONVERGE 255 and SKEW_AVERAGE 1, so the gears climb fast and no set converges
FAST_GEARS = 0x01FF01
LAST_GEAR = 3

QUAL, SQUARES, ADJACENT, BANDWIDTH = "qualifier", "squares", "adjacent", "bandwidth"

# Copy cycle of the commit, counted from the squares window's count
COMMIT_EARLIEST = 650
COMMIT_LATEST = 900

POLL_CYCLES = 24
WINDOW_LIMIT = 120
STALL_CYCLES = 12000


class WindowWatch:
    """CAL_WINDOWS polled closely, with the count cycle of every window and CAL_STATUS after it."""

    def __init__(self, env, bench):
        self.env = env
        self.bench = bench
        self.count = 0
        self.ends = []  # (last poll before the count, CAL_STATUS fields) of windows 1, 2, ...

    async def next(self):
        env = self.env
        before = start = env.cycle()
        while True:
            await env.cycles(POLL_CYCLES)
            polled = env.cycle()
            value = await env.read(self.bench.addr(CAL_WINDOWS))
            if value != self.count:
                break
            before = polled
            if polled - start > STALL_CYCLES:
                raise AssertionError(f"CAL_WINDOWS stayed at {self.count} for {STALL_CYCLES} cycles, CAL_STATUS {await self.bench.status()}")
        if value != self.count + 1:
            raise AssertionError(f"CAL_WINDOWS read {value} after {self.count}, polled too slowly")
        self.count = value
        status = await self.bench.status()
        self.ends.append((before, status))
        return before, status


async def coefficients(bench):
    coefs, trims = await bench.snapshot()
    return {key: value for key, (_, value) in coefs.items()}, {key: value for key, (_, value) in trims.items()}


@cocotb.test(timeout_time=15, timeout_unit="ms")
async def test_tap_en_cleared_after_the_rule_share(dut):
    """CAL_CTRL committed without TAP_EN inside the adjacent window that makes the loop due: no checker fires and a qualifier window follows."""
    num_ch = len(dut.adc_rst_n)
    widths = front_ends(num_ch, LANES, "alternating")
    channels = multi_tone_channels(num_ch, LANES, TONES, 3, peak=TONE_AMPLITUDE * len(TONES), bandwidths=widths)
    env = Env(dut, 3, analog=channels)
    drive = AnalogDrive(env, channels)
    bench = CalBench(env, drive, GROUP)
    errors = []
    try:
        await drive.start()
        await bench.wait_stream()
        await env.write(bench.addr(CAL_REVERSALS), FAST_GEARS)
        await env.write(rm.REG_CAL_IRQ_STATUS, 0xFF << (8 * GROUP))
        await bench.commit(cal_ctrl(quantities=CTRL_QUANTITIES, tap=True))
        watch = WindowWatch(env, bench)

        # Follow the rotation until a squares window ends with both loops at their last gear
        kinds, due = [], False
        while True:
            kind = BANDWIDTH if due else [QUAL, SQUARES, ADJACENT][len([k for k in kinds if k != BANDWIDTH]) % 3]
            count_cycle, status = await watch.next()
            kinds.append(kind)
            ready = status["gear_gain"] == LAST_GEAR and status["gear_skew"] == LAST_GEAR and not status["frozen"]
            due = kind == ADJACENT and ready
            if kind == SQUARES and ready:
                break
            if watch.count >= WINDOW_LIMIT:
                raise AssertionError(f"gain and skew gears {status['gear_gain']} and {status['gear_skew']} after {watch.count} windows")
        squares_count = count_cycle

        # Commit without TAP_EN so that its copy cycle falls in the adjacent window
        await env.until(squares_count + COMMIT_EARLIEST + 20)
        await env.write(bench.addr(0), cal_ctrl(quantities=CTRL_QUANTITIES, tap=False))
        copy_cycle = await env.commit()
        if not COMMIT_EARLIEST <= copy_cycle - squares_count <= COMMIT_LATEST:
            errors.append(f"test setup: copy cycle {copy_cycle - squares_count} cycles after the squares window's count")

        adjacent_end, _ = await watch.next()
        gear_tap = (await bench.status())["gear_tap"]
        dut._log.info(
            f"windows {kinds}, squares counted near cycle {squares_count}, copy cycle {copy_cycle}, adjacent window counted near {adjacent_end}, "
            f"window lengths {[b - a for a, b in zip([0] + [c for c, _ in watch.ends], [c for c, _ in watch.ends])]}"
        )
        await env.until(adjacent_end + 400)
        before = await coefficients(bench)
        after_next, status_next = await watch.next()
        await env.until(after_next + 400)
        after = await coefficients(bench)
        following, _ = await watch.next()
        await env.until(following + 400)
        later = await coefficients(bench)
        await watch.next()
        state = await bench.status()
    finally:
        drive.stop()

    # The adjacent window ran the rule's share, so it lasts longer than the adjacent windows before it
    ends = [cycle for cycle, _ in watch.ends]
    target = len(kinds)
    earlier = [ends[i] - ends[i - 1] for i, kind in enumerate(kinds) if kind == ADJACENT and i > 0 and BANDWIDTH not in kinds[i + 1 : i + 2]]
    length = ends[target] - ends[target - 1]
    if not earlier or length < max(earlier) + 150:
        errors.append(f"test setup: the adjacent window after the commit took {length} cycles, the ones before {earlier}")

    if gear_tap != 0:
        errors.append(f"CAL_STATUS.GEAR_TAP {gear_tap} after the commit without TAP_EN, expected 0")
    if before != after:
        changed = sorted(key for key in before[0] if before[0][key] != after[0][key]) + sorted(key for key in before[1] if before[1][key] != after[1][key])
        errors.append(f"window {target + 2} after the adjacent window changed COEF_ACTIVE or TRIM_ACTIVE at {changed[:6]}, expected a qualifier window")
    if after[0] == later[0]:
        errors.append(f"window {target + 3} left COEF_ACTIVE unchanged, expected the squares window after the qualifier window")
    if state["state"] != STATE_ACQUIRE:
        errors.append(f"CAL_STATUS {state} at the end, expected ACQUIRE")
    dut._log.info(f"adjacent window {length} cycles against {earlier}, CAL_STATUS after the next window {status_next}")
    assert not errors, "\n".join(errors)
