"""The bandwidth rule's constant tables against their generator and the reciprocal they serve."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import bandwidth_plan as bp  # noqa: E402
import bandwidth_tables  # noqa: E402


def test_generated_tables_match_the_generator():
    assert bandwidth_tables.OUTPUT.read_text() == bandwidth_tables.render()


def test_newton_steps_stay_within_the_ports():
    """d fits the 27-bit port in both steps and the last rest lies within [0, p] for every p."""
    for p in range(1 << 15, 1 << 16):
        q = bp.SEEDS[(p >> 8) & 127]
        for _ in range(2):
            d = (1 << 34) - p * q
            assert abs(d) < 1 << 26
            q += (q * d) >> 34
        assert q < 1 << 19
        rest = (1 << 34) - 1 - p * q
        assert 0 <= rest <= p
