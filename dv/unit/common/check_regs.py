#!/usr/bin/env python3
"""Compares include/jsh_regs.h with the register constants of rtl/jsh_pkg.sv."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

PACKAGE = Path("rtl/jsh_pkg.sv")
HEADER = Path("include/jsh_regs.h")

# Constants software sees; widths (ending in _W) are internal
PREFIXES = ("WIN_", "REG_", "IRQ_", "REC_", "CMD_", "OP_", "STOP_", "MODE_", "ENC_", "CH_", "TRK_")
EXTRA = {"JSH_ID_VALUE", "NUM_IRQ"}
FIELD_SUFFIXES = ("_SHIFT", "_MASK")
FIELD_WORDS = ("JSH_IN_STATUS_", "JSH_NCO_BIAS_STATUS_", "JSH_MEAS_CTRL_", "JSH_REC_STATUS_",
               "JSH_TIC_CTRL_", "JSH_NOTCH_STATUS_", "JSH_NOTCH_CTRL_", "JSH_NOTCH_MODE_",
               "JSH_BLANK_CTRL_", "JSH_BLANK_STATUS_", "JSH_BLANK_MEAN_")
MIN_COMPARED = 140


def wanted(name):
    if name.endswith("_W"):
        return False
    return name in EXTRA or name.endswith("_STRIDE") or name.startswith(PREFIXES)


def sv_value(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ValueError(text)


def package_constants():
    source = PACKAGE.read_text()
    source = re.sub(r"//.*", "", source)
    source = re.sub(r"/\*.*?\*/", "", source, flags=re.S)
    values, errors = {}, []
    pattern = re.compile(r"\b(?:localparam\b[^=;]*?\b)?([A-Z][A-Z0-9_]*)\s*=\s*([^,;\n}]+)")
    for match in pattern.finditer(source):
        name = match.group(1)
        if not wanted(name):
            continue
        try:
            value = sv_value(match.group(2))
        except ValueError:
            errors.append(f"package: cannot evaluate {name} = {match.group(2).strip()}")
            continue
        if name in values and values[name] != value:
            errors.append(f"package: {name} defined twice")
        values[name] = value
    return values, errors


def header_constants(work):
    defines = subprocess.run(["gcc", "-dM", "-E", "-x", "c", str(HEADER)], check=True,
                             capture_output=True, text=True).stdout
    names = []
    for line in defines.splitlines():
        match = re.match(r"#define (JSH_[A-Z0-9_]+)(\(?)", line)
        if match and not match.group(2) and match.group(1) != "JSH_REGS_H":
            names.append(match.group(1))
    program = work / "regs_dump.c"
    lines = ['#include <stdio.h>', f'#include "{HEADER.resolve()}"', "int main(void) {"]
    lines += [f'  printf("{name} %llu\\n", (unsigned long long)({name}));' for name in names]
    lines += ["  return 0;", "}"]
    program.write_text("\n".join(lines) + "\n")
    binary = work / "regs_dump"
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Wextra", "-pedantic", "-Werror", "-o", str(binary),
                    str(program)], check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    values = {}
    for line in output.splitlines():
        name, value = line.split()
        values[name] = int(value)
    if len(values) != len(names):
        raise RuntimeError("header dump lost names")
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", type=Path, required=True)
    args = parser.parse_args()
    args.work.mkdir(parents=True, exist_ok=True)

    package, errors = package_constants()
    header = header_constants(args.work)

    compared = 0
    for name, value in sorted(package.items()):
        c_name = name if name.startswith("JSH_") else "JSH_" + name
        if c_name not in header:
            errors.append(f"header lacks {c_name} (package {name} = {value:#x})")
        elif header[c_name] != value:
            errors.append(f"{c_name} is {header[c_name]:#x}, package {name} is {value:#x}")
        else:
            compared += 1

    known = {name if name.startswith("JSH_") else "JSH_" + name for name in package}
    fields = 0
    for c_name in sorted(header):
        if c_name in known:
            continue
        if c_name.endswith(FIELD_SUFFIXES) or c_name.startswith(FIELD_WORDS):
            fields += 1
            continue
        errors.append(f"header has {c_name}, which the package does not define")

    if compared < MIN_COMPARED:
        errors.append(f"only {compared} constants compared, expected at least {MIN_COMPARED}")
    for error in errors:
        print("error:", error)
    print(f"{compared} constants equal in package and header, {fields} field definitions")
    print("PASS" if not errors else f"FAIL: {len(errors)} errors")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main())
