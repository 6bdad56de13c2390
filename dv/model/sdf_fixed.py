#!/usr/bin/env python3
# ============================================================================
# sdf_fixed.py : bit-exact model of mdt_ffw, mdt_xsp and mdt_fiv
# ============================================================================
"""Usage: sdf_fixed.py DUMP_DIR

Replays every run found in DUMP_DIR (files written by the sdf bench) through
the fixed-point model of the transforms datasheet, Arithmetic section, and
compares the unit outputs sample by sample. Exits 1 on any mismatch, on a run
with a missing file and on a folder without runs.

Files of run R (one sample a line, decimal):
  R.snap         two lines "size coded sfwd sinv xshift", slots 0 and 1
  R.ffw_in       "data sb"            mdt_ffw input
  R.ffw_out      "re im sb"           mdt_ffw output
  R.xsp_out      "re im sb"           mdt_xsp output
  R.fiv_out      "re sb"              mdt_fiv output of the chain
  R.solo_in      "re im sb"           input of the stand-alone mdt_fiv
  R.solo_out     "re sb"              its output
A run holds the chain files, the stand-alone files or both. Every run starts
from reset.
"""

import glob
import math
import os
import sys
from collections import deque

# ----------------------------------------------------------------------------
# Formats
# ----------------------------------------------------------------------------
DATA_MAX = (1 << 17) - 1
DATA_MIN = -(1 << 17)
STAGES = 11
POS_MOD = 1 << STAGES
TW_FRAC = 15
TW_TABLE = 2048
TPL_GAIN = 2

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


def bit(word, index):
    return (word >> index) & 1


def with_asat(sb, asat):
    return (sb & ~(1 << SB_ASAT)) | (int(bool(asat)) << SB_ASAT)


def job_of(sb):
    return (sb >> SB_JOB_LSB) & 3


class Settings:
    def __init__(self, size, coded, sfwd, sinv, xshift):
        self.log_n = 8 + size
        self.coded = bool(coded)
        self.sfwd = sfwd
        self.sinv = sinv
        self.xshift = xshift


def settings_of(snaps, sb):
    return snaps[bit(sb, SB_SNAP)]


# ----------------------------------------------------------------------------
# Twiddles: C(e) = round(32768 cos(2 pi e / 2048)), S(e) likewise
# ----------------------------------------------------------------------------
def nearest(value):
    return int(math.floor(value + 0.5))


TW_COS = [nearest((1 << TW_FRAC) * math.cos(2.0 * math.pi * e / TW_TABLE)) for e in range(TW_TABLE)]
TW_SIN = [nearest((1 << TW_FRAC) * math.sin(2.0 * math.pi * e / TW_TABLE)) for e in range(TW_TABLE)]


# ----------------------------------------------------------------------------
# Butterfly stage with delay 2^k
# ----------------------------------------------------------------------------
def stage(stream, k, inverse, snaps):
    delay = 1 << k
    held = deque()
    active = False
    log_n, coded, scale = STAGES, False, False
    pos_next = 0
    out = []
    for re, im, sb in stream:
        first = bit(sb, SB_FIRST)
        if first:
            cfg = settings_of(snaps, sb)
            log_n, coded = cfg.log_n, cfg.coded
            scale = bool(bit(cfg.sinv if inverse else cfg.sfwd, k))
            now_active = k < log_n
            if now_active and not active:
                held.clear()
            active = now_active
        pos = 0 if first else pos_next
        pos_next = (pos + 1) % POS_MOD
        if not active:
            out.append((re, im, sb))
            continue
        if len(held) < delay:
            held.append((re, im, sb))
            continue
        m_re, m_im, m_sb = held.popleft()
        if not (coded and bit(pos, k)):
            out.append((m_re, m_im, m_sb))
            held.append((re, im, sb))
            continue

        # compute phase
        if inverse:
            type2 = (k + log_n) % 2 == 1 and k >= 1
            rotate = type2 and bit(pos, k - 1)
            b_re, b_im = (-im, re) if rotate else (re, im)
        else:
            type2 = (k + log_n) % 2 == 0
            rotate = type2 and k + 1 < STAGES and bit(pos, k + 1)
            b_re, b_im = (im, -re) if rotate else (re, im)

        def rounded(value):
            return saturate((value + 1) >> 1 if scale else value)

        out_re, sat_a = rounded(m_re + b_re)
        out_im, sat_b = rounded(m_im + b_im)
        keep_re, sat_c = rounded(m_re - b_re)
        keep_im, sat_d = rounded(m_im - b_im)
        asat_in = bit(m_sb, SB_ASAT) or bit(sb, SB_ASAT)
        out.append((out_re, out_im, with_asat(m_sb, asat_in or sat_a or sat_b)))
        held.append((keep_re, keep_im, with_asat(sb, asat_in or sat_c or sat_d)))
    return out


# ----------------------------------------------------------------------------
# Twiddle slot at position s
# ----------------------------------------------------------------------------
def slot(stream, s, inverse, snaps):
    use = False
    pos_next = 0
    out = []
    for re, im, sb in stream:
        first = bit(sb, SB_FIRST)
        if first:
            cfg = settings_of(snaps, sb)
            use = cfg.coded and cfg.log_n % 2 == s % 2 and s + 2 <= cfg.log_n
        pos = 0 if first else pos_next
        pos_next = (pos + 1) % POS_MOD
        if not use:
            out.append((re, im, sb))
            continue
        quarter = (pos >> s) & 3
        beta = (0, 2, 1, 3)[quarter]
        index = (beta * (pos & ((1 << s) - 1))) << (9 - s)
        w_re = TW_COS[index]
        w_im = TW_SIN[index] if inverse else -TW_SIN[index]
        p_re = re * w_re - im * w_im
        p_im = re * w_im + im * w_re
        half = 1 << (TW_FRAC - 1)
        y_re, sat_re = saturate((p_re + half) >> TW_FRAC)
        y_im, sat_im = saturate((p_im + half) >> TW_FRAC)
        out.append((y_re, y_im, with_asat(sb, bit(sb, SB_ASAT) or sat_re or sat_im)))
    return out


# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
def ffw(samples, snaps):
    coded = False
    stream = []
    for data, sb in samples:
        if bit(sb, SB_FIRST):
            coded = settings_of(snaps, sb).coded
        if coded and job_of(sb) == JOB_TPL:
            value, over = saturate(data << TPL_GAIN)
            stream.append((value, 0, with_asat(sb, bit(sb, SB_ASAT) or over)))
        else:
            stream.append((data, 0, sb))
    for k in range(STAGES - 1, -1, -1):
        stream = stage(stream, k, False, snaps)
        if 1 <= k <= 9:
            stream = slot(stream, k, False, snaps)
    return stream


def xsp(stream, snaps):
    coded, shift = False, TPL_GAIN
    spectrum = {}
    tpl_sat = False
    bin_next = 0
    out = []
    for re, im, sb in stream:
        first = bit(sb, SB_FIRST)
        if first:
            cfg = settings_of(snaps, sb)
            coded, shift = cfg.coded, cfg.xshift + TPL_GAIN
        index = 0 if first else bin_next
        bin_next = (index + 1) % POS_MOD
        job = job_of(sb)
        if not coded:
            out.append((re, im, sb))
        elif job == JOB_TPL:
            conj_im, over = saturate(-im)
            spectrum[index] = (re, conj_im)
            tpl_sat = (False if first else tpl_sat) or bool(bit(sb, SB_ASAT)) or over
        elif job == JOB_DATA:
            if index not in spectrum:
                raise ValueError("data bin %d read before the template wrote it" % index)
            c_re, c_im = spectrum[index]
            p_re = re * c_re - im * c_im
            p_im = re * c_im + im * c_re
            half = 1 << (shift - 1)
            y_re, sat_re = saturate((p_re + half) >> shift)
            y_im, sat_im = saturate((p_im + half) >> shift)
            asat = bit(sb, SB_ASAT) or tpl_sat or sat_re or sat_im
            out.append((y_re, y_im, with_asat(sb, asat)))
        elif job == JOB_FLUSH:
            out.append((0, 0, sb))
        else:
            out.append((re, im, sb))
    return out


def fiv(stream, snaps):
    for k in range(STAGES):
        if 1 <= k <= 9:
            stream = slot(stream, k, True, snaps)
        stream = stage(stream, k, True, snaps)
    return [(re, sb) for re, _, sb in stream]


# ----------------------------------------------------------------------------
# Dump comparison
# ----------------------------------------------------------------------------
def read_rows(path):
    with open(path) as handle:
        return [tuple(int(field) for field in line.split()) for line in handle if line.strip()]


def compare(name, got, expect, report):
    errors = 0
    for index, (g, e) in enumerate(zip(got, expect)):
        if g != e:
            if errors < 5:
                report.append("  %s sample %d: design %s, model %s" % (name, index, g, e))
            errors += 1
    if len(got) != len(expect):
        report.append("  %s: %d samples from the design, %d from the model" %
                      (name, len(got), len(expect)))
        errors += 1
    return errors, len(expect)


def check_run(folder, run):
    base = os.path.join(folder, run)
    report = []
    snaps = [Settings(*row) for row in read_rows(base + ".snap")]
    if len(snaps) != 2:
        raise ValueError("%s.snap needs two slots" % run)
    total_errors = 0
    total_samples = 0
    checked = []
    if os.path.exists(base + ".ffw_in"):
        samples = read_rows(base + ".ffw_in")
        expect_ffw = ffw(samples, snaps)
        expect_xsp = xsp(expect_ffw, snaps)
        expect_fiv = fiv(expect_xsp, snaps)
        for name, expect in (("ffw_out", expect_ffw), ("xsp_out", expect_xsp),
                             ("fiv_out", expect_fiv)):
            errors, count = compare(name, read_rows(base + "." + name), expect, report)
            total_errors += errors
            total_samples += count
            checked.append(name)
    if os.path.exists(base + ".solo_in"):
        expect = fiv(read_rows(base + ".solo_in"), snaps)
        errors, count = compare("solo_out", read_rows(base + ".solo_out"), expect, report)
        total_errors += errors
        total_samples += count
        checked.append("solo_out")
    if not checked:
        raise ValueError("run %s has no input file" % run)
    return total_errors, total_samples, checked, report


def main():
    if len(sys.argv) != 2:
        print(__doc__)
        return 2
    folder = sys.argv[1]
    runs = sorted(os.path.basename(path)[:-5] for path in glob.glob(os.path.join(folder, "*.snap")))
    if not runs:
        print("BITEXACT FAIL: no runs in %s" % folder)
        return 1
    failed = 0
    for run in runs:
        try:
            errors, samples, checked, report = check_run(folder, run)
        except (OSError, ValueError) as error:
            print("BITEXACT FAIL %s: %s" % (run, error))
            failed += 1
            continue
        status = "PASS" if errors == 0 else "FAIL"
        print("BITEXACT %s %s: %d samples (%s), %d mismatches" %
              (status, run, samples, " ".join(checked), errors))
        for line in report:
            print(line)
        failed += errors != 0
    print("BITEXACT SUMMARY: %d runs, %d failed" % (len(runs), failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
