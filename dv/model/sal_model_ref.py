#!/usr/bin/env python3
# ============================================================================
# sal_model_ref.py: Python reference vectors for the channel model
# ============================================================================
"""Independent Python reference of the per-channel algorithm.

Usage:
    sal_model_ref.py --out DIR [--seed N] [--symbols N] [--samples N]

Writes five vector files into DIR for the SystemVerilog model check:

    fe_in.txt    front-end stimulus, one record per line
                 R agc_target agc_shift tr_kp tr_ki   reset with new settings
                 X i q                                one raw sample
    fe_exp.txt   one line per X record: output count, two outputs (I Q, zero
                 when absent), then gain frac need on_time integ step_adj
    chan_exp.txt one line per X record for the same samples run end to end
                 with the register reset configuration: symbol count (0 or
                 1), then hard_i hard_q soft_i soft_q lock flags theta
    eng_in.txt   engine stimulus, one record per line
                 G lock_var unlock_var lock_pwr unlock_pwr plateau_shift
                   sat_limit acq_timeout               global thresholds
                 C qam mu_acq mu_trk leak ref_tap loop_mode loop_kp loop_ki
                   auto_reacq                          commit for next symbol
                 I kind                                1 full, 2 reacquire
                 S n0.i n0.q n1.i n1.q                 one symbol (n0 older)
    eng_exp.txt  one line per S record, fields in ENGINE_FIELDS order, then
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

# code: (levels per axis, grid unit, beta, first missing level, fold level)
CONSTELLATIONS = {
    0: (4, 2862, 7155, None, None),
    1: (6, 2024, 8096, 5, 3),
    2: (8, 1397, 7334, None, None),
    3: (12, 1000, 7455, 9, 7),
    4: (16, 694, 7374, None, None),
}

LOOP_ACQ, LOOP_TRK, LOOP_AUTO = 0, 1, 2
INIT_NONE, INIT_FULL, INIT_REACQ = 0, 1, 2

STATE_FIELDS = (
    "theta", "integ", "g_i", "g_q", "pend_flags", "pend_mu", "pend_leak",
    "locked", "tracking", "win_count", "eps_sum", "eps_sq_sum", "var_sum",
    "pwr64", "pwr256", "prev_pwr256", "sat_sum", "flag_sum", "lock_run",
    "bad_run", "acq_windows",
)

ENGINE_FIELDS = (
    "init", "sat_count", "z_i", "z_q", "theta_in", "cos", "sin", "zd_i", "zd_q",
    "hard_i", "hard_q", "soft_i", "soft_q", "flags", "eps", "lock", "declare",
    "window_end", "window_pwr", "window_flags",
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

    def __init__(self, agc_target, agc_shift, tr_kp, tr_ki):
        self.agc_target = agc_target
        self.agc_shift = agc_shift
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

    def state(self):
        return (self.gain, self.frac, self.need, self.on_time, self.integ, self.step_adj)

    def push(self, sample):
        """Consume one raw sample and return the T/2 outputs it releases."""
        assert self.need > 0
        scaled = tuple(saturate(rshift_round(v * self.gain, 14), 12) for v in sample)
        power = scaled[0] ** 2 + scaled[1] ** 2
        error = self.agc_target - power
        self.gain = clamp(self.gain + (error >> self.agc_shift), 1, (1 << 18) - 1)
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
            self.integ = saturate(self.integ + (scaled >> self.tr_ki), 32)
            self.step_adj = clamp((scaled >> self.tr_kp) + self.integ, -(1 << 29), 1 << 29)
            self.prev = output
        else:
            self.mid = output
        self.on_time ^= 1
        total = self.frac + (1 << 32) - self.step_adj
        self.need = total >> 32
        self.frac = total & 0xFFFFFFFF


FARROW_SIXTH = 10923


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


def slice_symbol(zd, code):
    """Level indices after the corner fold and the decision point."""
    levels, grid, _, corner, fold = CONSTELLATIONS[code]
    values = []
    for part in range(2):
        index = sum(1 for j in range(1, levels) if zd[part] >= (2 * j - levels) * grid)
        values.append(2 * index - levels + 1)
    if corner is not None and abs(values[0]) >= corner and abs(values[1]) >= corner:
        moved = 1 if abs(zd[0]) >= abs(zd[1]) else 0
        values[moved] = fold if values[moved] > 0 else -fold
    indices = tuple((v + levels - 1) // 2 for v in values)
    return indices, (values[0] * grid, values[1] * grid)


def rotate_by_phasor(point, cos, sin):
    return (rshift_round(point[0] * cos - point[1] * sin, 14),
            rshift_round(point[1] * cos + point[0] * sin, 14))


class Engine:
    """Context and state of one channel's equalizer and carrier loop."""

    def __init__(self):
        self.taps = [(0, 0)] * 48
        self.delay = [(0, 0)] * 48
        self.st = {}
        self.initialize(INIT_FULL, 0)

    def initialize(self, kind, ref_tap):
        self.taps = [(0, 0)] * 48
        if ref_tap < 48:
            self.taps[ref_tap] = (65536, 0)
        if kind == INIT_FULL:
            self.delay = [(0, 0)] * 48
        self.st = {name: 0 for name in STATE_FIELDS}
        self.st["prev_pwr256"] = (1 << 30) - 1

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

    def symbol(self, older, newer, cfg, glb):
        st = self.st
        out = {}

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
        out["soft_i"] = saturate(rshift_round(zd[0], 4), 12)
        out["soft_q"] = saturate(rshift_round(zd[1], 4), 12)

        # Stop-and-go flags and pending update
        beta = CONSTELLATIONS[code][2]
        sato = tuple(-beta if v < 0 else beta for v in zd)
        dec_rot = rotate_by_phasor(decision, cos, sin)
        sato_rot = rotate_by_phasor(sato, cos, sin)
        error_dd = tuple(z[p] - dec_rot[p] for p in range(2))
        error_sato = tuple(z[p] - sato_rot[p] for p in range(2))
        error = tuple(saturate(v, 16) for v in error_dd)
        flag = tuple(int((error_dd[p] < 0) == (error_sato[p] < 0)) for p in range(2))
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
        mode = cfg["loop_mode"]
        pi_loop = mode == LOOP_TRK or (mode == LOOP_AUTO and st["tracking"] == 1)
        detector = eps * 256
        if pi_loop:
            new["integ"] = to_unsigned(st["integ"] + (detector >> cfg["loop_ki"]), 24)
            new["theta"] = to_unsigned(theta + (detector >> cfg["loop_kp"]) + new["integ"], 24)
        else:
            new["theta"] = to_unsigned(theta + detector, 24)

        # Lock detector
        self._lock_detector(new, out, eps, error, flag, pi_loop, cfg, glb)
        out["lock"] = new["locked"]
        self.st = new
        for name in STATE_FIELDS:
            out[name] = new[name]
        return out

    @staticmethod
    def _lock_detector(new, out, eps, error, flag, pi_loop, cfg, glb):
        locked = new["locked"]
        power = (error[0] ** 2 + error[1] ** 2) >> 10
        new["eps_sum"] += eps
        new["eps_sq_sum"] += (eps * eps) >> 8
        new["pwr64"] += power
        new["pwr256"] += power
        new["sat_sum"] = min(new["sat_sum"] + out["sat_count"], 65535)
        new["flag_sum"] += flag[0] + flag[1]
        declare = 0
        lock_now = 0
        seed = 0
        window = new["win_count"]

        if window % 64 == 63:
            mean = new["eps_sum"] >> 6
            spread = max((new["eps_sq_sum"] >> 6) - ((mean * mean) >> 8), 0)
            new["var_sum"] += spread
            if pi_loop:
                good = new["pwr64"] <= glb["lock_pwr"]
            else:
                good = spread <= glb["lock_var"]
            if not locked:
                new["lock_run"] = min(new["lock_run"] + 1, 2) if good else 0
                lock_now = int(new["lock_run"] == 2)
            seed = to_unsigned(new["eps_sum"] * 4, 24)
            new["eps_sum"] = new["eps_sq_sum"] = new["pwr64"] = 0

        out["window_end"] = int(window == 255)
        out["window_pwr"] = 0
        out["window_flags"] = 0
        if window == 255:
            if locked:
                if pi_loop:
                    bad = new["pwr256"] > glb["unlock_pwr"]
                else:
                    bad = new["var_sum"] > glb["unlock_var"]
            else:
                previous = new["prev_pwr256"]
                bad = new["pwr256"] >= previous - (previous >> glb["plateau_shift"])
                new["acq_windows"] = min(new["acq_windows"] + 1, 255)
            new["bad_run"] = min(new["bad_run"] + 1, 2) if bad else 0
            if new["bad_run"] == 2 or new["sat_sum"] > glb["sat_limit"]:
                declare = 1
            if not locked and new["acq_windows"] >= glb["acq_timeout"]:
                declare = 1
            out["window_pwr"] = new["pwr256"]
            out["window_flags"] = new["flag_sum"]
            new["prev_pwr256"] = new["pwr256"]
            new["pwr256"] = new["var_sum"] = new["sat_sum"] = new["flag_sum"] = 0

        new["win_count"] = (window + 1) % 256
        if declare:
            new["locked"] = new["lock_run"] = new["bad_run"] = new["acq_windows"] = 0
        elif lock_now:
            new["locked"] = 1
            new["lock_run"] = new["bad_run"] = new["acq_windows"] = 0
            if cfg["loop_mode"] == LOOP_AUTO and not pi_loop:
                new["tracking"] = 1
                new["integ"] = seed
        out["declare"] = declare


class Channel:
    """Engine of one channel with pending configuration and initialization."""

    def __init__(self, cfg):
        self.engine = Engine()
        self.cfg = dict(cfg)
        self.pending_cfg = None
        self.pending_init = INIT_FULL

    def request_init(self, kind):
        if kind == INIT_FULL or self.pending_init == INIT_NONE:
            self.pending_init = kind

    def symbol(self, older, newer, glb):
        if self.pending_cfg is not None:
            self.cfg = self.pending_cfg
            self.pending_cfg = None
        applied = self.pending_init
        if applied != INIT_NONE:
            self.engine.initialize(applied, self.cfg["ref_tap"])
            self.pending_init = INIT_NONE
        out = self.engine.symbol(older, newer, self.cfg, glb)
        out["init"] = applied
        if out["declare"] and self.cfg["auto_reacq"]:
            self.request_init(INIT_REACQ)
        return out


# ============================================================================
# Stimulus
# ============================================================================
def gaussian(rng, sigma):
    return int(round(rng.gauss(0.0, sigma)))


def random_thresholds(rng):
    style = rng.choice(("lock", "declare", "declare", "reset", "wide"))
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
        glb = dict(lock_var=2048, unlock_var=32768, lock_pwr=65536, unlock_pwr=1048576,
                   plateau_shift=4, sat_limit=64, acq_timeout=32)
    else:
        glb = dict(lock_var=rng.randrange(0, 1 << 24), unlock_var=rng.randrange(0, 1 << 26),
                   lock_pwr=rng.randrange(0, 1 << 28), unlock_pwr=rng.randrange(0, 1 << 30),
                   plateau_shift=rng.randrange(0, 16), sat_limit=rng.randrange(0, 1 << 16),
                   acq_timeout=rng.randrange(0, 256))
    return glb


def random_config(rng, code):
    cfg = dict(qam=code, mu_acq=rng.randrange(8, 20), mu_trk=rng.randrange(8, 22),
               leak=rng.choice((0, 0, 0, rng.randrange(1, 16))), ref_tap=rng.randrange(48),
               loop_mode=rng.choice((LOOP_ACQ, LOOP_TRK, LOOP_AUTO, LOOP_AUTO)),
               loop_kp=rng.randrange(0, 16), loop_ki=rng.randrange(0, 32),
               auto_reacq=rng.randrange(2))
    if rng.random() < 0.15:
        cfg["mu_acq"] = rng.randrange(0, 4)
        cfg["mu_trk"] = rng.randrange(0, 4)
    if rng.random() < 0.1:
        cfg["mu_acq"] = rng.randrange(20, 32)
        cfg["mu_trk"] = rng.randrange(20, 32)
    return cfg


class SymbolSource:
    """QAM-like T/2 pairs with rotation and noise, or raw random samples."""

    def __init__(self, rng, code):
        self.rng = rng
        self.code = code
        self.phase = rng.random() * 2 * math.pi
        self.restyle()

    def restyle(self):
        rng = self.rng
        self.style = rng.choice(("clean", "clean", "clean", "noisy", "random", "big", "zero"))
        self.rotation = rng.choice((0.0, rng.uniform(-0.05, 0.05), rng.uniform(-0.3, 0.3)))
        self.scale = rng.uniform(0.7, 1.3)
        self.sigma = rng.choice((0.0, 2.0, 10.0, 40.0))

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


def write_engine_vectors(rng, count, code, stim, expect):
    glb = random_thresholds(rng)
    cfg = random_config(rng, code)
    channel = Channel(cfg)
    source = SymbolSource(rng, code)
    stim.write("G %s\n" % " ".join(str(glb[k]) for k in GLOBAL_FIELDS))
    stim.write("C %s\n" % " ".join(str(cfg[k]) for k in CONFIG_FIELDS))
    stim.write("I %d\n" % INIT_FULL)
    channel.request_init(INIT_FULL)
    for index in range(count):
        if index and rng.random() < 1.0 / 900:
            glb = random_thresholds(rng)
            stim.write("G %s\n" % " ".join(str(glb[k]) for k in GLOBAL_FIELDS))
            stim.write("I %d\n" % INIT_FULL)
            channel.request_init(INIT_FULL)
        if index and rng.random() < 1.0 / 300:
            cfg = random_config(rng, code)
            stim.write("C %s\n" % " ".join(str(cfg[k]) for k in CONFIG_FIELDS))
            channel.pending_cfg = cfg
        if index and rng.random() < 1.0 / 1200:
            kind = rng.choice((INIT_FULL, INIT_REACQ))
            stim.write("I %d\n" % kind)
            channel.request_init(kind)
        if rng.random() < 1.0 / 250:
            source.restyle()
        older, newer = source.pair()
        stim.write("S %d %d %d %d\n" % (older[0], older[1], newer[0], newer[1]))
        out = channel.symbol(older, newer, glb)
        fields = [out[k] for k in ENGINE_FIELDS]
        for tap in channel.engine.taps:
            fields.extend(tap)
        for sample in channel.engine.delay:
            fields.extend(sample)
        expect.write(" ".join(str(v) for v in fields) + "\n")


GLOBAL_FIELDS = ("lock_var", "unlock_var", "lock_pwr", "unlock_pwr", "plateau_shift",
                 "sat_limit", "acq_timeout")
CONFIG_FIELDS = ("qam", "mu_acq", "mu_trk", "leak", "ref_tap", "loop_mode", "loop_kp",
                 "loop_ki", "auto_reacq")


def random_front_settings(rng):
    return (rng.choice((320000, rng.randrange(0, 1 << 24))), rng.randrange(0, 32),
            rng.choice((8, rng.randrange(0, 32))), rng.choice((16, rng.randrange(0, 32))))


# Register reset values, used for the end-to-end channel records
RESET_CONFIG = dict(qam=1, mu_acq=14, mu_trk=16, leak=0, ref_tap=6, loop_mode=LOOP_AUTO,
                    loop_kp=2, loop_ki=8, auto_reacq=1)
RESET_THRESHOLDS = dict(lock_var=2048, unlock_var=32768, lock_pwr=65536, unlock_pwr=1048576,
                        plateau_shift=4, sat_limit=64, acq_timeout=32)


def write_front_vectors(rng, count, stim, expect, chain):
    settings = random_front_settings(rng)
    front = FrontEnd(*settings)
    channel = Channel(RESET_CONFIG)
    queue = []
    stim.write("R %d %d %d %d\n" % settings)
    amplitude = 4000.0
    phase = 0.0
    step = 0.5
    for index in range(count):
        if index and rng.random() < 1.0 / 1500:
            settings = random_front_settings(rng)
            front = FrontEnd(*settings)
            channel = Channel(RESET_CONFIG)
            queue = []
            stim.write("R %d %d %d %d\n" % settings)
        if rng.random() < 1.0 / 500:
            amplitude = rng.choice((300.0, 4000.0, 12000.0, 40000.0))
            step = rng.uniform(0.4, 0.6)
        phase += step
        value_i = amplitude * math.cos(phase * math.pi) + rng.gauss(0.0, amplitude / 3)
        value_q = amplitude * math.sin(phase * 1.7) + rng.gauss(0.0, amplitude / 3)
        sample = (saturate(int(round(value_i)), 16), saturate(int(round(value_q)), 16))
        if rng.random() < 0.01:
            sample = (rng.randrange(-32768, 32768), rng.randrange(-32768, 32768))
        stim.write("X %d %d\n" % sample)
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
    parser.add_argument("--symbols", type=int, default=5000)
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
        for code in CONSTELLATIONS:
            write_engine_vectors(rng, args.symbols, code, stim, expect)


if __name__ == "__main__":
    main()
