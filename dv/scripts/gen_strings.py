#!/usr/bin/env python3
"""Write the string truth of the meander use-case testbench for one seed."""

import argparse
import sys

import numpy as np

from gen_scenario import CODE_CHIPS, MARK_SYMBOLS, STRING_MS, SYMBOL_MS, TIME_MARK

STRING_SYMBOLS = STRING_MS // SYMBOL_MS
DATA_BITS = (STRING_SYMBOLS - MARK_SYMBOLS) // 2
BAD_MARK_FLIPS = 6


def string_symbols(rng, alternate, flip_mark, bad_mark):
    """One string in transmission order: data bits as (bit, not bit), then the mark."""
    if alternate:
        bits = np.arange(DATA_BITS) % 2
    else:
        bits = rng.integers(0, 2, DATA_BITS)
    data = np.stack([bits, 1 - bits], axis=1).reshape(-1)
    mark = np.array([int(c) for c in TIME_MARK])
    if flip_mark:
        mark[rng.integers(0, MARK_SYMBOLS)] ^= 1
    if bad_mark:
        mark[rng.choice(MARK_SYMBOLS, BAD_MARK_FLIPS, replace=False)] ^= 1
    return np.concatenate([data, mark])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--cn0", type=float, nargs="+", default=[25, 30, 35, 40, 45])
    parser.add_argument("--duration-ms", type=int, default=10000)
    parser.add_argument("--alternate", action="store_true",
                        help="alternating data, so every bit edge is a transition on a meander edge")
    parser.add_argument("--flip-mark", action="store_true",
                        help="flip one symbol of every time mark")
    parser.add_argument("--bad-marks", type=int, nargs="*", default=[],
                        help="strings, counted from the first one the run sees, whose mark has "
                             f"{BAD_MARK_FLIPS} flipped symbols")
    parser.add_argument("--inverted", action="store_true",
                        help="carrier half a cycle off, so the prompt is inverted")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    slots = rng.permutation(np.arange(-7, 7))
    lines = []
    for index, cn0 in enumerate(args.cn0):
        start_ms = int(rng.integers(0, STRING_MS))
        count = (start_ms % SYMBOL_MS + args.duration_ms) // SYMBOL_MS + 2
        first = start_ms // SYMBOL_MS
        strings = (first + count) // STRING_SYMBOLS + 1
        first_string = first // STRING_SYMBOLS
        symbols = np.concatenate([
            string_symbols(rng, args.alternate, args.flip_mark,
                           number - first_string in args.bad_marks)
            for number in range(strings)])[first:first + count]
        inverted = args.inverted or bool(rng.integers(0, 2))
        carrier = 0.5 * inverted + float(rng.normal(0.0, 0.02))
        lines.append(
            f"sat {index} {int(slots[index % len(slots)])} {cn0:.2f} "
            f"{float(rng.uniform(-4000, 4000)):.3f} {float(rng.uniform(0, CODE_CHIPS)):.6f} "
            f"{carrier % 1.0:.6f} {start_ms % SYMBOL_MS} {first % STRING_SYMBOLS} "
            + "".join(str(s) for s in symbols))

    with open(args.output, "w", encoding="ascii") as out:
        out.write("# gen_strings.py " + " ".join(sys.argv[1:-2]) + "\n")
        out.write("# id slot cn0_dbhz doppler_hz code_chips carrier_cycles epoch_in_symbol "
                  "symbol_in_string symbols\n")
        for line in lines:
            out.write(line + "\n")


if __name__ == "__main__":
    main()
