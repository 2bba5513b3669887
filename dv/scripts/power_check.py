#!/usr/bin/env python3
"""Prompt against noise-arm power of a channel that sits on its satellite.

Prints the expected ratio of prompt to noise-arm power for one 1 ms dump and
the lowest summed ratio that a channel at the C/N0 floor of the check reaches
with the given probability, for 1 to --dumps weighed dumps. The scoreboard's
table comes from the default run.
"""
import argparse
import math


def expected_k(cn0_dbhz, width, others=0, others_cn0=0.0, rate=39.1e6):
    # Signal to noise of one prompt dump. A 1-bit quantizer keeps 2/pi of the
    # signal power at low SNR, wider ones lose less, so 1 bit bounds them all.
    # The other satellites of the band add to the noise of unit sigma per
    # component that the quantizer sees.
    loss = 2.0 / math.pi if width == 1 else 1.0
    spread = 1.0 + others * 10.0 ** (others_cn0 / 10.0) / rate
    return loss * 10.0 ** (cn0_dbhz / 10.0) * 1e-3 / spread


def log_binomial_tail(n, k, x):
    # log P(Binomial(n, x) >= k)
    terms = [math.lgamma(n + 1) - math.lgamma(i + 1) - math.lgamma(n - i + 1) +
             i * math.log(x) + (n - i) * math.log1p(-x) for i in range(k, n + 1)]
    top = max(terms)
    return top + math.log(sum(math.exp(t - top) for t in terms))


def false_fail(threshold, dumps, k):
    # P(sum |P|^2 < threshold x sum |N|^2). Given j Poisson terms of the signal,
    # the two sums are gamma variables of shapes dumps + j and dumps, and their
    # ratio test is a binomial tail.
    x = threshold / (1.0 + threshold)
    mean = dumps * k
    total = 0.0
    j_max = int(mean + 12.0 * math.sqrt(mean) + 40)
    for j in range(j_max):
        log_poisson = -mean + j * math.log(mean) - math.lgamma(j + 1)
        total += math.exp(log_poisson + log_binomial_tail(2 * dumps + j - 1, dumps + j, x))
    return total


def threshold_for(dumps, k, probability):
    low, high = 0.0, 1.0 + k
    for _ in range(60):
        middle = 0.5 * (low + high)
        if false_fail(middle, dumps, k) > probability:
            high = middle
        else:
            low = middle
    return low


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cn0", type=float, default=44.0, help="C/N0 floor of the check, dB-Hz")
    parser.add_argument("--width", type=int, default=1, help="ADC width in bits")
    parser.add_argument("--others", type=int, default=15, help="other satellites on the band")
    parser.add_argument("--others-cn0", type=float, default=52.0,
                        help="C/N0 of each other satellite, dB-Hz (the constrained test's highest)")
    parser.add_argument("--rate", type=float, default=39.1e6, help="sample rate, Hz")
    parser.add_argument("--probability", type=float, default=1e-5,
                        help="chance that a channel at the floor fails the check")
    parser.add_argument("--dumps", type=int, default=16)
    args = parser.parse_args()

    k = expected_k(args.cn0, args.width, args.others, args.others_cn0, args.rate)
    print(f"expected prompt/noise power {1.0 + k:.2f} ({10.0 * math.log10(1.0 + k):.2f} dB)"
          f" at {args.cn0} dB-Hz, width {args.width}, {args.others} others at {args.others_cn0} dB-Hz")
    print(f"one dump below 4: {false_fail(4.0, 1, k):.3g}")
    for dumps in range(1, args.dumps + 1):
        t = threshold_for(dumps, k, args.probability)
        print(f"dumps {dumps:2d}  threshold {t:6.3f}  no signal passes {1.0 - false_fail(t, dumps, 1e-12):.3g}")


if __name__ == "__main__":
    main()
