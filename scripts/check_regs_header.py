#!/usr/bin/env python3
"""Compare the C register header with the register constants of nbk_defs.vh.

Usage: check_regs_header.py DEFS HEADER WORKDIR

Register constants are the localparams in sections of the include file whose
heading mentions a register, is "Command" or starts with "Delta-coded
stamps". The header must define each of them with the same value, as
compiled by cc. It may also define NAME_MASK for a field NAME_HI/NAME_LO or
a single bit NAME, and function-like macros.
"""

import os
import re
import subprocess
import sys

SECTION = re.compile(r"^// (.*[Rr]egister.*|Command|Delta-coded stamps.*)$")
HEADING = re.compile(r"^// ")
LOCALPARAM = re.compile(
    r"^localparam\s+(?:integer|\[(\d+):0\])\s+(NBK_\w+)\s*=\s*"
    r"(?:(\d+)'([hdb])([0-9A-Fa-f_]+)|(\d+))\s*;\s*(?://.*)?$")
DEFINE = re.compile(r"^#define\s+(NBK_\w+)\s")


def parse_defs(path, errors):
    values = {}
    in_section = False
    for number, line in enumerate(open(path, encoding="utf-8"), 1):
        line = line.strip()
        if HEADING.match(line):
            in_section = bool(SECTION.match(line))
            continue
        if not in_section or not line.startswith("localparam"):
            continue
        match = LOCALPARAM.match(line)
        if not match:
            errors.append(f"{path}:{number}: cannot parse: {line}")
            continue
        _, name, width, base, digits, decimal = match.groups()
        if decimal is not None:
            value = int(decimal)
        else:
            value = int(digits.replace("_", ""), {"h": 16, "d": 10, "b": 2}[base])
            if value >= 1 << int(width):
                errors.append(f"{path}:{number}: {name} does not fit in {width} bits")
        values[name] = value
    return values


def expected_mask(name, values):
    base = name[: -len("_MASK")]
    if base + "_HI" in values and base + "_LO" in values:
        high, low = values[base + "_HI"], values[base + "_LO"]
        return ((1 << (high - low + 1)) - 1) << low
    if base in values:
        return 1 << values[base]
    return None


def main():
    defs_path, header_path, workdir = sys.argv[1:4]
    errors = []
    values = parse_defs(defs_path, errors)
    if not values:
        errors.append(f"{defs_path}: no register constants found")

    defined = []
    for line in open(header_path, encoding="utf-8"):
        match = DEFINE.match(line)
        if match:
            defined.append(match.group(1))

    for name in values:
        if name not in defined:
            errors.append(f"{header_path}: {name} missing")

    expected = {}
    for name in defined:
        if name in values:
            expected[name] = values[name]
        elif name.endswith("_MASK") and expected_mask(name, values) is not None:
            expected[name] = expected_mask(name, values)
        elif name != "NBK_REGS_H":
            errors.append(f"{header_path}: {name} has no counterpart in {defs_path}")

    # Values as the C compiler sees them
    os.makedirs(workdir, exist_ok=True)
    source = os.path.join(workdir, "regs_values.c")
    program = os.path.join(workdir, "regs_values")
    with open(source, "w", encoding="utf-8") as out:
        out.write("#include <stdio.h>\n")
        out.write(f'#include "{os.path.abspath(header_path)}"\n')
        out.write("int main(void) {\n")
        for name in expected:
            out.write(f'  printf("%s %llu\\n", "{name}", (unsigned long long)({name}));\n')
        out.write("  return 0;\n}\n")
    compiler = os.environ.get("CC", "cc")
    build = subprocess.run(
        [compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", "-o", program, source],
        capture_output=True, text=True)
    if build.returncode != 0:
        errors.append(f"{compiler} failed on {header_path}:\n{build.stderr}")
    else:
        run = subprocess.run([program], capture_output=True, text=True, check=True)
        for line in run.stdout.splitlines():
            name, value = line.split()
            if int(value) != expected[name]:
                errors.append(f"{name} is {int(value):#x} in {header_path}, "
                              f"{expected[name]:#x} in {defs_path}")

    for error in errors:
        print(f"ERROR: {error}")
    if errors:
        print(f"TEST FAILED: {len(errors)} mismatches")
        return 1
    print(f"TEST PASSED: {len(expected)} constants match")
    return 0


if __name__ == "__main__":
    sys.exit(main())
