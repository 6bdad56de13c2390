#!/usr/bin/env python3
# ============================================================================
# sqnr_templates.py : correlation SQNR per template class
# ============================================================================
"""Usage: sqnr_templates.py [--seed S] [--histograms H] [--templates T]

Runs template jobs and MULTI_EVENT data jobs through the bit-exact
transform model (sdf_fixed.py) with AUTO set, and gives the correlation
SQNR of each template class as the sdf bench defines it: 10 log10 of the
energy of 2^g c over that of y - 2^g c, y the data job's output and c the
float64 circular correlation c[k] = sum over i of t[i] x[(i + k) mod N].

Every class correlates the same H full-scale uniform random histograms
(counts 0 to 4,095, data 16 times the count, S the exact sum) with T
random templates of its kind, H / T histograms per template. A class line
gives the worst histogram and the pooled SQNR (energies summed over the
class, each run taken against its own c). Exits 1 on a crash, on a data
job without its gain or its N output samples, when one histogram run alone
differs from the same histogram behind other data jobs, and when the
random binary class at 2,048 points reads below the requirement's 55 dB
on its worst histogram.
"""

import argparse
import math
import sys

import numpy as np

import sdf_fixed as sf

AMPLITUDE = 32767
TEMPLATE_LEN = 256
COUNT_MAX = 4095
REQUIRED_DB = 55.0


# ----------------------------------------------------------------------------
# Templates of 256 samples at +-32,767
# ----------------------------------------------------------------------------
def random_binary(rng):
    return rng.choice((AMPLITUDE, -AMPLITUDE), TEMPLATE_LEN).tolist()


def balanced_code(chips):
    def make(rng):
        signs = np.array([1] * (chips // 2) + [-1] * (chips // 2))
        rng.shuffle(signs)
        return np.repeat(signs * AMPLITUDE, TEMPLATE_LEN // chips).tolist()
    return make


def periodic(period):
    def make(rng):
        half = [AMPLITUDE] * (period // 2) + [-AMPLITUDE] * (period // 2)
        phase = int(rng.integers(period))
        return [half[(i + phase) % period] for i in range(TEMPLATE_LEN)]
    return make


CLASSES = [
    ("random binary", 11, random_binary),
    ("balanced code, 32 chips of 8 bins", 11, balanced_code(32)),
    ("balanced code, 16 chips of 16 bins", 11, balanced_code(16)),
    ("period 2", 11, periodic(2)),
    ("period 4", 11, periodic(4)),
    ("period 2", 8, periodic(2)),
]


# ----------------------------------------------------------------------------
# One template job, its data jobs and a flush
# ----------------------------------------------------------------------------
def run_template(log_n, tpl, histograms):
    """Outputs and gain of every data job behind one template job."""
    n = 1 << log_n
    cfg = sf.Settings(log_n - 8, 1, 0, 0, 0, 1)
    samples = sf.template_job(tpl + [0] * (n - TEMPLATE_LEN), True)[3]
    for data in histograms:
        samples += sf.job_samples(sf.JOB_DATA, data, sf.scale_word(sum(data), sf.DATA_FULL, 0), 1)
    samples += sf.flush_samples(log_n)
    _, _, out_fiv, gains = sf.chain(samples, [cfg, cfg])
    blocks = sf.blocks_of(out_fiv, sf.JOB_DATA)
    if len(blocks) != len(histograms) or len(gains) != len(histograms):
        raise RuntimeError("%d data jobs gave %d blocks and %d gains" %
                           (len(histograms), len(blocks), len(gains)))
    results = []
    for block, gain in zip(blocks, gains):
        if len(block) != n:
            raise RuntimeError("data block of %d samples at N = %d" % (len(block), n))
        output = np.array([sample[0] for sample in block], dtype=np.float64)
        asat = any(sf.bit(sample[2], sf.SB_ASAT) for sample in block)
        results.append((output, gain, asat))
    return results


def correlation(tpl, data):
    """Exact in float64: every partial sum stays below 2^53."""
    x = np.array(data, dtype=np.float64)
    c = np.zeros(len(data))
    for i, value in enumerate(tpl):
        if value:
            c += value * np.roll(x, -i)
    return c


def energies(output, gain, reference):
    expect = reference * 2.0 ** gain
    return float(np.sum(expect ** 2)), float(np.sum((output - expect) ** 2))


def decibel(signal, error):
    if error <= 0.0 or signal <= 0.0:
        raise RuntimeError("SQNR undefined: signal %g, error %g" % (signal, error))
    return 10.0 * math.log10(signal / error)


# ----------------------------------------------------------------------------
# Classes
# ----------------------------------------------------------------------------
def measure(name, log_n, make, templates, histograms, rng):
    n = 1 << log_n
    per_template = len(histograms) // templates
    worst = None
    signal_sum = error_sum = 0.0
    asat_runs = 0
    gains = set()
    for index in range(templates):
        tpl = make(rng)
        group = [data[:n] for data in histograms[index * per_template:(index + 1) * per_template]]
        for data, (output, gain, asat) in zip(group, run_template(log_n, tpl, group)):
            signal, error = energies(output, gain, correlation(tpl, data))
            sqnr = decibel(signal, error)
            worst = sqnr if worst is None else min(worst, sqnr)

            # pooled against c, so that runs of different g weigh alike
            signal_sum += signal / 4.0 ** gain
            error_sum += error / 4.0 ** gain
            asat_runs += asat
            gains.add(gain)
    pooled = decibel(signal_sum, error_sum)
    print("SQNR TEMPLATES %s, N=%d: worst %.1f dB, pooled %.1f dB "
          "(%d histograms, %d templates, gain %d to %d, asat in %d)" %
          (name, n, worst, pooled, per_template * templates, templates, min(gains), max(gains),
           asat_runs))
    sys.stdout.flush()
    return worst


def batch_check(histograms, rng):
    """A data job's output does not depend on the data jobs around it."""
    tpl = random_binary(rng)
    alone = run_template(11, tpl, histograms[1:2])[0]
    batched = run_template(11, tpl, histograms[:3])[1]
    same = np.array_equal(alone[0], batched[0]) and alone[1:] == batched[1:]
    print("SQNR TEMPLATES batch check: one data job alone %s the second of three" %
          ("equals" if same else "DIFFERS FROM"))
    return same


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--histograms", type=int, default=200)
    parser.add_argument("--templates", type=int, default=40)
    args = parser.parse_args()
    if args.templates < 1 or args.histograms % args.templates:
        print("SQNR TEMPLATES FAIL: histograms must be a multiple of templates")
        return 1

    rng = np.random.default_rng(args.seed)
    histograms = [(16 * rng.integers(0, COUNT_MAX + 1, 2048)).tolist()
                  for _ in range(args.histograms)]
    ok = batch_check(histograms, rng)
    worst = {}
    for name, log_n, make in CLASSES:
        worst[name, log_n] = measure(name, log_n, make, args.templates, histograms, rng)

    binary = worst["random binary", 11]
    print("SQNR TEMPLATES random binary at 2,048 points: worst %.1f dB, required %.0f dB, %s" %
          (binary, REQUIRED_DB, "met" if binary >= REQUIRED_DB else "MISSED"))
    return 0 if ok and binary >= REQUIRED_DB else 1


if __name__ == "__main__":
    sys.exit(main())
