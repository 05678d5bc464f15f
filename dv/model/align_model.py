"""Alignment reference model: SYSREF capture, period checks, lock sequence and sample indexes."""

import math
from dataclasses import dataclass

CORE_PERIOD_FS = 1_739_000

PERIODIC = 0
GAPPED = 1
ONE_SHOT = 2

POLICY_ALARM = 0
POLICY_RELOCK = 1

MARGIN_LATE = 0
MARGIN_EARLY = 1

# ALIGN_STATUS.STATE and CAUSE codes
IDLE, SEARCH, DIVRESET, SETTLE, START, RELEASE, LOCKED, ERROR = range(8)
CAUSE_NONE, CAUSE_CONFIG, CAUSE_SEARCH_TIMEOUT, CAUSE_ACK_TIMEOUT = range(4)
CAUSE_START_LATE, CAUSE_HEAD_WORD, CAUSE_OCCUPANCY, CAUSE_LOCK_LOST = range(4, 8)

# IRQ_STATUS bits
IRQ_PHASE_MOVE_BIT = 3
IRQ_MARGIN_BIT = 4
IRQ_PERIOD_ERROR_BIT = 5
IRQ_GAP_BIT = 6
IRQ_LOCK_LOST_BIT = 8

# A beat is on TDATA this many cycles after its pop, so the head beat is at c_rel + POP_TO_PORT.
# Read register, five correction stages and the framer register.
POP_TO_PORT = 7


def ceil_div(numerator, denominator):
    return -((-numerator) // denominator)


@dataclass(frozen=True)
class Grid:
    """The global sample grid. Instant j is sampled at j * sample_fs femtoseconds."""

    lanes: int
    core_fs: int = CORE_PERIOD_FS

    @property
    def sample_fs(self):
        return self.core_fs // self.lanes

    def __post_init__(self):
        if self.core_fs % self.lanes:
            raise ValueError("core period must be a whole number of femtoseconds per sample")


@dataclass(frozen=True)
class ChipClock:
    """Core clock of one chip. Rising edge n is at start_fs + n * core period.

    The capture word sampled at edge n covers the instants sampled in the core period
    before that edge, so its lane 0 is the first instant after edge n - 1.
    """

    grid: Grid
    start_fs: int

    def edge_fs(self, edge):
        return self.start_fs + edge * self.grid.core_fs

    def lane0(self, edge):
        before = self.edge_fs(edge - 1)
        return before // self.grid.sample_fs + 1

    def edge_of(self, instant):
        """Edge whose capture word holds the instant, and the lane it sits on."""
        sample = self.grid.sample_fs
        edge = ceil_div(instant * sample - self.start_fs, self.grid.core_fs)
        lane = instant - self.lane0(edge)
        if not 0 <= lane < self.grid.lanes:
            raise AssertionError("capture word mapping broken")
        return edge, lane


# SYSREF capture


@dataclass(frozen=True)
class CaptureWindow:
    """Sampling offsets of the early and late capture flops, in femtoseconds."""

    early_fs: int = 20_000
    late_fs: int = 20_000


@dataclass
class CapturedEdge:
    nominal: int
    early: int
    late: int
    margin: bool
    resolved: int
    delta: int
    rise_fs: int = 0


def copy_position(rise_fs, offset_fs, sample_fs):
    """First instant at which a flop sampling offset_fs after the instant sees SYSREF high."""
    return ceil_div(rise_fs - offset_fs, sample_fs)


def resolve(nominal, early, late, margin_side):
    margin = early != nominal or late != nominal
    resolved = nominal
    if margin:
        chosen = late if margin_side == MARGIN_LATE else early
        if chosen is not None and abs(chosen - nominal) <= 1:
            resolved = chosen
    return margin, resolved


def capture_edge(rise_fs, grid, window, margin_side=MARGIN_LATE):
    sample = grid.sample_fs
    nominal = copy_position(rise_fs, 0, sample)
    early = copy_position(rise_fs, -window.early_fs, sample)
    late = copy_position(rise_fs, window.late_fs, sample)
    margin, resolved = resolve(nominal, early, late, margin_side)
    return CapturedEdge(nominal, early, late, margin, resolved, resolved - nominal, rise_fs)


class WordCapture:
    """Edge detection on the capture words, cycle by cycle, as the port sees them."""

    def __init__(self, lanes, margin_side=MARGIN_LATE):
        self.lanes = lanes
        self.margin_side = margin_side
        self.previous = (0, 0, 0)
        self.history = []

    def _rises(self, bits, previous, base):
        rises = []
        last = (previous >> (self.lanes - 1)) & 1
        for lane in range(self.lanes):
            bit = (bits >> lane) & 1
            if bit and not last:
                rises.append(base + lane)
            last = bit
        return rises

    def step(self, lane0, phase, early, late):
        """Rising edges of the three copies in one cycle whose lane 0 is instant lane0."""
        words = (phase, early, late)
        rises = [self._rises(words[copy], self.previous[copy], lane0) for copy in range(3)]
        self.history.append((lane0, rises))
        self.history = self.history[-3:]
        self.previous = words
        return rises

    def edges(self, lane0, phase, early, late):
        """Edges of the previous cycle, now that the cycles on both sides show their copies."""
        self.step(lane0, phase, early, late)
        found = []
        near = [[], [], []]
        for _, rises in self.history:
            for copy in range(3):
                near[copy] += rises[copy]
        for nominal in self.history[-2][1][0] if len(self.history) > 1 else []:
            early_pos = min(near[1], key=lambda pos: abs(pos - nominal), default=None)
            late_pos = min(near[2], key=lambda pos: abs(pos - nominal), default=None)
            if early_pos is not None and abs(early_pos - nominal) > 1:
                early_pos = None
            if late_pos is not None and abs(late_pos - nominal) > 1:
                late_pos = None
            margin, resolved = resolve(nominal, early_pos, late_pos, self.margin_side)
            found.append(CapturedEdge(nominal, early_pos, late_pos, margin, resolved, resolved - nominal))
        return found


# Period checks


@dataclass
class PeriodEvent:
    position: int
    period_error: bool = False
    gaps: int = 0
    used: bool = True


class PeriodChecker:
    def __init__(self, mode, period):
        self.mode = mode
        self.period = period
        self.last = None
        self.armed = mode == ONE_SHOT

    def arm(self):
        self.armed = True

    def edge(self, resolved):
        event = PeriodEvent(resolved)
        if self.mode == ONE_SHOT:
            event.used = self.armed
            self.armed = False
            self.last = resolved if event.used else self.last
            return event
        if self.last is not None:
            distance = resolved - self.last
            if self.mode == PERIODIC:
                event.period_error = distance != self.period
                event.gaps = ceil_div(distance - self.period - 1, self.period) if distance > self.period + 1 else 0
            else:
                event.period_error = distance <= 0 or distance % self.period != 0
        self.last = resolved
        return event


def judged_mode(mode):
    """Mode by which the capture unit judges edges. The illegal mode 3 is judged as gapped."""
    return GAPPED if mode == 3 else mode


# Decision cycle of an edge report or a counted gap after its word cycle
REPORT_DELAY = 6


@dataclass
class EdgeReport:
    word: int
    resolved: int
    mode: int
    period: int
    checked: bool = False
    period_error: bool = False
    gap_words: tuple = ()


class EdgeReports:
    """Period check and gap count of the capture unit across alignment restarts.

    A restart with command cycle t drops the previous edge. Edges from word cycle t - 2 on take
    the mode and P of the restart, and the first of them has no predecessor and no gap before
    it. ALIGN_STOP keeps the mode, and keeps P as well when its lengths are illegal (mode or
    period None). word_of(sample) gives the word cycle that holds a sample, and an edge's word
    cycle is that of its nominal sample.
    """

    def __init__(self, mode, period, word_of):
        self.initial = (judged_mode(mode), period)
        self.word_of = word_of
        self.restarts = []

    def restart(self, t, mode=None, period=None):
        self.restarts.append((t, None if mode is None else judged_mode(mode), period))
        self.restarts.sort(key=lambda entry: entry[0])

    def _settings(self, word):
        mode, period = self.initial
        for t, new_mode, new_period in self.restarts:
            if word >= t - 2:
                mode = mode if new_mode is None else new_mode
                period = period if new_period is None else new_period
        return mode, period

    def _dropped(self, after_word, word):
        """First word cycle after after_word and up to word from which the previous edge is dropped."""
        bounds = [t - 2 for t, _, _ in self.restarts if after_word < t - 2 <= word]
        return min(bounds) if bounds else None

    def reports(self, edges):
        """One EdgeReport per edge, in time order. An edge is a CapturedEdge or a resolved position."""
        result = []
        last = last_word = reference = None
        for edge in edges:
            resolved = getattr(edge, "resolved", edge)
            word = self.word_of(getattr(edge, "nominal", edge))
            mode, period = self._settings(word)
            report = EdgeReport(word, resolved, mode, period)
            if last is not None:
                old_mode, old_period = self._settings(last_word)
                drop = self._dropped(last_word, word)
                gaps = []
                limit = word if drop is None else drop
                if old_mode != ONE_SHOT:
                    while self.word_of(reference + old_period + 1) < limit:
                        gaps.append(self.word_of(reference + old_period + 1))
                        reference += old_period
                if drop is None and mode != ONE_SHOT:
                    if self.word_of(reference + period + 1) == word and resolved >= reference + period + 2:
                        gaps.append(word)
                        reference += period
                    report.checked = True
                    if mode == PERIODIC:
                        report.period_error = resolved - last != period
                    else:
                        report.period_error = resolved - reference != period
                report.gap_words = tuple(gaps) if old_mode == PERIODIC else ()
            result.append(report)
            last = reference = resolved
            last_word = word
        return result


def report_irqs(reports, first, last):
    """IRQ_STATUS bits that the reports set in decision cycles first..last."""
    mask = 0
    for report in reports:
        if report.period_error and first <= report.word + REPORT_DELAY <= last:
            mask |= 1 << IRQ_PERIOD_ERROR_BIT
        if any(first <= word + REPORT_DELAY <= last for word in report.gap_words):
            mask |= 1 << IRQ_GAP_BIT
    return mask


def report_cycles(reports):
    """Decision cycles of every report and counted gap."""
    cycles = []
    for report in reports:
        cycles.append(report.word + REPORT_DELAY)
        cycles += [word + REPORT_DELAY for word in report.gap_words]
    return sorted(cycles)


# Alignment configuration and decisions


@dataclass
class AlignConfig:
    lanes: int
    frame: int = 1024
    period: int = 8192
    edges_n: int = 2
    mode: int = PERIODIC
    policy: int = POLICY_ALARM
    margin_side: int = MARGIN_LATE
    ref_periods: int = 1
    move_confirm: int = 2
    release: int = 0
    occ_min: int = 1
    occ_max: int = 11
    settle_units: int = 16
    ack_timeout_units: int = 256
    search_timeout: int = 16
    pair_mode: int = 0
    ch_enable: int = 0

    def __post_init__(self):
        if not self.release:
            self.release = 8 * self.lanes

    def legal(self, channels):
        enable = self.ch_enable or (1 << channels) - 1
        return (
            self.frame >= 2 * self.lanes
            and self.period >= 32 * self.lanes
            and self.period % self.frame == 0
            and self.period % self.lanes == 0
            and 1 <= self.edges_n <= 15
            and self.ref_periods >= 1
            and self.mode in (PERIODIC, GAPPED, ONE_SHOT)
            and self.release >= self.lanes
            and self.occ_min <= self.occ_max
            and enable & ((1 << channels) - 1) != 0
        )

    def registers(self, channels, pair_en):
        enable = self.ch_enable or (1 << channels) - 1
        ctrl = (
            (self.edges_n & 0xF)
            | (self.mode & 3) << 4
            | (self.policy & 1) << 6
            | (self.margin_side & 1) << 7
            | (self.ref_periods & 0xF) << 8
            | (self.move_confirm & 0xF) << 12
            | (enable & 0xF) << 16
            | ((self.pair_mode & 3) << 20 if pair_en else 0)
        )
        return {
            "ALIGN_CTRL": ctrl,
            "FRAME_LEN": self.frame - 1,
            "MFRAME_LEN": self.period - 1,
            "RELEASE": self.release | self.occ_min << 16 | self.occ_max << 24,
            "SETTLE": self.settle_units | self.ack_timeout_units << 16,
            "SEARCH_TIMEOUT": self.search_timeout,
        }


@dataclass
class SearchResult:
    edges: list
    last: CapturedEdge
    restarts: int = 0


def search(edges, config):
    """Edges that complete SEARCH. The first edge counts as one, a wrong edge restarts the count at one."""
    count, restarts, previous = 0, 0, None
    used = []
    for edge in edges:
        if previous is None:
            count, used = 1, [edge]
        else:
            distance = edge.resolved - previous.resolved
            if config.mode == PERIODIC:
                correct = distance == config.period
            else:
                correct = distance > 0 and distance % config.period == 0
            if correct:
                count += 1
                used.append(edge)
            else:
                count, used, restarts = 1, [edge], restarts + 1
        previous = edge
        if count >= (1 if config.mode == ONE_SHOT else config.edges_n):
            return SearchResult(used, edge, restarts)
    return None


def on_grid(position, grid_position, period):
    return (position - grid_position) % period == 0


@dataclass
class LockPrediction:
    divider: CapturedEdge
    reference: int
    start_point: int
    start_lane: int
    head_lane0: int
    head_index: int
    ref_edge: int
    ref_lane: int
    release_edge: int
    tvalid_edge: int


def predict_lock(divider, config, clock):
    """Reference, start point, head beat and release timing from the divider edge."""
    lanes = config.lanes
    span = config.ref_periods * config.period
    reference = divider.resolved + span
    start_point = span + divider.delta
    head_lane0 = divider.nominal + lanes * (start_point // lanes)
    ref_edge, ref_lane = clock.edge_of(reference)
    release_edge = ref_edge + (ref_lane + config.release) // lanes
    return LockPrediction(
        divider=divider,
        reference=reference,
        start_point=start_point,
        start_lane=start_point % lanes,
        head_lane0=head_lane0,
        head_index=(head_lane0 - reference) % config.period,
        ref_edge=ref_edge,
        ref_lane=ref_lane,
        release_edge=release_edge,
        tvalid_edge=release_edge + POP_TO_PORT,
    )


# Largest occupancy at release, in words, that the buffer holds without a drop after the lock
OCC_SUSTAIN_MAX = 11


def release_occupancy(n_rel, arrival_cycles):
    """Occupancy at release in words, ceil(n_rel - A) - 2, when the synchronizer does not resolve late.

    arrival_cycles is A, the time from the start of cycle c_ref to the ADC edge that registers the
    reference word at the pins, as a Fraction or an int.
    """
    return math.ceil(n_rel - arrival_cycles) - 2


def release_cause(occupancies, config):
    """CAUSE of the release check for the occupancies of the enabled channels, CAUSE_NONE when it passes."""
    if min(occupancies) < 1:
        return CAUSE_HEAD_WORD
    if any(not config.occ_min <= words <= min(config.occ_max, OCC_SUSTAIN_MAX) for words in occupancies):
        return CAUSE_OCCUPANCY
    return CAUSE_NONE


def index_of(instant, reference, period, pair=False, second_port=False, lanes=0):
    """TUSER index of a beat. instant is the channel's lane 0 instant of that cycle.

    In pair mode both ports of a group carry the cycle of channel 2g, the second port from
    merged sample L on.
    """
    index = (instant - reference) % period
    if not pair:
        return index
    return (2 * index + (lanes if second_port else 0)) % (2 * period)


def index_key(reference, period):
    """Instant minus index, modulo P. The four-chip testbench checks every beat against it."""
    return reference % period


# Lock monitoring


@dataclass
class LockEvent:
    position: int
    offset: int
    margin_irq: bool = False
    phase_move: bool = False
    gaps: int = 0


class LockMonitor:
    def __init__(self, config, reference):
        self.config = config
        self.reference = reference
        self.streak_offset = 0
        self.streak = 0
        self.last = reference
        self.lost = False

    def _offset(self, position):
        period = self.config.period
        offset = (position - self.reference) % period
        return offset - period if offset >= period // 2 else offset

    def edge(self, captured):
        offset = self._offset(captured.resolved)
        event = LockEvent(captured.resolved, offset)
        if self.config.mode == PERIODIC:
            distance = captured.resolved - self.last
            if distance > self.config.period + 1:
                event.gaps = (distance - 2) // self.config.period
        self.last = captured.resolved
        if offset == 0:
            self.streak = 0
            return event

        if not captured.margin:
            event.phase_move = True
        else:
            # Only a one-sample offset can be the margin, but any flagged offset waits for confirmation
            event.margin_irq = abs(offset) == 1
            if self.streak and offset == self.streak_offset:
                self.streak += 1
            else:
                self.streak_offset, self.streak = offset, 1
            event.phase_move = self.streak >= max(1, self.config.move_confirm)
        if event.phase_move:
            self.lost = True
            self.streak = 0
        return event


def state_after_lock_loss(policy):
    """The alarm policy stays in LOCKED with ALIGN cleared, the relock policy searches again."""
    return LOCKED if policy == POLICY_ALARM else SEARCH


def lock_periods(lock_fs, first_edge_fs, grid, period):
    return (lock_fs - first_edge_fs) / (period * grid.sample_fs)


def monitor_irqs(edges, config, reference, grid):
    """Interrupts that the capture and lock monitor raise after lock, as (time_fs, mask).

    A gap is raised once P + 1 samples pass without an edge, so its time comes from the
    previous edge, not from the late one.
    """
    monitor = LockMonitor(config, reference)
    checker = PeriodChecker(config.mode, config.period)
    checker.last = reference
    monitor.last = reference
    events = []
    for edge in edges:
        previous = checker.last
        period_event = checker.edge(edge.resolved)
        lock_event = monitor.edge(edge)
        for gap in range(lock_event.gaps):
            events.append(((previous + (gap + 1) * config.period + 1) * grid.sample_fs, 1 << IRQ_GAP_BIT))
        mask = 0
        mask |= (1 << IRQ_PERIOD_ERROR_BIT) if period_event.period_error else 0
        mask |= (1 << IRQ_MARGIN_BIT) if lock_event.margin_irq else 0
        mask |= (1 << IRQ_PHASE_MOVE_BIT) | (1 << IRQ_LOCK_LOST_BIT) if lock_event.phase_move else 0
        events.append((edge.nominal * grid.sample_fs, mask))
    return events


def irqs_between(events, start_fs, end_fs):
    mask = 0
    for time_fs, bits in events:
        if start_fs < time_fs <= end_fs:
            mask |= bits
    return mask


# Restarts

# ALIGN_START, RELOCK and an automatic relock in command cycle t own the edges from word cycle t - 2 on
RESTART_WORD_LEAD = 2

# Every edge is decided in cycle w + 6. An automatic relock has its cycle t there.
DECIDE_AFTER_WORD = 6

# The request waits for the register check, so it rises no earlier than t + 13
REQUEST_AFTER_COMMAND = 13


def word_cycle(position, clock):
    """Core cycle in which the capture words that hold a sample are on the port."""
    return clock.edge_of(position)[0] - 1


@dataclass
class RestartEdge:
    word: int
    edge: CapturedEdge
    owned: bool


def restart_edges(rises, grid, window, clock, command_cycle, previous_side, taken_side):
    """Edges around a restart in command cycle t.

    An edge from word cycle t - 2 on belongs to the restart and is resolved with the MARGIN_SIDE
    that the restart takes. An earlier edge keeps the MARGIN_SIDE of the alignment before.
    """
    result = []
    for rise in rises:
        word = word_cycle(capture_edge(rise, grid, window).nominal, clock)
        owned = word >= command_cycle - RESTART_WORD_LEAD
        result.append(RestartEdge(word, capture_edge(rise, grid, window, taken_side if owned else previous_side), owned))
    return result


def search_counts(edges, config):
    """EDGE_COUNT after each edge of SEARCH, up to the edge that ends it, or None if none does."""
    checker = PeriodChecker(config.mode, config.period)
    counts = []
    for edge in edges:
        event = checker.edge(edge.resolved)
        counts.append(1 if not counts or event.period_error else counts[-1] + 1)
        if counts[-1] >= config.edges_n:
            return counts
    return None


@dataclass
class RestartPrediction:
    owned: list
    counts: list
    request: int
    divider: CapturedEdge
    on_grid: bool
    lock: LockPrediction

    def search_edges(self):
        return self.owned[: len(self.counts)]

    def period_irqs(self, config, before):
        """PERIOD_ERROR and GAP of the restart's own edges decided before a cycle.

        The first of them has no predecessor, so it is not checked and no gap is counted before it.
        """
        checker = PeriodChecker(config.mode, config.period)
        mask = 0
        for item in self.owned:
            if item.word + DECIDE_AFTER_WORD >= before:
                break
            event = checker.edge(item.edge.resolved)
            mask |= (1 << IRQ_PERIOD_ERROR_BIT) if event.period_error else 0
            mask |= (1 << IRQ_GAP_BIT) if event.gaps and config.mode == PERIODIC else 0
        return mask


def predict_restart(edges, config, clock, command_cycle):
    """SEARCH, request, divider edge and lock of a periodic or gapped restart, from restart_edges."""
    owned = [item for item in edges if item.owned]
    counts = search_counts([item.edge for item in owned], config)
    if counts is None:
        return None
    last = owned[len(counts) - 1].edge
    request = max(clock.edge_of(last.resolved + config.period // 2)[0], command_cycle + REQUEST_AFTER_COMMAND)

    # The divider edge is the first one whose nominal sample is at or after lane 0 of the request cycle
    lane0 = clock.lane0(request + 1)
    divider = next((item.edge for item in owned if item.edge.nominal >= lane0), None)
    if divider is None:
        return None
    return RestartPrediction(
        owned=owned,
        counts=counts,
        request=request,
        divider=divider,
        on_grid=on_grid(divider.resolved, last.resolved, config.period),
        lock=predict_lock(divider, config, clock),
    )


# Request timing

# The restart arm rises this many cycles before the request can first rise, and the request needs
# as many cycles of high arm and running write sides right before its own cycle
ARM_LEAD = 6

# An acknowledge that falls during cycle m is first sampled low in m + 1, and a request that it
# held back is high from m + 3
ACK_LOW_TO_REQUEST = 3

# After an off-grid divider edge in word cycle w the request and the arm are low from w + 7
OFF_GRID_DROP = DECIDE_AFTER_WORD + 1


def request_due(resolved, period, clock):
    """Cycle after the one whose capture words hold sample resolved + P/2."""
    return clock.edge_of(resolved + period // 2)[0]


def request_cycle(due, arm=None, running=None, acknowledge_fall=None, check_end=None):
    """Cycle in which div_reset_req rises.

    arm is the first cycle of the restart arm, six cycles before the due cycle unless given.
    running is the first cycle x from which every enabled write side runs again after a stop,
    acknowledge_fall the cycle during which a still high acknowledge fell, and check_end the first
    cycle after the register check (t + 13).
    """
    arm = due - ARM_LEAD if arm is None else arm
    ready = max(arm, arm if running is None else running) + ARM_LEAD
    cycle = max(due, ready)
    if acknowledge_fall is not None:
        cycle = max(cycle, acknowledge_fall + ACK_LOW_TO_REQUEST)
    if check_end is not None:
        cycle = max(cycle, check_end)
    return cycle


def divider_edge(edges, request, clock):
    """First edge whose nominal sample is at or after lane 0 of the request's first cycle."""
    lane0 = clock.lane0(request + 1)
    return next((edge for edge in edges if edge.nominal >= lane0), None)
