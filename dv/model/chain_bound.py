#!/usr/bin/env python3
# ============================================================================
# chain_bound.py : correlation error bound against the bit-exact chain
# ============================================================================
"""Runs template and data jobs through the bit-exact transform model
(sdf_fixed.py) and compares every correlation output sample with 2^g times
the exact circular correlation. The largest error of each run must stay
within the bound of the float model (mdt_float_model.py), and the gain of
the chain must equal the plan of the float model. It then finds, per size,
the largest bound B over the AUTO plans of MULTI_EVENT data jobs and the
grid step Q_min derived from it, and compares Q_min with the table that
the Transforms datasheet states. Exit status 1 otherwise.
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


# ----------------------------------------------------------------------------
# Worst bound over the plans of a size
# ----------------------------------------------------------------------------
TPL_MAX = 32768
CHIPS = 256


def octaves(low, high, steps):
    count = int(math.ceil(math.log2(high / low) * steps)) if high > low else 0
    return sorted({min(high, int(low * 2.0 ** (k / steps))) for k in range(count + 1)} | {high})


# Data jobs: S = 16 A with A = 1 to 2^23 - 1, M = 65,535, so the sum of
# squares is at most min(M S, S^2). The tops of the forward buckets are
# included, because B grows with S inside a bucket.
def data_jobs(log_n):
    full = fm.DATA_FULL
    counts = set(octaves(1, fm.ACCEPT_MAX, 2)) | set(range(1, 17))
    counts |= {(fm.LIM << h) // 16 for h in range(log_n + 1) if (fm.LIM << h) // 16 <= fm.ACCEPT_MAX}
    jobs = []
    for count in sorted(counts):
        total = 16 * count
        halving, exponent = fm.forward_halvings(total, full, log_n)
        power = min(full * total, total * total) / (1 << log_n)
        noise, power = fm.transform_noise(halving, log_n, False, power)
        jobs.append((total, exponent, noise, power))
    return jobs


# Template jobs: M_t = TMAX 2^e_t for every shift e_t a 16-bit sample can
# take, S_t from M_t to 256 M_t, and T_pk from the least value its
# spectrum allows (M_t / 2^H_t, the rms) to the largest. The power of the
# stored spectrum is at most min(M_t S_t, S_t^2) / 4^H_t and T_pk^2.
def template_jobs(log_n):
    fulls = set()
    for shift in range(fm.TPL_SHIFT_MAX + 1):
        tmax = min(TPL_MAX, fm.LIM >> shift)
        if tmax and (tmax << shift) <= fm.LIM and (shift == fm.TPL_SHIFT_MAX or (tmax << (shift + 1)) > fm.LIM):
            fulls.add(tmax << shift)
    jobs = []
    for full in sorted(fulls):
        shifts = tuple(e for e in range(fm.TPL_SHIFT_MAX + 1)
                       if min(TPL_MAX, fm.LIM >> e) << e == full)
        totals = set(octaves(full, CHIPS * full, 2)) | {fm.LIM << h for h in range(9)
                                                        if full <= fm.LIM << h <= CHIPS * full}
        for total in sorted(totals):
            halving, exponent = fm.forward_halvings(total, full, log_n)
            top = int(math.sqrt(2.0) * total / 2 ** exponent) + 1
            for peak in octaves(max(1, full >> exponent), top, 2):
                power = min(full * total, total * total, peak * peak * 4.0 ** exponent) / (1 << log_n)
                noise, power = fm.transform_noise(halving, log_n, False, power)
                jobs.append((total, full, exponent, peak, noise, power, shifts))
    return jobs


def plan_bound(log_n, data, template, inverse_cache):
    total, h_x, noise_x, power_x = data
    tpl_total, tpl_full, h_t, peak, noise_t, power_t = template[:6]
    product = total * min(tpl_total, peak << h_t)
    cross = min(total * tpl_full, fm.DATA_FULL * tpl_total)
    base = h_x + h_t
    shift = fm.least_exponent(product, base)
    inverse = []
    previous = 0
    for i in range(1, log_n + 1):
        h = fm.least_exponent(min(cross << log_n, product << i), shift + base)
        if h > previous:
            inverse.append(i - 1)
        previous = h
    inverse = frozenset(inverse)
    noise_z = (noise_x * power_t + noise_t * power_x + noise_x * noise_t) / 4.0 ** shift
    if shift > fm.IFRAC:
        noise_z += 0.5 / 4.0 ** fm.IFRAC
    power_z = power_x * power_t / 4.0 ** shift

    # the inverse noise is affine in its input power
    if inverse not in inverse_cache:
        inverse_cache[inverse] = (fm.transform_noise(inverse, log_n, True, 0.0)[0],
                                  fm.transform_noise(inverse, log_n, True, 1.0)[0])
    at_zero, at_one = inverse_cache[inverse]
    noise_y = at_zero + (at_one - at_zero) * power_z + noise_z * (1 << log_n) / 4.0 ** len(inverse)
    return fm.chain_bound(math.sqrt(noise_y / 2.0)), (h_x, h_t, shift, len(inverse))


# The largest bound of the size, and the largest for each gain exponent
# g = n + e_t - H_t - H_x - s - HI_n of the plan
def worst_bound(log_n):
    inverse_cache = {}
    worst = (0.0, None, None, None)
    by_gain = {}
    templates_of_size = template_jobs(log_n)
    for data in data_jobs(log_n):
        for template in templates_of_size:
            bound, plan = plan_bound(log_n, data, template, inverse_cache)
            if bound > worst[0]:
                worst = (bound, plan, data, template)
            h_x, h_t, shift, inverse = plan
            for e_t in template[6]:
                gain = log_n + e_t - h_t - h_x - shift - inverse
                by_gain[gain] = max(by_gain.get(gain, 0.0), bound)
    return worst + (by_gain,)


# ----------------------------------------------------------------------------
# Size term of the nomination bound (Lane Model Notes, section 6.1)
# ----------------------------------------------------------------------------
# B_N = NOMB_n for a data job that halves in the forward transform
# (H_x >= 1), else max(NOMB_n, 2^(g - e_t + NOMB_GAIN)), must lie at or
# above B of every plan. The refinement is a study and not built, so the
# values are those of the lane model, LM_NOMB_* and LM_NOMB_GAIN.
NOMB_STATED = {8: 256, 9: 256, 10: 512, 11: 512}
NOMB_GAIN = 22


def nomination_terms():
    failed = False
    for log_n in (8, 9, 10, 11):
        floor = NOMB_STATED[log_n]
        inverse_cache = {}
        halved = 0.0
        short = set()
        unhalved = {}
        for data in data_jobs(log_n):
            for template in template_jobs(log_n):
                bound, (h_x, h_t, shift, inverse) = plan_bound(log_n, data, template, inverse_cache)
                if h_x > 0:
                    halved = max(halved, bound)
                    if bound > floor:
                        short.add(("H_x", h_x))
                    continue
                exponent = log_n - h_t - shift - inverse
                unhalved[exponent] = max(unhalved.get(exponent, 0.0), bound)
                if exponent + NOMB_GAIN <= 17 and bound > max(floor, 2.0 ** (exponent + NOMB_GAIN)):
                    short.add(("g - e_t", exponent))
        failed |= bool(short)
        low = max(b for g, b in unhalved.items() if 2 ** (g + NOMB_GAIN) <= floor)
        print(f"{'PASS' if not short else 'FAIL'} N={1 << log_n:4d} B_N={floor}: largest B "
              f"{halved:.1f} LSB with H_x >= 1, {low:.1f} LSB with H_x = 0 and "
              f"2^(g - e_t + {NOMB_GAIN}) <= B_N, {max(unhalved.values()):.1f} LSB with H_x = 0, "
              f"plans not covered: {sorted(short) or 'none'}")
    return failed


# Q_min exponents per size as the Transforms datasheet states them
QMIN_STATED = {8: 19, 9: 19, 10: 19, 11: 19}


def grid_steps():
    failed = False
    for log_n in (8, 9, 10, 11):
        bound, plan, data, template, _ = worst_bound(log_n)
        q_min = 0
        while 2.0 ** (q_min - 1) <= bound:
            q_min += 1
        h_x, h_t, shift, inverse = plan
        listed = QMIN_STATED[log_n]
        ok = listed == q_min
        failed |= not ok
        print(f"{'PASS' if ok else 'FAIL'} N={1 << log_n:4d} worst B {bound:10.1f} LSB with "
              f"H_x={h_x} H_t={h_t} s={shift} HI_n={inverse}, A={data[0] // 16} "
              f"M_t={template[1]} S_t={template[0]} T_pk={template[3]}: Q_min 2^{q_min}, "
              f"stated 2^{listed}")
    return failed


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
    grid_failed = grid_steps()
    print(f"GRID STEP {'FAILED' if grid_failed else 'PASSED'}")
    nomination_failed = nomination_terms()
    print(f"NOMINATION BOUND {'FAILED' if nomination_failed else 'PASSED'}")
    return 1 if failed or grid_failed or nomination_failed else 0


if __name__ == "__main__":
    sys.exit(main())
