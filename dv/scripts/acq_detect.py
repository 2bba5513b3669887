#!/usr/bin/env python3
"""Pd and false alarms of the FFT correlator's fixed-point arithmetic on noisy slot baseband."""

import argparse
import multiprocessing
import os
import sys

import numpy as np
from scipy.stats import beta, chi2

import acq_fixed
import acq_front
import acq_signal
import acq_theory

NOISE_LSB = 32.0
HALF_BIN_HZ = 500.0
# Front input: 20 MS/s at the shift that suits 2-bit samples
FRONT_RATE_HZ = 20.0e6
FRONT_SHIFT = 14
# Whole chain: 2-bit samples with the slot about 100 kHz up
CHAIN_SLOT_WORD = 0x0147_AE14
BASEBANDS = ("front", "lowpass", "chain")


def quantize(z, scale):
    def part(x):
        return np.clip(np.floor(x * scale + 0.5), -127, 127).astype(np.int64)
    return part(z.real), part(z.imag)


class Trial:
    """One slot search of K blocks with zero or one satellite."""

    def __init__(self, seed, cn0, blocks, half_rows, doppler_hz, others=(), baseband="front",
                 centred=False, pulse_duty=0.0):
        rng = np.random.default_rng(seed)
        self.seed = seed
        self.blocks = blocks
        self.half_rows = half_rows
        self.sat = None
        sats = []
        for level in ([] if cn0 is None else [cn0]) + list(others):
            sats.append(acq_signal.Satellite(
                code_chips=rng.uniform(0.0, 511.0),
                doppler_hz=rng.uniform(-doppler_hz, doppler_hz),
                cn0_dbhz=level,
                carrier_cycles=rng.uniform(0.0, 1.0),
                symbols=acq_signal.random_symbols(rng, blocks // 10 + 3),
                epoch_in_symbol=int(rng.integers(0, 10))))
        if sats:
            self.sat = sats[0]
        if centred and self.sat is not None:
            # Code phase on a cell and Doppler on a row
            cell = int(rng.integers(0, acq_fixed.CELLS))
            row = int(rng.integers(-int(doppler_hz // HALF_BIN_HZ), int(doppler_hz // HALF_BIN_HZ) + 1))
            self.sat.code_chips = (-cell * 511.0 / acq_fixed.CELLS) % 511.0
            self.sat.doppler_hz = row * HALF_BIN_HZ
        synthesize = {"front": self.from_front, "lowpass": self.from_lowpass,
                      "chain": self.from_adc}[baseband]
        flags = None
        if pulse_duty > 0.0:
            flags = pulse_flags(np.random.default_rng([seed, 1]),
                                int(round(blocks * 1.0e-3 * FRONT_RATE_HZ)), pulse_duty)
        y_i, y_q, z_i, z_q = synthesize(rng, sats, blocks, flags)
        shape = (blocks, acq_fixed.N)
        self.i, self.q = y_i.reshape(shape), y_q.reshape(shape)
        self.i_rot, self.q_rot = z_i.reshape(shape), z_q.reshape(shape)

    @staticmethod
    def from_front(rng, sats, blocks, flags=None):
        """Gaussian samples at baseband through the front's resampling and rotation."""
        rate = acq_front.rate_word(FRONT_RATE_HZ)
        x_i, x_q = acq_front.ideal_mix(rng, sats, FRONT_RATE_HZ, blocks, rate, FRONT_SHIFT,
                                       NOISE_LSB)
        if flags is not None:
            x_i, x_q = np.where(flags, 0, x_i), np.where(flags, 0, x_q)
        y_i, y_q = acq_front.resample_mixed(x_i, x_q, blocks, rate, FRONT_SHIFT)
        return (y_i, y_q) + acq_front.rotate(y_i, y_q)

    @staticmethod
    def from_lowpass(rng, sats, blocks, flags=None):
        """Ideal lowpass at 480 kHz, rotated before quantization, for comparison."""
        if flags is not None:
            raise ValueError("the lowpass baseband takes no blank flags")
        z, gain = acq_signal.baseband(rng, sats, blocks)
        t = np.arange(z.size) / acq_signal.BB_RATE
        scale = NOISE_LSB / gain
        rotated = z * np.exp(-2j * np.pi * HALF_BIN_HZ * t)
        return quantize(z, scale) + quantize(rotated, scale)

    @staticmethod
    def from_adc(rng, sats, blocks, flags=None):
        """2-bit ADC samples through the front's mixing, resampling and rotation."""
        slot_if = CHAIN_SLOT_WORD * FRONT_RATE_HZ / 2.0 ** 32
        codes_i, codes_q = acq_front.snapshot(rng, sats, FRONT_RATE_HZ, blocks, [slot_if] * len(sats))
        x_i, x_q = acq_front.mix(codes_i, codes_q, CHAIN_SLOT_WORD)
        if flags is not None:
            x_i, x_q = np.where(flags, 0, x_i), np.where(flags, 0, x_q)
        y_i, y_q = acq_front.resample_mixed(x_i, x_q, blocks, acq_front.rate_word(FRONT_RATE_HZ),
                                            FRONT_SHIFT)
        return (y_i, y_q) + acq_front.rotate(y_i, y_q)

    def truth_cell(self):
        """Cell of the code delay at the first block sample, in half samples."""
        lag = -self.sat.code_chips * acq_fixed.N / 511.0
        return (2.0 * lag) % acq_fixed.CELLS

    def run(self, alpha):
        acc, row_sum, wraps = acq_fixed.accumulate(self.i, self.q, self.i_rot, self.q_rot,
                                                   0, self.half_rows)
        rows = acq_fixed.row_numbers(0, self.half_rows)
        entries = acq_fixed.search_slot(acc, row_sum, rows, alpha)
        ratio = acc * float(acq_fixed.CELLS) / row_sum[:, None]
        return acc, row_sum, entries, ratio, wraps

    def found(self, entries):
        if self.sat is None:
            return False, len(entries)
        hit = False
        false = 0
        want = self.truth_cell()
        for e in entries:
            distance = abs((e["cell"] - want + acq_fixed.CELLS / 2) % acq_fixed.CELLS
                           - acq_fixed.CELLS / 2)
            near_code = distance <= 2.0
            near_freq = abs(e["doppler"] * HALF_BIN_HZ - self.sat.doppler_hz) <= HALF_BIN_HZ
            if near_code and near_freq:
                hit = True
            elif distance > 8.0 or abs(e["doppler"] * HALF_BIN_HZ - self.sat.doppler_hz) > 1500:
                false += 1
        return hit, false


def pulse_flags(rng, count, duty):
    """Blank flags of a pulse train of 2 to 20 us at the front's rate, flagging a share duty."""
    flags = np.zeros(count, dtype=bool)
    sample = int(rng.integers(0, int(20e-6 * FRONT_RATE_HZ / duty)))
    while sample < count:
        length = int(round(rng.uniform(2e-6, 20e-6) * FRONT_RATE_HZ))
        flags[sample:sample + length] = True
        sample += length + int(round(length * (1.0 / duty - 1.0) * rng.uniform(0.5, 1.5)))
    return flags


def signal_seed(seed, point, trial):
    return seed * 7919 + 100000 * (point + 1) + trial


def noise_seed(seed, trial):
    return seed * 7919 + trial


def run_trial(job):
    seed, cn0, blocks, half_rows, doppler_hz, alpha, levels, baseband, centred, pulse_duty = job
    trial = Trial(seed, cn0, blocks, half_rows, doppler_hz, baseband=baseband, centred=centred,
                  pulse_duty=pulse_duty)
    _, _, entries, ratio, wraps = trial.run(alpha)
    hit, false = trial.found(entries)
    exceed = [int(np.count_nonzero(ratio > level)) for level in levels]
    return cn0, hit, false, len(entries) > 0, exceed, wraps, float(np.max(ratio))


def interval(k, n, level=0.95):
    """Clopper-Pearson interval of a binomial proportion."""
    low = beta.ppf((1 - level) / 2, k, n - k + 1) if k > 0 else 0.0
    high = beta.ppf(1 - (1 - level) / 2, k + 1, n - k) if k < n else 1.0
    return low, high


def crossing(points, target=0.9):
    """C/N0 where the measured curve first reaches the target, by linear interpolation
    between points. Below the lowest point when that one is there already."""
    if points[0][1] >= target:
        return points[0][0]
    for (c0, p0), (c1, p1) in zip(points, points[1:]):
        if p0 < target <= p1:
            return c0 + (target - p0) * (c1 - c0) / (p1 - p0)
    return None


def export(trial, alpha, folder, index):
    """Blocks and the expected record of one trial for the unit testbench."""
    acc, row_sum, entries, _, _ = trial.run(alpha)
    with open(os.path.join(folder, f"trial{index}.blk"), "w", encoding="ascii") as out:
        for i, q in ((trial.i, trial.q), (trial.i_rot, trial.q_rot)):
            for b in range(trial.blocks):
                for n in range(acq_fixed.N):
                    out.write(f"{int(i[b, n]) & 0xFF:02x}{int(q[b, n]) & 0xFF:02x}\n")
    with open(os.path.join(folder, f"trial{index}.rec"), "w", encoding="ascii") as out:
        for word in acq_fixed.result_words(entries, 0):
            out.write(f"{word:016x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--blocks", type=int, default=10)
    parser.add_argument("--half-rows", type=int, default=10)
    parser.add_argument("--doppler-hz", type=float, default=5000.0)
    parser.add_argument("--alpha", type=int, help="CFAR factor in units of 2^-8")
    parser.add_argument("--pfa-slot", type=float, default=1.0e-3,
                        help="false alarms per slot search that set the threshold")
    parser.add_argument("--require-pfa", type=float, default=1.0e-3,
                        help="false alarms per slot search that the verdict allows")
    parser.add_argument("--cn0", type=float, nargs="*", default=[35.0, 36.0, 37.0, 38.0, 39.0])
    parser.add_argument("--trials", type=int, default=200, help="signal trials per C/N0")
    parser.add_argument("--noise-trials", type=int, default=200)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--export", metavar="FOLDER", help="write trials for the testbench")
    parser.add_argument("--export-count", type=int, default=4)
    parser.add_argument("--export-stats", action="store_true",
                        help="export the first trials of the statistics run at 39 dB-Hz and "
                             "noise alone, alternately, instead of the mixed set")
    parser.add_argument("--baseband", choices=BASEBANDS, default="front",
                        help="Gaussian samples at 20 MS/s through the front's resampling, the "
                             "ideal lowpass at 480 kHz for comparison, or 2-bit samples through "
                             "the front's mixing and resampling")
    parser.add_argument("--placement", choices=("uniform", "centre"), default="uniform",
                        help="satellites placed uniformly, judged against the curve averaged over "
                             "placement, or on a cell and row, judged against the curve of a cell")
    parser.add_argument("--pulse-duty", type=float, default=0.0,
                        help="zero this share of the mixer's input samples, in flagged runs of "
                             "2 to 20 us (front and chain basebands)")
    parser.add_argument("--pd-only", action="store_true",
                        help="judge Pd at 39 dB-Hz, wraps and false alarms, not the Pd 0.9 point")
    parser.add_argument("--verdict", action="store_true",
                        help="end with PASS or FAIL against the use-case figures")
    parser.add_argument("--interval", action="store_true",
                        help="judge each figure by its 95%% interval rather than its estimate, "
                             "for runs with few trials")
    args = parser.parse_args()

    rows = 2 * args.half_rows + 1
    cells = acq_fixed.CELLS * rows
    if args.alpha is None:
        exact = acq_theory.alpha_for(args.pfa_slot / cells, args.blocks)
        args.alpha = int(np.ceil(exact * 256.0))
    alpha = args.alpha / 256.0
    print(f"alpha {args.alpha}/256 = {alpha:.4f}, {args.blocks} blocks, {rows} rows, "
          f"{cells} cells per slot search, seed {args.seed}, "
          f"{args.baseband} baseband, {args.pulse_duty:g} of the samples flagged, "
          f"{args.placement} placement")

    if args.export:
        os.makedirs(args.export, exist_ok=True)
        # A weak satellite, noise alone, a strong one and a strong one beside a weak one
        kinds = ((39.0, ()), (None, ()), (60.0, ()), (50.0, (41.0,)))
        for k in range(args.export_count):
            cn0, others = kinds[k % len(kinds)]
            seed = args.seed * 1000003 + k
            if args.export_stats:
                cn0, others = (39.0, ()) if k % 2 == 0 else (None, ())
                seed = (signal_seed(args.seed, args.cn0.index(39.0), k // 2) if k % 2 == 0
                        else noise_seed(args.seed, k // 2))
            trial = Trial(seed, cn0, args.blocks, args.half_rows, args.doppler_hz, others,
                          args.baseband, pulse_duty=args.pulse_duty)
            export(trial, args.alpha, args.export, k)
            truth = "noise only" if cn0 is None else (
                f"cn0 {cn0} cell {trial.truth_cell():.2f} doppler {trial.sat.doppler_hz:.1f} Hz")
            print(f"exported trial {k}: {truth}")
        return

    levels = np.linspace(1.5, alpha, 12)
    jobs = []
    for c, cn0 in enumerate(args.cn0):
        for t in range(args.trials):
            jobs.append((signal_seed(args.seed, c, t), cn0, args.blocks, args.half_rows,
                         args.doppler_hz, args.alpha, levels, args.baseband,
                         args.placement == "centre", args.pulse_duty))
    for t in range(args.noise_trials):
        jobs.append((noise_seed(args.seed, t), None, args.blocks, args.half_rows,
                     args.doppler_hz, args.alpha, levels, args.baseband, False,
                     args.pulse_duty))
    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(run_trial, jobs, chunksize=4)

    # Placement is judged with the band-limited correlation of the trials' own baseband
    losses = acq_theory.placement_losses(
        20000, np.random.default_rng(1),
        acq_theory.band_limited_gains(baseband="lowpass" if args.baseband == "lowpass" else "front"))
    wraps = sum(r[5] for r in results)
    print(f"fixed-point wraps in every transform of every trial: {wraps}")
    print("cn0_dbhz  trials  detected  pd      pd_95%_interval   theory_centre  theory_placed  "
          "other_peaks")
    measured = {}
    bounds = {}
    for cn0 in args.cn0:
        mine = [r for r in results if r[0] == cn0]
        hits = sum(1 for r in mine if r[1])
        low, high = interval(hits, len(mine))
        measured[cn0] = hits / len(mine)
        bounds[cn0] = (low, high)
        print(f"{cn0:8.2f}  {len(mine):6d}  {hits:8d}  {hits / len(mine):.4f}  "
              f"[{low:.4f}, {high:.4f}]  {acq_theory.pd(cn0, alpha, args.blocks):13.4f}  "
              f"{acq_theory.pd_placed(cn0, alpha, args.blocks, losses):13.4f}  "
              f"{sum(r[2] for r in mine):11d}")

    points = sorted(measured.items())
    point = crossing(points)
    centre = acq_theory.cn0_at(0.9, lambda c: acq_theory.pd(c, alpha, args.blocks))
    placed = acq_theory.cn0_at(
        0.9, lambda c: acq_theory.pd_placed(c, alpha, args.blocks, losses))
    # A placed signal is judged against the curve averaged over the same placement, and a
    # signal on a cell and row against the curve of a cell
    judged = placed if args.placement == "uniform" else centre
    failures = []
    if wraps:
        failures.append("a transform wrapped")
    if 39.0 not in measured:
        failures.append("no trials at 39 dB-Hz")
    elif (bounds[39.0][1] if args.interval else measured[39.0]) < 0.9:
        failures.append(f"pd {measured[39.0]:.4f} at 39 dB-Hz")
    if point is None:
        if not args.pd_only:
            failures.append("measured pd 0.9 not bracketed")
        print(f"measured pd 0.9 not bracketed; theory {centre:.2f} dB-Hz centre, "
              f"{placed:.2f} dB-Hz placed")
    else:
        print(f"pd 0.9 at {point:.2f} dB-Hz measured, {centre:.2f} centre theory "
              f"({point - centre:+.2f} dB), {placed:.2f} placed theory "
              f"({point - placed:+.2f} dB)")
        early, late = point, point
        if args.interval:
            # The curve through the upper ends of the intervals crosses first, and the one
            # through the lower ends last. A curve that never gets there leaves its end open.
            early = crossing([(c, bounds[c][1]) for c, _ in points])
            early = np.inf if early is None else early
            late = crossing([(c, bounds[c][0]) for c, _ in points])
            late = np.inf if late is None else late
            print(f"pd 0.9 point {point - judged:+.2f} dB from the {args.placement} curve, "
                  f"interval [{early - judged:+.2f}, {late - judged:+.2f}] dB")
        if (early - judged > 1.0 or late - judged < -1.0) and not args.pd_only:
            failures.append(f"pd 0.9 point {point - judged:+.2f} dB from the {args.placement} curve")

    noise = [r for r in results if r[0] is None]
    if noise:
        alarms = sum(1 for r in noise if r[3])
        low, high = interval(alarms, len(noise))
        upper = beta.ppf(0.95, alarms + 1, len(noise) - alarms) if alarms < len(noise) else 1.0
        print(f"noise-only slot searches {len(noise)}, with a reported peak {alarms}, "
              f"rate {alarms / len(noise):.2e}, 95% interval [{low:.2e}, {high:.2e}], "
              f"one-sided 95% upper bound {upper:.2e}")
        print(f"largest CFAR ratio 2048 A / S over all searches {max(r[6] for r in noise):.3f}")
        if (low if args.interval else alarms / len(noise)) > args.require_pfa:
            failures.append(f"false alarms {alarms} in {len(noise)} slot searches")
        total = len(noise) * cells
        print("per-cell exceedance of 2048 A / S against the chi-square tail, "
              f"{total} cells")
        print("level     measured    chi2_2K     per_slot_union_bound")
        for k, level in enumerate(levels):
            count = sum(r[4][k] for r in noise)
            theory = chi2.sf(2 * args.blocks * level, 2 * args.blocks)
            print(f"{level:7.4f}  {count / total:10.3e}  {theory:10.3e}  "
                  f"{count / total * cells:10.3e}")
    else:
        failures.append("no noise-only trials")

    if args.verdict:
        if failures:
            print("FAIL acq_detect: " + "; ".join(failures))
            sys.exit(1)
        else:
            print("PASS acq_detect")


if __name__ == "__main__":
    main()
