#!/usr/bin/env python3
"""Front-end delays, filter taps and per-slot discriminator curves of one band for a calibration test."""

import argparse

import numpy as np

CODE_CHIPS = 511
NUM_SLOTS = 14
FIRST_SLOT = -7
AMPLITUDE = 36
WINDOW_EPOCHS = 16
MAX_DELAY_NS = 20.0
FIT_DELAYS_NS = np.linspace(-25.0, 25.0, 11)
EXPECT_DRAWS = 4
RF_SPACING = (0.5625e6, 0.4375e6)
# Hadamard row of each slot index: no third-order product a + b - c of three other slots that
# lands on slot j carries row j
ROWS = (1, 2, 4, 8, 3, 6, 12, 11, 5, 10, 7, 14, 15, 13)
# Code phase of each slot index ahead of the common code, in fourteenths of a chip
OFFSET_ORDER = tuple(range(NUM_SLOTS))
# Quantizer step against the sigma of its input, as the testbench's ADC driver has it
STEPS = {1: 1.0, 2: 1.0, 3: 0.5, 4: 0.28}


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
    return (OFFSET_ORDER[i] * 2**32 + NUM_SLOTS // 2) // NUM_SLOTS


def delay_taps(delay_samples, half_length):
    """Windowed-sinc fractional delay, unit gain at DC."""
    n = np.arange(-half_length, half_length + 1)
    taps = np.sinc(n - delay_samples) * np.kaiser(2 * half_length + 1, 8.0)
    return taps / taps.sum()


class Band:
    """The generator's slots over one 16-epoch window, the loopback and the correlators."""

    def __init__(self, args):
        self.rate = args.rate
        self.width = args.width
        self.linear = args.linear
        self.half_length = args.half_length
        self.chip_word = word(CODE_CHIPS * 1.0e3 / args.rate)
        spacing = RF_SPACING[args.band]
        base = word(spacing / 2.0 / args.rate)
        step = word(spacing / args.rate)
        self.words = [(base + (FIRST_SLOT + i) * step) % (1 << 32) for i in range(NUM_SLOTS)]
        self.first_odd = FIRST_SLOT & 1
        code = ranging_code()
        j = np.arange(256)
        angle = 2.0 * np.pi * (j + 0.5) / 256.0
        table = round_away(AMPLITUDE * np.cos(angle)) + 1j * round_away(AMPLITUDE * np.sin(angle))

        # Generator samples of epochs 1 to 16 of every slot, with room for the filters at both ends
        epoch_length = CODE_CHIPS * 2.0 ** 32 / self.chip_word
        first = int(np.ceil(epoch_length)) - self.half_length
        last = int(np.ceil((WINDOW_EPOCHS + 1) * epoch_length)) + self.half_length
        k = np.arange(first, last, dtype=np.int64)
        half = args.half_spacing << 16
        self.length = len(k)
        self.parts = []
        self.wipes = []
        self.replicas = []
        self.inner = []
        for i in range(NUM_SLOTS):
            position = k * self.chip_word + (code_offset(i) if args.offsets else 0)
            fraction = position & 0xFFFFFFFF
            chips = position >> 32
            chip = chips % CODE_CHIPS
            epoch = chips // CODE_CHIPS
            prompt = code[chip]
            early = code[np.where(fraction + half >= 1 << 32, (chip + 1) % CODE_CHIPS, chip)]
            late = code[np.where(fraction < half, (chip - 1) % CODE_CHIPS, chip)]
            inner = (epoch >= 1) & (epoch <= WINDOW_EPOCHS)
            inner[:2 * self.half_length] = False
            inner[-2 * self.half_length:] = False
            row = i + 1 if args.rows_in_order else ROWS[i]
            phase = (newman(i) + k * self.words[i]) & 0xFFFFFFFF
            sign = hadamard_sign(row, i, self.first_odd, epoch)
            self.parts.append(sign * prompt * table[phase >> 24])
            self.wipes.append((sign * np.exp(-2j * np.pi * phase / 2.0 ** 32))[inner])
            self.replicas.append((early[inner], prompt[inner], late[inner]))
            self.inner.append(inner)

        self.gain = np.sqrt(2.0 * 10.0 ** (args.cn0 / 10.0) / args.rate) / AMPLITUDE
        amplitude = self.gain * AMPLITUDE
        self.step = STEPS[self.width] * np.sqrt(1.0 + NUM_SLOTS * amplitude ** 2 / 2.0)

    def quantize(self, x):
        if self.linear:
            return x
        top = 1 << (self.width - 1)
        level = np.clip(np.floor(x / self.step), -top, top - 1)
        return 2 * level + 1

    def received(self, delays_ns, rng, slots=range(NUM_SLOTS), noisy=True):
        """ADC values of the window with each slot through its own delay filter."""
        signal = np.zeros(self.length, dtype=complex)
        for i in slots:
            taps = delay_taps(delays_ns[i] * 1.0e-9 * self.rate, self.half_length)
            signal += np.convolve(self.parts[i], taps, mode="same")
        signal *= self.gain
        if not noisy:
            return signal
        noise = rng.standard_normal((2, len(signal)))
        return self.quantize(signal.real + noise[0]) + 1j * self.quantize(signal.imag + noise[1])

    def sums(self, samples, i):
        wiped = samples[self.inner[i]] * self.wipes[i]
        early, prompt, late = self.replicas[i]
        return np.sum(wiped * early), np.sum(wiped * prompt), np.sum(wiped * late)

    def ratio(self, samples, i):
        e, _, l = self.sums(samples, i)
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
    parser.add_argument("--width", type=int, default=2, choices=(1, 2, 3, 4))
    parser.add_argument("--cn0", type=float, default=80.0, help="C/N0 of every slot, dB-Hz")
    parser.add_argument("--half-spacing", type=int, default=3277,
                        help="half correlator spacing, units 2^-16 chip")
    parser.add_argument("--half-length", type=int, default=8,
                        help="taps of the delay filters on each side of the centre")
    parser.add_argument("--offsets", type=int, default=1, choices=(0, 1),
                        help="1 for the code phase offsets of the generator (spread bit set), "
                        "0 for every slot at the same phase")
    parser.add_argument("--rows-in-order", action="store_true",
                        help="row i + 1 for slot index i, the signs of the earlier test signal")
    parser.add_argument("--linear", action="store_true",
                        help="leave the quantizer out, for comparison")
    parser.add_argument("--per-slot-curve", action="store_true",
                        help="also print the slope that each slot alone has through a linear ADC")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng([args.seed, args.band])
    delays = rng.uniform(0.0, MAX_DELAY_NS, NUM_SLOTS)
    band = Band(args)

    # Fit data: every slot at a common delay, through the ADC with noise
    fit_rng = np.random.default_rng([args.seed, args.band, 1])
    ratios = np.zeros((len(FIT_DELAYS_NS), NUM_SLOTS))
    for row, delay in enumerate(FIT_DELAYS_NS):
        samples = band.received(np.full(NUM_SLOTS, delay), fit_rng)
        for i in range(NUM_SLOTS):
            ratios[row, i] = band.ratio(samples, i)
    targets = band.chips(FIT_DELAYS_NS)

    # A curve of each slot's own, in the register units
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

    # One curve for the whole band, for comparison only
    design = np.stack([ratios.ravel(), ratios.ravel() ** 3], axis=1)
    band_curve, *_ = np.linalg.lstsq(design, np.repeat(targets, NUM_SLOTS), rcond=None)

    # The test's own delays over a few noise seeds: the residual the test should see, and its
    # spread from one noise draw to the next
    estimates = np.zeros((EXPECT_DRAWS, NUM_SLOTS))
    band_estimates = np.zeros((EXPECT_DRAWS, NUM_SLOTS))
    phases = np.zeros((EXPECT_DRAWS, NUM_SLOTS))
    for draw in range(EXPECT_DRAWS):
        samples = band.received(delays, np.random.default_rng([args.seed, args.band, 2 + draw]))
        for i in range(NUM_SLOTS):
            e, p, l = band.sums(samples, i)
            r = (abs(e) - abs(l)) / (abs(e) + abs(l))
            estimates[draw, i] = (c1[i] * r + c3[i] * r ** 3) / 65536.0 / band.chips(1.0)
            band_estimates[draw, i] = (band_curve[0] * r + band_curve[1] * r ** 3) / band.chips(1.0)
            phases[draw, i] = np.angle(p) / (2.0 * np.pi)
    expected = estimates.mean(axis=0) - delays
    spread = estimates.std(axis=0, ddof=1)
    worst = np.max(np.abs(expected))
    band_worst = np.max(np.abs(band_estimates.mean(axis=0) - delays))

    lines = []
    for i in range(NUM_SLOTS):
        taps = delay_taps(delays[i] * 1.0e-9 * args.rate, args.half_length)
        code_chips = band.chips(delays[i])
        carrier = -band.slot_hz(i) * delays[i] * 1.0e-9
        carrier -= np.floor(carrier + 0.5)
        carrier_error = phases[:, i] - carrier
        carrier_error = np.mean(carrier_error - np.floor(carrier_error + 0.5))
        lines.append(f"slot {i} {delays[i]:.6f} {code_chips * 65536.0:.3f} "
                     f"{carrier * 65536.0:.3f} {expected[i]:.6f} {spread[i]:.6f} "
                     f"{carrier_error:.6f} "
                     + " ".join(f"{t:.9e}" for t in taps))
        print(f"slot {i:2d} at {band.slot_hz(i) / 1e6:+7.3f} MHz: c1 {c1[i]} c3 {c3[i]} "
              f"({c1[i] / 65536.0:.4f}, {c3[i] / 65536.0:.1f}), fit error {fit_error_ns[i]:.3f} ns, "
              f"expected residual {expected[i]:+.3f} ns, spread {spread[i]:.3f} ns, "
              f"carrier {carrier_error:+.5f} cycle")
        if args.per_slot_curve:
            own = []
            for delay in FIT_DELAYS_NS:
                clean = band.received(np.full(NUM_SLOTS, delay), None, slots=[i], noisy=False)
                own.append(band.ratio(clean, i))
            slope = np.polyfit(own, targets, 3)
            print(f"slot {i:2d}: linear-ADC c1 alone {slope[2]:.4f}")

    print(f"band {args.band} at {args.rate / 1e6:g} MS/s, {args.width} bits: worst fit error "
          f"{np.max(fit_error_ns):.3f} ns, worst expected residual {worst:.3f} ns "
          f"({band_worst:.3f} ns with one curve for the band), largest spread {np.max(spread):.3f} ns")

    with open(args.output, "w", encoding="ascii") as out:
        out.write(f"# cal_truth.py --seed {args.seed} --band {args.band} --rate {args.rate:g} "
                  f"--width {args.width} --cn0 {args.cn0:g} --half-spacing {args.half_spacing} "
                  f"--half-length {args.half_length}\n")
        out.write("# slot index delay_ns code_truth carrier_truth expected_residual_ns spread_ns "
                  "expected_carrier_residual taps; truths in 2^-16 chip and 2^-16 cycle, the "
                  "carrier residual in cycles\n")
        out.write(f"front {args.rate:.1f} {args.width} {args.cn0:.2f}\n")
        for i in range(NUM_SLOTS):
            out.write(f"curve {i} {c1[i]} {c3[i]} {fit_error_ns[i]:.6f}\n")
        out.write(f"taps {2 * args.half_length + 1}\n")
        for line in lines:
            out.write(line + "\n")


if __name__ == "__main__":
    main()
