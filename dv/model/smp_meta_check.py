#!/usr/bin/env python3
"""Checks that the pulse synchronizers of dv/models/meta/smp_sync.v resolved both ways in one run.

A pulse sample of a link counts as calibration where the top-level model has
the link certainly under calibration, as operation where no run bears on the
link or the link is certainly waiting or back, and as neither where the status
reads of the test leave the take-up or the leave open. The buffer checker also
reports end-of-frame writes that met the slot being read inside the pulse path
budget after the strobe edge."""
import argparse
import os
import re
import sys
from collections import defaultdict

from smp_check import Checker
from smp_model import CYC_PER_XING, XING_FS

LINK_RE = re.compile(r"g_link\[(\d+)\]")


def instance_class(path):
    path = re.sub(r"\[\d+\]", "", path)
    return path.removeprefix("tb_smp_top.u_dut.")


def engine_timeline(test_dir, name):
    """The model's bounds of every engine run, from stim.log and tx.log."""
    checker = Checker(test_dir, name, "")
    checker.load()
    checker.timeline()
    return checker


def sample_phase(checker, link, fs):
    """'cal', 'run' or 'open' for a pulse sample of link at fs."""
    if link < 0:
        return "run"
    edge = int(fs * 2 * CYC_PER_XING // (2 * XING_FS))
    state = checker.engine_state(link, edge)
    if state is None or state.certain_wait or state.certain_back:
        return "run"
    if not state.may_wait and not state.may_back:
        return "cal"
    return "open"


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
    pulse = {"cal": defaultdict(int), "run": defaultdict(int), "open": defaultdict(int)}
    budget = defaultdict(int)  # link: end-of-frame writes inside the budget
    try:
        checker = engine_timeline(args.test_dir, args.name)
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
                    pulse[sample_phase(checker, link, fs)][fields[5]] += 1
    except (OSError, ValueError, IndexError, KeyError) as exc:
        reasons.append(f"log error: {exc}")

    for name in sorted(counts):
        instances, hits, old, new = counts[name]
        print(f"meta: {name}: {hits} random samples in {instances} instances, old {old}, new {new}")
    for phase, label in (("cal", "during calibration"), ("run", "in operation"),
                         ("open", "where the status reads leave the take-up or the leave open")):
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
        elif phase not in ("cal", "run"):
            reasons.append(f"unknown requirement {phase}")
        elif pulse[phase]["old"] == 0 or pulse[phase]["new"] == 0:
            reasons.append(f"pulse synchronizers did not resolve both ways ({phase})")
    if reasons:
        print(f"FAIL: {args.name} meta: {'; '.join(reasons)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
