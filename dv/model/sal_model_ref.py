#!/usr/bin/env python3
# ============================================================================
# sal_model_ref.py: Python reference vectors for the channel model
# ============================================================================
"""Independent Python reference of the per-channel algorithm.

Usage:
    sal_model_ref.py --out DIR [--seed N] [--symbols N] [--samples N]

Writes five vector files into DIR for the SystemVerilog model check:

    fe_in.txt    front-end stimulus, one record per line
                 R agc_target agc_shift tr_kp tr_ki agc_fast_len
                   agc_fast_shift                     reset with new settings
                 X i q                                one raw sample
    fe_exp.txt   one line per X record: output count, two outputs (I Q, zero
                 when absent), then gain frac need on_time integ step_adj
                 agc_count
    chan_exp.txt one line per X record for the same samples run end to end
                 with the register reset configuration: symbol count (0 or
                 1), then hard_i hard_q soft_i soft_q lock flags theta
    eng_in.txt   engine stimulus, one record per line
                 G lock_var unlock_var lock_pwr unlock_pwr plateau_shift
                   sat_limit acq_timeout eq_hold plateau_arm
                   plateau_horizon search_en search_ring
                   search_start                        global settings
                 C qam mu_acq mu_trk leak ref_tap loop_mode loop_kp loop_ki
                   acq_kp acq_ki auto_reacq            commit for next symbol
                 I kind                                1 full, 2 reacquire
                 D at_pick write_phase theta integ write_taps [96 tap values]
                                                       deposit now, or at the
                                                       next pick when at_pick
                 S n0.i n0.q n1.i n1.q                 one symbol (n0 older)
    eng_exp.txt  one line per S record, fields in ENGINE_FIELDS order (the
                 search state after the lock detector state), then
                 the 48 taps (I Q) and the 48 delay samples (I Q)

Integers throughout. Python's >> on negative integers rounds towards minus
infinity, which is the arithmetic shift of the algorithm.
"""

import argparse
import math
import pathlib
import random

# ============================================================================
# Constants
# ============================================================================
ATAN = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)
CORDIC_START = 39797
TRIAL_COS = 31164
TRIAL_SIN = 10126
TRIAL_KS = 31812
TRIAL_KC = 97905

# code: (levels per axis, grid unit, beta, first missing level, fold level)
CONSTELLATIONS = {
    0: (4, 2862, 7155, None, None),
    1: (6, 2024, 8096, 5, 3),
    2: (8, 1397, 7334, None, None),
    3: (12, 1000, 7455, 9, 7),
    4: (16, 694, 7374, None, None),
}

LOOP_ACQ, LOOP_TRK, LOOP_AUTO, LOOP_AUTO_GAIN1 = 0, 1, 2, 3
INIT_NONE, INIT_FULL, INIT_REACQ = 0, 1, 2
HIST_DEPTH = 4
PWR256_ONES = (1 << 30) - 1

STATE_FIELDS = (
    "theta", "integ", "g_i", "g_q", "pend_flags", "pend_mu", "pend_leak",
    "locked", "tracking", "win_count", "eps_sum", "eps_sq_sum", "var_sum",
    "pwr64", "trial_pos64", "trial_neg64", "pwr256", "hist0", "hist1", "hist2", "hist3",
    "age", "sat_sum", "flag_sum", "lock_run", "bad_run", "trial_run", "acq_windows",
    "eps_mean", "cap_sum_i", "cap_sum_q", "cap_word0_i", "cap_word0_q", "cap_word1_i",
    "cap_word1_q", "cap_word2_i", "cap_word2_q", "search_seeded", "seed_bin",
)

ENGINE_FIELDS = (
    "index", "init", "sat_count", "z_i", "z_q", "theta_in", "cos", "sin", "zd_i", "zd_q",
    "hard_i", "hard_q", "soft_i", "soft_q", "flags", "eps", "lock", "declare",
    "window_end", "window_pwr", "window_flags", "hold", "pi_loop", "pwr_stat", "armed",
    "lock_now", "seeded", "searching", "capture_done", "search_bin", "seed_applied",
) + STATE_FIELDS


# ============================================================================
# Integer helpers
# ============================================================================
def rshift_round(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def clamp(value, low, high):
    return low if value < low else high if value > high else value


def saturate(value, bits):
    return clamp(value, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def to_signed(value, bits):
    value %= 1 << bits
    return value - (1 << bits) if value >= 1 << (bits - 1) else value


def to_unsigned(value, bits):
    return value % (1 << bits)


# ============================================================================
# Front end
# ============================================================================
class FrontEnd:
    """AGC, cubic Farrow interpolator, Gardner loop and NCO of one channel."""

    def __init__(self, agc_target, agc_shift, tr_kp, tr_ki, fast_len, fast_shift):
        self.agc_target = agc_target
        self.agc_shift = agc_shift
        self.fast_len = fast_len
        self.fast_shift = fast_shift
        self.tr_kp = tr_kp
        self.tr_ki = tr_ki
        self.reset()

    def reset(self):
        self.gain = 16384
        self.history = [(0, 0)] * 4
        self.frac = 0
        self.need = 1
        self.on_time = 1
        self.prev = (0, 0)
        self.mid = (0, 0)
        self.integ = 0
        self.step_adj = 0
        self.agc_count = 0

    def state(self):
        return (self.gain, self.frac, self.need, self.on_time, self.integ, self.step_adj,
                self.agc_count)

    def push(self, sample):
        """Consume one raw sample and return the T/2 outputs it releases."""
        assert self.need > 0
        scaled = tuple(saturate(rshift_round(v * self.gain, 14), 12) for v in sample)
        power = scaled[0] ** 2 + scaled[1] ** 2
        error = self.agc_target - power
        shift = self.fast_shift if self.agc_count < self.fast_len else self.agc_shift
        self.gain = clamp(self.gain + rshift_round(error, shift), 1, (1 << 18) - 1)
        self.agc_count = min(self.agc_count + 1, 4095)
        self.history = [scaled] + self.history[:3]
        self.need -= 1

        outputs = []
        while self.need == 0:
            outputs.append(self._interpolate())
            self._timing_loop(outputs[-1])
        return outputs

    def _interpolate(self):
        fraction = self.frac >> 16
        newest, h1, h2, oldest = self.history
        result = []
        for part in range(2):
            p0, p1, p2, p3 = newest[part], h1[part], h2[part], oldest[part]
            cubic = -p3 + 3 * p2 - 3 * p1 + p0
            square = 3 * p3 - 6 * p2 + 3 * p1
            linear = -2 * p3 - 3 * p2 + 6 * p1 - p0
            horner = square + ((cubic * fraction) >> 16)
            horner = linear + ((horner * fraction) >> 16)
            horner = 6 * p2 + ((horner * fraction) >> 16)
            result.append(saturate(rshift_round(horner * FARROW_SIXTH, 16), 12))
        return tuple(result)

    def _timing_loop(self, output):
        if self.on_time:
            detector = sum(self.mid[p] * (output[p] - self.prev[p]) for p in range(2))
            scaled = detector * 65536
            self.integ = clamp(self.integ + (scaled >> self.tr_ki), -TR_INTEG_LIMIT,
                               TR_INTEG_LIMIT)
            self.step_adj = clamp((scaled >> self.tr_kp) + self.integ, -TR_STEP_LIMIT,
                                  TR_STEP_LIMIT)
            self.prev = output
        else:
            self.mid = output
        self.on_time ^= 1
        total = self.frac + (1 << 32) - self.step_adj
        self.need = total >> 32
        self.frac = total & 0xFFFFFFFF


FARROW_SIXTH = 10923
TR_INTEG_LIMIT = 1 << 24
TR_STEP_LIMIT = 1 << 28


# ============================================================================
# Engine: equalizer, carrier, slicer and lock detector
# ============================================================================
def rotate_phasor(theta):
    """Rotation CORDIC from the 24-bit phase, returns (cos, sin) at 16384."""
    angle = to_signed(theta >> 8, 16)
    quadrant = (theta >> 22) & 3
    if quadrant == 1:
        x, y, z = 0, CORDIC_START, angle - 16384
    elif quadrant == 2:
        x, y, z = 0, -CORDIC_START, angle + 16384
    else:
        x, y, z = CORDIC_START, 0, angle
    for stage, step in enumerate(ATAN):
        if z >= 0:
            x, y, z = x - (y >> stage), y + (x >> stage), z - step
        else:
            x, y, z = x + (y >> stage), y - (x >> stage), z + step
        x, y, z = to_signed(x, 18), to_signed(y, 18), to_signed(z, 18)
    return rshift_round(x, 2), rshift_round(y, 2)


def arcsine_detector(zd, decision):
    """Angle of Zd * conj(D) by vectoring CORDIC, folded to +-16384."""
    real = zd[0] * decision[0] + zd[1] * decision[1]
    imag = zd[1] * decision[0] - zd[0] * decision[1]
    x = to_signed(real >> 12, 20)
    y = to_signed(imag >> 12, 20)
    z = 0
    if x < 0:
        x, y, z = to_signed(-x, 20), to_signed(-y, 20), -32768
    for stage, step in enumerate(ATAN):
        if y < 0:
            x, y, z = x - (y >> stage), y + (x >> stage), z - step
        else:
            x, y, z = x + (y >> stage), y - (x >> stage), z + step
        x, y, z = to_signed(x, 20), to_signed(y, 20), to_signed(z, 16)
    if z > 16384:
        return 32768 - z
    if z < -16384:
        return -32768 - z
    return z


# Decision-error power shift per constellation code
PWR_SHIFT = {0: 11, 1: 10, 2: 9, 3: 8, 4: 7}
VAR_SHIFT = {0: 0, 1: 0, 2: 1, 3: 2, 4: 3}


def constellation(code):
    """Reserved codes 5 to 7 slice as 16-QAM."""
    return code if code in CONSTELLATIONS else 0


def slice_symbol(zd, code):
    """Level indices after the corner fold and the decision point."""
    levels, grid, _, corner, fold = CONSTELLATIONS[constellation(code)]
    values = []
    for part in range(2):
        index = sum(1 for j in range(1, levels) if zd[part] >= (2 * j - levels) * grid)
        values.append(2 * index - levels + 1)
    if corner is not None and abs(values[0]) >= corner and abs(values[1]) >= corner:
        moved = 1 if abs(zd[0]) >= abs(zd[1]) else 0
        values[moved] = fold if values[moved] > 0 else -fold
    indices = tuple((v + levels - 1) // 2 for v in values)
    return indices, (values[0] * grid, values[1] * grid)


def error_power(error, code):
    return min((error[0] ** 2 + error[1] ** 2) >> PWR_SHIFT[constellation(code)], (1 << 21) - 1)


def trial_powers(zd, code, lag=0):
    """Decision-error powers of Zd turned by +18 and -18 degrees and back by
    the lag, a first-order turn."""
    delta_sin = rshift_round(lag * TRIAL_KS, 15)
    delta_cos = rshift_round(lag * TRIAL_KC, 15)
    cos_p, sin_p = TRIAL_COS + delta_sin, TRIAL_SIN - delta_cos
    cos_n, sin_n = TRIAL_COS - delta_sin, TRIAL_SIN + delta_cos
    turned = ((zd[0] * cos_p - zd[1] * sin_p, zd[0] * sin_p + zd[1] * cos_p),
              (zd[0] * cos_n + zd[1] * sin_n, zd[1] * cos_n - zd[0] * sin_n))
    powers = []
    for point in turned:
        point = tuple(saturate(rshift_round(v, 15), 16) for v in point)
        _, decision = slice_symbol(point, code)
        powers.append(error_power(tuple(saturate(point[p] - decision[p], 16) for p in range(2)),
                                  code))
    return powers


def rotate_by_phasor(point, cos, sin):
    return (rshift_round(point[0] * cos - point[1] * sin, 14),
            rshift_round(point[1] * cos + point[0] * sin, 14))


# ============================================================================
# Frequency search: fourth power, capture, FFT and peak
# ============================================================================
SEARCH_N = 256
SEARCH_D = 4
CAPTURE_SHIFT = 5
SEED_LATENCY = 704
SEED_SHIFT = 12
RING_COUNT = 64

# Ring scale and ring weights as the specification tabulates them, checked
# against the constellation geometry below
RING_K = {0: 66, 1: 131, 2: 275, 3: 537, 4: 1115}
RING_SIGN_TABLE = {
    0: "-+-",
    1: "-+-+-",
    2: "-+-+-0+-0-00-",
    3: "-+-+-0+-0-++--0+-0-00-",
    4: "-+-+-0+-0-++--0+-0-0-++0+-0-++--00-0-0-000--00000-000000-",
}


def ring_signs(code):
    """Sign of the sum of Re(a^4) over the points of each ring, in grid units,
    ring r holding |a|^2 = 8r + 2."""
    levels, _, _, corner, _ = CONSTELLATIONS[code]
    sums = [0] * RING_COUNT
    axis = range(1 - levels, levels, 2)
    for level_i in axis:
        for level_q in axis:
            if corner is not None and abs(level_i) >= corner and abs(level_q) >= corner:
                continue
            a_re, a_im = level_i * level_i - level_q * level_q, 2 * level_i * level_q
            sums[(level_i ** 2 + level_q ** 2 - 2) // 8] += a_re * a_re - a_im * a_im
    return [(s > 0) - (s < 0) for s in sums]


def ring_scale(code):
    grid = CONSTELLATIONS[code][1]
    return math.floor((1 << 32) / (8 * grid * grid) + 0.5)


RING_SIGN = {code: ring_signs(code) for code in CONSTELLATIONS}
for _code, _text in RING_SIGN_TABLE.items():
    _listed = [{"+": 1, "-": -1, "0": 0}[c] for c in _text]
    assert RING_SIGN[_code] == _listed + [0] * (RING_COUNT - len(_listed)), _code
    assert ring_scale(_code) == RING_K[_code], _code


def fourth_power(z, code, ring):
    """Fourth power of the equalizer output, ring-weighted when ring is set
    (SEARCH_RING)."""
    code = constellation(code)
    z_i, z_q = z
    square = (saturate(rshift_round(z_i * z_i - z_q * z_q, 13), 18),
              saturate(rshift_round(2 * z_i * z_q, 13), 18))
    fourth = (saturate(rshift_round(square[0] ** 2 - square[1] ** 2, 18), 16),
              saturate(rshift_round(2 * square[0] * square[1], 18), 16))
    index = min((((z_i * z_i + z_q * z_q) >> 12) * RING_K[code] + (1 << 18)) >> 20,
                RING_COUNT - 1)
    weight = RING_SIGN[code][index] if ring else 1
    return weight * fourth[0], weight * fourth[1]


def nearest(value):
    low = math.floor(value)
    assert value - low != 0.5, value
    return low + (1 if value - low > 0.5 else 0)


TWIDDLE = [(nearest(16384 * math.cos(2 * math.pi * k / SEARCH_N)),
            nearest(-16384 * math.sin(2 * math.pi * k / SEARCH_N)))
           for k in range(SEARCH_N // 2)]


def search_fft(entries):
    """Integer radix-2 decimation-in-frequency FFT of the 256 capture
    entries, returned in natural bin order."""
    x = [(e_i << 7, e_q << 7) for e_i, e_q in entries]
    stages = SEARCH_N.bit_length() - 1
    for stage in range(stages):
        span = (SEARCH_N // 2) >> stage
        for start in range(0, SEARCH_N, 2 * span):
            for offset in range(span):
                upper, lower = start + offset, start + offset + span
                w_re, w_im = TWIDDLE[offset << stage]
                a, b = x[upper], x[lower]
                t_i, t_q = a[0] - b[0], a[1] - b[1]
                x[upper] = ((a[0] + b[0] + 1) >> 1, (a[1] + b[1] + 1) >> 1)
                x[lower] = (saturate(rshift_round(t_i * w_re - t_q * w_im, 15), 16),
                            saturate(rshift_round(t_i * w_im + t_q * w_re, 15), 16))
    bins = [None] * SEARCH_N
    for index, value in enumerate(x):
        bins[int(format(index, "08b")[::-1], 2)] = value
    return bins


def search_peak(bins):
    """Signed bin of the largest power, the smaller signed bin on a tie."""
    best = None
    for signed in range(-SEARCH_N // 2, SEARCH_N // 2):
        value = bins[signed % SEARCH_N]
        power = value[0] ** 2 + value[1] ** 2
        assert power < 1 << 31
        if best is None or power > best[0]:
            best = (power, signed)
    return best[1]


def search_seed(peak):
    return to_unsigned(peak << SEED_SHIFT, 24)


def search_window(glb):
    """Ages of the first and last captured symbols and of the seed symbol."""
    first = glb["search_start"]
    last = first + SEARCH_N * SEARCH_D - 1
    return first, last, last + SEED_LATENCY


class Engine:
    """Context and state of one channel's equalizer and carrier loop."""

    def __init__(self):
        self.taps = [(0, 0)] * 48
        self.delay = [(0, 0)] * 48
        self.st = {}
        self.initialize(INIT_FULL, 0, LOOP_ACQ)

    def initialize(self, kind, ref_tap, loop_mode):
        self.taps = [(0, 0)] * 48
        if ref_tap < 48:
            self.taps[ref_tap] = (65536, 0)
        if kind == INIT_FULL:
            self.delay = [(0, 0)] * 48
        self.st = {name: 0 for name in STATE_FIELDS}
        for depth in range(HIST_DEPTH):
            self.st["hist%d" % depth] = PWR256_ONES
        self.st["tracking"] = int(loop_mode == LOOP_TRK)
        # A new search starts, and the seed of an earlier one is never applied
        self.entries = [(0, 0)] * SEARCH_N
        self.pending_bin = None

    def deposit(self, record):
        if record["write_phase"]:
            self.st["theta"] = record["theta"]
            self.st["integ"] = record["integ"]
        if record["write_taps"]:
            self.taps = list(record["taps"])

    def _update_taps(self):
        st = self.st
        if st["pend_flags"] == 0:
            return 0
        gi, gq, shift, leak = st["g_i"], st["g_q"], st["pend_mu"], st["pend_leak"]
        clamped = 0
        updated = []
        for (wi, wq), (xi, xq) in zip(self.taps, self.delay):
            step_i = rshift_round(gi * xi + gq * xq, shift)
            step_q = rshift_round(gq * xi - gi * xq, shift)
            leak_i = (wi >> leak) if leak else 0
            leak_q = (wq >> leak) if leak else 0
            raw = (wi - leak_i - step_i, wq - leak_q - step_q)
            kept = tuple(saturate(v, 18) for v in raw)
            clamped += sum(1 for r, k in zip(raw, kept) if r != k)
            updated.append(kept)
        self.taps = updated
        return clamped

    def _filter(self):
        acc_i = sum(w[0] * x[0] - w[1] * x[1] for w, x in zip(self.taps, self.delay))
        acc_q = sum(w[0] * x[1] + w[1] * x[0] for w, x in zip(self.taps, self.delay))
        return saturate(rshift_round(acc_i, 12), 16), saturate(rshift_round(acc_q, 12), 16)

    @staticmethod
    def loop_form(mode, tracking, cfg):
        """PI loop or not, decision-error power statistic or not, and gains."""
        if mode == LOOP_TRK:
            return True, True, cfg["loop_kp"], cfg["loop_ki"]
        if mode == LOOP_AUTO:
            if tracking:
                return True, True, cfg["loop_kp"], cfg["loop_ki"]
            return True, True, cfg["acq_kp"], cfg["acq_ki"]
        if mode == LOOP_AUTO_GAIN1:
            return bool(tracking), False, cfg["loop_kp"], cfg["loop_ki"]
        return False, False, 0, 0

    def symbol(self, older, newer, cfg, glb):
        st = self.st
        out = {}
        first, last, seed_age = search_window(glb)
        searching = (cfg["loop_mode"] in (LOOP_AUTO, LOOP_AUTO_GAIN1) and glb["search_en"]
                     and st["age"] <= seed_age)
        hold = st["age"] < glb["eq_hold"]
        out["hold"] = int(hold)
        out["searching"] = int(searching)

        # Equalizer
        out["sat_count"] = self._update_taps()
        self.delay = [newer, older] + self.delay[:46]
        z = self._filter()
        out["z_i"], out["z_q"] = z

        # Derotation and slicer
        theta = st["theta"]
        out["theta_in"] = theta
        cos, sin = rotate_phasor(theta)
        out["cos"], out["sin"] = cos, sin
        zd = (saturate(rshift_round(z[0] * cos + z[1] * sin, 14), 16),
              saturate(rshift_round(z[1] * cos - z[0] * sin, 14), 16))
        out["zd_i"], out["zd_q"] = zd
        code = cfg["qam"]
        (out["hard_i"], out["hard_q"]), decision = slice_symbol(zd, code)
        pi_loop, pwr_stat, kp, ki = self.loop_form(cfg["loop_mode"], st["tracking"], cfg)
        trial = trial_powers(zd, code, 0 if pi_loop else st["eps_mean"])
        out["soft_i"] = saturate(rshift_round(zd[0], 4), 12)
        out["soft_q"] = saturate(rshift_round(zd[1], 4), 12)

        # Stop-and-go flags, cleared during the hold, and pending update
        beta = CONSTELLATIONS[constellation(code)][2]
        sato = tuple(-beta if v < 0 else beta for v in zd)
        dec_rot = rotate_by_phasor(decision, cos, sin)
        sato_rot = rotate_by_phasor(sato, cos, sin)
        error_dd = tuple(z[p] - dec_rot[p] for p in range(2))
        error_sato = tuple(z[p] - sato_rot[p] for p in range(2))
        error = tuple(saturate(v, 16) for v in error_dd)
        flag = tuple(0 if hold else int((error_dd[p] < 0) == (error_sato[p] < 0))
                     for p in range(2))
        out["flags"] = flag[0] | (flag[1] << 1)
        locked_in = st["locked"]
        new = dict(st)
        new["g_i"] = error[0] if flag[0] else 0
        new["g_q"] = error[1] if flag[1] else 0
        new["pend_flags"] = out["flags"]
        new["pend_mu"] = cfg["mu_trk"] if locked_in else cfg["mu_acq"]
        new["pend_leak"] = cfg["leak"]

        # Phase detector and loop
        eps = arcsine_detector(zd, decision)
        out["eps"] = eps
        out["pi_loop"] = int(pi_loop)
        out["pwr_stat"] = int(pwr_stat)
        detector = eps * 256
        if pi_loop:
            new["integ"] = to_unsigned(st["integ"] + (detector >> ki), 24)
            new["theta"] = to_unsigned(theta + (detector >> kp) + new["integ"], 24)
        else:
            increment = st["integ"] if cfg["loop_mode"] == LOOP_AUTO_GAIN1 else 0
            new["theta"] = to_unsigned(theta + detector + increment, 24)

        # Search capture and seed, then the lock detector, which leaves a
        # seed applied on the same symbol in place of its window mean
        out["capture_done"] = out["search_bin"] = out["seed_applied"] = 0
        if searching and first <= st["age"] <= last:
            self._capture(new, out, z, code, st["age"] - first, glb["search_ring"])
        if searching and st["age"] == seed_age:
            self._apply_seed(new, out, locked_in)
        self._lock_detector(new, out, eps, error, trial, flag, pwr_stat, cfg, glb)
        out["lock"] = new["locked"]
        self.st = new
        for name in STATE_FIELDS:
            out[name] = new[name]
        return out

    def _capture(self, new, out, z, code, offset, ring):
        """Adds the fourth power to the capture sum, and forms an entry every
        fourth symbol from the sum at full precision."""
        value = fourth_power(z, code, ring)
        total = [new["cap_sum_" + p] + value[k] for k, p in enumerate("iq")]
        if offset % SEARCH_D < SEARCH_D - 1:
            assert all(-(1 << 17) <= v < 1 << 17 for v in total), total
            new["cap_sum_i"], new["cap_sum_q"] = total
            return
        entry = tuple(saturate(rshift_round(v, CAPTURE_SHIFT), 8) for v in total)
        new["cap_sum_i"] = new["cap_sum_q"] = 0
        index = offset // SEARCH_D
        if index % 4 < 3:
            new["cap_word%d_i" % (index % 4)], new["cap_word%d_q" % (index % 4)] = entry
        self.entries[index] = entry
        if index == SEARCH_N - 1:
            self.pending_bin = search_peak(search_fft(self.entries))
            out["capture_done"] = 1
            out["search_bin"] = self.pending_bin

    def _apply_seed(self, new, out, locked):
        """The peak bin is always kept, the seed replaces the loop's
        integrator only on a channel unlocked at the start of the symbol."""
        if self.pending_bin is None:
            return
        new["seed_bin"] = self.pending_bin
        if not locked:
            new["integ"] = search_seed(self.pending_bin)
            new["search_seeded"] = 1
            out["seed_applied"] = 1

    @staticmethod
    def _lock_detector(new, out, eps, error, trial, flag, pwr_stat, cfg, glb):
        locked = new["locked"]
        power = error_power(error, cfg["qam"])
        new["eps_sum"] += eps
        new["eps_sq_sum"] += (eps * eps) >> 8
        new["pwr64"] += power
        new["trial_pos64"] += trial[0]
        new["trial_neg64"] += trial[1]
        new["pwr256"] += power
        new["sat_sum"] = min(new["sat_sum"] + out["sat_count"], 65535)
        new["flag_sum"] += flag[0] + flag[1]
        declare = 0
        lock_now = 0
        armed = 0
        seed = 0
        window = new["win_count"]
        horizon = min(glb["plateau_horizon"], HIST_DEPTH)
        # AUTO_GAIN1 in gain-one form takes every window mean into its increment
        window_add = (cfg["loop_mode"] == LOOP_AUTO_GAIN1 and not new["tracking"]
                      and window % 64 == 63 and not out["seed_applied"])

        if window % 64 == 63:
            mean = new["eps_sum"] >> 6
            spread = max((new["eps_sq_sum"] >> 6) - ((mean * mean) >> 8), 0)
            spread <<= VAR_SHIFT[constellation(cfg["qam"])]
            new["var_sum"] += spread
            if pwr_stat:
                good = new["pwr64"] <= glb["lock_pwr"]
            else:
                good = spread <= glb["lock_var"]
            if not locked:
                new["lock_run"] = min(new["lock_run"] + 1, 2) if good else 0
                lock_now = int(new["lock_run"] == 2)
            seed = to_unsigned(new["eps_sum"] * 4, 24)
            new["eps_mean"] = saturate(mean, 12)
            best = min(new["trial_pos64"], new["trial_neg64"])
            rotated = best <= glb["lock_pwr"] and best < new["pwr64"] >> 1
            new["trial_run"] = min(new["trial_run"] + 1, 2) if rotated else 0
            if new["trial_run"] == 2:
                declare = 1
            new["eps_sum"] = new["eps_sq_sum"] = new["pwr64"] = 0
            new["trial_pos64"] = new["trial_neg64"] = 0

        out["window_end"] = int(window == 255)
        out["window_pwr"] = 0
        out["window_flags"] = 0
        if window == 255:
            if locked:
                if pwr_stat:
                    bad = new["pwr256"] > glb["unlock_pwr"]
                else:
                    bad = new["var_sum"] > glb["unlock_var"]
            else:
                index = new["acq_windows"]
                armed = int(horizon > 0 and index >= horizon
                            and (index - horizon) * 256 >= glb["eq_hold"] + glb["plateau_arm"])
                reference = new["hist%d" % (horizon - 1)] if horizon > 0 else 0
                bad = armed and new["pwr256"] >= reference - (reference >> glb["plateau_shift"])
                new["acq_windows"] = min(new["acq_windows"] + 1, 255)
            new["bad_run"] = min(new["bad_run"] + 1, 2) if bad else 0
            if new["bad_run"] == 2 or new["sat_sum"] > glb["sat_limit"]:
                declare = 1
            if not locked and new["acq_windows"] >= glb["acq_timeout"]:
                declare = 1
            out["window_pwr"] = new["pwr256"]
            out["window_flags"] = new["flag_sum"]
            for depth in range(HIST_DEPTH - 1, 0, -1):
                new["hist%d" % depth] = new["hist%d" % (depth - 1)]
            new["hist0"] = new["pwr256"]
            new["pwr256"] = new["var_sum"] = new["sat_sum"] = new["flag_sum"] = 0

        new["win_count"] = (window + 1) % 256
        new["age"] = min(new["age"] + 1, 4095)
        out["seeded"] = 0
        if declare:
            new["locked"] = new["lock_run"] = new["bad_run"] = 0
            new["tracking"] = int(cfg["loop_mode"] == LOOP_TRK)
            new["trial_run"] = new["acq_windows"] = 0
        elif lock_now:
            new["locked"] = 1
            new["lock_run"] = new["bad_run"] = new["acq_windows"] = 0
            if cfg["loop_mode"] in (LOOP_AUTO, LOOP_AUTO_GAIN1):
                new["tracking"] = 1
        if window_add and not declare:
            new["integ"] = to_unsigned(new["integ"] + seed, 24)
            out["seeded"] = 1
        out["armed"] = armed
        out["lock_now"] = int(lock_now and not declare)
        out["declare"] = declare


class Channel:
    """Engine of one channel with pending configuration, initialization and
    deposit."""

    def __init__(self, cfg):
        self.engine = Engine()
        self.cfg = dict(cfg)
        self.pending_cfg = None
        self.pending_init = INIT_FULL
        self.pending_deposit = None
        self.symbols = 0

    def request_init(self, kind):
        if kind == INIT_FULL or self.pending_init == INIT_NONE:
            self.pending_init = kind

    def symbol(self, older, newer, glb):
        if self.pending_cfg is not None:
            if (self.pending_cfg["loop_mode"] != self.cfg["loop_mode"]
                    or self.pending_cfg["qam"] != self.cfg["qam"]):
                self.request_init(INIT_REACQ)
            self.cfg = self.pending_cfg
            self.pending_cfg = None
        applied = self.pending_init
        if applied != INIT_NONE:
            self.engine.initialize(applied, self.cfg["ref_tap"], self.cfg["loop_mode"])
            self.pending_init = INIT_NONE
        if self.pending_deposit is not None:
            self.engine.deposit(self.pending_deposit)
            self.pending_deposit = None
        out = self.engine.symbol(older, newer, self.cfg, glb)
        out["init"] = applied
        out["index"] = self.symbols
        self.symbols += 1
        if out["declare"] and self.cfg["auto_reacq"]:
            self.request_init(INIT_REACQ)
        return out


# ============================================================================
# Stimulus
# ============================================================================
def random_thresholds(rng):
    style = rng.choice(("lock", "lock", "declare", "declare", "reset", "wide", "plateau",
                        "plateau"))
    if style == "lock":
        glb = dict(lock_var=rng.randrange(1 << 16, 1 << 24), unlock_var=(1 << 26) - 1,
                   lock_pwr=rng.randrange(1 << 20, 1 << 28), unlock_pwr=(1 << 30) - 1,
                   plateau_shift=rng.randrange(0, 16), sat_limit=65535,
                   acq_timeout=rng.randrange(8, 256))
    elif style == "declare":
        glb = dict(lock_var=rng.randrange(0, 1 << 24), unlock_var=rng.randrange(0, 1 << 12),
                   lock_pwr=rng.randrange(0, 1 << 28), unlock_pwr=rng.randrange(0, 1 << 14),
                   plateau_shift=rng.randrange(0, 16), sat_limit=rng.randrange(0, 200),
                   acq_timeout=rng.randrange(0, 4))
    elif style == "reset":
        glb = dict(RESET_THRESHOLDS)
    elif style == "plateau":
        glb = dict(lock_var=rng.choice((0, 0, rng.randrange(0, 4096))),
                   unlock_var=(1 << 26) - 1, lock_pwr=rng.choice((0, 0, rng.randrange(0, 1 << 16))),
                   unlock_pwr=(1 << 30) - 1, plateau_shift=rng.randrange(0, 6),
                   sat_limit=65535, acq_timeout=255)
    else:
        glb = dict(lock_var=rng.randrange(0, 1 << 24), unlock_var=rng.randrange(0, 1 << 26),
                   lock_pwr=rng.randrange(0, 1 << 28), unlock_pwr=rng.randrange(0, 1 << 30),
                   plateau_shift=rng.randrange(0, 16), sat_limit=rng.randrange(0, 1 << 16),
                   acq_timeout=rng.randrange(0, 256))
    if style == "reset":
        return glb, style
    if style == "plateau":
        glb.update(eq_hold=rng.choice((0, rng.randrange(0, 300))),
                   plateau_arm=rng.choice((0, rng.randrange(0, 300))),
                   plateau_horizon=rng.randrange(1, 5))
    else:
        glb.update(eq_hold=rng.choice((0, 0, 256, rng.randrange(0, 400), rng.randrange(0, 4096))),
                   plateau_arm=rng.choice((0, 256, rng.randrange(0, 512),
                                           rng.randrange(0, 4096), rng.randrange(0, 1 << 16))),
                   plateau_horizon=rng.choice((1, 2, 2, 3, 4, rng.randrange(0, 8))))

    # Searches short enough that several complete in a run
    glb.update(search_en=int(rng.random() < (0.25 if style == "plateau" else 0.5)),
               search_ring=rng.randrange(2),
               search_start=rng.choice((0, 256, rng.randrange(0, 64), rng.randrange(0, 64),
                                        rng.randrange(0, 300), rng.randrange(0, 1024))))
    return glb, style


def random_config(rng, code):
    cfg = dict(qam=code, mu_acq=rng.randrange(8, 20), mu_trk=rng.randrange(8, 22),
               leak=rng.choice((0, 0, 0, rng.randrange(1, 16))), ref_tap=rng.randrange(48),
               loop_mode=rng.choice((LOOP_ACQ, LOOP_TRK, LOOP_AUTO, LOOP_AUTO, LOOP_AUTO_GAIN1,
                                     LOOP_AUTO_GAIN1)),
               loop_kp=rng.randrange(0, 16), loop_ki=rng.randrange(0, 32),
               acq_kp=rng.randrange(0, 16), acq_ki=rng.randrange(0, 32),
               auto_reacq=rng.randrange(2))
    if rng.random() < 0.15:
        cfg["mu_acq"] = rng.randrange(0, 4)
        cfg["mu_trk"] = rng.randrange(0, 4)
    if rng.random() < 0.1:
        cfg["mu_acq"] = rng.randrange(20, 32)
        cfg["mu_trk"] = rng.randrange(20, 32)
    if code > 4 and rng.random() < 0.5:
        cfg["qam"] = rng.choice((0, 5, 6, 7))
    return cfg


def gains_only(rng, cfg):
    """A commit that keeps the loop mode and constellation."""
    changed = dict(cfg)
    for name, limit in (("mu_acq", 32), ("mu_trk", 32), ("leak", 16), ("ref_tap", 48),
                        ("loop_kp", 16), ("loop_ki", 32), ("acq_kp", 16), ("acq_ki", 32),
                        ("auto_reacq", 2)):
        if rng.random() < 0.3:
            changed[name] = rng.randrange(limit)
    return changed


def random_deposit(rng, channel):
    record = dict(at_pick=rng.randrange(2), write_phase=int(rng.random() < 0.7),
                  theta=rng.randrange(1 << 24), integ=rng.choice((0, rng.randrange(1 << 24))),
                  write_taps=int(rng.random() < 0.7))
    if rng.random() < 0.5:
        turn = rng.choice((0.4 * math.pi, -0.4 * math.pi, 0.5 * math.pi, rng.uniform(-3, 3)))
        cos, sin = math.cos(turn), math.sin(turn)
        record["taps"] = [(saturate(int(round(wi * cos - wq * sin)), 18),
                           saturate(int(round(wq * cos + wi * sin)), 18))
                          for wi, wq in channel.engine.taps]
    else:
        record["taps"] = [(rng.randrange(-(1 << 17), 1 << 17), rng.randrange(-(1 << 17), 1 << 17))
                          if rng.random() < 0.2 else (0, 0) for _ in range(48)]
    return record


class SymbolSource:
    """QAM-like T/2 pairs with rotation and noise, or raw random samples."""

    def __init__(self, rng, code):
        self.rng = rng
        self.code = constellation(code)
        self.phase = rng.random() * 2 * math.pi
        self.restyle()

    def restyle(self):
        rng = self.rng
        self.style = rng.choice(("clean", "clean", "clean", "clean", "noisy", "random", "big",
                                 "zero"))
        self.rotation = rng.choice((0.0, 0.0, rng.uniform(-0.02, 0.02), rng.uniform(-0.05, 0.05),
                                    rng.uniform(-0.3, 0.3)))
        self.scale = rng.uniform(0.7, 1.3)
        self.sigma = rng.choice((0.0, 2.0, 10.0, 40.0))

    def steady(self, rotation, sigma):
        """A clean constellation turning by rotation radians per symbol."""
        self.style = "clean"
        self.rotation = rotation
        self.scale = 1.0
        self.sigma = sigma

    def sample(self, point):
        rng = self.rng
        if self.style == "random":
            return (rng.randrange(-2048, 2048), rng.randrange(-2048, 2048))
        if self.style == "big":
            return (rng.choice((-2048, 2047, rng.randrange(-2048, 2048))),
                    rng.choice((-2048, 2047, rng.randrange(-2048, 2048))))
        if self.style == "zero":
            return (0, 0)
        sigma = self.sigma * (6.0 if self.style == "noisy" else 1.0)
        cos, sin = math.cos(self.phase), math.sin(self.phase)
        value_i = (point[0] * cos - point[1] * sin) * self.scale + rng.gauss(0.0, sigma)
        value_q = (point[1] * cos + point[0] * sin) * self.scale + rng.gauss(0.0, sigma)
        return (saturate(int(round(value_i)), 12), saturate(int(round(value_q)), 12))

    def offset(self):
        """Clean symbols turning by more per symbol than the gain-one loop
        follows on the outer points, within the search's range."""
        rng = self.rng
        self.style = "clean"
        self.rotation = rng.choice((-1, 1)) * rng.uniform(0.12, 0.19)
        self.scale = rng.uniform(0.97, 1.03)
        self.sigma = rng.choice((0.0, 2.0))

    def pair(self):
        levels, grid, _, corner, _ = CONSTELLATIONS[self.code]
        while True:
            level_i = 2 * self.rng.randrange(levels) - levels + 1
            level_q = 2 * self.rng.randrange(levels) - levels + 1
            if corner is None or abs(level_i) < corner or abs(level_q) < corner:
                break
        point = (level_i * grid / 16.0, level_q * grid / 16.0)
        self.phase += self.rotation
        return self.sample(point), self.sample(point)


def write_line(stream, kind, values):
    stream.write("%s %s\n" % (kind, " ".join(str(v) for v in values)))


def write_deposit(stim, channel, record):
    values = [record[k] for k in ("at_pick", "write_phase", "theta", "integ", "write_taps")]
    if record["write_taps"]:
        values.extend(v for tap in record["taps"] for v in tap)
    write_line(stim, "D", values)
    if record["at_pick"]:
        channel.pending_deposit = record
    else:
        channel.engine.deposit(record)


def search_segment(rng, code):
    """Settings of a segment that searches in AUTO_GAIN1 on a turning
    constellation, is seeded unlocked where the gain-one loop cannot follow
    the turn, locks on its first two windows after the seed and is declared
    by the unlock rule."""
    glb = dict(RESET_THRESHOLDS)
    glb.update(lock_var=rng.randrange(1 << 11, 1 << 13), unlock_var=0,
               unlock_pwr=(1 << 30) - 1, sat_limit=65535, acq_timeout=255, plateau_arm=4095,
               search_ring=rng.randrange(2), search_start=rng.randrange(0, 64))
    glb["eq_hold"] = rng.randrange(search_window(glb)[2] - 256, 4096)
    cfg = random_config(rng, code)
    cfg.update(loop_mode=LOOP_AUTO_GAIN1, auto_reacq=0, mu_acq=rng.randrange(12, 20))
    return glb, cfg, search_window(glb)[2] + rng.choice((700, 900))


def offset_segment(rng, glb, cfg):
    """A carrier offset keeps the channel unlocked until the seed, and
    thresholds that a seeded loop meets let it lock after the seed without an
    earlier declaration."""
    glb.update(lock_var=rng.randrange(1 << 11, 1 << 14), lock_pwr=rng.randrange(1 << 14, 1 << 16),
               unlock_var=(1 << 26) - 1, unlock_pwr=(1 << 30) - 1, sat_limit=65535,
               acq_timeout=255, plateau_arm=4095)
    if rng.random() < 0.7:
        glb["eq_hold"] = rng.randrange(search_window(glb)[2] - 256, 4096)
    cfg["mu_acq"] = rng.randrange(12, 20)
    if rng.random() < 0.7:
        cfg["loop_mode"] = LOOP_AUTO_GAIN1


def rotated_segment(rng, code, phase):
    """Settings and phase deposit of a TRK segment whose constellation stands
    72 degrees off the grid, with a loop and taps too slow to move it."""
    glb = dict(RESET_THRESHOLDS)
    glb.update(sat_limit=65535, acq_timeout=255, search_en=rng.randrange(2),
               search_ring=rng.randrange(2))
    cfg = random_config(rng, code)
    cfg.update(loop_mode=LOOP_TRK, loop_kp=15, loop_ki=31, mu_acq=31, mu_trk=31, leak=0,
               auto_reacq=0)
    turn = phase - rng.choice((-0.4, 0.4)) * math.pi
    theta = to_unsigned(int(round(turn / (2 * math.pi) * (1 << 24))), 24)
    deposit = dict(at_pick=1, write_phase=1, theta=theta, integ=0, write_taps=0)
    return glb, cfg, deposit


def write_engine_vectors(rng, count, code, channel, stim, expect):
    """Segments of random length, each with its own settings and a full
    initialization, long enough on some segments to reach lock and armed
    plateau windows. The first segment searches and locks in AUTO_GAIN1 on a
    turning constellation, and the second is declared by the rotated-grid
    rule."""
    source = SymbolSource(rng, code)
    index = 0
    segment = 0
    while index < count:
        deposit = None
        offset_run = False
        if segment == 0:
            glb, cfg, length = search_segment(rng, code)
            source.offset()
        elif segment == 1:
            source.steady(0.0, 0.0)
            glb, cfg, deposit = rotated_segment(rng, code, source.phase)
            length = 300
        else:
            glb, style = random_thresholds(rng)
            cfg = random_config(rng, code)
            if style == "plateau":
                length = rng.choice((2500, 5000))
            else:
                length = rng.choice((300, 800, 2500, 5000))
            searching = glb["search_en"] and cfg["loop_mode"] in (LOOP_AUTO, LOOP_AUTO_GAIN1)
            offset_run = searching and rng.random() < 0.4
            if offset_run:
                offset_segment(rng, glb, cfg)
                source.offset()
            # Some searching segments run on past the seed far enough to lock
            if searching and (offset_run or rng.random() < 0.4):
                length = max(length, search_window(glb)[2] + rng.choice((300, 800, 1500)))
        write_line(stim, "G", [glb[k] for k in GLOBAL_FIELDS])
        write_line(stim, "C", [cfg[k] for k in CONFIG_FIELDS])
        write_line(stim, "I", [INIT_FULL])
        channel.pending_cfg = cfg
        channel.request_init(INIT_FULL)
        if deposit is not None:
            write_deposit(stim, channel, deposit)
        # An offset run keeps its mode, taps and phase to the seed and beyond,
        # and may run past the constellation's share of symbols
        end = index + length if offset_run else min(count, index + length)
        # The first two segments keep their settings to the end
        restart = segment > 1 and not offset_run
        steady = segment > 0 and not offset_run
        while index < end:
            if rng.random() < 1.0 / 800:
                cfg = gains_only(rng, cfg)
                write_line(stim, "C", [cfg[k] for k in CONFIG_FIELDS])
                channel.pending_cfg = cfg
            if rng.random() < 1.0 / 2500 and restart:
                cfg = random_config(rng, code)
                write_line(stim, "C", [cfg[k] for k in CONFIG_FIELDS])
                channel.pending_cfg = cfg
            if rng.random() < 1.0 / 4000 and restart:
                kind = rng.choice((INIT_FULL, INIT_REACQ))
                write_line(stim, "I", [kind])
                channel.request_init(kind)
            if rng.random() < 1.0 / 1500 and steady:
                write_deposit(stim, channel, random_deposit(rng, channel))
            if rng.random() < 1.0 / 400 and steady:
                source.restyle()
            older, newer = source.pair()
            write_line(stim, "S", [older[0], older[1], newer[0], newer[1]])
            out = channel.symbol(older, newer, glb)
            fields = [out[k] for k in ENGINE_FIELDS]
            for tap in channel.engine.taps:
                fields.extend(tap)
            for sample in channel.engine.delay:
                fields.extend(sample)
            expect.write(" ".join(str(v) for v in fields) + "\n")
            index += 1
        segment += 1


GLOBAL_FIELDS = ("lock_var", "unlock_var", "lock_pwr", "unlock_pwr", "plateau_shift",
                 "sat_limit", "acq_timeout", "eq_hold", "plateau_arm", "plateau_horizon",
                 "search_en", "search_ring", "search_start")
CONFIG_FIELDS = ("qam", "mu_acq", "mu_trk", "leak", "ref_tap", "loop_mode", "loop_kp",
                 "loop_ki", "acq_kp", "acq_ki", "auto_reacq")


def random_front_settings(rng):
    return (rng.choice((RESET_AGC_TARGET, rng.randrange(0, 1 << 24))), rng.randrange(0, 32),
            rng.choice((8, rng.randrange(0, 32))), rng.choice((16, rng.randrange(0, 32))),
            rng.choice((RESET_AGC_FAST_LEN, 0, rng.randrange(0, 64), rng.randrange(0, 4096))),
            rng.choice((RESET_AGC_FAST_SHIFT, rng.randrange(0, 32))))


# Register reset values, used for the end-to-end channel records
RESET_AGC_TARGET = 320000
RESET_AGC_FAST_LEN = 256
RESET_AGC_FAST_SHIFT = 10
RESET_CONFIG = dict(qam=1, mu_acq=15, mu_trk=16, leak=0, ref_tap=7, loop_mode=LOOP_AUTO,
                    loop_kp=4, loop_ki=10, acq_kp=1, acq_ki=7, auto_reacq=1)
RESET_THRESHOLDS = dict(lock_var=10240, unlock_var=49152, lock_pwr=81920, unlock_pwr=524288,
                        plateau_shift=4, sat_limit=64, acq_timeout=64, eq_hold=256,
                        plateau_arm=12288, plateau_horizon=4, search_en=1, search_ring=0,
                        search_start=256)


def write_front_vectors(rng, count, stim, expect, chain):
    settings = random_front_settings(rng)
    front = FrontEnd(*settings)
    channel = Channel(RESET_CONFIG)
    queue = []
    write_line(stim, "R", settings)
    amplitude = 4000.0
    phase = 0.0
    step = 0.5
    for index in range(count):
        if index and rng.random() < 1.0 / 1500:
            settings = random_front_settings(rng)
            front = FrontEnd(*settings)
            channel = Channel(RESET_CONFIG)
            queue = []
            write_line(stim, "R", settings)
        if rng.random() < 1.0 / 500:
            amplitude = rng.choice((300.0, 4000.0, 12000.0, 40000.0))
            step = rng.uniform(0.4, 0.6)
        phase += step
        value_i = amplitude * math.cos(phase * math.pi) + rng.gauss(0.0, amplitude / 3)
        value_q = amplitude * math.sin(phase * 1.7) + rng.gauss(0.0, amplitude / 3)
        sample = (saturate(int(round(value_i)), 16), saturate(int(round(value_q)), 16))
        if rng.random() < 0.01:
            sample = (rng.randrange(-32768, 32768), rng.randrange(-32768, 32768))
        write_line(stim, "X", sample)
        outputs = front.push(sample)
        padded = list(outputs) + [(0, 0)] * (2 - len(outputs))
        fields = [len(outputs)] + [v for out in padded for v in out] + list(front.state())
        expect.write(" ".join(str(v) for v in fields) + "\n")

        # The same samples end to end through the engine
        queue.extend(outputs)
        symbol = [0] * len(CHAIN_FIELDS)
        produced = 0
        while len(queue) >= 2:
            out = channel.symbol(queue[0], queue[1], RESET_THRESHOLDS)
            queue = queue[2:]
            symbol = [out[k] for k in CHAIN_FIELDS]
            produced += 1
        assert produced <= 1
        chain.write(" ".join(str(v) for v in [produced] + symbol) + "\n")


CHAIN_FIELDS = ("hard_i", "hard_q", "soft_i", "soft_q", "lock", "flags", "theta")


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols", type=int, default=12000)
    parser.add_argument("--samples", type=int, default=20000)
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)
    with open(args.out / "fe_in.txt", "w") as stim, \
            open(args.out / "fe_exp.txt", "w") as expect, \
            open(args.out / "chan_exp.txt", "w") as chain:
        write_front_vectors(rng, args.samples, stim, expect, chain)
    with open(args.out / "eng_in.txt", "w") as stim, \
            open(args.out / "eng_exp.txt", "w") as expect:
        channel = Channel(RESET_CONFIG)
        for code in (0, 1, 2, 3, 4, 5):
            write_engine_vectors(rng, args.symbols, code, channel, stim, expect)


if __name__ == "__main__":
    main()
