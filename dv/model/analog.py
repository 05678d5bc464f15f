"""Analog model of one TI-ADC channel, evaluated at each sub-ADC's skewed sampling instant."""

from dataclasses import dataclass, field

import numpy as np

TRIM_STEP = 25e-15
CODE_MIN = -2048
CODE_MAX = 2047


@dataclass
class Tone:
    amplitude: float  # LSB peak
    frequency: float  # Hz
    phase: float = 0.0


@dataclass
class TiAdc:
    """L sub-ADCs sampling one input in turn.

    Channel sample s = first_sample + n*L + k is taken by sub-ADC k at
    s*Ts + delay + skew[k] + trim[k]*25 fs. In instant mode the code is (s + instant_base) mod 4096
    as a 12-bit word, which lets a test identify every sample after any loss or restart. In pair
    mode the front end moves the second channel of a pair by half a sample, which is delay = Ts/2.
    With bandwidths given, each tone reaches sub-ADC k through 1 / (1 + j f / B_k), taken as an
    amplitude and a phase at the tone frequency, so the instants stay exact.
    """

    lanes: int
    sample_rate: float
    tones: list = field(default_factory=list)
    offsets: np.ndarray | None = None  # LSB
    gains: np.ndarray | None = None  # relative, 1.0 nominal
    skews: np.ndarray | None = None  # seconds
    trims: np.ndarray | None = None  # codes
    noise: float = 0.0  # LSB rms
    seed: int = 0
    instant_mode: bool = False
    instant_base: int = 0
    delay: float = 0.0  # seconds added to every instant
    first_sample: int = 0  # channel sample of lane 0 of word 0
    bandwidths: np.ndarray | None = None  # Hz, first-order front end per sub-ADC, None for none

    def __post_init__(self):
        self.offsets = np.zeros(self.lanes) if self.offsets is None else np.asarray(self.offsets, dtype=float)
        self.gains = np.ones(self.lanes) if self.gains is None else np.asarray(self.gains, dtype=float)
        self.skews = np.zeros(self.lanes) if self.skews is None else np.asarray(self.skews, dtype=float)
        self.trims = np.zeros(self.lanes) if self.trims is None else np.asarray(self.trims, dtype=float)
        if self.bandwidths is not None:
            self.bandwidths = np.asarray(self.bandwidths, dtype=float)
        self.rng = np.random.default_rng(self.seed)
        self.next_word = 0

    def instants(self, first_word, count):
        sample = (np.arange(first_word, first_word + count, dtype=np.int64)[:, None] * self.lanes) + np.arange(self.lanes) + self.first_sample
        return sample, sample / self.sample_rate + self.delay + self.skews + self.trims * TRIM_STEP

    def input_at(self, time):
        """Sum of the tones at the given instants, seen through each sub-ADC's front end."""
        value = np.zeros(time.shape)
        for tone in self.tones:
            if self.bandwidths is None:
                value += tone.amplitude * np.sin(2 * np.pi * tone.frequency * time + tone.phase)
            else:
                response = front_end(tone.frequency, self.bandwidths)
                value += tone.amplitude * np.abs(response) * np.sin(2 * np.pi * tone.frequency * time + tone.phase + np.angle(response))
        return value

    def values(self, count):
        """The next count words before noise, rounding and clipping, as floats of shape (count, L)."""
        first = self.next_word
        self.next_word += count
        _, time = self.instants(first, count)
        return self.input_at(time) * self.gains + self.offsets

    def words(self, count):
        """The next count words as (codes, overrange), each of shape (count, L)."""
        first = self.next_word
        self.next_word += count
        sample, time = self.instants(first, count)
        if self.instant_mode:
            codes = (sample + self.instant_base) % 4096
            codes = np.where(codes >= 2048, codes - 4096, codes)
            return codes.astype(np.int64), np.zeros(codes.shape, dtype=bool)

        value = self.input_at(time) * self.gains + self.offsets
        if self.noise:
            value += self.rng.normal(0.0, self.noise, value.shape)
        codes = np.floor(value + 0.5).astype(np.int64)
        over = (codes < CODE_MIN) | (codes > CODE_MAX)
        return np.clip(codes, CODE_MIN, CODE_MAX), over


def front_end(frequency, bandwidth):
    """Response of a first-order front end, 1 / (1 + j f / B)."""
    return 1.0 / (1.0 + 1j * frequency / np.asarray(bandwidth, dtype=float))


def spur_levels(samples, lanes, frequency_bin):
    """Interleave spur levels in dBc of a coherent tone at frequency_bin, from a windowed FFT."""
    samples = np.asarray(samples, dtype=float).ravel()
    count = len(samples)
    window = np.blackman(count)
    spectrum = np.abs(np.fft.rfft((samples - samples.mean()) * window))
    carrier = spectrum[frequency_bin - 3 : frequency_bin + 4].max()
    levels = {}
    for k in range(1, lanes):
        for spur in (k * count // lanes + frequency_bin, k * count // lanes - frequency_bin):
            spur = abs(spur) % count
            spur = min(spur, count - spur)
            if abs(spur - frequency_bin) > 3 and 3 < spur < count // 2 - 3:
                levels[spur] = 20 * np.log10(spectrum[spur - 3 : spur + 4].max() / carrier)
    return levels


def self_check():
    lanes, rate, count = 4, 2.3e9, 1 << 14
    frequency_bin = 1021
    frequency = frequency_bin * rate / count

    # Skew spur against the small-signal value 20 log10(2 pi f dt / L)
    skew = np.array([0, 2e-12, 0, 0])
    adc = TiAdc(lanes, rate, [Tone(1800.0, frequency)], skews=skew)
    codes, over = adc.words(count // lanes)
    assert not over.any()
    levels = spur_levels(codes, lanes, frequency_bin)
    expected = 20 * np.log10(2 * np.pi * frequency * 2e-12 / lanes)
    worst = max(levels.values())
    assert abs(worst - expected) < 0.5, (worst, expected)

    # Trim moves the instant by 25 fs per code and cancels the skew
    trims = np.array([0, -80, 0, 0])
    adc = TiAdc(lanes, rate, [Tone(1800.0, frequency)], skews=skew, trims=trims)
    codes, _ = adc.words(count // lanes)
    assert max(spur_levels(codes, lanes, frequency_bin).values()) < -85

    # Offset spur at fs/4 and overrange on clipping
    adc = TiAdc(lanes, rate, [Tone(1500.0, frequency)], offsets=[10, 0, 0, 0])
    codes, over = adc.words(count // lanes)
    spectrum = np.abs(np.fft.rfft(codes.ravel()))
    assert abs(2 * spectrum[count // 4] / count - 5.0) < 0.01 and not over.any()
    codes, over = TiAdc(lanes, rate, [Tone(2100.0, frequency)]).words(count // lanes)
    assert over.any() and codes.max() == CODE_MAX and codes.min() == CODE_MIN

    # Seeded noise repeats, instant mode numbers every sample
    first = TiAdc(lanes, rate, [Tone(100.0, frequency)], noise=2.0, seed=7).words(50)[0]
    second = TiAdc(lanes, rate, [Tone(100.0, frequency)], noise=2.0, seed=7).words(50)[0]
    assert np.array_equal(first, second)
    adc = TiAdc(8, 4.6e9, instant_mode=True, instant_base=4090)
    codes, _ = adc.words(3)
    assert list(codes[0][:8]) == [-6, -5, -4, -3, -2, -1, 0, 1]

    # A pair merged as A0 B0 A1 B1 is clean only with the second channel half a sample late
    merged_bin = 4093
    merged_rate, merged_count = 9.2e9, 1 << 14
    tone = Tone(1800.0, merged_bin * merged_rate / merged_count)
    for delay, clean in ((0.5 / 4.6e9, True), (0.0, False)):
        first, _ = TiAdc(8, 4.6e9, [tone], noise=0.5, seed=1).words(merged_count // 16)
        second, _ = TiAdc(8, 4.6e9, [tone], noise=0.5, seed=2, delay=delay).words(merged_count // 16)
        merged = np.stack([first, second], axis=2).reshape(-1)
        assert (max(spur_levels(merged, 16, merged_bin).values()) < -85) == clean
    print("analog self-check passed")


if __name__ == "__main__":
    self_check()
