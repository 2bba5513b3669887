#!/usr/bin/env python3
"""Loss and false peaks of the FFT correlator's fixed-point arithmetic with a CW tone in the slot."""

import argparse
import multiprocessing
import sys

import numpy as np

import acq_detect
import acq_fixed
import acq_signal
import acq_theory

HALF_BIN_HZ = 500.0
# Tone offsets in 1 kHz bins from a bin centre, added to a base of 100 kHz
TONE_BASE_HZ = 100.0e3


def blocks_with_tone(seed, cn0, tone_db, offset_bins, blocks):
    """Baseband of one slot with a satellite on a cell and row and an optional tone.

    The tone power is tone_db above the noise power of the baseband. Returns the
    plain and rotated 8-bit blocks and the truth cell and row.
    """
    rng = np.random.default_rng(seed)
    cell = int(rng.integers(0, acq_fixed.CELLS))
    doppler = HALF_BIN_HZ * int(rng.integers(-9, 10))
    sat = acq_signal.Satellite(code_chips=(-cell * 511.0 / acq_fixed.CELLS) % 511.0,
                               doppler_hz=doppler, cn0_dbhz=cn0,
                               carrier_cycles=rng.uniform(0.0, 1.0),
                               symbols=acq_signal.random_symbols(rng, blocks // 10 + 3),
                               epoch_in_symbol=int(rng.integers(0, 10)))
    z, gain = acq_signal.baseband(rng, [sat], blocks)
    t = np.arange(z.size) / acq_signal.BB_RATE
    tone_hz = TONE_BASE_HZ + 1000.0 * offset_bins
    phase = rng.uniform(0.0, 1.0)
    if tone_db is not None:
        amplitude = 10.0 ** (tone_db / 20.0) * np.sqrt(2.0) * gain
        z = z + amplitude * np.exp(2j * np.pi * (tone_hz * t + phase))
    scale = acq_detect.NOISE_LSB / gain
    rotated = z * np.exp(-2j * np.pi * HALF_BIN_HZ * t)
    shape = (blocks, acq_fixed.N)
    i, q = (a.reshape(shape) for a in acq_detect.quantize(z, scale))
    i_rot, q_rot = (a.reshape(shape) for a in acq_detect.quantize(rotated, scale))
    return i, q, i_rot, q_rot, cell, int(round(doppler / HALF_BIN_HZ))


def run_trial(job):
    seed, cn0, tone_db, offset_bins, blocks, half_rows, alpha = job
    i, q, i_rot, q_rot, cell, doppler = blocks_with_tone(seed, cn0, tone_db, offset_bins, blocks)
    acc, row_sum, _ = acq_fixed.accumulate(i, q, i_rot, q_rot, 0, half_rows)
    rows = acq_fixed.row_numbers(0, half_rows)
    entries = acq_fixed.search_slot(acc, row_sum, rows, alpha)
    row = rows.index(doppler)
    ratio = float(acc[row, cell]) * acq_fixed.CELLS / float(row_sum[row])
    found = False
    wrong = 0
    for e in entries:
        distance = min((e["cell"] - cell) % acq_fixed.CELLS, (cell - e["cell"]) % acq_fixed.CELLS)
        if distance <= 2 and abs(e["doppler"] - doppler) <= 1:
            found = True
        elif distance > 4 or abs(e["doppler"] - doppler) > 2:
            wrong += 1
    return ratio, found, wrong


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--blocks", type=int, default=10)
    parser.add_argument("--half-rows", type=int, default=10)
    parser.add_argument("--pfa-slot", type=float, default=1.0e-4)
    parser.add_argument("--levels", type=float, nargs="*", default=[-10.0, 0.0, 5.0],
                        help="tone power over the baseband noise power, dB")
    parser.add_argument("--offsets", type=float, nargs="*", default=[0.0, 0.1, 0.25, 0.5],
                        help="tone offsets from a bin centre, in 1 kHz bins")
    parser.add_argument("--trials", type=int, default=8, help="trials per level and offset")
    parser.add_argument("--loss-cn0", type=float, default=45.0)
    parser.add_argument("--list-cn0", type=float, default=39.5)
    parser.add_argument("--max-loss", type=float, help="loss in dB that the verdict allows")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()

    rows = 2 * args.half_rows + 1
    alpha = int(np.ceil(acq_theory.alpha_for(args.pfa_slot / (acq_fixed.CELLS * rows),
                                             args.blocks) * 256.0))
    print(f"alpha {alpha}/256, {args.blocks} blocks, {rows} rows, seed {args.seed}")

    cases = [(None, 0.0)] + [(level, offset) for level in args.levels for offset in args.offsets]
    jobs = []
    for c, (level, offset) in enumerate(cases):
        for t in range(args.trials):
            seed = args.seed * 7919 + 1000 * t
            jobs.append((seed, args.loss_cn0, level, offset, args.blocks, args.half_rows, alpha))
            jobs.append((seed + 1, args.list_cn0, level, offset, args.blocks, args.half_rows, alpha))
    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(run_trial, jobs, chunksize=2)

    per_case = len(jobs) // len(cases)
    clean = None
    worst = 0.0
    failures = []
    print("tone_db  offset_bins  ratio_at_truth  loss_db  found_at_list_cn0  wrong_entries")
    for c, (level, offset) in enumerate(cases):
        mine = results[c * per_case:(c + 1) * per_case]
        strong = [r for k, r in enumerate(mine) if k % 2 == 0]
        weak = [r for k, r in enumerate(mine) if k % 2 == 1]
        ratio = float(np.mean([r[0] for r in strong]))
        if clean is None:
            clean = ratio
        loss = 10.0 * np.log10((clean - 1.0) / (ratio - 1.0))
        found = sum(1 for r in weak if r[1])
        wrong = sum(r[2] for r in mine)
        name = "none" if level is None else f"{level:+.1f}"
        print(f"{name:>7}  {offset:11.2f}  {ratio:14.2f}  {loss:7.2f}  {found:8d} of {len(weak):<6d}  "
              f"{wrong:13d}")
        if level is not None:
            worst = max(worst, loss)
        if wrong:
            failures.append(f"{wrong} entries at a wrong cell pass CFAR (tone {name} dB, "
                            f"offset {offset} bin)")
    print(f"worst loss {worst:.2f} dB")
    if args.max_loss is not None:
        if worst > args.max_loss:
            failures.append(f"loss {worst:.2f} dB above {args.max_loss} dB")
        for failure in failures:
            print(f"FAIL acq_tone: {failure}")
        if not failures:
            print("PASS acq_tone")
        sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
