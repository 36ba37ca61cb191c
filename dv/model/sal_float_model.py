#!/usr/bin/env python3
# ============================================================================
# sal_float_model.py: floating-point model of the channel algorithm
# ============================================================================
"""Floating-point model of the Salerno-DEMOD per-channel algorithm.

Usage:
    sal_float_model.py --stim DIR [--channel N] [--set FIELD=VALUE ...]

Every step of the bit-exact algorithm is kept with its structure, gains and
register fields, but computed on real numbers. Values stay in the integer
units of the algorithm (AGC output, equalizer output, 16-bit binary angles
for the detector), so the lock detector compares its statistics with the
same threshold numbers as the registers. Rounding is dropped, and the clamps
that change behaviour (AGC output, tap range, error and output width) are
kept.

The model reads chNN_samples.hex and chNN_symbols.txt as written by
sal_stimulus.py, runs one channel, and reports the lock symbol, the
declarations, the symbol error rate after lock and, for every frequency
search, the peak bin and its margin in dB over the largest power more than
two bins away.
"""

import argparse
import dataclasses
import json
import math
import pathlib
import sys

import numpy as np

# ============================================================================
# Constants
# ============================================================================
TWO_PI         = 2.0 * math.pi
ANGLE16        = 65536.0
NUM_TAPS       = 48
TAP_UNITY      = 65536.0
TAP_LIMIT      = 131072.0 / TAP_UNITY
Z_SCALE        = TAP_UNITY / 4096.0
T2_MAX         = 2047.0
Z_MAX          = 32767.0
ERR_MAX        = 32767.0
AGC_UNITY      = 16384.0
PWR256_RESET   = float(2 ** 30 - 1)
PWR_HIST_DEPTH = 4
AGE_MAX        = 4095
AGC_COUNT_MAX  = 4095
TRIAL_ANGLE    = math.radians(18.0)
CORDIC_SHIFT   = 4096.0
ZERO_ANGLE     = 14587.0
TR_INTEG_LIMIT = 2.0 ** -8
TR_STEP_LIMIT  = 2.0 ** -4

LOOP_ACQ        = 0
LOOP_TRK        = 1
LOOP_AUTO       = 2
LOOP_AUTO_GAIN1 = 3

# code: (levels per axis, grid unit, beta, first missing level, fold level)
CONSTELLATIONS = {
    0: (4, 2862.0, 7155.0, None, None),
    1: (6, 2024.0, 8096.0, 5, 3),
    2: (8, 1397.0, 7334.0, None, None),
    3: (12, 1000.0, 7455.0, 9, 7),
    4: (16, 694.0, 7374.0, None, None),
}
QAM_CODE = {16: 0, 32: 1, 64: 2, 128: 3, 256: 4}

# frequency search
SEARCH_N       = 256
SEARCH_D       = 4
SEARCH_L       = 704
SEARCH_BITS    = 8
SEARCH_GUARD   = 2
RING_COUNT     = 64
SQUARE_SHIFT   = 13
FOURTH_SHIFT   = 18
SQUARE_MAX     = 2.0 ** 17 - 1
FOURTH_MAX     = 2.0 ** 15 - 1


# ============================================================================
# Registers
# ============================================================================
@dataclasses.dataclass
class Config:
    qam:             int   = 1
    loop_mode:       int   = LOOP_AUTO
    auto_reacq:      int   = 1
    mu_acq:          int   = 15
    mu_trk:          int   = 16
    leak:            int   = 0
    ref_tap:         int   = 7
    loop_kp:         int   = 4
    loop_ki:         int   = 10
    acq_kp:          int   = 1
    acq_ki:          int   = 7
    agc_shift:       int   = 14
    tr_kp:           int   = 8
    tr_ki:           int   = 16
    agc_target:      float = 320000.0
    lock_var:        float = 10240.0
    unlock_var:      float = 49152.0
    lock_pwr:        float = 81920.0
    unlock_pwr:      float = 524288.0
    plateau_shift:   int   = 4
    acq_timeout:     int   = 64
    sat_limit:       int   = 64
    agc_fast_len:    int   = 256
    agc_fast_shift:  int   = 10
    eq_hold:         int   = 256
    plateau_arm:     int   = 12288
    plateau_horizon: int   = 4
    search_en:       int   = 1
    search_ring:     int   = 0
    search_start:    int   = 256
    capture_shift:   int   = 5

    # Model-only search variants for study, the defaults are the
    # specification. ring_weight 2 gives the ring weights of search_ring a
    # dead zone of a quarter ring spacing either side of every ring boundary
    # and 0 drops them. search_hold 1 holds the taps at the centre spike while
    # searching, and search_freeze 1 freezes the loop and skips the lock
    # detector while searching, then seeds the integrator whether locked or
    # not, as the plan had it. search_entries sets the capture length in
    # D-symbol entries and the FFT size (a power of two), and search_latency
    # the symbols from the end of the capture to the seed.
    ring_weight:     int   = 1
    search_hold:     int   = 0
    search_freeze:   int   = 0
    search_entries:  int   = SEARCH_N
    search_latency:  int   = SEARCH_L

    # Model-only detector variant. zero_angle 1 gives a detector input that
    # the bit-exact detector shifts to zero (the empty delay line after a full
    # initialization) the angle its vectoring CORDIC then settles on, 14587,
    # where the default gives it no angle.
    zero_angle:      int   = 0

    def registers(self):
        return {
            "CFG0":       (self.qam << 16) | (self.loop_mode << 20) | (self.auto_reacq << 24),
            "CFG1":       (self.mu_acq | (self.mu_trk << 8) | (self.leak << 16) |
                           (self.ref_tap << 24)),
            "CFG2":       (self.loop_kp | (self.loop_ki << 8) | (self.acq_kp << 16) |
                           (self.acq_ki << 24)),
            "FRONT":      self.agc_shift | (self.tr_kp << 8) | (self.tr_ki << 16),
            "AGC_TARGET": int(self.agc_target),
            "LOCK_VAR":   int(self.lock_var),
            "UNLOCK_VAR": int(self.unlock_var),
            "LOCK_PWR":   int(self.lock_pwr),
            "UNLOCK_PWR": int(self.unlock_pwr),
            "LOCK_MISC":  self.plateau_shift | (self.acq_timeout << 8),
            "SAT_LIMIT":  self.sat_limit,
            "AGC_FAST":   self.agc_fast_len | (self.agc_fast_shift << 16),
            "EQ_HOLD":    self.eq_hold,
            "PLATEAU":    self.plateau_arm | (self.plateau_horizon << 16),
            "SEARCH":     self.search_en | (self.search_ring << 1) | (self.search_start << 16),
        }


# ============================================================================
# Stimulus files
# ============================================================================
def read_samples(path):
    words = [int(line, 16) for line in pathlib.Path(path).read_text().split("\n")
             if line and not line.startswith("#")]
    words = np.array(words, dtype=np.int64)
    sample_i = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    sample_q = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return sample_i.astype(float) + 1j * sample_q.astype(float)


def read_constellation(path):
    for line in pathlib.Path(path).read_text().split("\n"):
        if line.startswith("# constellation "):
            return int(line.split()[2])
        if line and not line.startswith("#"):
            break
    return None


def read_settings(path):
    """Config fields of the CFG1, CFG2 and FRONT words in a stimulus header."""
    words = {}
    for line in pathlib.Path(path).read_text().split("\n"):
        if line and not line.startswith("#"):
            break
        fields = line.split()
        if len(fields) == 3 and fields[1] in ("cfg1", "cfg2", "front"):
            words[fields[1]] = int(fields[2])
    settings = {}
    if "cfg1" in words:
        word = words["cfg1"]
        settings.update(mu_acq=word & 0x1F, mu_trk=(word >> 8) & 0x1F, leak=(word >> 16) & 0xF,
                        ref_tap=(word >> 24) & 0x3F)
    if "cfg2" in words:
        word = words["cfg2"]
        settings.update(loop_kp=word & 0xF, loop_ki=(word >> 8) & 0x1F,
                        acq_kp=(word >> 16) & 0xF, acq_ki=(word >> 24) & 0x1F)
    if "front" in words:
        word = words["front"]
        settings.update(agc_shift=word & 0x1F, tr_kp=(word >> 8) & 0x1F,
                        tr_ki=(word >> 16) & 0x1F)
    return settings


def read_symbols(path):
    rows = [line.split() for line in pathlib.Path(path).read_text().split("\n")
            if line and not line.startswith("#")]
    return np.array(rows, dtype=np.int64).reshape(-1, 2)


def clip_complex(value, limit):
    return complex(min(max(value.real, -limit - 1), limit),
                   min(max(value.imag, -limit - 1), limit))


# ============================================================================
# Front end
# ============================================================================
def agc_step(x, gain, shift, cfg):
    """Apply the gain, then move it towards the power target."""
    a = clip_complex(x * gain, T2_MAX)
    power = a.real * a.real + a.imag * a.imag
    gain_next = gain + (cfg.agc_target - power) * 2.0 ** -shift / AGC_UNITY
    gain_next = min(max(gain_next, 1.0 / AGC_UNITY), (2 ** 18 - 1) / AGC_UNITY)
    return a, gain_next


def farrow(h3, h2, h1, h0, mu):
    """Cubic Lagrange interpolant between h2 and h1 at fraction mu."""
    t3 = -h3 + 3 * h2 - 3 * h1 + h0
    t2 = 3 * h3 - 6 * h2 + 3 * h1
    t1 = -2 * h3 - 3 * h2 + 6 * h1 - h0
    y = (6 * h2 + mu * (t1 + mu * (t2 + mu * t3))) / 6.0
    return clip_complex(y, T2_MAX)


def gardner(mid, y, prev):
    """Timing error, positive when the outputs are late."""
    diff = y - prev
    return mid.real * diff.real + mid.imag * diff.imag


def timing_loop(e, integ, cfg):
    """PI loop, in input samples (2^32 in the algorithm)."""
    scaled = e * 2.0 ** -16
    integ = min(max(integ + scaled * 2.0 ** -cfg.tr_ki, -TR_INTEG_LIMIT), TR_INTEG_LIMIT)
    step_adj = min(max(scaled * 2.0 ** -cfg.tr_kp + integ, -TR_STEP_LIMIT), TR_STEP_LIMIT)
    return integ, step_adj


def nco_step(frac, step_adj):
    """Advance by one input sample minus the correction."""
    s = frac + 1.0 - step_adj
    need = int(math.floor(s))
    return s - need, need


def front_end(samples, cfg, trace=None):
    """Turn raw samples into T/2 samples; returns the T/2 array."""
    gain = 1.0
    agc_count = 0
    hist = [0j, 0j, 0j, 0j]
    frac = 0.0
    need = 1
    on_time = True
    prev = 0j
    mid = 0j
    integ = 0.0
    step_adj = 0.0
    out = []

    for x in samples.tolist():
        shift = cfg.agc_fast_shift if agc_count < cfg.agc_fast_len else cfg.agc_shift
        a, gain = agc_step(x, gain, shift, cfg)
        agc_count = min(agc_count + 1, AGC_COUNT_MAX)
        hist = [a] + hist[:3]
        need -= 1
        while need == 0:
            y = farrow(hist[3], hist[2], hist[1], hist[0], frac)
            out.append(y)
            if on_time:
                e = gardner(mid, y, prev)
                integ, step_adj = timing_loop(e, integ, cfg)
                prev = y
                if trace is not None:
                    trace.append((len(out) - 1, e, integ, step_adj, gain))
            else:
                mid = y
            on_time = not on_time
            frac, need = nco_step(frac, step_adj)
    return np.array(out, dtype=complex)


# ============================================================================
# Equalizer
# ============================================================================
def initial_taps(cfg):
    taps = np.zeros(NUM_TAPS, dtype=complex)
    taps[cfg.ref_tap] = 1.0
    return taps


def tap_update(taps, delay, g, mu, leak):
    """w = w - 2^-mu g conj(x), with leakage; returns the clamp count."""
    taps = taps - taps * 2.0 ** -leak if leak else taps.copy()
    taps -= (2.0 ** -mu / TAP_UNITY) * g * np.conj(delay)
    over_i = (taps.real > TAP_LIMIT) | (taps.real < -TAP_LIMIT)
    over_q = (taps.imag > TAP_LIMIT) | (taps.imag < -TAP_LIMIT)
    sat = int(np.count_nonzero(over_i) + np.count_nonzero(over_q))
    if sat:
        taps = (np.clip(taps.real, -TAP_LIMIT, TAP_LIMIT) +
                1j * np.clip(taps.imag, -TAP_LIMIT, TAP_LIMIT))
    return taps, sat


def shift_in(delay, n0, n1):
    delay = np.roll(delay, 2)
    delay[0] = n1
    delay[1] = n0
    return delay


def fir(taps, delay):
    return clip_complex(complex(np.dot(taps, delay)) * Z_SCALE, Z_MAX)


# ============================================================================
# Carrier recovery and slicer
# ============================================================================
def phasor(theta):
    return complex(math.cos(theta), math.sin(theta))


def derotate(z, rot):
    return clip_complex(z * rot.conjugate(), Z_MAX)


def slice_axis(value, levels, grid):
    n = int(math.floor(value / (2 * grid))) + levels // 2
    return min(max(n, 0), levels - 1)


def slicer(zd, qam):
    """Level indices after the cross fold, the decision and beta."""
    levels, grid, beta, corner, fold = CONSTELLATIONS[qam]
    n_i = slice_axis(zd.real, levels, grid)
    n_q = slice_axis(zd.imag, levels, grid)
    v_i = 2 * n_i - levels + 1
    v_q = 2 * n_q - levels + 1
    if corner is not None and abs(v_i) >= corner and abs(v_q) >= corner:
        if abs(zd.real) >= abs(zd.imag):
            v_q = fold if v_q > 0 else -fold
        else:
            v_i = fold if v_i > 0 else -fold
        n_i = (v_i + levels - 1) // 2
        n_q = (v_q + levels - 1) // 2
    decision = complex(v_i * grid, v_q * grid)
    beta_vec = complex(-beta if zd.real < 0 else beta, -beta if zd.imag < 0 else beta)
    return n_i, n_q, decision, beta_vec


def stop_and_go(z, decision, beta_vec, rot):
    """Gated error and flags in the equalizer output frame."""
    ed = z - decision * rot
    es = z - beta_vec * rot
    e = clip_complex(ed, ERR_MAX)
    flag_i = (ed.real < 0) == (es.real < 0)
    flag_q = (ed.imag < 0) == (es.imag < 0)
    g = complex(e.real if flag_i else 0.0, e.imag if flag_q else 0.0)
    return g, e, flag_i, flag_q


def arcsine_detector(zd, decision):
    """Arcsine of the unit vector of Zd conj(D), as a 16-bit angle."""
    u = zd * decision.conjugate()
    magnitude = abs(u)
    if magnitude == 0.0:
        return 0.0
    return math.asin(max(min(u.imag / magnitude, 1.0), -1.0)) * ANGLE16 / TWO_PI


def detector_input_zero(zd, decision):
    """Whether the bit-exact detector's shifted CORDIC input is zero."""
    u = zd * decision.conjugate()
    return 0.0 <= u.real < CORDIC_SHIFT and 0.0 <= u.imag < CORDIC_SHIFT


def phase_loop(theta, integ, eps, pi_form, kp, ki, inc=0.0):
    """Gain-one or PI phase loop, angles in radians; inc is the fixed
    per-symbol step of the gain-one form."""
    eps_rad = eps * TWO_PI / ANGLE16
    if not pi_form:
        return math.remainder(theta + eps_rad + inc, TWO_PI), integ
    integ = math.remainder(integ + eps_rad * 2.0 ** -ki, TWO_PI)
    return math.remainder(theta + eps_rad * 2.0 ** -kp + integ, TWO_PI), integ


def loop_form(cfg, tracking):
    """PI form, gains and lock statistic for the symbol."""
    if cfg.loop_mode == LOOP_TRK:
        return True, cfg.loop_kp, cfg.loop_ki, True
    if cfg.loop_mode == LOOP_AUTO:
        if tracking:
            return True, cfg.loop_kp, cfg.loop_ki, True
        return True, cfg.acq_kp, cfg.acq_ki, True
    if cfg.loop_mode == LOOP_AUTO_GAIN1 and tracking:
        return True, cfg.loop_kp, cfg.loop_ki, False
    return False, 0, 0, False


# ============================================================================
# Frequency search
# ============================================================================
def ring_signs(qam):
    """Sign of the summed Re(a^4) of each ring, from the constellation."""
    levels, _, _, corner, _ = CONSTELLATIONS[qam]
    values = np.arange(-levels + 1, levels, 2)
    sums = np.zeros(RING_COUNT)
    counts = np.zeros(RING_COUNT, dtype=int)
    for v_i in values:
        for v_q in values:
            if corner is not None and abs(v_i) >= corner and abs(v_q) >= corner:
                continue
            ring = (v_i * v_i + v_q * v_q - 2) // 8
            if ring < RING_COUNT:
                sums[ring] += (complex(v_i, v_q) ** 4).real
                counts[ring] += 1
    return [int(np.sign(total)) if count else 0 for total, count in zip(sums, counts)]


RING_SIGN = {code: ring_signs(code) for code in CONSTELLATIONS}


def search_ages(cfg):
    """Ages of the first and last captured symbols and of the seed symbol."""
    first = cfg.search_start
    last = first + cfg.search_entries * SEARCH_D - 1
    seed = last + cfg.search_latency

    # The age saturates, so a later seed would never be reached
    if seed >= AGE_MAX:
        raise ValueError(f"seed age {seed} is beyond the age range ({AGE_MAX})")
    return first, last, seed


def searches(cfg):
    return bool(cfg.search_en) and cfg.loop_mode in (LOOP_AUTO, LOOP_AUTO_GAIN1)


def ring_fourth_power(z, qam, signs, dead_zone=False):
    """Fourth power of Z weighted by the ring signs given, with the clamps of
    the capture."""
    code = qam if qam in CONSTELLATIONS else 0
    grid = CONSTELLATIONS[code][1]
    square = clip_complex(z * z * 2.0 ** -SQUARE_SHIFT, SQUARE_MAX)
    fourth = clip_complex(square * square * 2.0 ** -FOURTH_SHIFT, FOURTH_MAX)
    magnitude = z.real * z.real + z.imag * z.imag
    position = magnitude / (8.0 * grid * grid) + 0.25
    ring = min(int(math.floor(position)), RING_COUNT - 1)
    if dead_zone and abs(position - math.floor(position) - 0.5) > 0.25:
        return 0j
    return signs[ring] * fourth


class Capture:
    """Capture of one search: D-symbol sums rounded to B-bit entries."""

    def __init__(self, cfg):
        self.qam = cfg.qam
        ring = cfg.search_ring and cfg.ring_weight
        self.signs = RING_SIGN.get(cfg.qam, RING_SIGN[0]) if ring else [1] * RING_COUNT
        self.dead_zone = ring and cfg.ring_weight == 2
        self.shift = cfg.capture_shift
        self.total = 0j
        self.entries = np.zeros(cfg.search_entries, dtype=complex)

    def add(self, z, index):
        self.total += ring_fourth_power(z, self.qam, self.signs, self.dead_zone)
        if index % SEARCH_D == SEARCH_D - 1:
            limit = 2.0 ** (SEARCH_BITS - 1)
            scaled = self.total * 2.0 ** -self.shift
            entry = [min(max(math.floor(part + 0.5), -limit), limit - 1)
                     for part in (scaled.real, scaled.imag)]
            self.entries[index // SEARCH_D] = complex(*entry)
            self.total = 0j

    def peak(self):
        """Signed peak bin (the smaller index of equal powers) and its margin
        in dB over the largest power outside the guard bins."""
        size = len(self.entries)
        spectrum = np.fft.fft(self.entries) / size
        power = np.abs(spectrum) ** 2
        signed = np.roll(power, size // 2)
        best = int(np.argmax(signed)) - size // 2
        distance = np.abs((np.arange(size) - best + size // 2) % size - size // 2)
        rest = power[distance > SEARCH_GUARD].max()
        peak = power[best % size]
        margin = 10.0 * math.log10(peak / rest) if rest > 0 and peak > 0 else float("inf")
        return best, margin


def seed_angle(bin_index, entries=SEARCH_N):
    """Per-symbol phase step of a peak bin in radians, wrap24(bin * 2^12) at
    the specified capture size."""
    return math.remainder(bin_index * TWO_PI / (4 * entries * SEARCH_D), TWO_PI)


# ============================================================================
# Lock detector
# ============================================================================
@dataclasses.dataclass
class LockState:
    locked:      bool  = False
    tracking:    bool  = False
    win_count:   int   = 0
    eps_sum:     float = 0.0
    eps_sq_sum:  float = 0.0
    var_sum:     float = 0.0
    pwr64:       float = 0.0
    pwr256:      float = 0.0
    pwr_hist:    list  = dataclasses.field(default_factory=lambda: [PWR256_RESET] * PWR_HIST_DEPTH)
    age:         int   = 0
    sat_sum:     int   = 0
    flag_sum:    int   = 0
    lock_run:    int   = 0
    bad_run:     int   = 0
    acq_windows: int   = 0
    seed:        float = 0.0
    trial_pos64: float = 0.0
    trial_neg64: float = 0.0
    trial_run:   int   = 0
    eps_mean:    float = 0.0


def plateau_armed(st, cfg):
    horizon = min(cfg.plateau_horizon, PWR_HIST_DEPTH)
    j = st.acq_windows
    return (horizon > 0 and j >= horizon and
            (j - horizon) * 256 >= cfg.eq_hold + cfg.plateau_arm), horizon


# Decision-error power shift per constellation code, to 32-QAM grid units
PWR_SHIFT = {0: 11, 1: 10, 2: 9, 3: 8, 4: 7}

# Eps-variance shift per constellation code, to 16- and 32-QAM
VAR_SHIFT = {0: 0, 1: 0, 2: 1, 3: 2, 4: 3}
EPS_MEAN_MAX = 2047.0


def error_power(e, cfg):
    return min((e.real * e.real + e.imag * e.imag) / 2.0 ** PWR_SHIFT.get(cfg.qam, 11), 2.0 ** 21)


def trial_powers(zd, cfg, lag=0.0):
    """Decision-error powers of Zd turned by +18 and -18 degrees and back by
    the lag (16-bit angle units), a first-order turn as in the bit-exact
    model."""
    lag_rad = lag * TWO_PI / ANGLE16
    cos, sin = math.cos(TRIAL_ANGLE), math.sin(TRIAL_ANGLE)
    powers = []
    for sign in (1.0, -1.0):
        pair = complex(cos + sign * lag_rad * sin, sign * (sin - sign * lag_rad * cos))
        turned = clip_complex(zd * pair, Z_MAX)
        decision = slicer(turned, cfg.qam)[2]
        powers.append(error_power(clip_complex(turned - decision, ERR_MAX), cfg))
    return powers


def trial_rotated(st, cfg):
    """Rotated-grid test of a 64-symbol window."""
    trial = min(st.trial_pos64, st.trial_neg64)
    return trial <= cfg.lock_pwr and trial < st.pwr64 / 2.0


def lock_detector(st, eps, e, sat, flags, pwr_stat, cfg, report, trial_q=(0.0, 0.0)):
    """Window statistics and rules, returns (declare, lock_now)."""
    q = error_power(e, cfg)
    st.eps_sum += eps
    st.eps_sq_sum += eps * eps / 256.0
    st.pwr64 += q
    st.pwr256 += q
    st.trial_pos64 += trial_q[0]
    st.trial_neg64 += trial_q[1]
    st.sat_sum = min(st.sat_sum + sat, 65535)
    st.flag_sum += flags
    declare = False
    lock_now = False

    # 64-symbol window
    if st.win_count % 64 == 63:
        mean = st.eps_sum / 64.0
        var64 = max(st.eps_sq_sum / 64.0 - mean * mean / 256.0, 0.0)
        var64 *= 2 ** VAR_SHIFT.get(cfg.qam, 0)
        st.var_sum += var64
        good = (st.pwr64 <= cfg.lock_pwr) if pwr_stat else (var64 <= cfg.lock_var)
        if not st.locked:
            st.lock_run = min(st.lock_run + 1, 2) if good else 0
            lock_now = st.lock_run == 2
        st.seed = math.remainder(mean * TWO_PI / ANGLE16, TWO_PI)
        st.eps_mean = min(max(mean, -EPS_MEAN_MAX - 1), EPS_MEAN_MAX)
        rotated = trial_rotated(st, cfg)
        st.trial_run = min(st.trial_run + 1, 2) if rotated else 0
        if st.trial_run == 2:
            declare = True
            report["causes"].append("rotated")
        report["var64"].append(var64)
        report["pwr64"].append(st.pwr64)
        report["trial"].append((st.pwr64, st.trial_pos64, st.trial_neg64, st.locked, var64))
        st.eps_sum = st.eps_sq_sum = st.pwr64 = 0.0
        st.trial_pos64 = st.trial_neg64 = 0.0

    # 256-symbol window
    if st.win_count == 255:
        if st.locked:
            bad = (st.pwr256 > cfg.unlock_pwr) if pwr_stat else (st.var_sum > cfg.unlock_var)
            report["armed"].append(False)
        else:
            armed, horizon = plateau_armed(st, cfg)
            bad = False
            if armed:
                ref = st.pwr_hist[horizon - 1]
                bad = st.pwr256 >= ref - math.floor(ref / 2 ** cfg.plateau_shift)
            report["armed"].append(armed)
            st.acq_windows = min(st.acq_windows + 1, 255)
        st.bad_run = min(st.bad_run + 1, 2) if bad else 0
        if st.bad_run == 2 or st.sat_sum > cfg.sat_limit:
            if not declare:
                report["causes"].append("sat" if st.sat_sum > cfg.sat_limit else
                                        "unlock" if st.locked else "plateau")
            declare = True
        if not st.locked and st.acq_windows >= cfg.acq_timeout:
            if not declare:
                report["causes"].append("timeout")
            declare = True
        report["mer"].append(st.pwr256)
        report["var_sum"].append(st.var_sum)
        report["update_rate"].append(st.flag_sum)
        st.pwr_hist = [st.pwr256] + st.pwr_hist[:PWR_HIST_DEPTH - 1]
        st.pwr256 = st.var_sum = 0.0
        st.sat_sum = st.flag_sum = 0

    st.win_count = (st.win_count + 1) % 256
    st.age = min(st.age + 1, AGE_MAX)

    if declare:
        st.locked = False
        st.tracking = cfg.loop_mode == LOOP_TRK
        st.lock_run = st.bad_run = st.trial_run = st.acq_windows = 0
    elif lock_now:
        st.locked = True
        st.lock_run = st.bad_run = st.acq_windows = 0
    return declare, lock_now


# ============================================================================
# Channel
# ============================================================================
@dataclasses.dataclass
class Force:
    """A state deposited at the start of a symbol's slot.

    The taps are turned by taps_deg and rounded to the tap format, and
    theta_deg is added to the phase accumulator. symbol counts from the
    stream start, or from the first lock when after_lock is set.
    """
    symbol:     int
    taps_deg:   float = 72.0
    theta_deg:  float = 0.0
    after_lock: bool  = False


def rotate_taps(taps, degrees):
    turned = taps * complex(math.cos(math.radians(degrees)), math.sin(math.radians(degrees)))
    return np.round(turned * TAP_UNITY) / TAP_UNITY


def initial_state(cfg):
    st = LockState()
    st.tracking = cfg.loop_mode == LOOP_TRK
    return st


def run_channel(t2, cfg, force=None):
    """Run the engine over T/2 samples and return per-symbol traces."""
    num_symbols = len(t2) // 2
    taps = initial_taps(cfg)
    delay = np.zeros(NUM_TAPS, dtype=complex)
    theta = 0.0
    integ = 0.0
    pend_g = 0j
    pend_flags = 0
    pend_mu = cfg.mu_acq
    st = initial_state(cfg)
    report = {"var64": [], "pwr64": [], "trial": [], "mer": [], "var_sum": [], "update_rate": [],
              "armed": [], "causes": []}
    hard = np.zeros((num_symbols, 2), dtype=np.int64)
    lock = np.zeros(num_symbols, dtype=bool)
    tracking = np.zeros(num_symbols, dtype=bool)
    soft = np.zeros(num_symbols, dtype=complex)
    eps_trace = np.zeros(num_symbols)
    err_trace = np.zeros(num_symbols)
    theta_trace = np.zeros(num_symbols)
    integ_trace = np.zeros(num_symbols)
    flag_trace = np.zeros((num_symbols, 2), dtype=bool)
    searching_trace = np.zeros(num_symbols, dtype=bool)
    declares = []
    locks = []
    forced = []
    search_log = []
    reacq = False
    search_on = searches(cfg)
    capture_first, capture_last, seed_age = search_ages(cfg)
    capture = Capture(cfg)
    found = None

    for k in range(num_symbols):
        # reacquire
        if reacq:
            taps = initial_taps(cfg)
            theta = integ = 0.0
            pend_g = 0j
            pend_flags = 0
            st = initial_state(cfg)
            capture = Capture(cfg)
            found = None
            reacq = False

        # forced state
        if force is not None and not forced:
            start = (locks[0] if locks else None) if force.after_lock else 0
            if start is not None and k == start + force.symbol:
                taps = rotate_taps(taps, force.taps_deg)
                theta = math.remainder(theta + math.radians(force.theta_deg), TWO_PI)
                forced.append(k)

        # pending tap update
        sat = 0
        if pend_flags:
            taps, sat = tap_update(taps, delay, pend_g, pend_mu, cfg.leak)

        # filter
        delay = shift_in(delay, t2[2 * k], t2[2 * k + 1])
        z = fir(taps, delay)

        # derotate, slice, stop-and-go
        rot = phasor(theta)
        zd = derotate(z, rot)
        n_i, n_q, decision, beta_vec = slicer(zd, cfg.qam)
        g, e, flag_i, flag_q = stop_and_go(z, decision, beta_vec, rot)
        searching = search_on and st.age <= seed_age
        if st.age < cfg.eq_hold or (searching and cfg.search_hold):
            g = 0j
            flag_i = flag_q = False
        pend_g = g
        pend_flags = int(flag_i) + int(flag_q)
        pend_mu = cfg.mu_trk if st.locked else cfg.mu_acq
        eps = arcsine_detector(zd, decision)
        if cfg.zero_angle and detector_input_zero(zd, decision):
            eps = ZERO_ANGLE

        # Capture while searching, and the seed at its age, which replaces
        # the loop's integrator ahead of the lock detector when unlocked
        if searching:
            if capture_first <= st.age <= capture_last:
                capture.add(z, st.age - capture_first)
            if st.age == capture_last:
                found = capture.peak()
        if searching and cfg.search_freeze:
            if st.age == seed_age:
                integ = seed_angle(found[0], cfg.search_entries)
                search_log.append({"capture_end": k - cfg.search_latency, "seed_symbol": k,
                                   "bin": found[0], "margin_db": found[1], "applied": True})
            st.age = min(st.age + 1, AGE_MAX)
            declare = lock_now = False
        else:
            pi_form, kp, ki, pwr_stat = loop_form(cfg, st.tracking)
            inc = integ if cfg.loop_mode == LOOP_AUTO_GAIN1 else 0.0
            theta, integ = phase_loop(theta, integ, eps, pi_form, kp, ki, inc)
            if searching and st.age == seed_age:
                search_log.append({"capture_end": k - cfg.search_latency, "seed_symbol": k,
                                   "bin": found[0], "margin_db": found[1],
                                   "applied": not st.locked})
                if not st.locked:
                    integ = seed_angle(found[0], cfg.search_entries)
            # AUTO_GAIN1 in gain-one form takes every window mean into its
            # increment, except on the symbol that applies the seed
            window_add = (cfg.loop_mode == LOOP_AUTO_GAIN1 and not pi_form
                          and st.win_count % 64 == 63
                          and not (searching and st.age == seed_age and not st.locked))
            trial_q = trial_powers(zd, cfg, 0.0 if pi_form else st.eps_mean)
            declare, lock_now = lock_detector(st, eps, e, sat, pend_flags, pwr_stat, cfg,
                                              report, trial_q)
            if window_add and not declare:
                integ = math.remainder(integ + st.seed, TWO_PI)
        if declare:
            declares.append(k)
            if cfg.auto_reacq:
                reacq = True
        elif lock_now:
            locks.append(k)
            if cfg.loop_mode in (LOOP_AUTO, LOOP_AUTO_GAIN1):
                st.tracking = True

        hard[k] = (n_i, n_q)
        soft[k] = zd
        lock[k] = st.locked
        tracking[k] = st.tracking
        eps_trace[k] = eps
        err_trace[k] = abs(e) ** 2
        theta_trace[k] = theta
        integ_trace[k] = integ
        flag_trace[k] = (flag_i, flag_q)
        searching_trace[k] = searching

    return {"hard": hard, "soft": soft, "lock": lock, "tracking": tracking, "eps": eps_trace,
            "err": err_trace, "theta": theta_trace, "integ": integ_trace, "flags": flag_trace,
            "declares": declares, "locks": locks, "forced": forced, "report": report,
            "taps": taps, "searching": searching_trace, "searches": search_log}


# ============================================================================
# Symbol error rate
# ============================================================================
def levels_to_complex(indices, qam):
    levels = CONSTELLATIONS[qam][0]
    values = 2 * indices - levels + 1
    return values[:, 0] + 1j * values[:, 1]


def align(out_sym, tx_sym, begin, max_lag=64):
    """Lag d (output k is transmitted k - d) and quarter turns, by correlation."""
    best = (-1.0, 0, 0j)
    k = np.arange(begin, len(out_sym))
    for lag in range(-max_lag, max_lag + 1):
        src = k - lag
        valid = (src >= 0) & (src < len(tx_sym))
        corr = np.vdot(tx_sym[src[valid]], out_sym[k[valid]])
        if abs(corr) > best[0]:
            best = (abs(corr), lag, corr)
    _, lag, corr = best
    quarter = int(round(np.angle(corr) / (math.pi / 2))) % 4
    return lag, quarter


def symbol_error_rate(hard, tx_indices, qam, start, skip=0, block=256):
    """SER from symbol start + skip to the end, lag and rotation resolved.

    The quarter turn is resolved again in every block, so that a cycle slip
    costs only its own errors, and every change is counted as a slip.
    """
    out_sym = levels_to_complex(hard, qam)
    tx_sym = levels_to_complex(tx_indices, qam)
    begin = start + skip
    if begin >= len(out_sym) - 128:
        return None
    lag, quarter = align(out_sym, tx_sym, begin)
    errors = 0
    count = 0
    slips = 0
    previous = quarter
    for first in range(begin, len(out_sym), block):
        k = np.arange(first, min(first + block, len(out_sym)))
        src = k - lag
        valid = (src >= 0) & (src < len(tx_sym))
        if not valid.any():
            continue
        rx = out_sym[k[valid]]
        tx = tx_sym[src[valid]]
        turn = int(round(np.angle(np.vdot(tx, rx)) / (math.pi / 2))) % 4
        slips += int(turn != previous)
        previous = turn
        errors += int(np.count_nonzero(np.rint(rx * (1j ** -turn)) != tx))
        count += int(np.count_nonzero(valid))
    return {"lag": lag, "quarter": quarter, "symbols": count, "errors": errors,
            "ser": errors / max(count, 1), "slips": slips}


def rolling_ser(hard, tx_indices, qam, lag, quarter, window=256):
    """SER per window of output symbols for a fixed lag and rotation."""
    out_sym = levels_to_complex(hard, qam) * (1j ** -quarter)
    tx_sym = levels_to_complex(tx_indices, qam)
    rates = []
    for begin in range(0, len(out_sym) - window + 1, window):
        k = np.arange(begin, begin + window)
        src = k - lag
        valid = (src >= 0) & (src < len(tx_sym))
        wrong = np.rint(out_sym[k[valid]]) != tx_sym[src[valid]]
        rates.append(float(np.mean(wrong)) if valid.any() else float("nan"))
    return rates


# ============================================================================
# Main
# ============================================================================
def parse_overrides(text):
    values = {}
    for item in text or []:
        key, value = item.split("=", 1)
        values[key] = float(value) if "." in value else int(value, 0)
    return values


def run(stim, channel, cfg, force=None, skip=256, t2=None):
    stim = pathlib.Path(stim)
    tx = read_symbols(stim / f"ch{channel:02d}_symbols.txt")
    if t2 is None:
        t2 = front_end(read_samples(stim / f"ch{channel:02d}_samples.hex"), cfg)
    result = run_channel(t2, cfg, force)
    first_lock = result["locks"][0] if result["locks"] else None

    # SER from the first lock that no declaration follows
    final_lock = None
    for k in result["locks"]:
        if not any(d > k for d in result["declares"]):
            final_lock = k
            break
    ser = None
    if final_lock is not None:
        ser = symbol_error_rate(result["hard"], tx, cfg.qam, final_lock + 1, skip)
    result.update({"first_lock": first_lock, "final_lock": final_lock, "ser": ser,
                   "num_symbols": len(result["hard"]), "tx": tx})
    return result


def summarize(result, cfg):
    return {
        "symbols":    result["num_symbols"],
        "first_lock": result["first_lock"],
        "final_lock": result["final_lock"],
        "locks":      result["locks"],
        "declares":   result["declares"],
        "causes":     result["report"]["causes"],
        "forced":     result["forced"],
        "searches":   result["searches"],
        "ser":        result["ser"],
        "registers":  {key: hex(value) for key, value in cfg.registers().items()},
    }


# ============================================================================
# Flag comparison
# ============================================================================
def read_flag_trace(path):
    """Per-symbol flags from a trace of lines "symbol flag_i flag_q ...".

    An unparsed line raises, so that a broken trace never reads as agreement.
    """
    flags = {}
    for number, line in enumerate(pathlib.Path(path).read_text().split("\n"), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split()
        try:
            symbol, flag_i, flag_q = int(fields[0]), int(fields[1]), int(fields[2])
        except (IndexError, ValueError):
            raise ValueError(f"{path}:{number}: unparsed line '{line}'") from None
        if flag_i not in (0, 1) or flag_q not in (0, 1) or symbol in flags:
            raise ValueError(f"{path}:{number}: bad or repeated symbol '{line}'")
        flags[symbol] = (bool(flag_i), bool(flag_q))
    return flags


def compare_flags(model_flags, trace_flags, first, count):
    """Agreeing flag components over [first, first + count), or None if short."""
    symbols = range(first, first + count)
    if first + count > len(model_flags) or any(k not in trace_flags for k in symbols):
        return None
    agree_i = sum(int(model_flags[k][0] == trace_flags[k][0]) for k in symbols)
    agree_q = sum(int(model_flags[k][1] == trace_flags[k][1]) for k in symbols)
    differ = [k for k in symbols if tuple(model_flags[k]) != trace_flags[k]]
    return {"first_mismatch": differ[0] if differ else None,
            "first": first, "last": first + count - 1, "compared": 2 * count,
            "agree": agree_i + agree_q, "agree_i": agree_i, "agree_q": agree_q,
            "fraction": (agree_i + agree_q) / (2.0 * count)}


# ============================================================================
# One-step comparison
# ============================================================================
PHASE_FULL   = float(2 ** 24)
PHASOR_UNITY = 16384.0
ANGLE_UNITS  = ANGLE16 / TWO_PI
SQRT2        = math.sqrt(2.0)
FLOAT_SLACK  = 1e-6
CORDIC_TRUNC = 13
FAIL_SHOWN   = 10


def read_paper_trace(path):
    """Per-symbol (flag_i, flag_q, eps, theta) from "symbol flag_i flag_q eps theta lock"."""
    trace = {}
    for number, line in enumerate(pathlib.Path(path).read_text().split("\n"), 1):
        if not line.strip() or line.startswith("#"):
            continue
        try:
            symbol, flag_i, flag_q, eps, theta = (int(v) for v in line.split()[:5])
        except ValueError:
            raise ValueError(f"{path}:{number}: unparsed line '{line}'") from None
        if flag_i not in (0, 1) or flag_q not in (0, 1) or symbol in trace:
            raise ValueError(f"{path}:{number}: bad or repeated symbol '{line}'")
        trace[symbol] = (flag_i, flag_q, eps, theta)
    if sorted(trace) != list(range(len(trace))):
        raise ValueError(f"{path}: symbols are not numbered from 0 without gaps")
    return trace


def read_sample_words(path):
    samples = read_samples(path)
    return [(int(x.real), int(x.imag)) for x in samples.tolist()]


def phasor_error_bound(ref):
    """Largest |CORDIC phasor - exp(j theta)| over every 24-bit theta.

    The distance from a fixed point to an arc shorter than half a circle
    peaks at one of its ends, so the two ends of every 256-step bin of theta
    that share a 16-bit CORDIC angle are enough.
    """
    worst = 0.0
    for angle in range(1 << 16):
        cos, sin = ref.rotate_phasor(angle << 8)
        fixed = complex(cos, sin) / PHASOR_UNITY
        for low in (0, 255):
            exact = phasor(TWO_PI * ((angle << 8) + low) / PHASE_FULL)
            worst = max(worst, abs(fixed - exact))
    return worst


def vectoring_table_error(ref):
    """Sum of the rounding errors of the CORDIC angle table, 16-bit units."""
    return sum(abs(step - math.atan(2.0 ** -stage) * ANGLE_UNITS)
               for stage, step in enumerate(ref.ATAN))


def traced_channel(ref, settings):
    """A twin channel whose results carry the engine state before the symbol."""

    class TracedEngine(ref.Engine):
        def symbol(self, older, newer, cfg, glb):
            before = {"taps": list(self.taps), "delay": list(self.delay),
                      "state": dict(self.st)}
            out = super().symbol(older, newer, cfg, glb)
            out["before"] = before
            return out

    channel = ref.Channel(settings)
    channel.engine = TracedEngine()
    return channel


def twin_symbols(ref, samples, cfg):
    """Run the twin front end and channel, yielding (older, newer, result)."""
    front = ref.FrontEnd(int(cfg.agc_target), cfg.agc_shift, cfg.tr_kp, cfg.tr_ki,
                         cfg.agc_fast_len, cfg.agc_fast_shift)
    settings = {name: getattr(cfg, name) for name in ref.CONFIG_FIELDS}
    thresholds = {name: int(getattr(cfg, name)) for name in ref.GLOBAL_FIELDS}
    channel = traced_channel(ref, settings)
    queue = []
    for sample in samples:
        queue.extend(front.push(sample))
        while len(queue) >= 2:
            older, newer = queue[0], queue[1]
            queue = queue[2:]
            yield older, newer, channel.symbol(older, newer, thresholds)


def float_step(before, older, newer, code):
    """Symbol in floating point from the bit-exact state before it."""
    state = before["state"]
    taps = np.array([complex(*w) for w in before["taps"]]) / TAP_UNITY
    delay = np.array([complex(*x) for x in before["delay"]])
    sat = 0
    if state["pend_flags"]:
        taps, sat = tap_update(taps, delay, complex(state["g_i"], state["g_q"]),
                               state["pend_mu"], state["pend_leak"])
    delay = shift_in(delay, complex(*older), complex(*newer))
    z = fir(taps, delay)
    rot = phasor(TWO_PI * state["theta"] / PHASE_FULL)
    zd = derotate(z, rot)
    n_i, n_q, decision, beta_vec = slicer(zd, code)
    ed = z - decision * rot
    es = z - beta_vec * rot
    return {"sat": sat, "z": z, "zd": zd, "hard": (n_i, n_q), "decision": decision,
            "ed": ed, "es": es,
            "flags": ((ed.real < 0) == (es.real < 0), (ed.imag < 0) == (es.imag < 0)),
            "eps": arcsine_detector(zd, decision)}


def fixed_step(ref, out, code):
    """Bit-exact decision, errors and detector inputs of one twin result."""
    levels, grid, beta, _, _ = ref.CONSTELLATIONS[code]
    z = (out["z_i"], out["z_q"])
    zd = (out["zd_i"], out["zd_q"])
    decision = tuple((2 * n - levels + 1) * grid for n in (out["hard_i"], out["hard_q"]))
    sato = tuple(-beta if v < 0 else beta for v in zd)
    dec_rot = ref.rotate_by_phasor(decision, out["cos"], out["sin"])
    sato_rot = ref.rotate_by_phasor(sato, out["cos"], out["sin"])
    return {"z": complex(*z), "zd": complex(*zd), "hard": (out["hard_i"], out["hard_q"]),
            "decision": complex(*decision),
            "ed": complex(z[0] - dec_rot[0], z[1] - dec_rot[1]),
            "es": complex(z[0] - sato_rot[0], z[1] - sato_rot[1]),
            "flags": (bool(out["flags"] & 1), bool(out["flags"] & 2)),
            "phasor": complex(out["cos"], out["sin"]) / PHASOR_UNITY, "eps": out["eps"]}


def step_bounds(before, older, newer, out, real, code, phasor_bound, table_error):
    """Per-component bounds on |bit-exact - real| for Z, Zd, ed, es and eps."""
    state = before["state"]
    levels, grid, beta, corner, _ = CONSTELLATIONS[code]

    # taps, Z
    tap_error = 0.0
    if state["pend_flags"]:
        tap_error = ((0.5 if state["pend_mu"] else 0.0) + (1.0 if state["pend_leak"] else 0.0) +
                     (1.0 if out["sat_count"] or real["sat"] else 0.0))
    delay = [newer, older] + before["delay"][:NUM_TAPS - 2]
    spread = sum(abs(x[0]) + abs(x[1]) for x in delay) / 4096.0
    z_bound = tap_error * spread + 0.5 + FLOAT_SLACK

    # Zd, ed, es
    fixed_phasor = abs(complex(out["cos"], out["sin"])) / PHASOR_UNITY
    zd_bound = SQRT2 * z_bound * fixed_phasor + abs(real["z"]) * phasor_bound + 0.5
    ed_bound = z_bound + abs(real["decision"]) * phasor_bound + 0.5
    es_bound = z_bound + SQRT2 * beta * phasor_bound + 0.5

    # slicer boundaries, including the corner fold
    zd = real["zd"]
    thresholds = [(2 * j - levels) * grid for j in range(1, levels)]
    near = any(abs(v - t) <= zd_bound for v in (zd.real, zd.imag) for t in thresholds)
    if corner is not None:
        edge = (corner - 1) * grid
        near = near or (abs(zd.real) + zd_bound >= edge and abs(zd.imag) + zd_bound >= edge and
                        abs(abs(zd.real) - abs(zd.imag)) <= 2.0 * zd_bound)

    # eps: Zd error, the >>> 12 of u, thirteen truncated CORDIC stages, the
    # residual angle of the last stage and the angle table
    eps_bound = None
    zd_fixed = abs(complex(out["zd_i"], out["zd_q"]))
    scaled = zd_fixed * abs(real["decision"]) / 4096.0
    least = scaled - (CORDIC_TRUNC + 1) * SQRT2
    if zd_fixed > 0.0 and least > 0.0:
        ratios = (SQRT2 * zd_bound / zd_fixed, SQRT2 / scaled, SQRT2 / least)
        if max(ratios) < 1.0:
            eps_bound = (ANGLE_UNITS * (math.asin(ratios[0]) + math.asin(ratios[1]) +
                                        2 * CORDIC_TRUNC * math.asin(ratios[2]) +
                                        math.atan(2.0 ** -CORDIC_TRUNC)) +
                         table_error + FLOAT_SLACK)
    return {"z": z_bound, "zd": zd_bound, "ed": ed_bound, "es": es_bound, "eps": eps_bound,
            "slicer": near}


def one_step_compare(stim, channel, cfg, trace_path):
    """Twin against the class-model trace, then every symbol after the hold
    recomputed in floating point from the twin's state before it."""
    import sal_model_ref as ref

    stim = pathlib.Path(stim)
    trace = read_paper_trace(trace_path)
    code = ref.constellation(cfg.qam)
    phasor_bound = phasor_error_bound(ref)
    table_error = vectoring_table_error(ref)
    samples = read_sample_words(stim / f"ch{channel:02d}_samples.hex")

    tally = {"symbols": 0, "twin_differ": 0, "twin_first": None, "held": 0, "compared": 0,
             "first": None, "last": None, "outside": 0, "outside_agree": 0, "boundary": 0,
             "boundary_agree": 0, "boundary_slicer": 0, "agree_i": 0, "agree_q": 0,
             "slicer": 0,
             "hard_differ": 0, "eps_checked": 0, "eps_unbounded": 0, "eps_outside": 0,
             "bound_broken": 0}
    worst = {"z": 0.0, "zd": 0.0, "ed": 0.0, "es": 0.0, "eps": 0.0}
    largest = {"z": 0.0, "ed": 0.0, "es": 0.0}
    failures = []

    for older, newer, out in twin_symbols(ref, samples, cfg):
        k = out["index"]
        tally["symbols"] += 1

        # twin against the class model
        model = trace.get(k)
        mine = (out["flags"] & 1, out["flags"] >> 1, out["eps"], out["theta_in"])
        if model != mine:
            tally["twin_differ"] += 1
            if tally["twin_first"] is None:
                tally["twin_first"] = (k, model, mine)
        if out["hold"]:
            tally["held"] += 1
            continue

        # one step in floating point
        before = out["before"]
        real = float_step(before, older, newer, code)
        fixed = fixed_step(ref, out, code)
        bound = step_bounds(before, older, newer, out, real, code, phasor_bound, table_error)
        tally["compared"] += 1
        tally["first"] = k if tally["first"] is None else tally["first"]
        tally["last"] = k
        for name in largest:
            largest[name] = max(largest[name], bound[name])

        # bound check on the quantities that decide the flags
        checks = [("z", fixed["z"] - real["z"])]
        same_decision = fixed["hard"] == real["hard"]
        if same_decision:
            checks += [("zd", fixed["zd"] - real["zd"]), ("ed", fixed["ed"] - real["ed"]),
                       ("es", fixed["es"] - real["es"])]
        for name, error in checks:
            ratio = max(abs(error.real), abs(error.imag)) / bound[name]
            worst[name] = max(worst[name], ratio)
            if ratio > 1.0:
                tally["bound_broken"] += 1
                failures.append(f"symbol {k}: |{name} bit-exact - real| {abs(error):.3f} "
                                f"over the bound {bound[name]:.3f}")

        # decisions
        if bound["slicer"]:
            tally["slicer"] += 1
        elif not same_decision:
            tally["hard_differ"] += 1
            failures.append(f"symbol {k}: decision bit-exact {fixed['hard']}, real {real['hard']}, "
                            f"Zd {real['zd']:.1f}, bound {bound['zd']:.2f}")

        # flags
        for part, name in enumerate(("i", "q")):
            agree = fixed["flags"][part] == real["flags"][part]
            tally["agree_" + name] += int(agree)
            ed = (real["ed"].real, real["ed"].imag)[part]
            es = (real["es"].real, real["es"].imag)[part]
            if bound["slicer"] or abs(ed) <= bound["ed"] or abs(es) <= bound["es"]:
                tally["boundary"] += 1
                tally["boundary_agree"] += int(agree)
                tally["boundary_slicer"] += int(bound["slicer"])
                continue
            tally["outside"] += 1
            tally["outside_agree"] += int(agree)
            if not agree:
                failures.append(f"symbol {k} flag_{name}: bit-exact {int(fixed['flags'][part])}, "
                                f"real {int(real['flags'][part])}, ed {ed:.2f} es {es:.2f}, "
                                f"bounds {bound['ed']:.2f} {bound['es']:.2f}")

        # detector
        if bound["slicer"] or bound["eps"] is None:
            tally["eps_unbounded"] += 1
        else:
            tally["eps_checked"] += 1
            gap = abs(fixed["eps"] - real["eps"])
            worst["eps"] = max(worst["eps"], gap / bound["eps"])
            if gap > bound["eps"]:
                tally["eps_outside"] += 1
                failures.append(f"symbol {k}: eps bit-exact {fixed['eps']}, "
                                f"real {real['eps']:.2f}, bound {bound['eps']:.2f}")

    if tally["symbols"] != len(trace):
        failures.append(f"twin gives {tally['symbols']} symbols, the trace {len(trace)}")
    if tally["twin_differ"]:
        failures.append(f"twin and class model differ on {tally['twin_differ']} symbols, first "
                        f"(symbol, model, twin) {tally['twin_first']}")
    if tally["compared"] == 0:
        failures.append("no symbol after the hold")
    return {"tally": tally, "worst": worst, "largest": largest, "failures": failures,
            "phasor_bound": phasor_bound, "table_error": table_error}


def print_one_step(result):
    tally = result["tally"]
    worst = result["worst"]
    largest = result["largest"]
    compared = 2 * tally["compared"]
    agree = tally["agree_i"] + tally["agree_q"]
    print(f"one-step: twin against the class model, {tally['symbols'] - tally['twin_differ']} "
          f"of {tally['symbols']} symbols identical (flags, eps, theta)")
    print(f"one-step: symbols {tally['first']} to {tally['last']} outside the hold, "
          f"{tally['compared']} symbols, {compared} flag components ({tally['held']} held)")
    print(f"one-step: phasor error {result['phasor_bound']:.3e}, angle table error "
          f"{result['table_error']:.3f}, largest bounds Z {largest['z']:.2f} "
          f"ed {largest['ed']:.2f} es {largest['es']:.2f}")
    print(f"one-step: worst error over bound Z {worst['z']:.3f} Zd {worst['zd']:.3f} "
          f"ed {worst['ed']:.3f} es {worst['es']:.3f} eps {worst['eps']:.3f}")
    print(f"one-step: {tally['slicer']} symbols within the bound of a slicer boundary, "
          f"{tally['hard_differ']} decisions differ outside it")
    outside = tally["outside"]
    print(f"one-step: components outside the bound, {tally['outside_agree']} of {outside} agree "
          f"({100.0 * tally['outside_agree'] / max(outside, 1):.2f}%)")
    print(f"one-step: boundary components {tally['boundary']} ({tally['boundary_slicer']} at a "
          f"slicer boundary), {tally['boundary_agree']} agree, "
          f"{tally['boundary'] - tally['boundary_agree']} differ")
    print(f"one-step: all components, {agree} of {compared} agree "
          f"({100.0 * agree / max(compared, 1):.2f}%), flag_i {tally['agree_i']}, "
          f"flag_q {tally['agree_q']}")
    print(f"one-step: eps within its bound on {tally['eps_checked'] - tally['eps_outside']} of "
          f"{tally['eps_checked']} symbols, {tally['eps_unbounded']} without a bound")
    for line in result["failures"][:FAIL_SHOWN]:
        print(f"one-step: {line}")
    if len(result["failures"]) > FAIL_SHOWN:
        print(f"one-step: {len(result['failures']) - FAIL_SHOWN} more failures")
    passed = not result["failures"]
    print(f"one-step: {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


def parse_force(text, after_lock):
    fields = text.split(":")
    force = Force(symbol=int(fields[0]), after_lock=after_lock)
    if len(fields) > 1:
        force.taps_deg = float(fields[1])
    if len(fields) > 2:
        force.theta_deg = float(fields[2])
    return force


def main(argv=None):
    parser = argparse.ArgumentParser(description="Floating-point model of one channel.")
    parser.add_argument("--stim", required=True, help="stimulus folder")
    parser.add_argument("--channel", type=int, default=0)
    parser.add_argument("--set", nargs="*", metavar="FIELD=VALUE",
                        help="override a Config field, for example mu_acq=15 (qam and the "
                             "CFG1, CFG2 and FRONT fields follow the stimulus unless given)")
    parser.add_argument("--force", metavar="SYMBOL[:TAPS_DEG[:THETA_DEG]]",
                        help="turn the taps (72 degrees by default) at the start of a symbol")
    parser.add_argument("--force-after-lock", metavar="SYMBOLS[:TAPS_DEG[:THETA_DEG]]",
                        help="as --force, counted from the first lock")
    parser.add_argument("--skip", type=int, default=256,
                        help="symbols after lock left out of the SER")
    parser.add_argument("--json", action="store_true", help="print the summary as JSON")
    parser.add_argument("--windows", action="store_true", help="print the 256-symbol windows")
    parser.add_argument("--compare-flags", metavar="TRACE",
                        help="compare the stop-and-go flags with a per-symbol trace "
                             "(symbol flag_i flag_q ...) and print the agreement")
    parser.add_argument("--flag-first", type=int,
                        help="first symbol compared (the equalizer hold by default)")
    parser.add_argument("--flag-count", type=int, default=2000,
                        help="symbols compared")
    parser.add_argument("--min-agree", type=float,
                        help="exit with status 1 when the agreeing fraction of flag "
                             "components is below this")
    parser.add_argument("--one-step", metavar="TRACE",
                        help="recompute every symbol after the hold in floating point from "
                             "the bit-exact state before it, check the twin against a "
                             "class-model trace (symbol flag_i flag_q eps theta ...) and exit "
                             "with status 1 when a flag outside the fixed-point bound differs")
    args = parser.parse_args(argv)

    overrides = parse_overrides(args.set)
    symbols_path = pathlib.Path(args.stim) / f"ch{args.channel:02d}_symbols.txt"
    if "qam" not in overrides:
        order = read_constellation(symbols_path)
        overrides["qam"] = QAM_CODE[order or 32]
    settings = read_settings(symbols_path)
    settings.update(overrides)
    cfg = Config(**settings)
    if args.one_step:
        try:
            return print_one_step(one_step_compare(args.stim, args.channel, cfg, args.one_step))
        except (OSError, ValueError) as error:
            print(f"one-step: FAIL, {error}")
            return 1
    force = None
    if args.force:
        force = parse_force(args.force, False)
    elif args.force_after_lock:
        force = parse_force(args.force_after_lock, True)
    result = run(args.stim, args.channel, cfg, force, args.skip)

    if args.compare_flags:
        first = cfg.eq_hold if args.flag_first is None else args.flag_first
        try:
            trace = read_flag_trace(args.compare_flags)
        except (OSError, ValueError) as error:
            print(f"flags: FAIL, {error}")
            return 1
        agreement = compare_flags(result["flags"], trace, first, args.flag_count)
        if agreement is None:
            print(f"flags: FAIL, symbols {first} to {first + args.flag_count - 1} "
                  f"not all in the model ({result['num_symbols']}) and the trace")
            return 1
        print(f"flags: symbols {agreement['first']} to {agreement['last']}, "
              f"{agreement['agree']} of {agreement['compared']} components agree "
              f"({100.0 * agreement['fraction']:.2f}%), "
              f"flag_i {agreement['agree_i']}, flag_q {agreement['agree_q']}, "
              f"first mismatch {agreement['first_mismatch']}")
        if args.min_agree is not None:
            passed = agreement["fraction"] >= args.min_agree
            print(f"flags: {'PASS' if passed else 'FAIL'}, "
                  f"bound {100.0 * args.min_agree:.2f}%")
            return 0 if passed else 1
        return 0

    summary = summarize(result, cfg)
    if args.json:
        print(json.dumps(summary))
    else:
        for key, value in summary.items():
            print(f"{key:12s} {value}")
    if args.windows:
        rep = result["report"]
        ser = result["ser"]
        rates = (rolling_ser(result["hard"], result["tx"], cfg.qam, ser["lag"], ser["quarter"])
                 if ser else [])
        for index, mer in enumerate(rep["mer"]):
            var = rep["var64"][4 * index:4 * index + 4]
            rate = rates[index] if index < len(rates) else float("nan")
            print(f"win {index:3d} sym {256 * index:6d} pwr256 {mer:12.0f} "
                  f"var64 {' '.join(f'{v:8.0f}' for v in var)} "
                  f"upd {rep['update_rate'][index]:4d} ser {rate:.4f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
