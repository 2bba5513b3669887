#!/usr/bin/env python3
"""Sum the per-channel lines of meander use-case runs into rates with 95% bounds."""

import re
import sys
from collections import defaultdict

from scipy.stats import beta

LINE = re.compile(r"^uc4: seed (\d+) ch \d+ gen \d+ cn0 ([\d.]+) sync_ms (-?\d+) tracked_ms (\d+) "
                  r"phase \d+ strings_expected (\d+) found (\d+) locked (\d+) false (\d+) "
                  r"missed (\d+) symbols (\d+) symbol_errors (\d+)"
                  r"(?:.* returns (\d+) false_returns (\d+))?")


def upper(failures, trials):
    """One-sided 95% Clopper-Pearson upper bound."""
    if trials == 0:
        return float("nan")
    if failures >= trials:
        return 1.0
    return float(beta.ppf(0.95, failures + 1, trials - failures))


def main():
    rows = defaultdict(lambda: defaultdict(int))
    sync = defaultdict(list)
    seeds = set()
    passed = failed = 0
    for path in sys.argv[1:]:
        with open(path, encoding="ascii", errors="replace") as log:
            lines = log.readlines()
        if any(line.startswith("PASS ") for line in lines) and \
                not any(line.startswith("FAIL") for line in lines):
            passed += 1
        else:
            failed += 1
            print(f"failed or incomplete run: {path}")
        for line in lines:
            match = LINE.match(line)
            if not match:
                continue
            seed, cn0, sync_ms, tracked, expected, found, locked, false, missed, symbols, \
                errors, returns, false_returns = match.groups()
            row = rows[float(cn0)]
            seeds.add(int(seed))
            row["runs"] += 1
            row["tracked_ms"] += int(tracked)
            row["expected"] += int(expected)
            row["found"] += int(found)
            row["locked"] += int(locked)
            row["false"] += int(false)
            row["missed"] += int(missed)
            row["symbols"] += int(symbols)
            row["symbol_errors"] += int(errors)
            row["returns"] += int(returns or 0)
            row["false_returns"] += int(false_returns or 0)
            if int(sync_ms) >= 0:
                sync[float(cn0)].append(int(sync_ms))
            else:
                row["no_sync"] += 1
    if not rows:
        print("FAIL: no per-channel lines found")
        sys.exit(1)

    print(f"{len(seeds)} seeds, {passed} runs passed, {failed} failed")
    print("C/N0  runs  sync ms      strings  found  missed  miss <=  false  strings tracked  "
          "false per string <=  symbol errors in lock  returns (false)")
    for cn0 in sorted(rows):
        row = rows[cn0]
        strings_tracked = row["tracked_ms"] // 2000
        times = sorted(sync[cn0])
        span = f"{times[0]}-{times[-1]}" if times else "none"
        print(f"{cn0:4.0f}  {row['runs']:4d}  {span:11s}  {row['expected']:7d}  {row['found']:5d}  "
              f"{row['missed']:6d}  {upper(row['missed'], row['expected']):7.4f}  "
              f"{row['false']:5d}  {strings_tracked:15d}  "
              f"{upper(row['false'], strings_tracked):19.4f}  "
              f"{row['symbol_errors']}/{row['symbols']:<21}  "
              f"{row['returns']} ({row['false_returns']})")
    if failed or any(row["no_sync"] or row["false"] or row["missed"] or row["false_returns"]
                     for row in rows.values()):
        print("FAIL: a run failed, missed a string epoch, found a false one or left a true phase")
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
