#!/usr/bin/env python3
"""Write an acquisition scenario: satellites at chosen or random slot, code phase, Doppler and C/N0."""

import argparse
import sys

import numpy as np

from gen_scenario import CODE_CHIPS, STRING_MS, SYMBOL_MS, string_symbols


def field(text, rng, low, high):
    return float(rng.uniform(low, high)) if text == "r" else float(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--duration-ms", type=int, default=20)
    parser.add_argument("--band", type=int, default=0)
    parser.add_argument("--sat", action="append", default=[],
                        metavar="SLOT,CHIPS,DOPPLER,CN0",
                        help="one satellite; any field may be r for random")
    parser.add_argument("--random", type=int, default=0,
                        help="further satellites on distinct random slots")
    parser.add_argument("--cn0-min", type=float, default=42.0)
    parser.add_argument("--cn0-max", type=float, default=50.0)
    parser.add_argument("--doppler-hz", type=float, default=5000.0)
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    specs = [s.split(",") for s in args.sat]
    taken = {int(s[0]) for s in specs if s[0] != "r"}
    free = [k for k in rng.permutation(np.arange(-7, 7)) if int(k) not in taken]
    specs += [[str(int(free[k])), "r", "r", "r"] for k in range(args.random)]

    lines = []
    for index, spec in enumerate(specs):
        slot = int(free.pop(0)) if spec[0] == "r" else int(spec[0])
        code = field(spec[1], rng, 0.0, CODE_CHIPS)
        doppler = field(spec[2], rng, -args.doppler_hz, args.doppler_hz)
        cn0 = field(spec[3], rng, args.cn0_min, args.cn0_max)
        start_ms = int(rng.integers(0, STRING_MS))
        last_ms = start_ms + args.duration_ms + 2 * SYMBOL_MS
        symbols = np.concatenate([string_symbols(rng, False)
                                  for _ in range(last_ms // STRING_MS + 1)])
        first = start_ms // SYMBOL_MS
        count = (last_ms - start_ms) // SYMBOL_MS + 2
        text = "".join(str(s) for s in symbols[first:first + count])
        lines.append(f"sat {index} {args.band} {slot} {code:.6f} {doppler:.3f} 0.000 {cn0:.2f} "
                     f"{float(rng.uniform(0, 1)):.6f} {start_ms % SYMBOL_MS} {text}\n")

    words = sys.argv[1:]
    outputs = ("-o", "--output")
    options = [w for i, w in enumerate(words)
               if w not in outputs and (i == 0 or words[i - 1] not in outputs)]
    with open(args.output, "w", encoding="ascii") as out:
        out.write("# acq_scenario.py " + " ".join(options) + "\n")
        out.write("# id band slot code_chips doppler_hz rate_hz_s cn0_dbhz carrier_cycles "
                  "epoch_in_symbol symbols\n")
        out.write(f"duration_ms {args.duration_ms}\n")
        out.writelines(lines)


if __name__ == "__main__":
    main()
