"""Calibration sequencer and qualifier against the reference model, window by window."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from cal_bench import GAIN_W, OFFSET_W, TAP_W, TRIM_W, Bench, Source, analog, cal_model, cal_tap_model, pack, unpack, unpack_status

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

LONG = os.environ.get("RSL_LONG") == "1"


def fast_config(**changes):
    config = cal_model.CalConfig(rev_shift=2, rev_converge=3, skew_average=2)
    for name, value in changes.items():
        setattr(config, name, value)
    return config


async def acquire(dut, pair, windows, seed):
    bench = Bench(dut, pair=pair, seed=seed)
    await bench.start()
    await bench.enable()
    for _ in range(windows):
        await bench.window()
    dut._log.info(f"{windows} windows, enable cycles per window kind {bench.busy_by_kind}")
    return bench


@cocotb.test()
async def acquire_channels(dut):
    """Two reference sets, one per channel, from random coefficients and trims."""
    await acquire(dut, pair=False, windows=45, seed=3)


@cocotb.test()
async def acquire_pair(dut):
    """One reference set over both channels in merged order."""
    await acquire(dut, pair=True, windows=45, seed=4)


async def converge(dut, pair, seed):
    bench = Bench(dut, pair=pair, config=fast_config(), seed=seed)
    await bench.start()
    await bench.enable()
    for _ in range(400):
        await bench.window()
        if bench.model.state == cal_model.TRACK:
            break
    assert bench.model.state == cal_model.TRACK, "model never converged"

    # Tracking rate: (I - 1) * (2^w + 512) cycles from the end of one update to the next request
    gap = (max(bench.config.track_interval, 16) - 1) * ((1 << bench.config.log2n) + 512)
    for _ in range(6):
        start = cocotb.utils.get_sim_time(unit="ns")
        await bench.window()
        await bench.wait_request()
        cycles = (cocotb.utils.get_sim_time(unit="ns") - start) / 10
        assert cycles >= gap, f"tracking gap {cycles} cycles, at least {gap} expected"
    dut._log.info(f"TRACK after {bench.windows} windows, update enable at most {bench.busy_max} cycles")


@cocotb.test()
async def converge_and_track(dut):
    """Gears shift down, the group converges and TRACK runs at the tracking rate."""
    await converge(dut, pair=False, seed=5)


@cocotb.test()
async def converge_pair(dut):
    await converge(dut, pair=True, seed=6)


@cocotb.test()
async def random_scenarios(dut):
    """Random tones, pair mode, gear tables and clipping bursts, each against a fresh model."""
    rng = np.random.default_rng(20)
    bench = None
    for run in range(12 if LONG else 3):
        config = cal_model.CalConfig(
            gear_offset=tuple(int(v) for v in sorted(rng.integers(1, 24, 4), reverse=True)),
            gear_gain=tuple(int(v) for v in sorted(rng.integers(1, 96, 4), reverse=True)),
            gear_skew=tuple(int(v) for v in sorted(rng.integers(1, 9, 4), reverse=True)),
            rev_shift=int(rng.integers(1, 5)),
            rev_converge=int(rng.integers(1, 6)),
            skew_average=int(rng.integers(0, 5)),
            trim_min=int(rng.integers(100, 124)),
            trim_max=int(rng.integers(132, 156)),
        )
        pair = bool(rng.integers(0, 2))
        bench = Bench(dut, pair=pair, config=config, frequency=float(rng.uniform(0.02, 0.48)), seed=30 + run)
        await bench.begin(running=run > 0)
        await bench.enable()
        clip = int(rng.integers(5, 20))
        for window in range(60 if LONG else 30):
            bench.sources[0].overrange = 30 if clip <= window < clip + 3 else 0
            await bench.window()
        dut._log.info(f"run {run}: pair {pair}, enable cycles per window kind {bench.busy_by_kind}")


@cocotb.test()
async def freeze_reasons(dut):
    """Tone on an exclusion, low power and overload each freeze their own set only."""
    bench = Bench(dut, pair=False, seed=7)
    await bench.start()
    await bench.enable()
    lanes = bench.set_lanes

    # A tone at fs/(2M) on channel 0 freezes its set; channel 1 keeps updating
    bench.sources[0].adc.tones[0].frequency = 1 / (2 * lanes)
    for _ in range(6):
        await bench.window()
    assert bench.model.sets[0].verdict & cal_model.FREEZE_TONE
    assert not bench.model.sets[1].verdict

    # A tone at 2 fs/(2M) is seen by the even test
    bench.sources[0].adc.tones[0].frequency = 2 / (2 * lanes)
    for _ in range(3):
        await bench.window()
    assert bench.model.sets[0].verdict & cal_model.FREEZE_TONE

    # Just outside the band the freeze lifts
    bench.sources[0].adc.tones[0].frequency = 1 / (2 * lanes) + 0.003
    for _ in range(3):
        await bench.window()
    assert not bench.model.sets[0].verdict

    # Low power on channel 1
    bench.sources[1].adc.tones[0].amplitude = 4.0
    for _ in range(3):
        await bench.window()
    assert bench.model.sets[1].verdict & cal_model.FREEZE_POWER
    bench.sources[1].adc.tones[0].amplitude = 1825.0

    # Overload in every window of channel 0
    bench.sources[0].overrange = 40
    for _ in range(4):
        await bench.window()
    bench.sources[0].overrange = 0
    for _ in range(4):
        await bench.window()


@cocotb.test()
async def all_frozen_tracking_rate(dut):
    """With every set frozen, qualifier windows repeat at the tracking rate until one passes."""
    bench = Bench(dut, pair=False, seed=8)
    await bench.start()
    await bench.enable()
    for source in bench.sources:
        source.adc.tones[0].frequency = 1 / (2 * bench.set_lanes)
    await bench.window()
    assert all(ref.verdict for ref in bench.model.sets)
    gap = 15 * ((1 << bench.config.log2n) + 512)
    for _ in range(3):
        start = cocotb.utils.get_sim_time(unit="ns")
        await bench.wait_request()
        cycles = (cocotb.utils.get_sim_time(unit="ns") - start) / 10
        assert cycles >= gap - 2, f"gap {cycles} cycles, {gap} expected"
        await bench.window()
    bench.sources[1].adc.tones[0].frequency = 0.21
    for _ in range(4):
        await bench.window()


@cocotb.test()
async def band_freeze(dut):
    """A weak tone at an odd band centre freezes its set from the squares window until the tone goes."""
    bench = Bench(dut, pair=False, seed=10)
    await bench.start()
    await bench.enable()
    lanes = bench.set_lanes
    main = bench.sources[0].adc.tones[0]
    main.frequency = 0.2
    for _ in range(4):
        await bench.window()

    # 30 dB down on channel 0, then near the threshold (53 dB down) on both
    weak = [analog.Tone(main.amplitude * 10 ** (-30 / 20), 1 / (2 * lanes), 0.4)]
    bench.sources[0].adc.tones += weak
    for _ in range(6):
        await bench.window()
    assert bench.model.sets[0].in_band and not bench.model.sets[1].in_band
    weak[0].amplitude = main.amplitude * 10 ** (-53 / 20)
    bench.sources[1].adc.tones.append(analog.Tone(weak[0].amplitude, 3 / (2 * lanes), 1.1))
    for _ in range(6):
        await bench.window()

    # Both sets frozen by the band test run at the tracking rate, and the freeze lifts without the tone
    weak[0].amplitude = main.amplitude * 10 ** (-30 / 20)
    bench.sources[1].adc.tones[-1].amplitude = weak[0].amplitude
    for _ in range(4):
        await bench.window()
    assert all(ref.in_band for ref in bench.model.sets)
    gap = 15 * ((1 << bench.config.log2n) + 512)
    for _ in range(2):
        start = cocotb.utils.get_sim_time(unit="ns")
        await bench.wait_request()
        cycles = (cocotb.utils.get_sim_time(unit="ns") - start) / 10
        assert cycles >= gap - 2, f"gap {cycles} cycles with both sets band-frozen, {gap} expected"
        await bench.window()
    bench.sources[0].adc.tones.pop()
    bench.sources[1].adc.tones.pop()
    for _ in range(4):
        await bench.window()
    assert not any(ref.in_band for ref in bench.model.sets)


@cocotb.test()
async def band_freeze_pair(dut):
    """In pair mode the band test looks at the odd multiples of fs/(4L) of the merged stream."""
    bench = Bench(dut, pair=True, seed=11)
    await bench.start()
    await bench.enable()
    source = bench.sources[0]
    main = source.adc.tones[0]
    main.frequency = 0.2
    for _ in range(4):
        await bench.window()
    source.adc.tones.append(analog.Tone(main.amplitude * 10 ** (-30 / 20), 3 / (2 * bench.set_lanes), 0.4))
    for _ in range(6):
        await bench.window()
    assert bench.model.sets[0].in_band
    source.adc.tones.pop()
    for _ in range(4):
        await bench.window()
    assert not bench.model.sets[0].in_band


@cocotb.test()
async def hold_enable_and_discard(dut):
    """HOLD discards the running window and resumes with a qualifier window; ENABLE restarts the loops."""
    bench = Bench(dut, pair=False, seed=9)
    await bench.start()
    await bench.enable()
    for _ in range(7):
        await bench.window()

    # Discarded windows repeat their kind
    await bench.window(discard=True)
    await bench.window(discard=True)
    for _ in range(2):
        await bench.window()

    # HOLD while a window is requested
    await bench.wait_request()
    await bench.set_hold(True)
    await ClockCycles(dut.clk, 5)
    assert int(dut.request.value) == 0
    assert unpack_status(int(dut.cal_status.value))["state"] == cal_model.HOLD
    assert int(dut.stats_enable.value) == 0
    await bench.set_hold(False)
    for _ in range(6):
        await bench.window()

    # ENABLE falls while an update runs: the window is dropped, with no offer, trim move or event
    await bench.wait_request()
    stats = bench.make_stats(bench.model.next_kind())
    await bench.write_bank(stats)
    await bench.pulse(dut.stats_started)
    await bench.pulse(dut.stats_done)
    offers = int(dut.offer_count.value)
    trims = int(dut.trim_update_count.value)
    await ClockCycles(dut.clk, 30)
    await bench.disable()
    bench.events = []
    await ClockCycles(dut.clk, 600)
    assert int(dut.offer_count.value) == offers
    assert int(dut.trim_update_count.value) == trims
    assert not bench.events
    assert int(dut.request.value) == 0

    # ENABLE rises again: the loops restart from the active coefficients
    await bench.enable()
    for _ in range(6):
        await bench.window()

    # ENABLE falls and rises between windows
    await bench.disable()
    await ClockCycles(dut.clk, 20)
    assert unpack_status(int(dut.cal_status.value))["state"] == cal_model.IDLE
    await bench.enable()
    for _ in range(6):
        await bench.window()


@cocotb.test()
async def taps_loaded_with_the_coefficients(dut):
    """Offers carry the committed manual taps of the moment the loops loaded their coefficients.
    Taps that change while the loops run wait for the next load."""
    bench = Bench(dut, pair=False, seed=31)
    await bench.start()
    lanes = bench.lanes

    async def new_taps():
        bench.taps = [[int(v) for v in bench.tap_rng.integers(-2048, 2048, lanes)] for _ in range(2)]
        dut.preset_tap.value = pack([v for row in bench.taps for v in row], TAP_W)
        await bench.pulse(dut.tap_load)

    async def windows_with_offers():
        before = unpack(int(dut.offer_count.value), 2, 16)
        for _ in range(40):
            await bench.window()
            after = unpack(int(dut.offer_count.value), 2, 16)
            if all(a > b for a, b in zip(after, before)):
                return
        assert False, f"offers {before} -> {after} in 40 windows, too few to check"

    await bench.enable()
    await windows_with_offers()

    # Running loops keep the taps they loaded
    await new_taps()
    await windows_with_offers()

    # ENABLE rising loads the present ones
    await bench.disable()
    await ClockCycles(dut.clk, 20)
    await new_taps()
    await bench.enable()
    await windows_with_offers()


@cocotb.test()
async def register_variants(dut):
    """Longer windows, other gear tables, disabled quantities and a narrow trim range."""
    rng = np.random.default_rng(10)
    config = cal_model.CalConfig(
        log2n=11,
        track_interval=20,
        gear_offset=(12, 6, 3, 1),
        gear_gain=(40, 10, 5, 2),
        gear_skew=(6, 3, 2, 1),
        rev_shift=3,
        rev_converge=4,
        skew_average=3,
        trim_min=120,
        trim_max=136,
        qual_ovr=8,
        qual_power=100,
        qual_tone_c=65400,
    )
    bench = Bench(dut, pair=bool(rng.integers(0, 2)), config=config, seed=11)
    await bench.start()
    await bench.enable()
    for _ in range(40):
        await bench.window()

    # Gains off, then offsets off, read at the next window start
    bench.change_config(gain_en=False)
    for _ in range(9):
        await bench.window()
    bench.change_config(gain_en=True, offset_en=False)
    for _ in range(9):
        await bench.window()
    bench.change_config(offset_en=True, skew_en=False, log2n=10)
    for _ in range(9):
        await bench.window()
    await RisingEdge(dut.clk)


class StopCounter:
    """Counts the model's gear-3 holds, releases, hold-limit clears and scale clears while in use."""

    def __enter__(self):
        self.stop_signs = cal_model.ReferenceSet.stop_signs
        self.update_skew = cal_model.ReferenceSet.update_skew
        self.reset()
        counter = self

        def stop_signs(ref, sums):
            held, count = list(ref.stop_hold), list(ref.stop_count)
            signs = counter.stop_signs(ref, sums)
            for k, (total, s) in enumerate(zip(sums, signs)):
                if total == 0:
                    continue
                if held[k]:
                    counter.releases += s != 0
                    counter.limits += s == 0 and count[k] == cal_model.STOP_HOLD_LIMIT - 1
                    counter.held += s == 0
                elif ref.stop_hold[k]:
                    counter.holds += 1
                    counter.held += s == 0
            return signs

        def update_skew(ref, stats, config, shifting):
            scale = (stats.log2n, max(config.skew_average, 1))
            if ref.skew_scale is not None and scale != ref.skew_scale:
                state = (ref.stop_direction, ref.stop_left, ref.stop_hold, ref.stop_count)
                counter.rescales.append((any(any(values) for values in state), ref.skew_count))
            return counter.update_skew(ref, stats, config, shifting)

        cal_model.ReferenceSet.stop_signs = stop_signs
        cal_model.ReferenceSet.update_skew = update_skew
        return self

    def __exit__(self, *args):
        cal_model.ReferenceSet.stop_signs = self.stop_signs
        cal_model.ReferenceSet.update_skew = self.update_skew

    def reset(self):
        self.holds = self.releases = self.limits = self.held = 0
        self.rescales = []


@cocotb.test()
async def trims_near_the_range(dut):
    """Near 0.47 fs, one sub-ADC 80 codes from the rest in a range of 100 codes: the stop rule
    holds some trims, the others move away from the limit and the limit is not held."""
    with StopCounter() as counter:
        for pair in (False, True):
            bench = Bench(dut, pair=pair, config=fast_config(trim_min=100, trim_max=200), frequency=0.47, seed=12)
            for source in bench.sources:
                skews = np.full(bench.set_lanes, -40 * source.trim_scale)
                skews[0] = -skews[0]
                source.adc.skews = skews
            await bench.begin(running=pair)
            await bench.enable()
            at_limit = 0
            for _ in range(200):
                await bench.window()
                at_limit += bench.model.sets[0].trim[0] == bench.config.trim_min
            assert bench.model.sets[0].gear["skew"] == cal_model.LAST_GEAR
            assert at_limit > 20, f"sub-ADC 0 sat at MIN in {at_limit} windows only"
            assert max(bench.model.sets[0].trim) >= 175
    assert counter.held, "no skew sign was held by the stop rule"
    dut._log.info(f"{counter.holds} holds, {counter.held} signs held, {counter.releases} releases")


@cocotb.test()
async def stop_hold_limit_and_rescale(dut):
    """A trim held for 16 gear-3 updates forgets its stop state, and a new window length or
    SKEW_AVERAGE clears the stop state and drops the partial sum, in both set layouts."""
    with StopCounter() as counter:
        for pair in (False, True):
            bench = Bench(dut, pair=pair, config=fast_config(skew_average=1), frequency=0.2, seed=14)
            await bench.begin(running=pair)
            await bench.enable()
            counter.reset()
            for _ in range(300):
                await bench.window()
                if counter.limits:
                    break
            assert counter.limits, "no trim reached the hold limit"

            # A longer window clears a stop state that is in use
            bench.change_config(log2n=11)
            for _ in range(12):
                await bench.window()
            assert any(state for state, _ in counter.rescales), "the new window length cleared no stop state"

            # SKEW_AVERAGE 0 acts as 1, so it clears nothing
            cleared = len(counter.rescales)
            bench.change_config(skew_average=0)
            for _ in range(6):
                await bench.window()
            assert len(counter.rescales) == cleared

            # A new average in the middle of a sum drops the partial sum
            bench.change_config(skew_average=3)
            for _ in range(30):
                await bench.window()
                if bench.model.sets[0].skew_count:
                    break
            assert bench.model.sets[0].skew_count, "no partial sum to drop"
            bench.change_config(skew_average=2)
            for _ in range(6):
                await bench.window()
            assert any(partial for _, partial in counter.rescales[cleared:]), "no partial sum was dropped"
            dut._log.info(f"pair {pair}: {counter.limits} hold-limit clears, {len(counter.rescales)} scale clears")


def extreme_stats(rng, kind, lanes, log2n):
    """Window results near the widths of the Statistics table, with a loose correlation between neighbours."""
    count = 1 << log2n
    squares = [int(v) for v in rng.integers(1 << 46, 1 << 50, lanes)]
    stats = cal_model.WindowStats(kind=kind, log2n=log2n, ovr=[int(v) for v in rng.integers(0, 3, lanes)])
    if kind == cal_model.QUAL:
        stats.diff_sq = [int(v) for v in rng.integers(1 << 49, 1 << 51, lanes)]
        stats.sum_sq = [int(v) for v in rng.integers(1 << 49, 1 << 51, lanes)]
        stats.pair_sum = [int(rng.integers(-(1 << 35), 1 << 35)) for _ in range(lanes)]
        return stats
    stats.total = [int(rng.integers(-(1 << 34), 1 << 34)) for _ in range(lanes)]
    if kind == cal_model.SQUARES:
        stats.product = squares
        stats.alternating = [int(rng.integers(-(1 << 20), 1 << 20)) for _ in range(lanes)]
    else:
        stats.square = squares
        stats.product = [int(rng.uniform(-0.9, 0.9) * (squares[k] * squares[(k + 1) % lanes]) ** 0.5) for k in range(lanes)]
    assert all(abs(v) < count << 16 for v in stats.pair_sum)
    return stats


@cocotb.test()
async def longest_window_extremes(dut):
    """A window length code above 10 runs w = 20, here with results near full width."""
    rng = np.random.default_rng(13)
    bench = Bench(dut, pair=False, config=cal_model.CalConfig(log2n=20), seed=13)
    bench.log2_field = 13
    await bench.start()
    await bench.enable()
    for _ in range(12):
        kind = bench.model.next_kind()
        stats = [extreme_stats(rng, kind, bench.set_lanes, 20) for _ in range(bench.set_count)]
        await bench.window(stats=stats)
    assert all(ref.verdict == 0 for ref in bench.model.sets), "the extreme windows should pass the qualifier"
    assert sum(unpack(int(dut.offer_count.value), 2, 16)) > 0
    assert int(dut.trim_update_count.value) > 0


@cocotb.test()
async def reset_mid_update(dut):
    """A core reset in the middle of an update leaves IDLE with no request, offer or trim move."""
    bench = Bench(dut, pair=False, seed=12)
    await bench.start()
    await bench.enable()
    for _ in range(4):
        await bench.window()

    # Reset while the adjacent window's update runs
    await bench.wait_request()
    kind = bench.model.next_kind()
    stats = bench.make_stats(kind)
    await bench.write_bank(stats)
    await bench.pulse(dut.stats_started)
    await bench.pulse(dut.stats_done)
    # The squares window's band test runs before its update, up to the 496-cycle budget
    for _ in range(600):
        await RisingEdge(dut.clk)
        if int(dut.u_sequencer.update_active.value):
            break
    assert int(dut.u_sequencer.update_active.value), "no update to interrupt"
    await ClockCycles(dut.clk, 7)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await Timer(1, unit="ns")
    assert int(dut.request.value) == 0
    assert int(dut.stats_enable.value) == 0
    dut.rst_n.value = 1
    bench.enabled = False
    bench.drive_config()
    await ClockCycles(dut.clk, 50)
    assert int(dut.request.value) == 0
    assert int(dut.offer_count.value) == 0
    assert int(dut.trim_update_count.value) == 0
    assert unpack_status(int(dut.cal_status.value))["state"] == cal_model.IDLE

    # Enabling again starts the loops from the active coefficients and trims
    lanes = bench.lanes
    offsets = unpack(int(dut.active_offset.value), 2 * lanes, OFFSET_W, signed=True)
    gains = unpack(int(dut.active_gain.value), 2 * lanes, GAIN_W)
    trims = unpack(int(dut.trim_code.value), 2 * lanes, TRIM_W)
    bench.initial = tuple([values[ch * lanes : (ch + 1) * lanes] for ch in range(2)] for values in (offsets, gains, trims))
    bench.model = None
    await bench.enable()
    for _ in range(8):
        await bench.window()


@cocotb.test()
async def skew_step_above_fifteen(dut):
    """Skew gear steps above 15 codes act as 15, in the moves and in the re-centering sum."""
    config = cal_model.CalConfig(gear_skew=(40, 32, 24, 20))
    bench = Bench(dut, pair=False, config=config, seed=15)
    await bench.start()
    await bench.enable()
    for _ in range(30):
        await bench.window()


async def play_until_adjacent(bench):
    """Plays windows until the next one is an adjacent window whose update runs for every set."""
    for _ in range(30):
        model = bench.model
        ready = all(ref.verdict == 0 and not ref.window_reasons and ref.squares is not None for ref in model.sets)
        if model.next_kind() == cal_model.ADJACENT and ready:
            return
        await bench.window()
    raise AssertionError("no adjacent window with an update for every set")


async def results_in(bench):
    """Requests the next window and hands the sequencer its results. Returns the statistics."""
    dut = bench.dut
    await bench.wait_request()
    stats = bench.make_stats(bench.model.next_kind())
    await bench.write_bank(stats)
    await bench.pulse(dut.stats_started)
    await bench.pulse(dut.stats_done)
    for _ in range(600):
        await RisingEdge(dut.clk)
        if int(dut.u_sequencer.update_active.value):
            return stats
    raise AssertionError("no update started")


@cocotb.test()
async def hold_pulse_during_update(dut):
    """HOLD set and cleared while an adjacent window is processed: the window's updates and offers
    complete for both sets, and the next window is a qualifier window."""
    bench = Bench(dut, pair=False, seed=16)
    await bench.start()
    await bench.enable()
    await play_until_adjacent(bench)

    # HOLD comes after the results are in, so the model makes the window's updates first
    offers_before = unpack(int(dut.offer_count.value), 2, 16)
    trims_before = int(dut.trim_update_count.value)
    coefs_before = [bench.channel_arrays([r.offset for r in bench.model.sets]), bench.channel_arrays([r.gain for r in bench.model.sets])]
    stats = await results_in(bench)
    result = bench.model.step(stats)
    await ClockCycles(dut.clk, 5)
    await bench.set_hold(True)
    await ClockCycles(dut.clk, 3)
    await bench.set_hold(False)
    await cocotb.triggers.First(RisingEdge(dut.evt_window), ClockCycles(dut.clk, 4096))
    await ClockCycles(dut.clk, 4)

    offsets = bench.channel_arrays([r.offset for r in bench.model.sets])
    gains = bench.channel_arrays([r.gain for r in bench.model.sets])
    offers = unpack(int(dut.offer_count.value), 2, 16)
    offered_offset = unpack(int(dut.offered_offset.value), 2 * bench.lanes, OFFSET_W, signed=True)
    for ch in range(2):
        changed = offsets[ch] != coefs_before[0][ch] or gains[ch] != coefs_before[1][ch]
        assert offers[ch] - offers_before[ch] == int(changed), f"channel {ch}: {offers[ch] - offers_before[ch]} offers, model change {changed}"
        if changed:
            lanes = slice(ch * bench.lanes, (ch + 1) * bench.lanes)
            assert offered_offset[lanes] == offsets[ch], f"channel {ch}: offsets {offered_offset[lanes]}, model {offsets[ch]}"
    if any(result.trims_changed):
        for _ in range(200):
            if int(dut.trim_update_count.value) != trims_before:
                break
            await RisingEdge(dut.clk)
        bench.trim_time = cocotb.utils.get_sim_time(unit="ns")
        await ClockCycles(dut.clk, 2)
    bench.check_trims()

    # Back from HOLD the rotation starts again with a qualifier window
    for _ in range(4):
        await bench.window()


@cocotb.test()
async def enable_pulse_during_update(dut):
    """ENABLE cleared and set again while a window is processed: that window is dropped with no
    offer, trim move or window count, and the loops restart with a qualifier window."""
    bench = Bench(dut, pair=False, seed=17)
    await bench.start()
    await bench.enable()
    await play_until_adjacent(bench)

    offers = int(dut.offer_count.value)
    trims = int(dut.trim_update_count.value)
    await results_in(bench)
    await ClockCycles(dut.clk, 5)
    await bench.disable()
    await ClockCycles(dut.clk, 3)
    await bench.enable()

    counted = 0
    for _ in range(1000):
        await RisingEdge(dut.clk)
        counted += int(dut.evt_window.value)
    assert counted == 0, f"the dropped window was counted {counted} times"
    assert int(dut.offer_count.value) == offers, "the dropped window made an offer"
    assert int(dut.trim_update_count.value) == trims, "the dropped window moved the trims"
    for _ in range(4):
        await bench.window()


@cocotb.test()
async def clamp_only_load_settles(dut):
    """A skew update that moves no trim but brings one back inside MIN..MAX loads the trims, so the
    next window waits the settle time as after any other load."""
    config = cal_model.CalConfig(trim_max=150)
    bench = Bench(dut, pair=False, config=config, seed=18)
    lanes = bench.lanes
    trims = [[128] * lanes for _ in range(2)]
    trims[0][0], trims[0][1] = 200, 56
    await bench.start(trims=trims)
    await bench.enable()
    await play_until_adjacent(bench)

    # Equal squares and products give every position error 0, so no trim moves
    stats = bench.make_stats(cal_model.ADJACENT)
    for window in stats:
        window.square = [int(np.mean(window.square))] * bench.set_lanes
        window.product = [int(np.mean(window.product))] * bench.set_lanes
    result = await bench.window(stats=stats)
    assert result.trims_changed[0], "the model should clamp sub-ADC 0 of channel 0"
    assert bench.model.sets[0].trim[0] == 150
    await bench.window()


@cocotb.test()
async def pair_change_during_update(dut):
    """A pair-mode change while a window is processed drops that window, and the group restarts in
    pair mode from the coefficients the corrections hold, with a qualifier window."""
    bench = Bench(dut, pair=False, seed=22)
    await bench.start()
    await bench.enable()
    await play_until_adjacent(bench)

    offers = int(dut.offer_count.value)
    trims = int(dut.trim_update_count.value)
    await results_in(bench)
    await ClockCycles(dut.clk, 5)
    dut.pair_mode.value = 1

    counted = 0
    for _ in range(1000):
        await RisingEdge(dut.clk)
        counted += int(dut.evt_window.value)
    assert counted == 0, f"the dropped window was counted {counted} times"
    assert int(dut.offer_count.value) == offers, "the dropped window made an offer"
    assert int(dut.trim_update_count.value) == trims, "the dropped window moved the trims"

    # One pair set from the channels' present coefficients and trims
    lanes = bench.lanes
    offsets = bench.channel_arrays([r.offset for r in bench.model.sets])
    gains = bench.channel_arrays([r.gain for r in bench.model.sets])
    codes = unpack(int(dut.trim_code.value), 2 * lanes, TRIM_W)
    bench.pair = True
    bench.set_lanes = 2 * lanes
    bench.set_count = 1
    bench.sources = [Source(bench.set_lanes, 0.1234, seed=220)]
    bench.model = cal_tap_model.BenchSequencer(
        bench.config,
        bench.set_lanes,
        decide=bench.decide,
        sets=1,
        pair=True,
        offsets=bench.set_arrays(offsets),
        gains=bench.set_arrays(gains),
        trims=bench.set_arrays([codes[:lanes], codes[lanes:]]),
    )
    bench.model.enable(taps=bench.set_arrays(bench.taps))
    for _ in range(8):
        await bench.window()


@cocotb.test()
async def enable_with_manual_offer(dut):
    """ENABLE rises while a manual set offered with it is still pending in the corrections. The
    first window starts after the set is taken, so the loops start from the manual set."""
    bench = Bench(dut, pair=False, seed=21)
    await bench.start()
    lanes = bench.lanes
    offsets = [[int(v) for v in bench.rng.integers(-60, 60, lanes)] for _ in range(2)]
    gains = [[int(v) for v in bench.rng.integers(15800, 17000, lanes)] for _ in range(2)]
    dut.preset_offset.value = pack([v for row in offsets for v in row], OFFSET_W)
    dut.preset_gain.value = pack([v for row in gains for v in row], GAIN_W)
    bench.initial = (offsets, gains, bench.initial[2])
    dut.manual_offer.value = 1
    await bench.enable()
    dut.manual_offer.value = 0
    for _ in range(8):
        await bench.window()


@cocotb.test()
async def freeze_reason_without_running_set(dut):
    """With no set running FREEZE_REASON reads 0, even with a set's band flag still kept."""
    bench = Bench(dut, pair=False, seed=23)
    await bench.start()
    await bench.enable()
    lanes = bench.set_lanes
    for source in bench.sources:
        source.adc.tones[0].frequency = 0.2
    for _ in range(4):
        await bench.window()

    # Weak tones at odd band centres freeze both sets, so the windows wait the tracking gap
    for source, multiple in zip(bench.sources, (1, 3)):
        source.adc.tones.append(analog.Tone(source.adc.tones[0].amplitude * 10 ** (-30 / 20), multiple / (2 * lanes), 0.4))
    for _ in range(8):
        await bench.window()
        if all(ref.in_band for ref in bench.model.sets) and bench.model.tracking_rate():
            break
    assert all(ref.in_band for ref in bench.model.sets) and bench.model.tracking_rate()
    await ClockCycles(dut.clk, 5)
    assert not int(dut.request.value), "the tracking gap should hold the next request back"
    assert unpack_status(int(dut.cal_status.value))["freeze_reason"] & cal_model.FREEZE_TONE

    # Both channels stop in the gap
    dut.ch_running.value = 0
    for index in range(2):
        bench.model.set_running(index, False)
    await ClockCycles(dut.clk, 5)
    bench.check_status()

    # Running again, the band flags count once more
    dut.ch_running.value = 3
    for index in range(2):
        bench.model.set_running(index, True)
    await ClockCycles(dut.clk, 5)
    bench.check_status()
    for _ in range(4):
        await bench.window()


@cocotb.test()
async def manual_set_pending_on_stopped_channel(dut):
    """Channel 1 is in ADC reset with a manual set pending as ENABLE rises, so set 0 runs the first
    windows alone. Set 1 must load the manual set that its correction takes once the channel runs,
    and its offers must be formed from it."""
    bench = Bench(dut, pair=False, seed=25)
    await bench.start()
    lanes = bench.lanes
    old_offsets, old_gains = bench.initial[0], bench.initial[1]
    offsets = [[int(v) for v in bench.rng.integers(-60, 60, lanes)] for _ in range(2)]
    gains = [[int(v) for v in bench.rng.integers(15800, 17000, lanes)] for _ in range(2)]

    # Manual set offered with ENABLE while channel 1 is stopped
    dut.ch_running.value = 1
    dut.preset_offset.value = pack([v for row in offsets for v in row], OFFSET_W)
    dut.preset_gain.value = pack([v for row in gains for v in row], GAIN_W)
    bench.initial = (offsets, gains, bench.initial[2])
    dut.manual_offer.value = 1
    await bench.enable()
    dut.manual_offer.value = 0
    bench.model.set_running(1, False)
    for _ in range(4):
        await bench.window()
    active = unpack(int(dut.active_offset.value), 2 * lanes, OFFSET_W, signed=True)
    assert active[lanes:] == old_offsets[1], "channel 1 swapped its set while stopped"
    assert unpack(int(dut.active_gain.value), 2 * lanes, GAIN_W)[lanes:] == old_gains[1]

    # Channel 1 runs again under HOLD, so that no window is requested as it starts
    await bench.set_hold(True)
    dut.ch_running.value = 3
    bench.model.set_running(1, True)
    await ClockCycles(dut.clk, 20)
    assert unpack(int(dut.active_offset.value), 2 * lanes, OFFSET_W, signed=True)[lanes:] == offsets[1]
    assert unpack(int(dut.active_gain.value), 2 * lanes, GAIN_W)[lanes:] == gains[1]
    await bench.set_hold(False)

    offers_before = unpack(int(dut.offer_count.value), 2, 16)[1]
    for _ in range(8):
        await bench.window()
    assert unpack(int(dut.offer_count.value), 2, 16)[1] > offers_before, "set 1 made no offer"


# Window states of the sequencer in which its updates run
UPDATE_STATES = (4, 5, 6)
DROP_STRIDE = 5


@cocotb.test()
async def enable_falls_in_every_pass(dut):
    """ENABLE cleared every few cycles through an adjacent window's update at skew gear 3, in turns
    that complete a skew sum and turns that do not. The sequencer's checker requires the gears,
    settle counts, coefficients, trim moves, trim stop state and partial sums to stay as they were."""
    config = cal_model.CalConfig(rev_shift=0, rev_converge=255, skew_average=2)
    bench = Bench(dut, pair=False, config=config, seed=24)
    await bench.start()
    drops = 0
    for turn in range(200):
        await bench.enable()

        # Every update shifts a gear, so gear 3 comes after three adjacent windows
        final = turn % 2 == 1
        for _ in range(40):
            model = bench.model
            ready = all(
                ref.verdict == 0
                and not ref.window_reasons
                and ref.squares is not None
                and ref.gear["skew"] == cal_model.LAST_GEAR
                and (ref.skew_count + 1 >= config.skew_average) == final
                for ref in model.sets
            )
            if model.next_kind() == cal_model.ADJACENT and ready:
                break
            await bench.window()
        else:
            raise AssertionError(f"turn {turn}: no adjacent window at skew gear 3")

        await results_in(bench)
        await ClockCycles(dut.clk, DROP_STRIDE * turn)
        in_update = int(dut.u_sequencer.window_q.value) in UPDATE_STATES
        await bench.disable()
        await ClockCycles(dut.clk, 600)
        if not in_update:
            break
        drops += 1
    assert drops > 20, f"only {drops} drops inside the update"
    dut._log.info(f"RESULT cal_sequencer drops: ENABLE cleared at {drops} points {DROP_STRIDE} cycles apart")
