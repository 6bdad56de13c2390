#!/usr/bin/env python3
# ============================================================================
# equiv_names.py : rename proof of modules against an earlier commit
# ============================================================================
import argparse
import os
import re
import shutil
import subprocess
import sys
import tempfile

YOSYS = os.environ.get("YOSYS", "yosys")


def fail(message):
    print(f"EQUIV FAIL {message}")
    sys.exit(1)


# ----------------------------------------------------------------------------
# Source tokens and the rename list
# ----------------------------------------------------------------------------
TOKEN = re.compile(r"\.\s*[A-Za-z_][A-Za-z0-9_$]*|[A-Za-z_][A-Za-z0-9_$]*|\d+|'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\S")


def tokens(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    text = re.sub(r'"(\\.|[^"\\])*"', '""', text)
    return TOKEN.findall(text)


def is_name(token):
    return re.match(r"[A-Za-z_]", token) is not None


def ports(token_list):
    start = token_list.index("(", token_list.index("module"))
    end = token_list.index(";", start)
    return [t for t in token_list[start:end] if is_name(t)]


# The gate must be the gold text with some names replaced one for one
def rename_list(module, gold_text, gate_text):
    gold, gate = tokens(gold_text), tokens(gate_text)
    if len(gold) != len(gate):
        fail(f"{module}: {len(gold)} tokens at the base, {len(gate)} now, not a rename")
    if ports(gold) != ports(gate):
        fail(f"{module}: the port list changed")
    forward, backward = {}, {}
    for old, new in zip(gold, gate):
        if old == new:
            if old in forward or old in backward:
                fail(f"{module}: {old} is renamed in one place and kept in another")
            continue
        if not (is_name(old) and is_name(new)):
            fail(f"{module}: {old} became {new}, not a rename")
        if forward.setdefault(old, new) != new or backward.setdefault(new, old) != old:
            fail(f"{module}: {old} -> {new} is not one for one")
    kept = set(t for t, u in zip(gold, gate) if t == u)
    for old, new in forward.items():
        if old in kept or new in kept:
            fail(f"{module}: {old} -> {new} collides with a kept name")
    return forward


# ----------------------------------------------------------------------------
# Parameter sets of the module in mdt_top and the layout runs
# ----------------------------------------------------------------------------
def file_list(root):
    with open(os.path.join(root, "rtl/mdt_top.f")) as handle:
        return [line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()]


def own_parameters(text):
    text = re.sub(r"//[^\n]*", " ", text)
    return re.findall(r"\bparameter\s+(?:integer\s+|signed\s+)?(?:\[[^\]]*\]\s*)?(\w+)", text)


def layout_roots(units, config):
    text = open(config).read()
    tops = dict(re.findall(r"^MDT_BLOCK_TOP_(\w+)\s*=\s*(\w+)", text, re.M))
    params = dict(re.findall(r"^MDT_BLOCK_PARAMS_(\w+)\s*=\s*(.*)$", text, re.M))
    bins = dict(re.findall(r"^MDT_PNR_MAX_BINS_(\w+)\s*=\s*(\w+)", text, re.M))
    roots = [("mdt_top", [])]
    for unit in list(units) + [u for u in list(tops) + list(bins) if u not in units]:
        if unit in tops:
            words = params.get(unit, "").split()
            roots.append((tops[unit], list(zip(words[0::2], words[1::2]))))
        elif unit in bins:
            roots.append((unit, [("MAX_BINS", bins[unit])]))
        else:
            roots.append((unit, []))
    return roots


def yosys(script, log):
    result = subprocess.run([YOSYS, "-q", "-l", log, "-p", script],
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    return result.returncode == 0


def read_command(root, top, params, modules):
    files = [os.path.join(root, f) for f in file_list(root)]
    boxes = " ".join(f"--blackboxed-module {m}" for m in modules if m != top)
    overrides = " ".join(f"-G {k}={v}" for k, v in params)
    return (f"read_slang -DMDT_RAM_MODEL -I{root}/rtl/include --top {top} {overrides} "
            f"{boxes} {' '.join(files)}")


def parameter_sets(module, roots, root_dir, modules, names, work):
    sets = []
    for top, params in roots:
        if top == module:
            entry = tuple(sorted(params))
            if entry not in sets:
                sets.append(entry)
            continue
        stem = os.path.join(work, f"roots_{module}_{top}_{'_'.join(v for _, v in params)}")
        script = (read_command(root_dir, top, params, [module])
                  + f"; tee -q -o {stem}.cells dump t:{module}")
        if not yosys(script, stem + ".log"):
            fail(f"{module}: elaboration of {top} {params} failed, see {stem}.log")
        cell_params = {}
        current = None
        for line in open(f"{stem}.cells"):
            match = re.match(r"\s*cell \\(\S+) (\S+)", line)
            if match:
                current = {}
                cell_params[match.group(2)] = current
                continue
            match = re.match(r"\s*parameter \\(\w+) (\S+)", line)
            if match and current is not None and match.group(1) in names:
                value = match.group(2)
                if "'" in value:
                    value = str(int(value.split("'")[1], 2))
                current[match.group(1)] = value
        for cell in sorted(cell_params):
            entry = tuple(sorted(cell_params[cell].items()))
            if entry not in sets:
                sets.append(entry)
    return sets


# ----------------------------------------------------------------------------
# Gold names mapped to the new names in the netlist text
# ----------------------------------------------------------------------------
def rename_name(name, mapping):
    parts = name.split(".")
    for i, part in enumerate(parts):
        match = re.match(r"(\w+)(.*)$", part)
        if match and match.group(1) in mapping:
            parts[i] = mapping[match.group(1)] + match.group(2)
    return ".".join(parts)


def rename_rtlil(path, mapping):
    out = []
    in_cell = False
    for line in open(path):
        words = line.split()
        if words and words[0] == "cell":
            in_cell = True
        elif words and words[0] == "end":
            in_cell = False
        if words and words[0] in ("attribute", "parameter", "module"):
            out.append(line)
            continue
        # a cell's own port names stay, its connected signals are renamed
        keep = 2 if in_cell and words and words[0] == "connect" else 1
        head = line.split(None, keep)
        rest = re.sub(r"\\(\S+)", lambda m: "\\" + rename_name(m.group(1), mapping),
                      head[-1] if len(head) > keep else "")
        line = line[:len(line) - len(line.lstrip())] + " ".join(head[:keep] + [rest]).rstrip() + "\n"
        out.append(line)
    open(path, "w").write("".join(out))


# ----------------------------------------------------------------------------
# One module at one parameter set
# ----------------------------------------------------------------------------
def prove(module, params, gold_dir, gate_dir, modules, mapping, work, index):
    tag = f"{module}_{index}"
    sides = {}
    for side, root in (("gold", gold_dir), ("gate", gate_dir)):
        rtlil = os.path.join(work, f"{tag}_{side}.il")
        log = os.path.join(work, f"{tag}_{side}.log")
        script = (read_command(root, module, params, modules)
                  + f"; proc; memory -nomap; memory_map; opt_clean; rename {module} {side}; "
                  f"write_rtlil {rtlil}")
        if not yosys(script, log):
            fail(f"{module} {params}: {side} does not elaborate, see {log}")
        sides[side] = rtlil
    rename_rtlil(sides["gold"], mapping)
    log = os.path.join(work, f"{tag}_equiv.log")
    script = (f"read_rtlil {sides['gold']}; read_rtlil {sides['gate']}; "
              "equiv_make gold gate equiv; hierarchy -top equiv; async2sync; "
              "equiv_simple -seq 4; equiv_induct -seq 4; equiv_status -assert")
    ok = yosys(script, log)
    text = open(log).read()
    match = re.search(r"Of those cells (\d+) are proven and (\d+) are unproven", text)
    if not ok or not match or match.group(2) != "0" or int(match.group(1)) == 0:
        fail(f"{module} {params}: equivalence not proven, see {log}")
    return int(match.group(1))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--base", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--units", default="")
    parser.add_argument("--config", default="syn/config.mk")
    parser.add_argument("modules", nargs="+")
    args = parser.parse_args()

    base = subprocess.run(["git", "rev-parse", "--verify", "--short", args.base + "^{commit}"],
                          capture_output=True, text=True)
    if base.returncode != 0:
        fail(f"base {args.base} is not a commit")
    base = base.stdout.strip()

    shutil.rmtree(args.work, ignore_errors=True)
    gold_dir = os.path.join(args.work, "gold")
    os.makedirs(gold_dir)
    archive = subprocess.run(f"git archive {base} rtl | tar -xf - -C {gold_dir}", shell=True)
    if archive.returncode != 0:
        fail(f"cannot export rtl of {base}")
    gate_dir = os.getcwd()
    modules = sorted(set(os.path.basename(f)[:-2] for f in file_list(gate_dir))
                     | set(os.path.basename(f)[:-2] for f in file_list(gold_dir)))
    roots = layout_roots(args.units.split(), args.config)

    total = 0
    for module in args.modules:
        source = f"rtl/{module}.v"
        gold_path = os.path.join(gold_dir, source)
        if not os.path.isfile(gold_path) or not os.path.isfile(source):
            fail(f"{module}: missing {source} at the base or in the work tree")
        mapping = rename_list(module, open(gold_path).read(), open(source).read())
        names = set(own_parameters(open(source).read()))
        sets = parameter_sets(module, roots, gate_dir, modules, names, args.work)
        if not sets:
            fail(f"{module}: no instance in mdt_top or a layout run")
        points = 0
        for index, params in enumerate(sets):
            proven = prove(module, list(params), gold_dir, gate_dir, modules, mapping,
                           args.work, index)
            setting = " ".join(f"{k}={v}" for k, v in params) or "defaults"
            print(f"  {module} {setting}: {proven} points proven")
            points += proven
        total += points
        print(f"EQUIV PASS {module}: {len(mapping)} names renamed, {len(sets)} parameter "
              f"sets, {points} points proven")
    print(f"EQUIV DONE base {base}, {len(args.modules)} modules, {total} points proven")


if __name__ == "__main__":
    main()
