"""The reference model with the bandwidth rule engine optionally played by the unit testbench."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import bandwidth_plan  # noqa: E402
import cal_model  # noqa: E402

ADJACENT_LAG = 1


class BenchSequencer(cal_model.CalSequencer):
    """cal_model.CalSequencer that queues every run of the rule engine in runs.

    Each run is (set, lag, taps, directions) in the order in which the sequencer must start them,
    with directions the sign of every tap's step or None without a step. The adjacent window's share
    has no step. With decide(set, lag, taps, window) given, it replaces the bit-exact rule and gives
    the directions of each bandwidth window, so a testbench that plays the rule engine can script its
    answers. lags lists the partner lag of every bandwidth window taken.
    """

    def __init__(self, config, lanes, decide=None, **kwargs):
        self.decide = decide
        self.runs = []
        self.lags = []
        super().__init__(config, lanes, **kwargs)

    def rule(self, index):
        real = super().rule(index) if self.decide is None else None
        sequencer = self

        class Share:
            def adjacent(self, square, product):
                sequencer.runs.append((index, ADJACENT_LAG, list(sequencer.sets[index].tap), None))
                if real is not None:
                    real.adjacent(square, product)

        return Share()

    def update_taps(self, index, window, lag):
        ref = self.sets[index]
        taps = list(ref.tap)
        if self.decide is None:
            rule = super().rule(index)
            signs = rule.window(lag, window.square, window.product, ref.tap, spread=self.config.tap_spread)
            directions = None
            if signs is not None and any(rule.due):
                directions = [int(value) for value in bandwidth_plan.step_signs(signs, self.lanes)]
        else:
            directions = self.decide(index, lag, taps, window)
        self.runs.append((index, lag, taps, directions))
        return directions is not None and ref.update_tap(directions, self.config)

    def step(self, stats, dropped=()):
        if self.next_kind() == cal_model.BANDWIDTH:
            self.lags.append(self.next_lag())
        return super().step(stats, dropped)
