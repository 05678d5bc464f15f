"""Bandwidth loop of the sequencer with the real rule engine, against the bit-exact rule of each set."""

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from cal_bench import Bench, bw_rule_model, cal_model, unpack_status

TOPLEVEL = "rsl_cal_tb"
SOURCES = [
    "rtl/pkg/rsl_pkg.sv",
    "rtl/pkg/rsl_bw_pkg.sv",
    "rtl/pkg/rsl_bw_back_pkg.sv",
    "rtl/pkg/rsl_bw_tables.sv",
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
    "rtl/core/rsl_cal_bw_front.sv",
    "rtl/core/rsl_cal_bw_direction.sv",
    "rtl/core/rsl_cal_bw_prep.sv",
    "rtl/core/rsl_cal_bw_jobs.sv",
    "rtl/core/rsl_cal_bw_operands.sv",
    "rtl/core/rsl_cal_bw_turns.sv",
    "rtl/core/rsl_cal_bw_back.sv",
    "rtl/core/rsl_cal_bandwidth.sv",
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
    "rtl/check/rsl_cal_bw_front_chk.sv",
    "rtl/check/rsl_cal_bw_front_bind.sv",
    "rtl/check/rsl_cal_bw_back_chk.sv",
    "rtl/check/rsl_cal_bw_back_bind.sv",
    "rtl/check/rsl_cal_bandwidth_chk.sv",
    "rtl/check/rsl_cal_bandwidth_bind.sv",
    "rtl/check/rsl_cal_stop_bind.sv",
    "rtl/check/rsl_trim_ctrl_bind.sv",
    "dv/unit/cal/rsl_cal_tb.sv",
]
PARAMETERS = [{"NUM_LANES": 4, "REAL_RULE": 1}, {"NUM_LANES": 8, "REAL_RULE": 1}]
TIMEOUT = 1800

BANDWIDTH = cal_model.BANDWIDTH


def loop_config(**changes):
    config = cal_model.CalConfig(rev_shift=2, rev_converge=3, skew_average=2, tap_en=True, gain_en=False, skew_en=False)
    for name, value in changes.items():
        setattr(config, name, value)
    return config


@cocotb.test()
async def rule_engine_in_the_loop(dut):
    """The sequencer drives the rule engine through the adjacent shares and the lag schedule, and the
    taps, offers, events and status follow the bit-exact rule of each set window by window."""
    bench = Bench(dut, pair=False, config=loop_config(), seed=61)
    await bench.start()
    await bench.enable()
    steps = 0
    for _ in range(160):
        before = [list(ref.tap) for ref in bench.model.sets]
        await bench.window()
        steps += sum(ref.tap != taps for ref, taps in zip(bench.model.sets, before))
    dut._log.info(f"{bench.model.bandwidth_windows} bandwidth windows, {steps} tap changes, tap gear {unpack_status(int(dut.cal_status.value))['gear_tap']}")
    assert bench.model.bandwidth_windows >= 30
    assert steps > 0, "the rule never stepped"


@cocotb.test()
async def one_tone_shuts_the_gate(dut):
    """With one tone the spread gate shuts every product-lag window, so the taps never move."""
    bench = Bench(dut, pair=False, config=loop_config(), seed=62)
    rng = np.random.default_rng(62)
    bench.spectra = [bw_rule_model.Spectrum(bench.lanes, [(1500.0, 0.2087)], rng) for _ in range(bench.set_count)]
    gated = 0

    async def count_gated():
        nonlocal gated
        while True:
            await RisingEdge(dut.clk)
            gated += int(dut.engine_done.value) and int(dut.engine_gated.value)

    await bench.start()
    cocotb.start_soon(count_gated())
    await bench.enable()
    taps = [list(ref.tap) for ref in bench.model.sets]
    for _ in range(80):
        await bench.window()
    assert bench.model.bandwidth_windows >= 16
    assert [list(ref.tap) for ref in bench.model.sets] == taps, "the taps moved on one tone"
    assert gated > 0, "the gate never reported shut"
