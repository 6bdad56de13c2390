#!/usr/bin/env python3
# ============================================================================
# syn_report_test.py : self-test of the synthesis area report
# ============================================================================

import os
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
REPORT = os.path.join(ROOT, "syn", "syn_report.py")
CASES = os.path.join(ROOT, "dv", "tests", "cases")
BLOCK = os.path.join(CASES, "syn_stat_block.txt")
FLAT = os.path.join(CASES, "syn_stat_flat.txt")
BROKEN = os.path.join(CASES, "syn_stat_broken.txt")
SRAM = os.path.join(CASES, "syn_sram.lib")

failures = []


def check(condition, what):
    print("SELFTEST %s %s" % ("PASS" if condition else "FAIL", what))
    if not condition:
        failures.append(what)


def report(*args):
    run = subprocess.run([sys.executable, REPORT, "area"] + list(args),
                         capture_output=True, text=True)
    sys.stdout.write(run.stderr)
    return run.returncode, run.stdout, run.stderr


def row_of(text, unit):
    for line in text.splitlines():
        fields = line.split()
        if fields and fields[0] == unit:
            return fields[1:]
    return None


def variant(folder, name, old, new):
    with open(BLOCK, encoding="utf-8") as handle:
        text = handle.read()
    if text.count(old) != 1:
        raise SystemExit(f"case line not found once: {old}")
    path = os.path.join(folder, name)
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(text.replace(old, new))
    return path


# ----------------------------------------------------------------------------
# Figures of well-formed runs
# ----------------------------------------------------------------------------
# Block case: the top holds 4 flip-flops, 1 latch, 1 inverter and 3 NAND
# gates (254.016 um2) and two instances of a wrapper with one 64x64 macro
# (50,489.1328 um2 in the case Liberty), an AND gate and a tie cell
# (16.3296 um2).
rc, out, err = report(BLOCK, SRAM, "--unit", "sdf_case")
check(rc == 0, "block case reads without error")
check(row_of(out, "sdf_case") == ["15", "287", "4", "2", "100,978"],
      "block totals: 15 cells, 287 um2 of cells, 4 flip-flops, 2 macros of 100,978 um2")
check("top module mdt_blk" in out, "block top module named")
check("latch cells: 1" in out, "block latch counted apart from the flip-flops")

# Flat case: one module of 2 flip-flops and a NAND gate, written by Yosys
# without a hierarchy section
rc, out, err = report(FLAT, "--unit", "one_case")
check(rc == 0, "single-module case reads without error")
check(row_of(out, "one_case") == ["3", "105", "2", "0", "0"],
      "single-module totals: 3 cells, 105 um2, 2 flip-flops, no macro")

# ----------------------------------------------------------------------------
# Failures
# ----------------------------------------------------------------------------
rc, out, err = report(BROKEN, SRAM, "--unit", "sdf_case")
check(rc == 1 and "syn_stat_broken.txt:42: unparsed line" in err and not row_of(out, "sdf_case"),
      "broken area line fails with its line number and no figures")

rc, out, err = report(os.path.join(CASES, "no_such_stat.txt"), SRAM, "--unit", "sdf_case")
check(rc == 1 and "missing report" in err, "missing report fails")

rc, out, err = report(BLOCK, "--unit", "sdf_case")
check(rc == 1 and "no Liberty area for RM_IHPSG13_1P_64x64_c2_bm_bist" in err,
      "macro without a Liberty area fails")

with tempfile.TemporaryDirectory() as folder:
    path = variant(folder, "no_top_area.txt",
                   "   Chip area for top module '\\mdt_blk': 101264.940800\n", "")
    rc, out, err = report(path, SRAM, "--unit", "sdf_case")
    check(rc == 1 and "no design hierarchy section" in err, "missing top chip area fails")

    path = variant(folder, "no_module_area.txt",
                   "   Chip area for module '\\mdt_blk_ram': 50505.462400\n", "")
    rc, out, err = report(path, SRAM, "--unit", "sdf_case")
    check(rc == 1 and "mdt_blk_ram has no area line" in err, "missing module area fails")

    path = variant(folder, "no_total.txt", "       15 1.01E+05 cells\n", "")
    rc, out, err = report(path, SRAM, "--unit", "sdf_case")
    check(rc == 1 and "no cell total" in err, "missing cell total of the design fails")

    path = variant(folder, "wrong_total.txt", "       15 1.01E+05 cells\n",
                   "       16 1.01E+05 cells\n")
    rc, out, err = report(path, SRAM, "--unit", "sdf_case")
    check(rc == 1 and "differs from the hierarchy total 16" in err,
          "cell total that differs from the modules fails")

# The per-unit table of mdt_top needs every unit
rc, out, err = report(BLOCK, SRAM)
check(rc == 1 and "no instance of mdt_tdc" in err, "block case without --unit fails the unit table")

print("SELFTEST SUMMARY: %d failed" % len(failures))
sys.exit(1 if failures else 0)
