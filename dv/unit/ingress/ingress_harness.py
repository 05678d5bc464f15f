"""Drivers and monitors for the ingress unit testbench."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from ingress_model import Beat, IngressModel, frame_and_period

CORE_PERIOD = 1740
SAMPLE_BITS = 12


class Harness:
    def __init__(self, dut, seed, frame_len=None, mframe_len=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lanes = len(dut.beat_ovr)
        self.lane_bits = self.lanes.bit_length() - 1
        default_frame, default_period = frame_and_period(self.lanes)
        self.frame_len = frame_len or default_frame
        self.mframe_len = mframe_len or default_period
        self.model = IngressModel(self.lanes, self.frame_len, self.mframe_len)

        # ADC side: period and valid pattern per ADC cycle, changeable on the fly
        self.adc_period = CORE_PERIOD
        self.phase_shift = 0  # added once to the next ADC period
        self.period_fn = None
        self.valid_fn = None
        self.adc_cycle = 0
        self.sampled = []  # (adc cycle, edge time in ps, valid, samples, ovr) for every sampling edge
        self.valid_words = []  # (samples, ovr) of every valid word, in order
        self.valid_time = []  # edge time of each valid word
        self.word_number = {}
        self.next_word = (0, (0,) * self.lanes, (0,) * self.lanes)

        # Core side records
        self.core_cycle = 0
        self.beats = []  # (core cycle, Beat)
        self.events = {name: [] for name in ("slip", "overflow", "underflow", "lost", "drift")}
        self.mark_pops = []  # (core cycle, occupancy in samples)
        self.occupancy = []  # (core cycle, words, time of the falling edge in ps)
        self.releases = []  # core cycles in which release_pulse was high

    # Set-up

    async def start(self, phase_ps=None, reset_cycles=6):
        dut = self.dut
        for name, value in (
            ("rst_n", 0), ("adc_rst_n", 0), ("adc_valid", 0), ("adc_data", 0), ("adc_ovr", 0),
            ("ramp_en", 0), ("frame_len_m1", self.frame_len - 1), ("mframe_len_m1", self.mframe_len - 1),
            ("ch_enable", 1), ("align_mode", 0), ("flush", 0), ("restart_arm", 0), ("start_point", 0),
            ("start_valid", 0), ("release_pulse", 0), ("aligned", 0), ("lock_event", 0),
            ("window_frames", 4), ("drift_max", 255), ("occ_low", 0), ("occ_high", 255),
        ):
            getattr(dut, name).value = value
        dut.adc_clk.value = 0
        Clock(dut.clk, CORE_PERIOD, unit="ps").start()
        phase = self.rng.randrange(0, CORE_PERIOD, 2) if phase_ps is None else phase_ps
        self.phase_ps = phase
        await Timer(phase + 2, unit="ps")
        cocotb.start_soon(self._adc_clock())
        cocotb.start_soon(self._core_monitor())
        await self.core_cycles(reset_cycles)
        dut.rst_n.value = 1
        dut.adc_rst_n.value = 1
        return phase

    async def core_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def adc_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.adc_clk)

    # ADC clock and word driver

    def _make_word(self):
        valid = 1 if self.valid_fn is None else int(self.valid_fn(self.adc_cycle))
        samples = tuple(self.rng.getrandbits(SAMPLE_BITS) for _ in range(self.lanes))
        ovr = tuple(int(self.rng.random() < 0.05) for _ in range(self.lanes))
        return valid, samples, ovr

    def _drive(self, word):
        valid, samples, ovr = word
        self.dut.adc_valid.value = valid
        self.dut.adc_data.value = sum(sample << (SAMPLE_BITS * lane) for lane, sample in enumerate(samples))
        self.dut.adc_ovr.value = sum(bit << lane for lane, bit in enumerate(ovr))

    async def _adc_clock(self):
        dut = self.dut
        while True:
            period = self.adc_period if self.period_fn is None else self.period_fn(self.adc_cycle)
            period, self.phase_shift = period + self.phase_shift, 0
            high = period // 2
            dut.adc_clk.value = 1
            now = cocotb.utils.get_sim_time("ps")
            valid, samples, ovr = self.next_word
            # The word is taken at this edge only while the ADC domain is out of reset
            taken = valid and int(dut.adc_rst_n.value) == 1
            self.sampled.append((self.adc_cycle, now, taken, samples, ovr))
            if taken:
                self.word_number[samples] = len(self.valid_words)
                self.valid_words.append((samples, ovr))
                self.valid_time.append(now)
            await Timer(high, unit="ps")
            dut.adc_clk.value = 0
            self.adc_cycle += 1
            self.next_word = self._make_word()
            self._drive(self.next_word)
            await Timer(period - high, unit="ps")

    # Core monitor

    async def _core_monitor(self):
        dut = self.dut
        lanes = self.lanes
        while True:
            await FallingEdge(dut.clk)
            self.core_cycle += 1
            if int(dut.rst_n.value) == 0:
                continue
            if int(dut.beat_valid.value):
                flat = int(dut.beat_sample.value)
                ovr = int(dut.beat_ovr.value)
                self.beats.append(
                    (
                        self.core_cycle,
                        Beat(
                            samples=tuple((flat >> (SAMPLE_BITS * lane)) & 0xFFF for lane in range(lanes)),
                            ovr=tuple((ovr >> lane) & 1 for lane in range(lanes)),
                            mark=bool(int(dut.beat_mark.value)),
                            mark_lane=int(dut.beat_mark_lane.value) if int(dut.beat_mark.value) else None,
                            first=bool(int(dut.beat_first.value)),
                            ramp=bool(int(dut.beat_ramp.value)),
                            index=int(dut.beat_index.value),
                        ),
                    )
                )
            for name in self.events:
                if int(getattr(dut, f"evt_{name}").value):
                    self.events[name].append(self.core_cycle)
            if int(dut.rd_mark_pop.value):
                self.mark_pops.append((self.core_cycle, int(dut.rd_occ_samples.value)))
            self.occupancy.append((self.core_cycle, int(dut.rd_occupancy.value), cocotb.utils.get_sim_time("ps")))
            if int(dut.release_pulse.value):
                self.releases.append(self.core_cycle)

    # Control helpers, driven at the falling edge of clk

    async def pulse(self, name):
        signal = getattr(self.dut, name)
        signal.value = 1
        await FallingEdge(self.dut.clk)
        signal.value = 0

    async def wait_for(self, name, value=1, limit=2000):
        for _ in range(limit):
            if int(getattr(self.dut, name).value) == value:
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"{name} did not reach {value} within {limit} cycles")

    async def flush_channel(self, align_mode):
        dut = self.dut
        dut.flush.value = 1
        dut.align_mode.value = align_mode
        await self.wait_for("wr_flushed")
        await self.core_cycles(2)
        dut.flush.value = 0

    # Checks

    def runs(self, since_cycle=0):
        """Split the recorded beats into runs of consecutive cycles."""
        runs, current, last = [], [], None
        for cycle, beat in self.beats:
            if cycle < since_cycle:
                continue
            if last is not None and cycle != last + 1:
                runs.append(current)
                current = []
            current.append(beat)
            last = cycle
        if current:
            runs.append(current)
        return runs

    def check_run(self, run, start_lane=0, first_word=None, ramp=False):
        """Compare one run of beats with the model, word by word."""
        assert run, "empty run"
        head = run[0]
        assert head.first, "run does not start with the first-word tag"
        if ramp:
            ramp_base = head.samples[0] // self.lanes
            words = [((0,) * self.lanes, (0,) * self.lanes)] * len(run)
            expected = self.model.beats(words, start_lane, ramp_base=ramp_base)
        else:
            number = self.word_number.get(head.samples)
            assert number is not None, "head beat is no driven word"
            if first_word is not None:
                assert number == first_word, f"head is word {number}, expected word {first_word}"
            words = self.valid_words[number : number + len(run)]
            assert len(words) == len(run), "more beats than driven words"
            expected = self.model.beats(words, start_lane)
        for position, (got, want) in enumerate(zip(run, expected)):
            assert got == want, f"beat {position} of run: got {got}, expected {want}"
        return len(run)

    # Frame length changes

    def drive_frame_len(self, frame_len):
        """Drive a new F at this falling edge of clk and return the time of the next rising edge, where the read side can offer it."""
        self.dut.frame_len_m1.value = frame_len - 1
        return cocotb.utils.get_sim_time("ps") + CORE_PERIOD // 2

    def adc_edge_after(self, time_ps, count):
        """Time of the count-th ADC rising edge after time_ps."""
        later = [edge for _, edge, _, _, _ in self.sampled if edge > time_ps]
        assert len(later) >= count, "simulation has not reached that ADC edge"
        return later[count - 1]

    def words_before(self, time_ps):
        """Number of valid words sampled before time_ps, which is the number of the first word sampled at or after it."""
        return sum(1 for _, edge, taken, _, _ in self.sampled if taken and edge < time_ps)

    def frame_starts(self, run):
        """Frame starts of one run of beats as absolute sample numbers, after checking that no word is missing or repeated."""
        numbers = [self.word_number[beat.samples] for beat in run]
        assert numbers == list(range(numbers[0], numbers[0] + len(numbers))), "words of the run are not consecutive"
        return [number * self.lanes + beat.mark_lane for number, beat in zip(numbers, run) if beat.mark]

    def expected_starts(self, first_word, last_word, frame_len, changes):
        """Frame starts from lane 0 of first_word on. Each frame start takes the F of the last change
        (first word number, F) whose first word is not after the word that holds it."""
        starts, sample = [], first_word * self.lanes
        while sample < (last_word + 1) * self.lanes:
            starts.append(sample)
            length = frame_len
            for word, new_len in sorted(changes):
                if sample // self.lanes >= word:
                    length = new_len
            sample += length
        return starts
