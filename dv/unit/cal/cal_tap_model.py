"""Bandwidth loop of the sequencer on top of the reference model, for the unit testbench."""

import dataclasses
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import bandwidth_plan  # noqa: E402
import cal_model  # noqa: E402

BANDWIDTH = "bandwidth"
IRQ_TAP_RANGE = 5
TAP_LAST_GEAR = 3
ADJACENT_LAG = 1


@dataclasses.dataclass
class TapConfig(cal_model.CalConfig):
    tap_en: bool = False
    gear_tap: tuple = (8, 4, 2, 1)
    tap_clamp: int = 512
    tap_spread: int = 16


class TapSet(cal_model.ReferenceSet):
    """A reference set with its taps, tap gear and settle counters. The taps take no part in convergence."""

    def restart(self):
        super().restart()
        self.clear_taps()

    def clear_taps(self):
        self.tap_gear = 0
        self.tap_last = [0] * self.lanes
        self.tap_settles = [0] * self.lanes

    def step_taps(self, signs, config):
        """One step on the rule's signs, then the re-centering and the clamp. Returns True on a clamp."""
        lanes = self.lanes
        step = config.gear_tap[self.tap_gear]
        taps = [tap + step * sign for tap, sign in zip(self.tap, signs)]
        common = sum(taps)
        if abs(common) >= lanes * step:
            taps = [tap - step * cal_model.sign(common) for tap in taps]
        clamped = any(abs(tap) > config.tap_clamp for tap in taps)
        self.tap = [max(-config.tap_clamp, min(config.tap_clamp, tap)) for tap in taps]

        for k, sign in enumerate(signs):
            if sign == 0 or (self.tap_last[k] != 0 and sign != self.tap_last[k]):
                self.tap_settles[k] = min(self.tap_settles[k] + 1, 255)
            if sign != 0:
                self.tap_last[k] = sign
        # The tap gear shifts in TRACK as well
        if self.tap_gear < TAP_LAST_GEAR and min(self.tap_settles) >= config.rev_shift:
            self.tap_gear += 1
            self.tap_settles = [0] * lanes
        return clamped


class TapSequencer(cal_model.CalSequencer):
    """The group's sequencer with the bandwidth loop.

    decide(set, lag, taps, window) plays the rule engine. It returns the sign of every tap's step, or
    None when the rule makes no step. share(set, window) runs the adjacent window's share, and
    cleared() follows each clear of the rule. Each rule run is queued in runs as (set, lag, taps,
    signs), in the order in which the sequencer must start them, so the testbench's rule engine can
    check and answer them. The adjacent window's share always answers None.
    """

    def __init__(self, config, lanes, sets, taps, decide, share=None, cleared=None, **kwargs):
        super().__init__(config, lanes, sets=sets, **kwargs)
        for ref, set_taps in zip(self.sets, taps):
            ref.__class__ = TapSet
            ref.tap = list(set_taps)
            ref.restart()
        self.pair = sets == 1
        self.decide = decide
        self.share = share or (lambda index, window: None)
        self.cleared = cleared or (lambda: None)
        self.runs = []
        self.bandwidth_next = False
        self.bandwidth_windows = 0
        self.lags = []
        self.rule_ran = False

    def clear_rule(self):
        """The rule's state and lag schedule, and every tap gear and settle counter, start afresh."""
        self.bandwidth_windows = 0
        for ref in self.sets:
            ref.clear_taps()
        self.cleared()

    def load_taps(self, taps):
        for ref, set_taps in zip(self.sets, taps):
            ref.tap = list(set_taps)

    def enable(self):
        super().enable()
        self.bandwidth_next = False
        self.clear_rule()

    def release(self):
        was_held = self.control == cal_model.HOLD
        super().release()
        self.bandwidth_next = False
        if was_held:
            self.clear_rule()

    def candidates(self, late):
        """Running sets that are neither frozen nor late, given each set's lateness."""
        return [index for index, ref in enumerate(self.sets) if self.running[index] and not ref.frozen and not late[index]]

    def ready(self, index):
        config = self.config
        ref = self.sets[index]
        if config.gain_en and ref.gear["gain"] != cal_model.LAST_GEAR:
            return False
        return not (config.skew_en and ref.gear["skew"] != cal_model.LAST_GEAR)

    def loop_due(self, late=None):
        late = [ref.late for ref in self.sets] if late is None else late
        if not self.config.tap_en or self.pair:
            return False
        candidates = self.candidates(late)
        return bool(candidates) and all(self.ready(index) for index in candidates)

    def next_kind(self):
        if self.bandwidth_next and self.config.tap_en:
            return BANDWIDTH
        return super().next_kind()

    def next_lag(self):
        return bandwidth_plan.lag_schedule(self.lanes, self.bandwidth_windows + 1)[-1]

    def step(self, stats, dropped=()):
        # Lateness changes as the window is counted, after the loop has been judged
        late = [ref.late for ref in self.sets]
        if not self.config.tap_en:
            self.clear_rule()
        if self.next_kind() == BANDWIDTH:
            return self._bandwidth_window(stats, late)
        self.bandwidth_next = False
        result = super().step(stats, dropped)
        self.rule_ran = False
        if result.kind == cal_model.ADJACENT and self.loop_due(late):
            candidates = self.candidates(late)
            for index, ref in enumerate(self.sets):
                if result.updated[index] and index in candidates and self.ready(index):
                    self.runs.append((index, ADJACENT_LAG, list(ref.tap), None))
                    self.share(index, stats[index])
                    self.rule_ran = True
            self.bandwidth_next = True
        return result

    def _bandwidth_window(self, stats, late):
        config = self.config
        events = set()
        lag = self.next_lag()
        self.lags.append(lag)
        updated, reasons, coefs_changed = [], [], []
        self.rule_ran = False
        self.taking = [window is not None for window in stats]
        for index, (ref, window) in enumerate(zip(self.sets, stats)):
            if window is None:
                updated.append(False)
                reasons.append(0)
                coefs_changed.append(False)
                continue
            ref.overloaded = sum(window.ovr) > config.qual_ovr
            done = ref.verdict == 0 and not ref.window_reasons and not late[index] and self.ready(index)
            before = list(ref.tap)
            if done:
                self.rule_ran = True
                signs = self.decide(index, lag, before, window)
                self.runs.append((index, lag, before, signs))
                if signs is not None and ref.step_taps(signs, config):
                    events.add(IRQ_TAP_RANGE)
            updated.append(done)
            reasons.append((ref.verdict or 0) | ref.window_reasons)
            coefs_changed.append(ref.tap != before)
            if not ref.tracking:
                ref.acquire_windows += 1
                if ref.converged(config):
                    ref.tracking = True
                    events.add(cal_model.IRQ_CONVERGED)

        frozen = any(ref.frozen for ref, run in zip(self.sets, self.running) if run)
        if frozen and not self.frozen:
            events.add(cal_model.IRQ_FREEZE_ON)
        if self.frozen and not frozen:
            events.add(cal_model.IRQ_FREEZE_OFF)
        self.frozen = frozen

        self.slot = 0
        self.bandwidth_next = False
        self.bandwidth_windows += 1
        self.windows += 1
        return cal_model.WindowResult(BANDWIDTH, updated, reasons, events, [False] * len(self.sets), coefs_changed)

    def status(self):
        fields = super().status()
        chosen = [ref for ref, run in zip(self.sets, self.running) if run] or self.sets
        fields["gear_tap"] = 0 if self.pair or not self.config.tap_en else min(ref.tap_gear for ref in chosen)
        return fields
