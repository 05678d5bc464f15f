"""Expected qualifier verdicts and spur levels for the top-level calibration tests."""

import copy

import numpy as np

from harness.analog_drive import STATE_HOLD, TRIM_CENTER, AnalogDrive, CalBench, cal_addr, cal_ctrl
from harness.env import Env
from model import cal_model as cm
from model import cal_study as cs
from model import rsl_model as rm

CORE_RATE = 575e6
BAND_FRACTION = 0.01
TONE_LOW = 0.02
TONE_HIGH = 0.48

# Model verdicts are taken over windows at these word offsets, and must agree
VERDICT_STARTS = (0, 4099, 37813, 120011)

REASON_NAMES = ((cm.FREEZE_OVERLOAD, "overload"), (cm.FREEZE_POWER, "power"), (cm.FREEZE_TONE, "tone"))


def sample_rate(lanes):
    return CORE_RATE * lanes


def exclusion_bands(lanes):
    """(k, centre, half width) in fs of every band around k fs/(2M) that lies within 0.02 to 0.48 fs."""
    spacing = 1 / (2 * lanes)
    half = BAND_FRACTION * spacing
    bands = []
    for k in range(1, 2 * lanes):
        centre = k * spacing
        if centre - half >= TONE_LOW and centre + half <= TONE_HIGH:
            bands.append((k, centre, half))
    return bands


def reason_names(reasons):
    return "+".join(name for bit, name in REASON_NAMES if reasons & bit) or "none"


def model_verdicts(channels, log2n=10, offsets=None, gains=None, starts=VERDICT_STARTS):
    """Freeze reasons of each channel's reference set from cal_model, as a set per channel.

    The analog models are copied, so the drive that plays them is left alone. Coefficients default to
    unity and the trims stay as the models hold them.
    """
    verdicts = []
    config = cm.CalConfig(log2n=log2n)
    for c, source in enumerate(channels):
        adc = copy.deepcopy(source)
        lanes = adc.lanes
        offset = np.tile(offsets[c] if offsets is not None else [0] * lanes, (1 << log2n) + 2)
        gain = np.tile(gains[c] if gains is not None else [cm.GAIN_UNITY] * lanes, (1 << log2n) + 2)
        found = set()
        for start in starts:
            adc.next_word = start
            codes, over = adc.words((1 << log2n) + 2)
            samples = cm.correct(codes.reshape(-1), offset, gain)
            window = cm.window_stats(samples, over.reshape(-1), 0, log2n, lanes, cm.QUAL)
            found.add(cm.qualify(window, lanes, config))
        verdicts.append(found)
    return verdicts


def sample_spurs(samples, frequency, lanes, rate, extra=()):
    """Interleave spurs in dBc of the tone at frequency (Hz) in a block of corrected samples.

    The images k fs/L +- f of every extra tone are read against the same carrier, as the second tone
    of a two-tone input needs.
    """
    samples = np.asarray(samples, dtype=float).reshape(-1)
    levels = cs.spur_levels(samples, frequency, lanes, rate)
    if not extra:
        return levels
    count = len(samples)
    spectrum = np.abs(np.fft.rfft((samples - samples.mean()) * cs.blackman_harris(count))) ** 2

    def band(f, guard=6):
        centre = int(round(f / rate * count))
        return spectrum[max(centre - guard, 1) : centre + guard + 1].sum()

    carrier = band(frequency)
    for other in extra:
        for f in cs.spur_frequencies(other, lanes, rate):
            if min(abs(f - other), abs(f - frequency)) * count / rate > 12:
                levels[f] = max(levels.get(f, -300.0), 10 * np.log10(band(f) / carrier + 1e-30))
    return levels


def state_spurs(source, offsets, gains, trims, frequency, start_word=0, count=1 << 16, extra=()):
    """Interleave spurs in dBc of one channel at a given set of coefficients and trim codes.

    The analog model is copied and played with the trims, and its output corrected as the correction
    does, so the figure is the one a capture would give with that state held.
    """
    adc = copy.deepcopy(source)
    lanes = adc.lanes
    adc.trims = np.asarray(trims, dtype=float) - TRIM_CENTER
    adc.next_word = start_word
    words = count // lanes
    codes, _ = adc.words(words)
    samples = cm.correct(codes, np.tile(offsets, (words, 1)), np.tile(gains, (words, 1)))
    return sample_spurs(samples, frequency, lanes, adc.sample_rate, extra)


def worst(levels):
    """(level, frequency) of the worst spur of a level table."""
    f, value = max(levels.items(), key=lambda item: item[1])
    return value, f


async def start_bench(dut, channels, seed, groups=(0,)):
    """Free-running rsl_top played from the analog models, with one CalBench per group."""
    env = Env(dut, seed, analog=channels)
    drive = AnalogDrive(env, channels)
    await drive.start()
    benches = [CalBench(env, drive, group) for group in groups]
    for bench in benches:
        await bench.wait_stream()
    return env, drive, benches


def set_tones(drive, frequencies, amplitudes, rate):
    """One tone per channel, in fs and LSB peak, on every word not yet presented."""
    for adc, frequency, amplitude in zip(drive.channels, frequencies, amplitudes):
        adc.tones[0].frequency = frequency * rate
        adc.tones[0].amplitude = amplitude
    drive.recompute()


async def cal_irq(env, group=0):
    return (await env.read(rm.REG_CAL_IRQ_STATUS) >> (8 * group)) & 0xFF


async def clear_cal_irq(env, group=0):
    await env.write(rm.REG_CAL_IRQ_STATUS, 0xFF << (8 * group))


async def windows_count(bench):
    return await bench.env.read(cal_addr(bench.group, 0x28))


async def wait_windows(bench, target, limit, poll=128):
    """Poll CAL_WINDOWS until it reaches target, failing after limit cycles. Returns the count."""
    env = bench.env
    start = env.cycle()
    while True:
        value = await windows_count(bench)
        if value >= target:
            bench.windows = value
            return value
        if env.cycle() - start > limit:
            state = await bench.status()
            raise AssertionError(f"CAL_WINDOWS {value} after {env.cycle() - start} cycles, wanted {target}; CAL_STATUS {state}")
        await env.cycles(poll)


async def stable_snapshot(bench, tries=4):
    """COEF_ACTIVE and TRIM_ACTIVE values of the group, read twice alike so that no swap fell inside."""
    previous = None
    for _ in range(tries):
        coefs, trims = await bench.snapshot()
        values = ({key: tuple(v) for key, (_, v) in coefs.items()}, {key: v for key, (_, v) in trims.items()})
        if values == previous:
            return values
        previous = values
    return previous


def channel_state(snapshot, channel, lanes):
    """Offsets, gains and trims of one channel from a snapshot."""
    coefs, trims = snapshot
    offsets = [coefs[channel, k][0] for k in range(lanes)]
    gains = [coefs[channel, k][1] for k in range(lanes)]
    return offsets, gains, [trims[channel, k] for k in range(lanes)]


def moved(first, last, channel, part=None):
    """Keys of a channel whose coefficients (part 0), trims (part 1) or both differ between snapshots."""
    parts = (0, 1) if part is None else (part,)
    return [(p, key) for p in parts for key in first[p] if key[0] == channel and first[p][key] != last[p][key]]


def gains_moved(first, last, channel):
    return [key for key in first[0] if key[0] == channel and first[0][key][1] != last[0][key][1]]


async def hold(benches, settle):
    """Set HOLD on every group and wait until offered sets and trim loads have landed."""
    env = benches[0].env
    for bench in benches[1:]:
        await env.write(cal_addr(bench.group, 0x00), cal_ctrl(hold=True))
    await benches[0].commit(cal_ctrl(hold=True))
    await env.cycles(settle)
    for bench in benches:
        state = await bench.status()
        assert state["state"] == STATE_HOLD, f"group {bench.group}: CAL_STATUS.STATE {state['state']} after HOLD"


async def capture_spurs(env, drive, channels, frequencies, count=1 << 16, extra=()):
    """Worst interleave spurs of the given channels from one capture of count samples each."""
    lanes = env.num_lanes
    beats = count // lanes
    drive.start_capture()
    await env.cycles(beats + 8)
    drive.stop_capture()
    levels = {}
    for c in channels:
        cycles, samples, _ = drive.beats(c)
        assert len(cycles) >= beats and not np.any(np.diff(cycles[:beats]) != 1), f"channel {c}: gap in the captured beats"
        levels[c] = sample_spurs(samples[:beats], frequencies[c] * sample_rate(lanes), lanes, sample_rate(lanes), extra)
    return levels


def describe(levels, rate):
    parts = []
    for c, level in levels.items():
        value, f = worst(level)
        parts.append(f"ch{c} {value:.1f} dBc at {f / rate:.4f} fs")
    return ", ".join(parts)
