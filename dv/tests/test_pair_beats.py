"""Pair-mode beats with ramp taps on the large build: mode changes and partners with another ramp flag."""

import cocotb
import numpy as np

from model import bandwidth
from model import rsl_model as rm
from test_tap import align_config, drive_bench, frame_cycles_of, lock

BUILDS = ("large",)
TIMEOUT = 900

RAMP_MOD = 4096

# With the reset gain, s = 1 folds to h = 1
UNIT_TAP = 1

# Beats captured on either side of each alignment
STEADY_CYCLES = 256


def signed12(values):
    return (np.asarray(values, dtype=np.int64) + 2048) % RAMP_MOD - 2048


def runs_of(cycles):
    """(first, end) index pairs of the stretches of consecutive cycles."""
    cycles = np.asarray(cycles, dtype=np.int64)
    breaks = np.flatnonzero(np.diff(cycles) != 1) + 1
    return list(zip(np.concatenate([[0], breaks]).astype(int), np.concatenate([breaks, [len(cycles)]]).astype(int)))


async def tap_bench(dut, seed, channels, ramp_en):
    """Free-running rsl_top with s = 1 on every lane of the given channels and RAMP_EN set."""
    env, drive = await drive_bench(dut, seed)
    for c in channels:
        for k in range(env.num_lanes):
            await env.write(rm.coef_addr(rm.REG_TAP, c, k), rm.tap_word(UNIT_TAP))
    await env.write(rm.REG_DP_CTRL, ramp_en)
    boundary = await env.commit()
    await env.until(boundary + frame_cycles_of(env) + 20)
    drive.start_sysref(env.cycle() + 40)
    return env, drive


def unit_sets(lanes):
    return (np.zeros(lanes, dtype=np.int64), np.full(lanes, rm.GAIN_UNITY, dtype=np.int64), np.full(lanes, UNIT_TAP, dtype=np.int64))


def ramp_beats(base, count, lanes, linked=None):
    raw = (base + np.arange(count * lanes)).reshape(count, lanes) % RAMP_MOD
    zero = np.zeros(count, dtype=np.int64)
    return rm.Beats(raw, np.zeros(raw.shape, dtype=bool), np.ones(count, dtype=bool), zero.astype(bool), zero, zero, linked)


# Mode changes


# A beat on TDATA from this many cycles after the first cycle of a divider reset request is in the new mode
NEW_MODE_FROM = 7


class PairRun:
    """Expected port lanes of one run of a pair's ramp beats in one mode, from the ramp start of each channel.

    The first beat of the run has no link to the one before, and lane L-1 of the last beat has
    no right neighbour.
    """

    def __init__(self, lanes, count, base_a, base_b, merged):
        sets = unit_sets(lanes)
        beats = [ramp_beats(base_a, count, lanes), ramp_beats(base_b, count, lanes)]
        if merged:
            y = [rm.corrected_beats(beats[c], lanes, [], sets, partner=beats[1 - c], upper=bool(c))[0] for c in range(2)]
            self.ports = np.concatenate(rm.merge_pair(*y), axis=1)
        else:
            self.ports = np.concatenate([rm.corrected_beats(beats[c], lanes, [], sets)[0] for c in range(2)], axis=1)

    def matches(self, low, high):
        return np.all(np.concatenate([low, high], axis=1) == self.ports, axis=1)


def merged_starts(low):
    """Ramp starts (a, b) of the two channels that an interior merged beat can come from.

    With h = 1, lane 2 of the lower port is A1 + (2 (b - a) - 1) and lane 1 is B0 + (1 - 2 (b - a)).
    """
    step = np.arange(RAMP_MOD, dtype=np.int64)
    a = (low[2] - 1 - signed12(2 * step - 1)) % RAMP_MOD
    b = (a + step) % RAMP_MOD
    fits = (b + signed12(1 - 2 * step)) % RAMP_MOD == low[1]
    return [(int(x), int(y)) for x, y in zip(a[fits], b[fits])]


def expected_modes(cycles, changes):
    """Pair mode of every beat from its TDATA cycle. changes holds (first request cycle, new mode) in order."""
    modes = np.zeros(len(cycles), dtype=bool)
    for request, merged in changes:
        modes[cycles >= request + NEW_MODE_FROM] = merged
    return modes


def segments(cycles, modes):
    """(first, end) of the stretches of consecutive cycles with one mode, which the tap links."""
    cut = np.flatnonzero((np.diff(cycles) != 1) | (modes[1:] != modes[:-1])) + 1
    return list(zip(np.concatenate([[0], cut]).astype(int), np.concatenate([cut, [len(cycles)]]).astype(int)))


def mode_errors(lanes, cycles, low, high, modes, label):
    """Every beat framed in the mode that its TDATA cycle gives. Returns (errors, independent count, merged count)."""
    errors, counts = [], [0, 0]
    for first, end in segments(cycles, modes):
        count, merged = end - first, bool(modes[first])
        run_low, run_high = low[first:end], high[first:end]

        # Ramp starts from a few beats, scored over the whole stretch
        candidates = set()
        for i in sorted({0, count // 4, count // 2, 3 * count // 4, count - 1}):
            if merged:
                candidates.update(((a - lanes * i) % RAMP_MOD, (b - lanes * i) % RAMP_MOD) for a, b in merged_starts(run_low[i]))
            else:
                candidates.add((int(run_low[i][0] - lanes * i) % RAMP_MOD, int(run_high[i][0] - lanes * i) % RAMP_MOD))
        best = None
        for base_a, base_b in candidates:
            good = PairRun(lanes, count, base_a, base_b, merged).matches(run_low, run_high)
            if best is None or np.count_nonzero(good) > np.count_nonzero(best[2]):
                best = (base_a, base_b, good)
        base_a, base_b, good = best if best else (0, 0, np.zeros(count, dtype=bool))
        counts[merged] += int(np.count_nonzero(good))

        kind = "merged" if merged else "independent"
        where = f"{label} {kind} stretch, cycles {cycles[first]} to {cycles[end - 1]} (ramps from {base_a:#05x} and {base_b:#05x})"
        wrong = np.flatnonzero(~good)
        if len(wrong):
            i = int(wrong[0])
            expected = PairRun(lanes, count, base_a, base_b, merged).ports[i]
            ports = np.concatenate([run_low[i], run_high[i]])
            errors.append(f"{where}: {len(wrong)} beats off the {kind} framing, first at cycle {cycles[first + i]}: ports {[f'{v:03x}' for v in ports]}, expected {[f'{v:03x}' for v in expected]}")
        cocotb.log.info(f"{where}: {count} beats")
    return errors, counts[0], counts[1]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_pair_mode_change_frames_whole_beats(dut):
    """Ramp with s = 1 on channels 2 and 3 through PAIR_MODE 0b10 and back: beats on TDATA by cycle r+6 in the old mode, from r+7 in the new one."""
    group = 1
    low_port, high_port = 2 * group, 2 * group + 1
    env, drive = await tap_bench(dut, 61, (low_port, high_port), 0b1100)
    lanes = env.num_lanes
    try:
        await lock(env, drive, align_config(lanes))
        drive.start_capture()
        await env.cycles(STEADY_CYCLES)
        await lock(env, drive, align_config(lanes, pair_mode=1 << group))
        await env.cycles(STEADY_CYCLES)
        await lock(env, drive, align_config(lanes, pair_mode=0))
        await env.cycles(STEADY_CYCLES)
        drive.stop_capture()
    finally:
        drive.stop()

    (low_cycles, low, _), (high_cycles, high, _) = [drive.beats(c) for c in (low_port, high_port)]
    errors = []
    if not np.array_equal(low_cycles, high_cycles):
        only = sorted(set(low_cycles.tolist()) ^ set(high_cycles.tolist()))
        errors.append(f"ports {low_port} and {high_port} valid in different cycles, first {only[:6]}")
    common, first, second = np.intersect1d(low_cycles, high_cycles, return_indices=True)

    # The mode of each request, and afe_pair_mode moving in the cycle after the request rises
    resets = drive.resets[-3:]
    changes = [(record["request"], bool(record["pair"] >> group & 1)) for record in resets]
    if [merged for _, merged in changes] != [False, True, False]:
        errors.append(f"test setup: afe_pair_mode at the divider resets {[record['pair'] for record in drive.resets]}, expected 0, {1 << group}, 0")
    moves = [(cycle, mode) for cycle, _, mode in drive.pair_changes]
    wanted = [(request + 1, (1 << group) * merged) for request, merged in changes[1:]]
    if moves[-2:] != wanted:
        errors.append(f"afe_pair_mode changes (cycle, value) {moves}, expected {wanted} (Divider reset request)")

    modes = expected_modes(common, changes)
    found, alone, merged = mode_errors(lanes, common, low[first] & 0xFFFF, high[second] & 0xFFFF, modes, f"ports {low_port} and {high_port}")
    errors += found

    # Both sides of each change must carry beats, or the boundary is not tested
    for request, _ in changes[1:]:
        near = [int(cycle - request) for cycle in common if request - 2 <= cycle <= request + NEW_MODE_FROM + 4]
        dut._log.info(f"request in cycle {request}: beats in cycles r{near[0]:+d} to r{near[-1]:+d}" if near else f"request in cycle {request}: no beats near it")
        if not any(1 <= offset < NEW_MODE_FROM for offset in near):
            errors.append(f"test setup: no beat on TDATA in cycles r+1 to r+6 of the request in cycle {request}, offsets {near}")
    if alone < STEADY_CYCLES or merged < STEADY_CYCLES // 2:
        errors.append(f"test setup: {alone} independent and {merged} merged beats, expected at least {STEADY_CYCLES} and {STEADY_CYCLES // 2}")
    dut._log.info(f"{alone} independent and {merged} merged beats in {len(common)}")
    assert not errors, "\n".join(errors[:20])


# Partners with another ramp flag


def ramp_flags(samples):
    """A ramp beat has four zero bits above every lane. A data beat of codes within +-1200 fails this on some lane but once in 10^8."""
    return np.all((samples >= 0) & (samples < RAMP_MOD), axis=1)


def expected_ramp_lanes(flags_a, flags_b, raw_a, raw_b, folded_b):
    """Ramp lanes of one run in merged order, where no sample takes a neighbour of the other ramp flag.

    Channel A carries s = 0, so only B's lanes take a term. Inside a beat both channels are valid.
    Lane L-1 of B reaches lane 0 of A's next beat when that beat carries B's flag, whatever the
    other two flags do.
    """
    count, lanes = raw_a.shape
    raw = np.stack([raw_a, raw_b], axis=2).reshape(count, 2 * lanes)
    flag = np.empty((count, 2 * lanes), dtype=bool)
    flag[:, 0::2] = flags_a[:, None]
    flag[:, 1::2] = flags_b[:, None]
    links = np.ones((count, 2 * lanes), dtype=bool)
    links[-1, -1] = False
    flat_raw, flat_flag, flat_link = raw.reshape(-1), flag.reshape(-1), links.reshape(-1)
    flat_link[:-1] &= flat_flag[:-1] == flat_flag[1:]
    both = flat_link & np.roll(flat_link, 1)
    both[0] = False
    difference = np.zeros(len(flat_raw), dtype=np.int64)
    difference[1:-1] = signed12(flat_raw[:-2] - 2 * flat_raw[1:-1] + flat_raw[2:])
    difference = np.where(both, difference, 0).reshape(count, lanes, 2)
    out = np.stack([raw_a, (raw_b + folded_b * difference[:, :, 1]) % RAMP_MOD], axis=2).reshape(count, 2 * lanes)
    return out, flag


def ramp_partner_errors(lanes, cycles, merged, label):
    """Every ramp lane of every run against the rule, with each beat's flags read from its lanes.

    Returns (errors, beats per (A ramp, B ramp) pair of flags).
    """
    folded = int(bandwidth.folded_tap(rm.GAIN_UNITY, UNIT_TAP))
    errors, kinds = [], {}
    for first, end in runs_of(cycles):
        count = end - first
        samples = merged[first:end]
        flags_a, flags_b = ramp_flags(samples[:, 0::2]), ramp_flags(samples[:, 1::2])
        for key in zip(flags_a.tolist(), flags_b.tolist()):
            kinds[key] = kinds.get(key, 0) + 1
        if not flags_a.any() and not flags_b.any():
            continue
        step = lanes * np.arange(count)

        # Ramp starts of the run: A from its own lanes, B from any beat under either neighbour case
        base_a = 0
        if flags_a.any():
            base_a = int(np.bincount((samples[flags_a, 0] - step[flags_a]) % RAMP_MOD, minlength=RAMP_MOD).argmax())
        raw_a = (base_a + step[:, None] + np.arange(lanes)) % RAMP_MOD
        candidates = set()
        trial = np.arange(RAMP_MOD, dtype=np.int64)
        for i in np.flatnonzero(flags_b)[:: max(1, int(np.count_nonzero(flags_b)) // 8)]:
            candidates.add(int(samples[i, 1] - step[i]) % RAMP_MOD)
            if flags_a[i]:
                fits = (trial + folded * signed12(raw_a[i, 0] - 2 * trial + raw_a[i, 1])) % RAMP_MOD == samples[i, 1]
                candidates.update(int(v - step[i]) % RAMP_MOD for v in trial[fits])
        candidates = candidates or {0}

        best = None
        for base_b in candidates:
            raw_b = (base_b + step[:, None] + np.arange(lanes)) % RAMP_MOD
            expected, flag = expected_ramp_lanes(flags_a, flags_b, raw_a, raw_b, folded)
            wrong = flag & (expected != samples)
            score = int(np.count_nonzero(wrong))
            if best is None or score < best[0]:
                best = (score, base_b, expected, flag, wrong)
        score, base_b, expected, flag, wrong = best

        # The stream runs on past the last captured beat, so its right neighbour is unknown
        if end == len(cycles):
            flag[-1, -1] = False
            wrong[-1, -1] = False
        where = f"{label} run from cycle {cycles[first]} ({count} beats, ramps from {base_a:#05x} and {base_b:#05x})"
        beats = np.flatnonzero(np.any(wrong, axis=1))
        if len(beats):
            i = int(beats[0])
            errors.append(
                f"{where}: {len(beats)} beats with a ramp lane off the rule, first at cycle {cycles[first + i]} "
                f"(A {'ramp' if flags_a[i] else 'data'}, B {'ramp' if flags_b[i] else 'data'}): "
                f"lanes {[f'{v & 0xFFFF:03x}' for v in samples[i]]}, expected {[f'{v:03x}' if f else '---' for v, f in zip(expected[i], flag[i])]}"
            )
        cocotb.log.info(f"{where}: flags A {''.join('r' if f else 'd' for f in flags_a)[:80]}")
    return errors, kinds


async def capture_pair(env, drive, cycles, during=None):
    drive.start_capture()
    if during is not None:
        await during()
    await env.cycles(cycles)
    drive.stop_capture()
    (low_cycles, low, _), (high_cycles, high, _) = [drive.beats(c) for c in (0, 1)]
    errors = []
    if not np.array_equal(low_cycles, high_cycles):
        errors.append(f"ports 0 and 1 carried {len(low_cycles)} and {len(high_cycles)} beats in different cycles")
    common, first, second = np.intersect1d(low_cycles, high_cycles, return_indices=True)
    return errors, common, np.concatenate([low[first], high[second]], axis=1)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_pair_ramp_beside_data(dut):
    """PAIR_MODE 0b01 with channel 1 in ramp mode and channel 0 on data, s = 1 on channel 1: its lanes read r, r+1, ..."""
    env, drive = await tap_bench(dut, 62, (1,), 0b0010)
    lanes = env.num_lanes
    try:
        await lock(env, drive, align_config(lanes, pair_mode=1))
        await env.cycles(64)
        errors, cycles, merged = await capture_pair(env, drive, STEADY_CYCLES)
    finally:
        drive.stop()

    found, kinds = ramp_partner_errors(lanes, cycles, merged, "ports 0 and 1")
    errors += found
    if kinds.get((False, True), 0) < STEADY_CYCLES // 2 or len(kinds) != 1:
        errors.append(f"test setup: beats per (A ramp, B ramp) {kinds}, expected only data beside ramp")
    assert not errors, "\n".join(errors[:20])


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_pair_ramp_flags_switch_apart(dut):
    """PAIR_MODE 0b01 with s = 1 on channel 1 while RAMP_EN moves through both, one and none, so the two channels switch on different words."""
    env, drive = await tap_bench(dut, 63, (1,), 0)
    lanes = env.num_lanes
    frame_cycles = frame_cycles_of(env)
    steps = (0b0011, 0b0001, 0b0011, 0b0010, 0b0000, 0b0010, 0b0011)
    try:
        await lock(env, drive, align_config(lanes, pair_mode=1))
        await env.cycles(64)

        async def switch():
            for value in steps:
                await env.write(rm.REG_DP_CTRL, value)
                boundary = await env.commit()
                await env.until(boundary + 2 * frame_cycles)

        errors, cycles, merged = await capture_pair(env, drive, 64, switch)
    finally:
        drive.stop()

    found, kinds = ramp_partner_errors(lanes, cycles, merged, "ports 0 and 1")
    errors += found
    missing = [key for key in ((True, True), (True, False), (False, True), (False, False)) if kinds.get(key, 0) < frame_cycles]
    if missing:
        errors.append(f"test setup: beats per (A ramp, B ramp) {kinds}, too few of {missing}")
    assert not errors, "\n".join(errors[:20])
