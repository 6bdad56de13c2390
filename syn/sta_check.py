#!/usr/bin/env python3
# ============================================================================
# sta_check.py : untimed paths, flop-driven inputs, reset tree
# ============================================================================

import argparse
import os
import re
import sys

from syn_report import ReportError, UNITS, load_hierarchy, unit_of

CATEGORIES = [
    ("no_input_delay", re.compile(r"input ports? missing set_input_delay")),
    ("no_output_delay", re.compile(r"output ports? missing set_output_delay")),
    ("unclocked", re.compile(r"unclocked register/latch pins?")),
    ("unconstrained", re.compile(r"unconstrained endpoints?")),
    ("multiple_clock", re.compile(r"register/latch pins? with multiple clocks")),
    ("loops", re.compile(r"combinational loops?(?: in the design)?")),
    ("generated_clocks", re.compile(r"generated clocks? .*")),
]
NAMES = [name for name, _ in CATEGORIES]
HEADER = re.compile(r"^Warning: There (?:is|are) (\d+) (.+)\.$")
SYNCHRONIZER = "mdt_rst_sync"
ENDPOINTS = re.compile(r"^(register_data_pins|input_ports|output_ports) (\d+)$")


# ----------------------------------------------------------------------------
# Waivers
# ----------------------------------------------------------------------------
class Waiver:
    def __init__(self, where, category, name, reason, cells):
        self.where = where
        self.category = category
        self.name = name
        self.reason = reason
        self.cells = cells
        if cells is None:
            self.pin = None
            if "*" in name:
                raise ReportError(f"{where}: a waiver without a cell set names one "
                                  f"item in full, not {name}")
        else:
            pattern = name.split(":", 1)[1]
            self.pin = re.compile("^" + re.escape(pattern).replace(r"\*", ".*") + "$")
        self.hits = {}
        self.cell_hits = set()

    def matches(self, item, item_cells):
        if self.cells is None:
            return item == self.name
        if item not in item_cells:
            return False
        cell, pin = item_cells[item]
        if cell in self.cells and self.pin.match(pin):
            self.cell_hits.add(cell)
            return True
        return False


def load_waivers(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing waiver list {path}")
    sets = {}
    lines = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split()
            where = f"{path}:{number}"
            if fields[0] == "cells":
                if len(fields) < 3:
                    raise ReportError(f"{where}: a cell set needs a name and lib cells")
                sets.setdefault(fields[1], set()).update(fields[2:])
                continue
            fields = line.split(None, 2)
            if len(fields) < 3 or len(fields[2].split()) < 3:
                raise ReportError(f"{where}: a waiver needs a category, "
                                  f"a name and a written reason")
            if fields[0] not in NAMES:
                raise ReportError(f"{where}: unknown category {fields[0]}")
            lines.append((where, *fields))
    waivers = []
    used = set()
    for where, category, name, reason in lines:
        cells = None
        if ":" in name:
            set_name = name.split(":", 1)[0]
            if set_name not in sets:
                raise ReportError(f"{where}: unknown cell set {set_name}")
            cells = sets[set_name]
            used.add(set_name)
        waivers.append(Waiver(where, category, name, reason, cells))
    unused = sorted(set(sets) - used)
    if unused:
        raise ReportError(f"{path}: cell set {' '.join(unused)} is named by no waiver")
    return waivers


def load_item_cells(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    item_cells = {}
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            fields = raw.rstrip("\n").split("\t")
            if len(fields) != 3 or not all(fields):
                raise ReportError(f"{path}:{number}: unparsed line: {raw.strip()}")
            item_cells[fields[0]] = (fields[1], fields[2])
    return item_cells


# ----------------------------------------------------------------------------
# check_setup
# ----------------------------------------------------------------------------
def parse_check_setup(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    found = {name: None for name in NAMES}
    current = None
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip():
                continue
            match = HEADER.match(line)
            if match:
                kind = next((name for name, regex in CATEGORIES
                             if regex.fullmatch(match.group(2))), None)
                if kind is None or found[kind] is not None:
                    raise ReportError(f"{path}:{number}: unparsed line: {line}")
                current = kind
                found[kind] = {"count": int(match.group(1)), "items": []}
                continue
            if current is not None and line.startswith("  "):
                found[current]["items"].append(line.strip())
                continue
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    result = {}
    for name in NAMES:
        entry = found[name]
        if entry is None:
            result[name] = []
            continue
        if name != "loops" and len(entry["items"]) != entry["count"]:
            raise ReportError(f"{path}: {name} says {entry['count']}, "
                              f"lists {len(entry['items'])}")
        if name == "loops":
            pins = [item for item in entry["items"] if not item.startswith(("|", "-"))]
            entry["items"] = [f"{entry['count']} loop(s) through " + " ".join(pins)]
        result[name] = entry["items"]
    return result


def parse_endpoints(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    counts = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            match = ENDPOINTS.match(line.strip())
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line: {line.strip()}")
            counts[match.group(1)] = int(match.group(2))
    if len(counts) != 3 or not counts["register_data_pins"]:
        raise ReportError(f"{path}: no register data pin or a missing count")
    return counts


def untimed(out_dir, corner, waivers):
    items = parse_check_setup(os.path.join(out_dir, f"{corner}_check_setup.txt"))
    item_cells = load_item_cells(os.path.join(out_dir, f"{corner}_item_cells.txt"))
    counts = parse_endpoints(os.path.join(out_dir, f"{corner}_endpoints.txt"))
    print(f"{corner} checked {counts['register_data_pins']:,} register input pins, "
          f"{counts['input_ports']} input and {counts['output_ports']} output ports")
    failures = 0
    for name in NAMES:
        open_items = []
        for item in items[name]:
            waiver = next((w for w in waivers
                           if w.category == name and w.matches(item, item_cells)), None)
            if waiver is None:
                open_items.append(item)
            else:
                waiver.hits.setdefault(corner, []).append(item)
        waived = len(items[name]) - len(open_items)
        print(f"{corner} {name}: {len(items[name])}"
              + (f" ({waived} waived)" if waived else ""))
        for item in open_items:
            print(f"{corner}   {name} {item}")
        failures += len(open_items)
    return failures


# ----------------------------------------------------------------------------
# Flop-driven unit inputs
# ----------------------------------------------------------------------------
def unit_marker(path, unit):
    """True for the report of a unit run, which holds just the unit name"""
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    marked = bool(lines) and lines[0].startswith("unit\t")
    if unit is None and not marked:
        return False
    if lines != [f"unit\t{unit}"]:
        raise ReportError(f"{path}: not the report of a unit run of {unit}" if unit
                          else f"{path}: a unit run in the report of the top")
    return True


def flop_inputs(out_dir, corner, unit):
    path = os.path.join(out_dir, f"{corner}_flop_inputs.txt")
    if unit_marker(path, unit):
        print(f"{corner} flop-driven inputs: not checked in a unit run, "
              f"the drivers lie outside the netlist")
        return 0
    hierarchy = load_hierarchy(os.path.join(out_dir, f"{corner}_hier.txt"))
    classes = {}
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            fields = raw.rstrip("\n").split("\t")
            if fields[0] == "class" and len(fields) == 4:
                classes[fields[1]] = {"instances": int(fields[2]),
                                      "ports": fields[3].split(",")}
            elif fields[0] == "input" and len(fields) == 7:
                rows.append(fields[1:] + [number])
            else:
                raise ReportError(f"{path}:{number}: unparsed line: {raw.strip()}")
    if not classes:
        raise ReportError(f"{path}: no flop-driven class")

    failures = 0
    for unit, entry in sorted(classes.items()):
        print(f"{corner} flop-driven inputs of {unit}: {' '.join(entry['ports'])}, "
              f"{entry['instances']} instance(s)")
        if not entry["instances"]:
            print(f"{corner}   FAIL no instance of {unit} in the netlist")
            failures += 1

    # Group the bits of a bus port, a port with one bit keeps its own line
    ports = {}
    for pin, count, driver, cell, flop, buffers, number in rows:
        instance, port = pin.rsplit("/", 1)
        unit = hierarchy.get(instance)
        if unit not in classes:
            raise ReportError(f"{path}:{number}: {instance} is no instance of a class")
        port = port.split("[", 1)[0]
        if port not in classes[unit]["ports"]:
            raise ReportError(f"{path}:{number}: {port} is not listed for {unit}")
        driver_unit = unit_of(driver, hierarchy) if driver != "-" else "-"
        problems = []
        if cell in ("constant", "unloaded"):
            driver_unit = cell
        elif count != "1":
            problems.append(f"{count} drivers")
        elif flop != "1":
            problems.append(f"driven by {cell}, not a flip-flop output")
        if count == "1" and cell not in ("constant", "unloaded") and (
                driver_unit not in UNITS or driver_unit == unit):
            problems.append(f"driver in {driver_unit}, not in another unit")
        ports.setdefault((instance, port), []).append(
            (pin, driver, cell, driver_unit, buffers, problems))

    for unit, entry in classes.items():
        instances = sorted({key[0] for key in ports if hierarchy.get(key[0]) == unit})
        if len(instances) != entry["instances"]:
            raise ReportError(f"{path}: {unit} lists {len(instances)} of "
                              f"{entry['instances']} instances")
        for instance in instances:
            missing = [port for port in entry["ports"] if (instance, port) not in ports]
            if missing:
                raise ReportError(f"{path}: {instance} lists no row for {' '.join(missing)}")

    for (instance, port), bits in sorted(ports.items()):
        if len(bits) == 1:
            pin, driver, cell, driver_unit, buffers, problems = bits[0]
            between = "no buffer or inverter" if buffers == "-" else f"through buffers or inverters {buffers}"
            verdict = "FAIL " + ", ".join(problems) if problems else "PASS"
            source = {"constant": f"tied to {driver}",
                      "unloaded": "read by nothing in the unit"}.get(
                          cell, f"from {driver} ({cell}, {driver_unit})")
            print(f"{corner}   {pin} {source}, {between}: {verdict}")
            failures += bool(problems)
            continue
        bad = [bit for bit in bits if bit[5]]
        tied = sum(bit[2] == "constant" for bit in bits)
        unloaded = sum(bit[2] == "unloaded" for bit in bits)
        units = sorted({bit[3] for bit in bits
                        if bit[2] not in ("constant", "unloaded") and not bit[5]})
        buffered = sum(bit[4] != "-" for bit in bits)
        between = "no buffer or inverter" if not buffered else f"{buffered} through buffers or inverters"
        sources = [f"{len(bits) - tied - unloaded - len(bad)} from flip-flops of "
                   f"{', '.join(units) or '-'}"]
        if tied:
            sources.append(f"{tied} tied to a constant")
        if unloaded:
            sources.append(f"{unloaded} read by nothing in the unit")
        verdict = f"FAIL {len(bad)} of {len(bits)} bits" if bad else "PASS"
        print(f"{corner}   {instance}/{port}: {len(bits)} bits, {', '.join(sources)}, "
              f"{between}: {verdict}")
        for pin, driver, cell, driver_unit, buffers, problems in bad:
            print(f"{corner}     {pin} from {driver} ({cell}, {driver_unit}): "
                  f"FAIL {', '.join(problems)}")
        failures += len(bad)
    return failures


# ----------------------------------------------------------------------------
# False path from rst_n
# ----------------------------------------------------------------------------
def reset_loads(out_dir, corner, unit):
    path = os.path.join(out_dir, f"{corner}_reset_loads.txt")
    if unit_marker(path, unit):
        print(f"{corner} rst_n is the reset root of the unit (timed, no false path)")
        return 0
    hierarchy = load_hierarchy(os.path.join(out_dir, f"{corner}_hier.txt"))
    loads = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            fields = raw.rstrip("\n").split("\t")
            if len(fields) != 2 or fields[1] not in ("0", "1"):
                raise ReportError(f"{path}:{number}: unparsed line: {raw.strip()}")
            loads.append(fields)
    if not loads:
        raise ReportError(f"{path}: rst_n has no load")
    failures = 0
    for pin, asynchronous in loads:
        parts = pin.split("/")
        modules = [hierarchy.get("/".join(parts[:depth])) for depth in range(1, len(parts))]
        if asynchronous != "1" or SYNCHRONIZER not in modules:
            print(f"{corner}   FAIL rst_n reaches {pin}, not an asynchronous pin "
                  f"of {SYNCHRONIZER}")
            failures += 1
    print(f"{corner} rst_n (false path): {len(loads)} loads, "
          f"{len(loads) - failures} asynchronous pins of {SYNCHRONIZER}")
    return failures


# ----------------------------------------------------------------------------
# Reset tree
# ----------------------------------------------------------------------------
ASYNC_KINDS = ["direct", "behind", "unclocked", "synchronizer", "tied", "other"]


def load_reset(path):
    """Rows of the reset report, by kind"""
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    report = {"margin": None, "root": None, "counts": {}, "stages": [], "models": [],
              "other": [], "second": [], "two": [], "sense": [], "release": [],
              "preset": [], "behind": [], "data": [], "cell": [], "checks": []}
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            fields = raw.rstrip("\n").split("\t")
            kind, rest = fields[0], fields[1:]
            if kind == "margin" and len(rest) == 1 and report["margin"] is None:
                report["margin"] = float(rest[0])
            elif (kind == "root" and report["root"] is None
                  and ((rest[:1] == ["synchronizer"] and len(rest) == 4)
                       or (rest[:1] == ["port"] and len(rest) == 3))):
                report["root"] = rest
            elif (kind == "async" and len(rest) == 2 and rest[0] in ASYNC_KINDS
                  and rest[1].isdigit() and rest[0] not in report["counts"]):
                report["counts"][rest[0]] = int(rest[1])
            elif kind == "stage" and len(rest) == 4:
                report["stages"].append(rest)
            elif kind == "model" and len(rest) == 6:
                report["models"].append(rest)
            elif kind in ("other", "two") and len(rest) == 2:
                report[kind].append(rest)
            elif kind in ("sense", "release") and len(rest) == 4:
                report[kind].append(rest)
            elif kind in ("preset", "behind") and len(rest) == 2:
                report[kind].append(rest)
            elif kind == "second" and len(rest) == 3:
                report["second"].append(rest)
            elif kind == "data" and len(rest) == 1:
                report["data"].append(rest[0])
            elif kind == "cell" and len(rest) == 3:
                report["cell"].append(rest)
            elif (kind in ("recovery", "removal") and len(rest) == 8
                  and rest[0] in ("root", "stage")):
                group, source, reached, checked, worst, endpoint, below, below_zero = rest
                report["checks"].append({
                    "kind": kind, "group": group, "source": source,
                    "reached": int(reached), "checked": int(checked),
                    "worst": None if worst == "-" else float(worst), "endpoint": endpoint,
                    "below": int(below), "below_zero": int(below_zero)})
            else:
                raise ReportError(f"{path}:{number}: unparsed line: {raw.strip()}")
    missing = [kind for kind in ("margin", "root") if report[kind] is None]
    missing += [kind for kind in ASYNC_KINDS if kind not in report["counts"]]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return report


def run_unit(out_dir, corner):
    """Unit of a unit run, None at the top"""
    root = load_reset(os.path.join(out_dir, f"{corner}_reset.txt"))["root"]
    return root[2] if root[0] == "port" else None


def check_group(corner, report, kind, group, where, margin):
    """Summary line of one check over the root or over every stage"""
    rows = [row for row in report["checks"] if row["kind"] == kind and row["group"] == group]
    failures = 0
    for row in rows:
        if row["checked"] != row["reached"]:
            source = "from the root" if group == "root" else f"behind {row['source']}"
            print(f"{corner}   FAIL {row['reached'] - row['checked']} reset pins without "
                  f"a {kind} check, {source}")
            failures += 1
    checked = sum(row["checked"] for row in rows)
    timed = [row for row in rows if row["worst"] is not None]
    if not timed:
        print(f"{corner} {kind} at {checked:,} reset pins {where}: none")
        return failures
    worst = min(timed, key=lambda row: row["worst"])
    if kind == "recovery":
        below = sum(row["below"] for row in rows)
        verdict = f"FAIL {below} below" if below else "PASS"
        print(f"{corner} recovery at {checked:,} reset pins {where}: worst "
              f"{worst['worst']:.3f} ns at {worst['endpoint']}, rule at least "
              f"{margin:.1f} ns: {verdict}")
        return failures + bool(below)
    below_zero = sum(row["below_zero"] for row in rows)
    print(f"{corner} removal at {checked:,} reset pins {where}: worst {worst['worst']:.3f} ns "
          f"at {worst['endpoint']}, {below_zero:,} below 0 ns (listed, no rule before "
          f"placement)")
    return failures


def unit_instance(name, hierarchy):
    """Instance path of the unit that holds a cell or pin, None outside"""
    parts = name.split("/")
    for depth in range(1, len(parts)):
        prefix = "/".join(parts[:depth])
        if hierarchy.get(prefix) in UNITS:
            return prefix
    return None


def own_unit(out_dir, corner, report):
    """At the top, a stage lies in a unit and resets only pins of that unit"""
    stages = {row[0] for row in report["stages"]}
    behind = {}
    for cell, pin in report["behind"]:
        if cell not in stages:
            raise ReportError(f"{corner}: pins behind {cell}, which is no stage")
        behind.setdefault(cell, []).append(pin)
    counted = sum(len(pins) for pins in behind.values())
    if counted != report["counts"]["behind"]:
        raise ReportError(f"{corner}: {counted} pins listed behind the stages, "
                          f"{report['counts']['behind']} counted")
    if report["root"][0] == "port":
        return 0
    hierarchy = load_hierarchy(os.path.join(out_dir, f"{corner}_hier.txt"))
    failures = 0
    for cell in sorted(stages):
        unit = unit_instance(cell, hierarchy)
        if unit is None:
            print(f"{corner}   FAIL unit reset stage {cell} lies in no unit")
            failures += 1
            continue
        for pin in behind.get(cell, []):
            if unit_instance(pin, hierarchy) != unit:
                print(f"{corner}   FAIL {pin} reset from the stage {cell} of another unit")
                failures += 1
    return failures


def reset_timing(out_dir, corner):
    path = os.path.join(out_dir, f"{corner}_reset.txt")
    report = load_reset(path)
    counts = report["counts"]
    margin = report["margin"]
    models = {pin: rest for pin, *rest in report["models"]}

    if report["root"][0] == "synchronizer":
        _, root, driver, cell = report["root"]
        if driver not in models:
            raise ReportError(f"{path}: no model of the synchronizer output {driver}")
        first, delay_rise, delay_fall, slew_rise, slew_fall = models[driver]
        print(f"{corner} synchronized reset from {driver} ({cell}) on an ideal net: "
              f"{delay_rise}/{delay_fall} ns clock to output and {slew_rise}/{slew_fall} ns "
              f"transition (rise/fall) of {first}")
        label = driver
    else:
        _, root, unit = report["root"]
        print(f"{corner} reset root {root}, the input port of {unit}, from its input delay")
        label = root

    stages = report["stages"]
    print(f"{corner} asynchronous pins: {counts['direct']:,} from {root} directly, "
          f"{len(stages)} of them unit reset stages, {counts['behind']:,} behind the stages, "
          f"{counts['unclocked']} more on unclocked registers, {counts['synchronizer']} "
          f"inside the synchronizer, {counts['tied']:,} tied inactive, {counts['other']} "
          f"from elsewhere")
    failures = 0

    # Unit reset stages and the ideal nets they drive
    driven = {row["source"]: row["reached"] for row in report["checks"]
              if row["kind"] == "recovery" and row["group"] == "stage"}
    for cell, lib_cell, outputs, data_source in stages:
        if cell not in driven:
            raise ReportError(f"{path}: no recovery row for the stage {cell}")
        print(f"{corner}   unit reset stage {cell} ({lib_cell}): reset from {root}, "
              f"drives {driven[cell]:,} reset pins")
        for output in outputs.split(","):
            if output not in models:
                raise ReportError(f"{path}: no model of the stage output {output}")
            reference, delay_rise, delay_fall, slew_rise, slew_fall = models[output]
            print(f"{corner}     ideal net at {output}: {delay_rise}/{delay_fall} ns clock to "
                  f"output and {slew_rise}/{slew_fall} ns transition (rise/fall) of "
                  f"{reference}")
        if data_source != "1'b1":
            print(f"{corner}   FAIL unit reset stage {cell} has its data input from "
                  f"{data_source}, not tied high")
            failures += 1
    if len(models) != sum(len(row[2].split(",")) for row in stages) + (label != root):
        raise ReportError(f"{path}: {len(models)} ideal nets for {len(stages)} stages")

    # Pins from any other source
    for name, source in report["other"]:
        print(f"{corner}   FAIL {name} reset from {source}, not from {root} "
              f"or a unit reset stage")
    for name, source, first in report["second"]:
        print(f"{corner}   FAIL {name} reset from {source}, a second stage behind {first}")
    for name, sources in report["two"]:
        sources = sources.split(",")
        number = "two" if len(sources) == 2 else len(sources)
        print(f"{corner}   FAIL {name} reset from {number} sources, "
              f"{', '.join(sources[:-1])} and {sources[-1]}")
    listed = len(report["other"]) + len(report["second"]) + len(report["two"])
    if listed != counts["other"]:
        raise ReportError(f"{path}: {counts['other']} other pins, {listed} listed")
    failures += listed
    for name, source, seen, active in report["sense"]:
        print(f"{corner}   FAIL {name} reset from {source} with inverted sense, "
              f"{seen} while the source is asserted, {active} expected")
    failures += len(report["sense"])
    for name, source, seen, inactive in report["release"]:
        print(f"{corner}   FAIL {name} stays asserted when {source} releases, "
              f"{seen} where {inactive} is inactive")
    failures += len(report["release"])
    for cell, pin in report["preset"]:
        print(f"{corner}   FAIL unit reset stage {cell} is set, not cleared, by {root} "
              f"at {pin}")
    failures += len(report["preset"])
    failures += own_unit(out_dir, corner, report)
    for name, ref_name, source in report["cell"]:
        print(f"{corner}   {name} ({ref_name}) between {source} and the reset pins")
    for name in report["data"]:
        print(f"{corner}   {name} takes the synchronized reset as data")

    # Every timed pin belongs to exactly one source
    for group, count, sources in (("root", counts["direct"], [label]),
                                  ("stage", counts["behind"], [row[0] for row in stages])):
        for kind in ("recovery", "removal"):
            rows = [row for row in report["checks"]
                    if row["kind"] == kind and row["group"] == group]
            if sorted(row["source"] for row in rows) != sorted(sources):
                raise ReportError(f"{path}: {kind} rows of {group} differ from its sources")
            if sum(row["reached"] for row in rows) != count:
                raise ReportError(f"{path}: {kind} rows of {group} reach "
                                  f"{sum(row['reached'] for row in rows)} of {count} pins")
    if not counts["direct"]:
        print(f"{corner}   FAIL no reset pin is driven from {root}")
        return failures + 1

    behind = f"behind {len(stages)} unit reset stages"
    for kind in ("recovery", "removal"):
        failures += check_group(corner, report, kind, "root", f"from {root}", margin)
        failures += check_group(corner, report, kind, "stage", behind, margin)
    return failures


def main():
    parser = argparse.ArgumentParser(description="Untimed paths, flop-driven inputs and reset")
    parser.add_argument("out_dir")
    parser.add_argument("corners", nargs="+")
    parser.add_argument("--waivers", required=True)
    args = parser.parse_args()
    try:
        waivers = load_waivers(args.waivers)
        failures = 0
        units = set()
        for corner in args.corners:
            unit = run_unit(args.out_dir, corner)
            units.add(unit)
            failures += untimed(args.out_dir, corner, waivers)
            failures += flop_inputs(args.out_dir, corner, unit)
            failures += reset_loads(args.out_dir, corner, unit)
            failures += reset_timing(args.out_dir, corner)
        if len(units) != 1:
            raise ReportError("the corners are runs of different designs")
        unit = units.pop()
        for waiver in waivers:
            hits = sum(len(v) for v in waiver.hits.values())
            print(f"waiver {waiver.category} {waiver.name}: {hits} match(es), "
                  f"{waiver.reason}")
            # The list is written for the top, a unit holds only part of it
            if unit is not None:
                if not hits or (waiver.cells is not None and waiver.cells - waiver.cell_hits):
                    print(f"waiver {waiver.where} not matched in full in a unit run of "
                          f"{unit}, not checked for stale entries")
                continue
            if not hits:
                print(f"FAIL stale waiver {waiver.where} matches nothing")
                failures += 1
            elif waiver.cells is not None:
                for cell in sorted(waiver.cells - waiver.cell_hits):
                    print(f"FAIL stale waiver {waiver.where} matches no pin of {cell}")
                    failures += 1
    except (ReportError, OSError, ValueError) as error:
        print(f"sta_check: {error}", file=sys.stderr)
        return 1
    return 2 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
