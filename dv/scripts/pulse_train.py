#!/usr/bin/env python3
"""Write a pulse train for the top-level testbench's ADC driver."""

import argparse

import numpy as np


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--rate", type=float, default=20e6, help="samples per second")
    parser.add_argument("--first", type=int, default=20000, help="sample of the first pulse")
    parser.add_argument("--duration-ms", type=float, default=25.0)
    parser.add_argument("--min-us", type=float, default=2.0)
    parser.add_argument("--max-us", type=float, default=20.0)
    parser.add_argument("--duty", type=float, default=0.10)
    parser.add_argument("--level-db", type=float, default=30.0,
                        help="pulse power over the noise power per sample")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    # A stream of its own, so the train of a seed never shifts the scenario of that seed
    rng = np.random.default_rng([args.seed, 0x70756C73])
    end = args.first + int(args.duration_ms * 1e-3 * args.rate)
    sample = args.first
    pulses = []
    while sample < end:
        length = int(round(rng.uniform(args.min_us, args.max_us) * 1e-6 * args.rate))
        # Gaps average length x (1 / duty - 1), so the train keeps the duty on average
        gap = int(round(length * (1.0 / args.duty - 1.0) * rng.uniform(0.5, 1.5)))
        pulses.append((sample, length, rng.uniform(-0.45, 0.45), rng.uniform(0.0, 1.0)))
        sample += length + gap

    with open(args.output, "w", encoding="ascii") as out:
        out.write(f"# pulse_train.py seed {args.seed}, {args.min_us:g} to {args.max_us:g} us, "
                  f"duty {args.duty:g}\n")
        out.write("# pulse first_sample samples cycles_per_sample phase_cycles\n")
        out.write(f"level_db {args.level_db:g}\n")
        for first, length, rate, phase in pulses:
            out.write(f"pulse {first} {length} {rate:.6f} {phase:.6f}\n")


if __name__ == "__main__":
    main()
