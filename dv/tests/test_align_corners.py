"""Alignment cases for cover points that the alignment suite does not reach, on the alignment harness."""

import cocotb

from model import align_model as am
from test_align import WATCHDOG_US, Session, expect_error

BUILDS = ("small", "large")
TOPLEVEL = "rsl_chip4_tb"
EXTRA_SOURCES = ["dv/harness/rsl_chip4_tb.sv"]
TIMEOUT = 600


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_occupancy_error(dut):
    """An occupancy window that the release point cannot meet ends in ERROR with cause OCCUPANCY."""
    session = Session(dut, "test_occupancy_error")
    config = session.config(occ_min=15, occ_max=15)
    session.cases.check(config.legal(session.channels), 0, "a legal setting", config, "Alignment")
    await session.power_up()
    plan = session.plan(config)
    alignment = session.alignment(plan, config)
    await alignment.begin()
    plan.train(session.first_number(plan), 12)
    await expect_error(session, alignment, am.CAUSE_OCCUPANCY, 8)
    session.finish()
