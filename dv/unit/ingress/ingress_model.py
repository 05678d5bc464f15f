"""Transaction model of one ingress channel, from the interface specification."""

from dataclasses import dataclass

SAMPLE_MASK = 0xFFF


@dataclass
class Beat:
    samples: tuple
    ovr: tuple
    mark: bool
    mark_lane: int
    first: bool
    ramp: bool
    index: int


class IngressModel:
    """Expected beats for the words written after one flush.

    The write side writes a run of consecutive valid words. The first one is
    tagged first and carries a frame start at start_lane (0 in free mode).
    Frame starts follow every F samples and the read side gives lane 0 of the
    first beat the index (P - start_lane) mod P.
    """

    def __init__(self, lanes, frame_len, mframe_len):
        assert frame_len >= 2 * lanes and mframe_len % lanes == 0 and mframe_len % frame_len == 0
        self.lanes = lanes
        self.frame_len = frame_len
        self.mframe_len = mframe_len

    def beats(self, words, start_lane=0, ramp_base=None):
        """words: list of (samples, ovr) tuples as driven; ramp_base: word number of the first word in ramp mode."""
        lanes, out = self.lanes, []
        for number, (samples, ovr) in enumerate(words):
            offset = number * lanes - start_lane  # sample number of lane 0 relative to the frame start
            marks = [lane for lane in range(lanes) if (offset + lane) >= 0 and (offset + lane) % self.frame_len == 0]
            if ramp_base is not None:
                base = (ramp_base + number) * lanes
                samples = tuple((base + lane) & SAMPLE_MASK for lane in range(lanes))
                ovr = (0,) * lanes
            out.append(
                Beat(
                    samples=tuple(samples),
                    ovr=tuple(ovr),
                    mark=bool(marks),
                    mark_lane=marks[0] if marks else None,
                    first=number == 0,
                    ramp=ramp_base is not None,
                    index=offset % self.mframe_len,
                )
            )
        return out

    def occupancy_samples(self, words):
        return words * self.lanes


def frame_and_period(lanes):
    """Small legal F and P with F not a multiple of L."""
    frame_len = 2 * lanes + 3
    period = frame_len * lanes
    while period < 32 * lanes:
        period += frame_len * lanes
    return frame_len, period
