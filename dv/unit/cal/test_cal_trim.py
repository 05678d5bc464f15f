"""Sequencer with the real trim controller: commits that clear ENABLE around a skew update."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from cal_bench import TRIM_W, Bench, cal_model, pack, unpack
from test_cal_sequencer import play_until_adjacent

TOPLEVEL = "rsl_cal_tb"
SOURCES = [
    "rtl/pkg/rsl_pkg.sv",
    "rtl/if/rsl_stats_if.sv",
    "rtl/if/rsl_coef_if.sv",
    "rtl/if/rsl_trim_if.sv",
    "rtl/if/rsl_cal_skew_if.sv",
    "rtl/if/rsl_cal_arith_if.sv",
    "rtl/if/rsl_cal_tap_if.sv",
    "rtl/if/rsl_csr_if.sv",
    "rtl/lib/rsl_sync.sv",
    "rtl/core/rsl_cal_wide.sv",
    "rtl/core/rsl_cal_mult.sv",
    "rtl/core/rsl_cal_bw_mult.sv",
    "rtl/core/rsl_cal_gears.sv",
    "rtl/core/rsl_cal_skew.sv",
    "rtl/core/rsl_cal_stop.sv",
    "rtl/core/rsl_cal_apply.sv",
    "rtl/core/rsl_cal_update.sv",
    "rtl/core/rsl_cal_lags.sv",
    "rtl/core/rsl_qualifier.sv",
    "rtl/core/rsl_cal_share.sv",
    "rtl/core/rsl_cal_sets.sv",
    "rtl/core/rsl_cal_sequencer.sv",
    "rtl/core/rsl_trim_ctrl.sv",
    "rtl/check/rsl_chk_start.sv",
    "rtl/check/rsl_cal_chk.sv",
    "rtl/check/rsl_cal_sets_chk.sv",
    "rtl/check/rsl_cal_skew_chk.sv",
    "rtl/check/rsl_cal_stop_chk.sv",
    "rtl/check/rsl_cal_apply_chk.sv",
    "rtl/check/rsl_trim_ctrl_chk.sv",
    "rtl/check/rsl_cal_bind.sv",
    "rtl/check/rsl_cal_stop_bind.sv",
    "rtl/check/rsl_trim_ctrl_bind.sv",
    "dv/unit/cal/rsl_cal_tb.sv",
]
PARAMETERS = [{"NUM_LANES": 4, "REAL_TRIM": 1}, {"NUM_LANES": 8, "REAL_TRIM": 1}]

SEED = 19

# The copy cycle of the commit, counted from the cycle in which evt_window is high. That cycle is
# the first one in W_TRIM, so offset 0 is the race: the update goes out with busy low in the copy
# cycle and the commit's manual offer makes the controller busy one cycle later.
OFFSETS = (-1, 0, 1, 2, 5, 40)


async def adjacent_results(bench):
    """Runs to an adjacent window with a skew update for both sets and hands over its results.
    Returns the model's result."""
    dut = bench.dut
    await bench.enable()
    await play_until_adjacent(bench)
    await bench.wait_request()
    stats = bench.make_stats(cal_model.ADJACENT)
    await bench.write_bank(stats)
    await bench.pulse(dut.stats_started)
    await ClockCycles(dut.clk, 3)
    await bench.pulse(dut.stats_done)
    return bench.model.step(stats)


async def window_event_delay(dut, limit=4096):
    """Cycles from now to the cycle with evt_window high."""
    for cycles in range(limit):
        await ReadOnly()
        if int(dut.evt_window.value):
            return cycles
        await RisingEdge(dut.clk)
    raise AssertionError("no window event")


async def fresh_bench(dut, started):
    bench = Bench(dut, pair=False, seed=SEED)
    trims = [[128] * bench.lanes for _ in range(2)]
    if started:
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await bench.restart(trims=trims)
    else:
        await bench.start(trims=trims)
    return bench


@cocotb.test()
async def enable_cleared_around_trim_update(dut):
    """A commit clearing ENABLE is copied in each cycle around the sequencer's trim update. The
    manual trims must win, and ENABLE set again must restart the windows."""
    lanes = int(dut.NUM_LANES.value)

    # Reference run: the same seed gives the same window, so the event comes at a fixed delay
    bench = await fresh_bench(dut, started=False)
    await adjacent_results(bench)
    delay = await window_event_delay(dut)
    await RisingEdge(dut.clk)
    assert int(dut.u_sequencer.skew_updated.value), "the adjacent window made no skew update"
    dut._log.info(f"window event {delay} cycles after the results")

    rng = np.random.default_rng(SEED)
    raced = False
    for offset in OFFSETS:
        bench = await fresh_bench(dut, started=True)
        manual = [[int(v) for v in rng.integers(100, 156, lanes)] for _ in range(2)]
        await adjacent_results(bench)
        dut.preset_trim.value = pack([v for row in manual for v in row], TRIM_W)

        # Copy cycle: commit_applied high, ENABLE low from the next cycle on
        await ClockCycles(dut.clk, delay + offset)
        await ReadOnly()
        in_trim = bool(int(dut.evt_window.value)) and int(dut.u_sequencer.skew_updated.value) != 0
        if offset == 0:
            assert in_trim and not int(dut.trim_busy.value), "the copy cycle missed W_TRIM with busy low"
            raced = True
        await Timer(1, unit="ns")
        dut.commit_applied.value = 1
        await RisingEdge(dut.clk)
        dut.commit_applied.value = 0
        await bench.disable()

        # Every load ends, with the manual codes on the bus and no window request
        for _ in range(2000):
            await RisingEdge(dut.clk)
            assert not int(dut.request.value), f"offset {offset}: window requested with ENABLE clear"
            if not int(dut.trim_busy.value) and not int(dut.trim_load.value):
                break
        await ClockCycles(dut.clk, 40)
        assert not int(dut.trim_busy.value) and not int(dut.trim_load.value), f"offset {offset}: trim loads never ended"
        codes = unpack(int(dut.trim_code.value), 2 * lanes, TRIM_W)
        assert codes == manual[0] + manual[1], f"offset {offset}: trims {codes}, manual codes {manual}"

        # ENABLE again restarts the loops from the manual trims
        for ref, codes in zip(bench.model.sets, manual):
            ref.trim = list(codes)
        await bench.enable()
        for _ in range(4):
            await bench.window()
        dut._log.info(f"offset {offset}: manual trims kept, windows restarted")
    assert raced
