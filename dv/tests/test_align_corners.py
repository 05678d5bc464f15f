"""Alignment cases for cover points that the alignment suite does not reach, on the alignment harness."""

import cocotb

from model import align_model as am
from test_align import WATCHDOG_US, Session, expect_error, start_and_lock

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


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_margin_both_copies_both_sides(dut):
    """A SYSREF phase near each end of the early/late window, so that each copy disagrees, under each MARGIN_SIDE."""
    session = Session(dut, "test_margin_both_copies_both_sides")
    for margin_side in (am.MARGIN_EARLY, am.MARGIN_LATE):
        for fraction in (0.1, 0.9):
            config = session.config(margin_side=margin_side)
            alignment, _, _, when = await start_and_lock(session, config, plan_kwargs=dict(fraction=fraction))
            where = f"MARGIN_SIDE {margin_side}, phase {fraction} of the window"
            if session.cases.check(when is not None, session.chip.cycle(), "lock", "none", "Alignment", where):
                await session.stream(alignment)
                alignment.check_head()
                chip, edge = session.chip, alignment.prediction.divider
                session.cases.check(edge.margin, chip.cycle(), "every edge flagged", edge, "SYSREF capture", where)
                status = await chip.sysref_status()
                session.cases.equal(1, status.margin, chip.cycle(), "SYSREF capture", f"{where}: SYSREF_STATUS.MARGIN")
                session.cases.equal(edge.delta, status.delta, chip.cycle(), "Margin resolution", f"{where}: SYSREF_STATUS.DELTA")
    session.finish()
