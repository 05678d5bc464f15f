"""SYSREF on the global sample grid and the capture words that each chip sees."""

import random

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import Event, Timer

from model.align_model import CaptureWindow, capture_edge


class SysrefPlan:
    """Pulses of one SYSREF line, as (rise_fs, fall_fs) in time order.

    The grid is the set of nominal rise times origin_fs + j * period * sample_fs. Pulses are
    taken from it by number, each with its own shift (period errors, phase moves) and jitter.
    """

    def __init__(self, grid, period, origin_fs, window=None, high=None, seed=0):
        self.grid = grid
        self.period = period
        self.origin_fs = origin_fs
        self.window = window or CaptureWindow()
        self.high = high or max(2, period // 2)
        self.random = random.Random(seed)
        self.pulses = []
        self.changed = Event()

    @property
    def period_fs(self):
        return self.period * self.grid.sample_fs

    def grid_fs(self, number):
        return self.origin_fs + number * self.period_fs

    def number_after(self, time_fs):
        """First grid number whose rise lies after time_fs."""
        return max(0, (time_fs - self.origin_fs) // self.period_fs + 1)

    def add(self, rise_fs, high=None):
        high = self.high if high is None else high
        fall_fs = rise_fs + high * self.grid.sample_fs
        if self.pulses and rise_fs <= self.pulses[-1][1] + 2 * self.grid.sample_fs:
            raise ValueError("SYSREF pulses must be separated by at least two low samples")
        self.pulses.append((rise_fs, fall_fs))
        self.changed.set()
        self.changed = Event()
        return rise_fs

    def train(self, first, count, skip=(), shift=None, jitter_fs=0, high=None):
        """Pulses on grid numbers first .. first+count-1, leaving out the ones in skip.

        shift maps a grid number to an extra offset in femtoseconds.
        """
        shift = shift or {}
        rises = []
        for number in range(first, first + count):
            if number in skip:
                continue
            jitter = self.random.randint(-jitter_fs, jitter_fs) if jitter_fs else 0
            rises.append(self.add(self.grid_fs(number) + shift.get(number, 0) + jitter, high))
        return rises

    def one_shot(self, rise_fs, high=None):
        return self.add(rise_fs, high)

    def edges(self, margin_side=0):
        return [capture_edge(rise, self.grid, self.window, margin_side) for rise, _ in self.pulses]

    def first_rise_after(self, time_fs):
        for rise, _ in self.pulses:
            if rise > time_fs:
                return rise
        return None


def phase_in_window(grid, window, instant, fraction):
    """Rise time at fraction (0..1) across the early/late window of an instant.

    Anywhere in the window the copies disagree. The nominal copy places the edge on the
    instant below the middle of the window and on the next one above it, while the late copy
    always gives the instant and the early copy always the next one.
    """
    sample = grid.sample_fs
    low = instant * sample - window.early_fs
    high = instant * sample + window.late_fs
    return low + 1 + int(round(fraction * (high - low - 1)))


def capture_words(clock, pulse, window):
    """(edge, phase, early, late) for every cycle of the chip that one pulse touches, then zeros."""
    grid = clock.grid
    sample = grid.sample_fs
    rise, fall = pulse
    first_instant = (rise - window.early_fs) // sample - 1
    last_instant = (fall + window.late_fs) // sample + 1
    first_edge, _ = clock.edge_of(first_instant)
    last_edge, _ = clock.edge_of(last_instant)
    words = []
    for edge in range(first_edge, last_edge + 2):
        lane0 = clock.lane0(edge)
        bits = [0, 0, 0]
        for lane in range(grid.lanes):
            instant_fs = (lane0 + lane) * sample
            for copy, offset in enumerate((0, -window.early_fs, window.late_fs)):
                time_fs = instant_fs + offset
                if rise <= time_fs < fall:
                    bits[copy] |= 1 << lane
        words.append((edge, *bits))
    return words


class SysrefDriver:
    """Writes one chip's capture words, only in the cycles where they change."""

    def __init__(self, ports, clock, plan, log=None):
        self.ports = ports
        self.clock = clock
        self.plan = plan
        self.log = log
        self.late_writes = 0
        self.task = None

    def start(self):
        self.ports.sysref_phase.value = 0
        self.ports.sysref_early.value = 0
        self.ports.sysref_late.value = 0
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    async def _run(self):
        half = self.clock.grid.core_fs // 2
        index = 0
        previous = (0, 0, 0)
        while True:
            while index >= len(self.plan.pulses):
                await self.plan.changed.wait()
            pulse = self.plan.pulses[index]
            index += 1
            for edge, phase, early, late in capture_words(self.clock, pulse, self.plan.window):
                if (phase, early, late) == previous:
                    continue
                when = self.clock.edge_fs(edge) - half
                now = int(get_sim_time("fs"))
                if when < now:
                    self.late_writes += 1
                    if self.log:
                        self.log.error("SYSREF word for edge %d written late", edge)
                else:
                    await Timer(when - now, "fs")
                self.ports.sysref_phase.value = phase
                self.ports.sysref_early.value = early
                self.ports.sysref_late.value = late
                previous = (phase, early, late)
