#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : merge coverage files, report per unit
# ============================================================================

import argparse
import os
import re
import subprocess
import sys
from collections import OrderedDict

LIMIT = 90.0

# Units of the shipped file list, by file name
UNITS = OrderedDict([
    ("mdt_tdc", ["mdt_tdc.v", "mdt_tdc_chan.v"]),
    ("mdt_hst", ["mdt_hst.v", "mdt_hst_eng.v", "mdt_hst_rd.v"]),
    ("mdt_seq", ["mdt_seq.v"]),
    ("mdt_sch", ["mdt_sch.v", "mdt_sch_feed.v"]),
    ("mdt_pil", ["mdt_pil.v", "mdt_pil_tab.v", "mdt_pil_bg.v"]),
    ("mdt_fir", ["mdt_fir.v"]),
    ("transforms", ["mdt_ffw.v", "mdt_ffw_ctl.v", "mdt_xsp.v", "mdt_fiv.v",
                    "mdt_fiv_ctl.v", "mdt_twiddle_rom.v", "mdt_sdf_*.v"]),
    ("mdt_pk", ["mdt_pk.v", "mdt_pk_*.v", "mdt_sqrt.v"]),
    ("mdt_wr", ["mdt_wr.v"]),
    ("mdt_reg", ["mdt_reg.v", "mdt_reg_stat.v"]),
    ("common", ["common/*"]),
    ("top", ["mdt_top.v", "mdt_lane.v"]),
])

failures = []


def fail(message):
    failures.append(message)
    print("FAIL " + message)


def unit_of(path):
    name = os.path.basename(path)
    for unit, patterns in UNITS.items():
        for pattern in patterns:
            if pattern == "common/*":
                if path.startswith("rtl/common/"):
                    return unit
            elif re.fullmatch(re.escape(pattern).replace(r"\*", ".*"), name) \
                    and not path.startswith("rtl/common/"):
                return unit
    return None


def read_file_list(path):
    files = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                files.append(os.path.normpath(line))
    return files


def read_table(path, columns):
    """Rows of a whitespace table; the last column takes the rest of the line."""
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, columns - 1)
            if len(fields) < columns:
                fail("%s:%d: cannot parse '%s'" % (path, number, line.rstrip()))
                continue
            rows.append((number, fields))
    return rows


KEY = re.compile(r"^C '(.*)' (\d+)$")


def read_dat(path):
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = KEY.match(line)
            if not match:
                fail("%s:%d: cannot parse coverage line" % (path, number))
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                if "\x02" not in item:
                    fail("%s:%d: cannot parse coverage key" % (path, number))
                    break
                key, value = item.split("\x02", 1)
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def read_results(results_dir, tests):
    """Result of every case as (word, seeds whose signature matched), None when it has none."""
    results = OrderedDict()
    for test in tests:
        path = os.path.join(results_dir, test)
        result = None
        if os.path.isfile(path):
            with open(path) as handle:
                fields = handle.readline().split()
                flag = handle.readline().strip()
            if len(fields) >= 2 and fields[0] in ("PASS", "XFAIL", "FAIL") and fields[1] == test:
                matched = None
                match = re.fullmatch(r"signature matched, seeds((?: \S+)+)", flag)
                if fields[0] == "XFAIL" and match:
                    matched = match.group(1).split()
                result = (fields[0], matched)
            else:
                fail("%s: cannot parse the result line" % path)
        else:
            fail("no result for %s in %s: the case was not run" % (test, results_dir))
        results[test] = result
    return results


def select(dat_dir, results, seeds_of, known):
    """Coverage files to merge and their count per case, with the seeds of
    each case in seeds_of. A failed case and a known failure whose signature
    was not matched for every seed are left out."""
    inputs = []
    files = OrderedDict()
    for test, result in results.items():
        files[test] = 0
        seeds = seeds_of[test]
        if result is None:
            continue
        word, matched = result
        if word == "FAIL":
            if test in known:
                fail("%s is a listed known failure that failed otherwise than its signature, "
                     "its coverage is not merged" % test)
            else:
                fail("%s failed and is not a listed known failure, its coverage is not merged"
                     % test)
            continue
        if word == "XFAIL":
            if test not in known:
                fail("%s is a known failure by its result but not listed, its coverage is not "
                     "merged" % test)
                continue
            if matched is None or sorted(matched) != sorted(seeds):
                fail("%s has no matched signature for seeds %s, its coverage is not merged" % (
                    test, " ".join(seeds)))
                continue
        # One file per seed; every case that was run must have written it
        for seed in seeds:
            path = os.path.join(dat_dir, "%s.seed%s.dat" % (test, seed))
            if os.path.isfile(path) and os.path.getsize(path) > 0:
                inputs.append(path)
                files[test] += 1
            else:
                fail("no coverage file %s: the case stopped before its end%s" % (
                    path, " (listed known failure)" if test in known else ""))
    return inputs, files


def merge(dat_dir, results, seeds_of, known, merged):
    """Files merged of every case; an empty dict on failure."""
    inputs, files = select(dat_dir, results, seeds_of, known)
    if not inputs:
        fail("no coverage file to merge")
        return {}
    if os.path.exists(merged):
        os.remove(merged)
    result = subprocess.run(["verilator_coverage", "--write", merged] + inputs,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.isfile(merged):
        print(result.stdout)
        fail("verilator_coverage --write %s exited with %d" % (merged, result.returncode))
        return {}
    return files


def seed_text(seeds_of):
    """Seeds of the run, for example '1, and 1 2 for 25 cases'."""
    counts = OrderedDict()
    for seeds in seeds_of.values():
        key = " ".join(seeds)
        counts[key] = counts.get(key, 0) + 1
    ranked = sorted(counts.items(), key=lambda item: -item[1])
    text = ranked[0][0] if ranked else ""
    for key, count in ranked[1:]:
        text += ", and %s for %d cases" % (key, count)
    return text


def print_cases(results, files, seeds_of, known):
    """Cases merged, with every known failure, failed case and case short of files named."""
    counts = OrderedDict((word, 0) for word in ("PASS", "XFAIL"))
    failed = 0
    for test, result in results.items():
        if result is not None and result[0] in counts and files[test] > 0:
            counts[result[0]] += 1
        elif result is not None and result[0] == "FAIL":
            failed += 1
    print("")
    print("Cases merged: %d coverage files of %d of %d cases, seeds %s" % (
        sum(files.values()), sum(1 for count in files.values() if count > 0), len(results),
        seed_text(seeds_of)))
    print("  %d passed, %d listed known failures with their signature, %d failed and not "
          "merged" % (counts["PASS"], counts["XFAIL"], failed))
    for test, result in results.items():
        word = result[0] if result else "NONE"
        if word == "PASS" and files[test] == len(seeds_of[test]):
            continue
        print("  %-6s %-44s %d of %d files%s%s" % (
            word, test, files[test], len(seeds_of[test]),
            ", listed known failure" if test in known else "",
            ", not merged" if word == "FAIL" else ""))


def expand(span):
    """Source lines of a point's S field (for example 117,119,126-131)."""
    lines = []
    for part in span.split(","):
        if re.fullmatch(r"\d+", part):
            lines.append(int(part))
        elif re.fullmatch(r"\d+-\d+", part):
            first, last = part.split("-")
            lines.extend(range(int(first), int(last) + 1))
    return lines


def line_groups(lines):
    """Consecutive line numbers as ranges."""
    groups = []
    for line in sorted(set(lines)):
        if groups and line <= groups[-1][1] + 1:
            groups[-1][1] = line
        else:
            groups.append([line, line])
    return ["%d" % a if a == b else "%d-%d" % (a, b) for a, b in groups]


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description="Per-unit coverage of an instrumented run")
    parser.add_argument("--dat-dir", required=True)
    parser.add_argument("--tests", required=True, help="bench.case names, space separated")
    parser.add_argument("--seeds", required=True, help="seeds every case ran with, space separated")
    parser.add_argument("--extra-seeds", default="",
                        help="further seeds of the cases of --extra-seed-cases")
    parser.add_argument("--extra-seed-cases", default="",
                        help="cases that also ran with --extra-seeds, space separated")
    parser.add_argument("--results-dir", required=True, help="result file of every case")
    parser.add_argument("--known", default="", help="known failures, space separated")
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known-misses", default="",
                        help="cover points not hit yet, each with its known issue")
    parser.add_argument("--merged", required=True)
    parser.add_argument("--missed", action="store_true", help="list missed lines and branches")
    args = parser.parse_args()

    tests = args.tests.split()
    if not tests:
        fail("no test case given")
    shipped = read_file_list(args.file_list)
    for path in shipped:
        if unit_of(path) is None:
            fail("%s of the file list belongs to no unit of the report" % path)

    # Exclusions: file, lines (N, N-M or '-' for the whole file), type, reason
    exclusions = OrderedDict()
    for number, (path, lines, kind, reason) in read_table(args.exclusions, 4):
        span = re.fullmatch(r"(\d+)(?:-(\d+))?|-", lines)
        if kind not in ("line", "branch", "all", "file") or span is None \
                or (kind == "file") != (lines == "-"):
            fail("%s:%d: cannot parse exclusion '%s %s %s'" % (args.exclusions, number, path, lines, kind))
            continue
        if path not in shipped:
            fail("%s:%d: %s is not in the file list" % (args.exclusions, number, path))
            continue
        first = int(span.group(1)) if span.group(1) else 0
        last = int(span.group(2)) if span.group(2) else first
        exclusions[(path, lines, kind)] = [reason, 0, first, last]

    listed = OrderedDict()
    for number, (name, description) in read_table(args.points, 2):
        listed[name] = description
    known_misses = OrderedDict()
    if args.known_misses:
        for number, (name, reason) in read_table(args.known_misses, 2):
            if name not in listed:
                fail("%s:%d: %s is not a listed cover point" % (args.known_misses, number, name))
            known_misses[name] = reason

    seeds = args.seeds.split()
    if not seeds:
        fail("no seed given")
    extra_seeds = args.extra_seeds.split()
    extra_cases = set(args.extra_seed_cases.split())
    if extra_cases and not extra_seeds:
        fail("cases given for extra seeds, but no extra seed")
    for test in sorted(extra_cases - set(tests)):
        fail("%s is given for extra seeds but is no case of the report" % test)
    seeds_of = OrderedDict((test, seeds + [seed for seed in extra_seeds if seed not in seeds]
                            if test in extra_cases else seeds) for test in tests)
    known = set(args.known.split())
    results = read_results(args.results_dir, tests)
    files = merge(args.dat_dir, results, seeds_of, known, args.merged)
    if not files:
        print("coverage: FAIL")
        return 1
    merged_count = sum(files.values())
    points = read_dat(args.merged)

    # Sum over instances: a point is hit when any instance hits it
    code = {}
    user = OrderedDict()
    for fields, count in points:
        kind = fields.get("t")
        path = os.path.normpath(os.path.relpath(fields["f"])) if "f" in fields else ""
        if kind in ("line", "branch"):
            if path not in shipped:
                continue
            key = (path, int(fields.get("l", "0")), fields.get("n", ""), kind, fields.get("o", ""),
                   fields.get("S", ""))
            code[key] = code.get(key, 0) + count
        elif kind in ("user", "covergroup"):
            name = fields.get("o", "") if kind == "user" else fields.get("h", "")
            key = (path, name)
            user[key] = user.get(key, 0) + count
        elif kind is None:
            fail("coverage point without a type in %s" % args.merged)

    # Per unit and file
    stats = OrderedDict((unit, {"line": [0, 0], "branch": [0, 0]}) for unit in UNITS)
    missed = {}
    seen_files = set()
    for (path, line, column, kind, label, span), count in sorted(code.items()):
        seen_files.add(path)
        if (path, "-", "file") in exclusions:
            continue
        excluded = None
        for (ex_path, _, ex_kind), entry in exclusions.items():
            if ex_path == path and ex_kind in (kind, "all") and entry[2] <= line <= entry[3]:
                excluded = entry
                break
        if excluded is not None:
            excluded[1] += 1
            continue
        unit = unit_of(path)
        stats[unit][kind][1] += 1
        if count > 0:
            stats[unit][kind][0] += 1
        elif kind == "line":
            missed.setdefault((unit, path, kind), []).extend(expand(span) or [line])
        else:
            missed.setdefault((unit, path, kind), []).append("%d:%s" % (line, label))

    for path in shipped:
        if path not in seen_files:
            if (path, "-", "file") in exclusions:
                exclusions[(path, "-", "file")][1] += 1
            else:
                fail("%s has no coverage point in %s" % (path, args.merged))
        elif (path, "-", "file") in exclusions:
            fail("%s is excluded as a whole but has coverage points" % path)
    for (path, line, kind), (reason, used, _, _) in exclusions.items():
        if used == 0:
            fail("exclusion %s:%s %s matches no point" % (path, line, kind))

    # Units whose every file is excluded as a whole
    structural = set(unit for unit in UNITS
                     if all((path, "-", "file") in exclusions
                            for path in shipped if unit_of(path) == unit))

    print_cases(results, files, seeds_of, known)

    print("")
    print("Coverage of the shipped RTL (%d coverage files of %d of %d cases merged)" % (
        merged_count, sum(1 for count in files.values() if count > 0), len(tests)))
    print("%-12s %8s %8s %8s %8s  %s" % ("unit", "lines", "line %", "branches", "branch %", "result"))
    total = {"line": [0, 0], "branch": [0, 0]}
    for unit, stat in stats.items():
        for kind in ("line", "branch"):
            total[kind][0] += stat[kind][0]
            total[kind][1] += stat[kind][1]
        rows = [(unit, stat)]
        if unit == list(stats)[-1]:
            rows.append(("total", total))
        for name, value in rows:
            line_pct = percent(*value["line"])
            branch_pct = percent(*value["branch"])
            if name in structural and value["line"][1] == 0 and value["branch"][1] == 0:
                print("%-12s %8s %8s %8s %8s  %s" % (name, "-", "-", "-", "-", "no points (excluded)"))
                continue
            ok = value["line"][1] > 0 and line_pct >= LIMIT and \
                (value["branch"][1] == 0 or branch_pct >= LIMIT)
            print("%-12s %8s %7.1f%% %8s %7.1f%%  %s" % (
                name, "%d/%d" % tuple(value["line"]), line_pct,
                "%d/%d" % tuple(value["branch"]), branch_pct, "pass" if ok else "FAIL"))
            if not ok:
                fail("%s below %.0f %% (lines %.1f %%, branches %.1f %%)" % (
                    name, LIMIT, line_pct, branch_pct))

    if exclusions:
        print("")
        print("Exclusions")
        for (path, line, kind), (reason, used, _, _) in exclusions.items():
            where = path if line == "-" else "%s:%s" % (path, line)
            print("  %-34s %-7s %3d  %s" % (where, kind, used, reason))

    if args.missed:
        print("")
        print("Missed lines and branches")
        for (unit, path, kind), lines in sorted(missed.items()):
            text = " ".join(line_groups(lines)) if kind == "line" else " ".join(lines)
            print("  %-10s %-28s %-7s %s" % (unit, path, kind, text))

    print("")
    print("Cover points")
    found = {}
    for (path, name), count in user.items():
        if path.startswith("dv/cover/"):
            found[name] = found.get(name, 0) + count
    for name, description in listed.items():
        if name not in found:
            print("  %-44s %8s  %s" % (name, "missing", description))
            fail("cover point %s missing from %s" % (name, args.merged))
        else:
            print("  %-44s %8d  %s" % (name, found[name], description))
            if found[name] == 0 and name in known_misses:
                print("KNOWN-MISS cover point %s: %s" % (name, known_misses[name]))
            elif found[name] == 0:
                fail("cover point %s never hit" % name)
            elif name in known_misses:
                print("HIT cover point %s, listed as a known miss" % name)
    for name in found:
        if name not in listed:
            fail("cover point %s is not listed in %s" % (name, args.points))
    others = [(path, name, count) for (path, name), count in user.items()
              if not path.startswith("dv/cover/")]
    if others:
        print("")
        print("Other user points (checkers, not gated)")
        for path, name, count in others:
            print("  %-44s %8d  %s" % (name, count, path))

    print("")
    if failures:
        print("coverage: FAIL (%d)" % len(failures))
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
