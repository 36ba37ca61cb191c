#!/usr/bin/env python3
# ============================================================================
# sal_seed_lock.py: seed and lock on one symbol, Python model
# ============================================================================
"""Checks on the Python model that every channel of a stimulus folder locks
on its seed symbol in AUTO_GAIN1.

Usage:
    sal_seed_lock.py --stim build/stim/NAME --search-start A0

Each channel is run from its enable with the registers of its stimulus
header and the AUTO_GAIN1 loop, once with the search off and once with the
search on from age A0. The search changes nothing before the seed symbol
(A0 + 1,727), so both runs must first lock on that symbol. With the search
on, the seed must be applied there, and the integrator after it must be the
seed plus four times the window's eps sum (the lock's mean as a 24-bit
angle). Exits with 1 when a channel misses any of these.
"""

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "netlist"))
import sal_model_ref as ref  # noqa: E402
import sal_netlist_vectors as vectors  # noqa: E402

# ============================================================================
# Settings
# ============================================================================
WINDOW     = 64
SEED_AFTER = ref.SEARCH_N * ref.SEARCH_D - 1 + ref.SEED_LATENCY


# ============================================================================
# Model run
# ============================================================================
def run_channel(header, words, search_en, search_start, symbols):
    cfg0, cfg1, cfg2, _, front = vectors.channel_registers(0, float(header["symbol_rate_hz"]),
                                                          int(header["constellation"]))
    cfg1 = int(header.get("cfg1", cfg1))
    cfg2 = int(header.get("cfg2", cfg2))
    front = int(header.get("front", front))
    cfg = vectors.decode_cfg(cfg0, cfg1, cfg2)
    cfg["loop_mode"] = ref.LOOP_AUTO_GAIN1
    glb = dict(ref.RESET_THRESHOLDS)
    glb["search_en"] = search_en
    glb["search_start"] = search_start
    frontend = ref.FrontEnd(ref.RESET_AGC_TARGET, vectors.field(front, 0, 5),
                            vectors.field(front, 8, 5), vectors.field(front, 16, 5),
                            ref.RESET_AGC_FAST_LEN, ref.RESET_AGC_FAST_SHIFT)
    channel = ref.Channel(cfg)
    queue = []
    results = []
    for word in words:
        queue.extend(frontend.push((vectors.signed16(word & 0xFFFF),
                                    vectors.signed16(word >> 16))))
        while len(queue) >= 2 and len(results) < symbols:
            results.append(channel.symbol(queue[0], queue[1], glb))
            queue = queue[2:]
    return results


def first_event(results):
    for index, out in enumerate(results):
        if out["lock_now"] or out["declare"] or (index and out["init"]):
            return index, "lock" if out["lock_now"] else "declaration or initialization"
    return None, "none"


# ============================================================================
# Main
# ============================================================================
def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--stim", required=True, type=pathlib.Path)
    parser.add_argument("--search-start", required=True, type=int)
    args = parser.parse_args(argv)

    paths = sorted(args.stim.glob("ch[0-9][0-9]_samples.hex"))
    if not paths:
        parser.error(f"no chNN_samples.hex in {args.stim}")
    seed_age = args.search_start + SEED_AFTER
    failed = 0
    for path in paths:
        header, words = vectors.read_samples(path)
        plain = run_channel(header, words, 0, args.search_start, seed_age + 1)
        searched = run_channel(header, words, 1, args.search_start, seed_age + 1)
        plain_at, plain_kind = first_event(plain)
        at, kind = first_event(searched)
        problems = []
        if plain_at != seed_age or plain_kind != "lock":
            problems.append(f"search off: first event {plain_kind} at {plain_at}")
        if at != seed_age or kind != "lock":
            problems.append(f"search on: first event {kind} at {at}")

        bin_value = None
        if len(searched) > seed_age:
            out = searched[seed_age]
            window = sum(searched[k]["eps"] for k in range(seed_age - WINDOW + 1, seed_age + 1))
            bin_value = out["seed_bin"]
            seed = ref.search_seed(bin_value)
            expected = ref.to_unsigned(seed + window * 4, 24)
            if not (out["seed_applied"] and out["seeded"] and out["lock_now"]):
                problems.append(f"seed_applied {out['seed_applied']} seeded {out['seeded']} "
                                f"lock_now {out['lock_now']} at the seed symbol")
            if out["integ"] != expected:
                problems.append(f"integrator 0x{out['integ']:06x}, seed 0x{seed:06x} plus "
                                f"window 4 * {window} is 0x{expected:06x}")
            if window == 0 or bin_value == 0:
                problems.append("window mean or seed bin is zero, the sum is not told apart")
            print(f"{path.stem[:4]} cfo_hz {header['cfo_hz']} snr_db {header['snr_db']} "
                  f"seed {header['seed']}: lock {at}, seed symbol {seed_age}, bin {bin_value}, "
                  f"seed 0x{seed:06x}, window eps sum {window}, integrator 0x{out['integ']:06x}")
        else:
            problems.append(f"only {len(searched)} symbols")
        for problem in problems:
            print(f"{path.stem[:4]} FAIL: {problem}")
        failed |= bool(problems)
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
