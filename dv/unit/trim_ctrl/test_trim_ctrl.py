"""Skew trim controller unit tests."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from trim_bench import TRIM_W, Bench, pack
from trim_model import CENTER, is_boundary

TOPLEVEL = "rsl_trim_ctrl_tb"
SOURCES = [
    "rtl/pkg/rsl_pkg.sv",
    "rtl/if/rsl_csr_if.sv",
    "rtl/if/rsl_trim_if.sv",
    "rtl/lib/rsl_sync.sv",
    "rtl/core/rsl_trim_ctrl.sv",
    "rtl/check/rsl_chk_start.sv",
    "rtl/check/rsl_trim_ctrl_chk.sv",
    "rtl/check/rsl_trim_ctrl_bind.sv",
    "dv/unit/trim_ctrl/rsl_trim_ctrl_tb.sv",
]
PARAMETERS = [{"NUM_LANES": 4}, {"NUM_LANES": 8}]

# The acknowledge is driven at the start of a cycle and reaches the controller
# through two synchronizer flops, so a load lasts ack_delay + 3 cycles.
SYNC_CYCLES = 3


def uniform(lanes, *per_channel):
    return [[value] * lanes for value in per_channel]


async def commit(bench, codes, enable=0):
    """Pulses commit_applied in a boundary cycle, with the active manual codes
    and CAL_CTRL.ENABLE changing in the next cycle as the register block does.
    Returns the cycle."""
    dut = bench.dut
    cycle = await bench.next_boundary()
    dut.commit_applied.value = 1
    await RisingEdge(dut.clk)
    dut.commit_applied.value = 0
    dut.manual_code.value = pack([value for row in codes for value in row], TRIM_W)
    dut.cal_enable.value = enable
    return cycle


async def manual_load(bench, codes):
    first = len(bench.loads)
    cycle = await commit(bench, codes)
    bench.model.manual(codes)
    await bench.wait_idle()
    return cycle, bench.loads[first:]


@cocotb.test()
async def manual_load_at_commit(dut):
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes
    rng = random.Random(1)

    codes = [[rng.randrange(256) for _ in range(lanes)] for _ in range(2)]
    cycle, loads = await manual_load(bench, codes)
    expected_cycle = cycle + 3
    while not is_boundary(expected_cycle, lanes, bench.frame_len):
        expected_cycle += 1
    assert [(when, ch) for when, ch, _ in loads] == [(expected_cycle, 0), (expected_cycle, 1)], loads
    assert [codes for _, _, codes in loads] == codes
    bench.check_active()
    assert not bench.events["applied"], "manual load reported as a calibration update"

    # Codes outside MIN..MAX are loaded as written
    bench.config(low=100, high=150)
    codes = uniform(lanes, 20, 250)
    _, loads = await manual_load(bench, codes)
    assert [codes for _, _, codes in loads] == codes
    assert not bench.events["range"]

    # No load from a commit that leaves calibration running
    codes = uniform(lanes, 30, 31)
    await commit(bench, codes, enable=1)
    bench.model.manual(codes)
    await bench.wait_idle()
    first = len(bench.loads)
    await commit(bench, uniform(lanes, 1, 2), enable=1)
    await bench.cycles(6 * bench.frame_len)
    assert len(bench.loads) == first, "manual load while calibration ran"
    await commit(bench, uniform(lanes, 1, 2))
    bench.model.manual(uniform(lanes, 1, 2))
    await bench.wait_idle()

    # A second commit during a slow handshake loads the newer codes afterwards
    for dac in bench.dacs:
        dac.ack_delay = 10
    first = len(bench.loads)
    await commit(bench, uniform(lanes, 60, 61))
    await bench.cycles(lanes + 6)
    newest = uniform(lanes, 70, 71)
    await commit(bench, newest)
    bench.model.manual(newest)
    await bench.wait_idle()
    assert [codes for _, _, codes in bench.loads[first:]] == uniform(lanes, 60, 61) + newest
    bench.check_active()


@cocotb.test()
async def manual_load_by_enable(dut):
    """Which commits load the manual trims, by CAL_CTRL.ENABLE before and after
    the commit. Only a commit that keeps calibration enabled leaves them out."""
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes

    cases = [
        ("commit with ENABLE clear", 0, 0, True),
        ("commit that sets ENABLE", 0, 1, True),
        ("commit with ENABLE set", 1, 1, False),
        ("commit that clears ENABLE", 1, 0, True),
    ]
    for number, (name, before, after, loads_expected) in enumerate(cases):
        dut.cal_enable.value = before
        await bench.cycles(2)
        codes = uniform(lanes, 40 + 2 * number, 41 + 2 * number)
        first = len(bench.loads)
        cycle = await commit(bench, codes, enable=after)
        if loads_expected:
            bench.model.manual(codes)
            await bench.wait_idle()
            loads = bench.loads[first:]
            expected_cycle = cycle + 3
            while not is_boundary(expected_cycle, lanes, bench.frame_len):
                expected_cycle += 1
            assert [(when, ch) for when, ch, _ in loads] == [(expected_cycle, 0), (expected_cycle, 1)], (name, loads)
            assert [codes for _, _, codes in loads] == codes, name
        else:
            await bench.cycles(6 * bench.frame_len)
            assert len(bench.loads) == first, f"{name}: manual load {bench.loads[first:]}"
        bench.check_active()


@cocotb.test()
async def step_and_clamp(dut):
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes
    bench.config(low=100, high=160)

    # Worked example: two lanes clamp and raise one range event
    start = [[158, 100] + [128] * (lanes - 2), [128] * lanes]
    await manual_load(bench, start)
    steps = [[8, -8] + [0] * (lanes - 2), [0] * lanes]
    first = len(bench.loads)
    await bench.update(steps, channels=(1, 0))
    assert bench.loads[first][2] == [160, 100] + [128] * (lanes - 2), bench.loads[first]

    # Random moves within the gear limit near both ends of the range
    rng = random.Random(2)
    for _ in range(12):
        steps = [[rng.randint(-8, 8) for _ in range(lanes)] for _ in range(2)]
        channels = rng.choice([(1, 0), (0, 1), (1, 1)])
        await bench.update(steps, channels)
    bench.check_active()


@cocotb.test()
async def moves_applied_as_given(dut):
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes

    # The sequencer re-centers, so a mean three codes off CENTER stays there
    first = len(bench.loads)
    await bench.update(uniform(lanes, 3, 0), channels=(1, 0))
    assert [(ch, codes) for _, ch, codes in bench.loads[first:]] == [(0, [131] * lanes)]
    first = len(bench.loads)
    await bench.update([[1] + [0] * (lanes - 1), [0] * lanes], channels=(1, 0))
    assert [(ch, codes) for _, ch, codes in bench.loads[first:]] == [(0, [132] + [131] * (lanes - 1))]

    # Moves of a channel that is not updated are ignored
    first = len(bench.loads)
    await bench.update(uniform(lanes, 5, 1), channels=(0, 1))
    assert [(ch, codes) for _, ch, codes in bench.loads[first:]] == [(1, [129] * lanes)]

    rng = random.Random(3)
    bench.config(center=rng.randrange(90, 170))
    for _ in range(12):
        steps = [[rng.randint(-8, 8) for _ in range(lanes)] for _ in range(2)]
        await bench.update(steps, rng.choice([(1, 0), (0, 1), (1, 1)]))
    bench.check_active()


@cocotb.test()
async def pair_moves(dut):
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes

    await bench.update(uniform(lanes, 2, -2), pair=True)
    assert [codes for _, _, codes in bench.loads[-2:]] == uniform(lanes, 130, 126)
    await bench.update(uniform(lanes, 3, -1), pair=True)
    loads = bench.loads[-2:]
    assert loads[0][0] == loads[1][0], "pair loads in different cycles"
    assert [codes for _, _, codes in loads] == uniform(lanes, 133, 125)

    # The channel mask does not matter in pair mode, and one changed channel loads both
    first = len(bench.loads)
    await bench.update(uniform(lanes, 0, 1), channels=(1, 0), pair=True)
    assert sorted(ch for _, ch, _ in bench.loads[first:]) == [0, 1]

    rng = random.Random(4)
    for _ in range(12):
        steps = [[rng.randint(-8, 8) for _ in range(lanes)] for _ in range(2)]
        await bench.update(steps, pair=rng.random() < 0.7)
    bench.check_active()


@cocotb.test()
async def acknowledge_delays(dut):
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes
    rng = random.Random(5)

    for timeout in (1, 2):
        bench.config(ack_timeout=timeout)
        window = 16 * timeout
        for delay in (1, 5, window - SYNC_CYCLES, window - SYNC_CYCLES + 1, window + window // 2, None):
            for dac in bench.dacs:
                dac.ack_delay = delay
                dac.hold = rng.randint(0, 3)
            first_length = len(bench.load_lengths)
            timeouts = len(bench.events["timeout"])
            steps = [[rng.randint(-2, 2) for _ in range(lanes)] for _ in range(2)]
            await bench.update(steps)
            await bench.wait_idle()
            late = delay is None or delay + SYNC_CYCLES > window
            length = window if late else delay + SYNC_CYCLES
            assert bench.load_lengths[first_length:] == [(0, length), (1, length)], (delay, bench.load_lengths[first_length:])
            assert len(bench.events["timeout"]) - timeouts == int(late), (delay, bench.events["timeout"])
            bench.check_active()

    # An acknowledge that stays high times out once more. The next update drops
    # the moves of both blocked channels, and the one after the fall loads them.
    bench.config(ack_timeout=1)
    for dac in bench.dacs:
        dac.ack_delay, dac.hold = 2, 60
    one_lane = [[1] + [0] * (lanes - 1)] * 2
    timeouts = len(bench.events["timeout"])
    first = len(bench.loads)
    await bench.update(one_lane)
    assert len(bench.loads) - first == 2
    assert len(bench.events["timeout"]) - timeouts == 1
    for dac in bench.dacs:
        dac.hold = 1
    kept = bench.codes()
    first = len(bench.loads)
    await bench.update(one_lane, blocked=(True, True))
    assert len(bench.loads) == first and bench.codes() == kept
    await bench.wait_idle()
    await bench.update(one_lane)
    assert len(bench.loads) - first == 2
    assert [codes for _, _, codes in bench.loads[first:]] == [[row[0] + 1] + row[1:] for row in kept]
    assert len(bench.events["timeout"]) - timeouts == 1
    bench.check_active()


@cocotb.test()
async def active_codes_follow_the_acknowledge(dut):
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes
    bench.config(ack_timeout=2)

    # TRIM_ACTIVE keeps the old codes while the load waits for its acknowledge
    for dac in bench.dacs:
        dac.ack_delay = 12
    first = len(bench.loads)
    await bench.pulse_update(uniform(lanes, 2, -2))
    bench.model.update(uniform(lanes, 2, -2), (1, 1), False)
    while len(bench.loads) == first:
        await RisingEdge(dut.clk)
    rise = bench.loads[first][0]
    await bench.to_cycle(rise + 8)
    await RisingEdge(dut.clk)
    assert bench.active() == uniform(lanes, CENTER, CENTER), "TRIM_ACTIVE changed before the acknowledge"
    await bench.wait_idle()
    assert [when for when, _, _ in bench.acknowledged[-2:]] == [rise + 12 + SYNC_CYCLES] * 2
    assert bench.active() == bench.model.trims

    # Channel 0 times out: its old codes stay active and the controller keeps the new ones
    bench.dacs[0].ack_delay = None
    for dac in bench.dacs:
        dac.hold = 2
    timeouts = len(bench.events["timeout"])
    acknowledged = [list(row) for row in bench.model.active]
    await bench.update(uniform(lanes, 3, -1))
    await bench.wait_idle()
    assert len(bench.events["timeout"]) - timeouts == 1
    assert bench.active()[0] == acknowledged[0], "a timed-out load reached TRIM_ACTIVE"
    assert bench.active()[1] == bench.model.trims[1]
    kept = bench.model.trims[0]
    codes = [int(dut.trim_code.value) >> (TRIM_W * index) & 0xFF for index in range(lanes)]
    assert codes == kept and kept != acknowledged[0], "new codes not kept after the timeout"

    # An update of channel 1 alone loads channel 0 again, in the same cycle
    bench.dacs[0].ack_delay = 3
    first = len(bench.loads)
    await bench.update(uniform(lanes, 0, 1), channels=(0, 1))
    assert sorted(ch for _, ch, _ in bench.loads[first:]) == [0, 1]
    assert bench.loads[first][2] == kept
    bench.check_active()

    # After another timeout, an update that leaves channel 1 unchanged loads channel 0 only
    bench.dacs[0].ack_delay = None
    await bench.update(uniform(lanes, -2, 0), channels=(1, 0))
    assert bench.active()[0] != bench.model.trims[0]
    bench.dacs[0].ack_delay = 1
    first = len(bench.loads)
    await bench.update(uniform(lanes, 0, 0), channels=(0, 1))
    assert [ch for _, ch, _ in bench.loads[first:]] == [0]
    bench.check_active()

    # Nothing differs: no load, and the update is still reported applied
    first = len(bench.loads)
    done = await bench.update(uniform(lanes, 0, 0))
    assert len(bench.loads) == first and done

    # In pair mode a timed-out channel takes its partner along
    bench.dacs[1].ack_delay = None
    await bench.update(uniform(lanes, 1, -1), pair=True)
    bench.dacs[1].ack_delay = 2
    first = len(bench.loads)
    await bench.update(uniform(lanes, 0, 0), pair=True)
    assert sorted(ch for _, ch, _ in bench.loads[first:]) == [0, 1]
    bench.check_active()


@cocotb.test()
async def update_refused_while_busy(dut):
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes
    for dac in bench.dacs:
        dac.ack_delay = 6

    for gap in (1, 2, 5, 12):
        cycle, accepted = await bench.pulse_update(uniform(lanes, 4, -4))
        assert accepted
        bench.model.update(uniform(lanes, 4, -4), (1, 1), False)
        await bench.cycles(gap - 1)
        _, accepted = await bench.pulse_update(uniform(lanes, 8, 8))
        assert not accepted, f"second update {gap} cycles later was taken"
        await bench.wait_for("applied", cycle + 1)
        await bench.wait_idle()
        assert [codes for _, _, codes in bench.loads[-2:]] == bench.model.trims
    assert len(bench.events["applied"]) == 4

    # A pending manual load also makes the controller busy
    await commit(bench, uniform(lanes, 90, 91))
    _, accepted = await bench.pulse_update(uniform(lanes, 1, 1))
    assert not accepted
    bench.model.manual(uniform(lanes, 90, 91))
    await bench.wait_idle()
    await bench.update(uniform(lanes, 1, 1))
    bench.check_active()


@cocotb.test()
async def reset_mid_handshake(dut):
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes
    for dac in bench.dacs:
        dac.ack_delay, dac.hold = 4, 25

    await bench.pulse_update(uniform(lanes, 5, 5))
    while not bench.loads:
        await RisingEdge(dut.clk)
    await bench.cycles(2)
    await bench.reset(2)
    bench.check_active()
    assert [int(dut.trim_code.value) >> (TRIM_W * index) & 0xFF for index in range(2 * lanes)] == [CENTER] * (2 * lanes)

    # Accepted in the first cycle after reset while the old load is still
    # acknowledged, so both channels drop their moves
    first = len(bench.loads)
    ack_high = [dac.ack for dac in bench.dacs]
    await bench.update(uniform(lanes, -3, 2), now=True, blocked=(True, True))
    assert ack_high == [1, 1], "acknowledge fell before the reset ended"
    assert len(bench.loads) == first, f"loads {bench.loads[first:]} under the old acknowledge"
    assert bench.codes() == uniform(lanes, CENTER, CENTER)

    # The next update after the fall loads both
    await bench.wait_idle()
    await bench.update(uniform(lanes, -3, 2))
    assert [ch for _, ch, _ in bench.loads[first:]] == [0, 1]
    assert bench.loads[first][0] > 25, "load rose while the acknowledge of the old load was high"
    bench.check_active()


@cocotb.test()
async def loads_on_boundaries(dut):
    lanes = int(dut.NUM_LANES.value)
    rng = random.Random(6)
    bench = Bench(dut, frame_len=rng.randint(2 * lanes, 5 * lanes + 3))
    await bench.start()
    bench.config(center=rng.randrange(110, 150), low=rng.randrange(0, 60), high=rng.randrange(200, 256))
    for _ in range(40):
        for dac in bench.dacs:
            dac.ack_delay = rng.choice([1, 3, 8, 14, None])
            dac.hold = rng.randint(0, 5)
        if rng.random() < 0.2:
            await manual_load(bench, [[rng.randrange(256) for _ in range(lanes)] for _ in range(2)])
        else:
            steps = [[rng.randint(-8, 8) for _ in range(lanes)] for _ in range(2)]
            await bench.update(steps, rng.choice([(1, 0), (0, 1), (1, 1)]), pair=rng.random() < 0.4)
        await bench.wait_idle()
        await bench.cycles(rng.randint(0, 5))
    bench.check_active()
    assert len(bench.loads) > 40


async def disturb_between_edges(bench, rng, errors):
    """Moves the manual codes and the acknowledges in the middle of every cycle
    and puts them back before the next edge. Outputs that come from flops do
    not follow."""
    dut = bench.dut
    width = 2 * bench.lanes * TRIM_W
    while True:
        await FallingEdge(dut.clk)
        await Timer(1, unit="ns")
        before = (int(dut.trim_load.value), int(dut.trim_code.value))
        manual, ack = int(dut.manual_code.value), int(dut.trim_ack.value)
        dut.manual_code.value = rng.getrandbits(width)
        dut.trim_ack.value = ack ^ 0b11
        await Timer(1, unit="ns")
        await ReadOnly()
        after = (int(dut.trim_load.value), int(dut.trim_code.value))
        if after != before:
            errors.append(f"cycle {bench.cycle}: trim_load/trim_code {before} moved to {after} between clock edges")
        await Timer(1, unit="ns")
        dut.manual_code.value = manual
        dut.trim_ack.value = ack


@cocotb.test()
async def outputs_from_flops(dut):
    """trim_load and trim_code hold between clock edges whatever the inputs do, and
    every load rises in a boundary cycle with its codes on the bus a cycle earlier."""
    lanes = int(dut.NUM_LANES.value)
    rng = random.Random(7)
    bench = Bench(dut, frame_len=2 * lanes)
    await bench.start()
    errors = []
    cocotb.start_soon(disturb_between_edges(bench, rng, errors))

    for round_index in range(12):
        for dac in bench.dacs:
            dac.ack_delay = rng.choice([1, 2, 6])
            dac.hold = rng.randint(0, 3)
        if round_index % 3 == 0:
            codes = [[rng.randrange(256) for _ in range(lanes)] for _ in range(2)]
            cycle, loads = await manual_load(bench, codes)
            assert [codes for _, _, codes in loads] == codes
            assert loads[0][0] >= cycle + 3, f"manual load in cycle {loads[0][0]}, copy cycle {cycle}"
        else:
            steps = [[rng.randint(-4, 4) for _ in range(lanes)] for _ in range(2)]
            await bench.update(steps, pair=round_index % 2 == 0)
        await bench.wait_idle()
    assert not errors, "; ".join(errors[:4])
    assert len(bench.loads) >= 20
    bench.check_active()


@cocotb.test()
async def load_waits_for_announced_boundary(dut):
    """A boundary that the timebase did not announce a cycle ahead starts no load."""
    lanes = int(dut.NUM_LANES.value)
    bench = Bench(dut, frame_len=2 * lanes)
    await bench.start()

    dut.ahead_hold.value = 1
    first = len(bench.loads)
    cycle, accepted = await bench.pulse_update(uniform(lanes, 2, -2))
    assert accepted
    bench.model.update(uniform(lanes, 2, -2), (1, 1), False)
    await bench.cycles(20)
    assert len(bench.loads) == first, f"loads {bench.loads[first:]} with no boundary announced"

    await RisingEdge(dut.clk)
    released = bench.cycle + 1
    dut.ahead_hold.value = 0
    await bench.wait_for("applied", cycle + 1)
    await bench.wait_idle()
    rises = sorted({when for when, _, _ in bench.loads[first:]})
    expected = released + 2
    while not is_boundary(expected, lanes, bench.frame_len):
        expected += 1
    assert rises == [expected], f"loads rose in cycles {rises}, first announced boundary {expected}"
    bench.check_active()


@cocotb.test()
async def loaded_follows_the_bus(dut):
    """With applied, loaded reports whether the update put codes on the bus. A move, a clamp into
    MIN..MAX and a reload after a timeout do, and an update that leaves the acknowledged codes does not."""
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes
    zero = uniform(lanes, 0, 0)

    await bench.update(uniform(lanes, 2, 0), channels=(1, 0))
    assert int(dut.loaded.value), "a move that loads channel 0"
    await bench.update(zero)
    assert not int(dut.loaded.value), "no code differs from the acknowledged ones"

    # Manual codes outside MIN..MAX, then an update that only clamps them
    bench.config(low=110, high=150)
    await manual_load(bench, uniform(lanes, 100, 160))
    await bench.update(zero, channels=(0, 1))
    assert int(dut.loaded.value), "a clamp-only update loads channel 1"
    assert bench.model.trims[1] == [150] * lanes

    # A load that times out leaves channel 0 differing, so a zero move reloads it
    bench.dacs[0].ack_delay = None
    await bench.update(uniform(lanes, 1, 0), channels=(1, 0))
    assert int(dut.loaded.value)
    assert bench.events["timeout"], "the load should have timed out"
    await bench.wait_idle()
    bench.dacs[0].ack_delay, bench.dacs[0].hold = 2, 1
    await bench.update(zero, channels=(0, 1))
    assert int(dut.loaded.value), "channel 0 is reloaded after its timeout, with channel 1's update"
    await bench.update(zero)
    assert not int(dut.loaded.value), "every channel holds its acknowledged codes"
    bench.check_active()


@cocotb.test()
async def late_acknowledge_in_watch(dut):
    """After a timeout the update is applied, and the next load starts, only once
    the 16T cycles after the fall have passed. A late acknowledge in that window
    is not taken by the next load, and one still high at its end times out again."""
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes
    bench.config(ack_timeout=1)
    window = 16

    # Channel 0 answers 8 cycles after its load fell, late enough to land in the
    # next load if that started at once
    bench.dacs[0].ack_delay, bench.dacs[0].hold = window + 8, 3
    timeouts = len(bench.events["timeout"])
    first = len(bench.loads)
    done = await bench.update(uniform(lanes, 2, -2))
    fall = bench.loads[first][0] + window
    assert bench.dacs[0].rose_clock is not None and bench.dacs[0].rose_clock > bench.dacs[0].load_clock + window
    assert len(bench.events["timeout"]) - timeouts == 1
    assert done >= fall + window, f"applied in cycle {done}, the window after the fall in cycle {fall} is still open"
    assert bench.active()[0] == [CENTER] * lanes, "late acknowledge taken"

    # The next load starts after the window and ends on its own acknowledge
    bench.dacs[0].ack_delay = 9
    first = len(bench.loads)
    lengths = len(bench.load_lengths)
    await bench.update(uniform(lanes, 1, 1))
    await bench.wait_idle()
    assert min(when for when, _, _ in bench.loads[first:]) >= fall + window
    assert sorted(bench.load_lengths[lengths:]) == [(0, 9 + SYNC_CYCLES), (1, 2 + SYNC_CYCLES)], bench.load_lengths[lengths:]
    assert len(bench.events["timeout"]) - timeouts == 1
    bench.check_active()

    # A late acknowledge still high when the window ends times out once more,
    # 16T cycles after the fall
    bench.dacs[0].ack_delay, bench.dacs[0].hold = window + 4, 40
    timeouts = len(bench.events["timeout"])
    first = len(bench.loads)
    done = await bench.update(uniform(lanes, -1, 0), channels=(1, 0))
    fall = bench.loads[first][0] + window
    assert bench.events["timeout"][timeouts:] == [fall, fall + window], (fall, bench.events["timeout"][timeouts:])
    assert done > fall + window
    assert bench.active()[0] != bench.model.trims[0]

    # While it stays high, channel 0 drops its moves and channel 1 loads alone
    assert bench.dacs[0].ack
    first = len(bench.loads)
    await bench.update(uniform(lanes, 1, 1), blocked=(True, False))
    assert [ch for _, ch, _ in bench.loads[first:]] == [1]
    await bench.wait_idle()
    bench.dacs[0].ack_delay, bench.dacs[0].hold = 2, 1
    first = len(bench.loads)
    await bench.update(uniform(lanes, 0, 0))
    assert [ch for _, ch, _ in bench.loads[first:]] == [0]
    assert len(bench.events["timeout"]) - timeouts == 2
    bench.check_active()


@cocotb.test()
async def stuck_acknowledge_outside_pair(dut):
    """An acknowledge that never falls blocks its channel. Outside pair mode the
    other channel keeps loading, the blocked channel's moves are dropped without
    TRIM_RANGE, applied still comes, and a manual load waits for the fall."""
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes
    rng = random.Random(8)

    bench.dacs[1].hold = 10**6
    timeouts = len(bench.events["timeout"])
    await bench.update(uniform(lanes, 2, 2))
    assert bench.dacs[1].ack
    stuck = bench.codes()[1]
    for _ in range(6):
        steps = [[rng.randint(-8, 8) for _ in range(lanes)] for _ in range(2)]
        first = len(bench.loads)
        await bench.update(steps, blocked=(False, True))
        assert all(ch == 0 for _, ch, _ in bench.loads[first:])
        assert bench.codes()[1] == stuck

    # A move of channel 1 alone that would clamp loads nothing and raises no TRIM_RANGE
    bench.config(low=120)
    ranges = len(bench.events["range"])
    first = len(bench.loads)
    await bench.update(uniform(lanes, 0, -15), channels=(0, 1), blocked=(False, True))
    assert len(bench.loads) == first and not int(dut.loaded.value)
    assert len(bench.events["range"]) == ranges
    assert len(bench.events["timeout"]) - timeouts == 1, "stuck acknowledge reported more than once"
    bench.config()

    # A manual load waits until the acknowledge falls
    codes = uniform(lanes, 140, 141)
    first = len(bench.loads)
    await commit(bench, codes)
    await bench.cycles(6 * bench.frame_len)
    assert len(bench.loads) == first and int(dut.busy.value)
    bench.dacs[1].hold = 1
    bench.dacs[1].fall_at = bench.clock + 1
    bench.model.manual(codes)
    await bench.wait_idle()
    assert [(ch, loaded) for _, ch, loaded in bench.loads[first:]] == [(0, codes[0]), (1, codes[1])]
    await bench.update(uniform(lanes, 1, -1))
    bench.check_active()


@cocotb.test()
async def pair_drop_when_blocked(dut):
    """In pair mode one blocked channel drops the whole update. Applied comes with
    loaded low, no code moves and no TRIM_RANGE is raised."""
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes

    await bench.update(uniform(lanes, 2, -2), pair=True)
    bench.dacs[0].hold = 10**6
    await bench.update(uniform(lanes, 1, 1), pair=True)
    assert bench.dacs[0].ack
    kept = bench.codes()

    bench.config(high=135)
    ranges = len(bench.events["range"])
    for steps in (uniform(lanes, 8, 8), uniform(lanes, -3, 4)):
        first = len(bench.loads)
        await bench.update(steps, pair=True, blocked=(True, False))
        assert len(bench.loads) == first and not int(dut.loaded.value)
        assert bench.codes() == kept
    assert len(bench.events["range"]) == ranges

    # After the fall both channels load the kept codes with the new move
    bench.dacs[0].hold = 1
    bench.dacs[0].fall_at = bench.clock + 1
    await bench.wait_idle()
    first = len(bench.loads)
    await bench.update(uniform(lanes, 1, 1), pair=True)
    assert [codes for _, _, codes in bench.loads[first:]] == [[value + 1 for value in row] for row in kept]
    bench.check_active()
