"""APB4 master for the register port."""

from dataclasses import dataclass

from cocotb.triggers import Lock, ReadOnly, RisingEdge


@dataclass
class ApbResponse:
    data: int
    error: bool
    cycle: int  # cycle in which PREADY was high
    waits: int


class ApbMaster:
    def __init__(self, dut, cycle_of, max_waits=64):
        self.dut = dut
        self.cycle_of = cycle_of
        self.max_waits = max_waits
        self.lock = Lock()
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0

    async def access(self, addr, write, data=0, strb=0xF):
        """One transfer. The setup phase is the current cycle, so call it right after a clock edge."""
        dut = self.dut
        async with self.lock:
            dut.paddr.value = addr
            dut.pwrite.value = int(write)
            dut.pwdata.value = data if write else 0
            dut.pstrb.value = strb if write else 0
            dut.pprot.value = 0
            dut.psel.value = 1
            dut.penable.value = 0
            await RisingEdge(dut.clk)

            dut.penable.value = 1
            waits = 0
            while True:
                await ReadOnly()
                if int(dut.pready.value):
                    break
                waits += 1
                if waits > self.max_waits:
                    raise AssertionError(f"APB access to 0x{addr:04X} got no PREADY in {self.max_waits} cycles")
                await RisingEdge(dut.clk)
            response = ApbResponse(
                int(dut.prdata.value) if not write else 0,
                bool(int(dut.pslverr.value)),
                self.cycle_of(),
                waits,
            )
            await RisingEdge(dut.clk)

            dut.psel.value = 0
            dut.penable.value = 0
            dut.pwrite.value = 0
            return response

    async def write(self, addr, data, strb=0xF):
        return await self.access(addr, True, data, strb)

    async def read(self, addr):
        return await self.access(addr, False)
