#!/usr/bin/env python3
"""Set up a work folder for the equivalence proof of one mutant: the package, the
module as it is, a copy with the mutant applied and renamed, the miter and the
sby file."""

import argparse
import shutil
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent
TABLE = HERE.parent / "mutants.tsv"


def table_row(mutant):
    header = None
    for raw in TABLE.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if header is None:
            header = fields
            continue
        row = dict(zip(header, fields))
        if row["id"] == mutant:
            return row
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mutant", help="row of mutants.tsv, such as M10")
    parser.add_argument("work", help="folder to fill")
    args = parser.parse_args()

    row = table_row(args.mutant)
    if row is None:
        print(f"FAIL: {args.mutant} is not in the table")
        return 1
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    hits = [index for index, text in enumerate(lines) if text.rstrip("\n") == row["old"]]
    if len(hits) != 1:
        print(f"FAIL: the line of {args.mutant} is found {len(hits)} times in {row['file']}")
        return 1

    # The mutant copy gets the module name with the mutant's suffix
    module = source.stem
    suffix = args.mutant.lower()
    mutated = list(lines)
    mutated[hits[0]] = row["new"] + "\n"
    renamed = [text.replace(f"module {module}", f"module {module}_{suffix}", 1)
               if text.startswith(f"module {module}") else text for text in mutated]
    if renamed == mutated:
        print(f"FAIL: no module line for {module} in {row['file']}")
        return 1

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    shutil.copy2(ROOT / "rtl" / "jsh_pkg.sv", work)
    shutil.copy2(source, work)
    (work / f"{module}_{suffix}.sv").write_text("".join(renamed))
    for name in (f"{suffix}_miter.sv", f"{suffix}.sby"):
        shutil.copy2(HERE / name, work)
    return 0


if __name__ == "__main__":
    sys.exit(main())
