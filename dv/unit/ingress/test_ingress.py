"""Ingress and skew monitor unit tests."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from ingress_harness import CORE_PERIOD, Harness

TOPLEVEL = "rsl_ingress_tb"
SOURCES = [
    "rtl/pkg/rsl_pkg.sv",
    "rtl/if/rsl_align_if.sv",
    "rtl/if/rsl_beat_if.sv",
    "rtl/if/rsl_csr_if.sv",
    "rtl/lib/rsl_sync.sv",
    "rtl/lib/rsl_dc_ram.sv",
    "rtl/core/rsl_ingress_wr.sv",
    "rtl/core/rsl_ingress_rd.sv",
    "rtl/core/rsl_ingress.sv",
    "rtl/core/rsl_skew_monitor.sv",
    "dv/unit/ingress/rsl_ingress_tb.sv",
]

# Path from the ADC edge that samples a word to the start of the first core
# cycle in which it can be popped, in ADC cycles: one cycle into the buffer,
# the clock phase (0 to 1) and one synchronizer cycle. A metastable first
# synchronizer flop adds a cycle in silicon, which simulation never shows.
PATH_MIN_CYCLES = 2.0
PATH_MAX_CYCLES = 3.0

# After an ADC reset of at least ADC_RESET_CYCLES, the first word written is
# word 5 or 6, counting the word sampled by the first edge out of reset as 1.
ADC_RESET_CYCLES = 12
FIRST_WORD_MIN = 5
FIRST_WORD_MAX = 6


def drift(step_ps, half_cycles):
    """Slow triangular phase drift with the mean period equal to the core period."""
    return lambda cycle: CORE_PERIOD + (step_ps if (cycle // half_cycles) % 2 == 0 else -step_ps)


async def start_and_release(h, start_point, release_words):
    """Start point once the write side has restarted, then the release, as in START and RELEASE."""
    dut = h.dut
    await h.wait_for("wr_restarted")
    dut.start_point.value = start_point
    dut.start_valid.value = 1
    await h.wait_for("wr_writing", limit=4000)
    while int(dut.rd_occupancy.value) < release_words:
        await FallingEdge(dut.clk)
    assert int(dut.rd_head_first.value) == 1, "head word is not tagged first at release"
    await h.pulse("release_pulse")
    dut.restart_arm.value = 0
    dut.start_valid.value = 0
    await h.core_cycles(2)
    h.release_cycle = h.releases[-1]


async def aligned_start(h, start_point, release_words, gap_cycles=5, late_start=False):
    """One aligned start as the FSM runs it: flush and arm together, a short
    restart gap that ends before the flush handshake does, start point, release.
    Returns the number of the restart word."""
    dut = h.dut
    dut.flush.value = 1
    dut.align_mode.value = 1
    dut.restart_arm.value = 1
    await h.adc_cycles(2)
    restart_from = h.adc_cycle + 1
    h.valid_fn = lambda cycle: not (restart_from <= cycle < restart_from + gap_cycles)
    await h.wait_for("wr_flushed")
    dut.flush.value = 0
    flush_end = h.adc_cycle
    await h.wait_for("wr_restarted")
    restart_cycle, restart_word = next(
        (cycle, h.word_number[samples])
        for cycle, _, taken, samples, _ in h.sampled
        if taken and cycle >= restart_from + gap_cycles
    )
    # The write side stays flushed for the request flop and two synchronizer
    # cycles after flush falls, so this word reached a flushed write side.
    assert restart_cycle < flush_end + 2, "restart word did not arrive during the flush"

    if late_start:
        await h.adc_cycles((start_point >> h.lane_bits) + 4)
        dut.start_point.value = start_point
        dut.start_valid.value = 1
        return restart_word
    await start_and_release(h, start_point, release_words)
    return restart_word


@cocotb.test()
async def test_free_mode_drift(dut):
    """Free mode after reset: self-release at 8 words, every word once, markers and index, phase drift."""
    h = Harness(dut, seed=11)
    h.period_fn = drift(4, 150)
    await h.start()
    await h.core_cycles(1500)
    assert not h.events["underflow"] and not h.events["overflow"] and not h.events["slip"]
    runs = h.runs()
    assert len(runs) == 1
    assert h.check_run(runs[0]) > 1000
    assert h.word_number[runs[0][0].samples] <= 12, "write side started late after reset"
    assert min(words for _, words, _ in h.occupancy[-1000:]) >= 5, "occupancy left the half-depth region"


@cocotb.test()
async def test_valid_gaps_underflow(dut):
    """Valid gaps drain the buffer until an underflow; the channel flushes and re-releases."""
    h = Harness(dut, seed=12)
    await h.start()
    await h.core_cycles(100)
    h.valid_fn = lambda cycle: cycle % 20 != 0
    await h.core_cycles(400)
    h.valid_fn = None
    await h.core_cycles(200)
    assert h.events["underflow"], "no underflow"
    assert not h.events["slip"] and not h.events["overflow"]
    runs = h.runs()
    assert len(runs) >= 2
    for run in runs:
        h.check_run(run)


@cocotb.test()
async def test_full_edge_and_slip(dut):
    """Aligned mode: the buffer fills to exactly 16 words, the 17th word overflows, and the lost word is a slip."""
    h = Harness(dut, seed=13)
    await h.start()
    await h.core_cycles(50)
    start = h.mframe_len + 1
    await h.flush_channel(align_mode=1)
    dut.restart_arm.value = 1
    await h.adc_cycles(6)
    h.valid_fn = lambda cycle, begin=h.adc_cycle: not (begin <= cycle < begin + 10)
    await h.wait_for("wr_restarted", limit=200)
    dut.start_point.value = start
    dut.start_valid.value = 1
    await h.wait_for("wr_writing", limit=4000)
    await h.wait_for("rd_occupancy", 16, limit=100)
    assert not h.events["overflow"], "overflow before the buffer was full"
    await h.core_cycles(8)
    assert h.events["overflow"], "no overflow on a full buffer"
    assert int(dut.rd_occupancy.value) == 16
    release_from = h.core_cycle
    await h.pulse("release_pulse")
    await h.core_cycles(100)
    assert h.events["slip"], "dropped words were not reported as a slip"
    runs = h.runs(since_cycle=release_from)
    assert len(runs) == 1
    # The first 16 words are intact
    h.check_run(runs[0][:16], start_lane=start % h.lanes)


@cocotb.test()
async def test_empty_edge(dut):
    """A release pulse while the buffer is empty is an underflow; the channel then runs free."""
    h = Harness(dut, seed=14)
    await h.start()
    await h.core_cycles(50)
    await h.flush_channel(align_mode=1)
    dut.restart_arm.value = 1
    await h.core_cycles(20)
    assert int(dut.rd_occupancy.value) == 0
    release_from = h.core_cycle
    await h.pulse("release_pulse")
    await h.core_cycles(3)
    assert len(h.events["underflow"]) == 1
    assert not h.runs(since_cycle=release_from), "beat popped from an empty buffer"
    # Runs free until the next FSM flush
    await h.core_cycles(100)
    runs = h.runs(since_cycle=release_from)
    assert len(runs) == 1
    h.check_run(runs[0])


@cocotb.test()
async def test_aligned_start(dut):
    """Aligned mode: restart word, start point on a lane other than 0, release pulse, index and markers."""
    h = Harness(dut, seed=15)
    h.period_fn = drift(2, 200)
    await h.start()
    await h.core_cycles(40)
    start = h.mframe_len + 3 % h.lanes
    restart_word = await aligned_start(h, start, release_words=6)
    await h.core_cycles(1200)
    assert not any(h.events[name] for name in ("slip", "overflow", "underflow", "lost"))
    runs = h.runs(since_cycle=h.release_cycle)
    assert len(runs) == 1
    # The monitor sees an input one sample after it was driven and an output
    # right after the edge, so a head beat in the cycle after the release
    # shows up in the same sample as the release pulse.
    assert [c for c, _ in h.beats if c >= h.release_cycle][0] == h.release_cycle, "head beat not in the cycle after release"
    h.check_run(runs[0], start_lane=start % h.lanes, first_word=restart_word + (start >> h.lane_bits))
    assert runs[0][0].index == (h.mframe_len - start % h.lanes) % h.mframe_len


@cocotb.test()
async def test_late_start(dut):
    """A start point that has already passed raises wr_late and writes nothing."""
    h = Harness(dut, seed=16)
    await h.start()
    await h.core_cycles(40)
    flush_from = h.core_cycle
    await aligned_start(h, 2 * h.lanes + 1, release_words=0, late_start=True)
    await h.wait_for("wr_late", limit=50)
    assert int(dut.wr_writing.value) == 0
    await h.core_cycles(30)
    assert int(dut.rd_occupancy.value) == 0
    # Leaving aligned mode lets the channel run free
    dut.align_mode.value = 0
    dut.restart_arm.value = 0
    dut.start_valid.value = 0
    await h.core_cycles(60)
    runs = h.runs(since_cycle=flush_from + 10)
    assert len(runs) == 1
    h.check_run(runs[-1])


@cocotb.test()
async def test_mode_falls_while_waiting(dut):
    """align_mode falling while the write side waits for the restart starts free mode at once."""
    h = Harness(dut, seed=17)
    await h.start()
    await h.core_cycles(40)
    await h.flush_channel(align_mode=1)
    await h.core_cycles(30)
    assert int(dut.wr_writing.value) == 0
    dut.align_mode.value = 0
    await h.core_cycles(40)
    assert int(dut.rd_released.value) == 1
    runs = h.runs()
    h.check_run(runs[-1])


@cocotb.test()
async def test_ramp(dut):
    """Ramp mode, free and aligned, with drift: no sample lost, duplicated or reordered."""
    h = Harness(dut, seed=18)
    h.period_fn = drift(4, 120)
    await h.start()
    dut.ramp_en.value = 1
    await h.flush_channel(align_mode=0)
    await h.core_cycles(600)
    runs = h.runs()
    h.check_run(runs[-1], ramp=True)
    assert runs[-1][0].samples == tuple(range(h.lanes)), "ramp does not start at 0 after the flush"
    mark = h.core_cycle
    start = 2 * h.mframe_len + 1
    await aligned_start(h, start, release_words=5)
    await h.core_cycles(800)
    runs = h.runs(since_cycle=h.release_cycle)
    assert len(runs) == 1
    h.check_run(runs[0], start_lane=start % h.lanes, ramp=True)
    assert not any(h.events[name] for name in ("slip", "overflow", "underflow"))


@cocotb.test()
async def test_adc_reset_mid_traffic(dut):
    """ADC reset alone: lost event, output stops, a word in the first cycle after the reset is not taken."""
    h = Harness(dut, seed=19)
    await h.start()
    await h.core_cycles(200)
    await FallingEdge(dut.adc_clk)
    dut.adc_rst_n.value = 0
    await h.adc_cycles(3)
    reset_cycle = h.core_cycle
    await h.wait_for("wr_running", 0, limit=10)
    await h.core_cycles(20)
    assert len(h.events["lost"]) == 1
    stopped = [c for c, _ in h.beats if c > h.events["lost"][0] + 1]
    assert not stopped, "beats after the lost event"
    await FallingEdge(dut.adc_clk)
    dut.adc_rst_n.value = 1
    first_after = len(h.valid_words) + 1  # word sampled at the first edge out of reset
    await h.core_cycles(200)
    assert int(dut.wr_running.value) == 1
    runs = h.runs(since_cycle=h.events["lost"][0])
    assert len(runs) == 1
    head = h.word_number[runs[0][0].samples]
    assert head > first_after - 1, "the word in the first cycle after the ADC reset was taken"
    h.check_run(runs[0])
    assert runs[0][0].index == 0
    assert not h.events["slip"]


@cocotb.test()
async def test_first_word_after_adc_reset(dut):
    """First word written after an ADC reset, counted from the first word sampled out of reset, over the clock phase."""
    h = Harness(dut, seed=23)
    await h.start(phase_ps=0)
    await h.core_cycles(40)
    counts = []
    for _ in range(24):
        h.phase_shift = CORE_PERIOD // 24
        await h.adc_cycles(2)
        await FallingEdge(dut.adc_clk)
        dut.adc_rst_n.value = 0
        await h.adc_cycles(ADC_RESET_CYCLES)
        await FallingEdge(dut.adc_clk)
        dut.adc_rst_n.value = 1
        reset_end = h.core_cycle
        first_out = len(h.valid_words)  # sampled by the first edge with adc_rst_n high
        await h.core_cycles(60)
        runs = h.runs(since_cycle=reset_end)
        assert len(runs) == 1
        h.check_run(runs[0])
        counts.append(h.word_number[runs[0][0].samples] - first_out + 1)
    dut._log.info("first word written after the ADC reset: %s", ", ".join(map(str, counts)))
    assert min(counts) >= FIRST_WORD_MIN and max(counts) <= FIRST_WORD_MAX


@cocotb.test()
async def test_core_reset_mid_traffic(dut):
    """Core reset alone: no beats in reset, write side held flushed, clean restart and a release pulse right after."""
    h = Harness(dut, seed=20)
    await h.start()
    await h.core_cycles(200)
    # The beat sampled at the edge that drives the reset is still from before it
    reset_start = h.core_cycle + 1
    dut.rst_n.value = 0
    await h.core_cycles(8)
    dut.rst_n.value = 1
    words_at_reset_end = len(h.valid_words)
    reset_end = h.core_cycle
    # A release pulse in the first cycle after the reset meets a read side that is still flushing
    await h.pulse("release_pulse")
    await h.core_cycles(3)
    assert not [c for c, _ in h.beats if reset_start < c <= reset_end + 3]
    await h.core_cycles(200)
    runs = h.runs(since_cycle=reset_end)
    assert len(runs) == 1
    head = h.word_number[runs[0][0].samples]
    assert head >= words_at_reset_end, "a word written during the core reset came out"
    h.check_run(runs[0])
    assert not h.events["underflow"] and not h.events["lost"]


@cocotb.test()
async def test_path_latency(dut):
    """Path from the ADC edge that samples the start word to the first core cycle that can pop it, over the clock phase."""
    h = Harness(dut, seed=21)
    await h.start(phase_ps=0)
    await h.core_cycles(40)
    latencies = []
    for step in range(12):
        # One long ADC cycle moves the clock phase by a twelfth of a period
        h.phase_shift = CORE_PERIOD // 12
        await h.adc_cycles(2)
        start = h.mframe_len + step % h.lanes
        restart_word = await aligned_start(h, start, release_words=1)
        edge = h.valid_time[restart_word + (start >> h.lane_bits)]
        visible = next(time for _, words, time in h.occupancy if time > edge and words >= 1)
        latencies.append((visible - CORE_PERIOD // 2 - edge) / CORE_PERIOD)
        runs = h.runs(since_cycle=h.release_cycle)
        h.check_run(runs[0], start_lane=start % h.lanes, first_word=restart_word + (start >> h.lane_bits))
        await h.core_cycles(10)
    dut._log.info("path from sampling edge to first pop cycle, ADC cycles: %s", ", ".join(f"{value:.2f}" for value in latencies))
    dut._log.info("minimum %.2f, maximum %.2f", min(latencies), max(latencies))
    assert PATH_MIN_CYCLES < min(latencies) and max(latencies) <= PATH_MAX_CYCLES
    assert max(latencies) - min(latencies) > 0.8, "the phase sweep did not cover the clock period"


@cocotb.test()
async def test_skew_monitor(dut):
    """Window minimum and maximum, LAST, LOCK_REF and drift alarms against a model fed by the marker pops."""
    h = Harness(dut, seed=22)
    h.period_fn = drift(30, 60)
    await h.start()
    dut.window_frames.value = 5
    dut.occ_low.value = 7 * h.lanes
    dut.occ_high.value = 9 * h.lanes
    dut.drift_max.value = h.lanes - 1
    await h.core_cycles(40)
    await aligned_start(h, h.mframe_len, release_words=8)
    await h.core_cycles(160)
    dut.aligned.value = 1
    await h.pulse("lock_event")
    lock_cycle = h.core_cycle
    await h.core_cycles(1500)
    window, low, high, drift_max = 5, 7 * h.lanes, 9 * h.lanes, h.lanes - 1
    # Windows count from the aligned release; every pop of a marker is one sample
    samples = [value for cycle, value in h.mark_pops if cycle >= h.release_cycle]
    after_lock = [value for cycle, value in h.mark_pops if cycle > lock_cycle + 1]
    lock_ref = after_lock[0]
    assert int(dut.skew_lock_ref.value) == lock_ref
    expected_alarms = 0
    lock_index = len(samples) - len(after_lock)
    complete = len(samples) // window
    for number in range(complete):
        chunk = samples[number * window : (number + 1) * window]
        bad = min(chunk) < low or max(chunk) > high
        if (number + 1) * window > lock_index:
            bad |= lock_ref - min(chunk) > drift_max or max(chunk) - lock_ref > drift_max
        expected_alarms += bad
    last_chunk = samples[(complete - 1) * window : complete * window]
    await h.core_cycles(1)
    assert int(dut.skew_last.value) == samples[-1]
    assert (int(dut.skew_min.value), int(dut.skew_max.value)) == (min(last_chunk), max(last_chunk))
    assert len(set(samples)) > 1, "occupancy did not move, the test has no drift"
    assert 0 < expected_alarms < complete, "the settings give no mix of clean and alarmed windows"
    assert len(h.events["drift"]) == expected_alarms, f"{len(h.events['drift'])} alarms, expected {expected_alarms}"

    # The beats after the release follow the model, and a marker pop comes with every marked beat and no other
    runs = h.runs(since_cycle=h.release_cycle)
    assert len(runs) == 1
    h.check_run(runs[0])
    marked = [cycle for cycle, beat in h.beats if beat.mark and cycle >= h.release_cycle]
    pops = [cycle for cycle, _ in h.mark_pops if cycle >= h.release_cycle]
    assert marked and pops == marked, f"marker pops in cycles {pops[:8]}, marked beats in cycles {marked[:8]}"


@cocotb.test()
async def test_disabled_channel(dut):
    """A channel outside ch_enable stays in free mode through an aligned flush and ignores release_pulse."""
    h = Harness(dut, seed=23)
    await h.start()
    await h.core_cycles(40)
    dut.ch_enable.value = 0
    flush_from = h.core_cycle
    await h.flush_channel(align_mode=1)
    dut.restart_arm.value = 1
    await h.core_cycles(60)
    assert int(dut.rd_released.value) == 1, "disabled channel did not release itself"
    await h.pulse("release_pulse")

    # Neither TUSER.ALIGN nor a lock reference while the FSM is aligned
    flagged = []

    async def watch_align_flag():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.beat_valid.value) and int(dut.beat_aligned.value):
                flagged.append(h.core_cycle)

    watcher = cocotb.start_soon(watch_align_flag())
    dut.aligned.value = 1
    await h.pulse("lock_event")
    await h.core_cycles(100)
    watcher.cancel()
    runs = h.runs(since_cycle=flush_from + 2)
    assert len(runs) == 1
    h.check_run(runs[0])
    assert int(dut.wr_restarted.value) == 0
    assert not flagged, f"beats marked aligned from cycle {flagged[0]} on"
    assert h.mark_pops, "no marker popped after the lock event"
    assert int(dut.skew_lock_ref.value) == 0, "LOCK_REF taken on a disabled channel"


@cocotb.test()
async def test_slip_fast_adc(dut):
    """A faster ADC clock overflows a running buffer: words are dropped, never duplicated or reordered, and the gap is a slip."""
    h = Harness(dut, seed=24)
    await h.start()
    await h.core_cycles(100)
    h.adc_period = CORE_PERIOD - 240
    await h.adc_cycles(80)
    h.adc_period = CORE_PERIOD
    await h.core_cycles(200)
    assert h.events["overflow"], "no overflow"
    assert h.events["slip"], "no slip"
    assert not h.events["underflow"]
    runs = h.runs()
    assert len(runs) == 1
    numbers = [h.word_number[beat.samples] for beat in runs[0]]
    assert all(later > earlier for earlier, later in zip(numbers, numbers[1:])), "word duplicated or reordered"
    dropped = sum(later - earlier - 1 for earlier, later in zip(numbers, numbers[1:]))
    assert dropped == len(h.events["overflow"]), f"{dropped} words missing, {len(h.events['overflow'])} overflow events"
    # After the last drop the stream is intact again
    last_gap = max(position for position in range(1, len(numbers)) if numbers[position] != numbers[position - 1] + 1)
    tail = runs[0][last_gap:]
    assert all(beat.index == (tail[0].index + position * h.lanes) % h.mframe_len for position, beat in enumerate(tail))


@cocotb.test()
async def test_period_change_while_running(dut):
    """A smaller P under a running index: the index finishes its multiframe under the old P, then counts modulo the new P."""
    lanes = len(dut.beat_ovr)
    old_period, new_period = 1024 * lanes, 32 * lanes
    h = Harness(dut, seed=25, frame_len=8 * lanes, mframe_len=old_period)
    await h.start()
    await h.core_cycles(400)
    change = h.core_cycle
    dut.mframe_len_m1.value = new_period - 1
    await h.core_cycles(old_period // lanes + 3 * new_period // lanes)
    assert not any(h.events[name] for name in ("slip", "overflow", "underflow", "lost"))
    runs = h.runs()
    assert len(runs) == 1
    expected, period, wraps = 0, old_period, 0
    for position, beat in enumerate(runs[0]):
        assert beat.index == expected, f"beat {position}: index {beat.index}, expected {expected}"
        expected += lanes
        if expected >= period:
            expected -= period
            period = new_period
            wraps += 1
    late = [beat.index for cycle, beat in h.beats if cycle > change + 2]
    assert max(late) >= new_period, "the index was below the new P at the change, the test has no case"
    assert wraps >= 3, "too few multiframes under the new P"


# A running read side offers a new F at the first core edge after it changes,
# and the write side takes the offer at the third ADC edge after that core
# edge: two synchronizer flops and the take flop. A synchronizer that resolves
# late adds an ADC cycle in silicon, which simulation never shows.
TAKE_EDGE = 3


def first_difference(got, want):
    position = next((index for index, (a, b) in enumerate(zip(got, want)) if a != b), min(len(got), len(want)))
    return f"frame starts differ from position {position}: got {got[position:position + 4]}, expected {want[position:position + 4]}"


def check_frame_starts(h, run, frame_len, changes):
    """Compare the frame starts of a free-mode run with the expected ones and return them."""
    starts = h.frame_starts(run)
    numbers = [h.word_number[beat.samples] for beat in run]
    want = h.expected_starts(numbers[0], numbers[-1], frame_len, changes)
    assert starts == want, first_difference(starts, want)
    return starts


def take_changes(h, offers, edge=TAKE_EDGE):
    """(first word with the new F, new F) for each (offer time, new F)."""
    return [(h.words_before(h.adc_edge_after(time, edge)), frame_len) for time, frame_len in offers]


@cocotb.test()
async def test_frame_length_change_while_running(dut):
    """F changes under a running channel, to larger and smaller values, over the clock phase: every frame start follows the F taken at the marker before it, and nothing slips."""
    h = Harness(dut, seed=26)
    lanes = h.lanes
    lengths = [3 * lanes + 1, 2 * lanes, 5 * lanes - 1, 2 * lanes + 1, 4 * lanes, 3 * lanes - 2]
    await h.start(phase_ps=0)
    await h.core_cycles(60)
    offers = []
    for step in range(24):
        h.phase_shift = CORE_PERIOD // 12
        await h.adc_cycles(2)
        await FallingEdge(dut.clk)
        offers.append((h.drive_frame_len(lengths[step % len(lengths)]), lengths[step % len(lengths)]))
        await h.core_cycles(40 + step % 7)
    await h.core_cycles(40)
    assert not any(h.events[name] for name in ("slip", "overflow", "underflow", "lost"))
    runs = h.runs()
    assert len(runs) == 1
    starts = check_frame_starts(h, runs[0], h.frame_len, take_changes(h, offers))
    assert len(starts) > 200

    # The run pins the take edge: one edge earlier or later moves some frame start
    numbers = [h.word_number[beat.samples] for beat in runs[0]]
    for edge in (TAKE_EDGE - 1, TAKE_EDGE + 1):
        other = h.expected_starts(numbers[0], numbers[-1], h.frame_len, take_changes(h, offers, edge))
        assert other != starts, f"a take at ADC edge {edge} gives the same frame starts, so the test does not pin the edge"


@cocotb.test()
async def test_two_quick_frame_length_changes(dut):
    """A second F applied while the first is on its way is offered once a marker of the first has been popped: two frame-start changes, in order."""
    h = Harness(dut, seed=27)
    lanes = h.lanes
    await h.start(phase_ps=0)
    await h.core_cycles(60)
    cycle_time = {}
    changes = []
    shortest = None
    for step, gap in enumerate((1, 2, 3, 5, 1, 2, 3, 5)):
        first_len, second_len = (3 * lanes + 1, 4 * lanes + 1) if step % 2 == 0 else (5 * lanes - 1, 2 * lanes)
        h.phase_shift = CORE_PERIOD // 8
        await h.adc_cycles(2)
        await FallingEdge(dut.clk)
        first_offer = h.drive_frame_len(first_len)
        await h.core_cycles(gap)
        h.drive_frame_len(second_len)
        await h.core_cycles(60)
        cycle_time.update((cycle, time) for cycle, _, time in h.occupancy)

        # The first F starts at the first frame start in a word sampled from the take on
        first_take = h.adc_edge_after(first_offer, TAKE_EDGE)
        first_word = h.words_before(first_take)
        changes.append((first_word, first_len))
        marker_cycle = next(cycle for cycle, beat in h.beats if beat.mark and h.word_number[beat.samples] >= first_word)

        # The beat of that marker is registered by the core edge that pops it, and the
        # second F is offered at the next core edge, as the first offer has come back
        # (two core edges after the take) by then
        popped = cycle_time[marker_cycle] - CORE_PERIOD // 2
        assert popped > first_take + 2 * CORE_PERIOD, "the first offer had not come back when its marker was popped"
        second_offer = popped + CORE_PERIOD
        changes.append((h.words_before(h.adc_edge_after(second_offer, TAKE_EDGE)), second_len))
    await h.core_cycles(20)
    assert not any(h.events[name] for name in ("slip", "overflow", "underflow", "lost"))
    runs = h.runs()
    assert len(runs) == 1
    starts = check_frame_starts(h, runs[0], h.frame_len, changes)

    # Each first F starts at least one frame
    for (first_word, _), (second_word, _) in zip(changes[0::2], changes[1::2]):
        frames = [sample for sample in starts if first_word * lanes <= sample < second_word * lanes]
        assert frames, f"the F applied first never started a frame before word {second_word}"
        shortest = len(frames) if shortest is None else min(shortest, len(frames))
    dut._log.info("frames with the first F of each pair: at least %d", shortest)


@cocotb.test()
async def test_frame_length_change_while_flushed(dut):
    """F applied to a flushed channel: it reports flushed again once the new F is offered, and the first frame after the flush has it."""
    h = Harness(dut, seed=28)
    lanes = h.lanes
    await h.start(phase_ps=0)
    await h.core_cycles(60)
    lengths = [4 * lanes - 1, 2 * lanes + 2]
    held = []
    for step in range(12):
        frame_len = lengths[step % 2]
        h.phase_shift = CORE_PERIOD // 12
        await h.adc_cycles(2)
        dut.flush.value = 1
        await h.wait_for("wr_flushed")
        h.drive_frame_len(frame_len)
        drive_cycle = h.core_cycle
        await Timer(1, "ps")
        assert int(dut.wr_flushed.value) == 0, "flush reported in the cycle the new F was applied"

        # The offer is made at the next edge, without waiting for the write side,
        # and the report follows in the next cycle
        await FallingEdge(dut.clk)
        assert int(dut.wr_flushed.value) == 1, "flush not reported in the cycle after the new F was offered"
        held.append(h.core_cycle - drive_cycle)

        released = h.core_cycle
        dut.flush.value = 0
        await h.core_cycles(60)
        runs = h.runs(since_cycle=released)
        assert len(runs) == 1
        check_frame_starts(h, runs[0], frame_len, [])
    dut._log.info("flushed report low for %s core cycles after F changed", sorted(set(held)))
    assert not any(h.events[name] for name in ("slip", "overflow", "underflow", "lost"))


@cocotb.test()
async def test_adc_reset_during_offer(dut):
    """An ADC reset at each point of an offer on its way: the channel restarts with the new F and nothing slips."""
    h = Harness(dut, seed=29)
    lanes = h.lanes
    await h.start(phase_ps=0)
    await h.core_cycles(60)
    lengths = [3 * lanes + 1, 2 * lanes]
    for delay in range(7):
        frame_len = lengths[delay % 2]
        h.phase_shift = CORE_PERIOD // 7
        await h.adc_cycles(2)
        await FallingEdge(dut.clk)
        h.drive_frame_len(frame_len)
        await h.adc_cycles(delay)
        dut.adc_rst_n.value = 0
        await h.adc_cycles(ADC_RESET_CYCLES)
        dut.adc_rst_n.value = 1
        reset_end = h.core_cycle
        await h.core_cycles(80)
        runs = h.runs(since_cycle=reset_end)
        assert len(runs) == 1, f"reset {delay} ADC cycles after the change: {len(runs)} runs"
        check_frame_starts(h, runs[0], frame_len, [])
    assert len(h.events["lost"]) == 7
    assert not h.events["slip"] and not h.events["overflow"]


@cocotb.test()
async def test_core_reset_during_offer(dut):
    """A core reset at each point of an offer on its way: the channel restarts with the new F and nothing slips."""
    h = Harness(dut, seed=30)
    lanes = h.lanes
    await h.start(phase_ps=0)
    await h.core_cycles(60)
    lengths = [2 * lanes + 3, 5 * lanes]
    for delay in range(7):
        frame_len = lengths[delay % 2]
        h.phase_shift = CORE_PERIOD // 7
        await h.adc_cycles(2)
        await FallingEdge(dut.clk)
        h.drive_frame_len(frame_len)
        await h.core_cycles(delay)
        dut.rst_n.value = 0
        await h.core_cycles(6)
        dut.rst_n.value = 1
        reset_end = h.core_cycle
        await h.core_cycles(80)
        runs = h.runs(since_cycle=reset_end)
        assert len(runs) == 1, f"reset {delay} core cycles after the change: {len(runs)} runs"
        check_frame_starts(h, runs[0], frame_len, [])
    assert not h.events["slip"] and not h.events["overflow"] and not h.events["lost"]


# Restart arm. The FSM arms the tracking six core cycles before it raises the
# request and flushes, and the analog block may begin the gap in the first
# word it samples after the request rises.
ARM_LEAD = 6


def planned_cycles(h, begin_ps, end_ps):
    """ADC cycles whose sampling edge lies in (begin_ps, end_ps], for a steady ADC clock."""
    assert h.period_fn is None and h.phase_shift == 0
    cycle, edge = h.sampled[-1][0], round(h.sampled[-1][1])
    first = cycle + (begin_ps - edge) // h.adc_period + 1
    last = cycle + (end_ps - edge) // h.adc_period
    assert first > cycle + 1, "test setup: the word of that ADC edge is already driven"
    return set(range(first, last + 1))


def now_ps():
    return round(cocotb.utils.get_sim_time("ps"))


def request_time(arm_ps, lead=ARM_LEAD):
    """Core edge that raises the request, for an arm driven at the falling edge arm_ps."""
    return arm_ps + CORE_PERIOD // 2 + (lead - 1) * CORE_PERIOD


def first_valid_after(h, cycle):
    """Number of the first valid word sampled in ADC cycle `cycle` or later."""
    return next(h.word_number[samples] for number, _, taken, samples, _ in h.sampled if taken and number >= cycle)


def sampled_at(h, cycle):
    return next(entry for entry in h.sampled if entry[0] == cycle)


async def request_and_flush(h):
    """Flush as the FSM does from the request cycle on, until the write side is flushed."""
    h.dut.flush.value = 1
    await h.wait_for("wr_flushed")
    h.dut.flush.value = 0


def check_restart(h, restart_word, start_point):
    runs = h.runs(since_cycle=h.release_cycle)
    assert runs, "no beat after the release"
    h.check_run(runs[0], start_lane=start_point % h.lanes, first_word=restart_word + (start_point >> h.lane_bits))


async def gap_harness(dut, seed):
    """Harness in aligned mode whose adc_valid is low in the ADC cycles of the returned set."""
    h = Harness(dut, seed=seed)
    await h.start(phase_ps=0)
    await h.core_cycles(40)
    dut.align_mode.value = 1
    low = set()
    h.valid_fn = lambda cycle: cycle not in low
    return h, low


async def arm_and_request(h, low, gap_words=1):
    """Arm at the next falling core edge, then raise the request and flush six
    cycles later. The gap of gap_words words starts at the first ADC edge
    after the request rises. Returns the time of the arm and the first ADC
    cycle of the gap."""
    dut = h.dut
    await FallingEdge(dut.clk)
    armed = now_ps()
    dut.restart_arm.value = 1
    requested = request_time(armed)
    gap = min(planned_cycles(h, requested, requested + CORE_PERIOD))
    low.update(range(gap, gap + gap_words))
    await h.core_cycles(ARM_LEAD)
    await request_and_flush(h)
    edge = sampled_at(h, gap)[1]
    assert edge > requested >= edge - h.adc_period, "test setup: gap not in the first word after the request"
    return armed, gap


@cocotb.test()
async def test_gap_in_first_request_cycle(dut):
    """A one-word gap in the first word sampled after the request is taken, over the ADC clock phase."""
    h, low = await gap_harness(dut, 31)
    start = h.mframe_len + 1
    for _ in range(12):
        h.phase_shift = CORE_PERIOD // 12
        await h.adc_cycles(2)
        _, gap = await arm_and_request(h, low)
        restart_word = first_valid_after(h, gap + 1)
        await start_and_release(h, start, release_words=6)
        await h.core_cycles(20)
        check_restart(h, restart_word, start)
    assert not any(h.events[name] for name in ("slip", "overflow", "underflow", "lost"))


@cocotb.test()
async def test_gap_running_at_arm(dut):
    """A gap that is already running when the arm arrives is not taken, and the next gap is."""
    h, low = await gap_harness(dut, 32)
    start = h.mframe_len + 2
    for _ in range(4):
        h.phase_shift = CORE_PERIOD // 4
        await h.adc_cycles(2)

        # The arm reaches the write side at the second ADC edge after the
        # core edge that takes it, and the gap covers that word and the next
        await FallingEdge(dut.clk)
        armed = now_ps() + 3 * CORE_PERIOD
        running = planned_cycles(h, armed - 3 * CORE_PERIOD // 2, armed + 4 * CORE_PERIOD)
        low.update(running)
        await h.core_cycles(2)
        armed_at, gap = await arm_and_request(h, low)
        assert armed_at == armed
        seen = [entry for entry in h.sampled if entry[1] > armed + CORE_PERIOD // 2][1:3]
        assert all(entry[0] in running for entry in seen), "test setup: gap not running when the arm arrives"
        restart_word = first_valid_after(h, gap + 1)
        await start_and_release(h, start, release_words=10)
        await h.core_cycles(20)
        check_restart(h, restart_word, start)
    assert not any(h.events[name] for name in ("slip", "overflow", "underflow", "lost"))


@cocotb.test()
async def test_low_word_after_adc_reset_while_armed(dut):
    """Low words right after an ADC reset while armed are not taken; the gap after the request is."""
    h, low = await gap_harness(dut, 33)
    start = h.mframe_len + 3
    await FallingEdge(dut.clk)
    dut.restart_arm.value = 1
    await h.core_cycles(10)

    # Valid stays low from inside the reset through the fifth word after it
    await FallingEdge(dut.adc_clk)
    reset_ps = now_ps()
    dut.adc_rst_n.value = 0
    released = reset_ps + (ADC_RESET_CYCLES + 1) * h.adc_period
    after_reset = planned_cycles(h, reset_ps + 2 * h.adc_period, released + 5 * h.adc_period)
    low.update(after_reset)
    await h.adc_cycles(ADC_RESET_CYCLES)
    await FallingEdge(dut.adc_clk)
    dut.adc_rst_n.value = 1
    assert now_ps() == released

    # The request waits six cycles for the write side to run again
    await h.wait_for("wr_running")
    back = now_ps()
    requested = request_time(back)
    gap = min(planned_cycles(h, requested, requested + CORE_PERIOD))
    low.add(gap)
    await h.core_cycles(ARM_LEAD)
    await request_and_flush(h)
    assert [entry[2] for entry in h.sampled if released < entry[1] <= released + 5 * h.adc_period] == [0] * 5
    restart_word = first_valid_after(h, gap + 1)
    await start_and_release(h, start, release_words=6)
    await h.core_cycles(20)
    check_restart(h, restart_word, start)
    assert len(h.events["lost"]) == 1


@cocotb.test()
async def test_arm_repeat_during_old_gap(dut):
    """An arm that falls for three cycles and rises again while the old gap runs takes the gap after the repeat."""
    h, low = await gap_harness(dut, 34)
    start = h.mframe_len + 1
    for _ in range(4):
        h.phase_shift = CORE_PERIOD // 4
        await h.adc_cycles(2)

        # First request, with a long gap that outlasts the arm drop
        await FallingEdge(dut.clk)
        armed = now_ps()
        dut.restart_arm.value = 1
        requested = request_time(armed)
        rearmed = armed + 13 * CORE_PERIOD
        old_gap = planned_cycles(h, requested, rearmed + 4 * CORE_PERIOD)
        low.update(old_gap)
        await h.core_cycles(ARM_LEAD)
        dut.flush.value = 1
        await h.core_cycles(4)
        dut.restart_arm.value = 0
        await h.core_cycles(3)
        assert now_ps() == rearmed
        dut.restart_arm.value = 1
        await h.wait_for("wr_flushed")
        dut.flush.value = 0
        assert now_ps() < rearmed + ARM_LEAD * CORE_PERIOD, "test setup: first flush still running at the repeat"

        # Repeat six cycles after the arm rose again
        repeat = request_time(rearmed)
        gap = min(planned_cycles(h, repeat, repeat + CORE_PERIOD))
        low.add(gap)
        while now_ps() < rearmed + ARM_LEAD * CORE_PERIOD:
            await FallingEdge(dut.clk)
        await request_and_flush(h)
        assert max(old_gap) + 1 < gap, "test setup: no valid word between the gaps"
        seen = [entry for entry in h.sampled if entry[1] > rearmed + CORE_PERIOD // 2][1:3]
        assert all(entry[0] in old_gap for entry in seen), "test setup: old gap over before the arm rose again"
        restart_word = first_valid_after(h, gap + 1)
        await start_and_release(h, start, release_words=6)
        await h.core_cycles(20)
        check_restart(h, restart_word, start)
    assert not any(h.events[name] for name in ("slip", "overflow", "underflow", "lost"))


async def free_channel_restart(h, cause):
    """Channel latched free by an underflow or a lost write side, then armed and flushed by a request."""
    dut = h.dut
    await h.start(phase_ps=0)
    await h.core_cycles(60)
    dut.align_mode.value = 1
    low = set()
    h.valid_fn = lambda cycle: cycle not in low
    start = h.mframe_len + 1
    if cause == "underflow":
        await FallingEdge(dut.clk)
        now = now_ps()
        low.update(planned_cycles(h, now + 2 * CORE_PERIOD, now + 20 * CORE_PERIOD))
        await h.core_cycles(40)
    else:
        await FallingEdge(dut.adc_clk)
        dut.adc_rst_n.value = 0
        await h.adc_cycles(ADC_RESET_CYCLES)
        dut.adc_rst_n.value = 1
        await h.wait_for("wr_running")
    assert h.events[cause], f"test setup: no {cause}"
    await h.wait_for("rd_released", limit=100)
    released = h.core_cycle
    await h.core_cycles(20)
    assert [c for c, _ in h.beats if c > released], "test setup: channel not running free"
    _, gap = await arm_and_request(h, low)
    restart_word = first_valid_after(h, gap + 1)
    await start_and_release(h, start, release_words=6)
    await h.core_cycles(20)
    check_restart(h, restart_word, start)


@cocotb.test()
async def test_restart_after_underflow(dut):
    """A channel left in free mode by an underflow before the request still counts the restart."""
    await free_channel_restart(Harness(dut, seed=35), "underflow")


@cocotb.test()
async def test_restart_after_lost_write_side(dut):
    """A channel left in free mode by a lost write side before the request still counts the restart."""
    await free_channel_restart(Harness(dut, seed=36), "lost")
