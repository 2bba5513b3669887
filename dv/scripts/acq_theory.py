#!/usr/bin/env python3
"""Detection theory of the FFT search: threshold, false alarms and Pd against C/N0."""

import argparse

import numpy as np
from scipy.stats import chi2, ncx2

import acq_fixed
import acq_front
import acq_signal

CELLS_PER_ROW = 2048
BLOCK_S = 1.0e-3
# Ideal lowpass of the comparison trials: 16 times oversampled, 255 taps, cut off at 480 kHz
OVERSAMPLE = 16
TAPS = 255
CUTOFF_HZ = 480.0e3
# Input rate of the trials through the front
FRONT_RATE_HZ = 20.0e6


def cell_threshold(alpha, blocks):
    """Cell power over the noise variance of one component at the CFAR threshold.

    A cell passes when 2,048 times its power exceeds alpha times the row sum, so
    against a row of noise it passes above alpha times the mean cell power, which
    is 2K noise variances for K blocks. The row sum is taken as exact.
    """
    return alpha * 2.0 * blocks


def alpha_for(pfa_cell, blocks):
    return chi2.isf(pfa_cell, 2 * blocks) / (2.0 * blocks)


def pfa_cell(alpha, blocks):
    return chi2.sf(cell_threshold(alpha, blocks), 2 * blocks)


def noncentrality(cn0_dbhz, blocks, loss_db=0.0):
    return 2.0 * blocks * 10.0 ** ((cn0_dbhz - loss_db) / 10.0) * BLOCK_S


def pd(cn0_dbhz, alpha, blocks, loss_db=0.0):
    return ncx2.sf(cell_threshold(alpha, blocks), 2 * blocks,
                   noncentrality(cn0_dbhz, blocks, loss_db))


def placement_losses(samples, rng, code_gains=None):
    """Power loss of a signal placed uniformly in code and Doppler, at its nearest cell.

    Cells are half a sample of 1,024 per ms apart (0.2495 chip), rows 500 Hz apart.
    Without code_gains the correlation is the sharp triangle. code_gains maps an offset
    in samples to the relative power of the band-limited correlation.
    """
    chip_per_cell = 511.0 / CELLS_PER_ROW
    cells = rng.uniform(0.0, 0.5, samples)
    freq = rng.uniform(0.0, 250.0, samples)
    if code_gains is None:
        code_gain = (1.0 - cells * chip_per_cell) ** 2
    else:
        code_gain = code_gains(cells * 0.5)
    freq_gain = np.sinc(freq * BLOCK_S) ** 2
    return -10.0 * np.log10(code_gain * freq_gain)


def filtered_code(baseband="front", taps=acq_front.TAPS):
    """One code period of the noise-free baseband of the trials, unit amplitude, lag 0:
    through the front's taps at 20 MS/s, or through the ideal lowpass."""
    sat = acq_signal.Satellite(0.0, 0.0, 0.0)
    if baseband == "lowpass":
        rate = acq_signal.BB_RATE * OVERSAMPLE
        t = np.arange(3 * acq_fixed.N * OVERSAMPLE + TAPS - 1) / rate
        h = acq_signal.lowpass(TAPS, CUTOFF_HZ / rate)
        y = np.convolve(sat.waveform(t - (TAPS - 1) / 2.0 / rate - 1.0e-3), h, "valid")[::OVERSAMPLE]
        return y[acq_fixed.N:2 * acq_fixed.N]
    count = 3 * int(round(FRONT_RATE_HZ * BLOCK_S))
    wave = sat.waveform(np.arange(count) / FRONT_RATE_HZ - BLOCK_S)
    rate = acq_front.rate_word(FRONT_RATE_HZ)
    y = (acq_front.accumulate(wave.real, 3 * acq_fixed.N, rate, taps)
         + 1j * acq_front.accumulate(wave.imag, 3 * acq_fixed.N, rate, taps))
    return y[acq_fixed.N:2 * acq_fixed.N]


def delayed(received, samples):
    turn = np.exp(-2j * np.pi * np.fft.fftfreq(acq_fixed.N) * samples)
    return np.fft.ifft(np.fft.fft(received) * turn)


def band_limited_gains(local=None, baseband="front"):
    """Power of the band-limited signal offset from a cell, relative to on the cell, as a
    function of the offset in samples, against the correlator's code frame by default."""
    received = filtered_code(baseband)
    if local is None:
        local = acq_fixed.code_frame().astype(float)
    peak = np.abs(np.sum(received * local)) ** 2
    grid = np.linspace(0.0, 0.25, 26)
    gains = [np.abs(np.sum(delayed(received, x) * local)) ** 2 / peak for x in grid]
    return lambda offsets: np.interp(offsets, grid, gains)


def pd_placed(cn0_dbhz, alpha, blocks, losses):
    return float(np.mean(pd(cn0_dbhz, alpha, blocks, losses)))


def cn0_at(target, curve, low=20.0, high=60.0):
    """C/N0 where a rising Pd curve reaches the target, by bisection."""
    for _ in range(60):
        mid = 0.5 * (low + high)
        if curve(mid) < target:
            low = mid
        else:
            high = mid
    return 0.5 * (low + high)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--blocks", type=int, default=10, help="noncoherent blocks K")
    parser.add_argument("--rows", type=int, default=21)
    parser.add_argument("--pfa-slot", type=float, default=1.0e-3)
    parser.add_argument("--alpha", type=float, help="CFAR factor; default from --pfa-slot")
    parser.add_argument("--cn0", type=float, nargs="*",
                        default=[33, 34, 35, 36, 37, 38, 39, 40, 41])
    args = parser.parse_args()

    cells = CELLS_PER_ROW * args.rows
    alpha = args.alpha if args.alpha else alpha_for(args.pfa_slot / cells, args.blocks)
    per_cell = pfa_cell(alpha, args.blocks)
    sharp = placement_losses(20000, np.random.default_rng(1))
    losses = placement_losses(20000, np.random.default_rng(1), band_limited_gains())
    lowpass = placement_losses(20000, np.random.default_rng(1), band_limited_gains(baseband="lowpass"))

    print(f"blocks {args.blocks}, rows {args.rows}, cells per slot search {cells}")
    print(f"alpha {alpha:.4f}, threshold {cell_threshold(alpha, args.blocks):.3f} noise variances")
    print(f"false alarms per cell {per_cell:.3e}, per slot search at most {per_cell * cells:.3e}")
    print(f"placement loss through the front: mean {np.mean(losses):.2f} dB, worst "
          f"{np.max(losses):.2f} dB; ideal lowpass: mean {np.mean(lowpass):.2f} dB; sharp triangle: "
          f"mean {np.mean(sharp):.2f} dB")
    print("cn0_dbhz  pd_centre  pd_placed  pd_placed_sharp")
    for cn0 in args.cn0:
        print(f"{cn0:8.2f}  {pd(cn0, alpha, args.blocks):9.4f}  "
              f"{pd_placed(cn0, alpha, args.blocks, losses):9.4f}  "
              f"{pd_placed(cn0, alpha, args.blocks, sharp):15.4f}")
    centre = cn0_at(0.9, lambda c: pd(c, alpha, args.blocks))
    placed = cn0_at(0.9, lambda c: pd_placed(c, alpha, args.blocks, losses))
    print(f"pd 0.9 at {centre:.2f} dB-Hz on the cell centre, {placed:.2f} dB-Hz placed at random "
          f"with the band-limited correlation")


if __name__ == "__main__":
    main()
