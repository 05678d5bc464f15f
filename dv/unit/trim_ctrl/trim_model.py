"""Reference model of the skew trim controller, written from the interface specification."""

CENTER = 128


def clamp(value, low, high):
    if value < low:
        return low, True
    if value > high:
        return high, True
    return value, False


def is_boundary(cycle, lanes, frame_len):
    """Local frame boundary: cycle c holds samples c*L .. c*L+L-1, frames start at multiples of F."""
    first = cycle * lanes
    next_start = -(-first // frame_len) * frame_len
    return next_start < first + lanes


class TrimModel:
    def __init__(self, lanes):
        self.lanes = lanes
        self.low = 0
        self.high = 255
        self.trims = [[CENTER] * lanes for _ in range(2)]
        self.active = [[CENTER] * lanes for _ in range(2)]

    def reset(self):
        self.trims = [[CENTER] * self.lanes for _ in range(2)]
        self.active = [[CENTER] * self.lanes for _ in range(2)]

    def manual(self, codes):
        """Manual load: both channels take the active manual codes unclamped."""
        self.trims = [list(row) for row in codes]
        return (0, 1)

    def update(self, moves, channels, pair, blocked=(False, False)):
        """One calibration update with the sequencer's final moves. A blocked
        channel (acknowledge high when the moves are applied) keeps its codes,
        and in pair mode one blocked channel drops the moves of both. Returns the
        channels to load, those not blocked whose codes differ from the
        acknowledged ones (both or none in pair mode), and whether an applied
        move was clamped."""
        affected = (0, 1) if pair else tuple(ch for ch in (0, 1) if channels[ch])
        if pair and any(blocked):
            moving = ()
        else:
            moving = tuple(ch for ch in affected if not blocked[ch])
        hit = False
        for ch in moving:
            for lane in range(self.lanes):
                self.trims[ch][lane], clamped = clamp(self.trims[ch][lane] + moves[ch][lane], self.low, self.high)
                hit |= clamped
        differs = [self.trims[ch] != self.active[ch] and not blocked[ch] for ch in (0, 1)]
        if pair:
            load = (0, 1) if any(differs) and not any(blocked) else ()
        else:
            load = tuple(ch for ch in (0, 1) if differs[ch])
        return load, hit

    def acknowledged(self, ch, codes):
        """TRIM_ACTIVE takes a channel's codes only when its load is acknowledged."""
        self.active[ch] = list(codes)
