"""Pair-mode cases for cover points that the pair-mode suite does not reach, on the large build."""

import cocotb

from model.rsl_model import REG_DROP_COUNT, framer_trace
from test_align import WATCHDOG_US, Session, start_and_lock
from test_pair_mode import sample_ports

BUILDS = ("large",)
TOPLEVEL = "rsl_chip4_tb"
EXTRA_SOURCES = ["dv/harness/rsl_chip4_tb.sv"]
TIMEOUT = 900

CH_IRQ_DROP = 4


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_pair_drop_every_port(dut):
    """Both groups in pair mode, TREADY low on one port at a time: each port counts its own drops."""
    session = Session(dut, "test_pair_drop_every_port")
    config = session.config(pair_mode=0b11)
    alignment, _, _, when = await start_and_lock(session, config)
    if when is not None:
        await session.stream(alignment)
        chip, cases = session.chip, session.cases
        everything = (1 << chip.channels) - 1
        chip.enable_checks(False)
        for port in range(chip.channels):
            await chip.take_irqs()
            await chip.write("CH_IRQ_STATUS", 0xFFFFFFFF)
            for channel in range(chip.channels):
                await chip.write(REG_DROP_COUNT + 4 * channel, 0)

            start = chip.cycle() + 4
            held = session.random.randrange(2, 12)
            low_cycles = set(range(start + 4, start + 4 + held))

            def tready(cycle, port=port, low_cycles=low_cycles):
                return everything & ~(1 << port) if cycle in low_cycles else everything

            length = held + 12
            await sample_ports(chip, (port,), start, length, tready)
            chip.ports.m_axis_tready.value = everything

            # One beat arrives every cycle after release
            model = framer_trace(range(start, start + length), lambda cycle: cycle not in low_cycles, start, start + length - 1)
            await chip.cycles(4)
            drops = [await chip.read(REG_DROP_COUNT + 4 * channel) for channel in range(chip.channels)]
            expected = [len(model.dropped) if channel == port else 0 for channel in range(chip.channels)]
            cases.equal(expected, drops, chip.cycle(), "Output stream", f"DROP_COUNT with TREADY low on port {port} for {held} cycles")
            status = await chip.read("CH_IRQ_STATUS")
            cases.equal(1, status >> (8 * port + CH_IRQ_DROP) & 1, chip.cycle(), "Output stream", f"CH_IRQ_DROP of port {port}")
    session.finish()
