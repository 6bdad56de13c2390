#!/usr/bin/env python3
# ============================================================================
# syn_report.py : per-unit area and timing tables of a flow run
# ============================================================================

import argparse
import json
import os
import re
import sys

UNITS = [
    "mdt_tdc",
    "mdt_hst",
    "mdt_seq",
    "mdt_sch",
    "mdt_pil",
    "mdt_fir",
    "mdt_ffw",
    "mdt_xsp",
    "mdt_fiv",
    "mdt_pk",
    "mdt_wr",
    "mdt_reg",
]
LANE = "mdt_lane"
GLUE = "top glue"

FLOP_RE = re.compile(r"^sg13g2_s?df")
LATCH_RE = re.compile(r"^sg13g2_dl[lh]")
MACRO_RE = re.compile(r"^RM_IHPSG13_")

GROUPS = ["in2out", "in2reg", "reg2out", "reg2reg"]


class ReportError(Exception):
    pass


def base_name(module):
    return module.lstrip("\\").split("$")[0]


# ----------------------------------------------------------------------------
# Yosys stat
# ----------------------------------------------------------------------------
STAT_SKIP = [
    re.compile(r"^\d+\. Printing statistics\.$"),
    re.compile(r"^\+-+.*$"),
    re.compile(r"^\|.*$"),
    re.compile(r"^[\d-]+\s+-\s+(wires|wire bits|public wires|public wire bits"
               r"|ports|port bits|memories|memory bits|processes)$"),
    re.compile(r"^of which used for sequential elements: .*$"),
]
STAT_HEADER = re.compile(r"^=== (.+) ===$")
STAT_CELLS = re.compile(r"^(\d+)\s+(\S+)\s+cells$")
STAT_CELL = re.compile(r"^(\d+)\s+(\S+)\s+(\S+)$")
STAT_SUBS = re.compile(r"^(\d+)\s+(\S+)\s+submodules$")
STAT_AREA = re.compile(r"^Chip area for (top )?module '(.+)': ([0-9.eE+-]+)$")


def parse_stat(path, single=False):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    modules = {}
    hierarchy = None
    top = None
    top_area = None
    section = None
    current = None
    part = None
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or any(p.match(line) for p in STAT_SKIP):
                continue
            match = STAT_HEADER.match(line)
            if match:
                section = match.group(1)
                if section == "design hierarchy":
                    hierarchy = {"rows": [], "cells": None}
                    current = None
                else:
                    current = {"cells": {}, "subs": {}, "count": None,
                               "area": None}
                    modules[section] = current
                part = None
                continue
            if section is None:
                raise ReportError(f"{path}:{number}: text before a section: {line}")
            match = STAT_AREA.match(line)
            if match:
                area = float(match.group(3))
                if match.group(1):
                    top = match.group(2).lstrip("\\")
                    top_area = area
                elif current is not None:
                    current["area"] = area
                else:
                    raise ReportError(f"{path}:{number}: stray area line")
                continue
            match = STAT_CELLS.match(line)
            if match:
                if current is not None:
                    current["count"] = int(match.group(1))
                else:
                    hierarchy["cells"] = int(match.group(1))
                part = "cells"
                continue
            match = STAT_SUBS.match(line)
            if match:
                part = "subs"
                continue
            match = STAT_CELL.match(line)
            if match and part is not None:
                count = int(match.group(1))
                name = match.group(3)
                if current is None:
                    continue
                if part == "subs":
                    current["subs"][name] = count
                else:
                    current["cells"][name] = count
                continue
            if match and hierarchy is not None and current is None:
                hierarchy["rows"].append(match.group(3))
                continue
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    if not modules:
        raise ReportError(f"{path}: no module section")
    # Yosys writes no hierarchy section for a design of one module
    if single and hierarchy is None and top is None and len(modules) == 1:
        top, module = next(iter(modules.items()))
        top_area = module["area"]
        hierarchy = {"rows": [top], "cells": module["count"]}
    if hierarchy is None or top is None or top_area is None:
        raise ReportError(f"{path}: no design hierarchy section")
    if hierarchy["cells"] is None:
        raise ReportError(f"{path}: no cell total of the design")
    for name, module in modules.items():
        if module["area"] is None:
            raise ReportError(f"{path}: module {name} has no area line")
        local = sum(module["cells"].values())
        if (module["count"] or 0) != local:
            raise ReportError(f"{path}: module {name} lists {local} cells, "
                              f"its total says {module['count']}")
    if top not in modules:
        raise ReportError(f"{path}: top module {top} has no section")
    return modules, top, top_area, hierarchy["cells"]


def macro_areas(modules, liberty_files):
    macros = set()
    for module in modules.values():
        macros.update(c for c in module["cells"] if MACRO_RE.match(c))
    areas = {}
    for lib in liberty_files:
        with open(lib, encoding="utf-8", errors="replace") as handle:
            text = handle.read()
        for match in re.finditer(r"cell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{(.*?)\barea\s*:\s*([0-9.eE+-]+)",
                                 text, re.S):
            if match.group(1) in macros:
                areas[match.group(1)] = float(match.group(3))
    missing = sorted(macros - set(areas))
    if missing:
        raise ReportError("no Liberty area for " + ", ".join(missing))
    return areas


class Tally:
    def __init__(self):
        self.cells = 0
        self.area = 0.0
        self.flops = 0
        self.latches = 0
        self.macros = 0
        self.macro_area = 0.0
        self.instances = 0

    def add(self, other, times=1):
        self.cells += other.cells * times
        self.area += other.area * times
        self.flops += other.flops * times
        self.latches += other.latches * times
        self.macros += other.macros * times
        self.macro_area += other.macro_area * times


def local_tally(module, sram_area):
    tally = Tally()
    tally.area = module["area"]
    for cell, count in module["cells"].items():
        tally.cells += count
        if FLOP_RE.match(cell):
            tally.flops += count
        elif LATCH_RE.match(cell):
            tally.latches += count
        elif MACRO_RE.match(cell):
            tally.macros += count
            tally.macro_area += sram_area[cell] * count
    tally.area -= tally.macro_area
    return tally


def subtree_tally(modules, sram_area, totals, name):
    if name in totals:
        return totals[name]
    if name not in modules:
        raise ReportError(f"submodule {name} has no section")
    tally = local_tally(modules[name], sram_area)
    for sub, count in modules[name]["subs"].items():
        tally.add(subtree_tally(modules, sram_area, totals, sub), count)
    totals[name] = tally
    return tally


def area_table(stat_path, liberty_files):
    modules, top, top_area, top_cells = parse_stat(stat_path)
    sram_area = macro_areas(modules, liberty_files)
    totals = {}

    def subtree(name):
        return subtree_tally(modules, sram_area, totals, name)

    rows = {unit: Tally() for unit in UNITS + [GLUE]}

    def walk(name, times):
        for sub, count in modules[name]["subs"].items():
            unit = base_name(sub)
            if unit in UNITS:
                rows[unit].add(subtree(sub), times * count)
                rows[unit].instances += times * count
            elif unit == LANE:
                rows[GLUE].add(local_tally(modules[sub], sram_area), times * count)
                walk(sub, times * count)
            else:
                rows[GLUE].add(subtree(sub), times * count)

    rows[GLUE].add(local_tally(modules[top], sram_area))
    walk(top, 1)

    empty = [unit for unit in UNITS if not rows[unit].instances]
    if empty:
        raise ReportError("no instance of " + ", ".join(empty) + f" under {top}")

    total = Tally()
    for tally in rows.values():
        total.add(tally)
    whole = subtree(top)
    if total.cells != whole.cells or abs(total.area - whole.area) > 1.0:
        raise ReportError("unit rows do not add up to the top module")
    if total.cells != top_cells:
        raise ReportError(f"cell total {total.cells} differs from the hierarchy total {top_cells}")
    if abs(total.area + total.macro_area - top_area) > 1.0:
        raise ReportError(f"area total differs from the chip area {top_area}")
    return rows, total


def unit_total(stat_path, liberty_files):
    modules, top, top_area, top_cells = parse_stat(stat_path, single=True)
    sram_area = macro_areas(modules, liberty_files)
    totals = {}
    whole = subtree_tally(modules, sram_area, totals, top)
    outside = sorted(set(modules) - set(totals))
    if outside:
        raise ReportError(f"module {outside[0]} is not under {top}")
    if whole.cells != top_cells:
        raise ReportError(f"cell total {whole.cells} differs from the hierarchy total {top_cells}")
    if abs(whole.area + whole.macro_area - top_area) > 1.0:
        raise ReportError(f"area total differs from the chip area {top_area}")
    return top, whole


def print_unit(unit, top, total):
    print(f"{unit}: top module {top}")
    header = ["Unit", "Cells", "Cell area (um2)", "Flip-flops", "Macros",
              "Macro area (um2)"]
    body = [[unit, f"{total.cells:,}", f"{total.area:,.0f}", f"{total.flops:,}",
             f"{total.macros}", f"{total.macro_area:,.0f}"]]
    print_rst(header, body)
    if total.latches:
        print(f"latch cells: {total.latches}")


def print_area(rows, total):
    header = ["Unit", "Instances", "Cells", "Cell area (um2)", "Flip-flops",
              "Macros", "Macro area (um2)"]
    body = []
    for unit in UNITS + [GLUE]:
        tally = rows[unit]
        count = str(tally.instances) if unit != GLUE else "-"
        body.append([unit, count, f"{tally.cells:,}", f"{tally.area:,.0f}",
                     f"{tally.flops:,}", f"{tally.macros}",
                     f"{tally.macro_area:,.0f}"])
    body.append(["total", "-", f"{total.cells:,}", f"{total.area:,.0f}",
                 f"{total.flops:,}", f"{total.macros}",
                 f"{total.macro_area:,.0f}"])
    print_rst(header, body)
    if total.latches:
        print(f"latch cells: {total.latches}")


def print_rst(header, body):
    widths = [max(len(row[i]) for row in [header] + body) for i in range(len(header))]
    rule = " ".join("=" * w for w in widths)

    def line(row):
        cells = []
        for i, (text, width) in enumerate(zip(row, widths)):
            cells.append(text.ljust(width) if i == 0 else text.rjust(width))
        return " ".join(cells).rstrip()

    print(rule)
    print(line(header))
    print(rule)
    for row in body:
        print(line(row))
    print(rule)


# ----------------------------------------------------------------------------
# OpenSTA reports
# ----------------------------------------------------------------------------
def load_checks(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    try:
        with open(path, encoding="utf-8") as handle:
            data = json.load(handle)
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: unparsed JSON: {error}") from error
    checks = data.get("checks")
    if not isinstance(checks, list):
        raise ReportError(f"{path}: no checks list")
    for check in checks:
        for key in ("startpoint", "endpoint", "slack", "path_group", "source_path"):
            if key not in check:
                raise ReportError(f"{path}: check without {key}")
    return checks


def load_hierarchy(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    hierarchy = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 2:
                raise ReportError(f"{path}:{number}: unparsed line: {line.strip()}")
            hierarchy[fields[0]] = base_name(fields[1])
    return hierarchy


def unit_of(pin, hierarchy):
    parts = pin.split("/")
    in_lane = False
    for depth in range(1, len(parts)):
        module = hierarchy.get("/".join(parts[:depth]))
        if module in UNITS:
            return module
        if module == LANE:
            in_lane = True
    return LANE if in_lane else "top"


def register_name(pin, cell):
    parts = pin.split("/")
    if len(parts) == 1:
        return pin
    if cell and MACRO_RE.match(cell):
        return "/".join(parts[:-1]) + "/" + re.sub(r"\[\d+\]$", "", parts[-1])
    leaf = re.sub(r"\$_.*$", "", parts[-2])
    leaf = re.sub(r"\[\d+\]$", "", leaf)
    return "/".join(parts[:-2] + [leaf])


def source_of(entry):
    source = entry.get("verilog_src", "")
    index = source.find("rtl/")
    return source[index:] if index >= 0 else source


def path_facts(check, hierarchy):
    path = check["source_path"]
    if not path:
        raise ReportError(f"empty path to {check['endpoint']}")
    start_inst = path[0].get("instance", "")
    end_inst = path[-1].get("instance", "")
    cells = []
    for entry in path:
        inst = entry.get("instance", "")
        if inst and inst not in (start_inst, end_inst) and inst not in cells:
            cells.append(inst)
    return {
        "slack": check["slack"] * 1e9,
        "group": check["path_group"],
        "start": check["startpoint"],
        "end": check["endpoint"],
        "start_unit": unit_of(check["startpoint"], hierarchy),
        "end_unit": unit_of(check["endpoint"], hierarchy),
        "start_reg": register_name(check["startpoint"], path[0].get("cell", "")),
        "end_reg": register_name(check["endpoint"], path[-1].get("cell", "")),
        "start_src": source_of(path[0]),
        "end_src": source_of(path[-1]),
        "depth": len(cells),
    }


def sta_summary(out_dir, corners, count, margin, cap):
    short = []
    for corner in corners:
        hierarchy = load_hierarchy(os.path.join(out_dir, f"{corner}_hier.txt"))
        setup = [path_facts(c, hierarchy) for c in
                 load_checks(os.path.join(out_dir, f"{corner}_setup_worst.json"))]
        hold = [path_facts(c, hierarchy) for c in
                load_checks(os.path.join(out_dir, f"{corner}_hold_worst.json"))]
        if not setup or not hold:
            raise ReportError(f"{corner}: no constrained path")
        setup.sort(key=lambda f: f["slack"])
        hold.sort(key=lambda f: f["slack"])

        counts = os.path.join(out_dir, f"{corner}_counts.txt")
        if not os.path.isfile(counts):
            raise ReportError(f"missing report {counts}")
        with open(counts, encoding="utf-8") as handle:
            match = re.fullmatch(r"hold_endpoints_below_zero (\d+)\n", handle.read())
        if not match:
            raise ReportError(f"{counts}: unparsed")
        hold_count = int(match.group(1))

        worst = setup[0]
        print(f"{corner} setup worst slack {worst['slack']:.3f} ns, {worst['group']}, "
              f"{worst['start']} to {worst['end']}, logic depth {worst['depth']}")
        print(f"{corner} hold worst slack {hold[0]['slack']:.3f} ns, {hold[0]['group']}, "
              f"{hold[0]['start']} to {hold[0]['end']}, "
              f"{hold_count} endpoints below zero")
        other = load_checks(os.path.join(out_dir, f"{corner}_setup_clk.json"))
        if other:
            raise ReportError(f"{corner}: path outside the four groups, "
                              f"{other[0]['startpoint']} to {other[0]['endpoint']}")
        for group in GROUPS:
            checks = load_checks(os.path.join(out_dir, f"{corner}_setup_{group}.json"))
            if not checks:
                print(f"{corner} setup {group}: no path")
                continue
            facts = path_facts(checks[0], hierarchy)
            print(f"{corner} setup {group} worst {facts['slack']:.3f} ns, "
                  f"{facts['start_unit']} {facts['start']} to "
                  f"{facts['end_unit']} {facts['end']}, logic depth {facts['depth']}")

        print(f"\n{corner} worst {count} setup endpoints")
        body = [[f"{f['slack']:.3f}", f["group"], str(f["depth"]),
                 f["start_unit"], f["start"], f["end_unit"], f["end"]]
                for f in setup[:count]]
        print_rst(["Slack (ns)", "Group", "Depth", "Start unit", "Startpoint",
                   "End unit", "Endpoint"], body)

        under = [path_facts(c, hierarchy) for c in
                 load_checks(os.path.join(out_dir, f"{corner}_setup_margin.json"))]
        if len(under) >= cap:
            print(f"{corner} register endpoints under {margin} ns: list cut at {cap}")
        groups = {}
        for facts in under:
            key = (facts["start_unit"], facts["start_reg"], facts["end_unit"], facts["end_reg"])
            if key not in groups or facts["slack"] < groups[key]["slack"]:
                entry = dict(facts)
                entry["endpoints"] = groups.get(key, {}).get("endpoints", 0)
                groups[key] = entry
            groups[key]["endpoints"] += 1
        print(f"\n{corner} register paths under {margin} ns: {len(under)} endpoints, "
              f"{len(groups)} register pairs")
        if groups:
            body = [[f"{g['slack']:.3f}", str(g["endpoints"]), str(g["depth"]),
                     g["start_unit"], g["start_reg"], g["end_unit"], g["end_reg"],
                     g["start_src"], g["end_src"]]
                    for g in sorted(groups.values(), key=lambda g: g["slack"])]
            print_rst(["Slack (ns)", "Endpoints", "Depth", "Start unit", "Start register",
                       "End unit", "End register", "Start source", "End source"], body)
            short.append(corner)
        print()
    return short


# ----------------------------------------------------------------------------
# Multiplier study
# ----------------------------------------------------------------------------
MUL_LABELS = {
    "default": "default (shipped)",
    "booth": "Booth (``synth -booth``)",
    "booth_plain": "Booth, no carry-lookahead map",
    "wrap_hc": "wrapped operators, Han-Carlson adders",
    "wrap_ks": "wrapped operators, Kogge-Stone adders",
    "wrap_sk": "wrapped operators, Sklansky adders",
    "wrap_bk": "wrapped operators, Brent-Kung adders",
    "booth_wrap_hc": "Booth and wrapped, Han-Carlson adders",
    "booth_wrap_ks": "Booth and wrapped, Kogge-Stone adders",
    "booth_wrap_sk": "Booth and wrapped, Sklansky adders",
    "booth_wrap_bk": "Booth and wrapped, Brent-Kung adders",
    "abc_area": "ABC area script (``ABC_AREA``)",
}


def mul_table(flow_dir, variants, stat_rel, corners):
    body = []
    for variant in variants:
        if variant not in MUL_LABELS:
            raise ReportError(f"unknown variant {variant}")
        folder = os.path.join(flow_dir, variant)
        modules, top, top_area, top_cells = parse_stat(os.path.join(folder, stat_rel))
        macros = [c for m in modules.values() for c in m["cells"] if MACRO_RE.match(c)]
        if macros:
            raise ReportError(f"{variant}: unexpected macro {macros[0]}")
        whole = subtree_tally(modules, {}, {}, top)
        if whole.cells != top_cells or abs(whole.area - top_area) > 1.0:
            raise ReportError(f"{variant}: module sums differ from the hierarchy total")
        hierarchy = load_hierarchy(os.path.join(folder, "sta", f"{corners[0]}_hier.txt"))
        row = [MUL_LABELS[variant], f"{whole.cells:,}", f"{whole.area:,.0f}",
               f"{whole.flops}"]
        depth = None
        for corner in corners:
            checks = load_checks(os.path.join(folder, "sta", f"{corner}_setup_reg2reg.json"))
            if not checks:
                raise ReportError(f"{variant}: no register path at the {corner} corner")
            facts = path_facts(checks[0], hierarchy)
            row.append(f"{facts['slack']:.3f}")
            if depth is None:
                depth = facts["depth"]
        row.append(str(depth))
        body.append(row)
    if len({row[3] for row in body}) > 1:
        raise ReportError("the variants differ in flip-flops")
    header = ["Mapping", "Cells", "Area (um2)", "Flip-flops"]
    header += [f"Slack {c} (ns)" for c in corners] + [f"Depth {corners[0]}"]
    print_rst(header, body)


def main():
    parser = argparse.ArgumentParser(description="Per-unit area and timing tables")
    sub = parser.add_subparsers(dest="command", required=True)
    area = sub.add_parser("area")
    area.add_argument("stat")
    area.add_argument("liberty", nargs="*")
    area.add_argument("--unit", help="totals of a run of one unit or block")
    sta = sub.add_parser("sta")
    sta.add_argument("out_dir")
    sta.add_argument("corners", nargs="+")
    sta.add_argument("--count", type=int, default=20)
    sta.add_argument("--margin", type=float, default=3.0)
    sta.add_argument("--cap", type=int, default=20000)
    mul = sub.add_parser("mul")
    mul.add_argument("flow_dir")
    mul.add_argument("variants", nargs="+")
    mul.add_argument("--stat", required=True)
    mul.add_argument("--corners", nargs="+", default=["slow", "fast"])
    args = parser.parse_args()
    try:
        if args.command == "area" and args.unit:
            top, total = unit_total(args.stat, args.liberty)
            print_unit(args.unit, top, total)
        elif args.command == "area":
            rows, total = area_table(args.stat, args.liberty)
            print_area(rows, total)
        elif args.command == "mul":
            mul_table(args.flow_dir, args.variants, args.stat, args.corners)
        else:
            short = sta_summary(args.out_dir, args.corners, args.count, args.margin, args.cap)
            if short:
                print(f"register paths under {args.margin} ns at the corners: " + " ".join(short))
                return 2
    except (ReportError, OSError) as error:
        print(f"syn_report: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
