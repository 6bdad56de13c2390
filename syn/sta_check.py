#!/usr/bin/env python3
# ============================================================================
# sta_check.py : untimed paths, flop-driven inputs, synchronized reset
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
def flop_inputs(out_dir, corner):
    path = os.path.join(out_dir, f"{corner}_flop_inputs.txt")
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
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
def reset_loads(out_dir, corner):
    path = os.path.join(out_dir, f"{corner}_reset_loads.txt")
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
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
# Synchronized reset
# ----------------------------------------------------------------------------
def reset_timing(out_dir, corner):
    path = os.path.join(out_dir, f"{corner}_reset.txt")
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    single = {}
    counts = {}
    lists = {"other": [], "data": [], "cell": []}
    widths = {"margin": 2, "synchronizer": 4, "model": 6, "recovery": 6, "removal": 6}
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            fields = raw.rstrip("\n").split("\t")
            kind = fields[0]
            if kind in widths and len(fields) == widths[kind] and kind not in single:
                single[kind] = fields[1:]
            elif kind == "async" and len(fields) == 3 and fields[2].isdigit():
                counts[fields[1]] = int(fields[2])
            elif kind in lists and len(fields) in (2, 3):
                lists[kind].append(fields[1:])
            else:
                raise ReportError(f"{path}:{number}: unparsed line: {raw.strip()}")
    kinds = ["synchronized", "unclocked", "synchronizer", "tied", "other"]
    missing = [kind for kind in widths if kind not in single and kind not in
               ("recovery", "removal")] + [kind for kind in kinds if kind not in counts]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")

    margin = float(single["margin"][0])
    sync, driver, cell = single["synchronizer"]
    first, delay_rise, delay_fall, slew_rise, slew_fall = single["model"]
    print(f"{corner} synchronized reset from {driver} ({cell}) on an ideal net: "
          f"{delay_rise}/{delay_fall} ns clock to output and {slew_rise}/{slew_fall} ns "
          f"transition (rise/fall) of {first}")
    print(f"{corner} asynchronous pins: {counts['synchronized']:,} from {sync}, "
          f"{counts['unclocked']} more from it on unclocked registers, "
          f"{counts['synchronizer']} inside it, {counts['tied']:,} tied inactive, "
          f"{counts['other']} from elsewhere")
    failures = 0
    for name, source in lists["other"]:
        print(f"{corner}   FAIL {name} reset from {source}, not from {sync}")
        failures += 1
    if len(lists["other"]) != counts["other"]:
        raise ReportError(f"{path}: {counts['other']} other pins, "
                          f"{len(lists['other'])} listed")
    for name, ref_name in lists["cell"]:
        print(f"{corner}   {name} ({ref_name}) between {sync} and the reset pins")
    for (name,) in lists["data"]:
        print(f"{corner}   {name} takes the synchronized reset as data")
    if not counts["synchronized"]:
        print(f"{corner}   FAIL no reset pin is driven from {sync}")
        return failures + 1

    for kind in ("recovery", "removal"):
        if kind not in single:
            raise ReportError(f"{path}: no {kind}")
        checked, worst, endpoint, below_margin, below_zero = single[kind]
        checked = int(checked)
        if checked != counts["synchronized"]:
            print(f"{corner}   FAIL {counts['synchronized'] - checked} reset pins "
                  f"without a {kind} check")
            failures += 1
        if kind == "recovery":
            below = int(below_margin)
            verdict = f"FAIL {below} below" if below else "PASS"
            print(f"{corner} recovery at {checked:,} reset pins: worst {worst} ns at "
                  f"{endpoint}, rule at least {margin:.1f} ns: {verdict}")
            failures += bool(below)
        else:
            print(f"{corner} removal at {checked:,} reset pins: worst {worst} ns at "
                  f"{endpoint}, {int(below_zero):,} below 0 ns (listed, "
                  f"no rule before placement)")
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
        for corner in args.corners:
            failures += untimed(args.out_dir, corner, waivers)
            failures += flop_inputs(args.out_dir, corner)
            failures += reset_loads(args.out_dir, corner)
            failures += reset_timing(args.out_dir, corner)
        for waiver in waivers:
            hits = sum(len(v) for v in waiver.hits.values())
            print(f"waiver {waiver.category} {waiver.name}: {hits} match(es), "
                  f"{waiver.reason}")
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
