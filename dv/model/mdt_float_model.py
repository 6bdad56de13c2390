#!/usr/bin/env python3
# ============================================================================
# mdt_float_model.py : float64 ranging expectations from stimulus files
# ============================================================================
"""Rebuilds every frame of a run in float64 from the TDC stimulus file and
the frame settings, and compares the echo ranges of the records read from
the ring with the float ranges.

Exit status 0 only when every line was understood and at least 99 % of the
float detections at a peak SNR of 10 or more have an echo record within
1/16 bin.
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
    for key in ("bins", "binw", "gate", "mode", "shots", "lat", "chen", "sfwd", "sinv",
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
                                   "records": []})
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
    return hist, early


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
# length and C_max. Ranges and SNR do not depend on G, so the scaling of the
# transforms does not enter the float model.
def pulse_filter(cfg, x):
    coef = np.array(cfg["coef"], dtype=np.float64)
    padded = np.concatenate([x, np.zeros(TAPS - 1)])
    y = signal.correlate(padded, coef, mode="valid")
    return (y, 1.0, float(np.sum(coef)), float(np.sum(coef * coef)), TAPS,
            float(np.max(np.abs(coef))))


def coded_filter(x, template):
    n = len(x)
    t = np.zeros(n)
    t[:256] = template[:min(256, n)]
    y = np.real(np.fft.ifft(np.fft.fft(x) * np.conj(np.fft.fft(t))))
    nonzero = np.nonzero(t)[0]
    length = int(nonzero[-1]) + 1 if len(nonzero) else 0
    return (y, 1.0, float(np.sum(t)), float(np.sum(t * t)), length,
            float(np.max(np.abs(t))))


# ----------------------------------------------------------------------------
# Detection
# ----------------------------------------------------------------------------
def detections(cfg, y, gain, w1, w2, width, bg, armed, dead_from, c_max):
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

    # local maxima: above the threshold, at least the left neighbour and
    # above the right one, a missing neighbour passes
    left = np.concatenate([[-np.inf], y[:-1]])
    right = np.concatenate([y[1:], [-np.inf]])
    lags = np.nonzero((y > thresholds) & (y >= left) & (y > right))[0]
    cand = [int(k) for k in lags
            if not (coded and k > n - width) and not (dead_from is not None and
                                                      k + win >= dead_from)]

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
        result.append((k + offset, snr))
    return result


# ----------------------------------------------------------------------------
# Comparison
# ----------------------------------------------------------------------------
def record_ranges(records):
    ranges = {}
    for rec in records:
        kind = rec & 0xF
        if kind != 1:
            continue
        chan = (rec >> 4) & 0xF
        ranges.setdefault(chan, []).append(((rec >> 64) & 0x7FFFF) / 256.0)
    return ranges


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
    for frame in frames:
        cfg = frame["cfg"]
        hist, early = histograms(cfg, frame["first"], shots, events)
        rtl = record_ranges(frame["records"])
        coded = bool(cfg["mode"] & 1)
        if coded and frame["template"] is None:
            continue
        for chan in range(16):
            if not (cfg["chen"] >> chan) & 1:
                continue
            x, armed, dead_from, clamp_at = corrected(cfg, hist[chan], early[chan])
            bg = background(x, dead_from, clamp_at)
            if bg is None:
                continue
            if coded:
                y, gain, w1, w2, width, c_max = coded_filter(x, frame["template"])
            else:
                y, gain, w1, w2, width, c_max = pulse_filter(cfg, x)
            for rng, snr in detections(cfg, y, gain, w1, w2, width, bg, armed, dead_from,
                                       c_max):
                if snr < SNR_MIN:
                    continue
                total += 1
                near = [r for r in rtl.get(chan, []) if abs(r - rng) <= RANGE_TOL]
                if near:
                    hits += 1
                else:
                    seen = ", ".join(f"{r:.4f}" for r in rtl.get(chan, [])) or "none"
                    print(f"MISS frame {frame['frame']} ch{chan}: float range {rng:.4f} "
                          f"(SNR {snr:.1f}), records at {seen}")

    if total == 0:
        fail("no float detection at SNR 10 or more")
    ratio = hits / total
    print(f"float ranges: {hits} of {total} detections within 1/16 bin ({100.0 * ratio:.2f} %)")
    if ratio < HIT_RATIO:
        fail(f"{100.0 * ratio:.2f} % below {100.0 * HIT_RATIO:.0f} %")
    print("FLOAT CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
