"""Bandwidth loop of the sequencer: rotation, lag schedule, tap steps and their gears, with the rule engine played by the testbench."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cal_bench import TAP_W, UPDATE_BUDGET, Bench, cal_model, cal_tap_model, unpack, unpack_status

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
PARAMETERS = [{"NUM_LANES": 4}, {"NUM_LANES": 8}]

BANDWIDTH = cal_model.BANDWIDTH


def tap_config(**changes):
    config = cal_model.CalConfig(rev_shift=2, rev_converge=3, skew_average=2, tap_en=True)
    for name, value in changes.items():
        setattr(config, name, value)
    return config


def offsets_only(**changes):
    """Gain and skew loops off, so the bandwidth loop is due from the first adjacent window."""
    return tap_config(gain_en=False, skew_en=False, **changes)


async def run_windows(bench, count):
    kinds = []
    for _ in range(count):
        kinds.append(bench.model.next_kind())
        await bench.window()
    return kinds


@cocotb.test()
async def rotation_when_the_loop_is_due(dut):
    """With the loop due every adjacent window is followed by a bandwidth window whose lag follows the
    schedule, and the adjacent window's share runs first for each set that updated."""
    bench = Bench(dut, pair=False, config=offsets_only(), seed=41)
    await bench.start()
    await bench.enable()
    kinds = await run_windows(bench, 64)
    first = kinds.index(cal_model.ADJACENT)
    expected = [cal_model.ADJACENT, BANDWIDTH, cal_model.QUAL, cal_model.SQUARES]
    for index, kind in enumerate(kinds[first:]):
        assert kind == expected[index % 4], f"window {first + index}: {kind}, rotation {expected[index % 4]}"
    shares = [start for start in bench.rule_starts if start[1] == 1]
    assert len(shares) >= 2 * (kinds.count(BANDWIDTH) - 1), f"{len(shares)} adjacent shares for {kinds.count(BANDWIDTH)} bandwidth windows"
    lanes = bench.lanes
    assert bench.model.lags == cal_tap_model.bandwidth_plan.lag_schedule(lanes, len(bench.model.lags))
    assert bench.rule_reads > 0


@cocotb.test()
async def rotation_before_the_last_gears(dut):
    """Until the gain and skew loops of every running set reach gear 3 no bandwidth window runs and the
    rule stays idle, and the loop starts once they are there."""
    bench = Bench(dut, pair=False, config=tap_config(), seed=42)
    await bench.start()
    await bench.enable()
    kinds = []
    for _ in range(400):
        kinds.append(bench.model.next_kind())
        due = bench.model.loop_due()
        await bench.window()
        if not due:
            assert BANDWIDTH not in kinds, "bandwidth window before the last gears"
        if kinds.count(BANDWIDTH) >= 3:
            break
    assert kinds.count(BANDWIDTH) >= 3, f"the loop did not start in {len(kinds)} windows"
    status = unpack_status(int(dut.cal_status.value))
    assert status["gear_gain"] == 3 and status["gear_skew"] == 3


@cocotb.test()
async def steps_recentre_clamp_and_gears(dut):
    """Scripted signs: the taps step, re-centre and hit a narrow clamp with CAL_IRQ_TAP_RANGE, and the
    tap gear shifts through every gear, in TRACK as well, while the sets converge without the taps."""
    bench = Bench(dut, pair=False, config=offsets_only(tap_clamp=40, gear_tap=(16, 8, 4, 2)), seed=43)
    lanes = bench.lanes
    turn = {0: 0, 1: 0}

    def scripted(index, lag, taps, window):
        # Push sub-ADC 0 up while the others go down, then dither every tap once in a while
        turn[index] += 1
        if turn[index] % 3 == 0:
            return [(-1) ** (k + turn[index]) for k in range(lanes)]
        if turn[index] % 5 == 0:
            return [0] * lanes
        return [1] + [-1] * (lanes - 1)

    bench.decide = scripted
    await bench.start()
    bench.taps = [[0] * lanes for _ in range(2)]
    dut.preset_tap.value = 0
    await bench.pulse(dut.tap_load)
    await bench.enable()

    clamped = shifted_in_track = False
    gears = set()
    for _ in range(240):
        before = [(ref.tracking, ref.gear[cal_model.TAP]) for ref in bench.model.sets]
        result = await bench.window()
        clamped |= cal_model.IRQ_TAP_RANGE in result.events
        for (tracking, gear), ref in zip(before, bench.model.sets):
            gears.add(ref.gear[cal_model.TAP])
            shifted_in_track |= tracking and ref.gear[cal_model.TAP] > gear
        if clamped and gears >= {0, 1, 2, 3} and shifted_in_track:
            break
    assert clamped, "no tap reached the clamp"
    assert gears >= {0, 1, 2, 3}, f"tap gears seen {sorted(gears)}"
    assert shifted_in_track, "no tap gear shift in TRACK"
    assert all(ref.tracking for ref in bench.model.sets)


@cocotb.test()
async def random_steps_over_many_windows(dut):
    """The default rule steps every product-lag window from the 11th bandwidth window on with random
    signs, against the model's taps, offers, events and status, on both sets."""
    bench = Bench(dut, pair=False, config=offsets_only(tap_clamp=300), seed=44)
    await bench.start()
    await bench.enable()
    await run_windows(bench, 120)
    assert bench.model.bandwidth_windows >= 25
    assert any(start[1] in (2, 3) for start in bench.rule_starts)


@cocotb.test()
async def tap_en_falls_and_rises(dut):
    """A window start that reads TAP_EN clear clears the rule and runs a qualifier window in place of
    a bandwidth window, and the loop starts its lag schedule afresh when TAP_EN is set again."""
    bench = Bench(dut, pair=False, config=offsets_only(), seed=45)
    await bench.start()
    await bench.enable()
    for _ in range(40):
        await bench.window()
        if bench.model.next_kind() == cal_model.ADJACENT and bench.model.bandwidth_windows >= 5:
            break
    clears = bench.rule_clears

    # The adjacent window reads TAP_EN set and makes the next window a bandwidth window, whose start reads it clear
    bench.change_config(tap_en=False)
    await bench.window()
    assert bench.model.bandwidth_next and bench.model.next_kind() == cal_model.QUAL
    result = await bench.window()
    assert result.kind == cal_model.QUAL, f"{result.kind} window with TAP_EN clear"
    assert bench.rule_clears > clears, "no clear of the rule"
    kinds = await run_windows(bench, 8)
    assert BANDWIDTH not in kinds
    bench.change_config(tap_en=True)
    kinds = await run_windows(bench, 12)
    assert BANDWIDTH in kinds
    assert bench.model.lags[-kinds.count(BANDWIDTH):][0] == cal_tap_model.bandwidth_plan.lag_schedule(bench.lanes, 1)[0]


@cocotb.test()
async def tap_en_falls_after_a_long_rule(dut):
    """TAP_EN cleared while an adjacent window runs a long rule share. That window's update and rule
    cycles stay within the budget of the TAP_EN it started with, and the next start runs a qualifier
    window."""
    bench = Bench(dut, pair=False, config=offsets_only(), seed=51)
    bench.rule_cycles = 450
    await bench.start()
    await bench.enable()
    for _ in range(40):
        await bench.window()
        if bench.model.next_kind() == cal_model.ADJACENT and bench.model.bandwidth_windows >= 2:
            break
    else:
        raise AssertionError("no adjacent window with the loop due")

    bench.change_config(tap_en=False)
    await bench.window()
    assert bench.model.bandwidth_next, "the adjacent window did not make the loop due"
    busy = int(dut.busy_cycles.value)
    assert busy > UPDATE_BUDGET, f"adjacent window busy for {busy} cycles, not past the update budget"
    result = await bench.window()
    assert result.kind == cal_model.QUAL, f"{result.kind} window with TAP_EN clear"


async def bandwidth_results(bench):
    """Plays windows up to a bandwidth window in which both sets run the rule, and hands the sequencer
    its results. Returns the lag."""
    dut = bench.dut
    for _ in range(40):
        model = bench.model
        ready = all(ref.verdict == 0 and not ref.window_reasons for ref in model.sets)
        if model.next_kind() == BANDWIDTH and ready:
            break
        await bench.window()
    else:
        raise AssertionError("no bandwidth window with both sets passing")
    await bench.wait_request()
    lag = int(dut.lag.value)
    stats = bench.make_stats(BANDWIDTH)
    await bench.write_bank(stats)
    await bench.pulse(dut.stats_started)
    return lag, stats


@cocotb.test()
async def enable_falls_during_the_rule(dut):
    """ENABLE cleared while the rule runs for a bandwidth window: no step, offer, event or count, and
    the loops restart from the correction's taps when ENABLE rises again."""
    bench = Bench(dut, pair=False, config=offsets_only(), seed=46)
    await bench.start()
    await bench.enable()
    for _ in range(50):
        await bench.window()
        if bench.model.bandwidth_windows >= 11:
            break
    lag, _ = await bandwidth_results(bench)
    taps = list(bench.model.sets[0].tap)
    bench.model.runs.append((0, lag, taps, [1] * bench.lanes))
    bench.rule_cycles = 300
    offers = int(dut.offer_count.value)
    windows = int(dut.cal_status.value) & 0xFFFFFFFF
    await bench.pulse(dut.stats_done)
    for _ in range(600):
        await RisingEdge(dut.clk)
        if int(dut.rule_busy.value):
            break
    else:
        raise AssertionError("the rule did not start")
    await ClockCycles(dut.clk, 20)
    await bench.disable()
    bench.events = []
    await ClockCycles(dut.clk, 600)
    assert int(dut.offer_count.value) == offers, "the dropped window made an offer"
    assert not bench.events, f"events {bench.events} from the dropped window"
    assert int(dut.cal_status.value) & 0xFFFFFFFF == windows, "the dropped window was counted"
    tap = unpack(int(dut.u_sequencer.tap.value), 2 * bench.lanes, TAP_W, signed=True)
    assert tap[: bench.lanes] == taps, f"taps {tap[:bench.lanes]} after the drop, before {taps}"
    assert not bench.rule_errors, bench.rule_errors
    bench.rule_cycles = 40
    await bench.enable()
    await run_windows(bench, 12)


@cocotb.test()
async def hold_discards_a_bandwidth_window(dut):
    """HOLD while a bandwidth window runs discards it. Leaving HOLD clears the rule, the rotation starts
    with a qualifier window, and the lag schedule starts afresh."""
    bench = Bench(dut, pair=False, config=offsets_only(), seed=47)
    await bench.start()
    await bench.enable()
    await run_windows(bench, 10)
    await bandwidth_results(bench)
    clears = bench.rule_clears
    await ClockCycles(dut.clk, 3)
    await bench.set_hold(True)
    await ClockCycles(dut.clk, 20)
    assert unpack_status(int(dut.cal_status.value))["state"] == cal_model.HOLD
    assert not bench.rule_starts or bench.rule_starts[-1][1] == 1
    await bench.set_hold(False)
    kinds = await run_windows(bench, 8)
    assert kinds[0] == cal_model.QUAL
    assert BANDWIDTH in kinds
    assert bench.rule_clears > clears, "no clear of the rule when HOLD cleared"
    assert bench.model.lags[-kinds.count(BANDWIDTH)] == cal_tap_model.bandwidth_plan.lag_schedule(bench.lanes, 1)[0]


@cocotb.test()
async def frozen_partner_leaves_the_loop_due(dut):
    """A set that is overloaded in every adjacent and bandwidth window is frozen there, so it neither
    keeps the loop from being due nor runs the rule, while its partner runs the loop alone."""
    bench = Bench(dut, pair=False, config=offsets_only(), seed=50)
    await bench.start()
    await bench.enable()
    bench.sources[1].overrange = 64
    kinds = await run_windows(bench, 24)
    assert kinds.count(BANDWIDTH) >= 4
    assert bench.rule_starts and all(start[0] == 0 for start in bench.rule_starts), f"rule starts {bench.rule_starts[:6]}"


@cocotb.test()
async def pair_mode_holds_the_taps(dut):
    """In pair mode TAP_EN is ignored: no bandwidth window, no rule start, and every offer carries the
    taps the set loaded."""
    bench = Bench(dut, pair=True, config=offsets_only(), seed=48)
    await bench.start()
    await bench.enable()
    kinds = await run_windows(bench, 24)
    assert BANDWIDTH not in kinds
    assert not bench.rule_starts
    assert unpack_status(int(dut.cal_status.value))["gear_tap"] == 0


@cocotb.test()
async def long_rule_within_the_budget(dut):
    """A rule that stays busy for 450 cycles per run, twice the small build's product-lag window for
    both sets, keeps each window's enables within the budget that the loop allows."""
    bench = Bench(dut, pair=False, config=offsets_only(), seed=49)
    bench.rule_cycles = 450
    await bench.start()
    await bench.enable()
    await run_windows(bench, 16)
    assert bench.busy_by_kind.get(BANDWIDTH, 0) > 800
