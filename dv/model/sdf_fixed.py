#!/usr/bin/env python3
# ============================================================================
# sdf_fixed.py : bit-exact model of mdt_ffw, mdt_xsp and mdt_fiv
# ============================================================================
"""Usage: sdf_fixed.py DUMP_DIR
       sdf_fixed.py --selftest

Replays every run found in DUMP_DIR (files written by the sdf bench) through
the fixed-point model of the Transforms datasheet (Arithmetic section) with
the per-job scaling of the Interface Specification (section 9.1), and
compares the unit outputs sample by sample. The product bound of a data job
takes the peak T_pk of the stored template spectrum, and the inverse
transform carries 21-bit samples with three fraction bits. The asat bit is
compared as the OR over each job's output samples of a unit. Exits 1 on any
mismatch, on a run with a missing file or no sample to compare, and on a
folder without runs.

Files of run R (one sample a line, decimal):
  R.snap      two lines "size coded sfwd sinv xshift auto", slots 0 and 1
  R.ffw_in    "data sb word"     mdt_ffw input, word the job's scale word on
                                 its first sample (S 27:0, M 44:28, e 49:45)
  R.ffw_out   "re im sb"         mdt_ffw output
  R.xsp_out   "re im sb"         mdt_xsp output, 21 bits in 1/8 LSB
  R.fiv_out   "re sb"            mdt_fiv output of the chain
  R.gain      "g"                gain exponent announced for each data job
  R.solo_in   "re im sb mask"    input of the stand-alone mdt_fiv, 21 bits in
                                 1/8 LSB, mask the inverse halving mask on a
                                 job's first sample
  R.solo_out  "re sb"            its output
Every field is required, and so is R.gain with the chain files. A run holds
the chain files, the stand-alone files or both, and starts from reset.

--selftest checks the arithmetic against values from the datasheets, the
inverse path and the mdt_xsp rules on hand-made blocks, the product bit by
bit and a few blocks against float64 transforms and correlations, and that
a run with empty dumps fails.
"""

import contextlib
import glob
import io
import math
import os
import random
import sys
import tempfile
from collections import deque

# ----------------------------------------------------------------------------
# Formats
# ----------------------------------------------------------------------------
DATA_MAX = (1 << 17) - 1
DATA_MIN = -(1 << 17)
IDATA_MAX = (1 << 20) - 1
IDATA_MIN = -(1 << 20)
IFRAC = 3
STAGES = 11
POS_MOD = 1 << STAGES
TW_FRAC = 15
TW_TABLE = 2048
FIXED_TPL_SHIFT = 2
XSP_EXTRA_SHIFT = 2
SCALE_LIM = 130816
DATA_FULL = 65535

WORD_SUM_W = 28
WORD_MAX_LSB = 28
WORD_MAX_W = 17
WORD_TSHIFT_LSB = 45
WORD_TSHIFT_W = 5

SB_FIRST = 0
SB_JOB_LSB = 6
SB_SNAP = 8
SB_ASAT = 9
JOB_DATA, JOB_TPL, JOB_FLUSH = 0, 1, 2


def saturate(value):
    if value > DATA_MAX:
        return DATA_MAX, True
    if value < DATA_MIN:
        return DATA_MIN, True
    return value, False


def saturate_wide(value):
    if value > IDATA_MAX:
        return IDATA_MAX, True
    if value < IDATA_MIN:
        return IDATA_MIN, True
    return value, False


def bit(word, index):
    return (word >> index) & 1


def with_asat(sb, asat):
    return (sb & ~(1 << SB_ASAT)) | (int(bool(asat)) << SB_ASAT)


def job_of(sb):
    return (sb >> SB_JOB_LSB) & 3


def ones(mask, log_n):
    return bin(mask & ((1 << log_n) - 1)).count("1")


# ----------------------------------------------------------------------------
# Rounding
# ----------------------------------------------------------------------------
def round_even(value, shift):
    if shift == 0:
        return value
    quotient = value >> shift
    rest = value - (quotient << shift)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and quotient & 1):
        quotient += 1
    return quotient


# ----------------------------------------------------------------------------
# Twiddles: C(e) = round(32768 cos(2 pi e / 2048)), S(e) likewise
# ----------------------------------------------------------------------------
def nearest(value):
    return int(math.floor(value + 0.5))


TW_COS = [nearest((1 << TW_FRAC) * math.cos(2.0 * math.pi * e / TW_TABLE)) for e in range(TW_TABLE)]
TW_SIN = [nearest((1 << TW_FRAC) * math.sin(2.0 * math.pi * e / TW_TABLE)) for e in range(TW_TABLE)]


class Arithmetic:
    """Rounding points of the datapath, one method each"""

    def halve(self, value, inverse, k, job):
        return round_even(value, 1)

    def twiddle(self, index, inverse, job):
        return TW_COS[index], (TW_SIN[index] if inverse else -TW_SIN[index])

    def twiddle_product(self, value, inverse, job):
        return round_even(value, TW_FRAC)

    def product(self, value, shift, job):
        if shift < IFRAC:
            return value << (IFRAC - shift)
        return round_even(value, shift - IFRAC)

    def output(self, value, job):
        return round_even(value, IFRAC)


# ----------------------------------------------------------------------------
# Settings and per-job scaling plans
# ----------------------------------------------------------------------------
class Settings:
    def __init__(self, size, coded, sfwd, sinv, xshift, auto=0):
        self.log_n = 8 + size
        self.coded = bool(coded)
        self.sfwd = sfwd
        self.sinv = sinv
        self.xshift = xshift
        self.auto = bool(auto)


# settings of samples ahead of the first job after reset
IDLE_SETTINGS = Settings(3, 0, 0, 0, 0)


class Job:
    def __init__(self, kind, cfg):
        self.kind = kind
        self.cfg = cfg
        self.fwd = frozenset()
        self.inv = frozenset()
        self.shift = cfg.xshift + XSP_EXTRA_SHIFT
        self.tpl_shift = FIXED_TPL_SHIFT


def scale_word(total, full, tpl_shift):
    return total | (full << WORD_MAX_LSB) | (tpl_shift << WORD_TSHIFT_LSB)


def split_word(word):
    total = word & ((1 << WORD_SUM_W) - 1)
    full = (word >> WORD_MAX_LSB) & ((1 << WORD_MAX_W) - 1)
    tpl_shift = (word >> WORD_TSHIFT_LSB) & ((1 << WORD_TSHIFT_W) - 1)
    return total, full, tpl_shift


def exponent(bound, base):
    """Least H >= 0 with bound <= LIM 2^(H + base)."""
    h = 0
    while bound > SCALE_LIM << (h + base):
        h += 1
    return h


def forward_plan(total, full, log_n):
    halving = set()
    previous = 0
    for i in range(1, log_n + 1):
        h = exponent(min(total, full << i), 0)
        if h > previous:
            halving.add(log_n - i)
        previous = h
    return frozenset(halving), previous


def inverse_plan(product, cross, log_n, base):
    halving = set()
    previous = 0
    for i in range(1, log_n + 1):
        h = exponent(min(cross << log_n, product << i), base)
        if h > previous:
            halving.add(i - 1)
        previous = h
    return frozenset(halving), previous


class Planner:
    """Scaling of each job as mdt_ffw sees its first sample. The product
    shift, inverse plan and gain of a data job wait for the peak of the
    stored template spectrum, so finish() completes them once the forward
    output is known."""

    def __init__(self):
        self.template = (0, 0, 0, 0, None)
        self.data_jobs = []
        self.gains = []

    def plan(self, cfg, kind, word):
        job = Job(kind, cfg)
        log_n = cfg.log_n
        if kind == JOB_FLUSH:
            return job
        total, full, tpl_shift = split_word(word)
        if cfg.auto:
            job.fwd, h_job = forward_plan(total, full, log_n)
            if kind == JOB_TPL:
                job.tpl_shift = tpl_shift
        else:
            job.fwd = frozenset(k for k in range(log_n) if bit(cfg.sfwd, k))
            job.inv = frozenset(k for k in range(log_n) if bit(cfg.sinv, k))
            h_job = ones(cfg.sfwd, log_n)
            tpl_shift = FIXED_TPL_SHIFT
        if kind == JOB_TPL and cfg.coded:
            self.template = (total, full, tpl_shift, h_job, job)
        elif kind == JOB_DATA:
            self.data_jobs.append((job, self.template, total, full, h_job))
        return job

    def finish(self, peaks):
        for job, template, total, full, h_job in self.data_jobs:
            cfg = job.cfg
            log_n = cfg.log_n
            if not cfg.coded:
                self.gains.append(0)
                continue
            if not cfg.auto:
                self.gains.append(log_n - 2 * ones(cfg.sfwd, log_n) - cfg.xshift -
                                  ones(cfg.sinv, log_n))
                continue
            s_t, m_t, e_t, h_t, tpl_job = template
            product = total * min(s_t, peaks.get(tpl_job, 0) << h_t)
            cross = min(total * m_t, full * s_t)
            base = h_job + h_t
            job.shift = exponent(product, base)
            job.inv, h_inv = inverse_plan(product, cross, log_n, job.shift + base)
            self.gains.append(log_n + e_t - h_t - h_job - job.shift - h_inv)
        self.data_jobs = []


def spectrum_peaks(stream):
    """T_pk of every CODED template job: the largest |re| + |im| over its
    stored spectrum, the conjugate with the imaginary part saturated."""
    peaks = {}
    for re, im, sb, tag in stream:
        if job_of(sb) == JOB_TPL and tag.cfg.coded:
            conj_im, _ = saturate(-im)
            peaks[tag] = max(peaks.get(tag, 0), abs(re) + abs(conj_im))
    return peaks


# ----------------------------------------------------------------------------
# Butterfly stage with delay 2^k
# ----------------------------------------------------------------------------
def stage(stream, k, inverse, arith):
    limit = saturate_wide if inverse else saturate
    delay = 1 << k
    held = deque()
    active = False
    coded, scale, log_n, job = False, False, STAGES, None
    pos_next = 0
    out = []
    for re, im, sb, tag in stream:
        first = bit(sb, SB_FIRST)
        if first:
            job = tag
            log_n, coded = tag.cfg.log_n, tag.cfg.coded
            scale = k in (tag.inv if inverse else tag.fwd)
            now_active = k < log_n
            if now_active and not active:
                held.clear()
            active = now_active
        pos = 0 if first else pos_next
        pos_next = (pos + 1) % POS_MOD
        if not active:
            out.append((re, im, sb, tag))
            continue
        if len(held) < delay:
            held.append((re, im, sb, tag))
            continue
        m_re, m_im, m_sb, m_tag = held.popleft()
        if not (coded and bit(pos, k)):
            out.append((m_re, m_im, m_sb, m_tag))
            held.append((re, im, sb, tag))
            continue

        # compute phase
        if inverse:
            rotate = (k + log_n) % 2 == 1 and k >= 1 and bit(pos, k - 1)
            b_re, b_im = (-im, re) if rotate else (re, im)
        else:
            rotate = (k + log_n) % 2 == 0 and k + 1 < STAGES and bit(pos, k + 1)
            b_re, b_im = (im, -re) if rotate else (re, im)

        def rounded(value):
            return limit(arith.halve(value, inverse, k, job) if scale else value)

        out_re, sat_a = rounded(m_re + b_re)
        out_im, sat_b = rounded(m_im + b_im)
        keep_re, sat_c = rounded(m_re - b_re)
        keep_im, sat_d = rounded(m_im - b_im)
        asat_in = bit(m_sb, SB_ASAT) or bit(sb, SB_ASAT)
        out.append((out_re, out_im, with_asat(m_sb, asat_in or sat_a or sat_b), m_tag))
        held.append((keep_re, keep_im, with_asat(sb, asat_in or sat_c or sat_d), tag))
    return out


# ----------------------------------------------------------------------------
# Twiddle slot at position s
# ----------------------------------------------------------------------------
def slot(stream, s, inverse, arith):
    limit = saturate_wide if inverse else saturate
    use, job = False, None
    pos_next = 0
    out = []
    for re, im, sb, tag in stream:
        first = bit(sb, SB_FIRST)
        if first:
            job = tag
            cfg = tag.cfg
            use = cfg.coded and cfg.log_n % 2 == s % 2 and s + 2 <= cfg.log_n
        pos = 0 if first else pos_next
        pos_next = (pos + 1) % POS_MOD
        if not use:
            out.append((re, im, sb, tag))
            continue
        quarter = (pos >> s) & 3
        beta = (0, 2, 1, 3)[quarter]
        index = (beta * (pos & ((1 << s) - 1))) << (9 - s)
        w_re, w_im = arith.twiddle(index, inverse, job)
        p_re = re * w_re - im * w_im
        p_im = re * w_im + im * w_re
        y_re, sat_re = limit(arith.twiddle_product(p_re, inverse, job))
        y_im, sat_im = limit(arith.twiddle_product(p_im, inverse, job))
        out.append((y_re, y_im, with_asat(sb, bit(sb, SB_ASAT) or sat_re or sat_im), tag))
    return out


# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
def ffw(samples, snaps, planner, arith):
    job = Job(JOB_FLUSH, IDLE_SETTINGS)
    stream = []
    for data, sb, word in samples:
        if bit(sb, SB_FIRST):
            job = planner.plan(snaps[bit(sb, SB_SNAP)], job_of(sb), word)
        if job.cfg.coded and job_of(sb) == JOB_TPL:
            value, over = saturate(data << job.tpl_shift)
            stream.append((value, 0, with_asat(sb, bit(sb, SB_ASAT) or over), job))
        else:
            stream.append((data, 0, sb, job))
    for k in range(STAGES - 1, -1, -1):
        stream = stage(stream, k, False, arith)
        if 1 <= k <= 9:
            stream = slot(stream, k, False, arith)
    return stream


def xsp(stream, arith):
    coded, shift, job = False, XSP_EXTRA_SHIFT, None
    spectrum = {}
    tpl_sat = False
    bin_next = 0
    out = []
    for re, im, sb, tag in stream:
        first = bit(sb, SB_FIRST)
        if first:
            job = tag
            coded, shift = tag.cfg.coded, tag.shift
        index = 0 if first else bin_next
        bin_next = (index + 1) % POS_MOD
        kind = job_of(sb)
        if not coded:
            out.append((re << IFRAC, im << IFRAC, sb, tag))
        elif kind == JOB_TPL:
            conj_im, over = saturate(-im)
            spectrum[index] = (re, conj_im)
            tpl_sat = (False if first else tpl_sat) or bool(bit(sb, SB_ASAT)) or over
        elif kind == JOB_DATA:
            if index not in spectrum:
                raise ValueError("data bin %d read before the template wrote it" % index)
            c_re, c_im = spectrum[index]
            p_re = re * c_re - im * c_im
            p_im = re * c_im + im * c_re
            y_re, sat_re = saturate_wide(arith.product(p_re, shift, job))
            y_im, sat_im = saturate_wide(arith.product(p_im, shift, job))
            asat = bit(sb, SB_ASAT) or tpl_sat or sat_re or sat_im
            out.append((y_re, y_im, with_asat(sb, asat), tag))
        elif kind == JOB_FLUSH:
            out.append((0, 0, sb, tag))
        else:
            out.append((re << IFRAC, im << IFRAC, sb, tag))
    return out


def fiv(stream, arith):
    for k in range(STAGES):
        if 1 <= k <= 9:
            stream = slot(stream, k, True, arith)
        stream = stage(stream, k, True, arith)

    # integer output
    out = []
    for re, im, sb, tag in stream:
        y_re, over = saturate(arith.output(re, tag))
        y_im, _ = saturate(arith.output(im, tag))
        out.append((y_re, y_im, with_asat(sb, bit(sb, SB_ASAT) or over), tag))
    return out


def chain(samples, snaps, arith=None):
    """Runs mdt_ffw, mdt_xsp and mdt_fiv; samples are (data, sb, word)."""
    arith = arith or Arithmetic()
    planner = Planner()
    out_ffw = ffw(samples, snaps, planner, arith)
    planner.finish(spectrum_peaks(out_ffw))
    out_xsp = xsp(out_ffw, arith)
    out_fiv = fiv(out_xsp, arith)
    return out_ffw, out_xsp, out_fiv, planner.gains


def solo(samples, snaps, arith=None):
    """Runs the stand-alone mdt_fiv; samples are (re, im, sb, mask)."""
    arith = arith or Arithmetic()
    job = Job(JOB_FLUSH, IDLE_SETTINGS)
    stream = []
    for re, im, sb, mask in samples:
        if bit(sb, SB_FIRST):
            cfg = snaps[bit(sb, SB_SNAP)]
            job = Job(job_of(sb), cfg)
            job.inv = frozenset(k for k in range(cfg.log_n) if bit(mask, k))
        stream.append((re, im, sb, job))
    return fiv(stream, arith)


# ----------------------------------------------------------------------------
# Dump comparison
# ----------------------------------------------------------------------------
def read_rows(path):
    with open(path) as handle:
        return [tuple(int(field) for field in line.split()) for line in handle if line.strip()]


def compare(name, got, expect, report):
    """Samples with asat masked, then asat as the OR over each job."""
    errors = 0
    no_asat = ~(1 << SB_ASAT)
    got_or, expect_or = [], []
    for index, (g, e) in enumerate(zip(got, expect)):
        if bit(e[-1], SB_FIRST) or not expect_or:
            got_or.append(False)
            expect_or.append(False)
        got_or[-1] = got_or[-1] or bool(bit(g[-1], SB_ASAT))
        expect_or[-1] = expect_or[-1] or bool(bit(e[-1], SB_ASAT))
        if g[:-1] != e[:-1] or g[-1] & no_asat != e[-1] & no_asat:
            if errors < 5:
                report.append("  %s sample %d: design %s, model %s" % (name, index, g, e))
            errors += 1
    for job, (g, e) in enumerate(zip(got_or, expect_or)):
        if g != e:
            report.append("  %s job %d: asat %d from the design, %d from the model" %
                          (name, job, g, e))
            errors += 1
    if len(got) != len(expect):
        report.append("  %s: %d samples from the design, %d from the model" %
                      (name, len(got), len(expect)))
        errors += 1
    return errors, len(expect)


def read_snaps(base):
    rows = read_rows(base + ".snap")
    if len(rows) != 2 or any(len(row) != 6 for row in rows):
        raise ValueError("%s.snap needs two slots of six fields" % os.path.basename(base))
    return [Settings(*row) for row in rows]


def chain_input(base):
    rows = read_rows(base + ".ffw_in")
    if any(len(row) != 3 for row in rows):
        raise ValueError("ffw_in rows need three fields")
    return rows


def solo_input(base):
    rows = read_rows(base + ".solo_in")
    if any(len(row) != 4 for row in rows):
        raise ValueError("solo_in rows need four fields")
    if any(not IDATA_MIN <= value <= IDATA_MAX for row in rows for value in row[:2]):
        raise ValueError("solo_in value outside 21 bits")
    return rows


def strip(stream, real_only):
    if real_only:
        return [(re, sb) for re, _, sb, _ in stream]
    return [(re, im, sb) for re, im, sb, _ in stream]


def check_run(folder, run):
    base = os.path.join(folder, run)
    report = []
    snaps = read_snaps(base)
    total_errors = 0
    total_samples = 0
    checked = []
    if os.path.exists(base + ".ffw_in"):
        out_ffw, out_xsp, out_fiv, gains = chain(chain_input(base), snaps)
        expected = (("ffw_out", strip(out_ffw, False)), ("xsp_out", strip(out_xsp, False)),
                    ("fiv_out", strip(out_fiv, True)))
        for name, expect in expected:
            errors, count = compare(name, read_rows(base + "." + name), expect, report)
            total_errors += errors
            total_samples += count
            checked.append(name)
        rows = read_rows(base + ".gain")
        if any(len(row) != 1 for row in rows):
            raise ValueError("gain rows need one field")
        got = [row[0] for row in rows]
        if got != gains:
            report.append("  gain: design %s, model %s" % (got, gains))
            total_errors += 1
        checked.append("gain %d jobs" % len(gains))
    if os.path.exists(base + ".solo_in"):
        expect = strip(solo(solo_input(base), snaps), True)
        errors, count = compare("solo_out", read_rows(base + ".solo_out"), expect, report)
        total_errors += errors
        total_samples += count
        checked.append("solo_out")
    if not checked:
        raise ValueError("run %s has no input file" % run)
    # A bench that fed nothing must not pass on empty dumps
    if total_samples == 0:
        raise ValueError("run %s compares no sample" % run)
    return total_errors, total_samples, checked, report


def replay(folder):
    runs = sorted(os.path.basename(path)[:-5] for path in glob.glob(os.path.join(folder, "*.snap")))
    if not runs:
        print("BITEXACT FAIL: no runs in %s" % folder)
        return 1
    failed = 0
    for run in runs:
        try:
            errors, samples, checked, report = check_run(folder, run)
        except (OSError, ValueError, IndexError) as error:
            print("BITEXACT FAIL %s: %s" % (run, error))
            failed += 1
            continue
        status = "PASS" if errors == 0 else "FAIL"
        print("BITEXACT %s %s: %d samples (%s), %d mismatches" %
              (status, run, samples, ", ".join(checked), errors))
        for line in report:
            print(line)
        failed += errors != 0
    print("BITEXACT SUMMARY: %d runs, %d failed" % (len(runs), failed))
    return 1 if failed else 0


# ----------------------------------------------------------------------------
# Self-test
# ----------------------------------------------------------------------------
def sb_word(kind, first, last, chan=0, snap=0):
    return first | (last << 1) | (chan << 2) | (kind << SB_JOB_LSB) | (snap << SB_SNAP)


def job_samples(kind, data, word, chan=0):
    count = len(data)
    return [(value, sb_word(kind, int(i == 0), int(i == count - 1), chan), word if i == 0 else 0)
            for i, value in enumerate(data)]


def flush_samples(log_n):
    return job_samples(JOB_FLUSH, [0] * (2 * ((1 << log_n) - 1) + 16), 0)


def blocks_of(stream, kind):
    blocks = []
    for sample in stream:
        if bit(sample[2], SB_FIRST):
            blocks.append([])
        if blocks:
            blocks[-1].append(sample)
    return [block for block in blocks if job_of(block[0][2]) == kind]


def bit_reverse(value, bits):
    return int(format(value, "0%db" % bits)[::-1], 2)


def slot_active(s, log_n):
    return 1 <= s <= 9 and s % 2 == log_n % 2 and s + 2 <= log_n


def transform_noise(halving, log_n, inverse, signal):
    """Mean error power of a complex sample at the output of a transform
    that starts exact, and the mean signal power there, in integer LSB^2.
    Each rounding is taken at its largest power (1/2 step^2, the step being
    1/8 LSB in the inverse), a twiddle adds its rounding and its
    quantization (1/2 LSB of 2^15 on each part) times the signal, the errors
    of different roundings are taken as uncorrelated, a butterfly doubles
    both powers and a halving quarters them."""
    noise = 0.0
    step = 0.5 / 4.0 ** IFRAC if inverse else 0.5
    twiddle = 0.5 / 4.0 ** TW_FRAC
    order = range(log_n) if inverse else range(log_n - 1, -1, -1)
    for k in order:
        if inverse and slot_active(k, log_n):
            noise += step + signal * twiddle
        signal *= 2.0
        noise *= 2.0
        if k in halving:
            signal /= 4.0
            noise = noise / 4.0 + step
        if not inverse and slot_active(k, log_n):
            noise += step + signal * twiddle
    return noise, signal


def spec_plan(total, full, log_n, inverse_terms=None):
    """Plan of section 9.1 in closed form, independent of Planner: a set of
    halving delays and the exponent."""
    def least(bound, base):
        return max(0, math.ceil(math.log2(bound / SCALE_LIM)) - base) if bound > 0 else 0

    if inverse_terms is None:
        exponents = [least(min(total, full * 2 ** i), 0) for i in range(log_n + 1)]
        delays = [log_n - i for i in range(1, log_n + 1) if exponents[i] > exponents[i - 1]]
    else:
        product, cross, base = inverse_terms
        exponents = [0] + [least(min(cross * 2 ** log_n, product * 2 ** i), base)
                           for i in range(1, log_n + 1)]
        delays = [i - 1 for i in range(1, log_n + 1) if exponents[i] > exponents[i - 1]]
    return frozenset(delays), exponents[-1]


def template_job(tpl, auto):
    """Template shift, S_t, M_t and the job's samples."""
    tmax = max(abs(v) for v in tpl)
    if not auto:
        tpl_e = FIXED_TPL_SHIFT
    elif tmax:
        tpl_e = max(e for e in range(18) if tmax * 2 ** e <= SCALE_LIM)
    else:
        tpl_e = 0
    s_t, m_t = sum(abs(v) for v in tpl) * 2 ** tpl_e, tmax * 2 ** tpl_e
    return tpl_e, s_t, m_t, job_samples(JOB_TPL, tpl, scale_word(s_t, m_t, tpl_e))


def conjugate_peak(block):
    """T_pk from a template block of the mdt_ffw output, in plain numbers."""
    return max(abs(re) + abs(min(-im, DATA_MAX)) for re, im, _, _ in block)


def product_reference(data_block, tpl_block, shift):
    """mdt_xsp data output from the forward blocks: the exact product in
    fractions, rounded half to even by round() at 1/8 LSB, 21 bits."""
    from fractions import Fraction

    out = []
    for (x_re, x_im, _, _), (t_re, t_im, _, _) in zip(data_block, tpl_block):
        c_im = min(-t_im, DATA_MAX)
        for part in (x_re * t_re - x_im * c_im, x_re * c_im + x_im * t_re):
            out.append(max(IDATA_MIN, min(IDATA_MAX, round(Fraction(part * 8, 2 ** shift)))))
    return out


def chain_case(log_n, tpl, data, name, fixed=None, earlier=None, largest=None):
    """Template job, data job and flush, with AUTO set or with the register
    schedule fixed = (sfwd, sinv, xshift), optionally behind an earlier
    template job. Checks T_pk, the plans, the product bit by bit, the
    spectrum and the correlation against float64 within the error power
    propagated through the plan, and within largest LSB on every sample if
    given."""
    import numpy as np

    n = 1 << log_n
    auto = fixed is None
    sfwd, sinv, xshift = fixed or (0, 0, 0)
    cfg = Settings(log_n - 8, 1, sfwd, sinv, xshift, int(auto))
    tpl_e, s_t, m_t, tpl_samples = template_job(tpl, auto)
    total = sum(abs(v) for v in data)
    samples = tpl_samples + job_samples(JOB_DATA, data, scale_word(total, DATA_FULL, 0), 1)
    if earlier is not None:
        samples = template_job(earlier, auto)[3] + samples
    samples += flush_samples(log_n)
    out_ffw, out_xsp, out_fiv, gains = chain(samples, [cfg, cfg])
    results = []

    # stored spectrum peak
    tpl_block = blocks_of(out_ffw, JOB_TPL)[-1]
    t_pk = conjugate_peak(tpl_block)
    t = np.array(tpl, dtype=np.float64) * 2.0 ** tpl_e
    fwd_tpl, h_tpl = spec_plan(s_t, m_t, log_n)
    if not auto:
        fwd_tpl = frozenset(k for k in range(log_n) if bit(sfwd, k))
        h_tpl = len(fwd_tpl)
    spec_t = np.conj(np.fft.fft(t)) / 2.0 ** h_tpl
    float_peak = float(np.max(np.abs(spec_t.real) + np.abs(spec_t.imag)))
    results.append((abs(t_pk - float_peak) <= 8.0,
                    "%s N=%d T_pk %d, float64 %.1f" % (name, n, t_pk, float_peak)))

    # plans of section 9.1
    if auto:
        fwd_data, h_data = spec_plan(total, DATA_FULL, log_n)
        product = total * min(s_t, t_pk * 2 ** h_tpl)
        shift = max(0, math.ceil(math.log2(product / SCALE_LIM)) - h_data - h_tpl) if product else 0
        cross = min(total * m_t, DATA_FULL * s_t)
        fwd_inv, h_inv = spec_plan(0, 0, log_n, (product, cross, shift + h_data + h_tpl))
        gain = log_n + tpl_e - h_tpl - h_data - shift - h_inv
    else:
        fwd_data, h_data = fwd_tpl, h_tpl
        shift = xshift + XSP_EXTRA_SHIFT
        fwd_inv = frozenset(k for k in range(log_n) if bit(sinv, k))
        h_inv = len(fwd_inv)
        gain = log_n - 2 * h_tpl - xshift - h_inv
    tpl_job = tpl_block[0][3]
    data_job = blocks_of(out_ffw, JOB_DATA)[0][0][3]
    results.append((tpl_job.fwd == fwd_tpl and data_job.fwd == fwd_data and
                    data_job.shift == shift and data_job.inv == fwd_inv and gains == [gain],
                    "%s N=%d plans: template %s, data %s, shift %d, inverse %s, g %d" %
                    (name, n, sorted(fwd_tpl), sorted(fwd_data), shift, sorted(fwd_inv),
                     gain)))

    # product at 1/8 LSB
    data_block = blocks_of(out_ffw, JOB_DATA)[0]
    got = [part for sample in blocks_of(out_xsp, JOB_DATA)[0] for part in sample[:2]]
    expect = product_reference(data_block, tpl_block, shift)
    results.append((got == expect and len(got) == 2 * n,
                    "%s N=%d product bit-exact at 1/8 LSB, shift %d, largest |Z| %d" %
                    (name, n, shift, max(abs(v) for v in expect))))

    x = np.array(data, dtype=np.float64)
    spec_x = np.fft.fft(x) / 2.0 ** h_data
    noise_x, _ = transform_noise(fwd_data, log_n, False, float(np.mean(x * x)))
    noise_t, _ = transform_noise(fwd_tpl, log_n, False, float(np.mean(t * t)))

    # spectrum of the data job in bit-reversed order
    order = [bit_reverse(i, log_n) for i in range(n)]
    spectrum = np.array([complex(s[0], s[1]) for s in data_block])
    rms = float(np.sqrt(np.mean(np.abs(spectrum - spec_x[order]) ** 2)))
    limit = math.sqrt(noise_x)
    results.append((len(data_block) == n and rms <= limit,
                    "%s N=%d spectrum rms error %.3f LSB, limit %.3f" % (name, n, rms, limit)))

    # inverse transform and integer output
    spec_z = spec_x * spec_t / 2.0 ** shift
    power_x = float(np.mean(np.abs(spec_x) ** 2))
    power_t = float(np.mean(np.abs(spec_t) ** 2))
    noise_z = (noise_x * power_t + noise_t * power_x + noise_x * noise_t) / 4.0 ** shift
    noise_z += 0.5 / 4.0 ** IFRAC if shift > IFRAC else 0.0
    noise_y, _ = transform_noise(fwd_inv, log_n, True, float(np.mean(np.abs(spec_z) ** 2)))
    noise_y += noise_z * 2.0 ** log_n / 4.0 ** h_inv
    ref = np.real(np.fft.ifft(np.fft.fft(x) * np.conj(np.fft.fft(np.array(tpl, np.float64)))))
    block = blocks_of(out_fiv, JOB_DATA)[0]
    out = np.array([s[0] for s in block], dtype=np.float64)
    rms = float(np.sqrt(np.mean((out - ref * 2.0 ** gain) ** 2)))
    limit = math.sqrt(noise_y / 2.0 + 0.25)
    if largest is not None:
        worst = float(np.max(np.abs(out - ref * 2.0 ** gain)))
        results.append((worst <= largest, "%s N=%d correlation error %.3f LSB, limit %.3f" %
                        (name, n, worst, largest)))
    error = float(np.sum((out * 2.0 ** -gain - ref) ** 2))
    sqnr = 10.0 * math.log10(float(np.sum(ref ** 2)) / error) if error else float("inf")
    results.append((len(block) == n and rms <= limit and
                    not any(bit(s[2], SB_ASAT) for s in block),
                    "%s N=%d correlation g=%s, rms error %.3f LSB, limit %.3f, SQNR %.1f dB" %
                    (name, n, gains, rms, limit, sqnr)))
    return results


def pulse_case(log_n, data):
    """PULSE mode: both transforms are delays and mdt_xsp scales by 8."""
    n = 1 << log_n
    cfg = Settings(log_n - 8, 0, 0, 0, 0, 1)
    total = sum(abs(v) for v in data)
    samples = job_samples(JOB_DATA, data, scale_word(total, DATA_FULL, 0)) + flush_samples(log_n)
    out_ffw, out_xsp, out_fiv, gains = chain(samples, [cfg, cfg])
    spectrum = [s[0] for s in blocks_of(out_ffw, JOB_DATA)[0]]
    product = [s[0] for s in blocks_of(out_xsp, JOB_DATA)[0]]
    output = [s[0] for s in blocks_of(out_fiv, JOB_DATA)[0]]
    return (spectrum == data and product == [8 * v for v in data] and output == data and
            gains == [0], "PULSE N=%d: mdt_ffw and mdt_fiv pass, mdt_xsp gives 8 x, g 0" % n)


def solo_case(log_n, inputs, mask):
    """Stand-alone mdt_fiv on one CODED data job and a flush; inputs are
    (index, re) pairs in input order, all other samples zero."""
    cfg = Settings(log_n - 8, 1, 0, mask, 0, 1)
    n = 1 << log_n
    values = dict(inputs)
    samples = [(values.get(i, 0), 0, sb_word(JOB_DATA, int(i == 0), int(i == n - 1)),
                mask if i == 0 else 0) for i in range(n)]
    samples += [(0, 0, sb_word(JOB_FLUSH, int(i == 0), int(i == 2 * n - 1)), 0)
                for i in range(2 * n)]
    block = blocks_of(solo(samples, [cfg, cfg]), JOB_DATA)[0]
    return [s[0] for s in block], any(bit(s[2], SB_ASAT) for s in block)


def selftest():
    failures = []

    def check(condition, what):
        print("SELFTEST %s %s" % ("PASS" if condition else "FAIL", what))
        if not condition:
            failures.append(what)

    # values given by the datasheets, through the rounding points of the model
    arith = Arithmetic()
    halves = {1: 0, 3: 2, 5: 2, -1: 0, -3: -2, -5: -2, 7: 4, 262142: 131071}
    check(all(arith.halve(v, inverse, 0, None) == r for v, r in halves.items()
              for inverse in (False, True)), "halving ties go to even")
    check(saturate(arith.halve(262143, False, 0, None)) == (DATA_MAX, True),
          "262,143 halves to 131,072 and saturates")
    ties = {3 << 14: 2, 1 << 14: 0, -(1 << 14): 0, (1 << 14) + 1: 1, 5 << 14: 2}
    check(all(arith.twiddle_product(v, inverse, None) == r for v, r in ties.items()
              for inverse in (False, True)), "twiddle product ties go to even")
    check(all(arith.product(v << 3 | 4, 6, None) == v + (v & 1) for v in range(-40, 40)) and
          arith.product(12345, 3, None) == 12345 and arith.product(-7, 0, None) == -56 and
          arith.product(5, 1, None) == 20 and arith.product(5, 2, None) == 10,
          "product to 1/8 LSB: ties go to even, s = 3 exact, s < 3 shifts left")
    check(all(arith.output(v << 3 | 4, None) == v + (v & 1) for v in range(-40, 40)) and
          arith.output(-13, None) == -2 and arith.output(11, None) == 1,
          "inverse output drops three fraction bits, ties go to even")
    formula = all((v + (1 << (s - 1)) - 1 + ((v >> s) & 1)) >> s == round_even(v, s)
                  for v in range(-300, 300) for s in (1, 2, 5))
    check(formula, "RNE agrees with the datasheet formula")
    check(TW_COS[0] == 32768 and TW_SIN[512] == 32768 and TW_COS[256] == 23170,
          "twiddle table C(0), S(512), C(256)")
    fwd_tpl, h_tpl = forward_plan(256 * 32767 * 2, 32767 * 2, 11)
    check(h_tpl == 8 and fwd_tpl == frozenset(range(3, 11)),
          "2,048-point plan of a full-scale binary template halves stages 1 to 8")

    # 21-bit inverse samples and the 18-bit output
    out, asat = solo_case(8, [(0, 800012)], 0)
    check(out == [100002] * 256 and not asat,
          "inverse carries 800,012 (1/8 LSB) unsaturated and gives 100,002 everywhere")
    out, asat = solo_case(8, [(0, 1048575)], 0)
    check(out == [DATA_MAX] * 256 and asat, "inverse output of 131,072 saturates with asat")
    out, asat = solo_case(8, [(0, 600000), (1, 600000)], 2)
    check(out[:2] == [65536, 0] and asat,
          "inverse sum of 1,200,000 saturates at 21 bits with asat, then halves to 65,536")
    out, asat = solo_case(8, [(0, 600000), (1, 600000)], 1)
    check(out[:2] == [75000, 0] and not asat, "halving first inverse stage keeps it in range")

    # peak and flush rules of mdt_xsp on a hand-made stream
    coded = Settings(0, 1, 0, 0, 0, 1)
    tpl_job, flush_job = Job(JOB_TPL, coded), Job(JOB_FLUSH, coded)
    stream = [(5, -131072, sb_word(JOB_TPL, 1, 0), tpl_job),
              (-7, 9, sb_word(JOB_TPL, 0, 1), tpl_job)]
    check(spectrum_peaks(stream) == {tpl_job: 131076},
          "T_pk takes the saturated conjugate: 5 + 131,071")
    stream.append((1234, -99, sb_word(JOB_FLUSH, 1, 1), flush_job))
    check([sample[:2] for sample in xsp(stream, arith)] == [(0, 0)],
          "CODED flush sample leaves mdt_xsp as zero, template samples are not passed")

    # blocks against float64
    rng = random.Random(7)
    for log_n in (8, 9, 10, 11):
        n = 1 << log_n
        tpl = [rng.choice((32767, -32767)) for _ in range(256)] + [0] * (n - 256)
        data = [16 * rng.randrange(4096) for _ in range(n)]
        for ok, what in chain_case(log_n, tpl, data, "random"):
            check(ok, what)
    tpl = [3000 if i < 40 else 0 for i in range(1024)]
    data = [16 * (2 + (40 if 300 <= i < 340 else 0)) for i in range(1024)]
    for ok, what in chain_case(10, tpl, data, "pulse"):
        check(ok, what)

    # later template with a lower peak
    tpl = [rng.choice((32767, -32767)) for _ in range(256)] + [0] * 256
    earlier = [32767 if i < 64 else 0 for i in range(512)]
    data = [16 * rng.randrange(4096) for _ in range(512)]
    for ok, what in chain_case(9, tpl, data, "second template", earlier=earlier):
        check(ok, what)

    # small products, s below 3
    for value in (1, 3, 4, 9):
        data = [value if i == 0 else 0 for i in range(256)]
        for ok, what in chain_case(8, [32767] + [0] * 255, data, "single %d" % value,
                                   largest=0.5):
            check(ok, what)

    # register schedule
    tpl = [rng.choice((32767, -32767)) for _ in range(256)] + [0] * 1792
    data = [16 * rng.randrange(4096) for _ in range(2048)]
    for ok, what in chain_case(11, tpl, data, "fixed 5FF/180/11", fixed=(0x5FF, 0x180, 11)):
        check(ok, what)
    data = [3 if i == 0 else 0 for i in range(256)]
    for ok, what in chain_case(8, [32767] + [0] * 255, data, "fixed 0/FF/0", fixed=(0, 0xFF, 0),
                               largest=0.5):
        check(ok, what)

    # delay mode
    for log_n in (8, 11):
        check(*pulse_case(log_n, [rng.randrange(-131072, 131072) for _ in range(1 << log_n)]))

    # a run whose dumps are empty fails the replay
    with tempfile.TemporaryDirectory() as folder:
        base = os.path.join(folder, "empty")
        with open(base + ".snap", "w") as handle:
            handle.write("3 1 60 384 9 1\n" * 2)
        for name in ("ffw_in", "ffw_out", "xsp_out", "fiv_out", "gain"):
            open(base + "." + name, "w").close()
        with contextlib.redirect_stdout(io.StringIO()) as text:
            rc = replay(folder)
    check(rc == 1 and "compares no sample" in text.getvalue(),
          "replay fails a run with empty dumps")

    print("SELFTEST SUMMARY: %d failed" % len(failures))
    return 1 if failures else 0


def main():
    if len(sys.argv) != 2:
        print(__doc__)
        return 2
    if sys.argv[1] == "--selftest":
        return selftest()
    return replay(sys.argv[1])


if __name__ == "__main__":
    sys.exit(main())
