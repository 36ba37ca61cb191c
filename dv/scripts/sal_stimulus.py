#!/usr/bin/env python3
# ============================================================================
# sal_stimulus.py: fixed-seed QAM channel stimulus generator
# ============================================================================
"""Fixed-seed QAM stimulus for the Salerno-DEMOD testbenches, in NumPy and SciPy.

Usage:
    sal_stimulus.py --case dv/tests/cases/NAME.json --out build/stim/NAME

Every channel of the case is written as two files in the output folder.
chNN_samples.hex holds one sample per line at two samples per symbol, as
eight hex digits QQQQIIII (16-bit two's complement, Q in bits 31:16 and I in
bits 15:0). chNN_symbols.txt holds the transmitted symbols, one per line as
the decimal I and Q level indices. Index n of L levels is the level 2n-L+1.
Both files open with '#' lines that give the generator, the seed and every
parameter of the channel.

SNR is Eb/N0 in dB, so Es/N0 = SNR + 10 log10(log2 M), with M the first
constellation of the channel. Echoes are added to
a direct path of gain one. On the direct path, symbol k peaks at sample
2 (k + timing_offset_sym) (1 + 1e-6 sample_ppm). A positive cfo_hz turns the
received constellation counterclockwise.

From switch_symbol on, the transmitter changes to switch_to. "noise" stops
the symbols and raises the noise so that the input power does not change,
and the symbols file ends at switch_symbol. A constellation order sends that
constellation from then on, scaled to the same mean power, and the symbols
file continues with its level indices.

With conjugate set, the channel is the complex conjugate of the one that its
other keys describe: symbols, echo gains, carrier offset, start phase and
noise are all mirrored, and the symbols file holds the mirrored Q indices.
A channel and its conjugate with the same seed are an exact mirror pair.

cfg1, cfg2 and front are the channel's CFG1, CFG2 and FRONT words, the reset
values unless given. The testbench programs them and the floating-point model
reads them from the header.
"""

import argparse
import json
import math
import pathlib
import sys

import numpy as np
from scipy import signal

# ============================================================================
# Defaults and limits
# ============================================================================
GENERATOR          = "sal_stimulus.py"
SAMPLES_PER_SYMBOL = 2
DEFAULT_ROLLOFF    = 0.15
DEFAULT_SPAN       = 16
SAMPLE_MIN         = -32768
SAMPLE_MAX         = 32767
CHANNEL_COUNT      = 16
CFG1_RESET         = 0x0700100F
CFG2_RESET         = 0x07010A04
FRONT_RESET        = 0x0010080E
WORD_MAX           = 0xFFFFFFFF

# Levels per axis, and the level magnitude from which a cross constellation
# drops its corners (only where both |I| and |Q| reach it)
LEVELS       = {16: 4, 32: 6, 64: 8, 128: 12, 256: 16}
CROSS_CORNER = {32: 5, 128: 9}

REQUIRED_KEYS = (
    "channel",
    "constellation",
    "symbol_rate_hz",
    "num_symbols",
    "seed",
    "snr_db",
    "cfo_hz",
    "phase_deg",
    "timing_offset_sym",
    "sample_ppm",
    "multipath",
    "noise_only",
    "rms",
)
OPTIONAL_KEYS = {
    "rolloff":        DEFAULT_ROLLOFF,
    "span_symbols":   DEFAULT_SPAN,
    "matched_filter": True,
    "switch_symbol":  None,
    "switch_to":      None,
    "conjugate":      False,
    "cfg1":           CFG1_RESET,
    "cfg2":           CFG2_RESET,
    "front":          FRONT_RESET,
}
REGISTER_KEYS = ("cfg1", "cfg2", "front")


# ============================================================================
# Constellation
# ============================================================================
def constellation_indices(order):
    """Return the (I index, Q index) pairs of an M-QAM constellation."""
    levels = LEVELS[order]
    index_i, index_q = np.meshgrid(np.arange(levels), np.arange(levels), indexing="ij")
    index_i = index_i.ravel()
    index_q = index_q.ravel()

    keep = np.ones(index_i.size, dtype=bool)
    if order in CROSS_CORNER:
        corner = CROSS_CORNER[order]
        keep = ~((np.abs(2 * index_i - levels + 1) >= corner) &
                 (np.abs(2 * index_q - levels + 1) >= corner))

    points = np.stack((index_i[keep], index_q[keep]), axis=1)
    assert len(points) == order
    return points


def index_to_level(index, order):
    return 2 * index - LEVELS[order] + 1


def mean_power(points, order):
    levels = index_to_level(points, order)
    return float(np.mean(levels[:, 0] ** 2 + levels[:, 1] ** 2))


# ============================================================================
# Pulse and channel
# ============================================================================
def rrc_pulse(t, rolloff):
    """Unit-energy root-raised-cosine pulse, with t in symbol periods."""
    t = np.asarray(t, dtype=float)
    pulse = np.empty_like(t)

    at_zero = np.abs(t) < 1e-7
    at_pole = np.abs(np.abs(4 * rolloff * t) - 1) < 1e-7
    regular = ~(at_zero | at_pole)

    x = t[regular]
    pulse[regular] = ((np.sin(np.pi * x * (1 - rolloff)) +
                       4 * rolloff * x * np.cos(np.pi * x * (1 + rolloff))) /
                      (np.pi * x * (1 - (4 * rolloff * x) ** 2)))
    pulse[at_zero] = 1 - rolloff + 4 * rolloff / np.pi
    if rolloff > 0:
        quarter = np.pi / (4 * rolloff)
        pulse[at_pole] = (rolloff / np.sqrt(2) *
                          ((1 + 2 / np.pi) * np.sin(quarter) +
                           (1 - 2 / np.pi) * np.cos(quarter)))
    return pulse


def shaped_signal(symbols, times, rolloff, span):
    """Sum of symbols[k] * p(t - k) at the given instants (symbol periods)."""
    half = span / 2
    first = np.ceil(times - half).astype(np.int64)
    k = first[:, None] + np.arange(int(math.floor(span)) + 2)[None, :]
    lag = times[:, None] - k
    valid = (k >= 0) & (k < len(symbols)) & (np.abs(lag) <= half)
    taps = np.where(valid, rrc_pulse(lag, rolloff), 0.0)
    return np.sum(taps * symbols[np.clip(k, 0, len(symbols) - 1)], axis=1)


def received_signal(symbols, config, num_samples):
    """Noiseless receiver input, and a mask of samples clear of the edges.

    The pulse is evaluated at the exact delayed instants of every path, so
    timing offset, clock offset and echo delays need no interpolator.
    """
    rate = config["symbol_rate_hz"]
    rolloff = config["rolloff"]
    span = config["span_symbols"]

    # receiver sample instants in symbol periods
    clock = 1 + 1e-6 * config["sample_ppm"]
    times = np.arange(num_samples) / (SAMPLES_PER_SYMBOL * clock)

    paths = [(0.0, 1.0 + 0.0j)]
    for echo in config["multipath"]:
        paths.append((1e-6 * echo["delay_us"] * rate, complex(*echo["gain"])))

    signal = np.zeros(num_samples, dtype=complex)
    for delay, gain in paths:
        signal += gain * shaped_signal(symbols, times - config["timing_offset_sym"] - delay,
                                       rolloff, span)

    # carrier offset applies after the channel
    carrier_phase = 2 * np.pi * config["cfo_hz"] * times / rate + np.radians(config["phase_deg"])
    signal *= np.exp(1j * carrier_phase)

    max_delay = config["timing_offset_sym"] + max(delay for delay, _ in paths)
    steady = (times >= max_delay + span / 2) & (times <= len(symbols) - span / 2)
    if not steady.any():
        steady[:] = True
    return signal, steady


# ============================================================================
# Channel synthesis
# ============================================================================
def es_n0_db(config):
    return config["snr_db"] + 10 * math.log10(math.log2(config["constellation"]))


def synthesize(config):
    """Return symbol indices, noiseless and noisy complex samples of a channel."""
    indices, clean, noisy = transmit(config)
    if not config["conjugate"]:
        return indices, clean, noisy
    return mirror_indices(indices, config), np.conj(clean), np.conj(noisy)


def transmit(config):
    """Symbol indices, noiseless and noisy samples as the keys describe them."""
    order = config["constellation"]
    num_samples = SAMPLES_PER_SYMBOL * config["num_symbols"]

    # Symbols are drawn before the noise, so a seed gives the same symbols
    # with or without noise.
    rng = np.random.default_rng(config["seed"])

    if config["noise_only"]:
        indices = np.zeros((0, 2), dtype=np.int64)
        clean = np.zeros(num_samples, dtype=complex)
        noise = rng.standard_normal((2, num_samples))
        return indices, clean, noise[0] + 1j * noise[1]

    points = constellation_indices(order)
    indices = points[rng.integers(0, order, size=config["num_symbols"])]
    levels = index_to_level(indices, order)
    symbols = levels[:, 0] + 1j * levels[:, 1]

    # change of transmitter
    switch = config["switch_symbol"]
    target = config["switch_to"]
    if switch is not None and target == "noise":
        symbols[switch:] = 0
    elif switch is not None:
        points_after = constellation_indices(target)
        after = points_after[rng.integers(0, target, size=config["num_symbols"] - switch)]
        levels_after = index_to_level(after, target)
        scale = math.sqrt(mean_power(points, order) / mean_power(points_after, target))
        symbols[switch:] = scale * (levels_after[:, 0] + 1j * levels_after[:, 1])
        indices = np.concatenate((indices[:switch], after))

    clean, steady = received_signal(symbols, config, num_samples)
    if switch is not None and target == "noise":
        kept = indices[:switch]
    else:
        kept = indices
    if config["snr_db"] is None:
        return kept, clean, clean.copy()

    # Es is the mean received signal power per symbol, measured on the
    # noiseless samples after multipath and away from the burst edges, so
    # echo power counts as signal. The noise is white over the sample rate,
    # so its variance per sample is Es/N0 below the power per symbol.
    if switch is not None and target == "noise":
        steady[SAMPLES_PER_SYMBOL * switch:] = False
    signal_power = np.mean(np.abs(clean[steady]) ** 2)
    noise_variance = SAMPLES_PER_SYMBOL * signal_power / 10 ** (es_n0_db(config) / 10)
    noise = rng.standard_normal((2, num_samples)) * np.sqrt(noise_variance / 2)
    noisy = clean + noise[0] + 1j * noise[1]

    # Draw the extra noise last to keep the noise sequence before the switch
    # the same as without a switch.
    if switch is not None and target == "noise":
        first = SAMPLES_PER_SYMBOL * switch
        extra = rng.standard_normal((2, num_samples - first)) * np.sqrt(signal_power / 2)
        noisy[first:] += extra[0] + 1j * extra[1]
    return kept, clean, noisy


def mirror_indices(indices, config):
    """Level indices of the conjugate symbols, n to L-1-n on the Q axis."""
    levels = np.full(len(indices), LEVELS[config["constellation"]])
    if config["switch_symbol"] is not None and config["switch_to"] != "noise":
        levels[config["switch_symbol"]:] = LEVELS[config["switch_to"]]
    mirrored = indices.copy()
    mirrored[:, 1] = levels - 1 - indices[:, 1]
    return mirrored


def matched_filter(samples, config):
    """Receive root-raised-cosine filter at two samples per symbol.

    The block expects the channelizer to have matched-filtered its input, so
    the stimulus carries raised-cosine pulses. The taps are symmetric and
    centred, which adds no delay.
    """
    if not config["matched_filter"]:
        return samples
    span = config["span_symbols"]
    lags = np.arange(-span * SAMPLES_PER_SYMBOL, span * SAMPLES_PER_SYMBOL + 1) / SAMPLES_PER_SYMBOL
    taps = rrc_pulse(lags, config["rolloff"]) / SAMPLES_PER_SYMBOL
    return signal.convolve(samples, taps, mode="same", method="direct")


def quantize(samples, rms):
    """Scale to the given RMS per component, round and saturate to 16 bits."""
    scale = rms / np.sqrt(np.mean(np.abs(samples) ** 2) / 2)
    raw_i = np.rint(samples.real * scale)
    raw_q = np.rint(samples.imag * scale)
    clipped = int(np.count_nonzero((raw_i < SAMPLE_MIN) | (raw_i > SAMPLE_MAX) |
                                   (raw_q < SAMPLE_MIN) | (raw_q > SAMPLE_MAX)))
    sample_i = np.clip(raw_i, SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
    sample_q = np.clip(raw_q, SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
    return sample_i, sample_q, scale, clipped


# ============================================================================
# Output files
# ============================================================================
def header_lines(case_name, config, extra):
    lines = [f"# generator {GENERATOR}", f"# case {case_name}"]
    for key in REQUIRED_KEYS + tuple(OPTIONAL_KEYS):
        lines.append(f"# {key} {json.dumps(config[key])}")
    lines.extend(f"# {key} {value}" for key, value in extra)
    return lines


def write_samples(path, header, sample_i, sample_q):
    words = ((sample_q & 0xFFFF) << 16) | (sample_i & 0xFFFF)
    body = [f"{word:08x}" for word in words.tolist()]
    path.write_text("\n".join(header + body) + "\n")


def write_symbols(path, header, indices):
    body = [f"{i} {q}" for i, q in indices.tolist()]
    path.write_text("\n".join(header + body) + "\n")


# ============================================================================
# Case file
# ============================================================================
def load_case(path):
    case = json.loads(path.read_text())
    channels = []
    for entry in case["channels"]:
        missing = [key for key in REQUIRED_KEYS if key not in entry]
        unknown = [key for key in entry if key not in REQUIRED_KEYS and key not in OPTIONAL_KEYS]
        if missing or unknown:
            raise ValueError(f"channel entry {entry.get('channel')}: "
                             f"missing {missing}, unknown {unknown}")

        config = dict(OPTIONAL_KEYS)
        config.update(entry)
        if config["constellation"] not in LEVELS:
            raise ValueError(f"channel {config['channel']}: constellation "
                             f"{config['constellation']} is not one of {sorted(LEVELS)}")
        if not 0 <= config["channel"] < CHANNEL_COUNT:
            raise ValueError(f"channel {config['channel']} out of range")
        if config["num_symbols"] <= 0 or config["rms"] <= 0:
            raise ValueError(f"channel {config['channel']}: num_symbols and rms must be positive")
        if not isinstance(config["conjugate"], bool):
            raise ValueError(f"channel {config['channel']}: conjugate must be true or false")
        for key in REGISTER_KEYS:
            word = config[key]
            if isinstance(word, bool) or not isinstance(word, int) or not 0 <= word <= WORD_MAX:
                raise ValueError(f"channel {config['channel']}: {key} must be a 32-bit "
                                 f"unsigned integer")
        switch = config["switch_symbol"]
        if switch is not None:
            if config["noise_only"] or not 0 < switch < config["num_symbols"]:
                raise ValueError(f"channel {config['channel']}: switch_symbol {switch} "
                                 f"out of range or on a noise-only channel")
            if config["switch_to"] != "noise" and config["switch_to"] not in LEVELS:
                raise ValueError(f"channel {config['channel']}: switch_to must be \"noise\" "
                                 f"or one of {sorted(LEVELS)}")
        channels.append(config)

    numbers = [config["channel"] for config in channels]
    if len(set(numbers)) != len(numbers):
        raise ValueError(f"duplicate channel in {numbers}")
    return channels


# ============================================================================
# Main
# ============================================================================
def main(argv=None):
    parser = argparse.ArgumentParser(description="Generate fixed-seed QAM channel stimulus.")
    parser.add_argument("--case", required=True, type=pathlib.Path, help="case JSON file")
    parser.add_argument("--out", required=True, type=pathlib.Path, help="output folder")
    args = parser.parse_args(argv)

    try:
        channels = load_case(args.case)
    except (OSError, ValueError, KeyError, TypeError) as error:
        parser.error(f"{args.case}: {error}")
    args.out.mkdir(parents=True, exist_ok=True)

    for config in channels:
        indices, _, samples = synthesize(config)
        samples = matched_filter(samples, config)
        sample_i, sample_q, scale, clipped = quantize(samples, config["rms"])
        measured_rms = np.sqrt((np.mean(sample_i.astype(float) ** 2) +
                                np.mean(sample_q.astype(float) ** 2)) / 2)
        noisy = config["snr_db"] is not None and not config["noise_only"]

        header = header_lines(args.case.name, config, [
            ("samples_per_symbol", SAMPLES_PER_SYMBOL),
            ("es_n0_db",           f"{es_n0_db(config):.4f}" if noisy else "null"),
            ("scale",              f"{scale:.9g}"),
            ("measured_rms",       f"{measured_rms:.3f}"),
            ("clipped",            clipped),
        ])
        stem = f"ch{config['channel']:02d}"
        write_samples(args.out / f"{stem}_samples.hex",
                      header + [f"# samples {len(sample_i)}",
                                "# format QQQQIIII hex, Q in 31:16, I in 15:0"],
                      sample_i, sample_q)
        write_symbols(args.out / f"{stem}_symbols.txt",
                      header + [f"# symbols {len(indices)}",
                                f"# levels {LEVELS[config['constellation']]}",
                                "# format I_index Q_index, index n is level 2n-L+1"],
                      indices)

        kind = "noise" if config["noise_only"] else f"{config['constellation']}-QAM"
        print(f"{stem}  {kind:>8}  {config['symbol_rate_hz'] / 1e6:6.3f} Msym/s  "
              f"{len(sample_i):7d} samples  rms {measured_rms:8.2f}  clipped {clipped}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
