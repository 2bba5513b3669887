#!/usr/bin/env python3
"""Losses of a satellite on a cell and row against the noncentral chi-square curve of a cell."""

import argparse

import numpy as np

import acq_detect
import acq_fixed
import acq_front
import acq_signal
import acq_theory


def hann_taps():
    """The front's earlier kernel, a Hann-windowed sinc with its first zeros at 512 kHz."""
    d = (np.arange(256) - 127.5) / 64.0
    return acq_front.round_away(511.0 * np.sinc(d) * (0.5 + 0.5 * np.cos(np.pi * d / 2.0)))


def whole_chips():
    return acq_signal.CODE[(np.arange(acq_fixed.N) * 511) // acq_fixed.N]


def noise_spectrum(h):
    """Power spectrum of the filtered and decimated noise, per bin of a block."""
    auto = np.correlate(h, h, "full")
    middle = h.size - 1
    lags = np.zeros(acq_fixed.N)
    step = acq_theory.OVERSAMPLE
    for m in range(-(middle // step), middle // step + 1):
        lags[m % acq_fixed.N] += auto[middle + m * step]
    return np.real(np.fft.fft(lags))


def snr_loss_db(received, local, spectrum):
    """Post-correlation SNR at lag 0 against 2 C T / N0, in dB, behind the ideal lowpass."""
    ideal = acq_signal.BB_RATE * acq_theory.OVERSAMPLE * 1.0e-3
    noise = np.sum(np.abs(np.fft.fft(local)) ** 2 * spectrum) / acq_fixed.N
    return -10.0 * np.log10(np.abs(np.sum(received * local)) ** 2 / noise / ideal)


def front_loss_db(received, local, taps=acq_front.TAPS):
    """The same behind the front's taps at 20 MS/s, from the weight of every input sample."""
    inputs = int(round(acq_theory.FRONT_RATE_HZ * acq_theory.BLOCK_S))
    weight = acq_front.spread(local, inputs, acq_front.rate_word(acq_theory.FRONT_RATE_HZ), taps)
    return -10.0 * np.log10(np.abs(np.sum(received * local)) ** 2 / np.sum(weight ** 2) / inputs)


def centre_ratio(seed, cn0, blocks, data, excise, baseband):
    """Cell power over the mean noise cell, one search row on a cell with Doppler 0."""
    rng = np.random.default_rng(seed)
    cell = int(rng.integers(0, acq_fixed.CELLS))
    symbols = acq_signal.random_symbols(rng, blocks // 10 + 3)
    epoch = int(rng.integers(0, 10))
    # Every variant draws the same numbers, so that they differ only in what they change
    if not data:
        symbols = np.ones_like(symbols)
    sat = acq_signal.Satellite((-cell * 511.0 / acq_fixed.CELLS) % 511.0, 0.0, cn0,
                               carrier_cycles=rng.uniform(0.0, 1.0), symbols=symbols,
                               epoch_in_symbol=epoch)
    synthesize = acq_detect.Trial.from_lowpass if baseband == "lowpass" else acq_detect.Trial.from_front
    i, q = (a.reshape(blocks, acq_fixed.N) for a in synthesize(rng, [sat], blocks)[:2])
    acq_fixed.EXCISE = excise
    acc, _, _ = acq_fixed.accumulate(i, q, i, q, 0, 0)
    power = acc[0].astype(float)
    away = np.abs((np.arange(acq_fixed.CELLS) - cell + acq_fixed.CELLS // 2) % acq_fixed.CELLS
                  - acq_fixed.CELLS // 2) > 40
    return power[cell] / np.mean(power[away])


def deflection_loss_db(ratios, cn0):
    """Loss from the mean cell ratio, which is 1 + lambda / 2 per block."""
    ratios = np.asarray(ratios)
    per_block = 2.0 * (np.mean(ratios) - 1.0)
    spread = 2.0 * np.std(ratios) / np.sqrt(ratios.size)
    ideal = acq_theory.noncentrality(cn0, 1)
    return -10.0 * np.log10(per_block / ideal), 10.0 / np.log(10.0) * spread / per_block


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=60, help="fixed-point trials per variant")
    parser.add_argument("--cn0", type=float, default=45.0)
    parser.add_argument("--blocks", type=int, default=10)
    parser.add_argument("--alpha", type=int, default=1042, help="CFAR factor in units of 2^-8")
    parser.add_argument("--points", type=float, nargs="*", default=[36.0, 37.0, 38.0, 39.0],
                        help="C/N0 of the detection points, for the interpolation bias")
    parser.add_argument("--baseband", choices=("front", "lowpass"), default="front",
                        help="baseband of the fixed-point trials")
    args = parser.parse_args()

    # By calculation, in floating point
    frame = acq_fixed.code_frame().astype(float)
    received = acq_theory.filtered_code().real
    band = front_loss_db(received, received)
    table = front_loss_db(received, frame)
    chips = front_loss_db(received, whole_chips())
    earlier = acq_theory.filtered_code(taps=hann_taps()).real
    hann = front_loss_db(earlier, earlier, hann_taps())
    cut = acq_theory.filtered_code("lowpass")
    spectrum = noise_spectrum(acq_signal.lowpass(acq_theory.TAPS,
                                                 acq_theory.CUTOFF_HZ / acq_signal.BB_RATE
                                                 / acq_theory.OVERSAMPLE))
    lowpass = snr_loss_db(cut, cut, spectrum)
    lowpass_frame = snr_loss_db(cut, frame, spectrum)
    gains = acq_theory.band_limited_gains()
    print("by calculation over one code period, in floating point")
    print(f"  baseband through the front, matched local code           {band:5.2f} dB")
    print(f"  code frame of the correlator, added                      {table - band:5.2f} dB")
    print(f"  local code from whole chips instead, added               {chips - band:5.2f} dB")
    print(f"  earlier Hann kernel instead, matched local code          {hann:5.2f} dB")
    print(f"  ideal lowpass at 480 kHz instead, matched local code     {lowpass:5.2f} dB")
    print(f"  ideal lowpass with the code frame of the correlator      {lowpass_frame:5.2f} dB")
    print(f"  code offset of a quarter sample (half a cell)            "
          f"{-10.0 * np.log10(gains(0.25)):5.2f} dB, sharp triangle "
          f"{-10.0 * np.log10((1.0 - 0.25 * 511.0 / 1024.0) ** 2):5.2f} dB")

    # Fixed point on the same seeds
    print(f"fixed point, {args.baseband} baseband, one row on a cell at {args.cn0:.1f} dB-Hz, "
          f"{args.blocks} blocks, {args.trials} trials each")
    variants = [("bin excision, no data", False, True),
                ("no excision, no data", False, False),
                ("bin excision, data and meander", True, True)]
    losses = {}
    for name, data, excise in variants:
        ratios = [centre_ratio(1000 + t, args.cn0, args.blocks, data, excise, args.baseband)
                  for t in range(args.trials)]
        losses[name], spread = deflection_loss_db(ratios, args.cn0)
        print(f"  {name:40s} {losses[name]:5.2f} dB (+/- {spread:.2f})")
    acq_fixed.EXCISE = True
    total = losses[variants[2][0]]
    print(f"  on the same noise: excision {losses[variants[0][0]] - losses[variants[1][0]]:+.2f} dB, "
          f"data and meander {losses[variants[2][0]] - losses[variants[0][0]]:+.2f} dB")

    # Linear interpolation of the measured points against the curve shifted by that loss
    alpha = args.alpha / 256.0
    curve = {c: acq_theory.pd(c, alpha, args.blocks, total) for c in args.points}
    true = acq_theory.cn0_at(0.9, lambda c: acq_theory.pd(c, alpha, args.blocks, total))
    points = sorted(curve.items())
    for (c0, p0), (c1, p1) in zip(points, points[1:]):
        if p0 < 0.9 <= p1:
            read = c0 + (0.9 - p0) * (c1 - c0) / (p1 - p0)
            print(f"curve of a cell shifted by {total:.2f} dB: pd 0.9 at {true:.2f} dB-Hz, "
                  f"read as {read:.2f} dB-Hz by linear interpolation ({read - true:+.2f} dB)")

    # Placed curve with the band-limited correlation instead of the sharp triangle
    rng = np.random.default_rng(1)
    sharp = acq_theory.placement_losses(20000, rng)
    rounded = acq_theory.placement_losses(20000, np.random.default_rng(1), gains)
    centre = acq_theory.cn0_at(0.9, lambda c: acq_theory.pd(c, alpha, args.blocks))
    for name, placed in (("sharp triangle", sharp), ("band-limited", rounded)):
        point = acq_theory.cn0_at(0.9, lambda c: acq_theory.pd_placed(c, alpha, args.blocks, placed))
        print(f"placed curve, {name:15s} pd 0.9 at {point:.2f} dB-Hz ({point - centre:+.2f} dB from "
              f"the curve of a cell, mean loss {np.mean(placed):.2f} dB)")


if __name__ == "__main__":
    main()
