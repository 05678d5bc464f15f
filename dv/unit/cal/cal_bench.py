"""Testbench side of the sequencer and qualifier: analog stimulus, result bank, and checks against the reference model."""

import dataclasses
import sys
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "bandwidth"))

import analog  # noqa: E402
import bw_rule_model  # noqa: E402
import cal_model  # noqa: E402
import cal_tap_model  # noqa: E402

OFFSET_W = 10
GAIN_W = 16
TRIM_W = 8
TAP_W = 12
RESULT_W = 54
UPDATE_BUDGET = 496
RULE_BUDGET = 1024
SETTLE_CYCLES = 256
TRIM_DELAY = 20

QUANTITY = {"sum": 0, "sq": 1, "adj": 2, "dsq": 3, "ssq": 4, "ps": 5, "ovr": 6, "alt": 7}
KINDS = (cal_model.QUAL, cal_model.SQUARES, cal_model.ADJACENT, cal_model.BANDWIDTH)

# cal_cfg_t fields, most significant first
CFG_FIELDS = (
    ("enable", 1),
    ("hold", 1),
    ("window_log2_m10", 4),
    ("track_interval", 8),
    ("offset_en", 1),
    ("gain_en", 1),
    ("skew_en", 1),
    ("tap_en", 1),
    ("gear_offset", 32),
    ("gear_gain", 32),
    ("gear_skew", 32),
    ("reversals_shift", 8),
    ("reversals_converge", 8),
    ("skew_average", 4),
    ("qual_ovr_thresh", 16),
    ("qual_power_thresh", 32),
    ("qual_tone_c", 16),
    ("trim_center", 8),
    ("trim_min", 8),
    ("trim_max", 8),
    ("trim_ack_timeout", 8),
    ("gear_tap", 32),
    ("tap_clamp", 11),
    ("tap_spread", 8),
)

STATUS_FIELDS = (
    ("state", 2),
    ("gear_offset", 2),
    ("gear_gain", 2),
    ("gear_skew", 2),
    ("frozen", 1),
    ("freeze_reason", 3),
    ("converged", 1),
    ("set_track", 2),
    ("set_running", 2),
    ("set_late", 2),
    ("gear_tap", 2),
    ("windows", 32),
)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, count, width, signed=False):
    values = []
    for index in range(count):
        value = (word >> (index * width)) & ((1 << width) - 1)
        if signed and value >> (width - 1):
            value -= 1 << width
        values.append(value)
    return values


def gear_word(steps):
    return pack(steps, 8)


def pack_config(config, enable=True, hold=False, log2_field=None):
    values = {
        "enable": int(enable),
        "hold": int(hold),
        "window_log2_m10": config.log2n - 10 if log2_field is None else log2_field,
        "track_interval": config.track_interval,
        "offset_en": int(config.offset_en),
        "gain_en": int(config.gain_en),
        "skew_en": int(config.skew_en),
        "gear_offset": gear_word(config.gear_offset),
        "gear_gain": gear_word(config.gear_gain),
        "gear_skew": gear_word(config.gear_skew),
        "reversals_shift": config.rev_shift,
        "reversals_converge": config.rev_converge,
        "skew_average": config.skew_average,
        "qual_ovr_thresh": config.qual_ovr,
        "qual_power_thresh": config.qual_power,
        "qual_tone_c": config.qual_tone_c,
        "trim_center": config.trim_center,
        "trim_min": config.trim_min,
        "trim_max": config.trim_max,
        "trim_ack_timeout": 16,
        "tap_en": int(config.tap_en),
        "gear_tap": gear_word(config.gear_tap),
        "tap_clamp": config.tap_clamp,
        "tap_spread": config.tap_spread,
    }
    word = 0
    for name, width in CFG_FIELDS:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def unpack_status(word):
    fields = {}
    for name, width in reversed(STATUS_FIELDS):
        fields[name] = word & ((1 << width) - 1)
        word >>= width
    return fields


class Source:
    """Analog input of one reference set in sample order, one TI-ADC of Lr sub-ADCs."""

    def __init__(self, lanes, frequency, amplitude=1825.0, seed=1, noise=0.5):
        rng = np.random.default_rng(seed)
        self.lanes = lanes
        self.adc = analog.TiAdc(
            lanes,
            1.0,
            [analog.Tone(amplitude, frequency, rng.uniform(0, 2 * np.pi))],
            offsets=rng.uniform(-32, 32, lanes),
            gains=1 + rng.uniform(-0.02, 0.02, lanes),
            skews=rng.uniform(-0.002, 0.002, lanes),
            noise=noise,
            seed=seed,
        )
        # The sample period is 1 here, so a trim code of 25 fs becomes its share of a 2.3 GS/s period
        self.trim_scale = analog.TRIM_STEP * 2.3e9
        self.word = 0
        self.overrange = 0

    def window(self, ref, log2n, kind, center, lag=0):
        count = 1 << log2n
        # A bandwidth window reads lag samples past its end, up to three words on four lanes
        words = count + 1 + (lag // self.lanes if kind == cal_model.BANDWIDTH else 0)
        self.adc.trims = (np.array(ref.trim, dtype=float) - center) * self.trim_scale / analog.TRIM_STEP
        self.adc.next_word = self.word
        codes, over = self.adc.words(words)
        self.word += words
        y = cal_model.correct(codes.reshape(-1), np.tile(ref.offset, words), np.tile(ref.gain, words))
        over = over.reshape(-1).astype(np.int64)
        if self.overrange:
            over[: self.overrange] = 1
        return cal_model.window_stats(y, over, 0, log2n, self.lanes, kind, lag)


class Bench:
    def __init__(self, dut, pair=False, config=None, frequency=0.1234, seed=1):
        self.dut = dut
        self.lanes = int(dut.NUM_LANES.value)
        self.pair = pair
        self.config = config or cal_model.CalConfig()
        self.rng = np.random.default_rng(seed)
        # Taps use a stream of their own and leave the rest of the stimulus as the seed gives it
        self.tap_rng = np.random.default_rng([seed, TAP_W])
        self.set_lanes = 2 * self.lanes if pair else self.lanes
        self.set_count = 1 if pair else 2
        self.sources = [
            Source(self.set_lanes, frequency + 0.003 * s, seed=seed * 10 + s) for s in range(self.set_count)
        ]
        self.model = None
        self.enabled = False
        self.hold = False
        self.busy_max = 0
        self.busy_by_kind = {}
        self.trim_time = None
        self.windows = 0
        self.events = []
        self.changes = {}
        self.log2_field = None
        self.collecting = False

        # Rule engine played by the bench. By default every product-lag window from the 11th on
        # steps on signs drawn from a stream of its own.
        self.rule_rng = np.random.default_rng([seed, 5])
        self.rule_cycles = 40
        self.rule_starts = []
        self.rule_clears = 0
        self.rule_errors = []
        self.rule_reads = 0
        self.decide = self.random_steps
        self.bank = {}

        # With the real rule engine the bit-exact rule of each set gives the expected steps, and the
        # adjacent and bandwidth windows carry the products of a multi-tone spectrum
        self.real_rule = int(dut.REAL_RULE.value) == 1
        self.spectra = None
        if self.real_rule:
            spectrum_rng = np.random.default_rng([seed, 7])
            tones = bw_rule_model.random_tones(spectrum_rng, self.lanes, count=5)
            self.spectra = [bw_rule_model.Spectrum(self.lanes, tones, spectrum_rng) for _ in range(self.set_count)]
            self.decide = None

    def random_steps(self, index, lag, taps, window=None):
        model = self.model
        if lag not in range(2, 5 if self.lanes == 4 else 4) or model.bandwidth_windows < 10:
            return None
        return [int(v) for v in self.rule_rng.integers(-1, 2, len(taps))]
    def change_config(self, **changes):
        """Register changes that take effect from the next window on."""
        self.changes.update(changes)

    # Mapping between reference-set members and channel lanes

    def member_place(self, s, k):
        if self.pair:
            return k & 1, k >> 1
        return s, k

    def channel_arrays(self, values_per_set):
        arrays = [[0] * self.lanes for _ in range(2)]
        for s, values in enumerate(values_per_set):
            for k, value in enumerate(values):
                ch, lane = self.member_place(s, k)
                arrays[ch][lane] = value
        return arrays

    def set_arrays(self, arrays):
        sets = []
        for s in range(self.set_count):
            members = []
            for k in range(self.set_lanes):
                ch, lane = self.member_place(s, k)
                members.append(arrays[ch][lane])
            sets.append(members)
        return sets

    # Setup

    async def start(self, offsets=None, gains=None, trims=None):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await self.restart(offsets, gains, trims)

    async def begin(self, running):
        """Start a fresh bench, or reset and restart one whose clock an earlier bench left running."""
        if running:
            self.dut.rst_n.value = 0
            await ClockCycles(self.dut.clk, 3)
            await self.restart()
        else:
            await self.start()

    async def restart(self, offsets=None, gains=None, trims=None):
        """Reset, then preset the corrections and trims to random or given values."""
        dut = self.dut
        lanes = self.lanes
        if offsets is None:
            offsets = [[int(v) for v in self.rng.integers(-40, 40, lanes)] for _ in range(2)]
        if gains is None:
            gains = [[int(v) for v in self.rng.integers(16000, 16800, lanes)] for _ in range(2)]
        if trims is None:
            trims = [[int(v) for v in self.rng.integers(120, 136, lanes)] for _ in range(2)]
        self.initial = (offsets, gains, trims)
        # The loops leave the taps alone, so every offer carries the taps loaded with the coefficients
        self.taps = [[int(v) for v in self.tap_rng.integers(-2048, 2048, lanes)] for _ in range(2)]
        self.loaded_taps = self.taps
        dut.rst_n.value = 0
        dut.cal_cfg.value = pack_config(self.config, enable=False)
        dut.pair_mode.value = int(self.pair)
        dut.bank_write.value = 0
        dut.bank_address.value = 0
        dut.bank_data.value = 0
        dut.drift.value = 0
        dut.stats_busy.value = 0
        dut.stats_started.value = 0
        dut.stats_done.value = 0
        dut.stats_discarded.value = 0
        dut.rule_busy.value = 0
        dut.rule_done.value = 0
        dut.rule_step_valid.value = 0
        dut.rule_step.value = 0
        dut.rule_read_en.value = 0
        dut.rule_read_subadc.value = 0
        dut.rule_read_quantity.value = 0
        dut.preset.value = 0
        dut.commit_applied.value = 0
        dut.manual_offer.value = 0
        dut.ch_running.value = 3
        dut.preset_offset.value = pack([v for row in offsets for v in row], OFFSET_W)
        dut.preset_gain.value = pack([v for row in gains for v in row], GAIN_W)
        dut.preset_trim.value = pack([v for row in trims for v in row], TRIM_W)
        dut.preset_tap.value = pack([v for row in self.taps for v in row], TAP_W)
        dut.tap_load.value = 0
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        dut.preset.value = 1
        await RisingEdge(dut.clk)
        dut.preset.value = 0
        await RisingEdge(dut.clk)
        if not self.collecting:
            self.collecting = True
            cocotb.start_soon(self._collect_events())
            if not self.real_rule:
                cocotb.start_soon(self._rule_engine())

    async def _rule_engine(self):
        """Answers each rule start after rule_cycles busy cycles, reading the set's SQ_k through the
        sequencer's result port on the way, with the run that the model queued for it."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.rule_clear.value):
                self.rule_clears += 1
            if not int(dut.rule_start.value):
                continue
            index = int(dut.rule_set.value)
            lag = int(dut.rule_lag.value)
            taps = unpack(int(dut.rule_taps.value), self.lanes, TAP_W, signed=True)
            spread = int(dut.rule_spread.value)
            self.rule_starts.append((index, lag, taps))
            expected = self.model.runs.pop(0) if self.model is not None and self.model.runs else None
            signs = None
            if expected is None:
                self.rule_errors.append(f"window {self.windows}: rule started for set {index} lag {lag} with no run queued")
            else:
                signs = expected[3]
                if (index, lag, taps) != tuple(expected[:3]):
                    self.rule_errors.append(f"window {self.windows}: rule started with set {index} lag {lag} taps {taps}, model {expected[:3]}")
                if spread != self.config.tap_spread:
                    self.rule_errors.append(f"window {self.windows}: spread {spread}, register {self.config.tap_spread}")
            dut.rule_busy.value = 1
            cycles = 1
            for k in range(min(self.lanes, self.rule_cycles // 2)):
                address = (index * self.lanes + k) * 8 + QUANTITY["sq"]
                dut.rule_read_en.value = 1
                dut.rule_read_subadc.value = address >> 3
                dut.rule_read_quantity.value = QUANTITY["sq"]
                await RisingEdge(dut.clk)
                dut.rule_read_en.value = 0
                await FallingEdge(dut.clk)
                value = int(dut.rule_read_data.value) & ((1 << RESULT_W) - 1)
                if address in self.bank and value != self.bank[address]:
                    self.rule_errors.append(f"window {self.windows}: rule read {value:#x} at {address}, bank {self.bank[address]:#x}")
                self.rule_reads += 1
                cycles += 1
            await ClockCycles(dut.clk, max(self.rule_cycles - cycles, 1))
            dut.rule_done.value = 1
            dut.rule_busy.value = 0
            dut.rule_step_valid.value = int(signs is not None)
            dut.rule_step.value = pack(signs or [0] * self.lanes, 2)
            await RisingEdge(dut.clk)
            dut.rule_done.value = 0
            dut.rule_step_valid.value = 0

    async def _collect_events(self):
        while True:
            await RisingEdge(self.dut.clk)
            value = int(self.dut.evt_cal.value)
            if value:
                self.events.append(value)

    def drive_config(self):
        self.dut.cal_cfg.value = pack_config(self.config, enable=self.enabled, hold=self.hold, log2_field=self.log2_field)

    async def enable(self):
        offsets, gains, trims = self.initial
        if self.model is None:
            # With the real rule engine the model's bit-exact rule gives the steps
            decide = None if self.real_rule else lambda index, lag, taps, window: self.decide(index, lag, taps, window)
            self.model = cal_tap_model.BenchSequencer(
                dataclasses.replace(self.config),
                self.set_lanes,
                decide=decide,
                sets=self.set_count,
                pair=self.pair,
                offsets=self.set_arrays(offsets),
                gains=self.set_arrays(gains),
                trims=self.set_arrays(trims),
            )
        # The loops load the committed manual taps with the coefficients
        self.loaded_taps = self.taps
        self.model.enable(taps=self.set_arrays(self.loaded_taps))
        self.enabled = True
        self.drive_config()
        await RisingEdge(self.dut.clk)

    async def set_hold(self, hold):
        self.hold = hold
        self.drive_config()
        if hold:
            self.model.hold()
        else:
            self.model.release()
        await RisingEdge(self.dut.clk)

    async def disable(self):
        self.enabled = False
        self.drive_config()
        self.model.disable()
        await RisingEdge(self.dut.clk)

    # Windows

    def request_limit(self):
        # Longest wait the spec allows before a request: the tracking gap plus trim settling
        interval = max(self.config.track_interval, 16)
        extra = 1536 if self.config.tap_en and not self.pair else 512
        return (interval - 1) * ((1 << self.config.log2n) + extra) + 4096

    async def wait_request(self, limit=None):
        dut = self.dut
        limit = self.request_limit() if limit is None else limit
        if not int(dut.request.value):
            for _ in range(limit // 1000):
                trigger = await cocotb.triggers.First(RisingEdge(dut.request), ClockCycles(dut.clk, 1000))
                if trigger is not None and int(dut.request.value):
                    break
            await Timer(1, unit="ns")
        assert int(dut.request.value), "no window request"
        if self.trim_time is not None:
            cycles = (cocotb.utils.get_sim_time(unit="ns") - self.trim_time) / 10
            assert cycles >= SETTLE_CYCLES + TRIM_DELAY - 2, f"window requested {cycles} cycles after a trim load"
            self.trim_time = None

    def make_stats(self, kind):
        log2n = self.config.log2n
        lag = self.model.next_lag() if kind == cal_model.BANDWIDTH else 0
        stats = [
            self.sources[s].window(self.model.sets[s], log2n, kind, self.config.trim_center, lag)
            if self.model.running[s]
            else None
            for s in range(self.set_count)
        ]
        # With the real rule engine both product windows carry a multi-tone spectrum's products
        if self.spectra and kind in (cal_model.ADJACENT, cal_model.BANDWIDTH):
            lag = max(lag, 1)
            for s, window in enumerate(stats):
                if window is not None:
                    window.square, window.product = self.spectra[s].stats(lag)
        return stats

    async def write_bank(self, stats):
        dut = self.dut
        mask = (1 << RESULT_W) - 1
        for s, window in enumerate(stats):
            if window is None:
                continue
            for k in range(self.set_lanes):
                ch, lane = self.member_place(s, k)
                index = ch * self.lanes + lane
                entries = [("ovr", window.ovr[k])]
                if window.kind == cal_model.QUAL:
                    entries += [("dsq", window.diff_sq[k]), ("ssq", window.sum_sq[k]), ("ps", window.pair_sum[k])]
                else:
                    product = "sq" if window.kind == cal_model.SQUARES else "adj"
                    entries += [("sum", window.total[k]), (product, window.product[k])]
                    if window.kind == cal_model.SQUARES:
                        entries.append(("alt", window.alternating[k]))
                    else:
                        # The engine's SQ accumulator holds the adjacent window's own squares
                        entries.append(("sq", window.square[k]))
                for name, value in entries:
                    dut.bank_write.value = 1
                    dut.bank_address.value = index * 8 + QUANTITY[name]
                    dut.bank_data.value = int(value) & mask
                    self.bank[index * 8 + QUANTITY[name]] = int(value) & mask
                    await RisingEdge(dut.clk)
        dut.bank_write.value = 0

        # The engine's drift unit judges each set of a squares window on its own
        if any(window is not None and window.kind == cal_model.SQUARES for window in stats):
            flags = 0
            for s, window in enumerate(stats):
                if window is not None and cal_model.drift_content(window, self.set_lanes):
                    flags |= 1 << s
            dut.drift.value = flags

    async def pulse(self, signal, cycles=1):
        signal.value = 1
        await ClockCycles(self.dut.clk, cycles)
        signal.value = 0

    async def window(self, stats=None, discard=False):
        """Plays one window and checks the sequencer's reaction against the model."""
        dut = self.dut
        model = self.model
        await self.wait_request()
        # The budget follows the TAP_EN that this window started with, not a change made during it
        rule_allowed = self.config.tap_en and not self.pair
        kind = KINDS[int(dut.kind.value)]
        assert kind == model.next_kind(), f"window {self.windows}: kind {kind}, model {model.next_kind()}"
        if kind == cal_model.BANDWIDTH:
            assert int(dut.lag.value) == model.next_lag(), f"window {self.windows}: lag {int(dut.lag.value)}, model {model.next_lag()}"
        assert int(dut.window_log2_m10.value) == self.config.log2n - 10
        assert int(dut.stats_pair_mode.value) == int(self.pair)
        if stats is None:
            stats = self.make_stats(kind)
        await self.write_bank(stats)
        await self.pulse(dut.stats_started)
        changes, self.changes = self.changes, {}
        for name, value in changes.items():
            setattr(self.config, name, value)
        self.drive_config()
        await ClockCycles(dut.clk, 3)
        if discard:
            # Every taking set drops out, so each loses its verdict and squares window
            await self.pulse(dut.stats_discarded)
            for index in range(len(model.sets)):
                model.drop(index)
            for name, value in changes.items():
                setattr(self.model.config, name, value)
            return None

        offers_before = unpack(int(dut.offer_count.value), 2, 16)
        trims_before = int(dut.trim_update_count.value)
        coefs_before = (
            self.channel_arrays([r.offset for r in model.sets]),
            self.channel_arrays([r.gain for r in model.sets]),
            self.channel_arrays([r.tap for r in model.sets]),
        )
        self.events = []
        await self.pulse(dut.stats_done)
        result = model.step(stats)
        for name, value in changes.items():
            setattr(model.config, name, value)
        await cocotb.triggers.First(RisingEdge(dut.evt_window), ClockCycles(dut.clk, 4096))
        assert int(dut.evt_window.value), "no window event within 4096 cycles of the results"
        await ClockCycles(dut.clk, 2)
        self.windows += 1

        busy = int(dut.busy_cycles.value)
        self.busy_max = max(self.busy_max, busy)
        self.busy_by_kind[kind] = max(self.busy_by_kind.get(kind, 0), busy)
        budget = UPDATE_BUDGET + (RULE_BUDGET if rule_allowed else 0)
        assert busy <= budget, f"update enable high for {busy} cycles"
        assert not self.rule_errors, "; ".join(self.rule_errors)
        if self.real_rule:
            model.runs.clear()
        assert not model.runs, f"window {self.windows}: rule runs {model.runs} not started"

        # Events and status
        events = 0
        for value in self.events:
            events |= value
        expected = 0
        watched = (cal_model.IRQ_CONVERGED, cal_model.IRQ_FREEZE_ON, cal_model.IRQ_FREEZE_OFF, cal_model.IRQ_TAP_RANGE)
        for bit in watched:
            if bit in result.events:
                expected |= 1 << bit
        mask = sum(1 << bit for bit in watched)
        assert events & mask == expected, f"window {self.windows}: events {events:#x}, model {expected:#x}"
        self.check_status()

        # Offers
        offsets = self.channel_arrays([r.offset for r in model.sets])
        gains = self.channel_arrays([r.gain for r in model.sets])
        taps = self.channel_arrays([r.tap for r in model.sets])
        offers = unpack(int(dut.offer_count.value), 2, 16)
        offered_offset = unpack(int(dut.offered_offset.value), 2 * self.lanes, OFFSET_W, signed=True)
        offered_gain = unpack(int(dut.offered_gain.value), 2 * self.lanes, GAIN_W)
        offered_tap = unpack(int(dut.offered_tap.value), 2 * self.lanes, TAP_W, signed=True)
        for ch in range(2):
            changed = offsets[ch] != coefs_before[0][ch] or gains[ch] != coefs_before[1][ch] or taps[ch] != coefs_before[2][ch]
            assert offers[ch] - offers_before[ch] == int(changed), (
                f"window {self.windows}: channel {ch} offers {offers[ch] - offers_before[ch]}, model change {changed}"
            )
            if changed:
                assert offered_offset[ch * self.lanes : (ch + 1) * self.lanes] == offsets[ch], (
                    f"window {self.windows}: channel {ch} offsets {offered_offset[ch * self.lanes:(ch + 1) * self.lanes]}, model {offsets[ch]}"
                )
                assert offered_gain[ch * self.lanes : (ch + 1) * self.lanes] == gains[ch], (
                    f"window {self.windows}: channel {ch} gains {offered_gain[ch * self.lanes:(ch + 1) * self.lanes]}, model {gains[ch]}"
                )
                assert offered_tap[ch * self.lanes : (ch + 1) * self.lanes] == taps[ch], (
                    f"window {self.windows}: channel {ch} taps {offered_tap[ch * self.lanes:(ch + 1) * self.lanes]}, model {taps[ch]}"
                )

        # Trim moves
        if any(result.trims_changed):
            for _ in range(200):
                if int(dut.trim_update_count.value) != trims_before:
                    break
                await RisingEdge(dut.clk)
            self.trim_time = cocotb.utils.get_sim_time(unit="ns")
            await ClockCycles(dut.clk, 2)
        self.check_trims()
        return result

    def check_status(self):
        status = unpack_status(int(self.dut.cal_status.value))
        expected = self.model.status()
        for name in ("state", "gear_offset", "gear_gain", "gear_skew", "gear_tap", "frozen", "freeze_reason", "converged", "set_track", "set_running", "set_late"):
            assert status[name] == expected[name], f"window {self.windows}: status {name} {status[name]}, model {expected[name]}"

    def check_trims(self):
        codes = unpack(int(self.dut.trim_code.value), 2 * self.lanes, TRIM_W)
        expected = self.channel_arrays([r.trim for r in self.model.sets])
        for ch in range(2):
            assert codes[ch * self.lanes : (ch + 1) * self.lanes] == expected[ch], (
                f"window {self.windows}: channel {ch} trims {codes[ch * self.lanes:(ch + 1) * self.lanes]}, model {expected[ch]}"
            )
