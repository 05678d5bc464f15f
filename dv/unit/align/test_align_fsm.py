"""Unit tests of SYSREF capture and the alignment FSM."""

import math
import random

import cocotb

from align_env import Bench
from align_model import (DECISION_DELAY, EARLY, EDGE_LATENCY, GAPPED, LATE, ONE_SHOT, PERIODIC,
                         LockMonitor, grid_offset, half_period_cycle, release_cycle)

TOPLEVEL = "tb_align"
SOURCES = [
    "rtl/pkg/rsl_pkg.sv",
    "rtl/if/rsl_csr_if.sv",
    "rtl/if/rsl_align_if.sv",
    "rtl/if/rsl_sysref_if.sv",
    "rtl/lib/rsl_sync.sv",
    "rtl/core/rsl_timebase.sv",
    "rtl/core/rsl_align_setup.sv",
    "rtl/core/rsl_sysref_capture.sv",
    "rtl/core/rsl_align_fsm.sv",
    "rtl/check/rsl_chk_start.sv",
    "rtl/check/rsl_align_chk.sv",
    "rtl/check/rsl_sysref_chk.sv",
    "rtl/check/rsl_align_bind.sv",
    "dv/unit/align/tb_align.sv",
]
BUILDS = ("small", "large")
PARAMETERS = {
    "small": {"NUM_CH": 2, "NUM_LANES": 4, "PAIR_EN": 0},
    "large": {"NUM_CH": 4, "NUM_LANES": 8, "PAIR_EN": 1},
}

ALIGN_LIMIT = 3000

# SEARCH counts edges from its fourth cycle on, and the register check ends
# in the eleventh cycle after the command
FRESH_CYCLES = 3
CHECK_CYCLES = 11


async def setup(dut, **fields):
    bench = Bench(dut)
    lanes = bench.lanes
    bench.cfg.period = 32 * lanes
    bench.cfg.frame_len = 8 * lanes
    bench.cfg.release = 8 * lanes
    bench.cfg.settle_time = 1
    bench.cfg.ack_timeout = 8
    bench.cfg.search_timeout = 8
    for key, value in fields.items():
        setattr(bench.cfg, key, value)
    await bench.start()
    return bench


def search_start(bench, after=0):
    return bench.first_cycle("SEARCH", after) + FRESH_CYCLES


def periodic(bench, first_cycle, count, phase=0.3, period=None, skip=()):
    period = bench.cfg.period if period is None else period
    base = first_cycle * bench.lanes + phase
    return [base + j * period for j in range(count) if j not in skip]


def search_edges(bench, edges, search_entry, rise):
    """Edges decided in SEARCH, and the one that completed it."""
    count = 0
    last = None
    for e in edges:
        decided = e.word + DECISION_DELAY
        if decided < search_entry or decided >= rise:
            continue
        count = 1 if (count == 0 or not e.period_ok) else count + 1
        last = e
        if count >= bench.cfg.edges_n:
            return last
    return last


def expected_lock(bench, result, search_entry):
    """Request cycle, divider edge, reference, start point and release cycle."""
    cfg = bench.cfg
    lanes = bench.lanes
    if cfg.mode == ONE_SHOT:
        rise = bench.req_rises[0]
        last = None
    else:
        last = search_edges(bench, result.edges, search_entry, bench.req_rises[0])
        assert last is not None, "model finds no SEARCH edge"
        rise = half_period_cycle(last, cfg.period, lanes) + 1
    divider = next(e for e in result.edges if e.nominal >= rise * lanes)
    reference = divider.resolved + cfg.ref_periods * cfg.period
    return {
        "rise": rise,
        "last": last,
        "divider": divider,
        "reference": reference,
        "start_point": cfg.ref_periods * cfg.period + divider.delta,
        "release": release_cycle(reference, cfg.release, lanes),
        "ref_lane": reference % lanes,
        "start": bench.first_cycle("START", rise),
    }


def check_lock(bench, expect):
    lanes = bench.lanes
    assert bench.req_rises[0] == expect["rise"], (bench.req_rises, expect["rise"])
    assert bench.divider_edges[0][1] == expect["divider"].nominal
    assert bench.start_points[0][1] == expect["start_point"], (bench.start_points, expect)
    assert bench.releases == [expect["release"]], (bench.releases, expect["release"])
    assert bench.lock_events == [expect["release"] + 1]
    assert bench.evt_locks == [expect["release"] + 1]
    assert bench.irq_cycles("LOCKED") == [expect["release"] + 1]
    assert bench.status["ref_lane"] == expect["ref_lane"]
    assert bench.status["aligned"] == 1
    # Local frame boundaries follow the reference after the re-phase
    f = bench.cfg.frame_len
    after = [c for c in bench.boundaries if c >= expect["start"]]
    for c in after:
        assert (expect["reference"] - c * lanes) % f < lanes, (c, expect["reference"])
    expected_count = sum(1 for c in range(expect["start"], bench.cycle + 1)
                         if (expect["reference"] - c * lanes) % f < lanes)
    assert len(after) == expected_count


async def lock(bench, first_cycle=60, count=16, phase=0.3, start_at=2):
    bench.source.add(periodic(bench, first_cycle, count, phase))
    await bench.cycles(start_at)
    bench.command("align_start")
    assert await bench.wait_state("LOCKED", ALIGN_LIMIT), bench.status
    result = bench.model_capture()
    expect = expected_lock(bench, result, search_start(bench))
    check_lock(bench, expect)
    return expect


@cocotb.test()
async def test_periodic_lock(dut):
    bench = await setup(dut)
    expect = await lock(bench)
    await bench.cycles(200)
    assert bench.status["state"] == "LOCKED"
    assert not bench.irq_cycles("PERIOD_ERROR") and not bench.irq_cycles("GAP")
    assert not bench.irq_cycles("LOCK_LOST")
    assert bench.status["tries"] == 1
    assert all(c != "BIT0" for _, c in bench.irqs)
    # Flush of the enabled channels with the request
    assert bench.flush_rises[-1][0] == expect["rise"]
    # Before the re-phase the frame phase runs from reset with the default F
    lanes = bench.lanes
    before = [c for c in bench.boundaries if c < expect["start"]]
    assert before == [c for c in range(expect["start"]) if (-c * lanes) % 1024 < lanes]


@cocotb.test()
async def test_gapped_lock(dut):
    bench = await setup(dut, mode=GAPPED, edges_n=3)
    lanes = bench.lanes
    edges = periodic(bench, 60, 30, skip=(1, 4, 5, 9, 13, 14))
    bench.source.add(edges)
    bench.command("align_start")
    assert await bench.wait_state("LOCKED", 4000), bench.status
    result = bench.model_capture()
    expect = expected_lock(bench, result, search_start(bench))
    check_lock(bench, expect)
    await bench.cycles(400)
    assert not bench.irq_cycles("GAP")
    assert not bench.irq_cycles("PERIOD_ERROR")
    assert not bench.irq_cycles("LOCK_LOST")
    assert all(e.period_ok for e in result.edges[1:])
    del lanes


@cocotb.test()
async def test_one_shot(dut):
    bench = await setup(dut, mode=ONE_SHOT)
    lanes = bench.lanes
    bench.command("align_start")
    assert await bench.wait_state("DIVRESET", 200)
    await bench.cycles(14)
    assert bench.req_rises, "request not raised after the check"
    rise = bench.req_rises[0]
    pulse = (rise + 20) * lanes + 0.4
    bench.source.add([pulse])
    assert await bench.wait_state("LOCKED", 800), bench.status
    result = bench.model_capture(arm_words=(rise,))
    assert len(result.edges) == 1
    expect = expected_lock(bench, result, 0)
    check_lock(bench, expect)
    assert bench.sysref_status["armed"] == 0
    # Later pulses are ignored until the next arm
    bench.source.add([(bench.cycle + 30) * lanes + 0.4])
    await bench.cycles(100)
    assert bench.status["state"] == "LOCKED"
    assert len(bench.edge_reports) == 1


async def margin_case(dut, side, phase):
    bench = await setup(dut, margin_side=side)
    expect = await lock(bench, phase=phase)
    result = bench.model_capture()
    flagged = [e for e in result.edges if e.margin]
    assert flagged, "stimulus gave no flagged edge"
    for (cycle, margin, delta), e in zip(bench.edge_reports, result.edges):
        assert (margin, delta) == (int(e.margin), e.delta), (cycle, e)
    assert bench.sysref_status["margin"] == 1
    assert bench.sysref_status["delta"] == result.edges[-1].delta
    assert bench.sysref_status["resolved"] == result.edges[-1].resolved % bench.lanes
    await bench.cycles(100)
    assert not bench.irq_cycles("MARGIN") and not bench.irq_cycles("PHASE_MOVE")
    return expect


@cocotb.test()
async def test_margin_late_side(dut):
    # The late copy sees the edge one sample before the nominal flop
    expect = await margin_case(dut, LATE, 0.05)
    assert expect["divider"].delta == -1


@cocotb.test()
async def test_margin_early_side(dut):
    # The early copy sees the edge one sample after the nominal flop
    expect = await margin_case(dut, EARLY, -0.05 + 1.0)
    assert expect["divider"].delta == 1


async def jitter_case(dut, side):
    bench = await setup(dut, margin_side=side, edges_n=4)
    rng = random.Random(7 + side)
    lanes = bench.lanes
    period = bench.cfg.period
    base = 60 * lanes + 3
    bench.source.add([base + j * period + rng.uniform(-0.08, 0.08) for j in range(24)])
    bench.command("align_start")
    assert await bench.wait_state("LOCKED", ALIGN_LIMIT), bench.status
    result = bench.model_capture()
    expect = expected_lock(bench, result, search_start(bench))
    check_lock(bench, expect)
    resolved = {(e.resolved - base) % period for e in result.edges}
    assert resolved == {0 if side == LATE else 1}, resolved
    assert any(e.delta != 0 for e in result.edges)
    assert any(e.margin and e.delta == 0 for e in result.edges)
    await bench.cycles(300)
    assert bench.status["state"] == "LOCKED" and bench.status["aligned"] == 1
    assert not bench.irq_cycles("PHASE_MOVE") and not bench.irq_cycles("PERIOD_ERROR")


@cocotb.test()
async def test_marginal_phase_jitter_late(dut):
    await jitter_case(dut, LATE)


@cocotb.test()
async def test_marginal_phase_jitter_early(dut):
    await jitter_case(dut, EARLY)


@cocotb.test()
async def test_gap_and_period_after_lock(dut):
    bench = await setup(dut)
    lanes = bench.lanes
    period = bench.cfg.period
    first = 60
    # Edges 12 is missing and edge 16 arrives 3 samples late
    times = periodic(bench, first, 24, skip=(12,))
    times = [t + 3 if abs(t - (first * lanes + 0.3 + 16 * period)) < 1e-6 else t for t in times]
    bench.source.add(times)
    bench.command("align_start")
    assert await bench.wait_state("LOCKED", ALIGN_LIMIT)
    lock_cycle = bench.lock_events[0]
    await bench.wait_for(lambda: bench.cycle > (first * lanes + 20 * period) // lanes, 2000)
    result = bench.model_capture()
    # On the small build the late edge also leaves the window P + 1 in a
    # cycle of its own and adds a second gap
    gaps = [w + 5 for w in result.gaps if w + 5 <= bench.cycle]
    assert bench.irq_cycles("GAP") == gaps and gaps, (bench.irq_cycles("GAP"), gaps)
    errors = [e.word + 5 for e in result.edges if e.period_error and e.word + 5 <= bench.cycle]
    assert bench.irq_cycles("PERIOD_ERROR") == errors, (bench.irq_cycles("PERIOD_ERROR"), errors)
    # Edge after the gap is on the grid but 2P after its predecessor, so it is
    # a period error without a phase move. The late edge is a clean move.
    monitor = LockMonitor(bench_reference(bench, result), period, bench.cfg.move_confirm)
    moves = [e.word + DECISION_DELAY + 1 for e in result.edges
             if lock_cycle < e.word + DECISION_DELAY < bench.cycle and monitor.edge(e)[2]]
    assert bench.irq_cycles("PHASE_MOVE") == moves and len(moves) == 1
    assert bench.irq_cycles("LOCK_LOST") == moves
    assert bench.status["state"] == "LOCKED" and bench.status["aligned"] == 0
    assert bench.status["cause"] == "LOCK_LOST"


def bench_reference(bench, result):
    rise = bench.req_rises[0]
    divider = next(e for e in result.edges if e.nominal >= rise * bench.lanes)
    return divider.resolved + bench.cfg.ref_periods * bench.cfg.period


async def move_case(dut, flagged, confirm):
    bench = await setup(dut, move_confirm=confirm)
    lanes = bench.lanes
    period = bench.cfg.period
    first = 60
    # From edge 12 on, SYSREF arrives one sample later. A clean move keeps the
    # phase in the middle of the sample. A flagged move puts it just after a
    # sample instant, where the late copy resolves it one sample off the grid.
    times = periodic(bench, first, 24, phase=0.5)
    shift = 1.0 if not flagged else 1.55
    times = [t + shift if j >= 12 else t for j, t in enumerate(times)]
    bench.source.add(times)
    bench.command("align_start")
    assert await bench.wait_state("LOCKED", ALIGN_LIMIT)
    lock_cycle = bench.lock_events[0]
    await bench.wait_for(lambda: bench.cycle > (first * lanes + 22 * period) // lanes, 3000)
    result = bench.model_capture()
    monitor = LockMonitor(bench_reference(bench, result), period, confirm)
    margins, moves = [], []
    for e in result.edges:
        decided = e.word + DECISION_DELAY
        if decided <= lock_cycle or decided >= bench.cycle:
            continue
        _, margin, move = monitor.edge(e)
        if margin:
            margins.append(decided + 1)
        if move:
            moves.append(decided + 1)
    assert bench.irq_cycles("MARGIN") == margins, (bench.irq_cycles("MARGIN"), margins)
    assert bench.irq_cycles("PHASE_MOVE") == moves, (bench.irq_cycles("PHASE_MOVE"), moves)
    return bench, margins, moves


@cocotb.test()
async def test_phase_move_clean(dut):
    bench, margins, moves = await move_case(dut, flagged=False, confirm=3)
    assert not margins and len(moves) >= 1
    assert bench.irq_cycles("LOCK_LOST")[0] == moves[0]


@cocotb.test()
async def test_phase_move_flagged(dut):
    bench, margins, moves = await move_case(dut, flagged=True, confirm=3)
    assert len(margins) >= 3 and moves
    assert moves[0] == margins[2]


@cocotb.test()
async def test_search_timeout(dut):
    bench = await setup(dut, search_timeout=3)
    lanes = bench.lanes
    period = bench.cfg.period
    bench.command("align_start")
    assert await bench.wait_state("ERROR", 2000)
    entry = search_start(bench)
    error = bench.first_cycle("ERROR")
    assert error == entry + 3 * period // lanes, (entry, error)
    assert bench.status["cause"] == "SEARCH_TIMEOUT"
    assert bench.irq_cycles("ALIGN_ERROR") == [error]
    assert not bench.req_rises


@cocotb.test()
async def test_ack_timeout(dut):
    bench = await setup(dut, ack_timeout=4)
    bench.ack_enabled = False
    bench.source.add(periodic(bench, 60, 12))
    bench.command("align_start")
    assert await bench.wait_state("ERROR", 2000), bench.status
    error = bench.first_cycle("ERROR")
    assert bench.req_rises, f"div_reset_req never rose before ERROR with cause {bench.status['cause']} in cycle {error}"

    # Request due in the cycle after the one holding e + P/2
    command = bench.commands[0][0]
    result = bench.model_capture()
    last = search_edges(bench, result.edges, command + 1 + FRESH_CYCLES, bench.cycle + 1)
    assert last is not None, "model finds no edge that ends SEARCH"
    due = half_period_cycle(last, bench.cfg.period, bench.lanes) + 1
    assert bench.req_rises == [due], f"div_reset_req rose in cycles {bench.req_rises}, expected once in {due}"

    # Timer runs from the due cycle
    assert error == due + 4 * 16, f"ERROR from cycle {error}, expected {due + 4 * 16}"
    assert bench.status["cause"] == "ACK_TIMEOUT"
    assert bench.req_falls == [error], (bench.req_falls, error)


@cocotb.test()
async def test_start_late(dut):
    bench = await setup(dut)
    bench.late = True
    bench.source.add(periodic(bench, 60, 12))
    bench.command("align_start")
    assert await bench.wait_state("ERROR", 2000)
    assert bench.status["cause"] == "START_LATE"
    assert not bench.releases
    assert bench.states[bench.first_cycle("ERROR") - 1] == "START"
    # Settling that runs past the release point is late as well
    bench2 = bench
    bench2.late = False
    bench2.set_config(settle_time=8)
    bench2.command("align_start")
    start = bench2.cycle
    assert await bench2.wait_for(lambda: bench2.cycle > start + 5 and bench2.status["state"] == "ERROR", 2000)
    assert bench2.states[bench2.cycle - 1] == "SETTLE"
    assert bench2.status["cause"] == "START_LATE"


async def stop_near_release(dut, offset):
    """Channel 0 stopped from c_rel + offset for a few cycles. Returns the bench and c_rel."""
    bench = await setup(dut)
    bench.source.add(periodic(bench, 60, 16))
    bench.command("align_start")
    assert await bench.wait_state("SETTLE", ALIGN_LIMIT), bench.status
    result = bench.model_capture()
    expect = expected_lock(bench, result, search_start(bench))
    assert bench.req_rises == [expect["rise"]], (bench.req_rises, expect["rise"])
    release = expect["release"]
    stop = release + offset
    assert bench.cycle + 1 < stop, f"test setup: SETTLE in cycle {bench.cycle}, too late for a stop in {stop}"

    # The read side registers its lost event, so it follows the stop by one cycle
    assert await bench.wait_for(lambda: bench.cycle + 1 == stop, ALIGN_LIMIT)
    bench.running &= ~1
    bench.ingress_event(stop + 1, "lost", 0)
    await bench.cycles(6)
    bench.running = bench.all_channels
    await bench.cycles(40)

    stopped = [c for c, running in enumerate(bench.running_history) if not running & 1]
    assert stopped and stopped[0] == stop, f"test setup: channel 0 first stopped in {stopped[:1]}, not {stop}"
    return bench, release


@cocotb.test()
async def test_stop_before_release(dut):
    bench, release = await stop_near_release(dut, -1)
    assert bench.states[release - 1] == "START", f"states {bench.states[release - 2:release + 2]} in c_rel - 2 to c_rel + 1"
    assert bench.states[release] == "ERROR", f"state {bench.states[release]} in c_rel, expected ERROR"
    assert bench.causes[release] == "START_LATE", bench.causes[release]
    assert not bench.releases, f"release pulse in cycles {bench.releases} after a stop in c_rel - 1"
    assert bench.irq_cycles("ALIGN_ERROR") == [release], (bench.irq_cycles("ALIGN_ERROR"), release)
    assert not any(bench.aligned_status) and not any(bench.aligned_flag), "aligned raised without a release"
    assert not bench.lock_events and not bench.irq_cycles("LOCKED")
    assert bench.status["state"] == "ERROR" and bench.status["cause"] == "START_LATE", bench.status


@cocotb.test()
async def test_stop_at_release(dut):
    bench, release = await stop_near_release(dut, 0)
    assert bench.states[release] == "RELEASE", f"state {bench.states[release]} in c_rel, expected RELEASE"
    assert bench.releases == [release], (bench.releases, release)

    # Aligned for the release cycle alone
    window = slice(release - 1, release + 3)
    assert bench.aligned_status[window] == [0, 1, 0, 0], f"ALIGNED {bench.aligned_status[window]} in c_rel - 1 to c_rel + 2"
    assert bench.aligned_flag[window] == [0, 1, 0, 0], f"aligned flag {bench.aligned_flag[window]} in c_rel - 1 to c_rel + 2"

    assert bench.states[release + 1] == "ERROR", f"state {bench.states[release + 1]} in c_rel + 1, expected ERROR"
    assert bench.causes[release + 1] == "START_LATE", bench.causes[release + 1]
    assert bench.irq_cycles("ALIGN_ERROR") == [release + 1], (bench.irq_cycles("ALIGN_ERROR"), release)
    assert not bench.lock_events and not bench.irq_cycles("LOCKED")
    assert not bench.irq_cycles("LOCK_LOST")
    assert bench.status["state"] == "ERROR" and bench.status["cause"] == "START_LATE", bench.status


@cocotb.test()
async def test_stop_after_release(dut):
    bench, release = await stop_near_release(dut, 1)
    assert bench.releases == [release], (bench.releases, release)
    assert bench.states[release + 1] == "LOCKED", f"state {bench.states[release + 1]} in c_rel + 1, expected LOCKED"
    assert bench.lock_events == [release + 1] and bench.irq_cycles("LOCKED") == [release + 1]

    # A lock loss in the lost event's cycle, so the flag falls one cycle later and the FSM stays locked
    lost = release + 2
    assert bench.irq_cycles("LOCK_LOST") == [lost + 1], (bench.irq_cycles("LOCK_LOST"), release)
    window = slice(release - 1, lost + 3)
    assert bench.aligned_status[window] == [0, 1, 1, 1, 0, 0], f"ALIGNED {bench.aligned_status[window]} in c_rel - 1 to c_rel + 4"
    assert bench.aligned_flag[window] == [0, 1, 1, 1, 0, 0], f"aligned flag {bench.aligned_flag[window]} in c_rel - 1 to c_rel + 4"
    assert not bench.irq_cycles("ALIGN_ERROR")
    assert "START_LATE" not in bench.causes and "ERROR" not in bench.states
    assert bench.status["state"] == "LOCKED" and bench.status["cause"] == "LOCK_LOST", bench.status


@cocotb.test()
async def test_config_errors(dut):
    bench = await setup(dut)
    lanes = bench.lanes
    good = dict(vars(bench.cfg))
    cases = [
        {"frame_len": 2 * lanes - 1},
        {"period": 32 * lanes - lanes},
        {"period": 32 * lanes + 2},
        {"period": 48 * lanes, "frame_len": 32 * lanes},
        {"edges_n": 0},
        {"ref_periods": 0},
        {"mode": 3},
        {"release": lanes - 1},
        {"occ_min": 9, "occ_max": 8},
        {"ch_enable": 0},
        {"ch_enable": 1 << bench.channels} if bench.channels < 4 else {"occ_max": 0},
    ]
    for case in cases:
        bench.set_config(**good)
        bench.set_config(**case)
        assert not bench.cfg.legal(lanes, bench.channels), case
        bench.command("align_start")
        start = bench.cycle
        assert await bench.wait_for(lambda: bench.cycle > start + 2 and bench.status["state"] == "ERROR", 200), case
        assert bench.status["cause"] == "CONFIG"
        assert bench.irq_cycles("CONFIG_ERROR", start), case
        await bench.cycles(3)
    # A legal P that is a multiple of F passes
    bench.set_config(**good)
    bench.set_config(period=48 * lanes, frame_len=16 * lanes)
    bench.command("align_start")
    start = bench.cycle
    assert await bench.wait_for(lambda: bench.cycle > start + 2 and bench.status["state"] == "SEARCH", 200)
    # Under the relock policy a configuration error still waits for a command
    bench.set_config(**good)
    bench.set_config(policy=1, edges_n=0)
    bench.command("align_start")
    await bench.cycles(200)
    assert bench.status["state"] == "ERROR" and bench.status["cause"] == "CONFIG"


@cocotb.test()
async def test_relock_during_divreset(dut):
    bench = await setup(dut, settle_time=1)
    bench.source.add(periodic(bench, 60, 16))
    bench.command("align_start")
    # A relock in every state between the request and the release is ignored
    for state in ("DIVRESET", "SETTLE", "START"):
        assert await bench.wait_state(state, 2000), state
        bench.command("relock")
        await bench.cycles(2)
    assert await bench.wait_state("LOCKED", 2000)
    relocks = [c for c, name in bench.commands if name == "relock"]
    assert [bench.states[c] for c in relocks] == ["DIVRESET", "SETTLE", "START"]
    assert bench.status["tries"] == 1 and len(bench.req_rises) == 1
    result = bench.model_capture()
    expect = expected_lock(bench, result, search_start(bench))
    check_lock(bench, expect)


@cocotb.test()
async def test_registers_while_locked(dut):
    bench = await setup(dut)
    lanes = bench.lanes
    expect = await lock(bench, count=30)
    frame_len = int(dut.frame_len_m1.value)
    bench.set_config(frame_len=16 * lanes, release=12 * lanes, mode=GAPPED, edges_n=3,
                     pair_mode=1)
    await bench.cycles(300)
    assert bench.status["state"] == "LOCKED" and bench.status["aligned"] == 1
    assert int(dut.frame_len_m1.value) == frame_len
    after = [c for c in bench.boundaries if c >= expect["release"]]
    for c in after:
        assert (expect["reference"] - c * lanes) % (8 * lanes) < lanes
    assert not bench.irq_cycles("PERIOD_ERROR")
    # The next alignment takes them
    bench.command("align_start")
    await bench.wait_state("DIVRESET", 3000)
    await bench.wait_state("SETTLE", 1000)
    assert int(dut.frame_len_m1.value) == 16 * lanes - 1
    assert bench.status["edge_count"] == 0
    # Pair mode follows only on a build that has it, while the request is high
    pair_en = bench.channels == 4
    if pair_en:
        assert len(bench.pair_changes) == 1
        cycle, pair, req = bench.pair_changes[0]
        assert pair == (1, 1) and req == 1 and cycle > bench.req_rises[-1]
    else:
        assert not bench.pair_changes


async def adc_reset_case(dut, policy):
    bench = await setup(dut, policy=policy)
    lanes = bench.lanes
    period = bench.cfg.period
    bench.source.add(periodic(bench, 60, 60))
    bench.command("align_start")
    assert await bench.wait_state("LOCKED", ALIGN_LIMIT)
    await bench.cycles(20)
    hold = 12 * period // lanes
    lost = bench.cycle + 1
    bench.running &= ~1
    bench.ingress_event(lost, "lost", 0)
    rises_before = len(bench.req_rises)
    await bench.cycles(hold)
    assert len(bench.req_rises) == rises_before, "divider reset while a channel is in reset"
    assert bench.irq_cycles("LOCK_LOST") == [lost + 1]
    if policy == 0:
        assert bench.status["state"] == "LOCKED" and bench.status["aligned"] == 0
    else:
        assert bench.status["state"] == "SEARCH"
        assert not bench.irq_cycles("ALIGN_ERROR")
    bench.running = bench.all_channels
    if policy == 1:
        assert await bench.wait_state("LOCKED", ALIGN_LIMIT)
        assert len(bench.req_rises) == rises_before + 1
    else:
        await bench.cycles(200)
        assert bench.status["state"] == "LOCKED" and bench.status["aligned"] == 0


@cocotb.test()
async def test_adc_reset_alarm(dut):
    await adc_reset_case(dut, 0)


@cocotb.test()
async def test_adc_reset_relock(dut):
    await adc_reset_case(dut, 1)


@cocotb.test()
async def test_release_every_lane(dut):
    bench = await setup(dut)
    lanes = bench.lanes
    release = 8 * lanes + 3
    for lane in range(lanes):
        bench.set_config(release=release)
        bench.source.edges = []
        first = bench.cycle + 60
        bench.source.add(periodic(bench, first, 12, phase=lane + 0.3 - 1.0 + 1.0))
        bench.releases.clear()
        bench.req_rises.clear()
        bench.divider_edges.clear()
        bench.start_points.clear()
        bench.lock_events.clear()
        bench.evt_locks.clear()
        bench.irqs.clear()
        bench.boundaries.clear()
        bench.command("align_start")
        start = bench.cycle
        assert await bench.wait_for(lambda: bench.cycle > start + 2 and bench.status["state"] == "LOCKED", ALIGN_LIMIT)
        result = bench.model_capture()
        search_entry = search_start(bench, start + 1)
        expect = expected_lock(bench, result, search_entry)
        assert expect["reference"] % lanes == (lane + 1) % lanes
        k = expect["reference"] % lanes
        c_ref = expect["reference"] // lanes
        assert expect["release"] == c_ref + (k + release) // lanes
        check_lock(bench, expect)
        await bench.cycles(20)
        bench.command("align_stop")
        await bench.cycles(40)


@cocotb.test()
async def test_divider_off_grid(dut):
    bench = await setup(dut)
    lanes = bench.lanes
    period = bench.cfg.period
    first = 60
    # Edges 0..3 form the grid, then SYSREF jumps by 5 samples for two edges
    # and returns to the grid.
    times = periodic(bench, first, 20)
    times = [t + 5 if j in (2, 3) else t for j, t in enumerate(times)]
    bench.source.add(times)
    bench.set_config(edges_n=2)
    bench.command("align_start")
    assert await bench.wait_state("LOCKED", ALIGN_LIMIT), bench.status
    result = bench.model_capture()
    edges = result.edges
    assert bench.status["tries"] >= 2
    # Each repeat is raised in the cycle after half a period past the off-grid edge
    rises = bench.req_rises
    for rise, nxt in zip(rises, rises[1:]):
        divider = next(e for e in edges if e.nominal >= rise * lanes)
        assert nxt == half_period_cycle(divider, period, lanes) + 1
    divider = next(e for e in edges if e.nominal >= rises[-1] * lanes)
    grid = search_edges(bench, edges, search_start(bench), rises[0])
    assert grid_offset(divider.resolved, grid.resolved, period) == 0
    reference = divider.resolved + period
    assert bench.releases == [release_cycle(reference, bench.cfg.release, lanes)]


@cocotb.test()
async def test_ack_high_delays_request(dut):
    bench = await setup(dut)
    lanes = bench.lanes
    bench.ack_extra_hold = 40
    times = periodic(bench, 60, 20)
    times = [t + 5 if j == 2 else t for j, t in enumerate(times)]
    bench.source.add(times)
    bench.command("align_start")
    assert await bench.wait_state("LOCKED", ALIGN_LIMIT), bench.status
    assert len(bench.req_rises) == 2
    # The second request waits for the acknowledge of the first to fall
    result = bench.model_capture()
    first_divider = next(e for e in result.edges if e.nominal >= bench.req_rises[0] * lanes)
    due = half_period_cycle(first_divider, bench.cfg.period, lanes) + 1
    assert bench.req_rises[1] > due
    assert bench.req_rises[1] >= bench.req_falls[0] + 40


async def release_attempt(bench):
    """Aligns again on a fresh periodic SYSREF and waits for the release to end in ERROR or LOCKED."""
    bench.source.edges = []
    bench.source.add(periodic(bench, bench.cycle + 40, 12))
    bench.command("align_start")
    start = bench.cycle
    done = lambda: bench.cycle > start + 2 and bench.status["state"] in ("ERROR", "LOCKED")
    ended = await bench.wait_for(done, 2000)
    return start, ended


@cocotb.test()
async def test_release_checks(dut):
    bench = await setup(dut)
    bench.head_first = bench.all_channels & ~1
    bench.source.add(periodic(bench, 60, 12))
    bench.command("align_start")
    assert await bench.wait_state("ERROR", 2000)
    assert bench.status["cause"] == "HEAD_WORD"
    assert bench.releases and bench.status["aligned"] == 0
    bench.head_first = bench.all_channels
    bench.occupancy[bench.channels - 1] = 0
    _, ended = await release_attempt(bench)
    assert ended and bench.status["state"] == "ERROR"
    assert bench.status["cause"] == "OCCUPANCY"


# A word is dropped when the write side sees all 16 words, and it sees up to
# four more than the read side reports, so a release may report 11 at most.
SUSTAIN_MAX = 16 - 1 - 4


@cocotb.test()
async def test_release_occupancy_bound(dut):
    """The release check passes up to the lower of OCC_MAX and the sustain bound."""
    bench = await setup(dut)
    cases = [
        (31, SUSTAIN_MAX + 1, "ERROR"),
        (15, SUSTAIN_MAX + 1, "ERROR"),
        (15, SUSTAIN_MAX, "LOCKED"),
        (SUSTAIN_MAX - 3, SUSTAIN_MAX - 2, "ERROR"),
        (SUSTAIN_MAX - 3, SUSTAIN_MAX - 3, "LOCKED"),
    ]
    for occ_max, occupancy, outcome in cases:
        bench.set_config(occ_max=occ_max)
        bench.occupancy = [occupancy] * bench.channels
        _, ended = await release_attempt(bench)
        assert ended, (occ_max, occupancy)
        assert bench.status["state"] == outcome, (occ_max, occupancy, bench.status)
        if outcome == "ERROR":
            assert bench.status["cause"] == "OCCUPANCY"
        bench.command("align_stop")
        await bench.cycles(20)


@cocotb.test()
async def test_occupancy_floor_above_sustain_bound(dut):
    """OCC_MIN above the sustain bound passes the register check, and every release then fails."""
    bench = await setup(dut, occ_min=SUSTAIN_MAX + 1, occ_max=15)
    for occupancy in (SUSTAIN_MAX, SUSTAIN_MAX + 1):
        bench.occupancy = [occupancy] * bench.channels
        start, ended = await release_attempt(bench)
        assert ended, occupancy
        assert bench.status["state"] == "ERROR", (occupancy, bench.status)
        assert bench.status["cause"] == "OCCUPANCY", (occupancy, bench.status)
        assert bench.releases and bench.releases[-1] > start
        bench.command("align_stop")
        await bench.cycles(20)
    assert not bench.irq_cycles("CONFIG_ERROR")


@cocotb.test()
async def test_align_stop(dut):
    bench = await setup(dut)
    lanes = bench.lanes
    await lock(bench)
    bench.set_config(frame_len=10 * lanes + 1, period=40 * lanes, ch_enable=1)
    bench.command("align_stop")
    await bench.cycles(60)
    stop = bench.commands[-1][0]
    assert bench.status["state"] == "IDLE" and bench.status["aligned"] == 0
    assert int(dut.frame_len_m1.value) == 10 * lanes
    assert int(dut.mframe_len_m1.value) == 40 * lanes - 1
    assert int(dut.ch_enable.value) == 1
    assert int(dut.flush.value) == 0
    assert bench.flush_rises[-1] == (stop + 1, bench.all_channels)
    f = 10 * lanes + 1
    expected = [c for c in range(stop + 1, bench.cycle + 1) if (-(c - stop - 1) * lanes) % f < lanes]
    assert [c for c in bench.boundaries if c > stop] == expected


@cocotb.test()
async def test_relock_policy_phase_move(dut):
    bench = await setup(dut, policy=1)
    lanes = bench.lanes
    period = bench.cfg.period
    times = periodic(bench, 60, 40)
    times = [t + 2 if j >= 12 else t for j, t in enumerate(times)]
    bench.source.add(times)
    bench.command("align_start")
    assert await bench.wait_state("LOCKED", ALIGN_LIMIT)
    first_lock = bench.lock_events[0]
    assert await bench.wait_for(lambda: len(bench.lock_events) == 2, 4000)
    assert bench.irq_cycles("LOCK_LOST")
    assert bench.status["tries"] == 1
    result = bench.model_capture()
    search_entry = search_start(bench, first_lock)
    bench.req_rises = bench.req_rises[1:]
    bench.divider_edges = bench.divider_edges[1:]
    expect = expected_lock(bench, result, search_entry)
    assert bench.releases[1] == expect["release"]
    del period


@cocotb.test()
async def test_core_reset_mid_lock(dut):
    bench = await setup(dut)
    lanes = bench.lanes
    await lock(bench)
    await bench.cycles(37)
    bench.reset_cycles = 4
    await bench.cycles(2)
    assert bench.dut.rst_n.value == 0
    assert int(dut.div_reset_req.value) == 0
    assert int(dut.flush.value) == bench.all_channels
    assert await bench.wait_for(lambda: bench.released_at is not None, 20)
    restart = bench.released_at
    # Register defaults after the reset, then a start in its first cycle
    bench.set_config(period=32 * lanes, frame_len=8 * lanes)
    for name in ("releases", "req_rises", "divider_edges", "start_points", "lock_events",
                 "evt_locks", "irqs"):
        getattr(bench, name).clear()
    bench.source.edges = []
    bench.source.add(periodic(bench, restart + 60, 16))
    await bench.cycles(3)
    assert bench.status["state"] == "IDLE" and bench.status["aligned"] == 0
    early = [c for c in bench.boundaries if restart <= c < restart + 300]
    assert early and early[0] == restart
    bench.reset_cycles = 0
    assert await bench.wait_for(lambda: int(dut.flush.value) == 0, 50)
    bench.command("align_start")
    assert await bench.wait_for(lambda: bench.status["state"] == "LOCKED", ALIGN_LIMIT)
    result = bench.model_capture()
    expect = expected_lock(bench, result, bench.first_cycle("SEARCH", restart))
    check_lock(bench, expect)


@cocotb.test()
async def test_short_odd_frame(dut):
    # F = 2L + 1 is the shortest frame that is not a multiple of L
    bench = await setup(dut)
    lanes = bench.lanes
    frame = 2 * lanes + 1
    period = lanes * frame * -(-32 // frame)
    bench.set_config(frame_len=frame, period=period, release=8 * lanes + 5)
    expect = await lock(bench, count=12)
    await bench.cycles(150)
    check_lock(bench, expect)


@cocotb.test()
async def test_gap_with_late_edge_in_word(dut):
    bench = await setup(dut, edges_n=15)
    lanes = bench.lanes
    period = bench.cfg.period
    first = 60
    # Edge 4 comes two samples late, in the word that also holds sample P + 1
    times = periodic(bench, first, 8)
    times[4] += 2
    bench.source.add(times)
    bench.command("align_start")
    assert await bench.wait_for(lambda: bench.cycle > (first * lanes + 6 * period) // lanes, 2000)
    result = bench.model_capture()
    late = next(e for e in result.edges if e.nominal == first * lanes + 3 + 4 * period)
    assert late.period_error
    assert result.gaps == [late.word], (result.gaps, late.word)
    assert bench.irq_cycles("GAP") == [late.word + 5], bench.irq_cycles("GAP")
    assert late.word + 5 in bench.irq_cycles("PERIOD_ERROR")


@cocotb.test()
async def test_one_shot_request_after_check(dut):
    bench = await setup(dut, mode=ONE_SHOT)
    lanes = bench.lanes
    bench.command("align_start")
    await bench.cycles(16)
    command = bench.commands[-1][0]
    assert bench.states[command + 1] == "DIVRESET"
    assert bench.req_rises == [command + CHECK_CYCLES + 2], (command, bench.req_rises)

    # Illegal lengths drop the request and raise none
    bench.set_config(period=48 * lanes, frame_len=32 * lanes)
    bench.command("align_start")
    await bench.cycles(40)
    command = bench.commands[-1][0]
    assert len(bench.req_rises) == 1 and bench.req_falls == [command + 1], (command, bench.req_falls)
    assert bench.first_cycle("ERROR", command) == command + CHECK_CYCLES + 1
    assert bench.irq_cycles("CONFIG_ERROR", command) == [command + CHECK_CYCLES + 1]
    assert bench.status["cause"] == "CONFIG"
    assert not bench.divider_edges


@cocotb.test()
async def test_relock_reads_search(dut):
    bench = await setup(dut, ack_timeout=2, policy=1)
    bench.ack_enabled = False
    bench.source.add(periodic(bench, 60, 12))
    bench.command("align_start")
    assert await bench.wait_state("ERROR", 2000)
    error = bench.first_cycle("ERROR")
    await bench.cycles(40)
    assert bench.causes[error] == "ACK_TIMEOUT"
    assert bench.states[error + 1:error + 29] == ["SEARCH"] * 28, bench.states[error:error + 30]
    assert "IDLE" not in bench.states[bench.commands[0][0] + 1:]


@cocotb.test()
async def test_edges_counted_during_check(dut):
    bench = await setup(dut)
    await lock(bench, first_cycle=8, start_at=2)
    result = bench.model_capture()
    second = result.edges[1]
    assert bench.req_rises[0] == half_period_cycle(second, bench.cfg.period, bench.lanes) + 1



@cocotb.test()
async def test_check_random_lengths(dut):
    bench = await setup(dut)
    lanes = bench.lanes
    rng = random.Random(11)
    legal_count = 0
    for trial in range(48):
        frame = rng.randrange(2 * lanes, 65537)
        if trial % 2:
            frame -= frame % lanes
            period = frame * rng.randrange(-(-32 * lanes // frame), (1 << 24) // frame + 1)
        else:
            period = rng.randrange(32 * lanes, (1 << 24) + 1)
            period -= period % lanes
        bench.set_config(frame_len=frame, period=period)
        bench.command("align_start")
        await bench.cycles(CHECK_CYCLES + 3)
        legal = period % frame == 0
        legal_count += legal
        assert bench.status["state"] == ("SEARCH" if legal else "ERROR"), (frame, period, bench.status)
        bench.command("align_stop")
        await bench.cycles(2)
    assert legal_count >= 20


async def stop_in_rise_cycle(dut, rise):
    """Align with channel 0 seen stopped for 6 cycles from cycle rise, or find the rise when rise is None."""
    bench = await setup(dut)
    bench.source.add(periodic(bench, 60, 16))
    bench.command("align_start")
    if rise is None:
        assert await bench.wait_state("SETTLE", ALIGN_LIMIT), bench.status
        return bench
    assert await bench.wait_for(lambda: bench.cycle + 1 == rise, ALIGN_LIMIT)
    bench.running &= ~1
    await bench.cycles(6)
    bench.running = bench.all_channels
    await bench.cycles(3000)
    return bench


@cocotb.test()
async def test_stop_in_request_rise_cycle(dut):
    """A write side seen stopped in the cycle div_reset_req rises fails the start with START_LATE."""
    rise = (await stop_in_rise_cycle(dut, None)).req_rises[0]
    bench = await stop_in_rise_cycle(dut, rise)
    stopped = [cycle for cycle, running in enumerate(bench.running_history) if not running & 1]
    assert bench.req_rises[:1] == [rise], f"request rose in {bench.req_rises}, expected {rise}"
    assert stopped[:1] == [rise], f"channel 0 first seen stopped in {stopped[:1]}, expected {rise}"
    assert "START_LATE" in bench.causes, f"no START_LATE for a stop seen in the rise cycle {rise}: {bench.status}"


# Edges around a restart. The edges of word t - 2 on belong to the new
# alignment and take the MARGIN_SIDE and mode of the ALIGN_CTRL it takes in
# cycle t, and the older ones keep the previous alignment's.
RESTART_OFFSETS = (-3, -2, -1)
FIRST_NEW_WORD = -2


def flagged_edge(word, lanes):
    """Edge just after sample instant n - 1 of the word's lane 1, seen by the late copy at n - 1."""
    return word * lanes + 1 - 0.95


def spec_report(x, side, skew, lanes):
    """Word, margin flag and d of an edge at time x, from the margin resolution table."""
    nominal = math.ceil(x)
    early = math.ceil(x + skew)
    late = math.ceil(x - skew)
    flagged = not (early == nominal and late == nominal)
    chosen = early if side == EARLY else late
    delta = chosen - nominal if flagged and abs(chosen - nominal) <= 1 else 0
    return nominal // lanes, int(flagged), delta


def reports_of_word(bench, word):
    return [(margin, delta) for cycle, margin, delta in bench.edge_reports
            if cycle == word + EDGE_LATENCY]


def check_restart_report(bench, x, old, new, offset):
    """The edge at x is reported under the settings that govern its word."""
    side, mode = new if offset >= FIRST_NEW_WORD else old
    word, margin, delta = spec_report(x, side, bench.source.skew, bench.lanes)
    expected = [] if mode == ONE_SHOT else [(margin, delta)]
    reports = reports_of_word(bench, word)
    assert reports == expected, (offset, old, new, reports, expected)


async def command_at(bench, name, cycle):
    assert bench.cycle + 1 < cycle, (bench.cycle, cycle)
    assert await bench.wait_for(lambda: bench.cycle + 1 == cycle, 1000)
    bench.command(name)
    await bench.cycles(1)
    assert bench.commands[-1] == (cycle, name), (bench.commands[-1], cycle)


def clear_records(bench):
    for name in ("releases", "req_rises", "req_falls", "divider_edges", "start_points",
                 "lock_events", "evt_locks", "irqs", "boundaries"):
        getattr(bench, name).clear()


@cocotb.test()
async def test_restart_side_align_start(dut):
    bench = await setup(dut)
    lanes = bench.lanes
    for old_side, new_side in ((LATE, EARLY), (EARLY, LATE)):
        for offset in RESTART_OFFSETS:
            bench.set_config(margin_side=old_side)
            await command_at(bench, "align_start", bench.cycle + 2)
            start = bench.cycle + 20
            x = flagged_edge(start + offset, lanes)
            bench.source.add([x])
            bench.set_config(margin_side=new_side)
            await command_at(bench, "align_start", start)
            await bench.cycles(12)
            check_restart_report(bench, x, (old_side, PERIODIC), (new_side, PERIODIC), offset)


@cocotb.test()
async def test_restart_mode_align_start(dut):
    bench = await setup(dut)
    lanes = bench.lanes
    for old_mode, new_mode in ((PERIODIC, ONE_SHOT), (ONE_SHOT, PERIODIC)):
        for offset in RESTART_OFFSETS:
            # An edge clears any arm that a one-shot request left
            bench.source.add([(bench.cycle + 4) * lanes + 0.3])
            await bench.cycles(10)
            assert bench.sysref_status["armed"] == 0
            start = bench.cycle + 14
            # The previous command comes late enough to raise no one-shot request
            bench.set_config(mode=old_mode)
            await command_at(bench, "align_start", start - 10)
            x = flagged_edge(start + offset, lanes)
            bench.source.add([x])
            bench.set_config(mode=new_mode)
            await command_at(bench, "align_start", start)
            await bench.cycles(12)
            check_restart_report(bench, x, (LATE, old_mode), (LATE, new_mode), offset)
            assert not [c for c in bench.req_rises if start - 10 <= c <= start], bench.req_rises


@cocotb.test()
async def test_restart_checks_of_word_before(dut):
    """Period and gap checks of words t - 3 and t - 2 under a mode that changes."""
    bench = await setup(dut)
    lanes = bench.lanes
    period = bench.cfg.period
    for offset in (-3, -2):
        # Edge at distance P + 1 from its predecessor, new mode one-shot or gapped
        new_mode = ONE_SHOT if offset == -3 else GAPPED
        bench.set_config(mode=PERIODIC)
        first = bench.cycle + 20
        await command_at(bench, "align_start", first - 10)
        times = [first * lanes + 0.3, first * lanes + 0.3 + period + 1]
        bench.source.add(times)
        word = math.ceil(times[1]) // lanes
        start = word - offset
        bench.set_config(mode=new_mode)
        await command_at(bench, "align_start", start)
        await bench.cycles(12)
        errors = bench.irq_cycles("PERIOD_ERROR", first)
        assert errors == ([word + 5] if offset == -3 else []), (offset, errors, word)
        await bench.cycles(40)

        # Missing edge, counted in the word that holds sample e + P + 1, new mode gapped
        bench.set_config(mode=PERIODIC)
        first = bench.cycle + 20
        await command_at(bench, "align_start", first - 10)
        edge = first * lanes + 0.3
        bench.source.add([edge])
        word = (math.ceil(edge) + period + 1) // lanes
        start = word - offset
        bench.set_config(mode=GAPPED)
        await command_at(bench, "align_start", start)
        await bench.cycles(12)
        gaps = bench.irq_cycles("GAP", first)
        assert gaps == ([word + 5] if offset == -3 else []), (offset, gaps, word)
        await bench.cycles(40)


async def relock_case(dut, trigger):
    """Relocks with new settings around an edge of word t - 3, t - 2 or t - 1.

    Every new alignment needs a single edge, so the edge of word t - 2 ends
    SEARCH when it is there, and the divider edge must then lie on its grid.
    """
    bench = await setup(dut, policy=int(trigger == "automatic"))
    lanes = bench.lanes
    step = bench.cfg.period // lanes
    first = 60
    times = periodic(bench, first, 90, phase=0.05)
    bench.source.add(times)
    await lock(bench, first_cycle=first, count=0)
    steps = [(EARLY, PERIODIC, -2), (LATE, GAPPED, -3), (EARLY, PERIODIC, -1), (LATE, ONE_SHOT, -2)]
    old = (LATE, PERIODIC)
    for side, mode, offset in steps:
        x = next(t for t in times if math.ceil(t) // lanes >= bench.cycle + 12)
        start = math.ceil(x) // lanes - offset
        clear_records(bench)
        bench.set_config(margin_side=side, mode=mode, edges_n=1)
        if trigger == "automatic":
            bench.ingress_event(start, "slip", 0)
        else:
            await command_at(bench, "relock", start)
        assert await bench.wait_for(lambda: bench.cycle > start + 1, 1000)
        assert bench.states[start:start + 2] == ["LOCKED", "DIVRESET" if mode == ONE_SHOT else "SEARCH"]
        if trigger == "automatic":
            assert bench.irq_cycles("LOCK_LOST") == [start + 1], (bench.irq_cycles("LOCK_LOST"), start)
        assert await bench.wait_state("LOCKED", ALIGN_LIMIT), (side, mode, offset, bench.status)
        check_restart_report(bench, x, old, (side, mode), offset)
        assert bench.status["tries"] == 1, (side, mode, offset, bench.status)
        arm = (bench.req_rises[0],) if mode == ONE_SHOT else ()
        result = bench.model_capture(arm_words=arm)
        expect = expected_lock(bench, result, start + 1 + FRESH_CYCLES)
        if offset == FIRST_NEW_WORD and mode != ONE_SHOT:
            assert expect["last"].word == start + offset
        await bench.cycles(step)
        check_lock(bench, expect)
        old = (side, mode)


@cocotb.test()
async def test_restart_settings_relock(dut):
    await relock_case(dut, "command")


@cocotb.test()
async def test_restart_settings_automatic_relock(dut):
    await relock_case(dut, "automatic")


# Restart arm. The arm leads the request by six cycles, and the request waits
# for six cycles with the arm high and every enabled write side running.
ARM_LEAD = 6


def rises(history, after=0):
    return [c for c in range(max(after, 1), len(history)) if history[c] and not history[c - 1]]


def falls(history, after=0):
    return [c for c in range(max(after, 1), len(history)) if history[c - 1] and not history[c]]


async def due_in_divreset(bench, after):
    """Wait for DIVRESET and return the due cycle of the first request, from the model."""
    assert await bench.wait_state("DIVRESET", ALIGN_LIMIT), bench.status
    entry = bench.first_cycle("DIVRESET", after)
    result = bench.model_capture()
    last = search_edges(bench, result.edges, search_start(bench, after), entry)
    assert last is not None, "model finds no edge that ends SEARCH"
    due = half_period_cycle(last, bench.cfg.period, bench.lanes) + 1
    assert bench.cycle + 2 < due - ARM_LEAD, f"test setup: DIVRESET in {entry}, request due in {due}"
    return due


async def stop_channel(bench, first, last, channel=0):
    """Channel seen stopped from cycle first to cycle last."""
    assert await bench.wait_for(lambda: bench.cycle + 1 == first, ALIGN_LIMIT)
    bench.running &= ~(1 << channel)
    await bench.cycles(last - first + 1)
    bench.running = bench.all_channels
    stopped = [c for c, running in enumerate(bench.running_history) if not running >> channel & 1]
    assert stopped[-(last - first + 1):] == list(range(first, last + 1)), "test setup: stop not where planned"


async def fresh_alignment(bench, **fields):
    bench.command("align_stop")
    await bench.cycles(20)
    bench.set_config(**fields)
    bench.source.edges = []
    bench.source.add(periodic(bench, bench.cycle + 40, 12))
    bench.command("align_start")
    await bench.cycles(1)
    return bench.commands[-1][0]


@cocotb.test()
async def test_arm_one_shot(dut):
    """One-shot mode: the arm rises in t + 7 and the request six cycles later, in t + 13."""
    bench = await setup(dut, mode=ONE_SHOT)
    bench.command("align_start")
    await bench.cycles(20)
    command = bench.commands[-1][0]
    assert rises(bench.arm_history) == [command + 7], (command, rises(bench.arm_history))
    assert bench.req_rises == [command + 7 + ARM_LEAD], (command, bench.req_rises)
    assert all(bench.arm_history[command + 7:]), "arm fell before the release"


@cocotb.test()
async def test_arm_periodic(dut):
    """Periodic and gapped mode: the arm rises six cycles before the due cycle and stays high up to the release."""
    bench = await setup(dut)
    for mode in (PERIODIC, GAPPED):
        clear_records(bench)
        command = await fresh_alignment(bench, mode=mode)
        assert await bench.wait_state("LOCKED", ALIGN_LIMIT), (mode, bench.status)
        result = bench.model_capture()
        expect = expected_lock(bench, result, search_start(bench, command + 1))
        check_lock(bench, expect)
        due, release = expect["rise"], expect["release"]
        assert rises(bench.arm_history, command) == [due - ARM_LEAD], (mode, due, rises(bench.arm_history, command))
        assert falls(bench.arm_history, command) == [release + 1], (mode, release, falls(bench.arm_history, command))


@cocotb.test()
async def test_request_waits_for_write_side(dut):
    """A write side stopped around the due cycle holds the request until x + 6, x the first cycle all run again."""
    bench = await setup(dut)
    channel = bench.channels - 1
    # (first stopped cycle, cycle after the last one) relative to the due cycle
    for first, back in ((-7, -3), (-7, 0), (-2, 4), (-1, 1)):
        clear_records(bench)
        command = await fresh_alignment(bench)
        due = await due_in_divreset(bench, command + 1)
        await stop_channel(bench, due + first, due + back - 1, channel)
        x = due + back
        assert await bench.wait_for(lambda: bench.req_rises, 100), (first, back, bench.status)
        assert bench.req_rises == [max(due, x + ARM_LEAD)], (first, back, due, bench.req_rises)
        assert rises(bench.arm_history, command) == [due - ARM_LEAD], (first, back, due, rises(bench.arm_history, command))
        assert await bench.wait_state("LOCKED", ALIGN_LIMIT), (first, back, bench.status)


@cocotb.test()
async def test_stop_after_arm_restarts_count(dut):
    """A one-cycle stop between the arm and the due cycle restarts the six-cycle count."""
    bench = await setup(dut)
    for offset in range(-ARM_LEAD, 0):
        clear_records(bench)
        command = await fresh_alignment(bench)
        due = await due_in_divreset(bench, command + 1)
        stop = due + offset
        await stop_channel(bench, stop, stop)
        assert await bench.wait_for(lambda: bench.req_rises, 100), (offset, bench.status)
        assert bench.req_rises == [stop + 1 + ARM_LEAD], (offset, due, bench.req_rises)
        assert rises(bench.arm_history, command) == [due - ARM_LEAD], (offset, due, rises(bench.arm_history, command))


@cocotb.test()
async def test_arm_low_after_off_grid_divider_edge(dut):
    """After an off-grid divider edge the arm falls with the request in w + 7 and rises six cycles before the repeat."""
    bench = await setup(dut)
    lanes = bench.lanes
    period = bench.cfg.period
    times = periodic(bench, 60, 20)
    times = [t + 5 if j in (2, 3) else t for j, t in enumerate(times)]
    bench.source.add(times)
    bench.command("align_start")
    assert await bench.wait_state("LOCKED", ALIGN_LIMIT), bench.status
    edges = bench.model_capture().edges
    requests = bench.req_rises
    assert len(requests) == 3, requests
    arm_falls, arm_rises = falls(bench.arm_history), rises(bench.arm_history)
    for number, (rise, repeat) in enumerate(zip(requests, requests[1:])):
        divider = next(e for e in edges if e.nominal >= rise * lanes)
        drop = divider.word + DECISION_DELAY + 1
        due = half_period_cycle(divider, period, lanes) + 1
        assert repeat == due, (number, repeat, due)
        assert drop in bench.req_falls, (number, drop, bench.req_falls)
        assert arm_falls[number] == drop, (number, drop, arm_falls)
        assert arm_rises[number + 1] == due - ARM_LEAD, (number, due, arm_rises)
        assert due - ARM_LEAD - drop >= 3, f"arm low for {due - ARM_LEAD - drop} cycles"


@cocotb.test()
async def test_one_shot_ack_hold(dut):
    """A one-shot request held back by a high acknowledge that falls in cycle n rises in n + 3, or in t + 13 when that is later."""
    bench = await setup(dut, mode=ONE_SHOT)
    bench.ack_enabled = False
    for delay in (4, 10, 11, 17, 30):
        clear_records(bench)
        bench.command("align_stop")
        await bench.cycles(10)
        command = bench.cycle + 3
        bench.ack = 1
        bench.ack_fall_at = command + delay
        await command_at(bench, "align_start", command)
        await bench.cycles(delay + 20)
        assert bench.ack_fall_at is None and bench.ack == 0, "test setup: acknowledge still high"
        assert bench.req_rises == [max(command + delay + 3, command + 13)], (delay, command, bench.req_rises)
        assert rises(bench.arm_history, command) == [command + 7], (delay, rises(bench.arm_history, command))
