#!/usr/bin/env python3
# ============================================================================
# gls_init.py : random start values for unreset netlist state
# ============================================================================
"""Usage: gls_init.py NETLIST OUT TOP HIER"""

# Writes an include for the gate-level testbench. The kit's flop model keeps
# its state in a UDP that a force on Q does not reach, so the include forces
# the cell's internal D net (delayed_D) for one clock edge instead.

import re
import sys

FLOP = re.compile(r"sg13g2_dfrbpq?_\d+$")
OTHER_STATE = re.compile(r"sg13g2_(s?df|dl[hl])\w*$")
MACRO = re.compile(r"RM_IHPSG13_(1P|2P)_(\d+)x(\d+)_\w+$")
MACRO_CORE = {"1P": ("i_SRAM_1P_behavioral_bm_bist", "memory", ["dr_r"]),
              "2P": ("i_SRAM_2P_behavioral_bm_bist", "mem_arr", ["dr_a_r", "dr_b_r"])}

MODULE = re.compile(r"^\s*module\s+(\\\S+|\w+)\s*\(")
INSTANCE = re.compile(r"^\s+(\\\S+|\w+)\s+(\\\S+|\w+)\s*\(\s*$")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")



def ref(name):
    # escaped names need their closing space before the next dot
    return name + " " if name.startswith("\\") else name


def parse(path):
    modules = {}
    current = None
    cell = None
    with open(path) as src:
        for line in src:
            match = MODULE.match(line)
            if match:
                current = {"cells": [], "tie_high": set()}
                modules[match.group(1)] = current
                continue
            if current is None:
                continue
            if cell is None:
                match = INSTANCE.match(line)
                if match and match.group(1) not in ("module", "input", "output", "wire"):
                    cell = [match.group(1), match.group(2), {}]
                continue
            if line.strip() == ");":
                current["cells"].append(tuple(cell))
                if cell[0].startswith("sg13g2_tiehi") and "L_HI" in cell[2]:
                    current["tie_high"].add(cell[2]["L_HI"].strip())
                cell = None
                continue
            match = PIN.match(line)
            if match:
                cell[2][match.group(1)] = match.group(2).strip()
    return modules


def walk(modules, name, prefix, flops, macros, errors):
    module = modules[name]
    for kind, inst, pins in module["cells"]:
        path = prefix + "." + ref(inst)
        if kind in modules:
            walk(modules, kind, path, flops, macros, errors)
        elif FLOP.match(kind):
            reset = pins.get("RESET_B", "")
            if reset in module["tie_high"] or reset in ("1'h1", "1'b1"):
                flops.append(path)
        elif OTHER_STATE.match(kind):
            errors.add(kind)
        else:
            match = MACRO.match(kind)
            if match:
                macros.append((path, match.group(1), int(match.group(2)), int(match.group(3))))


def main():
    if len(sys.argv) != 5:
        print(__doc__.strip())
        return 2
    netlist, out_path, top, hier = sys.argv[1:5]
    modules = parse(netlist)
    if top not in modules:
        print(f"GLS FAIL no module {top} in {netlist}")
        return 1
    flops, macros, errors = [], [], set()
    walk(modules, top, hier, flops, macros, errors)
    if errors:
        print("GLS FAIL no start-value rule for " + ", ".join(sorted(errors)))
        return 1
    if not flops:
        print(f"GLS FAIL no flip-flops without reset found in {netlist}")
        return 1
    words = sum(depth for _, _, depth, _ in macros)

    with open(out_path, "w") as out:
        out.write("// " + "=" * 76 + "\n")
        out.write("// gls_init.svh : start values for flip-flops without reset\n")
        out.write("// " + "=" * 76 + "\n\n")
        out.write(f"  localparam GLS_INIT_FLOPS  = {len(flops)};\n")
        out.write(f"  localparam GLS_INIT_MACROS = {len(macros)};\n")
        out.write(f"  localparam GLS_INIT_WORDS  = {words};\n\n")
        out.write("  reg [GLS_INIT_FLOPS-1:0] gls_init_bits;\n\n")

        out.write("  task gls_init_force;\n    begin\n")
        for index, path in enumerate(flops):
            out.write(f"      force {path}.delayed_D = gls_init_bits[{index}];\n")
        out.write("    end\n  endtask\n\n")

        out.write("  task gls_init_release;\n    begin\n")
        for path in flops:
            out.write(f"      release {path}.delayed_D;\n")
        out.write("    end\n  endtask\n\n")

        out.write("  task gls_init_macros(inout integer seed);\n    integer word;\n    begin\n")
        for path, ports, depth, width in macros:
            core, array, outputs = MACRO_CORE[ports]
            out.write(f"      for (word = 0; word < {depth}; word = word + 1)\n")
            out.write(f"        {path}.{core}.{array}[word] = {{$random(seed), $random(seed)}};\n")
            for reg in outputs:
                out.write(f"      {path}.{core}.{reg} = {{$random(seed), $random(seed)}};\n")
        out.write("    end\n  endtask\n")

    print(f"GLS start values for {len(flops)} flip-flops without reset "
          f"and {words} words in {len(macros)} SRAM macros")
    return 0


if __name__ == "__main__":
    sys.exit(main())
