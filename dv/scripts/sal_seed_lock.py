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
(A0 + 1,727), so both runs must match up to it and both must first lock on
it. With the search off that symbol adds its window mean to the integrator
like every gain-one window before it. With the search on the seed must be
applied there, the lock still taken, and the integrator after it must be
the seed of the peak bin alone, with no window mean. Exits with 1 when a
channel misses any of these.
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
WINDOW      = 64
SEED_AFTER  = ref.SEARCH_N * ref.SEARCH_D - 1 + ref.SEED_LATENCY
ANGLE_MASK  = (1 << 24) - 1
BIN_STEP    = 4096
LOOP_FIELDS = ("eps", "theta", "integ", "locked", "tracking", "win_count")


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


def wrap(value):
    return value & ANGLE_MASK


# ============================================================================
# Checks
# ============================================================================
def check_channel(plain, searched, seed_age):
    problems = []
    plain_at, plain_kind = first_event(plain)
    at, kind = first_event(searched)
    if plain_at != seed_age or plain_kind != "lock":
        problems.append(f"search off: first event {plain_kind} at {plain_at}")
    if at != seed_age or kind != "lock":
        problems.append(f"search on: first event {kind} at {at}")
    if len(plain) <= seed_age or len(searched) <= seed_age:
        problems.append(f"only {len(plain)} and {len(searched)} symbols")
        return problems, None

    # Same loop up to the seed symbol
    for k in range(seed_age):
        differ = [name for name in LOOP_FIELDS if plain[k][name] != searched[k][name]]
        if differ:
            problems.append(f"search on and off differ at symbol {k} in {differ}")
            break

    # Gain-one rule with the search off
    window = sum(plain[k]["eps"] for k in range(seed_age - WINDOW + 1, seed_age + 1))
    before = plain[seed_age - 1]["integ"]
    summed = wrap(before + window * 4)
    out = plain[seed_age]
    if not (out["lock_now"] and out["seeded"] and out["integ"] == summed):
        problems.append(f"search off: lock_now {out['lock_now']} mean added {out['seeded']} "
                        f"integrator 0x{out['integ']:06x}, 0x{before:06x} plus window "
                        f"4 * {window} is 0x{summed:06x}")

    # Seed alone with the search on
    out = searched[seed_age]
    bin_value = out["seed_bin"]
    seed = wrap(bin_value * BIN_STEP)
    if seed != ref.search_seed(bin_value):
        problems.append(f"bin {bin_value}: seed 0x{seed:06x}, model 0x{ref.search_seed(bin_value):06x}")
    if not (out["seed_applied"] and out["lock_now"] and not out["declare"] and not out["seeded"]
            and out["search_seeded"] and out["locked"] and out["tracking"]):
        problems.append(f"seed_applied {out['seed_applied']} lock_now {out['lock_now']} "
                        f"declare {out['declare']} mean added {out['seeded']} seeded "
                        f"{out['search_seeded']} locked {out['locked']} tracking {out['tracking']} "
                        f"at the seed symbol")
    if out["integ"] != seed:
        problems.append(f"integrator 0x{out['integ']:06x}, seed 0x{seed:06x}")

    # A zero term would not tell the seed from the seed plus the mean
    if bin_value == 0 or wrap(window * 4) == 0:
        problems.append(f"seed bin {bin_value} and window eps sum {window}, one of them zero")
    return problems, dict(at=at, bin=bin_value, seed=seed, window=window, before=before,
                          summed=summed, integ=out["integ"])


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
        problems, found = check_channel(plain, searched, seed_age)
        if found:
            print(f"{path.stem[:4]} {header['constellation']}-QAM cfo_hz {header['cfo_hz']} "
                  f"snr_db {header['snr_db']} seed {header['seed']}: lock {found['at']}, "
                  f"seed symbol {seed_age}, bin {found['bin']}, seed 0x{found['seed']:06x}, "
                  f"integrator before 0x{found['before']:06x}, window eps sum {found['window']}, "
                  f"search off 0x{found['summed']:06x}, search on 0x{found['integ']:06x}")
        for problem in problems:
            print(f"{path.stem[:4]} FAIL: {problem}")
        failed |= bool(problems)
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
