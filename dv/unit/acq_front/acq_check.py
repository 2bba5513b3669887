#!/usr/bin/env python3
"""Tone stimulus for the acquisition front testbench and the check of its block reads.

The reference follows the mixing, resampling and rotation formulas of the
Acquisition chapter with NumPy, sample by sample, and must match exactly.
"""
import argparse
import json
import math
import sys

import numpy as np

SEED = 7
BASE_HZ = 250e3
SPACING_HZ = 562.5e3
FIRST_SLOT = -7
TONE_OFFSET_HZ = 3e3
TONE_AMPLITUDE = 5.0
NOISE_SIGMA = 1.5
OUTPUT_RMS = 30.0
BLOCK = 1024


def round_away(values):
    values = np.asarray(values, dtype=np.float64)
    return (np.sign(values) * np.floor(np.abs(values) + 0.5)).astype(np.int64)


def mixer_tables():
    angles = 2 * np.pi * (np.arange(256) + 0.5) / 256
    return round_away(127 * np.cos(angles)), round_away(127 * np.sin(angles))


def tap_table():
    d = (np.arange(256) - 127.5) / 64
    window = np.i0(3.0 * np.sqrt(1 - (d / 2) ** 2)) / np.i0(3.0)
    return round_away(511 * np.sinc(1.05 * d) * window)


def rotation_table():
    return round_away(127 * np.sin(np.pi * np.arange(513) / 1024))


def slot_word(slot_index, khz, first=FIRST_SLOT):
    fs = khz * 1e3
    base = round(BASE_HZ / fs * 2**32) % 2**32
    spacing = round(SPACING_HZ / fs * 2**32) % 2**32
    return base, spacing, (base + (first + slot_index) * spacing) % 2**32


def accumulate(codes, flags, word, rate, count):
    """Exact tap sums acc_n of the chapter for n = 0 to count - 1."""
    code_i = np.where(codes & 0x8, (codes & 0xF) - 16, codes & 0xF).astype(np.int64)
    code_q = np.where(codes & 0x80, ((codes >> 4) & 0xF) - 16, (codes >> 4) & 0xF).astype(np.int64)
    value_i = np.where(flags, 0, 2 * code_i + 1)
    value_q = np.where(flags, 0, 2 * code_q + 1)
    m = np.arange(len(codes), dtype=np.int64)
    phase = (m * word) % 2**32
    index = phase >> 24
    cos_table, sin_table = mixer_tables()
    c, s = cos_table[index], sin_table[index]
    mixed_i = value_i * c + value_q * s
    mixed_q = value_q * c - value_i * s
    position = m * rate
    whole = position >> 32
    fraction = (position & (2**32 - 1)) >> 26
    taps = tap_table()
    acc_i = np.zeros(count, dtype=np.int64)
    acc_q = np.zeros(count, dtype=np.int64)
    for step in range(4):
        n = whole - 1 + step
        tap = taps[64 * (3 - step) + fraction]
        keep = (n >= 0) & (n < count)
        np.add.at(acc_i, n[keep], tap[keep] * mixed_i[keep])
        np.add.at(acc_q, n[keep], tap[keep] * mixed_q[keep])
    return acc_i, acc_q


def shift_only(acc, shift):
    if shift > 0:
        acc = (acc + (1 << (shift - 1))) >> shift
    return acc


def shift_round(acc, shift):
    return np.clip(shift_only(acc, shift), -127, 127)


def clipped_count(acc_i, acc_q, shift):
    wide_i, wide_q = shift_only(acc_i, shift), shift_only(acc_q, shift)
    return int(np.count_nonzero((np.abs(wide_i) > 127) | (np.abs(wide_q) > 127)))


def rotate(block_i, block_q):
    table = rotation_table()
    k = np.arange(BLOCK)
    sin_k = np.where(k <= 512, table[np.minimum(k, 512)], table[np.clip(1024 - k, 0, 512)])
    cos_k = np.where(k <= 512, table[np.clip(512 - k, 0, 512)], -table[np.clip(k - 512, 0, 512)])
    out_i = np.clip((block_i * cos_k + block_q * sin_k + 64) >> 7, -127, 127)
    out_q = np.clip((block_q * cos_k - block_i * sin_k + 64) >> 7, -127, 127)
    return out_i, out_q


def blank_flags(rng, length, duty):
    """Blank flags of pulses 40 to 400 samples long covering about duty of the samples."""
    flags = np.zeros(length, dtype=np.int64)
    if duty <= 0:
        return flags
    position = int(rng.integers(0, 400))
    while position < length:
        width = int(rng.integers(40, 401))
        flags[position:position + width] = 1
        position += width + int(rng.integers(1, 2 * round(width / duty)))
    return flags


def stimulus(args):
    rng = np.random.default_rng(SEED)
    khz, ms = args.khz, args.ms
    fs = khz * 1e3
    length = khz * ms
    mask = int(args.mask, 16)
    slots = [s for s in range(14) if mask >> s & 1]
    base, spacing, word = slot_word(slots[0], khz, args.first)
    tone = (word / 2**32) * fs + TONE_OFFSET_HZ
    m = np.arange(length)
    signal = TONE_AMPLITUDE * np.exp(2j * np.pi * tone * m / fs + 0.3j)
    signal += rng.normal(0, NOISE_SIGMA, length) + 1j * rng.normal(0, NOISE_SIGMA, length)
    code_i = np.clip(np.floor(signal.real / 2), -8, 7).astype(np.int64)
    code_q = np.clip(np.floor(signal.imag / 2), -8, 7).astype(np.int64)
    codes = ((code_q & 0xF) << 4) | (code_i & 0xF)
    flags = blank_flags(rng, length, args.blank_duty)
    codes = np.where(flags, 0, codes)
    rate = round(2**32 * 1024e3 / fs * args.rate_scale)
    acc_i, _ = accumulate(codes, flags, word, rate, BLOCK * ms)
    shift = max(0, round(math.log2(np.sqrt(np.mean(acc_i.astype(np.float64)**2)) / OUTPUT_RMS)) - args.louder)
    with open(args.out + ".stim", "w") as handle:
        handle.write("\n".join(f"{(f << 8) | c:03x}" for c, f in zip(codes, flags)) + "\n")
    params = dict(khz=khz, ms=ms, mask=mask, rate=rate, shift=shift, base=base, spacing=spacing, slots=slots,
                  first=args.first, rate_scale=args.rate_scale)
    with open(args.out + ".json", "w") as handle:
        json.dump(params, handle)
    print(f"+KHZ={khz} +MS={ms} +MASK={mask:x} +RATE={rate:x} +SHIFT={shift} +BASE={base:x} +SPACING={spacing:x} "
          f"+FIRST={args.first & 0x1F:x}")


def check(args):
    with open(args.out + ".json") as handle:
        params = json.load(handle)
    with open(args.out + ".stim") as handle:
        words = np.array([int(line, 16) for line in handle if line.strip()], dtype=np.int64)
    codes, flags = words & 0xFF, (words >> 8) & 1
    got = {}
    clipped_got = {}
    with open(args.out + ".out") as handle:
        for line in handle:
            if line.startswith("clipped"):
                _, slot, count = line.split()
                clipped_got[int(slot)] = int(count)
                continue
            slot, rotated, block, value_i, value_q = (int(v) for v in line.split())
            got.setdefault((slot, rotated, block), []).append((value_i, value_q))
    ms = params["ms"]
    failures = 0
    compared = 0
    for slot in params["slots"]:
        _, _, word = slot_word(slot, params["khz"], params["first"])
        acc_i, acc_q = accumulate(codes, flags, word, params["rate"], BLOCK * ms)
        out_i, out_q = shift_round(acc_i, params["shift"]), shift_round(acc_q, params["shift"])
        want = clipped_count(acc_i, acc_q, params["shift"])
        if clipped_got.get(slot) != want:
            print(f"FAIL: slot {slot} offered with {clipped_got.get(slot)} clipped outputs, expected {want}")
            failures += 1
        else:
            print(f"slot {slot}: {want} clipped outputs")
        for block in range(ms):
            plain = (out_i[block * BLOCK:(block + 1) * BLOCK], out_q[block * BLOCK:(block + 1) * BLOCK])
            for rotated, (ref_i, ref_q) in enumerate((plain, rotate(*plain))):
                samples = np.array(got.get((slot, rotated, block), []), dtype=np.int64).reshape(-1, 2)
                if samples.shape[0] != BLOCK:
                    print(f"FAIL: slot {slot} block {block} rotate {rotated}: {samples.shape[0]} samples")
                    failures += 1
                    continue
                wrong = np.nonzero((samples[:, 0] != ref_i) | (samples[:, 1] != ref_q))[0]
                compared += BLOCK
                if wrong.size:
                    k = wrong[0]
                    print(f"FAIL: slot {slot} block {block} rotate {rotated}: {wrong.size} samples differ, "
                          f"first k={k} got ({samples[k, 0]}, {samples[k, 1]}) expected ({ref_i[k]}, {ref_q[k]})")
                    failures += 1
    # The tone sits 3 kHz above the first slot, so every plain 1 ms block peaks in bin 3.
    # A rate word off the sample rate moves the tone off a bin, and only the exact check runs.
    slot = params["slots"][0]
    tone_blocks = ms if params.get("rate_scale", 1.0) == 1.0 else 0
    if tone_blocks == 0:
        print(f"tone check not run: rate word scaled by {params['rate_scale']}")
    for block in range(tone_blocks):
        samples = np.array(got.get((slot, 0, block), []), dtype=np.int64).reshape(-1, 2)
        if samples.shape[0] != BLOCK:
            continue
        spectrum = np.abs(np.fft.fft(samples[:, 0] + 1j * samples[:, 1]))**2
        peak = int(np.argmax(spectrum))
        ratio = 10 * np.log10(spectrum[peak] / np.sort(spectrum)[-2])
        if peak != 3 or ratio < 10.0:
            print(f"FAIL: tone of slot {slot} block {block} peaks in bin {peak}, {ratio:.1f} dB above the next")
            failures += 1
        else:
            print(f"slot {slot} block {block}: tone in bin 3, {ratio:.1f} dB above the next bin")
    print(f"{compared} samples compared, {int(flags.sum())} input samples flagged, shift {params['shift']}, "
          f"rate 0x{params['rate']:08x}")
    if compared == 0:
        failures += 1
    print("PASS" if failures == 0 else f"FAIL: {failures} mismatching blocks or counts")
    return 0 if failures == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    make = sub.add_parser("stimulus")
    make.add_argument("--khz", type=int, required=True)
    make.add_argument("--ms", type=int, required=True)
    make.add_argument("--mask", required=True)
    make.add_argument("--first", type=int, default=FIRST_SLOT)
    make.add_argument("--rate-scale", type=float, default=1.0)
    make.add_argument("--louder", type=int, default=0, help="shift steps below the one for the nominal level")
    make.add_argument("--blank-duty", type=float, default=0.0, help="share of samples flagged by the blanker")
    make.add_argument("--out", required=True)
    test = sub.add_parser("check")
    test.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.command == "stimulus":
        stimulus(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
