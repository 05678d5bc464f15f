"""ADC word source: one mesochronous adc_clk per channel, playing words from per-channel buffers."""

import math
from dataclasses import dataclass, field

import numpy as np
from cocotb.simtime import get_sim_time
from cocotb.triggers import Timer


@dataclass
class Presented:
    """Words that a channel put on its port with adc_valid high, one entry per ADC clock edge."""

    times: list = field(default_factory=list)  # rising edge, ps
    words: list = field(default_factory=list)  # word number in the channel's stream
    reset_high: list = field(default_factory=list)  # adc_rst_n at that edge

    def written_after(self, time):
        """Word numbers presented with the reset released, at edges after time."""
        return [w for t, w, r in zip(self.times, self.words, self.reset_high) if t > time and r]

    def between(self, first, last):
        """Word numbers presented at edges in first..last (ps)."""
        return [w for t, w in zip(self.times, self.words) if first <= t <= last]


class AdcSource:
    """Drives adc_clk, adc_rst_n, adc_valid, adc_data and adc_ovr of every channel.

    Each clock has a random phase and a slow sinusoidal phase drift. Data change at the falling
    edge, half a cycle away from the sampling edge. supply(channel, count) returns the next count
    words of a channel as (codes, overrange) arrays; it is called a frame at a time.
    """

    def __init__(self, dut, num_ch, num_lanes, period, supply, seed=0, drift=300.0, drift_cycles=40000, frame_words=256):
        self.dut = dut
        self.num_ch = num_ch
        self.num_lanes = num_lanes
        self.period = period
        self.supply = supply
        self.frame_words = frame_words
        rng = np.random.default_rng(seed)
        self.phase = [int(p) for p in rng.integers(0, period, num_ch)]
        self.drift = [float(drift) * (1 if rng.random() < 0.5 else -1) for _ in range(num_ch)]
        self.drift_cycles = drift_cycles
        self.drift_start = [float(rng.random()) * 2 * math.pi for _ in range(num_ch)]
        self.rate = [0] * num_ch  # ps added to every period, for a clock that runs off frequency
        self.rate_shift = [0] * num_ch
        self.valid_gaps = [set() for _ in range(num_ch)]  # ADC cycles with adc_valid low
        self.valid_off = [False] * num_ch
        self.reset_request = [0] * num_ch
        self.reset_rises = [[] for _ in range(num_ch)]  # times at which adc_rst_n rose
        self.presented = [Presented() for _ in range(num_ch)]
        self.codes = [[] for _ in range(num_ch)]
        self.ovr = [[] for _ in range(num_ch)]
        self.packed = [[] for _ in range(num_ch)]
        self.next_word = [0] * num_ch
        self.edge_count = [0] * num_ch

        self.clk_bits = 0
        self.rst_bits = 0
        self.valid_bits = 0
        self.data_parts = [0] * num_ch
        self.ovr_parts = [0] * num_ch
        dut.adc_clk.value = 0
        dut.adc_rst_n.value = 0
        dut.adc_valid.value = 0
        dut.adc_data.value = 0
        dut.adc_ovr.value = 0

    # Stream access

    def stream(self, channel, first, count):
        """Codes and overrange bits of words first..first+count-1 of a channel."""
        while len(self.packed[channel]) < first + count:
            self._fill(channel)
        codes = np.concatenate(self.codes[channel])[first : first + count]
        ovr = np.concatenate(self.ovr[channel])[first : first + count]
        return codes, ovr

    def set_reset(self, channel, released):
        """adc_rst_n of a channel, applied at its next falling edge."""
        self.reset_request[channel] = int(bool(released))

    def set_reset_all(self, released):
        for channel in range(self.num_ch):
            self.set_reset(channel, released)

    def _fill(self, channel):
        codes, ovr = self.supply(channel, self.frame_words)
        codes = np.asarray(codes, dtype=np.int64).reshape(-1, self.num_lanes)
        ovr = np.asarray(ovr, dtype=bool).reshape(-1, self.num_lanes)
        self.codes[channel].append(codes)
        self.ovr[channel].append(ovr)
        data_shift = 12 * self.num_lanes * channel
        ovr_shift = self.num_lanes * channel
        for row, bits in zip(codes & 0xFFF, ovr):
            data = 0
            flags = 0
            for lane in range(self.num_lanes - 1, -1, -1):
                data = (data << 12) | int(row[lane])
                flags = (flags << 1) | int(bits[lane])
            self.packed[channel].append((data << data_shift, flags << ovr_shift))

    # Clock generation

    def _rise_time(self, channel, edge):
        drift = self.drift[channel] * math.sin(2 * math.pi * edge / self.drift_cycles + self.drift_start[channel])
        drift -= self.drift[channel] * math.sin(self.drift_start[channel])
        self.rate_shift[channel] += self.rate[channel]
        return self.origin + self.phase[channel] + edge * self.period + self.rate_shift[channel] + int(round(drift))

    async def run(self):
        dut = self.dut
        half = self.period // 2
        self.origin = int(get_sim_time("ps")) + self.period
        events = []
        for channel in range(self.num_ch):
            events.append([self._rise_time(channel, 0), channel, 1])
        while True:
            time = min(event[0] for event in events)
            now = int(get_sim_time("ps"))
            if time > now:
                await Timer(time - now, "ps")
            changed_data = False
            for event in events:
                if event[0] != time:
                    continue
                channel = event[1]
                bit = 1 << channel
                if event[2]:
                    self.clk_bits |= bit
                    if self.valid_bits & bit:
                        log = self.presented[channel]
                        log.times.append(time)
                        log.words.append(self.next_word[channel] - 1)
                        log.reset_high.append(bool(self.rst_bits & bit))
                    self.edge_count[channel] += 1
                    event[0] = time + half
                    event[2] = 0
                else:
                    self.clk_bits &= ~bit
                    edge = self.edge_count[channel]
                    if self.reset_request[channel] and not self.rst_bits & bit:
                        self.reset_rises[channel].append(time)
                    self.rst_bits = (self.rst_bits & ~bit) | (self.reset_request[channel] << channel)
                    valid = not self.valid_off[channel] and edge not in self.valid_gaps[channel]
                    if valid:
                        number = self.next_word[channel]
                        while len(self.packed[channel]) <= number:
                            self._fill(channel)
                        self.data_parts[channel], self.ovr_parts[channel] = self.packed[channel][number]
                        self.next_word[channel] = number + 1
                        self.valid_bits |= bit
                    else:
                        self.valid_bits &= ~bit
                    changed_data = True
                    event[0] = self._rise_time(channel, edge)
                    event[2] = 1
            dut.adc_clk.value = self.clk_bits
            if changed_data:
                dut.adc_rst_n.value = self.rst_bits
                dut.adc_valid.value = self.valid_bits
                dut.adc_data.value = sum(self.data_parts)
                dut.adc_ovr.value = sum(self.ovr_parts)
