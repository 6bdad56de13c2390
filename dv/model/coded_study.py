#!/usr/bin/env python3
# ============================================================================
# coded_study.py : refinement constants on top-level CODED stimulus
# ============================================================================
"""Rebuilds the histograms of every frame of the CODED top-level cases from
their stimulus and frame files, runs them through the lane model (case
study of the lmodel bench) under several sets of refinement constants, and
scores the records of each set with the float check, mdt_float_model.py.

Usage: coded_study.py --runs DIR --bench EXE --work DIR [--cases ...]
"""

import argparse
import math
import os
import re
import subprocess
import sys
from collections import defaultdict

import mdt_float_model as fm

CASES = ["coded_2048", "coded_512", "coded_auto_2048_first", "coded_auto_1024_multi",
         "coded_auto_512_first", "coded_auto_256_multi", "coded_auto_1024_graded",
         "coded_zs_256_multi", "coded_zs_256_first", "coded_zs_512_multi", "coded_zs_512_first",
         "coded_zs_1024_multi", "coded_zs_1024_first", "coded_zs_2048_multi",
         "coded_zs_2048_first"]

FRACS = range(0, 7)
WIDE = 4096
SATURATED = 1 << 18
PERTURB_SEEDS = (0x2545F4914F6CDD1D, 0x1D8E4E27C47D124F)


# ----------------------------------------------------------------------------
# Sets of constants: name, F, C, B_N floor by size, gain term, perturbation
# seed and mode (bit 0: B_N from the channel's own plan, bit 1: statistics,
# bit 2: lags beyond the table decided on streaming values, bit 3: the
# FIRST_PHOTON history value of lm_coates_hist instead of the ideal value)
# ----------------------------------------------------------------------------
PLAN, STATS, STREAMING, PIL = 1, 2, 4, 8
NOMB = (256, 256, 512, 512)
NOMB_GAIN = 22
NO_GAIN = -64


def study_sets(frac, cap):
    rule = (NOMB, NOMB_GAIN)
    sets = [("streaming", -1, WIDE, *rule, 0, 0)]
    for f in FRACS:
        sets.append((f"F={f}", f, WIDE, *rule, 0, 0))
    for seed in PERTURB_SEEDS:
        for f in (frac - 2, frac - 1, frac):
            sets.append((f"F={f} +-1 LSB {seed & 0xFFFF:04x}", f, WIDE, *rule, seed, 0))
    sets.append((f"F={frac} stats", frac, WIDE, *rule, 0, STATS))
    sets.append((f"F={frac} table value", frac, WIDE, *rule, 0, PIL))
    sets.append((f"F={frac} plan stats", frac, WIDE, *rule, 0, PLAN | STATS))
    for size in sorted({cap, 16, 32}):
        sets.append((f"F={frac} C={size}", frac, size, *rule, 0, 0))
        sets.append((f"F={frac} C={size} streaming beyond", frac, size, *rule, 0, STREAMING))
    sets.append((f"F={frac} C={cap} B_N=2^18", frac, cap, (SATURATED,) * 4, NO_GAIN, 0, 0))
    return sets


# ----------------------------------------------------------------------------
# Statistical bound of a channel's plan (Transforms datasheet, section 7.1),
# with the signal powers at the largest the plan's bounds allow, as
# chain_bound.py takes them
# ----------------------------------------------------------------------------
def plan_bound(cfg, tplan, total, full, log_n):
    n = 1 << log_n
    worst = 0.0
    for peak in tplan.peaks:
        dplan = fm.DataPlan(cfg, tplan, total, full, log_n, peak)
        noise_x, power_x = fm.transform_noise(dplan.halving, log_n, False,
                                              min(full * total, total * total) / n)
        power_t = min(tplan.full * tplan.total, tplan.total ** 2,
                      float(peak) ** 2 * 4.0 ** tplan.exponent) / n
        noise_t, power_t = fm.transform_noise(tplan.halving, log_n, False, power_t)
        noise_z = (noise_x * power_t + noise_t * power_x + noise_x * noise_t) / 4.0 ** dplan.shift
        if dplan.shift > fm.IFRAC:
            noise_z += 0.5 / 4.0 ** fm.IFRAC
        power_z = power_x * power_t / 4.0 ** dplan.shift
        noise_y, _ = fm.transform_noise(dplan.inverse, log_n, True, power_z)
        noise_y += noise_z * n / 4.0 ** len(dplan.inverse)
        worst = max(worst, fm.chain_bound(math.sqrt(noise_y / 2.0)))
    return worst


def power_of_two(value):
    return 1 << max(0, math.ceil(math.log2(max(value, 1.0))))


# ----------------------------------------------------------------------------
# Job file of one case
# ----------------------------------------------------------------------------
def write_jobs(path, sets, stim, frames_path):
    shots, events = fm.read_stimulus(stim)
    frames = fm.read_frames(frames_path)
    bounds = {}
    with open(path, "w") as out:
        for number, (_, frac, cap, nomb, gain, seed, mode) in enumerate(sets):
            out.write(f"SET {number} {frac} {cap} {' '.join(map(str, nomb))} {gain} {seed} "
                      f"{mode}\n")
        template = None
        for frame in frames:
            cfg = frame["cfg"]
            coded = bool(cfg["mode"] & 1)
            if coded and frame["template"] is None:
                continue
            log_n = int(math.log2(cfg["bins"]))
            out.write(f"FRAME {frame['frame']} {log_n - 8} {cfg['mode']} {cfg['shots']} "
                      f"{cfg['pkk']} {cfg['pksep']} {cfg['pkmin']} {cfg['auto']} {cfg['sfwd']} "
                      f"{cfg['sinv']} {cfg['xshift']} {cfg['fshift']} "
                      f"{' '.join(map(str, cfg['coef']))}\n")
            if coded and frame["template"] is not template:
                template = frame["template"]
                out.write("TPL " + " ".join(str(int(v)) for v in template) + "\n")
            hist, early, accepted = fm.histograms(cfg, frame["first"], shots, events)
            tplan = fm.TemplatePlan(cfg, template, log_n) if coded else None
            for chan in range(16):
                if not (cfg["chen"] >> chan) & 1:
                    continue
                bn = 0
                if coded:
                    total, full = fm.data_bounds(cfg, accepted[chan], early[chan], log_n)
                    bound = plan_bound(cfg, tplan, total, full, log_n)
                    bn = power_of_two(bound)
                    bounds[(frame["frame"], chan)] = bound
                out.write(f"CH {chan} {early[chan]} {accepted[chan]} {bn} "
                          + " ".join(map(str, hist[chan])) + "\n")
    return frames, bounds


# ----------------------------------------------------------------------------
# Scoring of one set with the float check
# ----------------------------------------------------------------------------
def score(work, case, set_id, frames_path, stim, records):
    path = os.path.join(work, f"float_{case}_set{set_id}.txt")
    frame_no = None
    with open(frames_path) as src, open(path, "w") as out:
        for line in src:
            words = line.split()
            if words and words[0] == "REC":
                continue
            out.write(line)
            if words and words[0] == "FRAME":
                frame_no = int(words[1])
                for rec in records.get((set_id, frame_no), []):
                    out.write(f"REC {rec}\n")
    run = subprocess.run([sys.executable, os.path.join(os.path.dirname(__file__),
                                                       "mdt_float_model.py"),
                          "--stim", stim, "--frames", path], capture_output=True, text=True)
    text = run.stdout
    found = re.search(r"float ranges CODED: (\d+) of (\d+)", text)
    if not found:
        return None, text
    return (int(found.group(1)), int(found.group(2))), text


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", required=True, help="folder with stim_<case>.txt and float_<case>.txt")
    parser.add_argument("--bench", required=True, help="lmodel bench executable")
    parser.add_argument("--work", required=True, help="folder for job and result files")
    parser.add_argument("--frac", type=int, default=4, help="F of the statistics and capacity sets")
    parser.add_argument("--cap", type=int, default=8, help="C of the capacity sets")
    parser.add_argument("--cases", nargs="*", default=CASES)
    parser.add_argument("--capacity", action="store_true",
                        help="only the sets of the nomination bound and the capacity")
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)
    sets = study_sets(args.frac, args.cap)
    if args.capacity:
        sets = [s for s in sets if s[0] == "streaming" or "C=" in s[0] or "stats" in s[0]]

    missing = 0
    nominations = defaultdict(list)
    ratios = defaultdict(list)
    unnominated = defaultdict(int)
    table = []
    for case in args.cases:
        stim = os.path.join(args.runs, f"stim_{case}.txt")
        frames_path = os.path.join(args.runs, f"float_{case}.txt")
        if not (os.path.exists(stim) and os.path.exists(frames_path)):
            print(f"STUDY FAILED: {case} has no stimulus or frame file in {args.runs}")
            missing += 1
            continue
        jobs = os.path.join(args.work, f"jobs_{case}.txt")
        result = os.path.join(args.work, f"model_{case}.txt")
        _, bounds = write_jobs(jobs, sets, stim, frames_path)
        run = subprocess.run([args.bench, "+test=study", f"+study_in={jobs}",
                              f"+study_out={result}"], capture_output=True, text=True,
                             cwd=args.work)
        if run.returncode != 0 or "TEST PASSED" not in run.stdout:
            print(run.stdout[-2000:])
            print(f"STUDY FAILED: lane model on {case}")
            missing += 1
            continue

        records = defaultdict(list)
        covf = defaultdict(int)
        with open(result) as f:
            for line in f:
                words = line.split()
                if words[0] == "REC":
                    records[(int(words[1]), int(words[2]))].append(words[4])
                elif words[0] == "NOM":
                    set_id, count, overflow = int(words[1]), int(words[4]), int(words[5])
                    covf[set_id] += overflow
                    if sets[set_id][6] & STATS:
                        nominations[set_id].append((count, case, int(words[2]), int(words[3])))
                elif words[0] == "ERR":
                    set_id, frame, chan = int(words[1]), int(words[2]), int(words[3])
                    worst, bn = float(words[5]), int(words[6])
                    ratios[set_id].append((worst / bn, worst, bn, bounds[(frame, chan)], case,
                                           frame, chan))
                    unnominated[set_id] += int(words[8])
                elif words[0] == "UNNOMINATED":
                    print(f"{case}: {line.strip()}")

        row = [case]
        for set_id, (name, *_rest) in enumerate(sets):
            tally, text = score(args.work, case, set_id, frames_path, stim, records)
            if tally is None:
                print(text[-2000:])
                print(f"STUDY FAILED: float check of {case}, set {name}")
                missing += 1
                row.append("-")
                continue
            row.append(f"{tally[0]}/{tally[1]}")
            for line in text.splitlines():
                if line.startswith("MISS"):
                    print(f"{case} [{name}] {line}")
            print(f"{case} [{name}] CODED {tally[0]} of {tally[1]} "
                  f"({100.0 * tally[0] / max(tally[1], 1):.2f} %), COVF channels {covf[set_id]}")
        table.append(row)

    print("\nSTUDY TABLE")
    print("case " + " | ".join(name for name, *_ in sets))
    for row in table:
        print(" | ".join(row))
    for set_id in sorted(nominations):
        name = sets[set_id][0]
        counts = sorted(c for c, *_ in nominations[set_id])
        p99 = counts[min(len(counts) - 1, int(math.ceil(0.99 * len(counts))) - 1)]
        top = max(nominations[set_id])
        median = counts[(len(counts) - 1) // 2]
        print(f"NOMINATIONS [{name}] {len(counts)} channels, max {top[0]} ({top[1]} frame "
              f"{top[2]} ch{top[3]}), 99th percentile {p99}, median {median}, mean "
              f"{sum(counts) / len(counts):.2f}")
        top = max(ratios[set_id], key=lambda r: r[1])
        print(f"ERROR [{name}] largest |c - X 2^(g-F)| {top[1]:.2f} LSB (Bn {top[2]}) in {top[4]} "
              f"frame {top[5]} ch{top[6]}")
        top = max(ratios[set_id])
        print(f"ERROR [{name}] largest |c - X 2^(g-F)| / Bn {top[0]:.4f} ({top[1]:.2f} of "
              f"{top[2]} LSB) in {top[4]} frame {top[5]} ch{top[6]}")
        top = max(ratios[set_id], key=lambda r: r[1] / r[3])
        print(f"ERROR [{name}] largest against the channel's plan bound: {top[1]:.2f} of "
              f"{top[3]:.1f} LSB in {top[4]} frame {top[5]} ch{top[6]}")
        print(f"UNNOMINATED [{name}] exact candidates {unnominated[set_id]}")
    if missing:
        print(f"STUDY FAILED: {missing} runs missing")
        return 1
    print("STUDY DONE")
    return 0


if __name__ == "__main__":
    sys.exit(main())
