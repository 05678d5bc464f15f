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
        self.center = CENTER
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

    def update(self, steps, channels, pair):
        """One calibration update. Returns the loaded channels and whether a clamp occurred."""
        affected = (0, 1) if pair else tuple(ch for ch in (0, 1) if channels[ch])
        hit = False
        new = [list(row) for row in self.trims]
        for ch in affected:
            for lane in range(self.lanes):
                new[ch][lane], clamped = clamp(new[ch][lane] + steps[ch][lane], self.low, self.high)
                hit |= clamped

        reference_sets = [affected] if pair else [(ch,) for ch in affected]
        for members in reference_sets:
            count = self.lanes * len(members)
            mean_times_count = sum(new[ch][lane] for ch in members for lane in range(self.lanes))
            offset = mean_times_count - self.center * count
            move = -1 if offset >= count else (1 if offset <= -count else 0)
            if move:
                for ch in members:
                    for lane in range(self.lanes):
                        new[ch][lane], clamped = clamp(new[ch][lane] + move, self.low, self.high)
                        hit |= clamped
        self.trims = new
        return affected, hit

    def loaded(self, channels):
        for ch in channels:
            self.active[ch] = list(self.trims[ch])
