#!/usr/bin/env python3
# ============================================================================
# sal_netlist_vectors.py: netlist test vectors from the Python model
# ============================================================================
"""Stimulus, register settings and expected symbols for the netlist test.

Usage:
    sal_netlist_vectors.py --stim build/stim/NAME --out DIR

Reads the chNN_samples.hex files written by sal_stimulus.py and writes three
files for tb_sal_netlist_smoke into DIR:

    setup.txt      "gap G", the cycles between sample beats, then one line
                   "channel C CFG0 CFG1 CFG2 PART FRONT SYMBOLS" per channel
                   (register words in hex, SYMBOLS in decimal)
    samples.txt    one sample beat per line, "DEST DATA" in hex, channels
                   interleaved in round-robin order
    expect_chNN.txt  one symbol per line, "TUSER TDATA" in hex

The expected symbols come from the Python twin of the bit-exact model
(sal_model_ref.py), run over the whole channel from raw samples with the
register settings of setup.txt.
"""

import argparse
import math
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import sal_model_ref as ref  # noqa: E402

# ============================================================================
# Block constants
# ============================================================================
CLOCK_HZ    = 333.333e6
RATE_SCALE  = 1 << 20
PART_SIZE   = 128

RESET_CFG0  = 0x01210000
RESET_CFG1  = 0x0700100F
RESET_CFG2  = 0x07010A04
RESET_FRONT = 0x0010080E

QAM_CODES   = {16: 0, 32: 1, 64: 2, 128: 3, 256: 4}
LOOP_AUTO   = 2


# ============================================================================
# Register words
# ============================================================================
def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def decode_cfg(cfg0, cfg1, cfg2):
    return dict(qam=field(cfg0, 16, 3), loop_mode=field(cfg0, 20, 2),
                auto_reacq=field(cfg0, 24, 1), mu_acq=field(cfg1, 0, 5),
                mu_trk=field(cfg1, 8, 5), leak=field(cfg1, 16, 4), ref_tap=field(cfg1, 24, 6),
                loop_kp=field(cfg2, 0, 4), loop_ki=field(cfg2, 8, 5), acq_kp=field(cfg2, 16, 4),
                acq_ki=field(cfg2, 24, 5))


def channel_registers(channel, symbol_rate_hz, constellation):
    """Register words as top_smoke programs them: reset values with the
    channel's rate and constellation, AUTO loop and automatic reacquire."""
    rate = math.floor(symbol_rate_hz / CLOCK_HZ * RATE_SCALE)
    cfg0 = RESET_CFG0 & ~0x0137FFFF
    cfg0 |= rate | (QAM_CODES[constellation] << 16) | (LOOP_AUTO << 20) | (1 << 24)
    part = (PART_SIZE << 16) | (PART_SIZE * channel)
    return cfg0, RESET_CFG1, RESET_CFG2, part, RESET_FRONT


# ============================================================================
# Stimulus files
# ============================================================================
def read_samples(path):
    header = {}
    words = []
    for line in path.read_text().splitlines():
        if line.startswith("#"):
            parts = line[1:].split(None, 1)
            if len(parts) == 2:
                header[parts[0]] = parts[1]
        elif line.strip():
            words.append(int(line, 16))
    return header, words


def signed16(value):
    return ref.to_signed(value, 16)


# ============================================================================
# Model run
# ============================================================================
def expected_symbols(words, cfg0, cfg1, cfg2, front):
    """Symbols of one channel enabled with these registers, as (tuser, tdata)."""
    cfg = decode_cfg(cfg0, cfg1, cfg2)
    frontend = ref.FrontEnd(ref.RESET_AGC_TARGET, field(front, 0, 5), field(front, 8, 5),
                            field(front, 16, 5), ref.RESET_AGC_FAST_LEN,
                            ref.RESET_AGC_FAST_SHIFT)
    channel = ref.Channel(cfg)
    queue = []
    symbols = []
    for word in words:
        queue.extend(frontend.push((signed16(word & 0xFFFF), signed16(word >> 16))))
        while len(queue) >= 2:
            out = channel.symbol(queue[0], queue[1], ref.RESET_THRESHOLDS)
            queue = queue[2:]
            data = ((out["hard_q"] & 0xF) << 28 | (out["hard_i"] & 0xF) << 24 |
                    (out["soft_q"] & 0xFFF) << 12 | (out["soft_i"] & 0xFFF))
            symbols.append((out["lock"], data))
    return symbols


# ============================================================================
# Main
# ============================================================================
def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--stim", required=True, type=pathlib.Path)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    args = parser.parse_args(argv)

    # The reset words must decode to the model's own reset configuration
    reset_cfg = decode_cfg(RESET_CFG0, RESET_CFG1, RESET_CFG2)
    if reset_cfg != ref.RESET_CONFIG:
        parser.error(f"reset register words decode to {reset_cfg}, model has {ref.RESET_CONFIG}")

    paths = sorted(args.stim.glob("ch[0-9][0-9]_samples.hex"))
    if not paths:
        parser.error(f"no chNN_samples.hex in {args.stim}")
    args.out.mkdir(parents=True, exist_ok=True)

    setup = []
    streams = []
    slowest = None
    for path in paths:
        channel = int(path.name[2:4])
        header, words = read_samples(path)
        rate = float(header["symbol_rate_hz"])
        registers = channel_registers(channel, rate, int(header["constellation"]))
        symbols = expected_symbols(words, registers[0], registers[1], registers[2], registers[4])
        (args.out / f"expect_ch{channel:02d}.txt").write_text(
            "".join(f"{user:x} {data:08x}\n" for user, data in symbols))
        setup.append(f"channel {channel} " + " ".join(f"{word:08x}" for word in registers) +
                     f" {len(symbols)}")
        streams.append((channel, words))
        slowest = rate if slowest is None else min(slowest, rate)
        print(f"ch{channel:02d}  {len(words):6d} samples  {len(symbols):6d} symbols  "
              f"cfg0 {registers[0]:08x}")

    # Beats go round-robin, so every channel gets one in len(streams) beats,
    # which must not be faster than two samples per symbol of the slowest.
    gap = math.ceil(CLOCK_HZ / (2 * slowest * len(streams)))
    beats = []
    for index in range(max(len(words) for _, words in streams)):
        for channel, words in streams:
            if index < len(words):
                beats.append(f"{channel:x} {words[index]:08x}\n")
    (args.out / "samples.txt").write_text("".join(beats))
    (args.out / "setup.txt").write_text(f"gap {gap}\n" + "\n".join(setup) + "\n")
    print(f"{len(beats)} beats, one every {gap} cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
