#!/usr/bin/env python3
"""Front-end delays, filter taps and per-slot discriminator curves of one band for a calibration test.

With --table the script instead prints, per ADC width, the mean residual of each
slot and the spread of the solve over many noise draws, for the test signal of
release 1.0 and for the carrier-offset signal.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "gen"))
from gen_cal_tables import carrier_offsets  # noqa: E402

CODE_CHIPS = 511
NUM_SLOTS = 14
FIRST_SLOT = -7
AMPLITUDE = 36
MAX_DELAY_NS = 20.0
RF_SPACING = (0.5625e6, 0.4375e6)
# Quantizer step against the sigma of its input, as the testbench's ADC driver has it
STEPS = {1: 1.0, 2: 1.0, 3: 0.5, 4: 0.28}

# Release 1.0 signal: Hadamard rows, 16 epochs from the epoch after the start
RELEASE_ROWS = (1, 2, 4, 8, 3, 6, 12, 11, 5, 10, 7, 14, 15, 13)
RELEASE_EPOCHS = 16


def word(per_sample, scale=32):
    """Testbench rounding of a rate to an NCO word, modulo 2^32."""
    return int(np.floor(per_sample * 2.0 ** scale + 0.5)) % (1 << 32)


def signed32(value):
    return value - (1 << 32) if value >= 1 << 31 else value


def ranging_code():
    state = 0x1FF
    chips = []
    for _ in range(CODE_CHIPS):
        chips.append(1 - 2 * ((state >> 6) & 1))
        state = ((state << 1) & 0x1FF) | (((state >> 4) ^ (state >> 8)) & 1)
    return np.array(chips)


def round_away(x):
    return np.sign(x) * np.floor(np.abs(x) + 0.5)


def newman(i):
    return int(np.floor((1 << 32) * ((i * i) % 28) / 28.0 + 0.5)) % (1 << 32)


def hadamard_sign(row, i, first_odd, epoch):
    column = (epoch + 15) % 16
    odd = np.array([bin(int(c) & row).count("1") & 1 for c in column])
    odd ^= ((first_odd ^ (i & 1)) & (epoch & 1)).astype(odd.dtype)
    return 1 - 2 * odd


def code_offset(i):
    return (i * 2**32 + NUM_SLOTS // 2) // NUM_SLOTS


def grid_word(chip_rate, grid):
    """One step of the carrier offset grid, 1 / (grid epochs), rounded half up."""
    return (2 * chip_rate + CODE_CHIPS * grid) // (2 * CODE_CHIPS * grid)


def run_samples(chip_rate, epochs):
    """Generator samples of a run of the given number of common epochs."""
    total = epochs * CODE_CHIPS << 32
    return (total + chip_rate - 1) // chip_rate


def delay_taps(delay_samples, half_length):
    """Windowed-sinc fractional delay, unit gain at DC."""
    n = np.arange(-half_length, half_length + 1)
    taps = np.sinc(n - delay_samples) * np.kaiser(2 * half_length + 1, 8.0)
    return taps / taps.sum()


class Band:
    """The generator's slots over a run, the loopback and the correlators of each slot's window."""

    def __init__(self, args):
        self.rate = args.rate
        self.width = args.width
        self.linear = args.linear
        self.half_length = args.half_length
        self.release = args.release
        self.chip_word = word(CODE_CHIPS * 1.0e3 / args.rate)
        spacing = RF_SPACING[args.band]
        base = word(spacing / 2.0 / args.rate)
        step = word(spacing / args.rate)
        words = [(base + (FIRST_SLOT + i) * step) % (1 << 32) for i in range(NUM_SLOTS)]
        self.first_odd = FIRST_SLOT & 1
        code = ranging_code()
        j = np.arange(256)
        angle = 2.0 * np.pi * (j + 0.5) / 256.0
        table = round_away(AMPLITUDE * np.cos(angle)) + 1j * round_away(AMPLITUDE * np.sin(angle))

        # Batches, window and carrier offsets of each slot
        count = NUM_SLOTS if self.release else args.count
        self.batch = [i // count for i in range(NUM_SLOTS)]
        batches = self.batch[-1] + 1
        window = RELEASE_EPOCHS if self.release else args.window
        self.offsets = [0] * NUM_SLOTS
        if not self.release:
            grid = 20 if window % 20 == 0 else 10
            steps = carrier_offsets(grid)
            unit = grid_word(self.chip_word, grid)
            self.offsets = [steps[i % count] * unit for i in range(NUM_SLOTS)]
        self.words = [(w + o) % (1 << 32) for w, o in zip(words, self.offsets)]

        # Samples of the run, with room for the filters at both ends
        if self.release:
            epoch_length = CODE_CHIPS * 2.0 ** 32 / self.chip_word
            first = int(np.ceil(epoch_length)) - self.half_length
            last = int(np.ceil((window + 1) * epoch_length)) + self.half_length
        else:
            first = -2 * self.half_length
            last = run_samples(self.chip_word, batches * window) + 2 * self.half_length
        k = np.arange(first, last, dtype=np.int64)
        stop = run_samples(self.chip_word, batches * window) if not self.release else last
        in_run = (k >= 0) & (k < stop)
        half = self.half_spacing(args) << 16
        self.length = len(k)
        self.parts = []
        replicas = []
        for i in range(NUM_SLOTS):
            offset = code_offset(i) if args.offsets else 0
            position = k * self.chip_word + offset
            fraction = position & 0xFFFFFFFF
            chips = position >> 32
            chip = chips % CODE_CHIPS
            epoch = chips // CODE_CHIPS
            prompt = code[chip]
            early = code[np.where(fraction + half >= 1 << 32, (chip + 1) % CODE_CHIPS, chip)]
            late = code[np.where(fraction < half, (chip - 1) % CODE_CHIPS, chip)]
            phase = (newman(i) + k * self.words[i]) & 0xFFFFFFFF
            if self.release:
                inner = (epoch >= 1) & (epoch <= window)
                inner[:2 * self.half_length] = False
                inner[-2 * self.half_length:] = False
                row = i + 1 if args.rows_in_order else RELEASE_ROWS[i]
                sign = hadamard_sign(row, i, self.first_odd, epoch)
                sent = np.ones(len(k), dtype=bool)
            else:
                opens = self.batch[i] * window
                inner = (epoch >= opens) & (epoch < opens + window)
                sign = np.ones(len(k))
                sent = inner & in_run
            self.parts.append(np.where(sent, sign * prompt * table[phase >> 24], 0.0))
            wipe = np.where(inner, sign * np.exp(-2j * np.pi * phase / 2.0 ** 32), 0.0)
            replicas += [wipe * early, wipe * prompt, wipe * late]
        # One product of the samples with this matrix gives E, P and L of every slot
        self.replicas = np.stack(replicas, axis=1)

        self.gain = np.sqrt(2.0 * 10.0 ** (args.cn0 / 10.0) / args.rate) / AMPLITUDE
        amplitude = self.gain * AMPLITUDE
        sent_slots = NUM_SLOTS if self.release else count
        self.step = STEPS[self.width] * np.sqrt(1.0 + sent_slots * amplitude ** 2 / 2.0)

    def half_spacing(self, args):
        """The given half spacing, else the given whole samples or those nearest 0.025 chip."""
        if args.half_spacing:
            return args.half_spacing
        samples = args.half_samples or max(1, round(0.025 * args.rate / (CODE_CHIPS * 1.0e3)))
        return (samples * self.chip_word + (1 << 15)) >> 16

    def quantize(self, x):
        if self.linear:
            return x
        top = 1 << (self.width - 1)
        level = np.clip(np.floor(x / self.step), -top, top - 1)
        return 2 * level + 1

    def clean(self, delays_ns, slots=range(NUM_SLOTS)):
        signal = np.zeros(self.length, dtype=complex)
        for i in slots:
            taps = delay_taps(delays_ns[i] * 1.0e-9 * self.rate, self.half_length)
            signal += np.convolve(self.parts[i], taps, mode="same")
        return signal * self.gain

    def received(self, clean, rng):
        """ADC values of the run with each slot through its own delay filter."""
        noise = rng.standard_normal((2, len(clean)))
        samples = self.quantize(clean.real + noise[0]) + 1j * self.quantize(clean.imag + noise[1])
        return samples

    def sums(self, samples):
        """E, P and L of every slot, one row a slot."""
        return (samples @ self.replicas).reshape(NUM_SLOTS, 3)

    @staticmethod
    def ratios(sums):
        e = np.abs(sums[:, 0])
        l = np.abs(sums[:, 2])
        return (e - l) / (e + l)

    def chips(self, delay_ns):
        return delay_ns * 1.0e-9 * self.rate * self.chip_word / 2.0 ** 32

    def slot_hz(self, i):
        return signed32(self.words[i]) / 2.0 ** 32 * self.rate


def sweep_delays(args):
    low, high = args.sweep
    count = int(round((high - low) / args.sweep_step)) + 1
    return np.linspace(low, high, count)


def solve(band, args, delays, draws):
    """Curves fitted as software would, then the solve over noise draws of the test's delays."""
    fit_rng = np.random.default_rng([args.seed, args.band, 1])
    fit_delays = sweep_delays(args)
    ratios = np.zeros((len(fit_delays), NUM_SLOTS))
    for row, delay in enumerate(fit_delays):
        clean = band.clean(np.full(NUM_SLOTS, delay))
        for _ in range(args.fit_draws):
            ratios[row] += band.ratios(band.sums(band.received(clean, fit_rng)))
    ratios /= args.fit_draws
    targets = band.chips(fit_delays)

    c1 = np.zeros(NUM_SLOTS, dtype=np.int64)
    c3 = np.zeros(NUM_SLOTS, dtype=np.int64)
    fit_error_ns = np.zeros(NUM_SLOTS)
    for i in range(NUM_SLOTS):
        design = np.stack([ratios[:, i], ratios[:, i] ** 3], axis=1)
        curve, *_ = np.linalg.lstsq(design, targets, rcond=None)
        c1[i] = int(round(curve[0] * 65536.0))
        c3[i] = int(round(curve[1] * 65536.0))
        fitted = (c1[i] * ratios[:, i] + c3[i] * ratios[:, i] ** 3) / 65536.0
        fit_error_ns[i] = np.max(np.abs(fitted - targets)) / band.chips(1.0)

    clean = band.clean(delays)
    estimates = np.zeros((draws, NUM_SLOTS))
    phases = np.zeros((draws, NUM_SLOTS))
    for draw in range(draws):
        sums = band.sums(band.received(clean, np.random.default_rng([args.seed, args.band, 2 + draw])))
        r = band.ratios(sums)
        estimates[draw] = (c1 * r + c3 * r ** 3) / 65536.0 / band.chips(1.0)
        phases[draw] = np.angle(sums[:, 1]) / (2.0 * np.pi)
    carrier = np.array([-band.slot_hz(i) * delays[i] * 1.0e-9 for i in range(NUM_SLOTS)])
    carrier -= np.floor(carrier + 0.5)
    carrier_error = phases - carrier
    carrier_error = np.mean(carrier_error - np.floor(carrier_error + 0.5), axis=0)
    return {
        "c1": c1, "c3": c3, "fit_error_ns": fit_error_ns, "carrier": carrier,
        "expected": estimates.mean(axis=0) - delays,
        "spread": estimates.std(axis=0, ddof=1),
        "carrier_error": carrier_error,
    }


def noise_bound(spread, trials=20000):
    """Median of the worst slot that noise alone gives, one draw each."""
    rng = np.random.default_rng(0)
    worst = np.max(np.abs(rng.standard_normal((trials, len(spread))) * spread), axis=1)
    return float(np.median(worst))


def meet_chance(mean, spread, limit=1.0, trials=20000):
    """Chance that one run keeps every slot within the limit."""
    rng = np.random.default_rng(0)
    draws = mean + rng.standard_normal((trials, len(spread))) * spread
    return float(np.mean(np.all(np.abs(draws) <= limit, axis=1)))


def table(args):
    """Per ADC width, signal, band and seed: worst mean residual and the noise of the solve."""
    widths = [None if width == 0 else width for width in args.widths]
    for signal in args.signals:
        for width in widths:
            bounds = []
            solves = []
            name = "none" if width is None else f"{width} bit"
            for band_index in args.bands:
                for seed in args.seeds:
                    run = argparse.Namespace(**vars(args))
                    run.seed = seed
                    run.band = band_index
                    run.width = width or 2
                    run.linear = width is None
                    run.release = signal == "release"
                    run.offsets = 1
                    run.half_spacing = 3277 if run.release else args.half_spacing
                    band = Band(run)
                    delays = np.random.default_rng([seed, band_index]).uniform(0.0, MAX_DELAY_NS, NUM_SLOTS)
                    result = solve(band, run, delays, args.draws)
                    bound = noise_bound(result["spread"])
                    bounds.append(bound)
                    solves.append((result["expected"], result["spread"]))
                    means = " ".join(f"{x:+.2f}" for x in result["expected"])
                    print(f"{signal:7s} {name:6s} band {band_index} seed {seed}: worst mean "
                          f"{np.max(np.abs(result['expected'])):.3f} ns, noise "
                          f"{np.min(result['spread']):.3f} to {np.max(result['spread']):.3f} ns, "
                          f"noise-alone worst {bound:.3f} ns, carrier "
                          f"{np.max(np.abs(result['carrier_error'])):.4f} cycle | {means}", flush=True)
            # Noise falls as the square root of the window, the mean stays
            chances = {}
            for window in (20, 40, 80, 160):
                scale = np.sqrt(20.0 / window)
                chances[window] = np.mean([meet_chance(mean, spread * scale) for mean, spread in solves])
            needed = [window for window, chance in chances.items() if chance >= 0.9]
            verdict = f"{needed[0]} ms" if needed else "none up to 160 ms"
            print(f"{signal:7s} {name:6s} summary: noise-alone worst up to {max(bounds):.3f} ns, chance of "
                  f"1 ns on every slot in one run " +
                  ", ".join(f"{chance:.2f} at {window} ms" for window, chance in chances.items()) +
                  f", window for a chance of 0.9: {verdict}", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--band", type=int, default=0, choices=(0, 1))
    parser.add_argument("--rate", type=float, default=20.0e6)
    parser.add_argument("--width", type=int, default=2, choices=(1, 2, 3, 4))
    parser.add_argument("--cn0", type=float, default=80.0, help="C/N0 of every slot, dB-Hz")
    parser.add_argument("--half-spacing", type=int, default=0,
                        help="half correlator spacing, units 2^-16 chip; 0 for the whole number of "
                        "samples nearest 0.025 chip")
    parser.add_argument("--half-samples", type=int, default=0,
                        help="half spacing of this many whole samples, in place of the nearest to "
                        "0.025 chip; --half-spacing overrides it")
    parser.add_argument("--half-length", type=int, default=8,
                        help="taps of the delay filters on each side of the centre")
    parser.add_argument("--count", type=int, default=NUM_SLOTS,
                        help="slots a batch (CAL_COUNT)")
    parser.add_argument("--window", type=int, default=20,
                        help="epochs of each batch's window, a multiple of 10")
    parser.add_argument("--offsets", type=int, default=1, choices=(0, 1),
                        help="1 for the code phase offsets of the generator, 0 for every slot at one phase")
    parser.add_argument("--release", action="store_true",
                        help="the release 1.0 signal: Hadamard signs and 16 epochs, no carrier offsets")
    parser.add_argument("--rows-in-order", action="store_true",
                        help="with --release, row i + 1 for slot index i")
    parser.add_argument("--linear", action="store_true",
                        help="leave the quantizer out, for comparison")
    parser.add_argument("--draws", type=int, default=16, help="noise draws of the test's delays")
    parser.add_argument("--fit-draws", type=int, default=4, help="noise draws of each fit delay")
    parser.add_argument("--sweep", type=float, nargs=2, default=[0.0, MAX_DELAY_NS], metavar=("LOW", "HIGH"),
                        help="common delays of the curve fit, ns; the front end's delay range by default")
    parser.add_argument("--sweep-step", type=float, default=1.0, help="step of the fit sweep, ns")
    parser.add_argument("--table", action="store_true",
                        help="print the truth table over widths, signals, bands and seeds")
    parser.add_argument("--bands", type=int, nargs="+", default=[0, 1])
    parser.add_argument("--widths", type=int, nargs="+", default=[0, 1, 2, 3, 4],
                        help="ADC widths of the table, 0 for no quantizer")
    parser.add_argument("--signals", nargs="+", default=["release", "offset"],
                        choices=("release", "offset"))
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3])
    parser.add_argument("-o", "--output")
    args = parser.parse_args()

    if args.window % 10 or not 10 <= args.window <= 160:
        parser.error("--window must be a multiple of 10 from 10 to 160")
    if args.sweep_step <= 0 or args.sweep[1] <= args.sweep[0]:
        parser.error("--sweep needs LOW below HIGH and a positive --sweep-step")
    if args.table:
        table(args)
        return
    if not args.output:
        parser.error("-o is needed without --table")

    delays = np.random.default_rng([args.seed, args.band]).uniform(0.0, MAX_DELAY_NS, NUM_SLOTS)
    band = Band(args)
    result = solve(band, args, delays, args.draws)
    expected = result["expected"]
    spread = result["spread"]

    lines = []
    for i in range(NUM_SLOTS):
        taps = delay_taps(delays[i] * 1.0e-9 * args.rate, args.half_length)
        code_chips = band.chips(delays[i])
        lines.append(f"slot {i} {delays[i]:.6f} {code_chips * 65536.0:.3f} "
                     f"{result['carrier'][i] * 65536.0:.3f} {expected[i]:.6f} {spread[i]:.6f} "
                     f"{result['carrier_error'][i]:.6f} "
                     + " ".join(f"{t:.9e}" for t in taps))
        print(f"slot {i:2d} at {band.slot_hz(i) / 1e6:+8.4f} MHz: c1 {result['c1'][i]} c3 {result['c3'][i]}, "
              f"fit error {result['fit_error_ns'][i]:.3f} ns, expected residual {expected[i]:+.3f} ns, "
              f"spread {spread[i]:.3f} ns, carrier {result['carrier_error'][i]:+.5f} cycle")

    print(f"band {args.band} at {args.rate / 1e6:g} MS/s, {args.width} bits: worst fit error "
          f"{np.max(result['fit_error_ns']):.3f} ns, worst expected residual "
          f"{np.max(np.abs(expected)):.3f} ns, largest spread {np.max(spread):.3f} ns, "
          f"noise-alone worst {noise_bound(spread):.3f} ns")

    with open(args.output, "w", encoding="ascii") as out:
        out.write(f"# cal_truth.py --seed {args.seed} --band {args.band} --rate {args.rate:g} "
                  f"--width {args.width} --cn0 {args.cn0:g} --half-spacing {band.half_spacing(args)} "
                  f"--half-length {args.half_length} --count {args.count} --window {args.window} "
                  f"--sweep {args.sweep[0]:g} {args.sweep[1]:g} --sweep-step {args.sweep_step:g} "
                  f"--fit-draws {args.fit_draws}\n")
        out.write("# slot index delay_ns code_truth carrier_truth expected_residual_ns spread_ns "
                  "expected_carrier_residual taps; truths in 2^-16 chip and 2^-16 cycle, the "
                  "carrier residual in cycles\n")
        out.write(f"front {args.rate:.1f} {args.width} {args.cn0:.2f}\n")
        for i in range(NUM_SLOTS):
            out.write(f"curve {i} {result['c1'][i]} {result['c3'][i]} {result['fit_error_ns'][i]:.6f}\n")
        out.write(f"taps {2 * args.half_length + 1}\n")
        for line in lines:
            out.write(line + "\n")


if __name__ == "__main__":
    main()
