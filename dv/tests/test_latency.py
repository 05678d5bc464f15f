"""Four chips on one SYSREF: lock time and the index of every analog instant over repeated resets."""

import os
import random

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import RisingEdge, Timer

from harness.instants import CHIPS, Alignment, Bench, Cases
from harness.sysref import SysrefPlan, phase_in_window
from model import align_model as am

BUILDS = ("small",)
TOPLEVEL = "rsl_chip4_tb"
EXTRA_SOURCES = ["dv/harness/rsl_chip4_tb.sv"]
TIMEOUT = 900

# RSL_LONG=1 runs the long variant, which CI leaves out
LONG = os.environ.get("RSL_LONG") == "1"
RESETS = 200 if LONG else 50
PERIOD_WORDS = 128 if LONG else 64
STREAM_PERIODS = 8 if LONG else 2
LOCK_TARGET_PERIODS = 4
JITTER_FS = 1_000


async def irq_time(chip, record):
    await RisingEdge(chip.ports.irq)
    record[chip.number] = int(get_sim_time("fs"))


def sysref_origin(grid, window, instant, step, rng):
    """Rise of one grid edge. Odd resets sweep the early/late window, even ones take a clean phase.

    Both stay inside the late copy's sample cell of the instant, where the late-side rule
    resolves every edge to that instant.
    """
    sample = grid.sample_fs
    if step % 2:
        fraction = 0.1 + 0.8 * ((step // 2) % 11) / 10
        return phase_in_window(grid, window, instant, fraction), fraction
    low = (instant - 1) * sample + window.late_fs + JITTER_FS
    high = instant * sample - window.early_fs - JITTER_FS
    return rng.randrange(low + 1, high), None


@cocotb.test(timeout_time=400 if LONG else 120, timeout_unit="ms")
async def test_latency_four_chips(dut):
    channels = len(dut.c0_adc_rst_n)
    lanes = len(dut.c0_sysref_phase)
    seed = int(os.environ.get("COCOTB_RANDOM_SEED") or os.environ.get("RANDOM_SEED") or 1)
    rng = random.Random(seed)
    log = dut._log
    cases = Cases("test_latency_four_chips", seed, log)
    bench = Bench(dut, channels, lanes, 0, active=range(CHIPS), seed=seed)
    grid = bench.grid
    period = PERIOD_WORDS * lanes
    config = am.AlignConfig(lanes=lanes, period=period, frame=period // 4, settle_units=1, ack_timeout_units=8)
    window = am.CaptureWindow(20_000, 20_000)
    instant = period + rng.randrange(period)
    expected_key = am.index_key(instant, period)

    lock_periods = []
    spreads = []
    offsets = []
    lanes_seen = set()
    fractions = set()
    flagged = 0

    for step in range(RESETS):
        origin, fraction = sysref_origin(grid, window, instant, step, rng)
        reference_edge = am.capture_edge(origin, grid, window, config.margin_side)
        cases.equal(instant, reference_edge.resolved, step, "Margin resolution", "planned grid resolves to the run's instant")
        flagged += reference_edge.margin
        if fraction is not None:
            fractions.add(round(fraction, 2))

        # New phases for every chip, with the reference lane stepping through every lane
        settings = {}
        for chip in bench.chips:
            lane = (step + chip.number) % lanes
            settings[chip.number] = dict(core_phase_fs=((instant - 1 - lane) % lanes) * grid.sample_fs + rng.randrange(grid.sample_fs))
            lanes_seen.add(lane)
        await bench.power_up(settings)

        plan = SysrefPlan(grid, period, origin, window, seed=seed + step)
        alignments = []
        for chip in bench.chips:
            responder = dict(ack_cycles=rng.randrange(2, 20), hold_cycles=rng.randrange(0, 4))
            alignments.append(Alignment(chip, plan, config, cases, responder, log).start())
        for alignment in alignments:
            await alignment.begin()

        irq_at = {}
        watchers = [cocotb.start_soon(irq_time(chip, irq_at)) for chip in bench.chips]
        arrival = int(rng.uniform(0.3, 1.5) * plan.period_fs)
        first = plan.number_after(int(get_sim_time("fs")) + arrival)
        plan.train(first, config.edges_n + config.ref_periods + STREAM_PERIODS + 4, jitter_fs=JITTER_FS)
        first_rise = plan.pulses[0][0]
        await Timer(plan.pulses[0][0] - int(get_sim_time("fs")) + (LOCK_TARGET_PERIODS + 2) * plan.period_fs, "fs")

        keys = []
        for alignment in alignments:
            chip = alignment.chip
            where = f"reset {step} chip {chip.number}"
            when = irq_at.get(chip.number)
            if not cases.check(when is not None, chip.cycle(), "irq for LOCKED", "none", "Latency", where):
                continue
            status = await chip.take_irqs()
            if not status >> 1 & 1:
                align = await chip.align_status()
                cases.check(False, chip.cycle(), "IRQ_LOCKED", f"IRQ_STATUS 0x{status:03X}, {align}", "Alignment", where)
                continue
            periods = am.lock_periods(when, first_rise, grid, period)
            lock_periods.append(periods)
            cases.check(periods <= LOCK_TARGET_PERIODS, chip.cycle(), f"<= {LOCK_TARGET_PERIODS} periods", f"{periods:.2f}", "Latency target", where)
            if cases.check(alignment.prediction is not None, chip.cycle(), "a divider reset", "none", "Divider reset handshake", where):
                cases.equal(expected_key, am.index_key(alignment.prediction.reference, period), chip.cycle(), "Deterministic index", f"{where} model reference")
                lanes_seen.add(alignment.prediction.ref_lane)

        await Timer(STREAM_PERIODS * plan.period_fs, "fs")
        for alignment in alignments:
            chip = alignment.chip
            if alignment.prediction is None:
                continue
            alignment.check_head()
            alignment.check_stream()
            for entry in chip.checks():
                key = entry["bad_key"] if entry["key_errors"] else expected_key
                offset = (key - expected_key) % period
                keys.append(offset - period if offset > period // 2 else offset)
        spreads.append(max(keys) - min(keys) if keys else None)
        offsets += keys
        for watcher in watchers:
            watcher.cancel()
        for alignment in alignments:
            alignment.stop()

    measured = [spread for spread in spreads if spread is not None]
    run_spread = max(offsets) - min(offsets) if offsets else None
    log.info("latency: %d resets of %d chips, P = %d samples, m = %d, N = %d", RESETS, CHIPS, period, config.ref_periods, config.edges_n)
    if lock_periods:
        log.info("latency: lock time %.2f periods worst, %.2f mean (target %d)", max(lock_periods), sum(lock_periods) / len(lock_periods), LOCK_TARGET_PERIODS)
    log.info("latency: index spread %s samples across chips within a reset, %s across all resets", max(measured) if measured else "not measured", run_spread)
    log.info("latency: reference lanes %s, window fractions %s, %d resets with flagged edges", sorted(lanes_seen), sorted(fractions), flagged)
    cases.check(sorted(lanes_seen) == list(range(lanes)), 0, "every reference lane", sorted(lanes_seen), "Latency")
    cases.check(len(measured) == RESETS and max(measured) == 0, 0, "zero spread in every reset", spreads, "Deterministic index")
    cases.check(run_spread == 0 and min(offsets) == 0, 0, "the model's index in every reset", (min(offsets), max(offsets)) if offsets else None, "Deterministic index")
    cases.finish()
