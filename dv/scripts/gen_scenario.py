#!/usr/bin/env python3
"""Write the satellites of a top-level test scenario for one seed."""

import argparse
import sys

import numpy as np

CODE_CHIPS = 511
STRING_MS = 2000
SYMBOL_MS = 10
MARK_SYMBOLS = 30
DATA_SYMBOLS = STRING_MS // SYMBOL_MS - MARK_SYMBOLS
TIME_MARK = "111110001101110101000010010110"
SLOTS = range(-7, 7)


def string_symbols(rng, flip_mark):
    """Symbols of one 2-second string: data bits with meander, then the time mark."""
    bits = rng.integers(0, 2, DATA_SYMBOLS // 2)
    meander = np.tile([0, 1], DATA_SYMBOLS // 2)
    data = np.repeat(bits, 2) ^ meander
    mark = np.array([int(c) for c in TIME_MARK])
    if flip_mark:
        mark[rng.integers(0, MARK_SYMBOLS)] ^= 1
    return np.concatenate([data, mark])


def satellite(rng, args, band, slot, index):
    start_ms = int(rng.integers(0, STRING_MS))
    if args.mark_in_window:
        # Start the run less than its own length before the first time mark
        mark_ms = DATA_SYMBOLS * SYMBOL_MS
        start_ms = max(0, mark_ms - int(rng.integers(0, max(1, args.duration_ms))))
    last_ms = start_ms + args.duration_ms + 2 * SYMBOL_MS
    strings = last_ms // STRING_MS + 1
    symbols = np.concatenate([string_symbols(rng, args.flip_mark) for _ in range(strings)])
    first = start_ms // SYMBOL_MS
    count = (last_ms - start_ms) // SYMBOL_MS + 2
    return {
        "id": index,
        "band": band,
        "slot": slot,
        "code_chips": float(rng.uniform(0, CODE_CHIPS)),
        "doppler_hz": float(rng.uniform(-args.doppler_hz, args.doppler_hz)),
        "rate_hz_s": float(rng.uniform(-args.rate_hz_s, args.rate_hz_s)),
        "cn0_dbhz": float(rng.uniform(args.cn0_min, args.cn0_max)),
        "carrier_cycles": float(rng.uniform(0, 1)),
        # Epoch of the signal at sample 0, counted from the symbol boundary before it
        "epoch_in_symbol": start_ms % SYMBOL_MS,
        "symbols": "".join(str(s) for s in symbols[first:first + count]),
    }


def pulse_train(rng, text):
    """A train given as BAND:WIDTH_US:PERIOD_US:POWER_DB:JITTER_US, with its first pulse and
    carrier drawn from the seed."""
    fields = text.split(":")
    if len(fields) != 5:
        raise SystemExit(f"--pulses {text}: expected BAND:WIDTH_US:PERIOD_US:POWER_DB:JITTER_US")
    band = int(fields[0])
    width_us, period_us, power_db, jitter_us = (float(f) for f in fields[1:])
    if band not in (0, 1) or width_us <= 0 or period_us <= width_us + 2 * jitter_us:
        raise SystemExit(f"--pulses {text}: pulses must not overlap")
    return {
        "band": band,
        "width_us": width_us,
        "period_us": period_us,
        "power_db": power_db,
        "jitter_us": jitter_us,
        "first_us": float(rng.uniform(0, period_us)),
        # Carrier of the pulses within +-3 MHz of the band's zero IF
        "offset_hz": float(rng.uniform(-3.0e6, 3.0e6)),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--duration-ms", type=int, default=20)
    parser.add_argument("--bands", type=int, default=1, choices=(1, 2))
    parser.add_argument("--per-band", type=int, default=14,
                        help="satellites per band; slots repeat past 14")
    parser.add_argument("--shared-slot", action="store_true",
                        help="add a second satellite on the slot of the first")
    parser.add_argument("--cn0-min", type=float, default=42.0)
    parser.add_argument("--cn0-max", type=float, default=50.0)
    parser.add_argument("--doppler-hz", type=float, default=5000.0)
    parser.add_argument("--rate-hz-s", type=float, default=50.0)
    parser.add_argument("--mark-in-window", action="store_true",
                        help="run into the time mark of the first string")
    parser.add_argument("--flip-mark", action="store_true",
                        help="flip one symbol of every time mark")
    parser.add_argument("--pulses", action="append", default=[],
                        metavar="BAND:WIDTH_US:PERIOD_US:POWER_DB:JITTER_US",
                        help="a pulse train on a band, power over the noise; may repeat")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    sats = []
    for band in range(args.bands):
        slots = rng.permutation(list(SLOTS))
        for k in range(args.per_band):
            sats.append(satellite(rng, args, band, int(slots[k % len(slots)]), len(sats)))
        if args.shared_slot:
            twin = satellite(rng, args, band, sats[-args.per_band]["slot"], len(sats))
            sats.append(twin)
    # Drawn after the satellites, so that a seed keeps its satellites with or without pulses
    trains = [pulse_train(rng, text) for text in args.pulses]

    with open(args.output, "w", encoding="ascii") as out:
        options = []
        skip = False
        for word in sys.argv[1:]:
            if skip or word in ("-o", "--output"):
                skip = not skip
                continue
            options.append(word)
        out.write("# gen_scenario.py " + " ".join(options) + "\n")
        out.write("# id band slot code_chips doppler_hz rate_hz_s cn0_dbhz carrier_cycles "
                  "epoch_in_symbol symbols\n")
        out.write(f"duration_ms {args.duration_ms}\n")
        for s in sats:
            out.write(f"sat {s['id']} {s['band']} {s['slot']} {s['code_chips']:.6f} "
                      f"{s['doppler_hz']:.3f} {s['rate_hz_s']:.3f} {s['cn0_dbhz']:.2f} "
                      f"{s['carrier_cycles']:.6f} {s['epoch_in_symbol']} {s['symbols']}\n")
        if trains:
            out.write("# band width_us period_us power_db jitter_us first_us offset_hz\n")
        for t in trains:
            out.write(f"pulse {t['band']} {t['width_us']:.3f} {t['period_us']:.3f} "
                      f"{t['power_db']:.2f} {t['jitter_us']:.3f} {t['first_us']:.3f} "
                      f"{t['offset_hz']:.1f}\n")


if __name__ == "__main__":
    main()
