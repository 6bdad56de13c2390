#!/usr/bin/env python3
# ============================================================================
# mdt_float_model.py : float64 ranging expectations from stimulus files
# ============================================================================
"""Rebuilds every frame of a run in float64 from the TDC stimulus file and
the frame settings, and compares the echo ranges of the records read from
the ring with the float ranges. Every miss is printed with its class (a
selection, b flat top, c other), and the gain field of every echo record
is compared with the plan of the Interface Specification.

Exit status 0 only when every line was understood, every gain matches,
at least 99 % of the float detections at a peak SNR of 10 or more have an
echo record within 1/16 bin and, in a channel whose planted echoes are
given, every such detection lies near one of them.
"""

import argparse
import math
import sys

import numpy as np
from scipy import signal

SNR_MIN = 10.0
RANGE_TOL = 1.0 / 16.0
HIT_RATIO = 0.99
SEGMENTS = 16
TAPS = 16
CNT_MAX = 4095
PK_MIN_RESET = 3

# transforms and plan
LIM = 130816
DATA_FULL = 65535
ACCEPT_MAX = (1 << 23) - 1
LOG_SCALE = 45427
TPL_SHIFT_MAX = 17
FIXED_TPL_SHIFT = 2
XSP_EXTRA_SHIFT = 2
IFRAC = 3
TW_FRAC = 15
TW_SLOTS = 5

# error bound of a correlation sample
SIGMAS = 6.0
FRONT_ERROR = 1.065
OUT_ROUND = 0.5
HALF_DIAG = math.sqrt(0.5)


# ----------------------------------------------------------------------------
# Input files
# ----------------------------------------------------------------------------
def fail(msg):
    print(f"FLOAT CHECK FAILED: {msg}")
    sys.exit(1)


def read_stimulus(path):
    shots = {}
    events = {}
    with open(path) as f:
        for number, line in enumerate(f, 1):
            words = line.split()
            if not words:
                continue
            try:
                if words[0] == "SHOT":
                    shot, cycle, dither = map(int, words[1:4])
                    shots[shot] = (cycle, dither)
                    events.setdefault(shot, [])
                elif words[0] == "EV":
                    cycle, chan, shot, ts, _last = map(int, words[1:6])
                    events.setdefault(shot, []).append((cycle, chan, ts))
                elif words[0] == "LAST":
                    int(words[1]), int(words[2]), int(words[3])
                else:
                    fail(f"{path}:{number}: unknown line '{line.strip()}'")
            except (ValueError, IndexError):
                fail(f"{path}:{number}: unparsed line '{line.strip()}'")
    return shots, events


def parse_settings(words):
    cfg = {}
    for word in words:
        key, _, value = word.partition("=")
        if key == "coef":
            cfg[key] = [int(v) for v in value.split(",")]
        elif key == "chen":
            cfg[key] = int(value, 16)
        else:
            cfg[key] = int(value)
    for key in ("bins", "binw", "gate", "mode", "shots", "lat", "chen", "sfwd", "auto", "sinv",
                "xshift", "fshift", "pkk", "pksep", "coef"):
        if key not in cfg:
            fail(f"frame settings lack '{key}'")
    cfg.setdefault("pkmin", PK_MIN_RESET)
    if len(cfg["coef"]) != TAPS:
        fail("frame settings need 16 coefficients")
    return cfg


def read_frames(path):
    frames = []
    template = None
    with open(path) as f:
        for number, line in enumerate(f, 1):
            words = line.split()
            if not words:
                continue
            try:
                if words[0] == "TPL":
                    template = np.array([int(v) for v in words[1:]], dtype=np.float64)
                    if len(template) != 256:
                        fail(f"{path}:{number}: template of {len(template)} samples")
                elif words[0] == "FRAME":
                    frames.append({"frame": int(words[1]), "first": int(words[2]),
                                   "cfg": parse_settings(words[3:]), "template": template,
                                   "records": [], "truth": {}})
                elif words[0] == "TRUE":
                    if not frames:
                        fail(f"{path}:{number}: planted echo before any frame")
                    if len(words) != 4:
                        fail(f"{path}:{number}: unparsed line '{line.strip()}'")
                    chan, lag, tol = int(words[1]), float(words[2]), float(words[3])
                    frames[-1]["truth"].setdefault(chan, []).append((lag, tol))
                elif words[0] == "REC":
                    if not frames:
                        fail(f"{path}:{number}: record before any frame")
                    frames[-1]["records"].append(int(words[1], 16))
                else:
                    fail(f"{path}:{number}: unknown line '{line.strip()}'")
            except (ValueError, IndexError):
                fail(f"{path}:{number}: unparsed line '{line.strip()}'")
    return frames


# ----------------------------------------------------------------------------
# Acquisition
# ----------------------------------------------------------------------------
def histograms(cfg, first, shots, events):
    n = cfg["bins"]
    shift = int(math.log2(cfg["binw"]))
    hist = np.zeros((16, n), dtype=np.int64)
    early = np.zeros(16, dtype=np.int64)
    accepted = np.zeros(16, dtype=np.int64)
    first_photon = bool(cfg["mode"] & 2)
    for shot in range(first, first + cfg["shots"]):
        if shot not in shots:
            fail(f"shot {shot} missing from the stimulus")
        fire, dither = shots[shot]
        close = cfg["lat"] + -(-(8 * dither + cfg["gate"] + n * cfg["binw"]) // 100)
        used = set()
        for cycle, chan, ts in events.get(shot, []):
            rel = cycle - fire
            if not (cfg["chen"] >> chan) & 1 or rel < 1 or rel > close:
                continue
            if first_photon:
                if chan in used:
                    continue
                used.add(chan)
            if ts < cfg["gate"]:
                early[chan] += first_photon
                continue
            b = (ts - cfg["gate"]) >> shift
            if b < n:
                hist[chan, b] = min(hist[chan, b] + 1, CNT_MAX)
                accepted[chan] += 1
    return hist, early, accepted


# ----------------------------------------------------------------------------
# Pile-up correction and background, in 1/16 count units
# ----------------------------------------------------------------------------
def corrected(cfg, h, early):
    n = len(h)
    s = cfg["shots"]
    x = np.zeros(n)
    dead_from = None
    clamp_at = None
    armed = np.full(n, float(s))
    if not cfg["mode"] & 2:
        return 16.0 * h, armed, None, None
    d = s - early
    for b in range(n):
        if dead_from is not None or clamp_at is not None:
            if dead_from is None:
                dead_from = b
            armed[b] = 0.0
            continue
        if h[b] > 0 and d - h[b] <= 0:
            clamp_at = b
            x[b] = 65535.0
            armed[b] = 0.0
            continue
        if h[b] == 0 and d <= 0:
            dead_from = b
            armed[b] = 0.0
            continue
        x[b] = -16.0 * s * math.log(1.0 - h[b] / d)
        d -= h[b]
        armed[b] = d
    return np.minimum(x, 65535.0), armed, dead_from, clamp_at


def background(x, dead_from, clamp_at):
    n = len(x)
    seg = n // SEGMENTS
    sums = []
    for g in range(SEGMENTS):
        lo, hi = g * seg, (g + 1) * seg - 1
        if dead_from is not None and dead_from <= hi:
            continue
        if clamp_at is not None and lo <= clamp_at <= hi:
            continue
        sums.append(float(np.sum(x[lo:hi + 1])))
    if not sums:
        return None
    sums.sort()
    return sums[(len(sums) - 1) // 2] / seg


# ----------------------------------------------------------------------------
# Correlation
# ----------------------------------------------------------------------------
# Both filters return the exact correlation (G = 1) with W1, W2, the window
# length and C_max. Ranges and SNR do not depend on G, so the gain enters
# only the error bound of the samples.
def pulse_filter(cfg, x):
    coef = np.array(cfg["coef"], dtype=np.float64)
    padded = np.concatenate([x, np.zeros(TAPS - 1)])
    y = signal.correlate(padded, coef, mode="valid")
    return (y, 1.0, float(np.sum(coef)), float(np.sum(coef * coef)), TAPS,
            float(np.max(np.abs(coef))))


# The circular correlation is summed directly over the wrapped histogram, so
# that integer data and templates give exact integer sums and exact ties.
# The FFT form must agree within float64 rounding.
def coded_filter(x, template):
    n = len(x)
    t = np.zeros(n)
    t[:min(256, n)] = template[:min(256, n)]
    taps = template[:min(256, n)]
    wrapped = np.concatenate([x, x[:len(taps) - 1]])
    y = signal.correlate(wrapped, taps, mode="valid", method="direct")
    y_fft = np.real(np.fft.ifft(np.fft.fft(x) * np.conj(np.fft.fft(t))))
    scale = max(float(np.max(np.abs(y))), 1.0)
    if len(y) != n or float(np.max(np.abs(y - y_fft))) > 1e-9 * scale:
        fail("direct and FFT correlations disagree")
    nonzero = np.nonzero(t)[0]
    length = int(nonzero[-1]) + 1 if len(nonzero) else 0
    return (y, 1.0, float(np.sum(t)), float(np.sum(t * t)), length,
            float(np.max(np.abs(t))))


# ----------------------------------------------------------------------------
# Plan of the transforms (Interface Specification, section 9.1)
# ----------------------------------------------------------------------------
def least_exponent(bound, base=0):
    h = 0
    while bound > LIM << (h + base):
        h += 1
    return h


def forward_halvings(total, full, log_n):
    stages = set()
    previous = 0
    for i in range(1, log_n + 1):
        h = least_exponent(min(total, full << i))
        if h > previous:
            stages.add(log_n - i)
        previous = h
    return frozenset(stages), previous


def mask_stages(mask, log_n):
    return frozenset(k for k in range(log_n) if (mask >> k) & 1)


def log_parts(x):
    p = x.bit_length() - 1
    m = (x << (8 - p)) - 256 if p <= 8 else (x >> (p - 8)) - 256
    return p, m


def lgd(x):
    p, m = log_parts(x)
    return 256 * p + math.floor(256.0 * math.log2(1.0 + m / 256.0))


def lgu(x):
    if x == 0:
        return 0
    p, m = log_parts(x)
    return 256 * p + math.ceil(256.0 * math.log2(1.0 + (m + 1) / 256.0))


def data_bounds(cfg, accepted, early, log_n):
    count = min(int(accepted), ACCEPT_MAX)
    if not cfg["mode"] & 2:
        return 16 * count, DATA_FULL
    first = cfg["shots"] - int(early)
    last = max(first - count, 0)
    total = (16 * cfg["shots"] * (lgu(first) - lgd(max(last, 1))) * LOG_SCALE) >> 24
    total += 1 + 2 * (1 << log_n)
    if last == 0:
        total += DATA_FULL
    return total, DATA_FULL


def slot_active(k, log_n):
    return 1 <= k <= 2 * TW_SLOTS - 1 and k % 2 == log_n % 2 and k + 2 <= log_n


# Largest error magnitude of a forward output sample of a job whose
# samples stay within LIM: every halving adds half an LSB on each part, a
# slot its rounding and the twiddle quantization on a sample of at most LIM.
def forward_worst(halving, log_n):
    twiddle = HALF_DIAG / (1 << TW_FRAC)
    error = 0.0
    for k in range(log_n - 1, -1, -1):
        error *= 2.0
        if k in halving:
            error = error / 2.0 + HALF_DIAG
        if slot_active(k, log_n):
            error = error * (1.0 + twiddle) + LIM * twiddle + HALF_DIAG
    return error


class TemplatePlan:
    def __init__(self, cfg, template, log_n):
        values = [int(v) for v in template]
        tmax = max(abs(v) for v in values)
        tsum = sum(abs(v) for v in values)
        if not cfg["auto"]:
            self.shift = FIXED_TPL_SHIFT
        elif tmax:
            self.shift = max(e for e in range(TPL_SHIFT_MAX + 1) if tmax << e <= LIM)
        else:
            self.shift = 0
        self.total = tsum << self.shift
        self.full = tmax << self.shift
        if cfg["auto"]:
            self.halving, self.exponent = forward_halvings(self.total, self.full, log_n)
        else:
            self.halving = mask_stages(cfg["sfwd"], log_n)
            self.exponent = len(self.halving)
        t = np.zeros(1 << log_n)
        t[:256] = np.array(values, dtype=np.float64) * 2.0 ** self.shift
        spectrum = np.conj(np.fft.fft(t)) / 2.0 ** self.exponent
        self.power = float(np.mean(np.abs(spectrum) ** 2))
        self.sample_power = float(np.mean(t * t))

        # T_pk of the stored spectrum lies within the forward error of the
        # float peak, so the plan is worked out for both ends
        peak = float(np.max(np.abs(spectrum.real) + np.abs(spectrum.imag)))
        slack = math.sqrt(2.0) * forward_worst(self.halving, log_n) + 1e-6 * peak
        self.peaks = (max(0, math.floor(peak - slack)), math.ceil(peak + slack))


class DataPlan:
    def __init__(self, cfg, tplan, total, full, log_n, peak):
        if not cfg["auto"]:
            self.halving = mask_stages(cfg["sfwd"], log_n)
            self.inverse = mask_stages(cfg["sinv"], log_n)
            self.shift = cfg["xshift"] + XSP_EXTRA_SHIFT
            self.gain = log_n - 2 * len(self.halving) - cfg["xshift"] - len(self.inverse)
            return
        self.halving, h_x = forward_halvings(total, full, log_n)
        product = total * min(tplan.total, peak << tplan.exponent)
        cross = min(total * tplan.full, full * tplan.total)
        base = h_x + tplan.exponent
        self.shift = least_exponent(product, base)
        inverse = set()
        previous = 0
        for i in range(1, log_n + 1):
            h = least_exponent(min(cross << log_n, product << i), self.shift + base)
            if h > previous:
                inverse.add(i - 1)
            previous = h
        self.inverse = frozenset(inverse)
        self.gain = log_n + tplan.shift - tplan.exponent - h_x - self.shift - previous


# ----------------------------------------------------------------------------
# Error bound of a correlation sample (Transforms datasheet, error budget)
# ----------------------------------------------------------------------------
# Error power of a complex sample added by one transform that starts exact,
# and the signal power at its output, in integer LSB^2. Every rounding is
# taken at its largest power, and the errors of different roundings are
# taken as independent.
def transform_noise(halving, log_n, inverse, power):
    step = 0.5 / 4.0 ** IFRAC if inverse else 0.5
    twiddle = 0.5 / 4.0 ** TW_FRAC
    noise = 0.0
    order = range(log_n) if inverse else range(log_n - 1, -1, -1)
    for k in order:
        if inverse and slot_active(k, log_n):
            noise += step + power * twiddle
        power *= 2.0
        noise *= 2.0
        if k in halving:
            power /= 4.0
            noise = noise / 4.0 + step
        if not inverse and slot_active(k, log_n):
            noise += step + power * twiddle
    return noise, power


# rms error of one output sample in output LSB, rounding of the output aside
def chain_sigma(x, tplan, dplan, log_n):
    n = 1 << log_n
    power_x = float(np.mean(x * x))
    noise_x, power_x = transform_noise(dplan.halving, log_n, False, power_x)
    noise_t, power_t = transform_noise(tplan.halving, log_n, False, tplan.sample_power)
    noise_z = (noise_x * power_t + noise_t * power_x + noise_x * noise_t) / 4.0 ** dplan.shift
    if dplan.shift > IFRAC:
        noise_z += 0.5 / 4.0 ** IFRAC
    power_z = power_x * power_t / 4.0 ** dplan.shift
    noise_y, _ = transform_noise(dplan.inverse, log_n, True, power_z)
    noise_y += noise_z * n / 4.0 ** len(dplan.inverse)
    return math.sqrt(noise_y / 2.0)


def chain_bound(sigma):
    return SIGMAS * sigma + OUT_ROUND


# ----------------------------------------------------------------------------
# Detection
# ----------------------------------------------------------------------------
# find_peaks reports the middle of a plateau; the candidate of section 3.5
# of the Peak Detection datasheet is its last sample. A flat step entered
# from above is a candidate there too, and find_peaks does not see it.
def local_maxima(y, thresholds):
    padded = np.concatenate([[-np.inf], y, [-np.inf]])
    height = np.concatenate([[np.inf], thresholds, [np.inf]])
    _, props = signal.find_peaks(padded, height=height, plateau_size=1)
    lags = set(int(k) - 1 for k in props["right_edges"])
    right = padded[2:]
    steps = np.nonzero((y[1:] == y[:-1]) & (y[1:] > right[1:]) & (y[1:] >= thresholds[1:]))[0]
    lags |= set(int(k) + 1 for k in steps)
    lags = sorted(k for k in lags if y[k] > thresholds[k])

    left = padded[:-2]
    direct = np.nonzero((y > thresholds) & (y >= left) & (y > right))[0]
    if lags != [int(k) for k in direct]:
        fail("find_peaks maxima differ from the local maximum rule")
    return lags


def detect(cfg, y, gain, w1, w2, width, bg, armed, dead_from, c_max):
    n = len(y)
    coded = bool(cfg["mode"] & 1)
    seg = n // SEGMENTS
    win = max(width, 1)
    k_sigma = cfg["pkk"] / 16.0
    s = cfg["shots"]
    seg_end = [armed[(g + 1) * seg - 1] for g in range(SEGMENTS)]

    def segment(k):
        return min(k + win - 1, n - 1) // seg

    # The data are U12.4 integers, 16 times the counts, so the Poisson
    # variance of a bin is 16 times its mean in these units.
    def sigma(k):
        d = seg_end[segment(k)]
        if d <= 0:
            return math.inf
        return gain * math.sqrt(max(16.0 * bg * w2 * s / d, 0.0))

    mean = gain * bg * w1
    floor = 16.0 * gain * cfg["pkmin"] * c_max
    thresholds = np.array([max(mean + k_sigma * sigma(k), floor) for k in range(n)])

    def allowed(k):
        return not (coded and k > n - width) and not (dead_from is not None and
                                                      k + win >= dead_from)

    cand = [k for k in local_maxima(y, thresholds) if allowed(k)]

    # separation over the original candidates: the smaller of two closer
    # than CFG_PK_SEP goes, the later of two equal ones
    sep = cfg["pksep"]
    kept = [m for m in cand
            if all(y[m] > y[j] for j in cand if m - sep < j < m) and
            all(y[m] >= y[j] for j in cand if m < j < m + sep)]

    # four largest remaining maxima in range order, the nearer of equal ones
    largest = sorted(kept, key=lambda m: (-y[m], m))[:4]
    result = []
    for k in sorted(largest):
        edge = k == 0 or k == n - 1 or (not coded and k > n - 16)
        if edge:
            continue
        a, c0, b = y[k - 1], y[k], y[k + 1]
        denom = a - 2.0 * c0 + b
        offset = 0.0 if denom == 0 else 0.5 * (a - b) / denom
        den = max(sigma(k), floor)
        snr = math.inf if den == 0 else (c0 - mean) / den
        result.append((k, k + offset, snr))
    return result, thresholds, allowed, cand, largest


# Ranges and SNR of the echoes alone, for the lane model's drivers
def detections(cfg, y, gain, w1, w2, width, bg, armed, dead_from, c_max):
    found = detect(cfg, y, gain, w1, w2, width, bg, armed, dead_from, c_max)[0]
    return [(rng, snr) for _, rng, snr in found]


# ----------------------------------------------------------------------------
# Classes of the misses
# ----------------------------------------------------------------------------
# Vertex offsets that the parabola through a, c, b can take when each
# sample moves by at most bound, limited to the half bin of a maximum.
def vertex_span(a, c, b, bound):
    if 2.0 * c - a - b - 4.0 * bound <= 0.0:
        return -0.5, 0.5
    offsets = []
    for da in (-bound, bound):
        for dc in (-bound, bound):
            for db in (-bound, bound):
                aa, cc, bb = a + da, c + dc, b + db
                offsets.append(0.5 * (aa - bb) / (aa - 2.0 * cc + bb))
    return max(-0.5, min(offsets)), min(0.5, max(offsets))


def classify(frame, chan, lag, rng, y, thresholds, allowed, candidates, echoes, records,
             sep, bound):
    n = len(y)
    pair = 2.0 * bound
    head = f"MISS frame {frame} ch{chan}: float lag {lag} range {rng:.4f} value {y[lag]:.6g}"
    seen = ", ".join(f"{r:.4f}" for r in records) or "none"

    def feasible(j):
        return (0 <= j < n and allowed(j) and y[j] + bound > thresholds[j] and
                (j == 0 or y[j] + pair >= y[j - 1]) and (j == n - 1 or y[j] + pair > y[j + 1]))

    # flat top: a record next to the lag that the bound explains
    near = [r for r in records if abs(r - lag) <= 1.5]
    if near and 0 < lag < n - 1:
        curvature = abs(y[lag - 1] - 2.0 * y[lag] + y[lag + 1])
        for r in near:
            for k in {math.floor(r + 0.5), math.ceil(r - 0.5)}:
                if abs(k - lag) > 1 or not 0 < k < n - 1 or not feasible(k):
                    continue
                low, high = vertex_span(y[k - 1], y[k], y[k + 1], bound)
                if low - 1.0 / 512 <= r - k <= high + 1.0 / 512:
                    print(f"{head}, records at {seen}: class b, flat top, curvature "
                          f"{curvature:.6g}, curvature bound {4.0 * bound:.6g}, vertex "
                          f"{k + low:.4f} to {k + high:.4f} at lag {k}")
                    return "b"
        print(f"{head}, records at {seen}: class c, record near the lag outside the vertex "
              f"span, curvature {curvature:.6g}, sample bound {bound:.6g}")
        return "c"

    # selection: a rival that the chain can make win, with the largest float
    # difference that has to be overturned for it (above the maximum, its
    # own local maximum; for a reported rival, also its separation)
    def local(j):
        left = y[j - 1] - y[j] if j > 0 else 0.0
        right = y[j + 1] - y[j] if j < n - 1 else 0.0
        return max(left, right, 0.0)

    # a remover i of j stops removing it when j overtakes it, or when i
    # itself stops being a candidate (a neighbour overtakes it or it falls
    # to the threshold), whichever needs less
    def gone(i):
        left = y[i] - y[i - 1] if i > 0 else math.inf
        right = y[i] - y[i + 1] if i < n - 1 else math.inf
        return max(0.0, min(left, right, y[i] - thresholds[i]))

    def kept(j):
        return max([0.0] + [min(y[i] - y[j], gone(i)) for i in candidates
                            if 0 < abs(i - j) < sep])

    rivals = []
    for j in range(max(lag - sep + 1, 0), min(lag + sep, n)):
        if j != lag and feasible(j):
            rivals.append((max(y[lag] - y[j], local(j)), j, "separation"))
    if len(records) >= 4:
        for r in records:
            j = min(max(int(math.floor(r + 0.5)), 0), n - 1)
            if all(abs(j - e) > 1 for e in echoes):
                rivals.append((max(y[lag] - y[j], local(j), kept(j)), j, "four largest"))
    if rivals:
        diff, j, rule = min(rivals)
        kind = "a" if diff < pair else "c"
        print(f"{head}, records at {seen}: class {kind}, {rule} against lag {j} value "
              f"{y[j]:.6g}, values differ by {y[lag] - y[j]:.6g}, largest difference to "
              f"turn {diff:.6g}, bound of a difference {pair:.6g} (sample bound {bound:.6g})")
        return kind
    margin = y[lag] - thresholds[lag]
    print(f"{head}, records at {seen}: class c, no rival, threshold margin {margin:.6g}, "
          f"sample bound {bound:.6g}")
    return "c"


# ----------------------------------------------------------------------------
# Comparison
# ----------------------------------------------------------------------------
def echo_records(records):
    echoes = {}
    for rec in records:
        if rec & 0xF != 1:
            continue
        chan = (rec >> 4) & 0xF
        gain = (rec >> 20) & 0xFF
        gain -= 256 if gain & 0x80 else 0
        echoes.setdefault(chan, []).append((((rec >> 64) & 0x7FFFF) / 256.0, gain))
    return echoes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stim", required=True, help="TDC stimulus file")
    parser.add_argument("--frames", required=True, help="frame settings and records file")
    args = parser.parse_args()

    shots, events = read_stimulus(args.stim)
    frames = read_frames(args.frames)
    if not frames:
        fail("no frame in the frames file")

    total = 0
    hits = 0
    by_mode = {"PULSE": [0, 0], "CODED": [0, 0]}
    planted = 0
    strays = 0
    farthest = 0.0
    classes = {"a": 0, "b": 0, "c": 0}
    gain_errors = 0
    for frame in frames:
        cfg = frame["cfg"]
        hist, early, accepted = histograms(cfg, frame["first"], shots, events)
        rtl = echo_records(frame["records"])
        coded = bool(cfg["mode"] & 1)
        log_n = int(math.log2(cfg["bins"]))
        if coded and frame["template"] is None:
            continue
        if coded:
            tplan = TemplatePlan(cfg, frame["template"], log_n)
        for chan in range(16):
            if not (cfg["chen"] >> chan) & 1:
                continue
            x, armed, dead_from, clamp_at = corrected(cfg, hist[chan], early[chan])
            bg = background(x, dead_from, clamp_at)
            if bg is None:
                continue
            front = FRONT_ERROR if cfg["mode"] & 2 else 0.0
            seen = rtl.get(chan, [])
            if coded:
                y, gain, w1, w2, width, c_max = coded_filter(x, frame["template"])
                total_s, full = data_bounds(cfg, accepted[chan], early[chan], log_n)
                plans = {}
                for peak in tplan.peaks:
                    plan = DataPlan(cfg, tplan, total_s, full, log_n, peak)
                    plans.setdefault(plan.gain, plan)
                for _, g in seen:
                    if g not in plans:
                        gain_errors += 1
                        print(f"GAIN frame {frame['frame']} ch{chan}: record g {g}, plan g "
                              f"{' or '.join(str(v) for v in sorted(plans))}")
                g = seen[0][1] if seen and seen[0][1] in plans else min(plans)
                sigma = chain_sigma(x, tplan, plans[g], log_n)
                bound = chain_bound(sigma) / 2.0 ** g + front * float(np.sum(np.abs(
                    frame["template"])))
            else:
                y, gain, w1, w2, width, c_max = pulse_filter(cfg, x)
                for _, g in seen:
                    if g != -cfg["fshift"]:
                        gain_errors += 1
                        print(f"GAIN frame {frame['frame']} ch{chan}: record g {g}, "
                              f"expected {-cfg['fshift']}")
                bound = (OUT_ROUND * 2.0 ** cfg["fshift"] +
                         front * float(np.sum(np.abs(cfg["coef"]))))
            found, thresholds, allowed, candidates, echoes = detect(cfg, y, gain, w1, w2, width,
                                                                    bg, armed, dead_from, c_max)
            ranges = [r for r, _ in seen]
            mode = by_mode["CODED" if coded else "PULSE"]
            truth = frame["truth"].get(chan)
            for lag, rng, snr in found:
                if snr < SNR_MIN:
                    continue
                if truth is not None:
                    planted += 1
                    nearest = min(abs(rng - t) for t, _ in truth)
                    farthest = max(farthest, nearest)
                    if not any(abs(rng - t) <= tol for t, tol in truth):
                        strays += 1
                        print(f"STRAY frame {frame['frame']} ch{chan}: float range {rng:.4f} "
                              f"SNR {snr:.2f}, planted echoes at "
                              f"{', '.join(f'{t:.2f} +- {tol:.2f}' for t, tol in truth)}")
                total += 1
                mode[1] += 1
                if any(abs(r - rng) <= RANGE_TOL for r in ranges):
                    hits += 1
                    mode[0] += 1
                    continue
                kind = classify(frame["frame"], chan, lag, rng, y, thresholds, allowed,
                                candidates, echoes, ranges, cfg["pksep"], bound)
                classes[kind] += 1

    if total == 0:
        fail("no float detection at SNR 10 or more")
    ratio = hits / total
    print(f"float ranges: {hits} of {total} detections within 1/16 bin ({100.0 * ratio:.2f} %)")
    for name, (met, count) in by_mode.items():
        print(f"float ranges {name}: {met} of {count}")
    print(f"planted echoes: {planted - strays} of {planted} detections near one, "
          f"farthest {farthest:.2f} bins")
    print(f"MISS CLASSES a={classes['a']} b={classes['b']} c={classes['c']}")
    if gain_errors:
        fail(f"{gain_errors} echo records whose gain differs from the plan")
    if strays:
        fail(f"{strays} float detections away from every planted echo")
    if ratio < HIT_RATIO:
        fail(f"{100.0 * ratio:.2f} % below {100.0 * HIT_RATIO:.0f} %")
    print("FLOAT CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
