#!/usr/bin/env python3
"""Checks that the pulse synchronizers of dv/models/meta/smp_sync.v resolved both ways in one run.

A pulse sample inside an engine run of its link, from its calrun record to its
calcfg record in stim.log, counts as calibration, any other as operation. The
buffer checker also reports end-of-frame writes that met the slot being read
inside the pulse path budget after the strobe edge."""
import argparse
import os
import re
import sys
from collections import defaultdict

LINK_RE = re.compile(r"g_link\[(\d+)\]")


def instance_class(path):
    path = re.sub(r"\[\d+\]", "", path)
    return path.removeprefix("tb_smp_top.u_dut.")


def calibration_windows(stim_path):
    windows = defaultdict(list)
    open_runs = {}
    end = 0
    with open(stim_path, errors="replace") as stim:
        for line in stim:
            fields = line.split()
            if len(fields) < 2 or not fields[1].isdigit():
                continue
            fs = int(fields[1])
            end = max(end, fs)
            if fields[0] == "calrun":
                open_runs[int(fields[2])] = fs
            elif fields[0] == "calcfg" and int(fields[4], 16) != 0:
                link = int(fields[2])
                if link in open_runs:
                    windows[link].append((open_runs.pop(link), fs))
            elif fields[0] == "rsys" and fields[2] == "0":
                for link, start in open_runs.items():
                    windows[link].append((start, fs))
                open_runs = {}
    for link, start in open_runs.items():
        windows[link].append((start, end + 1))
    return windows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test_dir")
    parser.add_argument("--name", required=True)
    parser.add_argument("--require", default="",
                        help="cal, run: pulse synchronizers must resolve both ways there; "
                        "budget: some end-of-frame write must land inside the pulse path budget")
    args = parser.parse_args()
    require = [r for r in args.require.split(",") if r]
    reasons = []

    counts = defaultdict(lambda: [0, 0, 0, 0])  # instances, hits, old, new
    pulse = {"cal": defaultdict(int), "run": defaultdict(int)}
    budget = defaultdict(int)  # link: end-of-frame writes inside the budget
    try:
        windows = calibration_windows(os.path.join(args.test_dir, "stim.log"))
        with open(os.path.join(args.test_dir, "sim.log"), errors="replace") as sim:
            for line in sim:
                fields = line.split()
                if line.startswith("meta-count: "):
                    entry = counts[instance_class(fields[1])]
                    entry[0] += 1
                    for i, key in enumerate(("hits", "old", "new")):
                        entry[i + 1] += int(fields[fields.index(key) + 1])
                elif line.startswith("sync-buf-budget: "):
                    match = LINK_RE.search(fields[1])
                    budget[int(match.group(1)) if match else -1] += int(fields[-1])
                elif line.startswith("meta: "):
                    fs = int(fields[1])
                    match = LINK_RE.search(fields[2])
                    link = int(match.group(1)) if match else -1
                    during = any(start <= fs < end for start, end in windows.get(link, ()))
                    pulse["cal" if during else "run"][fields[5]] += 1
    except (OSError, ValueError, IndexError) as exc:
        reasons.append(f"log error: {exc}")

    for name in sorted(counts):
        instances, hits, old, new = counts[name]
        print(f"meta: {name}: {hits} random samples in {instances} instances, old {old}, new {new}")
    for phase, label in (("cal", "during calibration"), ("run", "in operation")):
        print(f"meta: pulse synchronizers {label}: old {pulse[phase]['old']}, new {pulse[phase]['new']}")
    if budget:
        links = ", ".join(f"link {link} {count}" for link, count in sorted(budget.items()))
        print(f"meta: end-of-frame writes inside the pulse path budget: {links}")
    if not counts:
        reasons.append("no resolution counts in sim.log (model not built in, or the run ended early)")
    for phase in require:
        if phase == "budget":
            if not budget:
                reasons.append("no end-of-frame write landed inside the pulse path budget")
        elif phase not in pulse:
            reasons.append(f"unknown requirement {phase}")
        elif pulse[phase]["old"] == 0 or pulse[phase]["new"] == 0:
            reasons.append(f"pulse synchronizers did not resolve both ways ({phase})")
    if reasons:
        print(f"FAIL: {args.name} meta: {'; '.join(reasons)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
