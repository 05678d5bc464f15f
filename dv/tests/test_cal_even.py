"""Weak second tones near the even multiples of fs/(2M), arriving in ACQUIRE and in TRACK, both builds."""

import os
import time
from enum import Enum

import cocotb
import numpy as np

from harness import cal_expect as ce
from harness.analog_drive import CAL_REVERSALS, STATE_TRACK, cal_ctrl, tone_channels
from model import analog
from model import cal_model as cm
from model import cal_study as cs
from model import rsl_model as rm
from test_cal_bands import commit_groups

BUILDS = ("small", "large")
TIMEOUT = 1500

BUILD = os.environ.get("RSL_BUILD", "small")
LONG = os.environ.get("RSL_LONG") == "1"
LANES = 8 if BUILD == "large" else 4
CHANNELS = 4 if BUILD == "large" else 2
GROUPS = tuple(range(CHANNELS // 2))
RATE = ce.sample_rate(LANES)

WINDOW_LOG2 = 10
SUB_ADC_BIN = 1 / (LANES << WINDOW_LOG2)
IMAGE_TARGET = -75.0

# Main tone of each build, well clear of every exclusion band
MAIN_TONE = {"small": 0.3131, "large": 5 / 24}[BUILD]
SECOND_PHASE = 1.3

ACQUIRE, TRACK = "acquire", "track"
MULTIPLES = {"fs/M": 1 / LANES, "fs/2": 0.5}

# Windows with a second tone on the multiple, or with one off it that is not frozen
ACQUIRE_WINDOWS = 128
TRACK_WINDOWS = 8

# The drift test judges squares windows, one in three. After ENABLE the second window is the first
# squares window. In TRACK the window under way when the tone comes or goes can hold part of it, so
# the first full squares window ends at most four windows later.
FREEZE_WINDOWS = {ACQUIRE: 2, TRACK: 4}
RELEASE_WINDOWS = 4
HELD_WINDOWS = 2
RESUME_WINDOWS = 2

# Offset step of gear 3 in quarter LSB (CAL_GEAR_OFFSET default). An offset can move two steps in one
# window, one from its update and one from the re-centering.
GEAR_3_OFFSET = 1
STEPS_PER_WINDOW = 2

# One reversal per gear shift and two at gear 3, so that TRACK comes in tens of windows
QUICK_REVERSALS = (1 << 16) | (2 << 8) | 1

# About 2100 cycles per window turn at F = 8192 on the small build, and (16 - 1) * (2^10 + 512)
# cycles more between windows at the tracking rate
WINDOW_CYCLES = 2600
TRACK_WINDOW_CYCLES = 15 * 1536 + 1024 + 2 * 8192 // LANES

# One sub-ADC bin is 16 FFT bins of the capture, so a tone half a bin off still has its images
# outside the guard that sample_spurs keeps around each tone
CAPTURE_SAMPLES = 16 * (LANES << WINDOW_LOG2)

# Offset step of sub-ADC 1 of the case channel as the tone goes in TRACK, LSB
RELEASE_STEP = 3.0

PRESENT, RELEASING, DONE = "present", "releasing", "done"


def second_tone(multiple, bins):
    """Second tone frequency in fs, above fs/M or below fs/2."""
    centre = MULTIPLES[multiple]
    return centre + bins * SUB_ADC_BIN if centre < 0.5 else centre - bins * SUB_ADC_BIN


# Each run holds one case per group: (multiple, bins off, dB below the main tone). The case tone is
# on channel 2g, and channel 2g+1 carries the main tone alone.
SUITE = {
    "small": (
        (ACQUIRE, 8192, (("fs/M", 1, 30),)),
        (ACQUIRE, 8192, (("fs/2", 1, 30),)),
        (ACQUIRE, 8192, (("fs/2", 2, 50),)),
        (TRACK, 1024, (("fs/M", 0.5, 30),)),
        (ACQUIRE, 1024, (("fs/M", 0, 30),)),
    ),
    "large": (
        (ACQUIRE, 8192, (("fs/M", 1, 30), ("fs/2", 1, 30))),
        (ACQUIRE, 8192, (("fs/2", 2, 50), ("fs/M", 0.5, 50))),
        (TRACK, 1024, (("fs/M", 2, 30), ("fs/2", 0, 30))),
    ),
}[BUILD]


def matrix():
    """Every case of the matrix, one per group."""
    cases = [(m, b, level) for m in MULTIPLES for b in (0, 0.5, 1, 2) for level in (30, 50)]
    runs = []
    for arrival in (ACQUIRE, TRACK):
        for frame in (1024, 8192):
            for first in range(0, len(cases), len(GROUPS)):
                runs.append((arrival, frame, tuple(cases[first : first + len(GROUPS)])))
    return tuple(runs)


def run_name(arrival, frame, specs):
    """Test name of a run, as acquire_F8192_fsM_1bin_30dB."""
    offsets = {0: "on", 0.5: "halfbin", 1: "1bin", 2: "2bins"}
    parts = [arrival, f"F{frame}"] + [f"{m.replace('/', '')}_{offsets[b]}_{level}dB" for m, b, level in specs]
    return "_".join(parts)


RUNS = {run_name(*run): run for run in (matrix() if LONG else SUITE)}

# cocotb names a parameter by its value only for short strings, and by the member name for an Enum
RUN_NAMES = Enum("RunName", {name: name for name in RUNS})


class GroupCase:
    """One group's case, stepped window by window through presence, release and done."""

    def __init__(self, bench, arrival, multiple, bins, level):
        self.bench = bench
        self.arrival = arrival
        self.channel = bench.channels[0]
        self.multiple, self.bins, self.level = multiple, bins, level
        self.frequency = second_tone(multiple, bins)
        self.amplitude = cs.TONE_AMPLITUDE * 10 ** (-level / 20)
        self.on_multiple = bins == 0
        where = f"on {multiple}" if bins == 0 else f"{bins} bin{'s' if bins > 1 else ''} off {multiple}"
        self.label = f"group {bench.group} {level} dB {where} ({self.frequency:.6f} fs)"
        self.phase = PRESENT
        self.tracking = False
        self.arrived = None  # CAL_WINDOWS when the tone came
        self.gone = None  # CAL_WINDOWS when it went
        self.frozen_at = None
        self.released_at = None
        self.irq_present = self.irq_released = 0
        self.snapshots = {}
        self.statuses = []  # (CAL_WINDOWS, CAL_STATUS) while the tone is present
        self.notes = []
        self.failures = []

    def tone(self):
        return analog.Tone(self.amplitude, self.frequency * RATE, SECOND_PHASE)

    def offsets(self, name):
        return np.array(ce.channel_state(self.snapshots[name], self.channel, LANES)[0])

    def pattern(self):
        """The tone as each sub-ADC sees it on the multiple, with the common part taken out, LSB."""
        values = self.amplitude * np.sin(2 * np.pi * self.frequency * np.arange(LANES) + SECOND_PHASE)
        return values - values.mean()

    def fail(self, text):
        self.failures.append(f"{self.label}: {text}")


def frozen_on_tone(status):
    return status["frozen"] == 1 and bool(status["freeze_reason"] & cm.FREEZE_TONE)


async def snapshot(case, name):
    case.snapshots[name] = await ce.stable_snapshot(case.bench)


async def step(env, drive, case, count, status):
    """Advance one case on a new CAL_WINDOWS value."""
    if case.phase == PRESENT:
        case.statuses.append((count, status))
        case.tracking = status["state"] == STATE_TRACK
        if case.frozen_at is None and frozen_on_tone(status):
            case.frozen_at = count
            await snapshot(case, "frozen")
        if case.frozen_at is not None:
            over = count >= case.frozen_at + HELD_WINDOWS
        else:
            present = TRACK_WINDOWS if case.arrival == TRACK else ACQUIRE_WINDOWS

            # A group that reaches TRACK during ACQUIRE ends there, to avoid running on at the tracking rate
            over = count >= case.arrived + present or (case.arrival == ACQUIRE and case.tracking)
        if over:
            await snapshot(case, "end")
            case.irq_present = await ce.cal_irq(env, case.bench.group)
            if case.frozen_at is None:
                case.phase = DONE
                return
            adc = drive.channels[case.channel]
            adc.tones.pop()

            # In TRACK the loops sit in their deadbands, so an offset step shows that the updates resume
            if case.arrival == TRACK:
                adc.offsets[1] += RELEASE_STEP
            drive.recompute()
            await ce.clear_cal_irq(env, case.bench.group)
            case.gone = count
            case.phase = RELEASING
    elif case.phase == RELEASING:
        if case.released_at is None and status["frozen"] == 0 and status["freeze_reason"] == 0:
            case.released_at = count
        if case.released_at is not None and count >= case.released_at + RESUME_WINDOWS or count >= case.gone + RELEASE_WINDOWS + RESUME_WINDOWS:
            await snapshot(case, "resumed")
            case.irq_released = await ce.cal_irq(env, case.bench.group)
            case.phase = DONE


async def run_cases(env, drive, cases, limit):
    """Poll every group until each case is done, failing past limit cycles."""
    start = env.cycle()
    seen = {}
    while any(case.phase != DONE for case in cases):
        for case in cases:
            count = await ce.windows_count(case.bench)
            if case.phase != DONE and count != seen.get(case.bench.group):
                seen[case.bench.group] = case.bench.windows = count
                await step(env, drive, case, count, await case.bench.status())
        if env.cycle() - start > limit:
            states = [await case.bench.status() for case in cases]
            raise AssertionError(f"windows {seen} after {env.cycle() - start} cycles, phases {[c.phase for c in cases]}; CAL_STATUS {states}")
        await env.cycles(256)


def check_frozen(case):
    """Freeze on time, offsets still while it holds, and a release by the first squares window without the tone."""
    delay = case.frozen_at - case.arrived
    case.notes.append(f"tone freeze {delay} windows after the tone came, CAL_IRQ 0x{case.irq_present:02X}")
    if delay > FREEZE_WINDOWS[case.arrival]:
        case.fail(f"freeze came {delay} windows after the tone, limit {FREEZE_WINDOWS[case.arrival]}")
    if not case.irq_present & (1 << cm.IRQ_FREEZE_ON):
        case.fail(f"CAL_IRQ_FREEZE_ON not raised (0x{case.irq_present:02X})")
    lapses = [(count, ce.reason_names(s["freeze_reason"])) for count, s in case.statuses if count > case.frozen_at and not frozen_on_tone(s)]
    if lapses:
        case.fail(f"freeze lapsed while the tone was there (window, reason) {lapses[:4]}")

    # Before the freeze the offsets move only in gear-3 steps in TRACK, and not at all in ACQUIRE
    early = case.offsets("frozen") - case.offsets("start")
    allowed = STEPS_PER_WINDOW * GEAR_3_OFFSET * delay if case.arrival == TRACK else 0
    if np.abs(early).max() > allowed:
        case.fail(f"offsets moved by {early.tolist()} quarter LSB before the freeze, limit {allowed}")
    held = case.offsets("end") - case.offsets("frozen")
    if held.any():
        case.fail(f"offsets moved by {held.tolist()} quarter LSB under the freeze")

    # A frozen set makes no update at all
    frozen, end = case.snapshots["frozen"], case.snapshots["end"]
    others = ce.gains_moved(frozen, end, case.channel) + [key for _, key in ce.moved(frozen, end, case.channel, 1)]
    if others:
        case.fail(f"gains or trims of (channel, sub-ADC) {others[:6]} changed under the freeze")

    if case.released_at is None:
        case.fail(f"still frozen {RELEASE_WINDOWS + RESUME_WINDOWS} windows after the tone went")
        return
    delay = case.released_at - case.gone
    resumed = case.offsets("resumed") - case.offsets("end")
    case.notes.append(f"released {delay} windows after the tone went, offset moves {resumed.tolist()}, CAL_IRQ 0x{case.irq_released:02X}")
    if delay > RELEASE_WINDOWS:
        case.fail(f"freeze lifted {delay} windows after the tone went, limit {RELEASE_WINDOWS}")
    if not resumed.any():
        case.fail(f"offsets did not move in the {RESUME_WINDOWS} windows after the freeze lifted")
    if not case.irq_released & (1 << cm.IRQ_FREEZE_OFF):
        case.fail(f"CAL_IRQ_FREEZE_OFF not raised (0x{case.irq_released:02X})")


def check_absorbed(case):
    """On the multiple in TRACK the offsets take the tone's pattern in gear-3 steps, without a freeze."""
    moved = case.offsets("end") - case.offsets("start")
    windows = case.statuses[-1][0] - case.arrived
    toward = float(np.dot(moved, case.pattern()))
    case.notes.append(f"offsets moved {moved.tolist()} quarter LSB in {windows} windows, pattern {np.round(case.pattern(), 1).tolist()} LSB")
    if toward <= 0:
        case.fail(f"offsets moved {moved.tolist()} quarter LSB, not toward the tone's pattern {np.round(case.pattern(), 1).tolist()} LSB")
    if np.abs(moved).max() > STEPS_PER_WINDOW * GEAR_3_OFFSET * (windows + 1):
        case.fail(f"offsets moved {moved.tolist()} quarter LSB in {windows} windows, more than gear 3 allows")


async def images(env, drive, cases):
    """Worst image of both tones on each case channel, with the coefficients held."""
    await ce.hold([case.bench for case in cases], 2 * env.frame_len // LANES + 600)
    unstable = drive.trim_errors()
    assert not unstable, "trim_code changed while trim_load was high: " + "; ".join(unstable[:4])
    for case in cases:
        levels = await ce.capture_spurs(
            env, drive, [case.channel], {case.channel: MAIN_TONE}, count=CAPTURE_SAMPLES, extra=(case.frequency * RATE,)
        )
        worst, where = ce.worst(levels[case.channel])
        state = "TRACK" if case.tracking else "ACQUIRE"
        case.notes.append(f"worst image {worst:.1f} dBc at {where / RATE:.5f} fs after {case.bench.windows} windows, {state}")
        if worst > IMAGE_TARGET:
            case.fail(f"not frozen and worst image {worst:.1f} dBc at {where / RATE:.5f} fs, target {IMAGE_TARGET} dBc")


async def even_run(dut, arrival, frame, specs, seed):
    started = time.monotonic()
    channels = tone_channels(CHANNELS, LANES, MAIN_TONE * RATE, seed)
    env, drive, benches = await ce.start_bench(dut, channels, seed, GROUPS)
    cases = [GroupCase(bench, arrival, *spec) for bench, spec in zip(benches, specs)]
    try:
        if frame != rm.DEFAULT_FRAME:
            await env.align_stop(frame, max(frame, rm.DEFAULT_MFRAME))
            await env.cycles(64)
            for bench in benches:
                await bench.wait_stream()

        # Second tone in
        if arrival == TRACK:
            for bench in benches:
                await env.write(bench.addr(CAL_REVERSALS), QUICK_REVERSALS)
            await commit_groups(benches, cal_ctrl())
            begin = env.cycle()
            for case in cases:
                while (await case.bench.status())["state"] != STATE_TRACK:
                    assert env.cycle() - begin < 200 * WINDOW_CYCLES, f"group {case.bench.group}: no TRACK after {env.cycle() - begin} cycles"
                    await env.cycles(1024)
            for case in cases:
                drive.channels[case.channel].tones.append(case.tone())
            drive.recompute()
            limit = (TRACK_WINDOWS + RELEASE_WINDOWS + RESUME_WINDOWS + 2) * TRACK_WINDOW_CYCLES
        else:
            for case in cases:
                drive.channels[case.channel].tones.append(case.tone())
            drive.recompute()
            await env.cycles(64)
            await commit_groups(benches, cal_ctrl())
            limit = (ACQUIRE_WINDOWS + 2) * WINDOW_CYCLES + (RELEASE_WINDOWS + RESUME_WINDOWS) * TRACK_WINDOW_CYCLES
        for case in cases:
            case.arrived = await ce.windows_count(case.bench)
            await ce.clear_cal_irq(env, case.bench.group)
            await snapshot(case, "start")
            if arrival == TRACK:
                case.notes.append(f"TRACK after {case.arrived} windows")

        await run_cases(env, drive, cases, limit)
        loose = []
        for case in cases:
            # Each reference set has its own verdict, so the partner channel keeps updating
            partner = case.bench.channels[1]
            if arrival == ACQUIRE and not ce.moved(case.snapshots["start"], case.snapshots["end"], partner):
                case.fail(f"channel {partner} without the second tone made no update while the tone was present")
            if case.frozen_at is not None:
                check_frozen(case)
                if case.on_multiple:
                    case.fail("frozen on the multiple, where the drift test must not freeze")
                continue
            lapses = [(count, ce.reason_names(s["freeze_reason"])) for count, s in case.statuses if s["frozen"]]
            if lapses:
                case.fail(f"FROZEN set without the tone bit (window, reason) {lapses[:4]}")
            if not case.on_multiple:
                case.fail(f"no tone freeze in {case.statuses[-1][0] - case.arrived} windows with the tone")
            if case.on_multiple and arrival == TRACK:
                check_absorbed(case)
            else:
                loose.append(case)
        if loose:
            await images(env, drive, loose)
    finally:
        drive.stop()

    for case in cases:
        dut._log.info(f"RESULT cal_even {BUILD} {arrival} F {frame} {case.label}: " + "; ".join(case.notes))
    dut._log.info(f"RESULT cal_even {BUILD} {arrival} F {frame} seed {seed} ({time.monotonic() - started:.0f} s)")
    return [text for case in cases for text in case.failures]


@cocotb.test(timeout_time=8, timeout_unit="ms")
@cocotb.parametrize(run=tuple(RUN_NAMES))
async def test_even_tone(dut, run):
    """A -1 dBFS tone plus a weaker one near fs/M or fs/2: a tone freeze that lifts, or images at -75 dBc."""
    arrival, frame, specs = RUNS[run.value]
    failures = await even_run(dut, arrival, frame, specs, 300 + list(RUNS).index(run.value))
    assert not failures, "; ".join(failures)
