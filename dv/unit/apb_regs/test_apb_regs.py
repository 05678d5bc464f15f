"""Unit tests of the APB register block, written from the register map of the interface specification."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

TOPLEVEL = "rsl_apb_regs_tb"
SOURCES = [
    "rtl/pkg/rsl_pkg.sv",
    "rtl/if/rsl_csr_if.sv",
    "rtl/core/rsl_reg_counter.sv",
    "rtl/core/rsl_irq_reg.sv",
    "rtl/core/rsl_apb_config.sv",
    "rtl/core/rsl_apb_regs.sv",
    "rtl/check/rsl_chk_start.sv",
    "rtl/check/rsl_apb_regs_chk.sv",
    "rtl/check/rsl_apb_regs_bind.sv",
    "dv/unit/apb_regs/rsl_apb_regs_tb.sv",
]
PARAMETERS = [
    {"NUM_CH": 4, "NUM_LANES": 8, "PAIR_EN": 1},
    {"NUM_CH": 2, "NUM_LANES": 4, "PAIR_EN": 0},
]

MASK32 = 0xFFFF_FFFF

# Global, channel and group interrupt bits
IRQ_BITS = 9
CH_IRQ_BITS = 6
CAL_IRQ_BITS = 6
CAL_IRQ_TAP_RANGE = 5

# Command bits
COMMIT, ALIGN_START, ALIGN_STOP, RELOCK, SYSREF_ARM = 1, 2, 4, 8, 16

# Packed struct layouts, most significant field first
ALIGN_CFG = [
    ("edges_n", 4), ("mode", 2), ("policy", 1), ("margin_side", 1), ("ref_periods", 4),
    ("move_confirm", 4), ("ch_enable", 4), ("pair_mode", 2), ("frame_len_m1", 16),
    ("mframe_len_m1", 24), ("release_point", 10), ("occ_min", 5), ("occ_max", 5),
    ("settle_time", 16), ("ack_timeout", 16), ("search_timeout", 16),
]
SKEW_CFG = [("window_frames", 16), ("drift_max", 8), ("occ_low", 8), ("occ_high", 8)]
CAL_CFG = [
    ("enable", 1), ("hold", 1), ("window_log2_m10", 4), ("track_interval", 8), ("offset_en", 1),
    ("gain_en", 1), ("skew_en", 1), ("tap_en", 1), ("gear_offset", 32), ("gear_gain", 32),
    ("gear_skew", 32), ("reversals_shift", 8), ("reversals_converge", 8), ("skew_average", 4),
    ("qual_ovr_thresh", 16), ("qual_power_thresh", 32), ("qual_tone_c", 16), ("trim_center", 8),
    ("trim_min", 8), ("trim_max", 8), ("trim_ack_timeout", 8), ("gear_tap", 32), ("tap_clamp", 11),
    ("tap_spread", 8),
]
ALIGN_STATUS = [
    ("state", 4), ("cause", 4), ("locked", 1), ("aligned", 1), ("ref_lane", 3),
    ("edge_count", 4), ("divreset_tries", 4),
]
SYSREF_STATUS = [("nominal", 3), ("resolved", 3), ("delta", 2), ("margin", 1), ("armed", 1)]
CAL_STATUS = [
    ("state", 2), ("gear_offset", 2), ("gear_gain", 2), ("gear_skew", 2), ("frozen", 1),
    ("freeze_reason", 3), ("converged", 1), ("set_track", 2), ("set_running", 2), ("set_late", 2),
    ("gear_tap", 2), ("windows", 32),
]


def unpack(layout, value):
    fields = {}
    for name, width in reversed(layout):
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def pack(layout, fields):
    value = 0
    for name, width in layout:
        value = (value << width) | (fields.get(name, 0) & ((1 << width) - 1))
    return value


def layout_width(layout):
    return sum(width for _, width in layout)


def element(vector, index, width):
    return (vector >> (index * width)) & ((1 << width) - 1)


class Register:
    def __init__(self, name, addr, kind, reset=0, mask=0):
        self.name, self.addr, self.kind, self.reset, self.mask = name, addr, kind, reset, mask


def register_map(num_ch, num_lanes, pair_en):
    """Register map of the interface specification for one build."""
    groups = num_ch // 2
    ch_all = (1 << num_ch) - 1
    ch_irq = sum(0x3F << (8 * c) for c in range(num_ch))
    cal_irq = sum(((1 << CAL_IRQ_BITS) - 1) << (8 * g) for g in range(groups))
    align_mask = 0xFFFF | (ch_all << 16) | ((((1 << groups) - 1) << 20) if pair_en else 0)
    regs = [
        Register("ID", 0x000, "RO", 0x52534C01),
        Register("BUILD", 0x004, "RO", num_ch | (num_lanes << 4) | (pair_en << 8)),
        Register("CMD", 0x008, "WO"),
        Register("STATUS", 0x00C, "RO"),
        Register("IRQ_STATUS", 0x010, "W1C", 0, 0x1FF),
        Register("IRQ_ENABLE", 0x014, "RW", 0, 0x1FF),
        Register("CH_IRQ_STATUS", 0x018, "W1C", 0, ch_irq),
        Register("CH_IRQ_ENABLE", 0x01C, "RW", 0, ch_irq),
        Register("CAL_IRQ_STATUS", 0x020, "W1C", 0, cal_irq),
        Register("CAL_IRQ_ENABLE", 0x024, "RW", 0, cal_irq),
        Register("ALIGN_CTRL", 0x040, "RW", 2 | (1 << 8) | (2 << 12) | (ch_all << 16), align_mask),
        Register("FRAME_LEN", 0x044, "RW", 1023, 0xFFFF),
        Register("MFRAME_LEN", 0x048, "RW", 8191, 0xFFFFFF),
        Register("RELEASE", 0x04C, "RW", 8 * num_lanes | (1 << 16) | (11 << 24), 0x1F1F03FF),
        Register("SETTLE", 0x050, "RW", 16 | (256 << 16), MASK32),
        Register("SEARCH_TIMEOUT", 0x054, "RW", 16, 0xFFFF),
        Register("ALIGN_STATUS", 0x060, "RO"),
        Register("SYSREF_STATUS", 0x064, "RO"),
        Register("LOCK_COUNT", 0x068, "RC"),
        Register("DP_CTRL", 0x080, "RWS", 0, ch_all),
        Register("SKEW_CTRL", 0x084, "RWS", 256 | (16 << 16), 0xFFFFFF),
        Register("SKEW_WINDOW", 0x088, "RWS", 255 << 8, 0xFFFF),
    ]
    for c in range(num_ch):
        regs.append(Register(f"SKEW_STAT{c}", 0x0A0 + 4 * c, "RO"))
        regs.append(Register(f"DROP_COUNT{c}", 0x0C0 + 4 * c, "RC"))
        for k in range(num_lanes):
            index = 8 * c + k
            regs.append(Register(f"COEF{c}_{k}", 0x100 + 4 * index, "RWS", 16384 << 16, 0xFFFF03FF))
            regs.append(Register(f"TAP{c}_{k}", 0x180 + 4 * index, "RWS", 0, 0xFFF))
            regs.append(Register(f"COEF_ACTIVE{c}_{k}", 0x200 + 4 * index, "RO"))
            regs.append(Register(f"TAP_ACTIVE{c}_{k}", 0x280 + 4 * index, "RO"))
            regs.append(Register(f"TRIM{c}_{k}", 0x300 + 4 * index, "RWS", 128, 0xFF))
            regs.append(Register(f"TRIM_ACTIVE{c}_{k}", 0x380 + 4 * index, "RO"))
    for g in range(groups):
        base = 0x400 + 0x40 * g
        regs += [
            Register(f"CAL_CTRL{g}", base + 0x00, "RWS", (16 << 8) | (7 << 16), 0x000FFFF3),
            Register(f"CAL_GEAR_OFFSET{g}", base + 0x04, "RWS", 16 | (4 << 8) | (2 << 16) | (1 << 24), MASK32),
            Register(f"CAL_GEAR_GAIN{g}", base + 0x08, "RWS", 64 | (16 << 8) | (4 << 16) | (1 << 24), MASK32),
            Register(f"CAL_GEAR_SKEW{g}", base + 0x0C, "RWS", 8 | (4 << 8) | (2 << 16) | (1 << 24), MASK32),
            Register(f"CAL_REVERSALS{g}", base + 0x10, "RWS", 4 | (8 << 8) | (2 << 16), 0xFFFFF),
            Register(f"CAL_QUAL_OVR{g}", base + 0x14, "RWS", 16, 0xFFFF),
            Register(f"CAL_QUAL_POWER{g}", base + 0x18, "RWS", 256, MASK32),
            Register(f"CAL_QUAL_TONE{g}", base + 0x1C, "RWS", 65503, 0xFFFF),
            Register(f"CAL_TRIM_CTRL{g}", base + 0x20, "RWS", 128 | (255 << 16) | (16 << 24), MASK32),
            Register(f"CAL_STATUS{g}", base + 0x24, "RO"),
            Register(f"CAL_WINDOWS{g}", base + 0x28, "RC"),
            Register(f"CAL_GEAR_TAP{g}", base + 0x2C, "RWS", 8 | (4 << 8) | (2 << 16) | (1 << 24), MASK32),
            Register(f"CAL_TAP_CTRL{g}", base + 0x30, "RWS", 512 | (16 << 16), 0x00FF07FF),
        ]
    return {reg.name: reg for reg in regs}


def unmapped_addresses(num_ch, num_lanes):
    groups = num_ch // 2
    addrs = [0x028, 0x02C, 0x03C, 0x058, 0x05C, 0x06C, 0x07C, 0x08C, 0x09C, 0x0BC, 0x0DC,
             0x0FC, 0x434, 0x438, 0x43C, 0x800, 0x1000, 0xFFFC, 0x001, 0x102, 0x181, 0x283]
    addrs += [0x0A0 + 4 * c for c in range(num_ch, 8)]
    addrs += [0x0C0 + 4 * c for c in range(num_ch, 8)]
    addrs += [0x400 + 0x40 * groups + offset for offset in (0x00, 0x24, 0x2C, 0x30)]
    for c in range(4):
        for k in range(8):
            if c >= num_ch or k >= num_lanes:
                addrs += [base + 4 * (8 * c + k) for base in (0x100, 0x180, 0x200, 0x280, 0x300, 0x380)]
    return addrs


class Bench:
    """Drives the wrapper at falling edges and logs command outputs per cycle."""

    PULSED = ("cmd_align_start", "cmd_align_stop", "cmd_relock", "cmd_sysref_arm", "commit_applied")

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.schedule = {}
        self.pulsed = []
        self.log = {}
        self.num_ch = int(dut.param_num_ch.value)
        self.num_lanes = int(dut.param_num_lanes.value)
        self.pair_en = int(dut.param_pair_en.value)
        self.groups = self.num_ch // 2
        self.regs = register_map(self.num_ch, self.num_lanes, self.pair_en)

    async def start(self, reset_cycles=4):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot",
                     "frame_boundary", "align_status", "sysref_status", "ch_running", "skew_stat",
                     "coef_active_offset", "coef_active_gain", "coef_active_tap", "trim_active", "cal_status",
                     "evt_global", "evt_lock", "evt_ingress", "evt_drop", "evt_drift", "evt_cal",
                     "evt_cal_window"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        for _ in range(reset_cycles):
            await FallingEdge(dut.clk)
            assert int(dut.pready.value) == 0, "PREADY high in reset"
        dut.rst_n.value = 1

    def at(self, cycle, **signals):
        """Drive signals (ORed per cycle) during one future cycle only."""
        slot = self.schedule.setdefault(cycle, {})
        for name, value in signals.items():
            slot[name] = slot.get(name, 0) | value

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        for name in self.pulsed:
            getattr(self.dut, name).value = 0
        self.pulsed = []
        for name, value in self.schedule.pop(self.cycle, {}).items():
            getattr(self.dut, name).value = value
            self.pulsed.append(name)
        # Sample once this cycle's inputs have settled, well before the rising edge
        await Timer(1, unit="ns")
        self.log[self.cycle] = {name: int(getattr(self.dut, name).value) for name in self.PULSED}
        self.log[self.cycle]["irq"] = int(self.dut.irq.value)

    async def idle(self, cycles=1):
        for _ in range(cycles):
            await self.step()

    async def transfer(self, addr, write, data=0, strb=0xF):
        """One APB transfer; returns (prdata, pslverr, wait states, completion cycle)."""
        dut = self.dut
        await self.step()
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = addr
        dut.pwdata.value = data & MASK32
        dut.pstrb.value = strb
        dut.pprot.value = random.randrange(8)
        await self.step()
        dut.penable.value = 1
        waits = 0
        while int(dut.pready.value) == 0:
            waits += 1
            assert waits < 8, f"no PREADY for 0x{addr:03X}"
            await self.step()
        done = self.cycle
        result = (int(dut.prdata.value), int(dut.pslverr.value), waits, done)
        await self.step()
        dut.psel.value = 0
        dut.penable.value = 0
        return result

    async def write(self, addr, data, strb=0xF, expect_error=False):
        _, err, waits, done = await self.transfer(addr, True, data, strb)
        assert waits == 0, f"write to 0x{addr:03X} took {waits} wait states"
        assert err == int(expect_error), f"write to 0x{addr:03X}: PSLVERR {err}"
        return done

    async def read(self, addr, expect_error=False):
        data, err, waits, _ = await self.transfer(addr, False)
        assert waits == 1, f"read of 0x{addr:03X} took {waits} wait states"
        assert err == int(expect_error), f"read of 0x{addr:03X}: PSLVERR {err}"
        return data

    def next_write_done(self):
        """Cycle in which a write started now completes (setup, then access)."""
        return self.cycle + 2

    async def reg(self, name):
        return await self.read(self.regs[name].addr)

    def addr(self, name):
        return self.regs[name].addr

    async def snapshot(self):
        values = {}
        for reg in self.regs.values():
            if reg.kind != "WO":
                values[reg.name] = await self.read(reg.addr)
        return values

    def align_cfg(self):
        return unpack(ALIGN_CFG, int(self.dut.align_cfg.value))

    def cal_cfg(self, group):
        return unpack(CAL_CFG, element(int(self.dut.cal_cfg.value), group, layout_width(CAL_CFG)))

    def pulses(self, name, first, last):
        return [c for c in range(first, last + 1) if self.log.get(c, {}).get(name)]


async def setup(dut):
    tb = Bench(dut)
    await tb.start()
    await tb.idle(2)
    return tb


@cocotb.test()
async def reset_values_and_access(dut):
    """Every register reads its reset value; RW and RWS bits are writable exactly where fields exist."""
    tb = await setup(dut)
    for reg in tb.regs.values():
        value = await tb.read(reg.addr)
        expected = 0 if reg.kind == "WO" else reg.reset
        assert value == expected, f"{reg.name} resets to 0x{value:08X}, expected 0x{expected:08X}"

    for reg in tb.regs.values():
        if reg.kind in ("RW", "RWS"):
            await tb.write(reg.addr, MASK32)
            ones = await tb.read(reg.addr)
            await tb.write(reg.addr, 0)
            zeros = await tb.read(reg.addr)
            assert ones == reg.mask, f"{reg.name}: all ones read 0x{ones:08X}, expected 0x{reg.mask:08X}"
            assert zeros == 0, f"{reg.name}: zeros read 0x{zeros:08X}"
            await tb.write(reg.addr, reg.reset)
        elif reg.kind == "RO":
            before = await tb.read(reg.addr)
            await tb.write(reg.addr, ~before & MASK32, expect_error=True)
            assert await tb.read(reg.addr) == before, f"{reg.name} changed by a refused write"
        elif reg.kind in ("RC", "W1C"):
            await tb.write(reg.addr, MASK32)
            assert await tb.read(reg.addr) == 0
        elif reg.kind == "WO":
            await tb.write(reg.addr, 0)
            assert await tb.read(reg.addr) == 0


@cocotb.test()
async def unmapped_addresses_raise_pslverr(dut):
    """Unmapped addresses, including channels, lanes and groups the build lacks, raise PSLVERR and change nothing."""
    tb = await setup(dut)
    await tb.write(tb.addr("IRQ_ENABLE"), 0x1FF)
    before = await tb.snapshot()
    for addr in unmapped_addresses(tb.num_ch, tb.num_lanes):
        assert await tb.read(addr, expect_error=True) == 0, f"unmapped 0x{addr:04X} read nonzero"
        await tb.write(addr, MASK32, expect_error=True)
    after = await tb.snapshot()
    assert after == before, "a refused write changed a register"
    for name in tb.PULSED:
        assert not tb.pulses(name, 0, tb.cycle), f"{name} pulsed on a refused write"

    # Pair-mode bits exist only in the large build
    await tb.write(tb.addr("ALIGN_CTRL"), 0x3 << 20)
    pair = (await tb.reg("ALIGN_CTRL") >> 20) & 0x3
    assert pair == (0x3 if tb.pair_en else 0)
    assert tb.align_cfg()["pair_mode"] == pair


@cocotb.test()
async def byte_strobes(dut):
    """PSTRB applies to RW, RWS, W1C and command bytes."""
    tb = await setup(dut)
    settle = tb.addr("SETTLE")
    await tb.write(settle, 0xA1B2C3D4, strb=0b0101)
    assert await tb.read(settle) == (0x0100_0010 & 0xFF00FF00) | 0x00B200D4
    await tb.write(settle, 0x11223344, strb=0b1010)
    assert await tb.read(settle) == 0x11B233D4

    coef = tb.addr("COEF0_1")
    await tb.write(coef, 0x1234_0155, strb=0b0001)
    assert await tb.read(coef) == 0x4000_0055
    await tb.write(coef, 0x1234_0355, strb=0b1110)
    assert await tb.read(coef) == 0x1234_0355

    for strb in range(16):
        await tb.write(tb.addr("FRAME_LEN"), 0xFFFF_FFFF, strb=strb)
        expected = 1023
        for byte in range(2):
            if strb >> byte & 1:
                expected |= 0xFF << (8 * byte)
        assert await tb.reg("FRAME_LEN") == expected
        await tb.write(tb.addr("FRAME_LEN"), 1023)

    # W1C clears only the enabled bytes
    done = tb.next_write_done()
    tb.at(done - 1, evt_ingress=0xF, evt_drop=1)
    if tb.num_ch > 1:
        tb.at(done - 1, evt_ingress=0xF << 4, evt_drift=2)
    await tb.write(tb.addr("IRQ_ENABLE"), 0)
    status = await tb.reg("CH_IRQ_STATUS")
    expected = 0x1F | ((0x2F << 8) if tb.num_ch > 1 else 0)
    assert status == expected, f"CH_IRQ_STATUS 0x{status:08X}"
    await tb.write(tb.addr("CH_IRQ_STATUS"), MASK32, strb=0b0010)
    assert await tb.reg("CH_IRQ_STATUS") == 0x1F
    await tb.write(tb.addr("CH_IRQ_STATUS"), MASK32, strb=0b0001)
    assert await tb.reg("CH_IRQ_STATUS") == 0

    # A command byte without its strobe does nothing
    start = tb.cycle
    await tb.write(tb.addr("CMD"), 0x1F, strb=0b1110)
    await tb.idle(3)
    for name in tb.PULSED:
        assert not tb.pulses(name, start, tb.cycle), f"{name} without PSTRB[0]"
    assert await tb.reg("STATUS") & 1 == 0


@cocotb.test()
async def wait_states_and_back_to_back(dut):
    """Writes take no wait state and reads one, also back to back without idle cycles."""
    tb = await setup(dut)
    dut = tb.dut
    addr = tb.addr("SEARCH_TIMEOUT")
    values = [0x1234, 0xBEEF, 0x0001]
    await tb.step()
    seen = []
    for value in values:
        for write in (True, False):
            dut.psel.value = 1
            dut.penable.value = 0
            dut.pwrite.value = int(write)
            dut.paddr.value = addr
            dut.pwdata.value = value
            dut.pstrb.value = 0xF
            await tb.step()
            dut.penable.value = 1
            waits = 0
            while int(dut.pready.value) == 0:
                waits += 1
                await tb.step()
            assert waits == (0 if write else 1)
            if not write:
                seen.append(int(dut.prdata.value))
            await tb.step()
    dut.psel.value = 0
    dut.penable.value = 0
    assert seen == values


@cocotb.test()
async def access_in_first_cycle_after_reset(dut):
    """PREADY stays low in the first cycle after reset; a transfer started then completes normally."""
    tb = Bench(dut)
    await tb.start()
    dut = tb.dut

    # Setup phase in the first cycle after reset
    dut.psel.value = 1
    dut.pwrite.value = 1
    dut.paddr.value = tb.addr("FRAME_LEN")
    dut.pwdata.value = 77
    dut.pstrb.value = 0xF
    assert int(dut.pready.value) == 0
    await tb.step()
    dut.penable.value = 1
    assert int(dut.pready.value) == 1, "write in the cycle after its setup"
    await tb.step()
    dut.psel.value = 0
    dut.penable.value = 0
    assert await tb.reg("FRAME_LEN") == 77

    # Access phase already present in the first cycle after reset
    for write in (True, False):
        dut.rst_n.value = 0
        await tb.idle(3)
        dut.psel.value = 1
        dut.penable.value = 1
        dut.pwrite.value = int(write)
        dut.paddr.value = tb.addr("SEARCH_TIMEOUT")
        dut.pwdata.value = 0x55
        await tb.step()
        dut.rst_n.value = 1
        assert int(dut.pready.value) == 0, "PREADY in the first cycle after reset"
        waits = 0
        while int(dut.pready.value) == 0:
            waits += 1
            await tb.step()
        assert waits == (1 if write else 2), f"write={write}: {waits} cycles"
        assert int(dut.pslverr.value) == 0
        if not write:
            assert int(dut.prdata.value) == 16, "read returns the reset value"
        await tb.step()
        dut.psel.value = 0
        dut.penable.value = 0
        expected = 0x55 if write else 16
        assert await tb.reg("SEARCH_TIMEOUT") == expected


@cocotb.test()
async def commit_copies_on_boundary(dut):
    """COMMIT sets COMMIT_PENDING from the next cycle and copies at the first later boundary."""
    tb = await setup(dut)
    await tb.write(tb.addr("IRQ_ENABLE"), 1)
    await tb.write(tb.addr("COEF0_0"), (20000 << 16) | 0x3F0)
    await tb.write(tb.addr("TAP0_0"), 0xFFFF_F803)
    await tb.write(tb.addr(f"TAP{tb.num_ch - 1}_{tb.num_lanes - 1}"), 0x7FF, strb=0x1)
    await tb.write(tb.addr("TRIM0_0"), 200)
    await tb.write(tb.addr("DP_CTRL"), 1)
    await tb.write(tb.addr("SKEW_CTRL"), 0x00_20_0040)
    await tb.write(tb.addr("SKEW_WINDOW"), 0x8010)
    await tb.write(tb.addr(f"CAL_CTRL{tb.groups - 1}"), 0x0001_2001)
    await tb.write(tb.addr(f"CAL_QUAL_POWER{tb.groups - 1}"), 0xDEADBEEF)
    await tb.write(tb.addr(f"CAL_REVERSALS{tb.groups - 1}"), 0xFFF9_0305)
    assert int(dut.coef_gain.value) & 0xFFFF == 16384
    assert tb.cal_cfg(tb.groups - 1)["skew_average"] == 2
    assert await tb.reg("STATUS") & 1 == 0

    done = await tb.write(tb.addr("CMD"), COMMIT)
    assert await tb.reg("STATUS") & 1 == 1
    assert await tb.reg("STATUS") & 1 == 1
    await tb.idle(3)
    assert not tb.pulses("commit_applied", done, tb.cycle)
    assert int(dut.coef_gain.value) & 0xFFFF == 16384

    boundary = tb.cycle + 3
    tb.at(boundary, frame_boundary=1)
    await tb.idle(5)
    assert tb.pulses("commit_applied", done, tb.cycle) == [boundary]
    assert tb.log[boundary + 1]["irq"] == 0
    assert tb.log[boundary + 2]["irq"] == 1, "irq in the cycle after COMMIT_DONE is set"
    assert await tb.reg("STATUS") & 1 == 0
    assert await tb.reg("IRQ_STATUS") == 1
    assert element(int(dut.coef_gain.value), 0, 16) == 20000
    assert element(int(dut.coef_offset.value), 0, 10) == 0x3F0
    assert element(int(dut.coef_tap.value), 0, 12) == 0x803
    assert element(int(dut.coef_tap.value), tb.num_ch * tb.num_lanes - 1, 12) == 0x0FF
    assert await tb.reg("TAP0_0") == 0x803
    assert element(int(dut.trim_code.value), 0, 8) == 200
    assert element(int(dut.trim_code.value), 1, 8) == 128
    assert int(dut.ramp_en.value) == 1
    assert unpack(SKEW_CFG, int(dut.skew_cfg.value)) == {
        "window_frames": 0x40, "drift_max": 0x20, "occ_low": 0x10, "occ_high": 0x80}
    cal = tb.cal_cfg(tb.groups - 1)
    assert (cal["enable"], cal["track_interval"], cal["offset_en"], cal["gain_en"]) == (1, 0x20, 1, 0)
    assert cal["qual_power_thresh"] == 0xDEADBEEF
    assert (cal["reversals_shift"], cal["reversals_converge"], cal["skew_average"]) == (5, 3, 9)
    assert await tb.reg(f"CAL_REVERSALS{tb.groups - 1}") == 0x0009_0305
    await tb.write(tb.addr("IRQ_STATUS"), 1)
    await tb.idle(2)
    assert int(dut.irq.value) == 0


@cocotb.test()
async def committed_defaults(dut):
    """The committed set leaves reset with the shadow reset values."""
    tb = await setup(dut)
    for c in range(tb.num_ch):
        for k in range(tb.num_lanes):
            index = c * tb.num_lanes + k
            assert element(int(dut.coef_gain.value), index, 16) == 16384
            assert element(int(dut.coef_offset.value), index, 10) == 0
            assert element(int(dut.coef_tap.value), index, 12) == 0
            assert element(int(dut.trim_code.value), index, 8) == 128
    assert int(dut.ramp_en.value) == 0
    assert unpack(SKEW_CFG, int(dut.skew_cfg.value)) == {
        "window_frames": 256, "drift_max": 16, "occ_low": 0, "occ_high": 255}
    for g in range(tb.groups):
        cal = tb.cal_cfg(g)
        assert (cal["enable"], cal["hold"], cal["window_log2_m10"], cal["track_interval"]) == (0, 0, 0, 16)
        assert (cal["offset_en"], cal["gain_en"], cal["skew_en"]) == (1, 1, 1)
        assert (cal["gear_offset"], cal["gear_gain"], cal["gear_skew"]) == (0x01020410, 0x01041040, 0x01020408)
        assert (cal["reversals_shift"], cal["reversals_converge"], cal["skew_average"]) == (4, 8, 2)
        assert (cal["qual_ovr_thresh"], cal["qual_power_thresh"], cal["qual_tone_c"]) == (16, 256, 65503)
        assert (cal["trim_center"], cal["trim_min"], cal["trim_max"], cal["trim_ack_timeout"]) == (128, 0, 255, 16)
        assert (cal["tap_en"], cal["gear_tap"], cal["tap_clamp"], cal["tap_spread"]) == (0, 0x01020408, 512, 16)


@cocotb.test()
async def collision_commit_in_boundary_cycle(dut):
    """CMD.COMMIT written in a boundary cycle is applied at the next boundary."""
    tb = await setup(dut)
    await tb.write(tb.addr("TRIM0_0"), 10)
    done = tb.next_write_done()
    tb.at(done, frame_boundary=1)
    await tb.write(tb.addr("CMD"), COMMIT)
    await tb.idle(2)
    assert not tb.pulses("commit_applied", done - 2, tb.cycle)
    assert element(int(dut.trim_code.value), 0, 8) == 128
    boundary = tb.cycle + 2
    tb.at(boundary, frame_boundary=1)
    await tb.idle(3)
    assert tb.pulses("commit_applied", done, tb.cycle) == [boundary]
    assert element(int(dut.trim_code.value), 0, 8) == 10


@cocotb.test()
async def collision_shadow_write_while_pending(dut):
    """A shadow write while a commit is pending is taken by the copy."""
    tb = await setup(dut)
    await tb.write(tb.addr("CMD"), COMMIT)
    await tb.write(tb.addr("COEF0_1"), 0x1000_0001)
    assert await tb.reg("COEF0_1") == 0x1000_0001, "reads return the shadow"
    assert element(int(dut.coef_gain.value), 1, 16) == 16384
    boundary = tb.cycle + 2
    tb.at(boundary, frame_boundary=1)
    await tb.idle(3)
    assert element(int(dut.coef_gain.value), 1, 16) == 0x1000
    assert element(int(dut.coef_offset.value), 1, 10) == 1


@cocotb.test()
async def collision_shadow_write_in_boundary_cycle(dut):
    """A shadow write completing in the boundary cycle of a pending commit is not copied."""
    tb = await setup(dut)
    await tb.write(tb.addr("TRIM0_1"), 50)
    await tb.write(tb.addr("CMD"), COMMIT)
    done = tb.next_write_done()
    tb.at(done, frame_boundary=1)
    await tb.write(tb.addr("TRIM0_1"), 60)
    await tb.idle(2)
    assert tb.pulses("commit_applied", done - 2, tb.cycle) == [done]
    assert element(int(dut.trim_code.value), 1, 8) == 50
    assert await tb.reg("TRIM0_1") == 60
    tb.at(tb.cycle + 4, frame_boundary=1)
    await tb.idle(8)
    assert element(int(dut.trim_code.value), 1, 8) == 50, "needs another commit"
    await tb.write(tb.addr("CMD"), COMMIT)
    tb.at(tb.cycle + 2, frame_boundary=1)
    await tb.idle(3)
    assert element(int(dut.trim_code.value), 1, 8) == 60

    # The same collision on TAP
    await tb.write(tb.addr("TAP0_1"), 0x050)
    await tb.write(tb.addr("CMD"), COMMIT)
    done = tb.next_write_done()
    tb.at(done, frame_boundary=1)
    await tb.write(tb.addr("TAP0_1"), 0xF60)
    await tb.idle(2)
    assert tb.pulses("commit_applied", done - 2, tb.cycle) == [done]
    assert element(int(dut.coef_tap.value), 1, 12) == 0x050
    assert await tb.reg("TAP0_1") == 0xF60
    await tb.write(tb.addr("CMD"), COMMIT)
    tb.at(tb.cycle + 2, frame_boundary=1)
    await tb.idle(3)
    assert element(int(dut.coef_tap.value), 1, 12) == 0xF60


@cocotb.test()
async def collision_commit_while_pending(dut):
    """COMMIT written while one is pending gives one copy and one interrupt."""
    tb = await setup(dut)
    start = tb.cycle
    await tb.write(tb.addr("CMD"), COMMIT)
    await tb.write(tb.addr("CMD"), COMMIT | SYSREF_ARM)
    boundary = tb.cycle + 2
    tb.at(boundary, frame_boundary=1)
    tb.at(boundary + 3, frame_boundary=1)
    await tb.idle(6)
    assert tb.pulses("commit_applied", start, tb.cycle) == [boundary]
    assert await tb.reg("IRQ_STATUS") == 1
    await tb.write(tb.addr("IRQ_STATUS"), 1)
    tb.at(tb.cycle + 2, frame_boundary=1)
    await tb.idle(4)
    assert await tb.reg("IRQ_STATUS") == 0, "no second COMMIT_DONE"


@cocotb.test()
async def collision_w1c_with_event(dut):
    """A W1C write in the cycle its event fires leaves the bit set."""
    tb = await setup(dut)
    tb.at(tb.cycle + 1, evt_global=1 << 3)
    await tb.idle(2)
    assert await tb.reg("IRQ_STATUS") == 1 << 3
    done = tb.next_write_done()
    tb.at(done, evt_global=1 << 3)
    await tb.write(tb.addr("IRQ_STATUS"), 1 << 3)
    assert await tb.reg("IRQ_STATUS") == 1 << 3
    await tb.write(tb.addr("IRQ_STATUS"), 1 << 3)
    assert await tb.reg("IRQ_STATUS") == 0

    last = tb.num_ch - 1
    done = tb.next_write_done()
    tb.at(done, evt_drift=1 << last)
    await tb.write(tb.addr("CH_IRQ_STATUS"), MASK32)
    assert await tb.reg("CH_IRQ_STATUS") == 1 << (8 * last + 5)

    group = tb.groups - 1
    tb.at(tb.cycle + 1, evt_cal=((1 << CAL_IRQ_BITS) - 1) << (CAL_IRQ_BITS * group))
    await tb.idle(2)
    done = tb.next_write_done()
    tb.at(done, evt_cal=0b11 << (CAL_IRQ_BITS * group + 4))
    await tb.write(tb.addr("CAL_IRQ_STATUS"), MASK32)
    assert await tb.reg("CAL_IRQ_STATUS") == 0b11 << (8 * group + 4)


@cocotb.test()
async def collision_counter_clear_with_increment(dut):
    """A counter written in the cycle it increments reads 1; counters count events and saturate in their own test."""
    tb = await setup(dut)
    for _ in range(3):
        tb.at(tb.cycle + 1, evt_lock=1)
        await tb.idle(2)
    assert await tb.reg("LOCK_COUNT") == 3
    done = tb.next_write_done()
    tb.at(done, evt_lock=1)
    await tb.write(tb.addr("LOCK_COUNT"), 0, strb=0)
    assert await tb.reg("LOCK_COUNT") == 1
    await tb.write(tb.addr("LOCK_COUNT"), 0)
    assert await tb.reg("LOCK_COUNT") == 0

    for c in range(tb.num_ch):
        for _ in range(c + 2):
            tb.at(tb.cycle + 1, evt_drop=1 << c)
            await tb.idle(2)
    for c in range(tb.num_ch):
        assert await tb.reg(f"DROP_COUNT{c}") == c + 2
    last = tb.num_ch - 1
    done = tb.next_write_done()
    tb.at(done, evt_drop=1 << last)
    await tb.write(tb.addr(f"DROP_COUNT{last}"), MASK32)
    assert await tb.reg(f"DROP_COUNT{last}") == 1
    assert await tb.reg("DROP_COUNT0") == 2

    for g in range(tb.groups):
        assert await tb.reg(f"CAL_WINDOWS{g}") == 0
        for _ in range(g + 3):
            tb.at(tb.cycle + 1, evt_cal_window=1 << g)
            await tb.idle(2)
    tb.at(tb.cycle + 1, evt_cal_window=(1 << tb.groups) - 1)
    await tb.idle(2)
    for g in range(tb.groups):
        assert await tb.reg(f"CAL_WINDOWS{g}") == g + 4
    last = tb.groups - 1
    done = tb.next_write_done()
    tb.at(done, evt_cal_window=1 << last)
    await tb.write(tb.addr(f"CAL_WINDOWS{last}"), 0, strb=0)
    assert await tb.reg(f"CAL_WINDOWS{last}") == 1
    if last:
        assert await tb.reg("CAL_WINDOWS0") == 4, "a clear of group 1 touched group 0"
    await tb.write(tb.addr(f"CAL_WINDOWS{last}"), MASK32)
    assert await tb.reg(f"CAL_WINDOWS{last}") == 0


@cocotb.test()
async def collision_coef_commit_while_calibration_runs(dut):
    """A manual COEF write and commit while calibration runs still updates the committed manual set."""
    tb = await setup(dut)
    running = pack(CAL_STATUS, {"state": 2})
    dut.cal_status.value = sum(running << (g * layout_width(CAL_STATUS)) for g in range(tb.groups))
    await tb.write(tb.addr("COEF0_2"), 0x3000_0002)
    await tb.write(tb.addr("TAP0_2"), 0x123)
    await tb.write(tb.addr("CMD"), COMMIT)
    tb.at(tb.cycle + 2, frame_boundary=1)
    await tb.idle(3)
    assert element(int(dut.coef_gain.value), 2, 16) == 0x3000
    assert element(int(dut.coef_offset.value), 2, 10) == 2
    assert element(int(dut.coef_tap.value), 2, 12) == 0x123


@cocotb.test()
async def bandwidth_loop_registers(dut):
    """CAL_GEAR_TAP, CAL_TAP_CTRL and CAL_CTRL.TAP_EN merge by byte in the shadow and reach cal_cfg at a commit."""
    tb = await setup(dut)
    group = tb.groups - 1
    gear = tb.addr(f"CAL_GEAR_TAP{group}")
    tap_ctrl = tb.addr(f"CAL_TAP_CTRL{group}")
    cal_ctrl = tb.addr(f"CAL_CTRL{group}")

    def tap_cfg(g):
        cal = tb.cal_cfg(g)
        return cal["tap_en"], cal["gear_tap"], cal["tap_clamp"], cal["tap_spread"]

    async def commit():
        await tb.write(tb.addr("CMD"), COMMIT)
        boundary = tb.cycle + 2
        tb.at(boundary, frame_boundary=1)
        await tb.idle(3)
        assert tb.pulses("commit_applied", boundary, boundary) == [boundary]

    # Byte merges against the reset values
    await tb.write(gear, 0x4030_2010, strb=0b0101)
    assert await tb.read(gear) == 0x0130_0410
    await tb.write(tap_ctrl, MASK32, strb=0b0010)
    assert await tb.read(tap_ctrl) == 0x0010_0700
    await tb.write(tap_ctrl, 0x1234_5678, strb=0b0101)
    assert await tb.read(tap_ctrl) == 0x0034_0778
    await tb.write(cal_ctrl, 0xFFFF_FFFF, strb=0b0100)
    assert await tb.read(cal_ctrl) == 0x000F_1000
    await tb.write(cal_ctrl, 0x0008_0000, strb=0b1011)
    assert await tb.read(cal_ctrl) == 0x000F_0000
    await tb.write(cal_ctrl, 0x0000_1000, strb=0b0010)
    assert await tb.read(cal_ctrl) == 0x000F_1000
    assert tap_cfg(group) == (0, 0x0102_0408, 512, 16), "shadow write reached cal_cfg"

    # Commit copies the shadows
    await commit()
    assert tap_cfg(group) == (1, 0x0130_0410, 0x778, 0x34)
    cal = tb.cal_cfg(group)
    assert (cal["offset_en"], cal["gain_en"], cal["skew_en"], cal["track_interval"]) == (1, 1, 1, 16)
    for other in range(group):
        assert tap_cfg(other) == (0, 0x0102_0408, 512, 16), f"group {other} took group {group}'s write"

    # A write after the commit stays in the shadow
    await tb.write(gear, 0x0808_0808)
    assert await tb.read(gear) == 0x0808_0808
    assert tap_cfg(group)[1] == 0x0130_0410

    # A write completing in the copy cycle is left for the next commit
    await tb.write(tb.addr("CMD"), COMMIT)
    done = tb.next_write_done()
    tb.at(done, frame_boundary=1)
    await tb.write(tap_ctrl, 0x0001_0001)
    await tb.idle(2)
    assert tb.pulses("commit_applied", done, done) == [done]
    assert tap_cfg(group) == (1, 0x0808_0808, 0x778, 0x34)
    await commit()
    assert tap_cfg(group) == (1, 0x0808_0808, 1, 1)

    # TAP_RANGE is W1C per group byte and drives irq through its enable
    tap_range = sum(1 << (CAL_IRQ_BITS * g + CAL_IRQ_TAP_RANGE) for g in range(tb.groups))
    bits = sum(1 << (8 * g + CAL_IRQ_TAP_RANGE) for g in range(tb.groups))
    await tb.write(tb.addr("IRQ_STATUS"), MASK32)
    fire = tb.cycle + 1
    tb.at(fire, evt_cal=tap_range)
    await tb.idle(3)
    assert tb.log[fire + 2]["irq"] == 0
    assert await tb.reg("CAL_IRQ_STATUS") == bits
    done = await tb.write(tb.addr("CAL_IRQ_ENABLE"), 1 << (8 * group + CAL_IRQ_TAP_RANGE))
    await tb.idle(2)
    assert tb.log[done + 2]["irq"] == 1
    await tb.write(tb.addr("CAL_IRQ_STATUS"), MASK32, strb=1 << group)
    assert await tb.reg("CAL_IRQ_STATUS") == bits & ~(0xFF << (8 * group))
    await tb.idle(2)
    assert int(dut.irq.value) == 0


@cocotb.test()
async def commands_and_priority(dut):
    """Commands are one-cycle pulses after the write; ALIGN_STOP wins over ALIGN_START, which wins over RELOCK."""
    tb = await setup(dut)
    names = {ALIGN_START: "cmd_align_start", ALIGN_STOP: "cmd_align_stop", RELOCK: "cmd_relock",
             SYSREF_ARM: "cmd_sysref_arm"}
    cases = {
        ALIGN_START: [ALIGN_START],
        ALIGN_STOP: [ALIGN_STOP],
        RELOCK: [RELOCK],
        SYSREF_ARM: [SYSREF_ARM],
        ALIGN_START | ALIGN_STOP: [ALIGN_STOP],
        ALIGN_START | RELOCK: [ALIGN_START],
        ALIGN_STOP | RELOCK: [ALIGN_STOP],
        ALIGN_START | ALIGN_STOP | RELOCK: [ALIGN_STOP],
        COMMIT | ALIGN_STOP | ALIGN_START: [ALIGN_STOP],
        COMMIT | RELOCK | SYSREF_ARM: [RELOCK, SYSREF_ARM],
    }
    for value, winners in cases.items():
        done = await tb.write(tb.addr("CMD"), value)
        await tb.idle(3)
        for bit, name in names.items():
            expected = [done + 1] if bit in winners else []
            assert tb.pulses(name, done - 2, tb.cycle) == expected, f"CMD 0x{value:02X}: {name}"
        pending = await tb.reg("STATUS") & 1
        assert pending == int(bool(value & COMMIT)), f"CMD 0x{value:02X}: COMMIT_PENDING"
        if pending:
            tb.at(tb.cycle + 1, frame_boundary=1)
            await tb.idle(2)

    # Relock and stop are passed on in every alignment state; the FSM ignores them where due
    for state in range(8):
        dut.align_status.value = pack(ALIGN_STATUS, {"state": state})
        done = await tb.write(tb.addr("CMD"), RELOCK)
        await tb.idle(2)
        assert tb.pulses("cmd_relock", done, tb.cycle) == [done + 1]
        done = await tb.write(tb.addr("CMD"), ALIGN_STOP)
        await tb.idle(2)
        assert tb.pulses("cmd_align_stop", done, tb.cycle) == [done + 1]


@cocotb.test()
async def alignment_registers_are_live(dut):
    """align_cfg follows the alignment registers at once, also while locked, with spec defaults from reset."""
    tb = await setup(dut)
    cfg = tb.align_cfg()
    ch_all = (1 << tb.num_ch) - 1
    assert cfg == {
        "edges_n": 2, "mode": 0, "policy": 0, "margin_side": 0, "ref_periods": 1, "move_confirm": 2,
        "ch_enable": ch_all, "pair_mode": 0, "frame_len_m1": 1023, "mframe_len_m1": 8191,
        "release_point": 8 * tb.num_lanes, "occ_min": 1, "occ_max": 11, "settle_time": 16,
        "ack_timeout": 256, "search_timeout": 16}

    dut.align_status.value = pack(ALIGN_STATUS, {"state": 6, "locked": 1, "aligned": 1})
    await tb.write(tb.addr("ALIGN_CTRL"), 5 | (2 << 4) | (1 << 6) | (1 << 7) | (3 << 8) | (9 << 12) | (0xF << 16) | (0x3 << 20))
    await tb.write(tb.addr("FRAME_LEN"), 0x1FF)
    await tb.write(tb.addr("MFRAME_LEN"), 0xABCDEF)
    await tb.write(tb.addr("RELEASE"), 0x3FF | (3 << 16) | (12 << 24))
    await tb.write(tb.addr("SETTLE"), 0x1234_5678)
    await tb.write(tb.addr("SEARCH_TIMEOUT"), 0)
    cfg = tb.align_cfg()
    assert cfg == {
        "edges_n": 5, "mode": 2, "policy": 1, "margin_side": 1, "ref_periods": 3, "move_confirm": 9,
        "ch_enable": ch_all, "pair_mode": 3 if tb.pair_en else 0, "frame_len_m1": 0x1FF,
        "mframe_len_m1": 0xABCDEF, "release_point": 0x3FF, "occ_min": 3, "occ_max": 12,
        "settle_time": 0x5678, "ack_timeout": 0x1234, "search_timeout": 0}


@cocotb.test()
async def status_views(dut):
    """Read-only registers show the status inputs with the field layout of the register map."""
    tb = await setup(dut)
    rng = random.Random(7)
    for _ in range(4):
        align = {name: rng.randrange(1 << width) for name, width in ALIGN_STATUS}
        sysref = {name: rng.randrange(1 << width) for name, width in SYSREF_STATUS}
        running = rng.randrange(1 << tb.num_ch)
        dut.align_status.value = pack(ALIGN_STATUS, align)
        dut.sysref_status.value = pack(SYSREF_STATUS, sysref)
        dut.ch_running.value = running
        assert await tb.reg("STATUS") == (align["state"] << 4) | (align["locked"] << 8) | (align["aligned"] << 9) | (running << 16)
        assert await tb.reg("ALIGN_STATUS") == (
            align["state"] | align["cause"] << 4 | align["locked"] << 8 | align["aligned"] << 9
            | align["ref_lane"] << 12 | align["edge_count"] << 16 | align["divreset_tries"] << 20)
        assert await tb.reg("SYSREF_STATUS") == (
            sysref["nominal"] | sysref["resolved"] << 4 | sysref["delta"] << 8 | sysref["margin"] << 12
            | sysref["armed"] << 16)

        skew = [rng.randrange(1 << 32) for _ in range(tb.num_ch)]
        dut.skew_stat.value = sum(value << (32 * c) for c, value in enumerate(skew))
        for c in range(tb.num_ch):
            assert await tb.reg(f"SKEW_STAT{c}") == skew[c]

        count = tb.num_ch * tb.num_lanes
        offsets = [rng.randrange(1 << 10) for _ in range(count)]
        gains = [rng.randrange(1 << 16) for _ in range(count)]
        taps = [rng.randrange(1 << 12) for _ in range(count)]
        trims = [rng.randrange(1 << 8) for _ in range(count)]
        dut.coef_active_offset.value = sum(v << (10 * i) for i, v in enumerate(offsets))
        dut.coef_active_gain.value = sum(v << (16 * i) for i, v in enumerate(gains))
        dut.coef_active_tap.value = sum(v << (12 * i) for i, v in enumerate(taps))
        dut.trim_active.value = sum(v << (8 * i) for i, v in enumerate(trims))
        for i in rng.sample(range(count), min(count, 8)) + [0, count - 1]:
            c, k = divmod(i, tb.num_lanes)
            assert await tb.reg(f"COEF_ACTIVE{c}_{k}") == offsets[i] | (gains[i] << 16)
            assert await tb.reg(f"TAP_ACTIVE{c}_{k}") == taps[i]
            assert await tb.reg(f"TRIM_ACTIVE{c}_{k}") == trims[i]

        cal = [{name: rng.randrange(1 << width) for name, width in CAL_STATUS} for _ in range(tb.groups)]
        dut.cal_status.value = sum(pack(CAL_STATUS, s) << (g * layout_width(CAL_STATUS)) for g, s in enumerate(cal))
        for g, s in enumerate(cal):
            assert await tb.reg(f"CAL_STATUS{g}") == (
                s["state"] | s["gear_offset"] << 2 | s["gear_gain"] << 4 | s["gear_skew"] << 6
                | s["frozen"] << 8 | s["freeze_reason"] << 9 | s["converged"] << 12
                | s["set_track"] << 13 | s["set_running"] << 16 | s["set_late"] << 20
                | s["gear_tap"] << 22)


@cocotb.test()
async def interrupts_per_bit(dut):
    """Every event sets its status bit; irq follows status AND enable one cycle later."""
    tb = await setup(dut)
    sources = []
    for bit in range(1, IRQ_BITS):
        sources.append(("IRQ", bit, {"evt_global": 1 << bit}))
    lanes = {0: "evt_ingress", 1: "evt_ingress", 2: "evt_ingress", 3: "evt_ingress", 4: "evt_drop", 5: "evt_drift"}
    for c in range(tb.num_ch):
        for bit, name in lanes.items():
            value = 1 << (4 * c + bit) if name == "evt_ingress" else 1 << c
            sources.append(("CH_IRQ", 8 * c + bit, {name: value}))
    for g in range(tb.groups):
        for bit in range(CAL_IRQ_BITS):
            sources.append(("CAL_IRQ", 8 * g + bit, {"evt_cal": 1 << (CAL_IRQ_BITS * g + bit)}))

    for prefix, bit, event in sources:
        status = tb.addr(f"{prefix}_STATUS")
        enable = tb.addr(f"{prefix}_ENABLE")
        fire = tb.cycle + 1
        tb.at(fire, **event)
        await tb.idle(3)
        assert await tb.read(status) == 1 << bit, f"{prefix} bit {bit}"
        assert tb.log[fire + 2]["irq"] == 0, "disabled source raised irq"
        done = await tb.write(enable, 1 << bit)
        await tb.idle(2)
        assert tb.log[done]["irq"] == 0 and tb.log[done + 1]["irq"] == 0
        assert tb.log[done + 2]["irq"] == 1, f"{prefix} bit {bit}: irq"
        done = await tb.write(status, 1 << bit)
        await tb.idle(2)
        assert tb.log[done + 1]["irq"] == 1 and tb.log[done + 2]["irq"] == 0
        await tb.write(enable, 0)

    # COMMIT_DONE and the unused evt_global bit 0
    tb.at(tb.cycle + 1, evt_global=1)
    await tb.idle(3)
    assert await tb.reg("IRQ_STATUS") == 0, "evt_global bit 0 belongs to the register block"


@cocotb.test()
async def random_register_traffic(dut):
    """Random RW and RWS writes with random strobes against the register map."""
    tb = await setup(dut)
    rng = random.Random(11)
    writable = [reg for reg in tb.regs.values() if reg.kind in ("RW", "RWS")]
    model = {reg.name: reg.reset for reg in writable}
    for _ in range(150):
        reg = rng.choice(writable)
        if rng.random() < 0.6:
            data = rng.randrange(1 << 32)
            strb = rng.randrange(16)
            mask = sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1) & reg.mask
            model[reg.name] = (model[reg.name] & ~mask) | (data & mask)
            await tb.write(reg.addr, data, strb=strb)
        else:
            assert await tb.read(reg.addr) == model[reg.name], reg.name


@cocotb.test()
async def commit_written_in_boundary_cycle_of_pending_commit(dut):
    """A COMMIT completing in the cycle that copies a pending commit stays pending for the next boundary."""
    tb = await setup(dut)
    await tb.write(tb.addr("TRIM0_2"), 30)
    start = await tb.write(tb.addr("CMD"), COMMIT)
    await tb.write(tb.addr("TRIM0_2"), 40)
    done = tb.next_write_done()
    tb.at(done, frame_boundary=1)
    await tb.write(tb.addr("CMD"), COMMIT)
    assert element(int(dut.trim_code.value), 2, 8) == 40
    assert await tb.reg("STATUS") & 1 == 1
    await tb.write(tb.addr("IRQ_STATUS"), 1)
    boundary = tb.cycle + 2
    tb.at(boundary, frame_boundary=1)
    await tb.idle(3)
    assert tb.pulses("commit_applied", start, tb.cycle) == [done, boundary]
    assert await tb.reg("IRQ_STATUS") == 1
    assert await tb.reg("STATUS") & 1 == 0


@cocotb.test()
async def core_reset_in_mid_traffic(dut):
    """A core reset during a read and with a commit pending returns every register to its reset value."""
    tb = await setup(dut)
    await tb.write(tb.addr("IRQ_ENABLE"), 0x1FF)
    await tb.write(tb.addr("ALIGN_CTRL"), 0x7)
    await tb.write(tb.addr("COEF0_0"), 0x1111_0011)
    await tb.write(tb.addr("CMD"), COMMIT)
    tb.at(tb.cycle + 1, evt_global=0x1FE, evt_lock=1)
    await tb.idle(3)
    assert int(dut.irq.value) == 1

    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = tb.addr("ALIGN_CTRL")
    await tb.step()
    dut.penable.value = 1
    dut.rst_n.value = 0
    for _ in range(3):
        await tb.step()
        assert int(dut.pready.value) == 0, "PREADY during reset"
    dut.psel.value = 0
    dut.penable.value = 0
    dut.rst_n.value = 1
    await tb.step()
    assert int(dut.irq.value) == 0
    assert int(dut.pready.value) == 0

    for reg in tb.regs.values():
        value = await tb.read(reg.addr)
        expected = 0 if reg.kind == "WO" else reg.reset
        assert value == expected, f"{reg.name} after reset: 0x{value:08X}"
    tb.at(tb.cycle + 1, frame_boundary=1)
    await tb.idle(3)
    assert not tb.pulses("commit_applied", 0, tb.cycle), "commit survived the reset"
    assert element(int(dut.coef_gain.value), 0, 16) == 16384
