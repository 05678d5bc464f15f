"""Ramp data through alignment and relock on one chip of the four-chip testbench, and LOCK_COUNT."""

import os
import random

import cocotb
from cocotb.simtime import get_sim_time

from harness.axis import AxisMonitor
from harness.instants import CMD_ALIGN_START, CMD_RELOCK, IRQ_LOCKED, Alignment, Bench, Cases
from harness.sysref import SysrefPlan
from model import align_model as am
from model import rsl_model as rm

BUILDS = ("small", "large")
TOPLEVEL = "rsl_chip4_tb"
EXTRA_SOURCES = ["dv/harness/rsl_chip4_tb.sv"]
TIMEOUT = 600

LOCKS = 3
STREAM_PERIODS = 3


def seed_of(offset):
    base = int(os.environ.get("COCOTB_RANDOM_SEED") or os.environ.get("RANDOM_SEED") or 1)
    return base * 7919 + offset


class RampRun:
    def __init__(self, dut, name, seed):
        self.dut = dut
        self.log = dut._log
        self.channels = len(dut.c0_adc_rst_n)
        self.lanes = len(dut.c0_sysref_phase)
        self.pair_en = 1 if self.channels == 4 else 0
        self.random = random.Random(seed)
        self.cases = Cases(name, seed, self.log)
        self.bench = Bench(dut, self.channels, self.lanes, self.pair_en, active=(0,), seed=seed)
        self.chip = self.bench.chips[0]
        self.monitor = None

    def cycle_of(self, time_fs):
        return (time_fs - self.chip.clock.start_fs) // self.chip.grid.core_fs

    async def start(self):
        chip = self.chip
        await self.bench.power_up()
        self.monitor = AxisMonitor(chip.ports, self.channels, self.lanes, chip.cycle, seed=self.random.randrange(1 << 30))
        cocotb.start_soon(self.monitor.run())

        # Ramp on every channel before the first alignment
        await chip.write(rm.REG_DP_CTRL, (1 << self.channels) - 1)
        await chip.write(rm.REG_CMD, rm.CMD_COMMIT)
        await chip.cycles(2 * rm.DEFAULT_FRAME // self.lanes + 8)
        if (await chip.read(rm.REG_STATUS)) & 1:
            self.cases.check(False, chip.cycle(), "commit done", "COMMIT_PENDING still set", "Shadow registers and commit")

        lanes = self.lanes
        self.config = am.AlignConfig(lanes=lanes, period=64 * lanes, frame=16 * lanes, settle_units=1, ack_timeout_units=16, search_timeout=8)
        instant = self.config.period + self.random.randrange(self.config.period)
        sample = chip.grid.sample_fs
        self.plan = SysrefPlan(chip.grid, self.config.period, instant * sample - sample // 2, seed=self.random.randrange(1 << 30))
        self.alignment = Alignment(chip, self.plan, self.config, self.cases, None, self.log).start()
        await self.alignment.begin(command=CMD_ALIGN_START)
        delay = int(self.random.uniform(0.3, 1.0) * self.plan.period_fs)
        first = self.plan.number_after(int(get_sim_time("fs")) + delay)
        self.plan.train(first, 40 * LOCKS)

    async def wait_prediction(self, count, periods):
        """Wait until the responder has seen count divider restarts."""
        chip = self.chip
        end = chip.cycle() + periods * self.config.period // self.lanes
        while len(self.alignment.predictions) < count and chip.cycle() < end:
            await chip.cycles(8)
        return self.alignment.predictions[count - 1] if len(self.alignment.predictions) >= count else None

    async def wait_locked(self, prediction):
        chip = self.chip
        await chip.at_edge(max(chip.cycle() + 1, prediction.release_edge + 4))
        status = await chip.take_irqs()
        self.cases.check(status >> IRQ_LOCKED & 1, chip.cycle(), "IRQ_LOCKED", f"IRQ_STATUS 0x{status:03X}", "Alignment timing, SETTLE, START and RELEASE")
        align = await chip.align_status()
        self.cases.equal(am.LOCKED, align.state, chip.cycle(), "Alignment", "ALIGN_STATUS.STATE")

    def head_arrival_fs(self, channel, prediction):
        """ADC edge that registers the head word at the pins. The source computes a word one edge earlier."""
        chip = self.chip
        core_fs = chip.grid.core_fs
        start = chip.adc_start[channel]
        edge = max(0, (chip.edge_fs(prediction.ref_edge - 1) - start) // core_fs - 8)
        while chip.word_lane0(channel, start + edge * core_fs) < prediction.head_lane0:
            edge += 1
        if chip.word_lane0(channel, start + edge * core_fs) != prediction.head_lane0:
            return None
        return start + (edge + 1) * core_fs

    async def check_lock_ref(self, prediction):
        """LOCK_REF against the occupancy at release, ceil(n_rel - A) - 2 words or one less."""
        chip, lanes = self.chip, self.lanes
        core_fs = chip.grid.core_fs
        n_rel = prediction.release_edge - prediction.ref_edge
        for channel in range(self.channels):
            arrival = self.head_arrival_fs(channel, prediction)
            if not self.cases.check(arrival is not None, chip.cycle(), "head word from the source", "none", "Latency", f"ch {channel}"):
                continue
            delay = arrival - chip.edge_fs(prediction.ref_edge - 1)
            words = -((delay - n_rel * core_fs) // core_fs) - 2
            lock_ref = (await chip.read(rm.REG_SKEW_STAT + 4 * channel) >> 16) & 0xFF
            self.log.info(f"ch {channel}: LOCK_REF {lock_ref}, head word {delay / core_fs:.2f} cycles after the reference cycle starts")
            self.cases.check(
                lock_ref in (words * lanes, (words - 1) * lanes),
                chip.cycle(),
                f"{words * lanes} or {(words - 1) * lanes}",
                lock_ref,
                "Skew monitor, Latency",
                f"ch {channel} SKEW_STAT.LOCK_REF",
            )

    def check_segment(self, prediction, last_cycle, aligned_until):
        """Beats of every channel from the head beat of a lock to last_cycle, with ALIGN set up to aligned_until."""
        cases, config, lanes = self.cases, self.config, self.lanes
        # The model numbers the edge that ends a cycle, the monitor the edge that starts it
        release, head = prediction.release_edge - 1, prediction.tvalid_edge - 1
        first_value = (prediction.start_point // lanes) * lanes % 4096
        for channel in range(self.channels):
            where = f"ch {channel}"
            beats = self.monitor.beats[channel]
            early = [cycle for cycle in beats if release <= cycle < head]
            cases.check(not early, early[0] if early else head, f"TVALID from cycle {head}", "earlier beats", "Latency", f"{where} head beat")
            previous = None
            checked = 0
            for cycle in range(head, last_cycle + 1):
                beat = beats.get(cycle)
                if beat is None:
                    cases.check(False, cycle, "a beat every cycle after release", "TVALID low", "Output stream", f"{where} beat")
                    break
                data, user = beat
                values = rm.unpack_lanes(data, lanes, signed_values=False)
                index = user & rm.TUSER_INDEX_MASK
                expected_values = [(values[0] + k) % 4096 for k in range(lanes)]
                if not cases.equal(expected_values, values, cycle, "Ramp test mode", f"{where} ramp lanes"):
                    break
                if cycle <= aligned_until and not cases.equal(1, (user >> 30) & 1, cycle, "Output stream", f"{where} TUSER.ALIGN"):
                    break
                frame_lanes = [k for k in range(lanes) if (index + k) % config.frame == 0]
                sof = (user >> 29) & 1
                expected_user = (1, frame_lanes[0]) if frame_lanes else (0, None)
                got_user = (sof, (user >> rm.TUSER_LANE_LSB) & 0xF if sof else None)
                if not cases.equal(expected_user, got_user, cycle, "Time, frames and indexes", f"{where} (SOF, LANE) at INDEX {index}"):
                    break
                if previous is None:
                    cases.equal(first_value, values[0], cycle, "Ramp test mode", f"{where} head beat lane 0, word {prediction.start_point // lanes} after the restart")
                    cases.equal(prediction.head_index, index, cycle, "Time, frames and indexes", f"{where} head INDEX")
                    cases.equal(1, sof, cycle, "Ingress", f"{where} head SOF")
                else:
                    step = ((values[0] - previous[0]) % 4096, (index - previous[1]) % config.period)
                    if not cases.equal((lanes, lanes), step, cycle, "Between lock events", f"{where} ramp and INDEX step"):
                        break
                previous = (values[0], index)
                checked += 1
            wanted = STREAM_PERIODS * config.period // lanes
            cases.check(checked >= wanted, last_cycle, f"at least {wanted} beats checked", checked, "Between lock events", f"{where} beats")


@cocotb.test(timeout_time=40, timeout_unit="us")
async def test_ramp_through_lock(dut):
    run = RampRun(dut, "test_ramp_through_lock", seed_of(1))
    await run.start()
    chip, cases = run.chip, run.cases
    limit = run.config.edges_n + run.config.ref_periods + 6
    counts = []
    for lock in range(LOCKS):
        prediction = await run.wait_prediction(lock + 1, limit)
        if not cases.check(prediction is not None, chip.cycle(), f"divider restart {lock + 1}", "none", "Divider reset handshake"):
            break

        # LOCK_COUNT cleared in the cycle of the second entry into LOCKED
        if lock == 1:
            entry = prediction.release_edge
            await chip.at_edge(entry - 1)
            response = await chip.apb.write(rm.REG_LOCK_COUNT, 0)
            cases.equal(entry, response.cycle, chip.cycle(), "Collisions", "LOCK_COUNT clear write cycle")

        await run.wait_locked(prediction)
        await chip.cycles(STREAM_PERIODS * run.config.period // run.lanes)
        counts.append(await chip.read(rm.REG_LOCK_COUNT))
        await run.check_lock_ref(prediction)
        last = aligned_until = chip.cycle() - 2
        if lock + 1 < LOCKS:
            relock_fs = int(get_sim_time("fs"))
            await chip.at_edge(chip.cycle() + 1)
            response = await chip.apb.write(rm.REG_CMD, CMD_RELOCK)
            aligned_until = response.cycle
            await run.wait_prediction(lock + 2, limit)
            requests = [reset.request_fs for reset in run.alignment.responder.resets if reset.request_fs > relock_fs]
            last = run.cycle_of(requests[0]) if requests else chip.cycle()
        run.check_segment(prediction, last - 1, aligned_until)

    # Entries into LOCKED, with the clear colliding with the second one
    cases.equal([1, 1, 2][: len(counts)], counts, chip.cycle(), "Register map, Collisions", "LOCK_COUNT after each lock")
    run.alignment.stop()
    cases.finish()
