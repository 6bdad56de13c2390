#!/usr/bin/env python3
# ============================================================================
# antecedents.py : count the enabling cycles of every checker assertion
# ============================================================================
"""Usage: antecedents.py BUILD BENCH... [--allow FILE:MODULE.LABEL ...] [--seed N]

Copies the repository into BUILD/src, adds after every concurrent assertion
of dv/checkers and dv/common a counter of the cycles in which its
antecedent (or, without one, the property itself) is evaluated outside its
disable iff, builds the benches there and runs every case of each bench.
A bench that fails one of its cases fails the run. Every assertion of a
checker module that the benches bind must count at least one cycle, summed
over the cases and instances. An assertion whose counter never appears in
the logs of a bench that binds its module was not elaborated, and one whose
module no bench binds is not bound. All three fail the run unless the
assertion is given with --allow, and so does an --allow that names no
assertion or one that counted cycles."""

import argparse
import os
import re
import shutil
import subprocess
import sys

CHECKER_DIRS = ("dv/checkers", "dv/common")
PROPERTY = re.compile(r"(\b\w+\s*:\s*)?assert\s+property\s*\(")


def closing(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    raise ValueError("unbalanced parentheses")


def split_implication(body):
    depth = 0
    for index in range(len(body) - 2):
        char = body[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and body[index:index + 3] in ("|->", "|=>"):
            return body[:index]
    return None


def instrument(text, tag):
    """Returns the text with a counter after each assertion and its labels."""
    out = []
    labels = []
    pos = 0
    while True:
        match = PROPERTY.search(text, pos)
        if not match:
            out.append(text[pos:])
            return "".join(out), labels
        number = len(labels)
        label = (match.group(1) or "").strip().rstrip(":").strip() or "unnamed%d" % number
        modules = re.findall(r"^module\s+(\w+)", text[:match.start()], re.M)
        label = "%s.%s" % (modules[-1] if modules else "", label)
        open_at = match.end() - 1
        close_at = closing(text, open_at)
        depth = 0
        end = close_at + 1
        while depth or text[end] != ";":
            depth += {"(": 1, ")": -1}.get(text[end], 0)
            end += 1
        out.append(text[pos:end + 1])
        body = text[open_at + 1:close_at].strip()
        clock = disable = ""
        if body.startswith("@"):
            stop = closing(body, body.index("("))
            clock, body = body[:stop + 1], body[stop + 1:].strip()
        head = re.match(r"disable\s+iff\s*\(", body)
        if head:
            stop = closing(body, head.end() - 1)
            disable, body = body[:stop + 1], body[stop + 1:].strip()
        antecedent = split_implication(body) or "1'b1"
        antecedent = " ".join(antecedent.split())
        # The negated antecedent fails exactly in the enabling cycles, and
        # the action block counts them without reporting an error
        name = "antecedent_count_%d" % number
        out.append("\n  int %s = 0;\n" % name)
        out.append("  antecedent_%d : assert property (%s %s !(%s)) else %s++;\n" %
                   (number, clock, disable, antecedent, name))
        out.append('  final $display("ANTECEDENT %s %s %%m %%0d", %s);\n' % (tag, label, name))
        labels.append(label)
        pos = end + 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("build")
    parser.add_argument("benches", nargs="+")
    parser.add_argument("--allow", action="append", default=[])
    parser.add_argument("--seed", default="1")
    args = parser.parse_args()

    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    build = os.path.abspath(args.build)
    source = os.path.join(build, "src")
    shutil.rmtree(source, ignore_errors=True)
    files = subprocess.run(["git", "ls-files"], cwd=root, check=True, capture_output=True,
                           text=True).stdout.split()
    for name in files:
        os.makedirs(os.path.dirname(os.path.join(source, name)) or source, exist_ok=True)
        shutil.copy2(os.path.join(root, name), os.path.join(source, name))

    # Instrumented checkers
    declared = {}
    for folder in CHECKER_DIRS:
        for name in sorted(os.listdir(os.path.join(source, folder))):
            if not name.endswith(".sv"):
                continue
            path = os.path.join(source, folder, name)
            text, labels = instrument(open(path).read(), name)
            if labels:
                open(path, "w").write(text)
                declared[name] = labels

    # Build and run
    failed = False
    counts = {}
    for bench in args.benches:
        out = os.path.join(build, "out")
        make = subprocess.run(["make", "-s", "BUILD=" + out, "bench-" + bench], cwd=source)
        if make.returncode != 0:
            print("ANTECEDENTS FAIL bench %s did not build" % bench)
            failed = True
            continue
        cases = [line for line in subprocess.run(["make", "-s", "list"], cwd=source, check=True,
                                                  capture_output=True, text=True).stdout.split()
                 if line.startswith(bench + ".")]
        env = dict(os.environ, SEEDS=args.seed)
        run = subprocess.run(["scripts/run_tests.sh", out, ""] + cases, cwd=source, env=env)
        if run.returncode != 0:
            print("ANTECEDENTS FAIL bench %s failed a case" % bench)
            failed = True
        bench_counts = {}
        for case in cases:
            log = os.path.join(out, "logs", case + ".log")
            if not os.path.exists(log):
                continue
            for line in open(log, errors="replace"):
                if line.startswith("ANTECEDENT "):
                    _, tag, label, _, value = line.split()
                    key = (tag, label)
                    bench_counts[key] = bench_counts.get(key, 0) + int(value)
        # A checker module counts as bound when any of its assertions printed
        bound = {(tag, label.split(".")[0]) for tag, label in bench_counts}
        for tag, labels in declared.items():
            for label in labels:
                if (tag, label.split(".")[0]) in bound:
                    key = (tag, label)
                    counts.setdefault(key, {})[bench] = bench_counts.get(key)

    # Report, with a row for every declared assertion
    for tag, labels in declared.items():
        for label in labels:
            counts.setdefault((tag, label), {})
    for (tag, label), by_bench in sorted(counts.items()):
        hits = sum(value or 0 for value in by_bench.values())
        elaborated = any(value is not None for value in by_bench.values())
        allowed = "%s:%s" % (tag, label) in args.allow
        if not by_bench:
            verdict = "NOT BOUND"
        elif not elaborated:
            verdict = "NOT ELABORATED"
        elif hits == 0:
            verdict = "NEVER ENABLED"
        else:
            verdict = "enabled"
        if verdict != "enabled" and not allowed:
            failed = True
        print("%-22s %-40s %-15s %s%s" % (tag, label, verdict,
                                          " ".join("%s=%s" % item for item in sorted(
                                              by_bench.items())), " (allowed)" if allowed else ""))
    # An allowed row must name an assertion that still needs it
    for entry in args.allow:
        tag, _, label = entry.partition(":")
        by_bench = counts.get((tag, label))
        if by_bench is None:
            print("ANTECEDENTS FAIL allowed %s names no assertion" % entry)
            failed = True
        elif sum(value or 0 for value in by_bench.values()):
            print("ANTECEDENTS FAIL allowed %s is enabled: remove its row" % entry)
            failed = True
    print("ANTECEDENTS %s" % ("FAIL" if failed else "PASS"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
