#!/usr/bin/env python3
"""Write rtl/jsh_fft_corr_code_rom.sv, the band-limited code frame of the FFT correlator.

Sample n is half the sum over the 256 resampler taps j of ACQ_TAPS[j] times the chip
(+1 for bit 0, -1 for bit 1) at output time n - 2 + (j + 0.5) / 64, which is chip
floor((128 (n - 2) + 2 j + 1) x 511 / 131,072) modulo 511. Run from the repository
root, or pass the output path.
"""

import sys

from gen_acq_tables import taps
from gen_fft_corr_phase import literal, rom_head, write_rom

ENTRIES = 1024
CHIPS = 511
TAP_PHASES = 64
WIDTH = 16


def chip_bits():
    state = 0x1FF
    bits = []
    for _ in range(CHIPS):
        bits.append((state >> 6) & 1)
        state = ((state << 1) & 0x1FF) | (((state >> 4) ^ (state >> 8)) & 1)
    return bits


def code_frame():
    weights = taps()
    bits = chip_bits()
    frame = []
    for n in range(ENTRIES):
        total = 0
        for j, weight in enumerate(weights):
            chip = ((2 * TAP_PHASES * (n - 2) + 2 * j + 1) * CHIPS // (2 * TAP_PHASES * ENTRIES)) % CHIPS
            total += -weight if bits[chip] else weight
        # The tap sum is even, so every sum halves exactly
        assert total % 2 == 0
        frame.append(total // 2)
    return frame


def main():
    path = sys.argv[1] if len(sys.argv) > 1 else "rtl/jsh_fft_corr_code_rom.sv"
    lines = rom_head("gen_fft_corr_code.py", "band-limited code frame", "jsh_fft_corr_code_rom",
                     ["sample"])
    for n, value in enumerate(code_frame()):
        lines.append(f"      10'd{n}: sample_value = {literal(value)};")
    lines.append("      default: sample_value = '0;")
    write_rom(path, lines, ["sample"])


if __name__ == "__main__":
    main()
