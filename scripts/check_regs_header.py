#!/usr/bin/env python3
import os
import re
import subprocess
import sys

NAME = "test-regs-header"


def fail(reason):
    print("FAIL: %s %s" % (NAME, reason))
    sys.exit(1)


def verilog_value(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdbo])([0-9a-fA-F]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2)]
        return int(match.group(3), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def read_regmap(path):
    params = {}
    pattern = re.compile(r"^\s*localparam\s+(integer|\[\s*\d+\s*:\s*0\s*\])\s+(\w+)\s*=\s*([^;]+);")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            code = line.split("//", 1)[0]
            if not code.strip():
                continue
            match = pattern.match(code)
            if not match:
                fail("%s:%d: line not understood: %s" % (path, number, line.strip()))
            value = verilog_value(match.group(3))
            if value is None:
                fail("%s:%d: value not understood: %s" % (path, number, match.group(3)))
            params[match.group(2)] = (match.group(1) == "integer", value)
    return params


# The macros are evaluated by the C compiler, so the header must compile.
def read_header(path, workdir):
    names = []
    with open(path) as handle:
        for line in handle:
            match = re.match(r"^\s*#\s*define\s+(SMP_\w+)(\(?)", line)
            if match and not match.group(2) and match.group(1) != "SMP_REGS_H":
                names.append(match.group(1))
    if not names:
        fail("no register macros in %s" % path)
    os.makedirs(workdir, exist_ok=True)
    source = os.path.join(workdir, "header_values.c")
    binary = os.path.join(workdir, "header_values")
    with open(source, "w") as handle:
        handle.write('#include <stdio.h>\n#include "%s"\n' % os.path.abspath(path))
        handle.write("int main(void) {\n")
        for name in names:
            handle.write('  printf("%s %%llu\\n", (unsigned long long)(%s));\n' % (name, name))
        handle.write("  return 0;\n}\n")
    compiler = os.environ.get("CC", "cc")
    command = [compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", "-o", binary, source]
    try:
        result = subprocess.run(command, capture_output=True, text=True)
    except FileNotFoundError:
        fail("C compiler %s not found" % compiler)
    if result.returncode != 0:
        fail("header does not compile:\n" + result.stderr)
    result = subprocess.run([binary], capture_output=True, text=True)
    if result.returncode != 0:
        fail("header value program failed")
    values = {}
    for line in result.stdout.splitlines():
        name, value = line.split()
        values[name] = int(value)
    return values


def main():
    if len(sys.argv) != 4:
        fail("usage: check_regs_header.py REGMAP_VH HEADER WORKDIR")
    regmap, header, workdir = sys.argv[1:]
    params = read_regmap(regmap)
    values = read_header(header, workdir)
    problems = []

    def expect(name, value, source):
        if name not in values:
            problems.append("%s missing (from %s)" % (name, source))
        elif values[name] != value:
            problems.append("%s is 0x%x, %s gives 0x%x" % (name, values[name], source, value))

    # Sized constants (addresses, values) and widths keep their name. A field
    # position NAME_LSB becomes NAME_SHIFT, and a single-bit position NAME
    # becomes NAME_SHIFT with a NAME_MASK that covers it.
    for name, (is_integer, value) in sorted(params.items()):
        if not is_integer or name.endswith("_W"):
            expect(name, value, name)
        elif name.endswith("_LSB"):
            expect(name[:-4] + "_SHIFT", value, name)
        else:
            expect(name + "_SHIFT", value, name)
            mask = values.get(name + "_MASK")
            if mask is None or not (mask >> value) & 1:
                problems.append("%s_MASK does not cover bit %d of %s" % (name, value, name))

    for name, shift in sorted(values.items()):
        if not name.endswith("_SHIFT"):
            continue
        mask_name = name[:-6] + "_MASK"
        if mask_name not in values:
            problems.append("%s has no %s" % (name, mask_name))
            continue
        field = values[mask_name] >> shift
        if values[mask_name] != field << shift or field == 0 or field & (field + 1):
            problems.append("%s is not a contiguous field at bit %d" % (mask_name, shift))

    for name in sorted(values):
        if name.startswith("SMP_REG_") and name not in params:
            problems.append("%s is not in %s" % (name, regmap))

    if problems:
        for problem in problems:
            print(problem)
        fail("%d differences between %s and %s" % (len(problems), header, regmap))
    print("%d constants of %s found in %s, %d macros evaluated" % (len(params), regmap, header, len(values)))
    print("PASS: %s" % NAME)


if __name__ == "__main__":
    main()
