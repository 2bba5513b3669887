#!/usr/bin/env python3
"""Snapshot of a scenario at the ADC, and the front's mixing, resampling and rotation in NumPy."""

import argparse
import os

import numpy as np

import acq_signal


def round_away(x):
    return np.where(x >= 0, np.floor(x + 0.5), -np.floor(-x + 0.5)).astype(np.int64)


P = np.arange(256)
MIX_MAX = 4095
MIX_COS = round_away(127.0 * np.cos(2.0 * np.pi * (P + 0.5) / 256.0))
MIX_SIN = round_away(127.0 * np.sin(2.0 * np.pi * (P + 0.5) / 256.0))


def kernel(d):
    """Kaiser-windowed sinc of the resampler, d in output samples."""
    edge = np.clip(1.0 - (d / 2.0) ** 2, 0.0, None)
    shape = np.sinc(1.05 * d) * np.i0(3.0 * np.sqrt(edge)) / np.i0(3.0)
    return np.where(np.abs(d) < 2.0, shape, 0.0)


TAPS = round_away(511.0 * kernel((np.arange(256) - 127.5) / 64.0))
ROT_SIN = round_away(127.0 * np.sin(np.pi * np.arange(513) / 1024.0))


def rate_word(rate_hz):
    return int(round(2.0 ** 32 * 1.024e6 / rate_hz))


def mix(codes_i, codes_q, slot_word):
    """Mixed samples of one slot from canonical 4-bit codes (signed, -8 to 7)."""
    m = np.arange(codes_i.size, dtype=np.int64)
    v_i = 2 * codes_i.astype(np.int64) + 1
    v_q = 2 * codes_q.astype(np.int64) + 1
    p = ((m * slot_word) & 0xFFFFFFFF) >> 24
    return v_i * MIX_COS[p] + v_q * MIX_SIN[p], v_q * MIX_COS[p] - v_i * MIX_SIN[p]


def accumulate(x, count, rate, taps=TAPS):
    """Tap sums of outputs 0 to count - 1 over the inputs x, exact for integer inputs."""
    t = np.arange(x.size, dtype=np.int64) * rate
    whole = t >> 32
    phase = (t & 0xFFFFFFFF) >> 26
    acc = np.zeros(count)
    for offset in range(-1, 3):
        n = whole + offset
        keep = (n >= 0) & (n < count)
        weights = taps[64 * (2 - offset) + phase[keep]] * x[keep]
        acc += np.bincount(n[keep], weights=weights, minlength=count)
    return acc


def spread(local, inputs, rate, taps=TAPS):
    """Weight of each input in the sum of the outputs times local, over one period of
    len(local) outputs: the correlation with local seen from the input side."""
    t = np.arange(inputs, dtype=np.int64) * rate
    whole = t >> 32
    phase = (t & 0xFFFFFFFF) >> 26
    weight = np.zeros(inputs)
    for offset in range(-1, 3):
        weight += taps[64 * (2 - offset) + phase] * local[(whole + offset) % local.size]
    return weight


def shift_clamp(acc, shift):
    acc = np.rint(acc).astype(np.int64)
    if shift:
        acc = (acc + (1 << (shift - 1))) >> shift
    return np.clip(acc, -127, 127)


def resample_mixed(x_i, x_q, capture_ms, rate, shift):
    """Baseband of one slot from mixed samples: taps, shift and clamp."""
    count = 1024 * capture_ms
    return (shift_clamp(accumulate(x_i, count, rate), shift),
            shift_clamp(accumulate(x_q, count, rate), shift))


def resample(codes_i, codes_q, slot_word, capture_ms, rate, shift):
    """Baseband of one slot from canonical 4-bit codes (signed, -8 to 7)."""
    x_i, x_q = mix(codes_i, codes_q, slot_word)
    return resample_mixed(x_i, x_q, capture_ms, rate, shift)


def noise_gain(rate):
    """Rms of an output over the rms of white inputs, averaged over the tap phases."""
    per_phase = np.sum(TAPS.reshape(4, 64).astype(float) ** 2, axis=0)
    return np.sqrt(np.mean(per_phase) * 2.0 ** 32 / rate)


def rotate(y_i, y_q):
    k = np.arange(y_i.size) % 1024
    s = np.where(k <= 512, ROT_SIN[np.minimum(k, 512)], ROT_SIN[np.clip(1024 - k, 0, 512)])
    c = np.where(k <= 512, ROT_SIN[np.clip(512 - k, 0, 512)], -ROT_SIN[np.clip(k - 512, 0, 512)])
    z_i = np.clip((y_i * c + y_q * s + 64) >> 7, -127, 127)
    z_q = np.clip((y_q * c - y_i * s + 64) >> 7, -127, 127)
    return z_i, z_q


def snapshot(rng, sats, rate_hz, ms, if_hz, step=1.0):
    """2-bit codes of a band at the ADC: satellites at IF plus unit complex noise per component."""
    count = int(round(ms * 1.0e-3 * rate_hz))
    t = np.arange(count) / rate_hz
    x = rng.standard_normal(count) + 1j * rng.standard_normal(count)
    for sat, offset_hz in zip(sats, if_hz):
        amplitude = np.sqrt(2.0 * 10.0 ** (sat.cn0_dbhz / 10.0) / rate_hz)
        x += amplitude * sat.waveform(t) * np.exp(2j * np.pi * offset_hz * t)
    def level(v):
        return np.clip(np.floor(v / step), -2, 1).astype(np.int64)
    return level(x.real), level(x.imag)


def ideal_mix(rng, sats, rate_hz, ms, rate, shift, rms):
    """Mixed samples of a slot with its satellites at baseband: complex Gaussian noise
    scaled so that the baseband noise is rms LSB per part, rounded to integers."""
    count = int(round(ms * 1.0e-3 * rate_hz))
    t = np.arange(count) / rate_hz
    x = rng.standard_normal(count) + 1j * rng.standard_normal(count)
    for sat in sats:
        x += np.sqrt(2.0 * 10.0 ** (sat.cn0_dbhz / 10.0) / rate_hz) * sat.waveform(t)
    scale = rms * 2.0 ** shift / noise_gain(rate)
    def part(v):
        return np.clip(np.rint(v * scale), -MIX_MAX, MIX_MAX).astype(np.int64)
    return part(x.real), part(x.imag)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rate-hz", type=float, default=20.0e6)
    parser.add_argument("--ms", type=int, default=4)
    parser.add_argument("--slot-word", type=lambda s: int(s, 0), default=0x0147_AE14)
    parser.add_argument("--shift", type=int, default=14)
    parser.add_argument("--cn0", type=float, default=50.0)
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    slot_if = args.slot_word * args.rate_hz / 2.0 ** 32
    sat = acq_signal.Satellite(code_chips=rng.uniform(0, 511), doppler_hz=rng.uniform(-4000, 4000),
                               cn0_dbhz=args.cn0, carrier_cycles=rng.uniform(0, 1))
    codes_i, codes_q = snapshot(rng, [sat], args.rate_hz, args.ms, [slot_if])
    rate = rate_word(args.rate_hz)
    y_i, y_q = resample(codes_i, codes_q, args.slot_word, args.ms, rate, args.shift)
    z_i, z_q = rotate(y_i, y_q)

    os.makedirs(args.output, exist_ok=True)
    with open(os.path.join(args.output, "snapshot.hex"), "w", encoding="ascii") as out:
        for ci, cq in zip(codes_i, codes_q):
            out.write(f"{((int(cq) & 15) << 4) | (int(ci) & 15):02x}\n")
    with open(os.path.join(args.output, "baseband.hex"), "w", encoding="ascii") as out:
        for values in zip(y_i, y_q, z_i, z_q):
            out.write("".join(f"{int(v) & 0xFF:02x}" for v in values) + "\n")
    lag = (-sat.code_chips * 1024.0 / 511.0) % 1024.0
    with open(os.path.join(args.output, "truth.txt"), "w", encoding="ascii") as out:
        out.write(f"{args.ms} {args.slot_word} {rate} {args.shift} {2.0 * lag:.3f} "
                  f"{sat.doppler_hz:.3f}\n")
    print(f"{codes_i.size} samples, rate word 0x{rate:08x}, truth cell {2.0 * lag:.2f}, "
          f"doppler {sat.doppler_hz:.1f} Hz, baseband rms {np.std(y_i):.1f}")


if __name__ == "__main__":
    main()
