#!/usr/bin/env python3
import os
import re
import sys

LOGS = os.environ.get("SMP_LOGS", "build/logs")
KNOWN_ISSUES = "dv/known_issues.txt"


def known_issues():
    known = {}
    if not os.path.exists(KNOWN_ISSUES):
        return known
    with open(KNOWN_ISSUES) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                target, _, reason = line.partition(" ")
                known[target] = reason.strip()
    return known


def seconds(target):
    """Run time from the .rc file, or None."""
    rc_path = os.path.join(LOGS, target + ".rc")
    if not os.path.exists(rc_path):
        return None
    with open(rc_path) as handle:
        fields = handle.read().split()
    if len(fields) < 2 or not fields[1].isdigit():
        return None
    return int(fields[1])


def result(target):
    """Return (passed, detail) for one target."""
    rc_path = os.path.join(LOGS, target + ".rc")
    log_path = os.path.join(LOGS, target + ".log")
    if not os.path.exists(rc_path):
        return False, "not run"
    with open(rc_path) as handle:
        fields = handle.read().split()
    if not fields or not fields[0].isdigit():
        return False, "no exit status"
    status = int(fields[0])
    lines = []
    if os.path.exists(log_path):
        with open(log_path, errors="replace") as handle:
            lines = handle.read().splitlines()
    fails = [l for l in lines if l.startswith("FAIL:")]
    passes = [l for l in lines if l.startswith("PASS:")]
    if status == 124 or status == 137:
        return False, "wall-clock timeout"
    if status != 0:
        if fails:
            return False, fails[-1][5:].strip()
        errors = [l for l in lines if re.match(r"^(%Error|%Fatal|ERROR|Error|make: \*\*\*)", l)]
        return False, "exit %d%s" % (status, (": " + errors[0][:120]) if errors else "")
    if fails:
        return False, fails[-1][5:].strip()
    if not passes:
        return False, "exit 0 without a PASS line"
    return True, ""


def main():
    label = sys.argv[1]
    targets = sys.argv[2:]
    known = known_issues()
    counts = {"passed": 0, "failed": 0, "known": 0}
    if not targets:
        print("%s: FAIL no targets registered" % label)
        print("%s: 0 passed, 0 failed" % label)
        return 1
    slowest = []
    for target in targets:
        passed, detail = result(target)
        log = os.path.join(LOGS, target + ".log")
        took = seconds(target)
        if took is not None:
            slowest.append((took, target))
        if target in known:
            if passed:
                counts["passed"] += 1
                print("XPASS       %s (listed as known: %s)" % (target, known[target]))
            else:
                counts["known"] += 1
                print("KNOWN-FAIL  %s %s (%s)" % (target, detail, known[target]))
        elif passed:
            counts["passed"] += 1
            print("PASS        %s" % target)
        else:
            counts["failed"] += 1
            print("FAIL        %s %s (log %s)" % (target, detail, log))
    # Wall-clock seconds of each target's make, build included unless an
    # earlier step built it.
    slowest.sort(reverse=True)
    if slowest:
        print("%s: slowest %s" % (label, ", ".join("%s %d s" % (t, s) for s, t in slowest[:5])))
    line = "%s: %d passed, %d failed" % (label, counts["passed"], counts["failed"])
    if counts["known"]:
        line += ", %d known" % counts["known"]
    print(line)
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
