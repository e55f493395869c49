#!/usr/bin/env python3
import argparse
import glob
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import summary  # noqa: E402

TARGET_PERCENT = 90.0
KNOWN_NAME = "coverage"
COVER_LINE = re.compile(r"^cover: (\S+) (\d+)$")
DAT_LINE = re.compile(r"^C '(.*)' (\d+)$")
TOOL_FIGURE = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)% \(\s*(\d+)/\s*(\d+)\)")
EXCLUSION_FUNCTION = re.compile(r"^(\S+)\s+function\s+([\w,]+)\s+(\S.*)$")
EXCLUSION_LINES = re.compile(r'^(\S+)\s+(\d+)(?:-(\d+))?\s+(?:([a-z_]+)\s+)?"(.*?)"\s+(\S.*)$')


class CoverageError(Exception):
    pass


# RUNS
def expected_runs(build, targets):
    """Coverage data files each target must write, from its recipe in make's database."""
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    make = subprocess.run(["make", "-pq", "COVER=1", "BUILD=" + build], capture_output=True,
                          text=True, stdin=subprocess.DEVNULL, env=env)
    lines = make.stdout.splitlines()
    if not lines:
        raise CoverageError("make -pq printed no database: " + make.stderr.strip()[:200])
    expected = {}
    wanted = set(targets)
    index = 0
    while index < len(lines):
        match = re.match(r"^([\w.-]+):", lines[index])
        index += 1
        if not match or match.group(1) not in wanted:
            continue
        runs = 0
        while index < len(lines) and lines[index] != "":
            if lines[index].startswith("\t"):
                runs += lines[index].count("COVER_FILE") + lines[index].count("+verilator+coverage+file+")
            index += 1
        expected[match.group(1)] = expected.get(match.group(1), 0) + runs
    missing = sorted(wanted - set(expected))
    if missing:
        raise CoverageError("no rule found in make's database for " + " ".join(missing))
    return expected


def check_runs(build, targets, errors):
    summary.LOGS = os.path.join(build, "logs")
    known = summary.known_issues()
    expected = expected_runs(build, targets)
    files = sorted(glob.glob(os.path.join(build, "data", "*.dat")))
    written = {}
    for path in files:
        target = os.path.basename(path)[:-len(".dat")].split(".", 1)[0]
        written.setdefault(target, []).append(path)
    for target in targets:
        passed, detail = summary.result(target)
        if not passed and target not in known:
            errors.append(f"{target} failed in the coverage run: {detail}")
        if len(written.get(target, [])) < expected[target]:
            errors.append(f"{target} wrote {len(written.get(target, []))} coverage data files, "
                          f"its recipe names {expected[target]}")
    strays = sorted(t for t in written if t not in expected)
    if strays:
        errors.append("coverage data of unregistered runs: " + " ".join(strays))
    if not files:
        errors.append(f"no coverage data files in {os.path.join(build, 'data')}")
    return files


# DATA FILES
def read_points(files, sources, errors):
    """Merged RTL points: (file, line, column, type, kind) -> [count, span]."""
    points = {}
    for path in files:
        with open(path, errors="replace") as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if not text or text.startswith("#"):
                    continue
                match = DAT_LINE.match(text)
                if not match:
                    errors.append(f"{path}:{number}: unparsed line")
                    continue
                fields = {}
                for item in match.group(1).split("\x01")[1:]:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
                if not all(k in fields for k in ("f", "l", "n", "t", "o")):
                    errors.append(f"{path}:{number}: point without file, line, column, type or kind")
                    continue
                name = fields["f"]
                if os.path.isabs(name):
                    name = os.path.relpath(name)
                name = os.path.normpath(name)
                if not name.startswith("rtl/"):
                    continue
                if fields["t"] not in ("line", "branch"):
                    errors.append(f"{path}:{number}: point of type {fields['t']}")
                    continue
                key = (name, int(fields["l"]), int(fields["n"]), fields["t"], fields["o"])
                entry = points.setdefault(key, [0, fields.get("S", "")])
                entry[0] += int(match.group(2))
    for name in sources:
        if not os.path.exists(name):
            errors.append(f"{name} of the file lists does not exist")
    return points


def read_filelists(paths, errors):
    sources = []
    for path in paths:
        if not os.path.exists(path):
            errors.append(f"file list {path} does not exist")
            continue
        with open(path) as handle:
            for text in handle:
                text = text.strip()
                if text and not text.startswith(("+", "-", "//")) and text not in sources:
                    sources.append(os.path.normpath(text))
    return sources


def line_span(first, last):
    return f"{first}" if first == last else f"{first}-{last}"


def function_lines(source, name):
    """Lines of every function NAME ... endfunction in the source, counted from 1."""
    found = []
    declaration = re.compile(r"^\s*function\b[^;]*?\b" + re.escape(name) + r"\s*[;(]")
    for index, text in enumerate(source):
        if declaration.match(text):
            end = next((i for i in range(index + 1, len(source))
                        if re.match(r"^\s*endfunction\b", source[i])), None)
            found.append((index + 1, end + 1 if end is not None else None))
    return found


def read_exclusions(path, errors):
    """Rows of <file> function <name>[,<name>...] <reason>, or of
    <file> <line>[-<line>] [<point kind>] "<text of the first line>" <reason>.
    Each row becomes the line ranges it names, found in the file as it stands."""
    exclusions = []
    if not os.path.exists(path):
        errors.append(f"exclusion file {path} does not exist")
        return exclusions
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            function = EXCLUSION_FUNCTION.match(text)
            lines = None if function else EXCLUSION_LINES.match(text)
            if not function and not lines:
                errors.append(f'{where}: expected <file> function <name>[,<name>...] <reason>, or '
                              f'<file> <line>[-<line>] [<kind>] "<text of the line>" <reason>')
                continue
            name = os.path.normpath(text.split(None, 1)[0])
            if not os.path.exists(name):
                errors.append(f"{where}: no file {name}")
                continue
            source = open(name).read().splitlines()
            ranges = []
            if function:
                label = "function " + function.group(2).replace(",", ", ")
                kind, reason = None, function.group(3)
                for item in function.group(2).split(","):
                    found = function_lines(source, item)
                    if not found:
                        errors.append(f"{where}: function {item} not found in {name}")
                    elif len(found) > 1:
                        errors.append(f"{where}: function {item} declared {len(found)} times in {name}")
                    elif found[0][1] is None:
                        errors.append(f"{where}: function {item} has no endfunction in {name}")
                    else:
                        ranges.append(found[0])
            else:
                first, last = int(lines.group(2)), int(lines.group(3) or lines.group(2))
                kind, expected, reason = lines.group(4), lines.group(5), lines.group(6)
                label = line_span(first, last) + (f" {kind}" if kind else "")
                if last < first or last > len(source):
                    errors.append(f"{where}: lines {line_span(first, last)} are not in {name}, "
                                  f"which has {len(source)}")
                    continue
                if source[first - 1].strip() != expected:
                    errors.append(f'{where}: {name}:{first} reads "{source[first - 1].strip()}", '
                                  f'the exclusion names "{expected}"')
                    continue
                ranges.append((first, last))
            if ranges:
                exclusions.append((name, ranges, kind, label, reason, number))
    return exclusions


def span_lines(span):
    """Source lines of a point from its S field (such as 37,39-41,43), or None."""
    lines = set()
    for part in (span or "").split(","):
        match = re.match(r"^(\d+)(?:-(\d+))?$", part)
        if not match:
            return None if part else lines
        lines.update(range(int(match.group(1)), int(match.group(2) or match.group(1)) + 1))
    return lines


def apply_exclusions(points, exclusions, errors):
    # A point is named by its line, or by its span where the arm it counts lies
    # below the line of its condition (an else arm is counted on the if line).
    # Every line that a point counts must lie inside the construct.
    excluded = {}
    for name, ranges, kind, label, _, number in exclusions:
        for first, last in ranges:
            inside = set(range(first, last + 1))
            keys = []
            for key in points:
                if key[0] != name or (kind and key[4] != kind):
                    continue
                counted = span_lines(points[key][1])
                if key[1] in inside or (counted and counted <= inside):
                    keys.append(key)
                    if counted is None or not counted <= inside:
                        errors.append(f"exclusion {name} {label} (row {number}) takes the {key[4]} point "
                                      f"of line {key[1]}, which counts lines {points[key][1]} outside "
                                      f"{line_span(first, last)}")
            if not keys:
                errors.append(f"exclusion {name} {label} (row {number}) matches no coverage point "
                              f"in lines {line_span(first, last)}")
            for key in keys:
                excluded[key] = points.pop(key)
    return excluded


# FIGURES
def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def tally(points, sources):
    table = {name: {"line": [0, 0], "branch": [0, 0]} for name in sources}
    for (name, _, _, kind, _), (count, _) in points.items():
        row = table.setdefault(name, {"line": [0, 0], "branch": [0, 0]})
        row[kind][1] += 1
        row[kind][0] += 1 if count else 0
    total = {kind: [sum(r[kind][0] for r in table.values()), sum(r[kind][1] for r in table.values())]
             for kind in ("line", "branch")}
    return table, total


def write_merged(points, path):
    with open(path, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for (name, line, column, kind, what), (count, span) in sorted(points.items()):
            module = os.path.splitext(os.path.basename(name))[0]
            fields = [("f", name), ("l", str(line)), ("n", str(column)), ("t", kind),
                      ("page", f"v_{kind}/{module}"), ("o", what)]
            if span:
                fields.append(("S", span))
            fields.append(("h", module))
            key = "".join("\x01" + k + "\x02" + v for k, v in fields)
            handle.write(f"C '{key}' {count}\n")


def tool_figures(merged, annotate, errors):
    """Totals of verilator_coverage on the merged file, as a cross-check."""
    tool = shutil.which("verilator_coverage")
    if not tool:
        errors.append("verilator_coverage is not on PATH")
        return {}
    shutil.rmtree(annotate, ignore_errors=True)
    run = subprocess.run([tool, "--annotate", annotate, "--annotate-all", merged],
                         capture_output=True, text=True, stdin=subprocess.DEVNULL)
    if run.returncode != 0:
        errors.append(f"verilator_coverage exit {run.returncode}: {run.stderr.strip()[:200]}")
        return {}
    figures = {}
    for text in run.stdout.splitlines():
        match = TOOL_FIGURE.match(text)
        if match:
            figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    if set(figures) != {"line", "branch"}:
        errors.append("no line and branch summary from verilator_coverage")
    return figures


# COVER POINTS
def plan_cover_points(path, errors):
    """Names of the Cover points tables, with the targets that require them."""
    if not os.path.exists(path):
        errors.append(f"test plan {path} does not exist")
        return []
    lines = open(path).read().splitlines()
    rows = []
    for index in range(1, len(lines)):
        if lines[index - 1].strip() != "Cover points" or not re.match(r"^[~\-=^]+$", lines[index]):
            continue
        row = None
        for text in lines[index + 1:]:
            if re.match(r"^\S", text) and row is not None:
                break
            if re.match(r"^[~\-=^]+$", text):
                break
            if re.match(r"^\s+\* - ", text):
                row = [text.split("* - ", 1)[1]]
                rows.append(row)
            elif re.match(r"^\s+- ", text) and row is not None:
                row.append(text.split("- ", 1)[1])
            elif row is not None and text.strip():
                row[-1] += " " + text.strip()
    points = []
    for row in rows:
        names = re.findall(r"``([a-z0-9_<>]+)``", row[0])
        required = len(row) > 2 and row[2].strip() != ""
        points.extend((name, required) for name in names)
    if not points:
        errors.append(f"no cover point found in the Cover points tables of {path}")
    return points


def logged_cover(build, targets, errors):
    counts = {}
    for target in targets:
        log = os.path.join(build, "logs", target + ".log")
        if not os.path.exists(log):
            continue
        with open(log, errors="replace") as handle:
            for text in handle:
                if not text.startswith("cover:"):
                    continue
                match = COVER_LINE.match(text.rstrip("\n"))
                if not match:
                    errors.append(f"{log}: unparsed cover line {text.strip()[:80]}")
                    continue
                counts[match.group(1)] = counts.get(match.group(1), 0) + int(match.group(2))
    return counts


def cover_count(name, counts):
    if "<" not in name:
        return counts.get(name, 0), ""
    pattern = re.compile("^" + re.sub(r"<[^>]*>", "[0-9a-f]+", name) + "$")
    hits = sorted(k for k in counts if pattern.match(k) and counts[k])
    return sum(counts[k] for k in hits), " ".join(hits)


# REPORT
def report(table, total, excluded, exclusions, plan, counts):
    out = []
    out.append(f"{'file':34} {'lines':>15} {'branches':>15}")
    for name in sorted(table):
        row = table[name]
        cells = []
        for kind in ("line", "branch"):
            hit, count = row[kind]
            cells.append(f"{hit:5d}/{count:<5d} {percent(hit, count):5.1f}%" if count else f"{'no points':>15}")
        out.append(f"{name:34} {cells[0]:>15} {cells[1]:>15}")
    cells = [f"{total[k][0]:5d}/{total[k][1]:<5d} {percent(*total[k]):5.1f}%" for k in ("line", "branch")]
    out.append(f"{'total':34} {cells[0]:>15} {cells[1]:>15}")
    out.append("")
    out.append(f"exclusions: {len(exclusions)} listed, {len(excluded)} points removed")
    for name, ranges, _, label, reason, _ in exclusions:
        spans = ", ".join(line_span(first, last) for first, last in ranges)
        out.append(f"  {name} {label} (lines {spans}): {reason}")
    out.append("")
    out.append("cover points of the test plan:")
    for name, required in plan:
        count, detail = cover_count(name, counts)
        note = "" if required else " (reported only)"
        out.append(f"  {name:40} {count:8d}{note}{' ' + detail if detail else ''}")
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--filelist", action="append", default=[])
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()

    errors = []
    if not args.targets:
        errors.append("no test targets given")
    sources = read_filelists(args.filelist, errors)
    try:
        files = check_runs(args.build, args.targets, errors)
    except (CoverageError, OSError) as exc:
        errors.append(str(exc))
        files = []
    points = read_points(files, sources, errors)
    exclusions = read_exclusions(args.exclusions, errors)
    excluded = apply_exclusions(points, exclusions, errors)
    table, total = tally(points, sources)

    merged = os.path.join(args.build, "merged.dat")
    write_merged(points, merged)
    figures = tool_figures(merged, os.path.join(args.build, "annotate"), errors)
    for kind in figures:
        if figures[kind] != tuple(total[kind]):
            errors.append(f"verilator_coverage counts {kind} {figures[kind][0]}/{figures[kind][1]}, "
                          f"the table {total[kind][0]}/{total[kind][1]}")
    for kind in ("line", "branch"):
        if total[kind][1] == 0:
            errors.append(f"no {kind} coverage point of rtl/ in the data")

    plan = plan_cover_points(args.plan, errors)
    counts = logged_cover(args.build, args.targets, errors)
    if not counts:
        errors.append("no cover line in the logs of the coverage run")

    lines = report(table, total, excluded, exclusions, plan, counts)
    with open(os.path.join(args.build, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"coverage: summary {os.path.join(args.build, 'summary.txt')}, "
          f"annotated sources {os.path.join(args.build, 'annotate')}")

    for text in errors:
        print(f"coverage: error {text}")
    figures_text = (f"lines {percent(*total['line']):.1f}% ({total['line'][0]}/{total['line'][1]}), "
                    f"branches {percent(*total['branch']):.1f}% ({total['branch'][0]}/{total['branch'][1]})")
    if errors:
        print(f"FAIL: coverage could not be measured ({len(errors)} errors above), {figures_text}")
        return 1

    shortfalls = []
    for kind, label in (("line", "lines"), ("branch", "branches")):
        if percent(*total[kind]) < TARGET_PERCENT:
            low = sorted((percent(*table[n][kind]), n) for n in table
                         if table[n][kind][1] and percent(*table[n][kind]) < TARGET_PERCENT)
            worst = ", ".join(f"{n} {p:.1f}%" for p, n in low)
            shortfalls.append(f"{label} {percent(*total[kind]):.1f}% below {TARGET_PERCENT:.0f}% ({worst})")
    missed = [name for name, required in plan if required and cover_count(name, counts)[0] == 0]
    if missed:
        shortfalls.append("cover points not hit: " + " ".join(missed))

    known = summary.known_issues()
    if not shortfalls:
        print(f"PASS: coverage {figures_text}, every required cover point hit")
        if KNOWN_NAME in known:
            print(f"XPASS       coverage (listed as known: {known[KNOWN_NAME]})")
        return 0
    print(f"FAIL: coverage {figures_text}; " + "; ".join(shortfalls))
    if KNOWN_NAME in known:
        print(f"KNOWN-FAIL  coverage ({known[KNOWN_NAME]})")
        return 0
    return 1


if __name__ == "__main__":
    sys.exit(main())
