#!/usr/bin/env python3
"""Writes a copy of a macro LEF whose M4 supply rails stop short of the pin columns."""

import re
import sys

# The platform's macros run their M4 supply rails to 0.048 um from the left and
# right edges, inside the end-of-line keep-out of a wire that reaches an M4 pin
# there, so the router leaves spacing faults at every pin. The rails now start
# 0.120 um from each edge, clear of the M4 obstruction's edge at 0.1 um.
RAIL_MARGIN = 0.120


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: macro_lef.py IN.lef OUT.lef")
    text = open(sys.argv[1]).read()
    size = re.search(r"^\s*SIZE\s+([0-9.]+)\s+BY\s+([0-9.]+)", text, re.MULTILINE)
    if not size:
        sys.exit(f"macro_lef: no SIZE in {sys.argv[1]}")
    width = float(size.group(1))

    out = []
    supply = False
    layer = None
    changed = 0
    for line in text.splitlines(keepends=True):
        pin = re.match(r"^\s*PIN\s+(\S+)", line)
        if pin:
            supply = False
        if re.match(r"^\s*USE\s+(POWER|GROUND)\s*;", line):
            supply = True
        found = re.match(r"^\s*LAYER\s+(\S+)\s*;", line)
        if found:
            layer = found.group(1)
        rect = re.match(r"^(\s*RECT\s+)([0-9.]+)\s+([0-9.]+)\s+([0-9.]+)\s+([0-9.]+)(\s*;.*)$", line, re.DOTALL)
        if supply and layer == "M4" and rect:
            x1, y1, x2, y2 = (float(rect.group(index)) for index in range(2, 6))
            x1 = max(x1, RAIL_MARGIN)
            x2 = min(x2, width - RAIL_MARGIN)
            if x2 <= x1:
                sys.exit(f"macro_lef: a rail of {sys.argv[1]} would vanish")
            line = f"{rect.group(1)}{x1:.3f} {y1:.3f} {x2:.3f} {y2:.3f}{rect.group(6)}"
            changed += 1
        if re.match(r"^\s*END\s+(VDD|VSS)\b", line) or re.match(r"^\s*OBS\b", line):
            supply = False
        out.append(line)

    if changed == 0:
        sys.exit(f"macro_lef: no M4 supply rail found in {sys.argv[1]}")
    open(sys.argv[2], "w").write("".join(out))


if __name__ == "__main__":
    main()
