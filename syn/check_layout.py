#!/usr/bin/env python3
"""Checks the reports of one routed unit and prints its sign-off figures."""

import re
import sys
from pathlib import Path

REQUIRED = ["setup_slack WC", "setup_slack BC", "hold_slack WC", "hold_slack BC",
            "routed_nets", "unrouted_nets", "cells", "macros", "die_um", "cell_area_um2"]


def check_crossings(path, failures):
    """Every path between the clocks must be timed by a maximum delay and meet it,
    and a marker port must be timed against the ADC clock."""
    if not path.is_file():
        failures.append(f"no crossing report {path.name}")
        return {}
    worst = {}
    sections = []
    for line in path.read_text().splitlines():
        words = line.split()
        if words[:1] in (["crossing"], ["port"]):
            sections.append({"head": words, "groups": [], "slacks": [], "clocks": []})
            continue
        if not sections:
            continue
        section = sections[-1]
        group = re.match(r"^(\S+) group (.+)$", line)
        if group:
            section["groups"].append(group.group(2))
        ending = re.search(r"(-?[0-9.]+) \((MET|VIOLATED)\)$", line)
        if ending:
            section["slacks"].append(float(ending.group(1)))
        total = re.match(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)$", line)
        if total:
            section["slacks"].append(float(total.group(1)))
        clocked = re.search(r"\((?:input|output) port clocked by (\S+)\)", line)
        if clocked:
            section["clocks"].append(clocked.group(1))
    directions = set()
    ports = 0
    for section in sections:
        head = " ".join(section["head"])
        if not section["slacks"]:
            failures.append(f"no timed path in {head}")
            continue
        if min(section["slacks"]) < 0:
            failures.append(f"{head}: slack {min(section['slacks'])} ps")
        if section["head"][0] == "crossing":
            corner = section["head"][1]
            directions.add(tuple(section["head"][1:]))
            others = [group for group in section["groups"] if group != "path delay"]
            if others or not section["groups"]:
                failures.append(f"{head}: paths outside a maximum delay ({', '.join(others) or 'no group'})")
            worst[corner] = min(worst.get(corner, min(section["slacks"])), min(section["slacks"]))
        else:
            ports += 1
            if section["clocks"] != ["adc_clk"]:
                failures.append(f"{head}: port delay on {', '.join(section['clocks']) or 'no clock'}, not adc_clk")
    if len(directions) < 4:
        failures.append(f"the crossing report covers {len(directions)} of 4 corners and directions")
    if ports == 0:
        failures.append("the crossing report has no marker port")
    return worst


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: check_layout.py REPORTS_FOLDER")
    reports = Path(sys.argv[1])
    failures = []

    figures = {}
    signoff = reports / "signoff.txt"
    if not signoff.is_file():
        sys.exit(f"check_layout: FAIL, no {signoff}")
    for line in signoff.read_text().splitlines():
        words = line.split()
        if len(words) < 2:
            failures.append(f"unparsed line in signoff.txt: {line!r}")
            continue
        key = " ".join(words[:2]) if words[0] in ("setup_slack", "hold_slack", "clock") else words[0]
        figures[key] = words[2:] if key.count(" ") else words[1:]

    for key in REQUIRED:
        if key not in figures:
            failures.append(f"signoff.txt has no {key}")
    if not any(key.startswith("clock ") for key in figures):
        failures.append("signoff.txt lists no clock")

    def number(key):
        try:
            return float(figures[key][0])
        except (KeyError, IndexError, ValueError):
            failures.append(f"no number for {key}")
            return None

    for key in ("setup_slack WC", "setup_slack BC", "hold_slack WC", "hold_slack BC"):
        slack = number(key)
        if slack is not None and slack < 0:
            failures.append(f"{key} is {slack} ps")
    unrouted = number("unrouted_nets")
    if unrouted is not None and unrouted > 0:
        failures.append(f"{unrouted:.0f} nets are not routed")
    routed = number("routed_nets")
    if routed is not None and routed == 0:
        failures.append("no net is routed")

    # The router's own DRC report lists one violation per entry
    drc = reports / "5_route_drc.rpt"
    if not drc.is_file():
        failures.append(f"no router DRC report {drc.name}")
        violations = None
    else:
        violations = len(re.findall(r"^\s*violation type", drc.read_text(), re.MULTILINE))
        if violations:
            failures.append(f"{violations} DRC violations after routing")

    crossing_slack = {}
    if any(key.startswith("clock ") and key != "clock core_clk" for key in figures):
        crossing_slack = check_crossings(reports / "crossings.txt", failures)

    unit = reports.name if reports.name != "base" else reports.parent.name
    print(f"{unit}: cells {figures.get('cells', ['?'])[0]}, macros {figures.get('macros', ['?'])[0]}, "
          f"die {' x '.join(figures.get('die_um', ['?']))} um, cell area {figures.get('cell_area_um2', ['?'])[0]} um2")
    print(f"{unit}: setup slack WC {figures.get('setup_slack WC', ['?'])[0]} ps, "
          f"BC {figures.get('setup_slack BC', ['?'])[0]} ps, hold slack WC "
          f"{figures.get('hold_slack WC', ['?'])[0]} ps, BC {figures.get('hold_slack BC', ['?'])[0]} ps")
    print(f"{unit}: routed nets {figures.get('routed_nets', ['?'])[0]}, unrouted "
          f"{figures.get('unrouted_nets', ['?'])[0]}, DRC violations {violations}")
    for corner, slack in sorted(crossing_slack.items()):
        print(f"{unit}: clock crossings at {corner}, worst max-delay slack {slack} ps")
    for failure in failures:
        print(f"{unit}: FAIL, {failure}")
    if failures:
        sys.exit(1)
    print(f"{unit}: PASS")


if __name__ == "__main__":
    main()
