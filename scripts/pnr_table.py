#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
CROSSINGS = ("slot", "pulse", "config", "hold")  # limited crossings of a link unit


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path} missing")
    return path.read_text().splitlines()


# SYNTHESIS
def synth_stat(work, unit):
    path = work / unit / "reports" / PLATFORM / f"smp_{unit}" / "base" / "synth_stat.txt"
    cells = area = None
    for line in read_lines(path):
        match = re.match(r"\s*(\d+)\s+(?:\S+\s+)?cells$", line)
        if match:
            cells = int(match.group(1))
        match = re.search(r"Chip area for module .*:\s+([0-9.]+)$", line)
        if match:
            area = float(match.group(1))
    if cells is None or area is None:
        raise ReportError(f"{path}: no cell count or chip area")
    return cells, area


def synth_table(args):
    counts = {}
    for item in args.count:
        unit, _, number = item.partition("=")
        if not number.isdigit():
            raise ReportError(f"bad --count {item}")
        counts[unit] = int(number)

    rows = []
    for unit in args.units:
        cells, area = synth_stat(Path(args.work), unit)
        number = counts.get(unit, 1)
        rows.append((unit, number, cells, area, number * cells, number * area))
    total_cells = sum(row[4] for row in rows)
    total_area = sum(row[5] for row in rows)

    lines = [
        f"Units of the {args.build} build, ASAP7 synthesis of each unit alone",
        "",
        "| Unit | Instances | Cells each | Area each (um2) | Cells | Area (um2) | Share of area |",
        "|---|---|---|---|---|---|---|",
    ]
    for unit, number, cells, area, all_cells, all_area in sorted(rows, key=lambda row: -row[5]):
        lines.append(f"| {unit} | {number} | {cells:,} | {area:,.0f} | {all_cells:,} | "
                     f"{all_area:,.0f} | {100.0 * all_area / total_area:.1f}% |")
    lines.append(f"| all units | | | | {total_cells:,} | {total_area:,.0f} | 100% |")
    return lines, True


# LAYOUT
def layout_report(work, unit):
    path = work / unit / "timing.txt"
    figures = {}
    for line in read_lines(path):
        words = line.split()
        try:
            if len(words) == 6 and words[0] in CORNERS and words[1] in CHECKS \
                    and words[2] == "wns" and words[4] == "tns":
                figures[(words[0], words[1])] = (float(words[3]), float(words[5]))
            elif len(words) == 3 and words[0] == "design" and words[1] in ("cells", "area", "utilization"):
                figures[words[1]] = float(words[2])
            elif len(words) == 2 and words[0] == "unconstrained":
                figures["unconstrained"] = int(words[1])
            elif len(words) == 3 and words[0] == "route" and words[1] in ("unrouted", "drc"):
                figures[words[1]] = int(words[2])
            elif len(words) == 9 and words[0] == "cdc" and words[1] in CORNERS \
                    and words[3] == "paths" and words[5] == "other" and words[7] == "wns":
                figures[("cdc", words[1], words[2])] = (int(words[4]), int(words[6]), float(words[8]))
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}: cannot parse '{line}'") from None
    needed = [(corner, check) for corner in CORNERS for check in CHECKS]
    needed += ["cells", "area", "utilization", "unconstrained", "unrouted", "drc"]
    if unit.startswith("link_"):
        needed += [("cdc", corner, crossing) for corner in CORNERS for crossing in CROSSINGS]
    missing = [str(key) for key in needed if key not in figures]
    if missing:
        raise ReportError(f"{path}: no line for {', '.join(missing)}")
    return figures


def layout_passes(figures):
    slack_ok = all(figures[(corner, check)][0] >= 0.0 for corner in CORNERS for check in CHECKS)
    crossings_ok = all(value[0] > 0 and value[1] == 0 and value[2] >= 0.0
                       for key, value in figures.items() if key[0] == "cdc")
    return slack_ok and crossings_ok and figures["drc"] == 0 and figures["unrouted"] == 0 and figures["unconstrained"] == 0


def pnr_table(args):
    lines = [
        "Units of the small build after routing, extracted parasitics, slack in ps (wns / tns)",
        "",
        "| Unit | Cells | Area (um2) | Utilization | WC setup | WC hold | BC setup | BC hold "
        "| DRC | Unrouted | Result |",
        "|---|---|---|---|---|---|---|---|---|---|---|",
    ]
    passed = True
    for unit in args.units:
        try:
            figures = layout_report(Path(args.work), unit)
        except ReportError as error:
            print(f"pnr {unit}: FAIL {error}")
            lines.append(f"| {unit} | | | | | | | | | | no report |")
            passed = False
            continue
        ok = layout_passes(figures)
        passed = passed and ok
        slacks = " | ".join(f"{figures[(corner, check)][0]:+.0f} / {figures[(corner, check)][1]:.0f}"
                            for corner in CORNERS for check in CHECKS)
        lines.append(f"| {unit} | {figures['cells']:,.0f} | {figures['area']:,.0f} | "
                     f"{figures['utilization']:.0f}% | {slacks} | {figures['drc']} | "
                     f"{figures['unrouted']} | {'pass' if ok else 'FAIL'} |")
    return lines, passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("synth", "pnr"))
    parser.add_argument("--work", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", default="small")
    parser.add_argument("--count", action="append", default=[])
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    try:
        lines, passed = synth_table(args) if args.mode == "synth" else pnr_table(args)
    except ReportError as error:
        print(f"{args.mode} units: FAIL {error}")
        return 1
    text = "\n".join(lines) + "\n"
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text(text)
    sys.stdout.write(text)
    if args.mode == "pnr":
        print("pnr: PASS every unit" if passed else "pnr: FAIL")
    else:
        print(f"synth units {args.build}: PASS")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
