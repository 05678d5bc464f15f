"""Analog side of rsl_top for calibration runs: ADC words from buffered frames, trim DACs, stream capture."""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from model import analog
from model import bandwidth
from model import rsl_model as rm

TRIM_CENTER = 128
CHUNK_LANES = 4  # lanes packed into one 48-bit integer


class AnalogDrive:
    """Plays ADC words on every channel and answers the trim load buses.

    Each channel is one analog.TiAdc. Words are computed a frame at a time into a buffer and
    presented one per cycle. When trim_ack rises, the codes on trim_code become the model's trims
    and every word not yet presented is computed again. The ADC clocks run at the core rate half a
    cycle after clk, and the stream ports are sampled at the falling edge of clk.
    """

    def __init__(self, env, channels, frame_words=256, ack_delay=6, release_delay=4):
        self.env = env
        self.dut = env.dut
        self.channels = channels
        self.num_ch = env.num_ch
        self.num_lanes = env.num_lanes
        self.frame_words = frame_words
        self.ack_delay = ack_delay  # cycles from trim_load rising to trim_ack rising, None never answers
        self.release_delay = release_delay  # cycles from trim_load falling to trim_ack falling

        # Analog state applied when a buffer is filled
        self.base_skews = [np.array(adc.skews, dtype=float) for adc in channels]
        self.skew_drift = [np.zeros(self.num_lanes) for _ in channels]  # seconds per second

        # Played words: codes and overrange bits per channel, and the packed port values
        self.capacity = 1 << 16
        self.codes = [np.zeros((self.capacity, self.num_lanes), dtype=np.int16) for _ in channels]
        self.ovr = [np.zeros((self.capacity, self.num_lanes), dtype=bool) for _ in channels]
        self.data_words = []
        self.ovr_words = []
        self.filled = 0
        self.next_word = 0

        # Trim bus
        self.trim_bits = 0
        self.trim_loads = []  # dicts: channel, codes, load, ack, drop, release

        # Stream capture
        self.capturing = False
        self.beat_cycles = []
        self.beat_valid = []
        self.beat_data = []
        self.beat_user = []

        self.all_channels = (1 << self.num_ch) - 1

    # Buffers

    def _grow(self, words):
        while words > self.capacity:
            self.capacity *= 2
            for c in range(self.num_ch):
                self.codes[c] = np.resize(self.codes[c], (self.capacity, self.num_lanes))
                self.ovr[c] = np.resize(self.ovr[c], (self.capacity, self.num_lanes))

    def _compute(self, first, count):
        """Codes of words first..first+count-1 of every channel, with the present analog state."""
        self._grow(first + count)
        rate = self.channels[0].sample_rate
        for c, adc in enumerate(self.channels):
            adc.skews = self.base_skews[c] + self.skew_drift[c] * (first * self.num_lanes / rate)
            adc.next_word = first
            codes, over = adc.words(count)
            self.codes[c][first : first + count] = codes
            self.ovr[c][first : first + count] = over

        # Pack the port words, four lanes to an integer
        data = [0] * count
        flags = [0] * count
        for c in range(self.num_ch):
            codes = self.codes[c][first : first + count].astype(np.int64) & 0xFFF
            over = self.ovr[c][first : first + count].astype(np.int64)
            for chunk in range(0, self.num_lanes, CHUNK_LANES):
                lanes = range(chunk, min(chunk + CHUNK_LANES, self.num_lanes))
                packed = sum(codes[:, k] << (12 * (k - chunk)) for k in lanes)
                bits = sum(over[:, k] << (k - chunk) for k in lanes)
                data_shift = 12 * (self.num_lanes * c + chunk)
                ovr_shift = self.num_lanes * c + chunk
                for n, (word, flag) in enumerate(zip(packed.tolist(), bits.tolist())):
                    data[n] |= word << data_shift
                    flags[n] |= flag << ovr_shift
        del self.data_words[first:]
        del self.ovr_words[first:]
        self.data_words += data
        self.ovr_words += flags
        self.filled = first + count

    def recompute(self):
        """Compute every word not yet presented again, after a change of the analog state."""
        first = self.next_word
        count = max(self.filled - first, self.frame_words)
        self._compute(first, count)

    def played(self, channel, first, count):
        """Codes and overrange bits of words first..first+count-1 as they were presented."""
        if first < 0 or first + count > self.next_word:
            raise ValueError(f"words {first}..{first + count - 1} were not presented")
        return self.codes[channel][first : first + count], self.ovr[channel][first : first + count]

    # Start

    async def start(self, adc_reset_cycles=4, core_reset_cycles=8):
        """Clocks, resets and the drive coroutines. Returns once the core reset has ended."""
        env, dut = self.env, self.dut
        clock = Clock(dut.clk, env.period, "ps", impl="gpi")
        clock.start(start_high=False)
        env.clock = clock
        self.clock = clock
        dut.adc_clk.value = 0
        dut.adc_rst_n.value = 0
        dut.adc_valid.value = 0
        dut.m_axis_tready.value = self.all_channels
        await RisingEdge(dut.clk)
        env.origin = int(get_sim_time("ps"))
        self._compute(0, self.frame_words)
        self.tasks = [cocotb.start_soon(self._play(adc_reset_cycles)), cocotb.start_soon(self._trim_dac())]
        await env.reset_core(core_reset_cycles)

    def stop(self):
        """Stop the clock and every coroutine of the drive, so that another run can start."""
        for task in self.tasks:
            if not task.done():
                task.cancel()
        self.clock.stop()

    async def _play(self, adc_reset_cycles):
        dut, env = self.dut, self.env
        rise, fall = RisingEdge(dut.clk), FallingEdge(dut.clk)
        adc_clk, adc_data, adc_ovr, adc_valid = dut.adc_clk, dut.adc_data, dut.adc_ovr, dut.adc_valid
        tvalid, tdata, tuser = dut.m_axis_tvalid, dut.m_axis_tdata, dut.m_axis_tuser
        ones = self.all_channels

        # ADC resets
        for _ in range(adc_reset_cycles):
            await fall
            adc_clk.value = ones
            await rise
            adc_clk.value = 0
        dut.adc_rst_n.value = ones
        adc_valid.value = ones
        valid = True

        cycle = env.cycle()
        flags = None
        while True:
            await fall
            adc_clk.value = ones
            if self.capturing:
                beat = int(tvalid.value)
                if beat:
                    self.beat_cycles.append(cycle)
                    self.beat_valid.append(beat)
                    self.beat_data.append(int(tdata.value))
                    self.beat_user.append(int(tuser.value))

            await rise
            cycle += 1
            adc_clk.value = 0

            # Valid gap
            if self._divider_restart(cycle):
                if valid:
                    adc_valid.value = 0
                    valid = False
                continue
            if not valid:
                adc_valid.value = ones
                valid = True

            n = self.next_word
            if n >= self.filled:
                self._compute(self.filled, self.frame_words)
            adc_data.value = self.data_words[n]
            if self.ovr_words[n] != flags:
                flags = self.ovr_words[n]
                adc_ovr.value = flags
            self.next_word = n + 1

    def _divider_restart(self, cycle):
        """Called before each word. True holds adc_valid low and presents no word in that cycle."""
        return False

    # Trim DACs

    async def _trim_dac(self):
        dut = self.dut
        previous = 0
        while True:
            await dut.trim_load.value_change
            current = int(dut.trim_load.value)
            rising = current & ~previous
            falling = previous & ~current
            previous = current
            cycle = self.env.cycle()
            for c in range(self.num_ch):
                if (rising >> c) & 1:
                    record = {"channel": c, "codes": self._codes_on_bus(c), "load": cycle, "ack": None, "drop": None, "release": None}
                    self.trim_loads.append(record)
                    if self.ack_delay is not None:
                        self.tasks.append(cocotb.start_soon(self._ack(record)))
                if (falling >> c) & 1:
                    record = self._open_load(c)
                    if record is not None:
                        record["drop"] = cycle
                        if record["ack"] is not None:
                            self.tasks.append(cocotb.start_soon(self._release(record)))

    def _codes_on_bus(self, channel):
        value = int(self.dut.trim_code.value)
        return [(value >> (8 * (self.num_lanes * channel + k))) & 0xFF for k in range(self.num_lanes)]

    def _open_load(self, channel):
        for record in reversed(self.trim_loads):
            if record["channel"] == channel:
                return record if record["drop"] is None else None
        return None

    async def _ack(self, record):
        # The 313 ps keep the acknowledge off the clock edges, as an asynchronous input should be
        await Timer(self.ack_delay * self.env.period + 313, "ps")
        if record["drop"] is not None:
            return
        c = record["channel"]
        codes = self._codes_on_bus(c)
        if codes != record["codes"]:
            record["unstable"] = codes
        record["ack"] = self.env.cycle()
        self.channels[c].trims = np.array(codes, dtype=float) - TRIM_CENTER
        self.recompute()
        self.trim_bits |= 1 << c
        self.dut.trim_ack.value = self.trim_bits

    async def _release(self, record):
        await Timer(self.release_delay * self.env.period + 313, "ps")
        self.trim_bits &= ~(1 << record["channel"])
        self.dut.trim_ack.value = self.trim_bits
        record["release"] = self.env.cycle()

    def trim_errors(self):
        """Loads whose codes moved while trim_load was high."""
        return [f"channel {r['channel']} load in cycle {r['load']}: {r['codes']} then {r['unstable']}" for r in self.trim_loads if "unstable" in r]

    def acknowledged(self, channel):
        """Trim loads of a channel that the DAC took, in order."""
        return [record for record in self.trim_loads if record["channel"] == channel and record["ack"] is not None]

    # Stream capture

    def start_capture(self):
        self.beat_cycles, self.beat_valid, self.beat_data, self.beat_user = [], [], [], []
        self.capturing = True

    def stop_capture(self):
        self.capturing = False

    def beats(self, channel):
        """Captured beats of one channel as (cycles, samples[n, L], tuser[n])."""
        lanes, width = self.num_lanes, 2 * self.num_lanes * self.num_ch
        mask = np.array([(v >> channel) & 1 for v in self.beat_valid], dtype=bool)
        cycles = np.array(self.beat_cycles, dtype=np.int64)[mask]
        raw = b"".join(v.to_bytes(width, "little") for v, m in zip(self.beat_data, mask) if m)
        samples = np.frombuffer(raw, dtype="<i2").reshape(-1, self.num_ch, lanes)[:, channel, :].astype(np.int64)
        user = np.array([(u >> (32 * channel)) & 0xFFFFFFFF for u, m in zip(self.beat_user, mask) if m], dtype=np.int64)
        return cycles, samples, user

    def locate(self, channel, samples):
        """Word number of the first of the given beats, found by matching unity-corrected codes."""
        head = np.asarray(samples[:8], dtype=np.int64)
        codes = self.codes[channel][: self.next_word].astype(np.int64)
        for word in np.flatnonzero(np.all(16 * codes == head[0], axis=1)):
            if word + len(head) <= self.next_word and np.array_equal(16 * codes[word : word + len(head)], head):
                return int(word)
        return None


class EnableCounter:
    """Counts the cycles in which any of a set of enable signals is high, from their edges alone.

    A vector counts as high while any of its bits is set.
    """

    def __init__(self, env, handles):
        self.env = env
        self.handles = handles
        self.intervals = [[] for _ in handles]
        self.opened = [None] * len(handles)

    def start(self):
        for index, handle in enumerate(self.handles):
            if int(handle.value):
                self.opened[index] = self._edge_cycle()
            cocotb.start_soon(self._watch(index, handle))

    def _edge_cycle(self):
        # A flop output changes just after the rising edge of its cycle
        return (int(get_sim_time("ps")) - self.env.origin + self.env.period // 2) // self.env.period

    async def _watch(self, index, handle):
        while True:
            await handle.value_change
            high = bool(int(handle.value))
            cycle = self._edge_cycle()
            if high and self.opened[index] is None:
                self.opened[index] = cycle
            elif not high and self.opened[index] is not None:
                self.intervals[index].append((self.opened[index], cycle))
                self.opened[index] = None

    def high_cycles(self, first, last, which=None):
        """Cycles in first..last-1 with any selected enable high."""
        spans = []
        for index in which if which is not None else range(len(self.handles)):
            spans += self.intervals[index]
            if self.opened[index] is not None:
                spans.append((self.opened[index], last))
        total, reach = 0, first
        for begin, end in sorted(spans):
            begin, end = max(begin, reach), min(end, last)
            if end > begin:
                total += end - begin
                reach = end
        return total

    def rises(self, index, first, last):
        return [begin for begin, _ in self.intervals[index] if first <= begin < last]


def resolve(dut, path):
    """Handle of a hierarchical name below the top, as "u_cal[0].stats.enable"."""
    handle = dut
    for part in path.split("."):
        name, _, index = part.partition("[")
        handle = getattr(handle, name)
        if index:
            handle = handle[int(index.rstrip("]"))]
    return handle


def tone_channels(
    num_ch, num_lanes, frequency, seed, amplitude=1825.0, noise=0.5, offset_range=32.0, gain_range=0.02, skew_range=2e-12, bandwidths=None
):
    """Per-channel TiAdc models with random offsets, gains and skews drawn from one seed.

    bandwidths, when given, holds each channel's front-end bandwidths B_k in Hz. The default of none
    leaves the codes as they were before the front end existed.
    """
    rng = np.random.default_rng(seed)
    rate = 575e6 * num_lanes
    channels = []
    for c in range(num_ch):
        channels.append(
            analog.TiAdc(
                num_lanes,
                rate,
                [analog.Tone(amplitude, frequency, 0.3 + c)],
                offsets=rng.uniform(-offset_range, offset_range, num_lanes),
                gains=1 + rng.uniform(-gain_range, gain_range, num_lanes),
                skews=rng.uniform(-skew_range, skew_range, num_lanes),
                noise=noise,
                seed=seed * 10 + c,
                bandwidths=None if bandwidths is None else bandwidths[c],
            )
        )
    return channels


def front_ends(num_ch, num_lanes, pattern, seed=1, corner=bandwidth.TARGET_CORNER):
    """Front-end bandwidths of every channel, in Hz, as the bandwidth study draws them.

    pattern is "alternating" (odd sub-ADCs wide) or "random", uniform in +-mismatch on the seed
    10 * seed + c for channel c.
    """
    rate = 575e6 * num_lanes
    return [bandwidth.bandwidth_pattern(pattern, num_lanes, rate, corner, seed * 10 + c) for c in range(num_ch)]


def multi_tone_channels(num_ch, num_lanes, fractions, seed, peak=bandwidth.PEAK, **kwargs):
    """tone_channels with equal tones at the given fractions of the rate, adding up to the peak.

    The starting errors are drawn exactly as for one tone on the same seed.
    """
    rate = 575e6 * num_lanes
    amplitude = peak / len(fractions)
    channels = tone_channels(num_ch, num_lanes, fractions[0] * rate, seed, amplitude=amplitude, **kwargs)
    for c, adc in enumerate(channels):
        adc.tones = [analog.Tone(amplitude, f * rate, 0.3 + c + 0.7 * index) for index, f in enumerate(fractions)]
    return channels


def cal_addr(group, offset):
    return rm.REG_CAL + rm.CAL_STRIDE * group + offset


# Calibration registers of a group
CAL_CTRL = 0x00
CAL_REVERSALS = 0x10
CAL_TRIM_CTRL = 0x20
CAL_STATUS = 0x24
CAL_WINDOWS = 0x28
CAL_GEAR_TAP = 0x2C
CAL_TAP_CTRL = 0x30

CTRL_ENABLE = 1 << 0
CTRL_HOLD = 1 << 1
CTRL_OFFSET_EN = 1 << 16
CTRL_GAIN_EN = 1 << 17
CTRL_SKEW_EN = 1 << 18
CTRL_QUANTITIES = CTRL_OFFSET_EN | CTRL_GAIN_EN | CTRL_SKEW_EN
CTRL_TAP_EN = 1 << 19
STATE_ACQUIRE = 1
STATE_TRACK = 2
STATE_HOLD = 3

# CAL_IRQ_STATUS bits of a group, at 8g + i
CAL_IRQ_TRIM_RANGE = 3
CAL_IRQ_TAP_RANGE = 5


def cal_ctrl(enable=True, hold=False, window_log2=10, track_interval=16, quantities=CTRL_QUANTITIES, tap=False):
    bits = (CTRL_ENABLE if enable else 0) | (CTRL_HOLD if hold else 0) | (CTRL_TAP_EN if tap else 0)
    return bits | ((window_log2 - 10) << 4) | (track_interval << 8) | quantities


def tap_ctrl(clamp=512, spread=16):
    return (clamp & 0x7FF) | ((spread & 0xFF) << 16)


def cal_status_fields(word):
    return {
        "state": word & 3,
        "gear_offset": (word >> 2) & 3,
        "gear_gain": (word >> 4) & 3,
        "gear_skew": (word >> 6) & 3,
        "frozen": (word >> 8) & 1,
        "freeze_reason": (word >> 9) & 7,
        "converged": (word >> 12) & 1,
        "gear_tap": (word >> 22) & 3,
    }


class CalBench:
    """Free-running rsl_top with one tone per channel, driven through a calibration run."""

    def __init__(self, env, drive, group=0):
        self.env = env
        self.drive = drive
        self.group = group
        self.channels = [2 * group, 2 * group + 1]
        self.snapshots = []  # (windows, coefficient reads, trim reads), each read with its cycle
        self.polls = []  # (cycle, CAL_WINDOWS)
        self.windows = 0
        self.windows_cycle = None
        self.log = env.dut._log

    def addr(self, offset):
        return cal_addr(self.group, offset)

    async def wait_stream(self, limit=400):
        """Wait until every channel of the group has TVALID high."""
        for _ in range(limit // 8):
            await self.env.cycles(8)
            valid = int(self.env.dut.m_axis_tvalid.value)
            if all((valid >> c) & 1 for c in self.channels):
                return
        raise AssertionError(f"no TVALID on channels {self.channels} within {limit} cycles of reset")

    async def commit(self, ctrl):
        """Write CAL_CTRL and commit it, returning once the copy cycle has passed."""
        await self.env.write(self.addr(CAL_CTRL), ctrl)
        boundary = await self.env.commit()
        await self.env.until(boundary + 2)
        return boundary

    async def status(self):
        return cal_status_fields(await self.env.read(self.addr(CAL_STATUS)))

    async def snapshot(self):
        """COEF_ACTIVE and TRIM_ACTIVE of the group's channels, with the cycle of each read."""
        env, lanes = self.env, self.env.num_lanes
        coefs, trims = {}, {}
        for c in self.channels:
            for k in range(lanes):
                cycle = env.cycle()
                coefs[c, k] = (cycle, rm.coef_fields(await env.read(rm.coef_addr(rm.REG_COEF_ACTIVE, c, k))))
        for c in self.channels:
            for k in range(lanes):
                cycle = env.cycle()
                trims[c, k] = (cycle, (await env.read(rm.coef_addr(rm.REG_TRIM_ACTIVE, c, k))) & 0xFF)
        return coefs, trims

    async def run_windows(self, count, poll=256, stall_limit=40000, cycle_limit=None, on_window=None, snapshots=False):
        """Poll CAL_WINDOWS until it reaches count. Fails when no window completes for stall_limit cycles."""
        env = self.env
        start = env.cycle()
        last_change = start
        while self.windows < count:
            await env.cycles(poll)
            now = env.cycle()
            value = await env.read(self.addr(CAL_WINDOWS))
            self.polls.append((now, value))
            if value != self.windows:
                self.windows, last_change = value, now
                if on_window is not None:
                    await on_window(value)
                if snapshots:
                    self.snapshots.append((value, *(await self.snapshot())))
            elif now - last_change > stall_limit:
                state = await self.status()
                raise AssertionError(
                    f"CAL_WINDOWS stayed at {self.windows} for {now - last_change} cycles (wanted {count}); CAL_STATUS {state}"
                )
            if cycle_limit is not None and now - start > cycle_limit:
                raise AssertionError(f"watchdog: {self.windows} of {count} windows after {now - start} cycles")
        self.windows_cycle = env.cycle()
        return self.windows

    async def capture(self, beats):
        """Capture the given number of beats on every channel and return the samples per channel."""
        drive = self.drive
        drive.start_capture()
        await self.env.cycles(beats + 8)
        drive.stop_capture()
        result = {}
        for c in self.channels:
            cycles, samples, _ = drive.beats(c)
            if len(cycles) < beats or np.any(np.diff(cycles[:beats]) != 1):
                raise AssertionError(f"channel {c}: {len(cycles)} beats captured, or a gap among them, for {beats} wanted")
            result[c] = samples[:beats].reshape(-1)
        return result
