#!/usr/bin/env python3
import argparse
import hashlib
import heapq
import itertools
import os
import random
import re
import shutil
import subprocess
import sys
import threading
import time

TABLE = "dv/mutants/table.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
PROOFS = "dv/mutants/proofs.tsv"
KNOWN = "dv/known_issues.txt"
RESULTS = "build/mutants/results.tsv"
WORK = "build/mutants"
MAX_WAIVERS = 2
HEADER = (
    "# Deliberate test bugs. Each row is applied to a copy of the tree under "
    "build/mutants/, never to the design itself.\n"
    "id\tunit\tfile\tline\toperator\told\tnew\ttest\n"
)
COLUMNS = ["id", "unit", "file", "line", "operator", "old", "new", "test"]

# LINE CLASSES
DECLARATION = re.compile(
    r"^\s*(module|endmodule|input|output|inout|wire|reg|integer|genvar|parameter|"
    r"localparam|function|endfunction|task|endtask|generate|endgenerate|"
    r"`|always|initial|default\s*:?\s*$|end\b|begin\b|else\s*(begin)?\s*$|\)|\(|case|endcase)"
)
CONTROL_NAME = re.compile(
    r"(state|cnt|count|ptr|pointer|addr|en\b|_en_|enable|valid|vld|req|ack|busy|"
    r"lock|arm|run|pend|start|stop|done|sel|phase|strobe|pulse|ready|full|empty|"
    r"toggle|tgl|flag|sticky|err|error|last|first|timer|timeout|step|retry|miss)",
    re.IGNORECASE,
)
ASSIGN = re.compile(r"^(\s*)(assign\s+)?([A-Za-z_][\w.\[\]:+\- ]*?)\s*(<=|=)(?!=)\s*(.*)$")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def expression_span(line):
    """Return (start, end) of the part of a line that holds an expression."""
    code = strip_comment(line)
    match = CONDITION.match(code)
    if match:
        start = match.end() - 1
        depth = 0
        for index in range(start, len(code)):
            if code[index] == "(":
                depth += 1
            elif code[index] == ")":
                depth -= 1
                if depth == 0:
                    return start + 1, index
        return None
    match = ASSIGN.match(code)
    if match and code.rstrip().endswith(";"):
        return match.start(5), len(code.rstrip()) - 1
    return None


def outside_brackets(text, start, end):
    """Positions in text[start:end] that are not inside [] or quotes."""
    depth = 0
    positions = []
    for index in range(start, end):
        char = text[index]
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        elif depth == 0:
            positions.append(index)
    return set(positions)


def operand_end(text, index, end):
    """End of the simple operand that starts at index, or None."""
    while index < end and text[index] == " ":
        index += 1
    if index < end and text[index] in "~!":
        index += 1
    if index < end and text[index] == "(":
        depth = 0
        for pos in range(index, end):
            if text[pos] == "(":
                depth += 1
            elif text[pos] == ")":
                depth -= 1
                if depth == 0:
                    return pos + 1
        return None
    match = re.compile(r"[A-Za-z_][\w]*(\s*\[[^\]]*\])*").match(text, index, end)
    if match and match.end() > index:
        return match.end()
    return None


def faults(line):
    """Every (operator, new line) that the fixed operator list allows."""
    span = expression_span(line)
    if span is None:
        return []
    start, end = span
    free = outside_brackets(line, start, end)
    found = []

    def replace(pos, length, text):
        return line[:pos] + text + line[pos + length:]

    # Conditions on parameters only are elaboration-time choices, not logic.
    names = re.findall(r"[A-Za-z_]\w*", line[start:end])
    if names and all(name.isupper() or name[0].isdigit() for name in names):
        return []

    if CONDITION.match(line):
        found.append(("invert-condition",
                      line[:start] + "!(" + line[start:end] + ")" + line[end:]))

    for match in re.finditer(r"==|!=", line[start:end]):
        pos = start + match.start()
        if pos in free and line[pos + 2:pos + 3] != "=":
            found.append(("eq-ne", replace(pos, 2, "!=" if match.group() == "==" else "==")))

    for match in re.finditer(r"(?<![<>=!])(<=|<|>=|>)(?![<>=])", line[start:end]):
        pos = start + match.start()
        if pos in free:
            swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group()]
            found.append(("lt-le", replace(pos, len(match.group()), swap)))

    for match in re.finditer(r"(?<=[\w)\]] )([+-])(?= [\w(])", line[start:end]):
        pos = start + match.start()
        left = re.findall(r"\w+", line[start:pos])[-1:]
        right = re.findall(r"\w+", line[pos:end])[:1]
        if left and right and left[0].isupper() and right[0].isupper():
            continue
        if pos in free:
            found.append(("add-sub", replace(pos, 1, "-" if match.group() == "+" else "+")))

    for match in re.finditer(r"&&|\|\||(?<![&|~^])[&|](?![&|])", line[start:end]):
        pos = start + match.start()
        if pos not in free:
            continue
        swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group()]
        found.append(("and-or", replace(pos, len(match.group()), swap)))
        # Drop the right-hand term of a binary AND or OR.
        before = line[start:pos].rstrip()
        if before and (before[-1].isalnum() or before[-1] in "_)]"):
            term_end = operand_end(line, pos + len(match.group()), end)
            if term_end is not None:
                cut_start = len(line[:pos].rstrip())
                found.append(("drop-term", line[:cut_start] + line[term_end:]))

    for match in re.finditer(r"(\d+)'([dh])([0-9a-fA-F_]+)", line[start:end]):
        pos = start + match.start()
        if pos not in free:
            continue
        width = int(match.group(1))
        value = int(match.group(3).replace("_", ""), 10 if match.group(2) == "d" else 16)
        new_value = value + 1 if value + 1 < (1 << width) else value - 1
        if new_value < 0:
            continue
        digits = str(new_value) if match.group(2) == "d" else format(new_value, "x")
        text = "%d'%s%s" % (width, match.group(2), digits)
        found.append(("const-off-by-one", replace(pos, len(match.group()), text)))

    for match in re.finditer(r"1'b([01])", line[start:end]):
        pos = start + match.start()
        if pos in free:
            found.append(("stuck-bit", replace(pos, 4, "1'b" + ("1" if match.group(1) == "0" else "0"))))

    for match in re.finditer(r"(?<![\w.])([A-Za-z_]\w*)\[([^\]:+]+)\](?![\w.\[])", line[start:end]):
        pos = start + match.start()
        if pos in free:
            stuck = random.Random(line + str(pos)).choice(["1'b0", "1'b1"])
            found.append(("stuck-bit", replace(pos, len(match.group()), stuck)))

    return [(op, new) for op, new in found if new != line]


def classify(line):
    """control or datapath, from what the line assigns or tests."""
    code = strip_comment(line)
    if CONDITION.match(code):
        return "control"
    match = ASSIGN.match(code)
    if match and CONTROL_NAME.search(match.group(3)):
        return "control"
    if match and re.search(r"==|!=|&&|\|\||(?<![<])[<>](?!=)", match.group(5)):
        return "control"
    return "datapath"


def eligible_lines(path):
    lines = []
    in_block_comment = False
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            text = text.rstrip("\n")
            stripped = text.strip()
            if in_block_comment:
                if "*/" in stripped:
                    in_block_comment = False
                continue
            if stripped.startswith("/*"):
                in_block_comment = "*/" not in stripped
                continue
            if not stripped or stripped.startswith("//") or "\t" in text:
                continue
            if DECLARATION.match(stripped) and not CONDITION.match(stripped):
                continue
            if faults(text):
                lines.append((number, text))
    return lines


def added_lines(path, since):
    """Line numbers of a file that are new or changed after revision since."""
    run = subprocess.run(["git", "diff", "-U0", since, "--", path],
                         capture_output=True, text=True, check=True)
    if not run.stdout and subprocess.run(["git", "cat-file", "-e", "%s:%s" % (since, path)],
                                         capture_output=True).returncode != 0:
        with open(path) as handle:
            return set(range(1, len(handle.read().splitlines()) + 1))
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", run.stdout, re.MULTILINE):
        first = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(first, first + count))
    return numbers


def seeded_stream(seed, path):
    """A fixed byte stream for shuf --random-source, derived from the seed."""
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(("%s:%d" % (seed, block)).encode()).digest())


def shuf(items, count, source):
    if count <= 0 or not items:
        return []
    text = "".join(item + "\n" for item in items)
    run = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                         input=text, capture_output=True, text=True, check=True)
    return run.stdout.splitlines()


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for text in handle:
            if text.startswith("#") or text.startswith("id\t") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if len(fields) != len(COLUMNS):
                raise SystemExit("mutants: unparsed table row: " + text.rstrip())
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def draw(args):
    table = args.table
    os.makedirs(os.path.dirname(table), exist_ok=True)
    if not os.path.exists(table):
        with open(table, "w") as handle:
            handle.write(HEADER)
    rows = read_table(table)
    taken = {(row["file"], row["line"]) for row in rows}

    pools = {"control": [], "datapath": []}
    for path in sorted(args.files):
        new = added_lines(path, args.since) if args.since else None
        for number, text in eligible_lines(path):
            if new is not None and number not in new:
                continue
            if (path, str(number)) not in taken:
                pools[classify(text)].append("%s:%d" % (path, number))

    os.makedirs(WORK, exist_ok=True)
    source = os.path.join(WORK, "random-%s.bin" % args.seed)
    seeded_stream(args.seed, source)
    control_count = (args.count + 1) // 2
    picks = shuf(pools["control"], control_count, source)
    picks += shuf(pools["datapath"], args.count - len(picks), source)
    if len(picks) < args.count:
        print("mutants: only %d eligible lines for %d mutants" % (len(picks), args.count))
        return 1

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    rng = random.Random(args.seed)
    new_rows = []
    for pick in picks:
        path, number = pick.rsplit(":", 1)
        with open(path) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        operator, new = rng.choice(faults(text))
        new_rows.append([
            "M%03d" % next_id, args.unit, path, number, operator,
            text.strip(), new.strip(), args.test,
        ])
        next_id += 1
    with open(table, "a") as handle:
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
            print("\t".join(row))
    return 0


def tree_files():
    run = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"],
                         capture_output=True, text=True, check=True)
    return [path for path in run.stdout.splitlines() if os.path.isfile(path)]


def make_has_target(copy, target):
    run = subprocess.run(["make", "-n", target], cwd=copy,
                         stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    return run.returncode == 0


def run_one(row, files, timeout, jobs, built):
    # The copy is deleted once its mutant is decided, to keep the run's disk
    # use to the copies in flight; its log is kept as build/mutants/<id>.log.
    copy = os.path.join(WORK, row["id"])
    try:
        return run_copy(row, files, timeout, jobs, copy, built)
    finally:
        built(0.0)
        log_path = os.path.join(copy, "mutant.log")
        if os.path.exists(log_path):
            shutil.move(log_path, os.path.join(WORK, row["id"] + ".log"))
        shutil.rmtree(copy, ignore_errors=True)


def run_copy(row, files, timeout, jobs, copy, built):
    shutil.rmtree(copy, ignore_errors=True)
    for path in files:
        target = os.path.join(copy, path)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(path, target)

    # APPLY
    path = os.path.join(copy, row["file"])
    if not os.path.exists(path):
        return "line-gone", 0.0, "file missing"
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line-gone", 0.0, "old text not on line %s" % row["line"]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))

    # BUILD, THEN TEST
    log_path = os.path.join(copy, "mutant.log")
    started = time.time()
    # Lint warnings are not fatal in a mutant copy, so that a fault that also
    # draws a width warning is still tested rather than lost as no-build.
    make = ["make", "-j%d" % jobs, "VLT_JOBS=%d" % jobs, "VLT_MUTANT_FLAGS=-Wno-fatal"]
    with open(log_path, "w") as log:
        try:
            if make_has_target(copy, row["test"] + "-build"):
                build = subprocess.run(make + [row["test"] + "-build"], cwd=copy, stdout=log,
                                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                       timeout=timeout)
                log.write("mutants: build took %.0f s\n" % (time.time() - started))
                built(time.time() - started)
                if build.returncode != 0:
                    return "no-build", time.time() - started, "build failed"
            tested = time.time()
            log.flush()
            test = subprocess.run(make + [row["test"]], cwd=copy, stdout=log,
                                  stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                  timeout=max(1, timeout - (time.time() - started)))
            log.write("mutants: test took %.0f s\n" % (time.time() - tested))
        except subprocess.TimeoutExpired:
            return "timeout", time.time() - started, "wall-clock limit %d s" % timeout
    elapsed = time.time() - started
    if test.returncode == 0:
        return "survived", elapsed, ""
    with open(log_path, errors="replace") as handle:
        text = handle.read()
    fail_lines = [l for l in text.splitlines() if l.startswith("FAIL:")]
    if fail_lines:
        return "killed", elapsed, fail_lines[-1]
    if re.search(r"%Error.*(Assertion failed|\$stop)|%Fatal|Assertion failed", text):
        return "killed", elapsed, "assertion"
    return "no-build", elapsed, "exit %d without a FAIL line" % test.returncode


def read_known():
    # A survivor listed in the known-issues list is reported, not passed:
    # it stays open until it gets a test or an equivalence proof.
    known = {}
    if os.path.exists(KNOWN):
        with open(KNOWN) as handle:
            for text in handle:
                name, _, reason = text.strip().partition(" ")
                if re.match(r"M\d+$", name) and reason.strip():
                    known[name] = reason.strip()
    return known


def read_waivers():
    waivers = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                mutant, _, reason = text.rstrip("\n").partition("\t")
                if not reason.strip():
                    raise SystemExit("mutants: waiver of %s has no reason" % mutant)
                waivers[mutant] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        raise SystemExit("mutants: %d waivers, at most %d allowed" % (len(waivers), MAX_WAIVERS))
    return waivers


def read_proofs():
    # A survivor with an equivalence proof is accepted only when its proof
    # target passes in this run.
    proofs = {}
    if os.path.exists(PROOFS):
        with open(PROOFS) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                fields = text.rstrip("\n").split("\t")
                if len(fields) != 3 or not fields[2].strip():
                    raise SystemExit("mutants: unparsed proof row: " + text.rstrip())
                proofs[fields[0]] = (fields[1], fields[2].strip())
    return proofs


def proof_status(logs, target):
    """Exit code of a proof target from its .rc file, or None while it has none."""
    try:
        with open(os.path.join(logs, target + ".rc")) as handle:
            fields = handle.read().split()
    except OSError:
        return None
    if len(fields) < 2 or not fields[0].isdigit():
        return None
    return int(fields[0])


def run_proof(target, timeout, row_file, logs, formal_done, deadline):
    # In make ci the proof runs in the make formal beside this run, so its
    # exit code is awaited instead of running the proof a second time. The
    # proof is run here only if make formal ended without running it, and a
    # make formal that outlives its own time limit leaves the survivor open.
    if formal_done:
        while True:
            ended = os.path.exists(formal_done)
            status = proof_status(logs, target)
            if status is not None:
                return status == 0
            if ended:
                break
            if time.time() > deadline:
                return False
            time.sleep(5)
    else:
        # A pass of the same target in an earlier make formal of this tree is reused.
        path = os.path.join(logs, target + ".rc")
        if (proof_status(logs, target) == 0
                and os.path.getmtime(path) > os.path.getmtime(row_file)):
            return True
    try:
        result = subprocess.run(["make", target], capture_output=True, text=True,
                                timeout=timeout, stdin=subprocess.DEVNULL)
    except subprocess.TimeoutExpired:
        return False
    return result.returncode == 0


def expected_seconds(rows, logs):
    """Expected run time of each row, from an earlier run of the row or its test."""
    earlier = {}
    if os.path.exists(RESULTS):
        with open(RESULTS) as handle:
            for text in handle:
                fields = text.rstrip("\n").split("\t")
                if len(fields) >= 5 and re.match(r"^\d+$", fields[4]):
                    earlier[fields[0]] = int(fields[4])
    expected = {}
    for row in rows:
        if row["id"] in earlier:
            expected[row["id"]] = earlier[row["id"]]
            continue
        path = os.path.join(logs, row["test"] + ".rc")
        fields = []
        if os.path.exists(path):
            with open(path) as handle:
                fields = handle.read().split()
        # A row without a figure is taken as the longest, so it is not left to the end.
        expected[row["id"]] = int(fields[1]) if len(fields) >= 2 and fields[1].isdigit() else None
    return expected


def schedule(rows, expected, workers, work):
    """Calls work(row, built) for every row on the given number of threads.

    The longest expected row that is ready starts first, and a row without a
    figure counts as the longest. The other rows of a test become ready only
    when the first row of that test has built, so that they take its
    unchanged files from the compiler cache instead of compiling them beside
    it. Their figure then grows by the time of that build.
    """
    condition = threading.Condition()
    ready = []
    held = {}
    running = [0]
    sequence = itertools.count()

    def push(row, seconds):
        key = float("inf") if seconds is None else seconds
        heapq.heappush(ready, (-key, next(sequence), row))

    for row in rows:
        if row["test"] in held:
            held[row["test"]].append(row)
        else:
            held[row["test"]] = []
            push(row, expected[row["id"]])

    def worker():
        while True:
            with condition:
                while not ready and (held or running[0]):
                    condition.wait()
                if not ready:
                    condition.notify_all()
                    return
                row = heapq.heappop(ready)[2]
                running[0] += 1
            released = [False]

            def built(seconds, row=row, released=released):
                with condition:
                    if released[0]:
                        return
                    released[0] = True
                    for other in held.pop(row["test"], []):
                        figure = expected[other["id"]]
                        push(other, seconds + (figure or 0))
                    condition.notify_all()

            try:
                work(row, built)
            finally:
                built(0.0)
                with condition:
                    running[0] -= 1
                    condition.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(workers)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()


def run(args):
    if not os.path.exists(args.table):
        print("mutants: FAIL %s does not exist" % args.table)
        return 1
    rows = read_table(args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("mutants: no mutants drawn yet in %s" % args.table)
        return 0
    waivers = read_waivers()
    proofs = read_proofs()
    known = read_known()
    files = tree_files()
    workers = max(1, (os.cpu_count() or 2) // args.jobs)
    # Run alone, the copies share the compiler cache that make would give them.
    os.environ.setdefault("CCACHE_DIR", os.path.abspath(os.path.join(os.environ.get("BUILD", "build"), "ccache")))
    os.makedirs(WORK, exist_ok=True)
    formal_deadline = time.time() + args.formal_timeout + 60

    results = {}

    def work(row, built):
        try:
            results[row["id"]] = run_one(row, files, args.timeout, args.jobs, built)
        except Exception as error:  # a crash of the runner is no kill
            results[row["id"]] = ("error", 0.0, str(error))

    schedule(rows, expected_seconds(rows, args.logs), workers, work)

    bad = 0
    counts = {}
    with open(RESULTS, "w") as handle:
        handle.write("id\tunit\ttest\tstatus\tseconds\tnote\n")
        for row in rows:
            status, seconds, note = results[row["id"]]
            if status == "survived" and row["id"] in proofs:
                target, reason = proofs[row["id"]]
                if run_proof(target, args.timeout, row["file"], args.logs, args.formal_done,
                             formal_deadline):
                    status, note = "proved", "%s passes: %s" % (target, reason)
                else:
                    note = "proof target %s failed" % target
            if status == "survived" and row["id"] in waivers:
                status, note = "waived", waivers[row["id"]]
            elif status == "survived" and row["id"] in known:
                status, note = "known-survivor", known[row["id"]]
            counts[status] = counts.get(status, 0) + 1
            if status not in ("killed", "proved", "waived", "known-survivor"):
                bad += 1
            handle.write("%s\t%s\t%s\t%s\t%.0f\t%s\n" % (
                row["id"], row["unit"], row["test"], status, seconds, note))
            print("%-10s %s %s %s:%s %s %s" % (status.upper(), row["id"], row["unit"],
                                               row["file"], row["line"], row["operator"], note))
    summary = ", ".join("%d %s" % (counts[key], key) for key in sorted(counts))
    print("mutants: %s%s" % (summary, "" if bad == 0 else " (FAIL)"))
    return 1 if bad else 0


def apply(args):
    # Writes the mutated copy of one row's file, for an equivalence proof.
    rows = [row for row in read_table(args.table) if row["id"] == args.id]
    if not rows:
        print("mutants: FAIL %s is not in %s" % (args.id, args.table))
        return 1
    row = rows[0]
    with open(row["file"]) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        print("mutants: FAIL %s no longer applies to %s:%s" % (row["id"], row["file"], row["line"]))
        return 1
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines))
    return 0


def main():
    parser = argparse.ArgumentParser(description="one-line RTL mutants, drawn and run")
    parser.add_argument("--table", default=TABLE)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--since", help="draw only lines added or changed after this git revision")
    draw_parser.add_argument("files", nargs="+")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--ids", nargs="*")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--jobs", type=int, default=2, help="cores per mutant")
    run_parser.add_argument("--logs", default=os.path.join(os.environ.get("BUILD", "build"), "logs"),
                            help="folder of the .rc files of make test and make formal")
    run_parser.add_argument("--formal-done",
                            help="file that a make formal running beside this run writes when it ends")
    run_parser.add_argument("--formal-timeout", type=int, default=1800,
                            help="time limit of that make formal in seconds")
    apply_parser = commands.add_parser("apply")
    apply_parser.add_argument("--id", required=True)
    apply_parser.add_argument("--out", required=True)
    args = parser.parse_args()
    return {"draw": draw, "run": run, "apply": apply}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
