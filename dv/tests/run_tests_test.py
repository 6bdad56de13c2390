#!/usr/bin/env python3
# ============================================================================
# run_tests_test.py : self-test of the test runner verdicts
# ============================================================================

import importlib.util
import os
import re
import stat
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
RUNNER = os.path.join(ROOT, "scripts", "run_tests.sh")
REPORT = os.path.join(ROOT, "scripts", "coverage_report.py")
KNOWN = os.path.join(ROOT, "dv", "known_failures.txt")

failures = []


def check(condition, what):
    print("SELFTEST %s %s" % ("PASS" if condition else "FAIL", what))
    if not condition:
        failures.append(what)


# ----------------------------------------------------------------------------
# Stand-in bench
# ----------------------------------------------------------------------------
# The bench binary is a shell script that runs cases/<case> with the seed as
# its argument, so every case prints its own lines and exit status.
BENCH = """#!/usr/bin/env bash
for arg in "$@"; do
  case $arg in
    +test=*) name=${arg#+test=} ;;
    +verilator+seed+*) seed=${arg#+verilator+seed+} ;;
  esac
done
exec bash "$(dirname "$0")/cases/$name" "$seed"
"""

FIGURE = "float ranges: 270 of 281 detections within 1/16 bin (96.09 %)"
CLASSES = "MISS CLASSES a=11 b=0 c=0"
FLOAT_FAIL = "FLOAT CHECK FAILED: 96.09 % below 99 %"
TEST_FAIL = "TEST FAILED: float model comparison failed (exit 1)"
SIGNATURE = [FIGURE, CLASSES, FLOAT_FAIL, TEST_FAIL]


def case_end(count):
    return ["[1591038000] %%Fatal: mdt_dv_pkg.sv:337: Assertion failed in "
            "mdt_dv_pkg.dv_case_end: %d late failures" % count,
            "%Error: dv/common/mdt_dv_pkg.sv:337: Verilog $stop", "Aborting..."]


def lines(*text):
    return "".join("echo '%s'\n" % line for line in text)


def ending(count):
    return lines(*case_end(count)) + "exit 1\n"


LATE = lines("float ranges CODED: 270 of 281", *SIGNATURE) + ending(1)

CASES = {
    # listed, fails exactly by its signature
    "listed_ok": LATE,
    # listed, another figure (no range matches)
    "listed_zero": lines("float ranges: 0 of 281 detections within 1/16 bin (0.00 %)", CLASSES,
                         "FLOAT CHECK FAILED: 0.00 % below 99 %", TEST_FAIL) + ending(1),
    # listed, its signature and a record mismatch that ends the case later
    "listed_extra": lines(*SIGNATURE) + lines("TEST FAILED: frame 3 ch2 record mismatch")
    + ending(2),
    # listed, its signature and an assertion of a bound checker
    "listed_assert": lines(*SIGNATURE) + lines(
        "[1400000] %Error: mdt_fifo_chk.sv:41: Assertion failed in TOP.tb_mdt_top.u_chk: "
        "push on a full FIFO") + ending(1),
    # listed, its signature and a check that ends the case at once
    "listed_fatal": lines(*SIGNATURE) + lines(
        "TEST FAILED: frame 4 ch0 record mismatch",
        "[1500000] %Fatal: mdt_dv_pkg.sv:312: Assertion failed in mdt_dv_pkg.dv_fail: frame 4 "
        "ch0 record mismatch", "%Error: dv/common/mdt_dv_pkg.sv:312: Verilog $stop",
        "Aborting...") + "exit 1\n",
    # listed, a second float failure line in place of the ratio one
    "listed_gain": lines(FIGURE, CLASSES, "FLOAT CHECK FAILED: 2 echo records whose gain "
                         "differs from the plan", TEST_FAIL) + ending(1),
    # listed, the signature printed twice
    "listed_twice": lines(*SIGNATURE) + lines(*SIGNATURE) + ending(2),
    # listed, the case end counts a failure that printed no line
    "listed_count": lines(*SIGNATURE) + ending(2),
    # listed, passes
    "listed_passes": lines(FIGURE, "FLOAT CHECK PASSED", "TEST PASSED") + "exit 0\n",
    # listed, the signature but no case end (the run was cut)
    "listed_no_end": lines(*SIGNATURE) + "exit 1\n",
    # listed, the signature and the case end but a crash status
    "listed_crash": lines(*SIGNATURE) + lines(*case_end(1)) + "exit 139\n",
    # listed, seed 2 prints another figure
    "listed_seed2": lines(*SIGNATURE[1:]) + 'if [ "$1" = 2 ]; then\n' + lines(
        "float ranges: 269 of 281 detections within 1/16 bin (95.73 %)") + "else\n" + lines(
        FIGURE) + "fi\n" + ending(1),
    # listed, no signature in the list
    "listed_bare": LATE,
    # listed, the signature but the runner's time-out
    "listed_slow": lines(*SIGNATURE) + "sleep 20\n" + ending(1),
    # not listed
    "plain_fail": lines("TEST FAILED: frame 0 ch0 record mismatch",
                        "[1500000] %Fatal: mdt_dv_pkg.sv:312: Assertion failed in "
                        "mdt_dv_pkg.dv_fail: frame 0 ch0 record mismatch") + "exit 1\n",
    "plain_late": LATE,
    "plain_pass": lines("TEST PASSED") + "exit 0\n",
}

LISTED = ["fake.listed_ok", "fake.listed_zero", "fake.listed_extra", "fake.listed_assert",
          "fake.listed_fatal", "fake.listed_gain", "fake.listed_twice", "fake.listed_count",
          "fake.listed_passes", "fake.listed_no_end",
          "fake.listed_crash", "fake.listed_seed2", "fake.listed_bare", "fake.listed_slow",
          "nobin.listed_ok"]

# The verdict of every case and a part of its reason
EXPECT = {
    "fake.listed_ok": ("XFAIL", "signature matched, seeds 1 2"),
    "fake.listed_zero": ("FAIL", "signature line printed 0 times"),
    "fake.listed_extra": ("FAIL", "failure outside its signature: TEST FAILED: frame 3"),
    "fake.listed_assert": ("FAIL", "failure outside its signature: [1400000] %Error"),
    "fake.listed_fatal": ("FAIL", "seed 1: no case end"),
    "fake.listed_gain": ("FAIL", "signature line printed 0 times: FLOAT CHECK FAILED: 96.09"),
    "fake.listed_twice": ("FAIL", "signature line printed 2 times"),
    "fake.listed_count": ("FAIL", "case end counts 2 late failures, the log 1"),
    "fake.listed_passes": ("FAIL", "passes with seed 1: remove its row"),
    "fake.listed_no_end": ("FAIL", "seed 1: no case end"),
    "fake.listed_crash": ("FAIL", "seed 1: exit status 139"),
    "fake.listed_seed2": ("FAIL", "seed 2: signature line printed 0 times"),
    "fake.listed_bare": ("FAIL", "without a signature"),
    "fake.listed_slow": ("FAIL", "time-out"),
    "nobin.listed_ok": ("FAIL", "no binary"),
    "fake.plain_fail": ("FAIL", "log:"),
    "fake.plain_late": ("FAIL", "log:"),
    "fake.plain_pass": ("PASS", ""),
}


def write_list(path):
    with open(path, "w") as handle:
        handle.write("# Known failures of the stand-in bench\n")
        for name in LISTED:
            if name == "fake.listed_bare":
                handle.write("%s  # listed without a signature\n" % name)
                continue
            handle.write("%s  # stand-in of a float figure below its target\n" % name)
            for line in SIGNATURE:
                handle.write("#= %s\n" % line)


def make_bench(build):
    folder = os.path.join(build, "fake")
    os.makedirs(os.path.join(folder, "cases"))
    exe = os.path.join(folder, "Vfake")
    with open(exe, "w") as handle:
        handle.write(BENCH)
    os.chmod(exe, os.stat(exe).st_mode | stat.S_IXUSR)
    for name, body in CASES.items():
        with open(os.path.join(folder, "cases", name), "w") as handle:
            handle.write(body)


def run(build, known_file, tests, seeds="1 2"):
    env = dict(os.environ, KNOWN_FAILURES_FILE=known_file, SEEDS=seeds, TEST_TIMEOUT="3",
               TEST_JOBS="2")
    env.pop("STOP_AT_FAIL", None)
    env.pop("COVERAGE_DIR", None)
    listed = " ".join(LISTED)
    done = subprocess.run(["bash", RUNNER, build, listed] + tests, env=env,
                          capture_output=True, text=True)
    return done.returncode, done.stdout + done.stderr


# ----------------------------------------------------------------------------
# Runner verdicts
# ----------------------------------------------------------------------------
def test_runner(folder):
    build = os.path.join(folder, "build")
    known_file = os.path.join(folder, "known_failures.txt")
    write_list(known_file)
    make_bench(build)

    rc, out = run(build, known_file, list(EXPECT))
    sys.stdout.write(out)
    for name, (word, reason) in EXPECT.items():
        path = os.path.join(build, "results", name)
        first = ""
        if os.path.isfile(path):
            with open(path) as handle:
                first = handle.readline().rstrip("\n")
        ok = first.split()[:2] == [word, name] and reason in first
        check(ok, "%s is %s (%s): %s" % (name, word, reason or "no reason", first or "no result"))
    check(rc != 0, "runner exits non-zero when a case fails")
    fails = sum(1 for word, _ in EXPECT.values() if word == "FAIL")
    tally = "tests: 1 passed, %d failed, 1 known failures" % fails
    check(tally in out, "runner tally '%s'" % tally)

    # The flag line the coverage report reads
    with open(os.path.join(build, "results", "fake.listed_ok")) as handle:
        text = handle.read().splitlines()
    check(len(text) == 2 and text[1] == "signature matched, seeds 1 2",
          "XFAIL result holds the flag line: %s" % text[1:])
    with open(os.path.join(build, "results", "fake.listed_zero")) as handle:
        text = handle.read().splitlines()
    check(len(text) == 1, "FAIL result holds no flag line")

    # A run of listed and passing cases alone passes
    rc, out = run(build, known_file, ["fake.listed_ok", "fake.plain_pass"])
    check(rc == 0 and "tests: 1 passed, 0 failed, 1 known failures" in out,
          "runner exits 0 with a matched signature and a pass")

    # Counting of results kept from separate runs
    done = subprocess.run(["bash", RUNNER, "--tally", build, "fake.listed_ok", "fake.plain_pass",
                           "fake.listed_zero", "fake.never_run"], capture_output=True, text=True)
    check(done.returncode != 0 and "tests: 1 passed, 2 failed, 1 known failures" in done.stdout,
          "tally counts a FAIL and a case without a result")
    return build


# ----------------------------------------------------------------------------
# Coverage files chosen by the report
# ----------------------------------------------------------------------------
def test_report(folder, build):
    sys.dont_write_bytecode = True
    spec = importlib.util.spec_from_file_location("coverage_report", REPORT)
    report = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(report)

    results_dir = os.path.join(build, "results")
    # An XFAIL without its flag line and one matched for other seeds
    for name, flag in (("fake.listed_noflag", ""), ("fake.listed_oneseed",
                                                    "signature matched, seeds 1\n")):
        with open(os.path.join(results_dir, name), "w") as handle:
            handle.write("XFAIL %s (signature matched, seeds 1)\n%s" % (name, flag))
    tests = list(EXPECT) + ["fake.listed_noflag", "fake.listed_oneseed"]
    known = set(LISTED) | {"fake.listed_noflag", "fake.listed_oneseed"}

    dat_dir = os.path.join(folder, "dat")
    os.makedirs(dat_dir)
    for test in tests:
        for seed in ("1", "2"):
            with open(os.path.join(dat_dir, "%s.seed%s.dat" % (test, seed)), "w") as handle:
                handle.write("# SystemC::Coverage-3\n")

    results = report.read_results(results_dir, tests)
    both = dict((test, ["1", "2"]) for test in tests)
    inputs, files = report.select(dat_dir, results, both, known)
    merged = sorted(set(os.path.basename(path).split(".seed")[0] for path in inputs))
    check(merged == ["fake.listed_ok", "fake.plain_pass"],
          "report merges only passes and matched known failures: %s" % merged)
    check(files["fake.listed_ok"] == 2, "both seed files of a matched known failure merged")
    text = "\n".join(report.failures)
    for name in ("fake.listed_zero", "fake.listed_passes", "fake.plain_fail",
                 "fake.listed_noflag", "fake.listed_oneseed"):
        check(re.search(re.escape(name) + r" .*not merged", text) is not None,
              "report names %s as not merged" % name)

    # Seed 1 alone for most cases, as in make check: a case merges the files
    # of its own seeds, and a flag line for seed 1 alone matches only there
    del report.failures[:]
    first = dict((test, ["1"]) for test in tests)
    first["fake.listed_ok"] = ["1", "2"]
    os.remove(os.path.join(dat_dir, "fake.plain_pass.seed2.dat"))
    inputs, files = report.select(dat_dir, results, first, known)
    text = "\n".join(report.failures)
    check(files["fake.plain_pass"] == 1 and files["fake.listed_ok"] == 2 and
          files["fake.listed_oneseed"] == 1,
          "report merges the files of each case's seeds: %d, %d and %d" % (
              files["fake.plain_pass"], files["fake.listed_ok"], files["fake.listed_oneseed"]))
    check("fake.plain_pass" not in text and "fake.listed_oneseed" not in text,
          "no failure for a case with seed 1 alone")
    check(re.search(r"fake\.listed_noflag .*not merged", text) is not None,
          "an XFAIL without its flag line is not merged with seed 1 alone")
    check(report.seed_text(first) == "1, and 1 2 for 1 cases",
          "seeds of the report named: %s" % report.seed_text(first))

    # A matched known failure without its coverage file fails the report
    os.remove(os.path.join(dat_dir, "fake.listed_ok.seed2.dat"))
    del report.failures[:]
    inputs, files = report.select(dat_dir, results, both, known)
    check(files["fake.listed_ok"] == 1 and
          any("fake.listed_ok.seed2.dat" in message for message in report.failures),
          "a matched known failure without its coverage file fails the report")
    del report.failures[:]
    inputs, files = report.select(dat_dir, results, first, known)
    check(files["fake.listed_ok"] == 1 and
          any("fake.listed_ok.seed2.dat" in message for message in report.failures),
          "a case with an extra seed without that seed's file fails the report")


# ----------------------------------------------------------------------------
# The project's list
# ----------------------------------------------------------------------------
def test_list():
    rows = []
    signatures = {}
    stray = []
    with open(KNOWN) as handle:
        for number, line in enumerate(handle, 1):
            if re.match(r"[^#\s]", line):
                rows.append(line.split()[0])
                signatures[rows[-1]] = []
            elif line.startswith("#="):
                if not rows or not line.startswith("#= "):
                    stray.append(number)
                else:
                    signatures[rows[-1]].append(line[3:].rstrip("\n"))
    check(len(rows) > 0, "known-failure list has rows")
    check(not stray, "every signature line follows a row: lines %s" % stray)
    check(len(rows) == len(set(rows)), "every row names a case once")
    for name in rows:
        lines_of = signatures[name]
        check(any(line.startswith("TEST FAILED: ") for line in lines_of),
              "%s has a signature with its TEST FAILED line" % name)


def main():
    with tempfile.TemporaryDirectory() as folder:
        build = test_runner(folder)
        test_report(folder, build)
    test_list()
    if failures:
        print("selftest: FAIL (%d)" % len(failures))
        return 1
    print("selftest: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
