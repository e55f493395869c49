#!/usr/bin/env python3
import argparse
import glob
import json
import os
import re
import subprocess
import sys

FLOP_TYPES = {
    "$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce",
    "$dffsr", "$dffsre", "$aldff", "$aldffe",
}


def base_name(module):
    return module.split("$", 1)[0].lstrip("\\")


def unrelated_modules(filelist, top, counted):
    """Modules that neither hold a counted module nor sit inside one.

    With hierarchy kept, Yosys builds one module per instance, which takes too
    long for the whole large build, so these are read as blackboxes. The
    instance graph is taken from the source text. A module wrongly left out
    shows up as missing, which fails the count.
    """
    sources = {}
    with open(filelist) as handle:
        for line in handle:
            line = line.strip()
            if line.endswith(".v") and not line.startswith(("+", "-")):
                with open(line) as source:
                    text = re.sub(r"//.*", "", source.read())
                for name in re.findall(r"^\s*module\s+(\w+)", text, re.MULTILINE):
                    sources[name] = text
    children = {}
    for name, text in sources.items():
        children[name] = {m for m in re.findall(r"\b(\w+)\s*(?:#\s*\(|\w+\s*\()", text)
                          if m in sources and m != name}

    def closure(name, seen):
        for child in children.get(name, ()):
            if child not in seen:
                seen.add(child)
                closure(child, seen)
        return seen

    keep = set()
    for module in counted:
        keep |= {module} | closure(module, set())
    keep |= {name for name in sources if closure(name, {name}) & set(counted)}
    keep.add(top)
    return sorted(set(sources) - keep)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--top", default="smp_top")
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--limit", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("modules", nargs="+")
    args = parser.parse_args()

    out_dir = os.path.dirname(args.out)
    os.makedirs(out_dir, exist_ok=True)
    netlist = os.path.join(out_dir, "flops.json")
    params = " ".join("-G " + p for p in args.param)
    blackboxes = "".join(" --blackboxed-module " + m
                         for m in unrelated_modules(args.filelist, args.top, args.modules))
    models = sorted(glob.glob("dv/models/fake*.v"))
    macros = "".join(" --blackboxed-module " + os.path.basename(m)[:-2] for m in models)
    script = (
        f"read_slang -f {args.filelist} --top {args.top} {params} --keep-hierarchy "
        f"{macros}{blackboxes} {' '.join(models)}; "
        f"hierarchy -check -top {args.top}; "
        f"synth -top {args.top} -run begin:fine; memory_map; opt -fast; "
        f"write_json {netlist}"
    )
    log = os.path.join(out_dir, "flops-yosys.log")
    run = subprocess.run(["yosys", "-q", "-l", log, "-p", script],
                         stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    if run.returncode != 0:
        print(f"synth flops: FAIL yosys exited with {run.returncode} (see {log})")
        with open(log, errors="replace") as handle:
            for text in handle:
                if "error" in text.lower():
                    print(text.rstrip())
        return 1

    with open(netlist) as handle:
        design = json.load(handle)["modules"]

    # Flops of every module, its submodules included.
    totals = {}

    def total(name):
        if name in totals:
            return totals[name]
        count = 0
        for cell in design[name]["cells"].values():
            kind = cell["type"]
            if kind in FLOP_TYPES:
                count += int(cell["parameters"]["WIDTH"], 2)
            elif kind.startswith("$_DFF") or kind.startswith("$_SDFF"):
                count += 1
            elif kind.startswith("$mem"):
                raise SystemExit(f"synth flops: FAIL unmapped memory {kind} in {name}")
            elif kind in design:
                count += total(kind)
        totals[name] = count
        return count

    # Count the outermost instances of the selected modules. Nested ones are
    # already inside that count and only show as present.
    per_module = {m: [0, 0] for m in args.modules}

    def walk(name, inside):
        for cell in design[name]["cells"].values():
            kind = cell["type"]
            if kind not in design:
                continue
            base = base_name(kind)
            if base in per_module:
                per_module[base][0] += 1
                if not inside:
                    per_module[base][1] += total(kind)
                walk(kind, True)
            else:
                walk(kind, inside)

    tops = [n for n in design if base_name(n) == args.top]
    if len(tops) != 1:
        print(f"synth flops: FAIL top {args.top} not found in the netlist")
        return 1
    walk(tops[0], False)

    grand = sum(v[1] for v in per_module.values())
    missing = [m for m, v in per_module.items() if v[0] == 0]
    lines = ["module instances flops (outermost instances, submodules included)"]
    for module, (instances, flops) in per_module.items():
        lines.append(f"{module} {instances} {flops}")
    lines.append(f"total {grand}")
    lines.append(f"limit {args.limit}")
    if missing:
        verdict = "FAIL missing " + " ".join(missing)
    elif grand > args.limit:
        verdict = f"FAIL {grand} flops over the limit of {args.limit}"
    else:
        verdict = f"PASS {grand} flops, limit {args.limit}"
    lines.append("result " + verdict)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines[:-1]))
    print("synth flops: " + verdict)
    return 0 if verdict.startswith("PASS") else 1


if __name__ == "__main__":
    sys.exit(main())
