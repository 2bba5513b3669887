#!/usr/bin/env python3
"""Front-end delays, filter taps and discriminator curve of one band for a calibration test."""

import argparse
import numpy as np

CODE_CHIPS = 511
NUM_SLOTS = 14
FIRST_SLOT = -7
AMPLITUDE = 36
MAX_DELAY_NS = 20.0
FIT_DELAYS_NS = np.linspace(-25.0, 25.0, 21)
FIT_MS = 2.0
RF_SPACING = (0.5625e6, 0.4375e6)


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


def carrier_table():
    j = np.arange(256)
    angle = 2.0 * np.pi * (j + 0.5) / 256.0
    return round_away(AMPLITUDE * np.cos(angle)) + 1j * round_away(AMPLITUDE * np.sin(angle))


def slot_words(band, rate):
    spacing = RF_SPACING[band]
    base = word(spacing / 2.0 / rate)
    step = word(spacing / rate)
    return [(base + (FIRST_SLOT + i) * step) % (1 << 32) for i in range(NUM_SLOTS)]


def newman(i):
    return int(np.floor((1 << 32) * ((i * i) % 28) / 28.0 + 0.5)) % (1 << 32)


def delay_taps(delay_samples, half_length):
    """Windowed-sinc fractional delay, unit gain at DC."""
    n = np.arange(-half_length, half_length + 1)
    taps = np.sinc(n - delay_samples) * np.kaiser(2 * half_length + 1, 8.0)
    return taps / taps.sum()


class Band:
    def __init__(self, band, rate, half_spacing, half_length):
        self.rate = rate
        self.chip_word = word(CODE_CHIPS * 1.0e3 / rate)
        self.words = slot_words(band, rate)
        self.half_length = half_length
        self.half_spacing = half_spacing << 16
        self.code = ranging_code()
        self.table = carrier_table()
        count = int(round(FIT_MS * 1.0e-3 * rate))
        k = np.arange(count, dtype=np.int64)
        position = k * self.chip_word
        fraction = position & 0xFFFFFFFF
        chip = (position >> 32) % CODE_CHIPS
        self.prompt = self.code[chip]
        early = np.where(fraction + self.half_spacing >= 1 << 32, (chip + 1) % CODE_CHIPS, chip)
        late = np.where(fraction < self.half_spacing, (chip - 1) % CODE_CHIPS, chip)
        self.early = self.code[early]
        self.late = self.code[late]
        self.k = k

    def slot_signal(self, i):
        phase = (newman(i) + self.k * self.words[i]) & 0xFFFFFFFF
        wipe = np.exp(-2j * np.pi * phase / 2.0 ** 32)
        return self.prompt * self.table[phase >> 24], wipe

    def sums(self, i, delay_ns):
        signal, wipe = self.slot_signal(i)
        taps = delay_taps(delay_ns * 1.0e-9 * self.rate, self.half_length)
        delayed = np.convolve(signal, taps, mode="same") * wipe
        inner = slice(4 * self.half_length, len(delayed) - 4 * self.half_length)
        e = np.sum((delayed * self.early)[inner])
        p = np.sum((delayed * self.prompt)[inner])
        l = np.sum((delayed * self.late)[inner])
        return e, p, l

    def ratio(self, i, delay_ns):
        e, _, l = self.sums(i, delay_ns)
        return (abs(e) - abs(l)) / (abs(e) + abs(l))

    def chips(self, delay_ns):
        return delay_ns * 1.0e-9 * self.rate * self.chip_word / 2.0 ** 32

    def slot_hz(self, i):
        return signed32(self.words[i]) / 2.0 ** 32 * self.rate


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--band", type=int, default=0, choices=(0, 1))
    parser.add_argument("--rate", type=float, default=20.0e6)
    parser.add_argument("--half-spacing", type=int, default=3277,
                        help="half correlator spacing, units 2^-16 chip")
    parser.add_argument("--half-length", type=int, default=8,
                        help="taps of the delay filters on each side of the centre")
    parser.add_argument("--per-slot-curve", action="store_true",
                        help="also print the curve that each slot alone would need")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng([args.seed, args.band])
    delays = rng.uniform(0.0, MAX_DELAY_NS, NUM_SLOTS)
    band = Band(args.band, args.rate, args.half_spacing, args.half_length)

    # One curve for the band, fitted over every slot
    ratios = []
    targets = []
    for i in range(NUM_SLOTS):
        for delay in FIT_DELAYS_NS:
            ratios.append(band.ratio(i, delay))
            targets.append(band.chips(delay))
    ratios = np.array(ratios)
    targets = np.array(targets)
    design = np.stack([ratios, ratios ** 3], axis=1)
    curve, *_ = np.linalg.lstsq(design, targets, rcond=None)
    fit_error_ns = np.max(np.abs(design @ curve - targets)) / band.chips(1.0)
    c1 = int(round(curve[0] * 65536.0))
    c3 = int(round(curve[1] * 65536.0))

    lines = []
    for i in range(NUM_SLOTS):
        taps = delay_taps(delays[i] * 1.0e-9 * args.rate, args.half_length)
        code_chips = band.chips(delays[i])
        carrier = -band.slot_hz(i) * delays[i] * 1.0e-9
        carrier -= np.floor(carrier + 0.5)
        r = band.ratio(i, delays[i])
        predicted = (curve[0] * r + curve[1] * r ** 3) / band.chips(1.0)
        _, prompt, _ = band.sums(i, delays[i])
        prompt_phase = np.angle(prompt) / (2.0 * np.pi)
        lines.append(f"slot {i} {delays[i]:.6f} {code_chips * 65536.0:.3f} "
                     f"{carrier * 65536.0:.3f} {predicted:.6f} {prompt_phase * 65536.0:.3f} "
                     + " ".join(f"{t:.9e}" for t in taps))
        if args.per_slot_curve:
            own = [band.ratio(i, d) for d in FIT_DELAYS_NS]
            slope = np.polyfit(own, band.chips(FIT_DELAYS_NS), 3)
            print(f"slot {i}: {band.slot_hz(i) / 1e6:7.3f} MHz, own c1 {slope[2]:.4f}, "
                  f"one-curve estimate {predicted:.3f} ns for {delays[i]:.3f} ns")

    print(f"band {args.band} at {args.rate / 1e6:g} MS/s: c1 {c1} c3 {c3} "
          f"({curve[0]:.4f}, {curve[1]:.1f}), fit error {fit_error_ns:.3f} ns, "
          f"worst noise-free slot error "
          f"{max(abs(float(l.split()[5]) - d) for l, d in zip(lines, delays)):.3f} ns")

    with open(args.output, "w", encoding="ascii") as out:
        out.write(f"# cal_truth.py --seed {args.seed} --band {args.band} --rate {args.rate:g} "
                  f"--half-spacing {args.half_spacing} --half-length {args.half_length}\n")
        out.write("# slot index delay_ns code_truth carrier_truth predicted_ns prompt_phase "
                  "taps; truth in 2^-16 chip and 2^-16 cycle\n")
        out.write(f"curve {c1} {c3} {fit_error_ns:.6f}\n")
        out.write(f"taps {2 * args.half_length + 1}\n")
        for line in lines:
            out.write(line + "\n")


if __name__ == "__main__":
    main()
