#!/usr/bin/env python3
# ============================================================================
# chain_bound.py : correlation error bound against the bit-exact chain
# ============================================================================
"""Runs template and data jobs through the bit-exact transform model
(sdf_fixed.py) and compares every correlation output sample with 2^g times
the exact circular correlation. The largest error of each run must stay
within the bound of the float model (mdt_float_model.py), and the gain of
the chain must equal the plan of the float model. Exit status 1 otherwise.
"""

import math
import random
import sys

import numpy as np

import mdt_float_model as fm
import sdf_fixed as sf


# Largest error of an inverse output sample (real part, LSB) from the
# triangle inequality, printed to show how loose the worst case is
def worst_case(tplan, dplan, peak, log_n):
    twiddle = fm.HALF_DIAG / (1 << fm.TW_FRAC)
    step = fm.HALF_DIAG / (1 << fm.IFRAC)
    error_x = fm.forward_worst(dplan.halving, log_n)
    error_t = fm.forward_worst(tplan.halving, log_n)
    product = (error_x * peak + fm.LIM * error_t + error_x * error_t) / 2.0 ** dplan.shift
    if dplan.shift > fm.IFRAC:
        product += step
    error = 0.0
    for k in range(log_n):
        if fm.slot_active(k, log_n):
            error = error * (1.0 + twiddle) + fm.LIM * twiddle + step
        error *= 2.0
        if k in dplan.inverse:
            error = error / 2.0 + step
    return error + (1 << log_n) * product / 2.0 ** len(dplan.inverse) + fm.OUT_ROUND


def templates(rng):
    def coded(chips, high, low):
        values = [high if rng.randrange(2) else low for _ in range(chips)]
        values[0] = values[-1] = high
        return values + [0] * (256 - chips)

    graded = [rng.choice((0, 1000 + rng.randrange(31768))) for _ in range(64)]
    return [("0/20000 x 64", coded(64, 20000, 0)),
            ("+-12000 x 64", coded(64, 12000, -12000)),
            ("0/1 x 32", coded(32, 1, 0)),
            ("+-32767 x 256", coded(256, 32767, -32767)),
            ("graded x 64", [32767] + graded[1:63] + [20000] + [0] * 192)]


def histograms(rng, n):
    echo = [0.0] * n
    for centre, height in ((n // 8, 400.0), (n // 2, 150.0)):
        for k in range(max(centre - 40, 0), min(centre + 40, n)):
            echo[k] += height * math.exp(-0.5 * ((k - centre) / 12.0) ** 2)
    low = [16 * min(4095, int(np.random.default_rng(n).poisson(2.0 + e))) for e in echo]
    full = [16 * rng.randrange(4096) for _ in range(n)]
    corrected = [min(65535, int(rng.gauss(600.0 + 40.0 * e, 30.0)) & 0xFFFF) for e in echo]
    return [("counts with echoes", low), ("full-scale random", full),
            ("corrected values", corrected)]


def run(log_n, name, tpl, label, data):
    n = 1 << log_n
    cfg = {"auto": 1, "sfwd": 0, "sinv": 0, "xshift": 0}
    tplan = fm.TemplatePlan(cfg, tpl, log_n)
    settings = sf.Settings(log_n - 8, 1, 0, 0, 0, 1)
    word = sf.scale_word(tplan.total, tplan.full, tplan.shift)
    total = sum(abs(v) for v in data)
    samples = (sf.job_samples(sf.JOB_TPL, tpl + [0] * (n - 256), word) +
               sf.job_samples(sf.JOB_DATA, data, sf.scale_word(total, fm.DATA_FULL, 0)) +
               sf.flush_samples(log_n))
    out_ffw, _, out_fiv, gains = sf.chain(samples, [settings, settings])
    peak = sf.conjugate_peak(sf.blocks_of(out_ffw, sf.JOB_TPL)[-1])
    dplan = fm.DataPlan(cfg, tplan, total, fm.DATA_FULL, log_n, peak)
    plans = {fm.DataPlan(cfg, tplan, total, fm.DATA_FULL, log_n, p).gain for p in tplan.peaks}

    x = np.array(data, dtype=np.float64)
    y = fm.coded_filter(x, np.array(tpl, dtype=np.float64))[0]
    out = np.array([s[0] for s in sf.blocks_of(out_fiv, sf.JOB_DATA)[0]], dtype=np.float64)
    error = float(np.max(np.abs(out - y * 2.0 ** dplan.gain)))
    bound = fm.chain_bound(fm.chain_sigma(x, tplan, dplan, log_n))
    ok = gains == [dplan.gain] and dplan.gain in plans and error <= bound
    print(f"{'PASS' if ok else 'FAIL'} N={n:4d} {name:14s} {label:18s} g={dplan.gain:3d} "
          f"largest error {error:7.3f} LSB, bound {bound:7.3f} LSB ({error / bound:5.3f}), "
          f"worst case {worst_case(tplan, dplan, peak, log_n):9.1f} LSB")
    return ok, error / bound


def main():
    rng = random.Random(1)
    results = []
    for log_n in (8, 9, 10, 11):
        for name, tpl in templates(rng):
            for label, data in histograms(rng, 1 << log_n):
                results.append(run(log_n, name, tpl, label, data))
    failed = sum(1 for ok, _ in results if not ok)
    print(f"CHAIN BOUND {len(results)} runs, {failed} failed, largest error "
          f"{max(r for _, r in results):.3f} of the bound")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
