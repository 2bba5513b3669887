#!/usr/bin/env python3
"""Stimulus and float checks of the jsh_fft testbench.

gen:   writes the input frames (with gaps and resets) and the bit-exact expected
       outputs of the three DUTs of tb_fft (forward, inverse, and an inverse fed
       by the forward output) from the model in fft_model.py.
check: reads what tb_fft captured and compares each output frame with NumPy's
       FFT of the input within the bound E of the specification, and the round
       trip with the input.
"""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from fft_model import N, FftModel, Overflow, reference  # noqa: E402

LATENCY = 1050


def code_chips():
    """GLONASS ranging code, 511 chips of 1 + x^5 + x^9 from all ones, as +-1."""
    reg = [1] * 9
    chips = []
    for _ in range(511):
        chips.append(reg[6])
        fb = reg[4] ^ reg[8]
        reg = [fb] + reg[:8]
    return np.array([1 - 2 * c for c in chips], dtype=float)


CODE = code_chips()


def quantize(z, amp):
    """Round to integers, keeping every modulus at most amp."""
    q = np.round(z.real) + 1j * np.round(z.imag)
    mag = np.abs(q)
    over = mag > amp
    if over.any():
        z2 = z.copy()
        z2[over] = z[over] * (amp - 1.0) / np.abs(z[over])
        q = np.round(z2.real) + 1j * np.round(z2.imag)
    return [(int(v.real), int(v.imag)) for v in q]


def make_frame(kind, rng, amp):
    n = np.arange(N)
    if kind == 'zero':
        z = np.zeros(N, dtype=complex)
    elif kind == 'noise':
        # uniform in the disc of radius amp
        r = amp * np.sqrt(rng.random(N))
        z = r * np.exp(2j * np.pi * rng.random(N))
    elif kind == 'gauss':
        z = (rng.normal(size=N) + 1j * rng.normal(size=N)) * amp / 4.5
    elif kind == 'impulse':
        z = np.zeros(N, dtype=complex)
        k = int(rng.choice([0, 1, 511, 512, 1023, int(rng.integers(N))]))
        z[k] = amp * np.exp(2j * np.pi * rng.random())
    elif kind == 'impulses':
        z = np.zeros(N, dtype=complex)
        for k in rng.integers(0, N, size=5):
            z[k] += amp / 5 * np.exp(2j * np.pi * rng.random())
    elif kind == 'tone':
        f = float(rng.integers(N)) if rng.random() < 0.5 else rng.random() * N
        z = amp * np.exp(1j * (2 * np.pi * f * n / N + 2 * np.pi * rng.random()))
    elif kind == 'dc':
        z = np.full(N, amp * np.exp(2j * np.pi * rng.random()))
    elif kind == 'alternate':
        z = amp * np.exp(1j * np.pi * n) * (1 + 1j) / np.sqrt(2)
    elif kind == 'code':
        # 511 chips per ms resampled to 1,024 samples per ms, code phase, Doppler
        # in kHz bins and noise
        phase = rng.random() * 511
        chip = np.floor((n * 511.0 / N + phase) % 511).astype(int)
        doppler = rng.uniform(-5, 5)
        snr = rng.choice([0.0, 0.3, 1.0])
        z = CODE[chip] * np.exp(2j * np.pi * doppler * n / N)
        z = z + snr * (rng.normal(size=N) + 1j * rng.normal(size=N))
        z = z * amp / (np.abs(z).max() + 1e-9)
    elif kind == 'code_plain':
        # the local code as the correlator transforms it: real +-amp
        chip = np.floor(n * 511.0 / N).astype(int)
        z = CODE[chip] * amp + 0j
    elif kind == 'bb8':
        # 8-bit baseband samples as the acquisition front writes them
        re = np.clip(np.round(rng.normal(size=N) * 40), -127, 127)
        im = np.clip(np.round(rng.normal(size=N) * 40), -127, 127)
        z = re + 1j * im
        amp = max(amp, 180)
    else:
        raise ValueError(kind)
    return quantize(z, amp)


TESTS = {
    # name: (frame kinds, gap style, resets)
    'random': (['noise', 'gauss', 'noise', 'tone', 'impulse', 'code'], 'mixed', False),
    'struct': (['impulse', 'impulses', 'tone', 'dc', 'alternate', 'code', 'code_plain', 'bb8',
                'zero', 'noise'], 'mixed', False),
    'gaps': (['noise', 'gauss', 'tone'], 'edges', False),
    'reset': (['noise', 'gauss', 'tone'], 'mixed', True),
    'roundtrip': (['gauss', 'code', 'bb8', 'gauss', 'tone'], 'mixed', False),
    'overflow': (['dc'], 'mixed', False),
}

DELAYS = [1, 2, 4, 8, 16, 32, 64, 128, 256, 512]


def gap_list(style, rng, frames):
    if style == 'edges':
        edges = [0, 0, 1, 2, 3]
        for d in DELAYS[4:]:
            edges += [d - 1, d, d + 1]
        edges += [LATENCY - 1, LATENCY, LATENCY + 1, 1030, 2200]
        out = [0]
        while len(out) < frames:
            out.append(int(rng.choice(edges)))
        return out
    out = [int(rng.integers(0, 20))]
    for _ in range(frames - 1):
        r = rng.random()
        if r < 0.55:
            out.append(0)
        elif r < 0.8:
            out.append(int(rng.integers(1, 8)))
        elif r < 0.95:
            out.append(int(rng.integers(8, 700)))
        else:
            out.append(int(rng.integers(700, 2500)))
    return out


def builds(args):
    """The three DUTs: forward, inverse, round trip (inverse of forward)."""
    return {
        'fwd': FftModel(0, data_w=args.data_w, scale=args.fwd_scale, strict=not args.overflow),
        'inv': FftModel(1, data_w=args.data_w, scale=args.inv_scale, strict=not args.overflow),
        'rt': FftModel(1, data_w=args.data_w, scale=args.rt_scale, strict=not args.overflow),
    }


def gen(args):
    rng = np.random.default_rng(args.seed * 7919 + sum(map(ord, args.test)))
    kinds, style, resets = TESTS[args.test]
    frames = args.frames
    m = builds(args)
    amp = min(m['fwd'].safe_input(), m['inv'].safe_input())
    if args.overflow:
        # leaves the contract on purpose: full-scale components
        amp = (1 << (args.data_w - 1)) - 1
    gaps = gap_list(style, rng, frames)
    os.makedirs(args.work, exist_ok=True)
    stim = []
    exp = {k: [] for k in m}
    for f in range(frames):
        kind = kinds[f % len(kinds)] if f < len(kinds) else str(rng.choice(kinds))
        a = amp
        while True:
            data = make_frame(kind, rng, a)
            try:
                outs = {'fwd': m['fwd'].run(data), 'inv': m['inv'].run(data)}
                outs['rt'] = m['rt'].run(outs['fwd']) if args.roundtrip else outs['inv']
                break
            except Overflow:
                # only the round trip can leave the contract; halve and redraw
                a = a / 2
        rst = 0
        cut = 0
        if resets and f > 0 and rng.random() < 0.35:
            rst = int(rng.integers(1, 4))
        elif resets and rng.random() < 0.2:
            cut = int(rng.integers(1, N))
        stim.append((gaps[f], rst, cut, kind, data))
        for k in m:
            exp[k].append(outs[k])
    with open(os.path.join(args.work, 'stim.txt'), 'w') as fh:
        fh.write(f'{frames}\n')
        for gap, rst, cut, kind, data in stim:
            fh.write(f'{gap} {rst} {cut} {kind}\n')
            for r, i in data:
                fh.write(f'{r} {i}\n')
    for k in m:
        with open(os.path.join(args.work, f'exp_{k}.txt'), 'w') as fh:
            for out in exp[k]:
                for r, i in out:
                    fh.write(f'{r} {i}\n')
    print(f'gen: test {args.test} seed {args.seed}: {frames} frames, amplitude {amp:.0f}, '
          f'gaps {sorted(set(gaps))[:12]}, resets {sum(1 for s in stim if s[1])}, '
          f'cut frames {sum(1 for s in stim if s[2])}')


def read_frames(path):
    frames = {}
    with open(path) as fh:
        for line in fh:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == 'frame':
                cur = []
                frames[int(parts[1])] = cur
            else:
                cur.append((int(parts[1]), int(parts[2]), int(parts[3])))
    return frames


def check(args):
    m = builds(args)
    with open(os.path.join(args.work, 'stim.txt')) as fh:
        count = int(fh.readline())
        inputs = []
        for _ in range(count):
            fh.readline()
            inputs.append([tuple(map(int, fh.readline().split())) for _ in range(N)])
    fails = 0
    checked = 0
    worst = {}
    for k in ('fwd', 'inv', 'rt'):
        if k == 'rt' and not args.roundtrip:
            continue
        got = read_frames(os.path.join(args.work, f'out_{k}.txt'))
        for f, samples in sorted(got.items()):
            if len(samples) != N and args.test == 'reset':
                # cut by a reset; tb_fft checked that it had to be
                continue
            if len(samples) != N:
                print(f'FAIL: {k} frame {f} has {len(samples)} samples')
                fails += 1
                continue
            data = inputs[f]
            idx = np.array([s[0] for s in samples])
            out = np.array([complex(s[1], s[2]) for s in samples])
            mdl = m[k]
            want_idx = np.array([mdl.out_index(p) for p in range(N)])
            if (idx != want_idx).any():
                print(f'FAIL: {k} frame {f} output order')
                fails += 1
            if k == 'rt':
                fwd = m['fwd']
                fwd.run(data)
                e_fwd = fwd.error_bound(fwd.twiddle_max)
                y = [(int(v.real), int(v.imag)) for v in
                     np.array([complex(*s[1:]) for s in read_frames(
                         os.path.join(args.work, 'out_fwd.txt'))[f]])]
                mdl.run(y)
                bound = mdl.error_bound(mdl.twiddle_max) + 2 ** mdl.unscaled() * 1.0002 * e_fwd
                ref = np.array([complex(*v) for v in data])
                gain = 2.0 ** (10 - bin(args.fwd_scale).count('1') - bin(args.rt_scale).count('1'))
                ref = ref * gain
            else:
                mdl.run(data)
                bound = mdl.error_bound(mdl.twiddle_max)
                ref = reference(data, mdl.inverse, mdl.scale)
            err = np.abs(out - ref)
            worst[k] = max(worst.get(k, (0, 0, 0)), (err.max() / bound, err.max(), bound))
            checked += 1
            if err.max() > bound:
                print(f'FAIL: {k} frame {f}: error {err.max():.3f} over the bound {bound:.3f}')
                fails += 1
    for k, (ratio, e, b) in worst.items():
        print(f'check: {k}: worst error {e:.3f} against bound {b:.3f} ({100 * ratio:.0f}%)')
    if checked == 0:
        print('FAIL: no frame checked')
        fails += 1
    if fails:
        print(f'FAIL: {fails} float checks failed')
        sys.exit(1)
    print(f'PASS: {checked} frames within the error bound of NumPy')


def main():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument('cmd', choices=['gen', 'check'])
    p.add_argument('--test', default='random', choices=sorted(TESTS))
    p.add_argument('--seed', type=int, default=1)
    p.add_argument('--frames', type=int, default=12)
    p.add_argument('--work', required=True)
    p.add_argument('--fwd-scale', type=lambda s: int(s, 0), default=0x3FF)
    p.add_argument('--inv-scale', type=lambda s: int(s, 0), default=0x3FF)
    p.add_argument('--rt-scale', type=lambda s: int(s, 0), default=0x000)
    p.add_argument('--roundtrip', action='store_true')
    p.add_argument('--data-w', type=int, default=16)
    p.add_argument('--overflow', action='store_true')
    args = p.parse_args()
    if args.cmd == 'gen':
        gen(args)
    else:
        check(args)


if __name__ == '__main__':
    main()
