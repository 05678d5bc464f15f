"""Reference model of SYSREF capture and the alignment decisions."""

import bisect
import math
from dataclasses import dataclass, field

PERIODIC, GAPPED, ONE_SHOT = 0, 1, 2
LATE, EARLY = 0, 1

# Cycles from a capture word to its edge report, and to the FSM decision
EDGE_LATENCY = 4
DECISION_DELAY = EDGE_LATENCY + 2


@dataclass
class AlignConfig:
    edges_n: int = 2
    mode: int = PERIODIC
    policy: int = 0
    margin_side: int = LATE
    ref_periods: int = 1
    move_confirm: int = 2
    ch_enable: int = 0xF
    pair_mode: int = 0
    frame_len: int = 1024
    period: int = 8192
    release: int = 64
    occ_min: int = 1
    occ_max: int = 11
    settle_time: int = 16
    ack_timeout: int = 256
    search_timeout: int = 16

    def pack(self):
        """ALIGN_CTRL and friends as the packed align_cfg_t of the package."""
        fields = [
            (self.edges_n, 4), (self.mode, 2), (self.policy, 1),
            (self.margin_side, 1), (self.ref_periods, 4), (self.move_confirm, 4),
            (self.ch_enable, 4), (self.pair_mode, 2), (self.frame_len - 1, 16),
            (self.period - 1, 24), (self.release, 10), (self.occ_min, 5),
            (self.occ_max, 5), (self.settle_time, 16), (self.ack_timeout, 16),
            (self.search_timeout, 16),
        ]
        value = 0
        for field_value, width in fields:
            value = (value << width) | (field_value & ((1 << width) - 1))
        return value

    def legal(self, lanes, channels):
        f, p = self.frame_len, self.period
        return (f >= 2 * lanes and p >= 32 * lanes and p % f == 0 and p % lanes == 0
                and self.edges_n != 0 and self.ref_periods != 0 and self.mode != 3
                and self.release >= lanes and self.occ_min <= self.occ_max
                and (self.ch_enable & ((1 << channels) - 1)) != 0)


class SysrefSource:
    """SYSREF as seen by the nominal, early and late capture flops.

    Rising edges are at fractional sample times; the early flop samples
    `skew` before the nominal instant and the late one `skew` after it.
    """

    def __init__(self, lanes, high=8, skew=0.1):
        self.lanes = lanes
        self.high = high
        self.skew = skew
        self.edges = []

    def add(self, times):
        self.edges = sorted(self.edges + list(times))

    def level(self, x):
        i = bisect.bisect_right(self.edges, x)
        return int(i > 0 and x < self.edges[i - 1] + self.high)

    def words(self, cycle):
        base = cycle * self.lanes
        lo = base - 2 - self.high
        hi = base + self.lanes + 1
        active = [t for t in self.edges if lo <= t <= hi]
        out = []
        for shift in (0.0, -self.skew, self.skew):
            word = 0
            for k in range(self.lanes):
                x = base + k + shift
                if any(t <= x < t + self.high for t in active):
                    word |= 1 << k
            out.append(word)
        return out

    @staticmethod
    def nominal_position(t):
        return math.ceil(t)


@dataclass
class Edge:
    word: int
    nominal: int
    resolved: int
    delta: int
    margin: bool
    period_ok: bool = False
    period_error: bool = False


@dataclass
class CaptureResult:
    edges: list = field(default_factory=list)
    gaps: list = field(default_factory=list)


def capture(nominal, early, late, lanes, mode, margin_side, period,
            arm_words=(), clear_words=()):
    """Edges, period checks and gaps from sample-level bit lists.

    Bit n of each list is the copy's level at local sample n. arm_words and
    clear_words give the first word that an arm or a clear applies to.
    """
    total = len(nominal)
    cycles = total // lanes

    def bit(bits, n):
        return bits[n] if 0 <= n < total else 0

    def rise(bits, n):
        return bit(bits, n) == 1 and bit(bits, n - 1) == 0

    result = CaptureResult()
    armed = False
    have_prev = False
    ref = 0
    missed = False
    arms = set(arm_words)
    clears = set(clear_words)
    for word in range(cycles - 1):
        if word in arms:
            armed = True
        if word in clears:
            have_prev = False
        base = word * lanes
        found = None
        for k in range(lanes):
            if rise(nominal, base + k):
                found = base + k
                break
        accepted = found is not None and (mode != ONE_SHOT or armed)
        if found is not None:
            armed = False
        checked = have_prev and mode != ONE_SHOT
        if accepted:
            n = found
            flagged = not (rise(early, n) and rise(late, n))
            chosen = early if margin_side == EARLY else late
            delta = 0
            if flagged and not rise(chosen, n):
                if rise(chosen, n - 1):
                    delta = -1
                elif rise(chosen, n + 1):
                    delta = 1
            edge = Edge(word, n, n + delta, delta, flagged)
            if checked:
                ok = edge.resolved - ref == period and (mode == GAPPED or not missed)
                edge.period_ok = ok
                edge.period_error = not ok
                # Sample ref + P + 1 went by in this word before the edge
                if mode == PERIODIC and edge.resolved - ref >= period + 2:
                    result.gaps.append(word)
            result.edges.append(edge)
            ref = edge.resolved
            missed = False
            have_prev = True
        elif checked and base + lanes - 1 >= ref + period + 1:
            if mode == PERIODIC:
                result.gaps.append(word)
            ref += period
            missed = True
    return result


def grid_offset(position, reference, period):
    """Signed distance of a position from the grid reference + jP."""
    e = (position - reference) % period
    return e if e < period // 2 else e - period


def half_period_cycle(edge, period, lanes):
    """Cycle holding the sample half a period after an edge."""
    return (edge.resolved + period // 2) // lanes


def release_cycle(reference, release, lanes):
    return (reference + release) // lanes


@dataclass
class LockMonitor:
    """Decisions of the lock monitor for edges seen while locked."""
    reference: int
    period: int
    move_confirm: int
    count: int = 0
    last: int = 0

    def edge(self, e):
        o = grid_offset(e.resolved, self.reference, self.period)
        margin = False
        move = False
        if o == 0:
            self.count = 0
        elif not e.margin:
            move = True
            self.count = 0
        else:
            margin = abs(o) == 1
            if self.count != 0 and o == self.last:
                self.count = min(self.count + 1, 15)
            else:
                self.count = 1
            if self.count >= self.move_confirm:
                move = True
                self.count = 0
        self.last = o
        return o, margin, move
