"""Fixed-point FFT correlator of the acquisition chapter in NumPy, vectorized over blocks.

It repeats the arithmetic of the reference model's acquisition classes so that the
detection statistics can run many trials. dv/unit/fft_detect checks the two against
each other on the trials that also run on the design.
"""

import numpy as np

from acq_front import TAPS

N = 1024
CELLS = 2 * N
PEAKS = 4
R_ORDER = (0, 2, 1, 3)


def bitrev(k, bits=10):
    out = 0
    for _ in range(bits):
        out = (out << 1) | (k & 1)
        k >>= 1
    return out


BITREV = np.array([bitrev(k) for k in range(N)])
ANGLE = 2.0 * np.pi * np.arange(N) / N
TW_C = np.floor(16384.0 * np.cos(ANGLE) + 0.5).astype(np.int64)
TW_S = np.floor(16384.0 * np.sin(ANGLE) + 0.5).astype(np.int64)


def wrap(v, width):
    half = 1 << (width - 1)
    return ((v + half) & ((1 << width) - 1)) - half


class Fft:
    """Fixed-point transform of frames in the last axis: x is (re, im) int64 arrays."""

    def __init__(self, inverse=False, scale=0x3FF, width=16):
        self.inverse = inverse
        self.scale = scale
        self.width = width
        self.wraps = 0

    def round(self, v, stage):
        r = (v + 1) >> 1 if (self.scale >> stage) & 1 else v
        w = wrap(r, self.width)
        self.wraps += int(np.count_nonzero(w != r))
        return w

    def twiddle_exponents(self, p):
        d = (N >> (2 * p)) // 4
        n = np.arange(d)
        e = np.concatenate([n * R_ORDER[q] for q in range(4)]) * (4 ** p)
        return np.tile(e, N // (4 * d))

    def twiddle(self, re, im, p):
        e = self.twiddle_exponents(p)
        c = TW_C[e]
        s = TW_S[e]
        if self.inverse:
            r = (re * c - im * s + 8192) >> 14
            i = (im * c + re * s + 8192) >> 14
        else:
            r = (re * c + im * s + 8192) >> 14
            i = (im * c - re * s + 8192) >> 14
        wr = wrap(r, self.width)
        wi = wrap(i, self.width)
        self.wraps += int(np.count_nonzero(wr != r) + np.count_nonzero(wi != i))
        return wr, wi

    def bf2i(self, re, im, p, stage):
        shape = re.shape
        m = N >> (2 * p)
        d = m // 4
        re = re.reshape(shape[:-1] + (N // m, 2, 2 * d))
        im = im.reshape(shape[:-1] + (N // m, 2, 2 * d))
        ur, vr = re[..., 0, :], re[..., 1, :]
        ui, vi = im[..., 0, :], im[..., 1, :]
        out_r = np.stack([self.round(ur + vr, stage), self.round(ur - vr, stage)], axis=-2)
        out_i = np.stack([self.round(ui + vi, stage), self.round(ui - vi, stage)], axis=-2)
        return out_r.reshape(shape), out_i.reshape(shape)

    def bf2ii(self, re, im, p, stage):
        shape = re.shape
        m = N >> (2 * p)
        d = m // 4
        re = re.reshape(shape[:-1] + (N // m, 2, 2, d)).copy()
        im = im.reshape(shape[:-1] + (N // m, 2, 2, d)).copy()
        ur, vr = re[..., 0, :], re[..., 1, :]
        ui, vi = im[..., 0, :], im[..., 1, :]
        if not self.inverse:
            # h = 1 rotates v by -j before the butterfly
            vr[..., 1, :], vi[..., 1, :] = vi[..., 1, :].copy(), -vr[..., 1, :].copy()
            sr, si = ur + vr, ui + vi
            dr, di = ur - vr, ui - vi
        else:
            # h = 1 rotates the difference by +j
            sr, si = ur + vr, ui + vi
            dr, di = ur - vr, ui - vi
            dr[..., 1, :], di[..., 1, :] = -di[..., 1, :].copy(), dr[..., 1, :].copy()
        out_r = np.stack([self.round(sr, stage), self.round(dr, stage)], axis=-2)
        out_i = np.stack([self.round(si, stage), self.round(di, stage)], axis=-2)
        return out_r.reshape(shape), out_i.reshape(shape)

    def __call__(self, re, im):
        re = np.asarray(re, dtype=np.int64)
        im = np.asarray(im, dtype=np.int64)
        if not self.inverse:
            for p in range(5):
                re, im = self.bf2i(re, im, p, 2 * p)
                re, im = self.bf2ii(re, im, p, 2 * p + 1)
                if p < 4:
                    re, im = self.twiddle(re, im, p)
        else:
            for p in range(4, -1, -1):
                if p < 4:
                    re, im = self.twiddle(re, im, p)
                re, im = self.bf2ii(re, im, p, 2 * (4 - p))
                re, im = self.bf2i(re, im, p, 2 * (4 - p) + 1)
        return re, im


EXCISION_SHIFT = 3
EXCISION_CAP = 1 << 18
# Cleared only by the loss breakdown, to measure what the excision costs
EXCISE = True


def excise(re, im, i, q):
    """Blocks of a row in order: zero a bin above T = min(E / 8, 2^18), E the block's energy,
    or above T / 2 in this block and the one before."""
    if not EXCISE:
        return re, im
    energy = np.sum(i * i + q * q, axis=-1, keepdims=True)
    limit = np.minimum(energy >> EXCISION_SHIFT, EXCISION_CAP)
    power = re * re + im * im
    keep = power <= limit
    loud = power > (limit >> 1)
    keep[1:] &= ~(loud[1:] & loud[:-1])
    return np.where(keep, re, 0), np.where(keep, im, 0)


def saturate(v):
    return np.clip(v, -32768, 32767)


def round_away(x):
    return np.where(x >= 0, np.floor(x + 0.5), -np.floor(-x + 0.5)).astype(np.int64)


def code_chip_bits():
    state = 0x1FF
    bits = np.empty(511, dtype=np.int64)
    for k in range(511):
        bits[k] = (state >> 6) & 1
        state = ((state << 1) & 0x1FF) | (((state >> 4) ^ (state >> 8)) & 1)
    return bits


def code_frame():
    """Band-limited code: half the tap-weighted chips around each output sample."""
    n = np.arange(N)[:, None]
    j = np.arange(256)[None, :]
    chips = ((128 * (n - 2) + 2 * j + 1) * 511 // 131072) % 511
    signs = 1 - 2 * code_chip_bits()[chips]
    return np.sum(TAPS[None, :] * signs, axis=1) // 2


def code_spectrum():
    out_re, out_im = Fft()(code_frame(), np.zeros(N, dtype=np.int64))
    return out_re[BITREV], out_im[BITREV]


K_SIGNED = np.where(np.arange(N) < N // 2, np.arange(N), np.arange(N) - N)
HALF_C = saturate(round_away(32768.0 * np.cos(np.pi * K_SIGNED / N)))
HALF_S = saturate(round_away(32768.0 * np.sin(np.pi * K_SIGNED / N)))
CODE_RE, CODE_IM = code_spectrum()


def row_numbers(doppler_centre, half_rows):
    return [doppler_centre + r - half_rows for r in range(2 * half_rows + 1)]


def accumulate(i_blocks, q_blocks, i_rotated, q_rotated, doppler_centre, half_rows):
    """Final cell powers A (rows, 2048) and row sums S of one slot.

    Blocks are 8-bit I and Q arrays of shape (blocks, 1024), plain and rotated by -500 Hz.
    """
    forward = Fft()
    spectra = {}
    for rotated, (i, q) in enumerate(((i_blocks, q_blocks), (i_rotated, q_rotated))):
        i = np.asarray(i, dtype=np.int64)
        q = np.asarray(q, dtype=np.int64)
        re, im = forward(128 * i, 128 * q)
        spectra[rotated] = excise(re[:, BITREV], im[:, BITREV], i, q)

    rows = row_numbers(doppler_centre, half_rows)
    blocks = i_blocks.shape[0]
    p_re = np.empty((len(rows), blocks, N), dtype=np.int64)
    p_im = np.empty_like(p_re)
    for r, d in enumerate(rows):
        x_re, x_im = spectra[d & 1]
        shift = d >> 1
        c_re = np.roll(CODE_RE, shift)
        c_im = np.roll(CODE_IM, shift)
        p_re[r] = (x_re * c_re + x_im * c_im + 32) >> 6
        p_im[r] = (x_im * c_re - x_re * c_im + 32) >> 6
    q_re = saturate((p_re * HALF_C - p_im * HALF_S + (1 << 14)) >> 15)
    q_im = saturate((p_re * HALF_S + p_im * HALF_C + (1 << 14)) >> 15)

    inverse = Fft(inverse=True)
    power = np.empty((len(rows), blocks, CELLS), dtype=np.int64)
    for cell, (re, im) in enumerate(((p_re, p_im), (q_re, q_im))):
        out_re, out_im = inverse(re[..., BITREV], im[..., BITREV])
        power[..., cell::2] = out_re * out_re + out_im * out_im

    acc = power[:, 0, :].copy()
    for b in range(1, blocks):
        acc = np.minimum(acc + power[:, b, :], (1 << 32) - 1)
    return acc, acc.sum(axis=1), forward.wraps + inverse.wraps


def row_candidates(acc, row_sum, alpha):
    """Top four local maxima of one row that pass CFAR, as (cell, power) in row order."""
    before = np.roll(acc, 1)
    after = np.roll(acc, -1)
    cells = np.nonzero((acc > before) & (acc >= after))[0]
    order = sorted(cells, key=lambda c: (-int(acc[c]), int(c)))[:PEAKS]
    return [(int(c), int(acc[c])) for c in order
            if int(acc[c]) * (1 << 19) > alpha * int(row_sum)]


def merge(entries, cell, row, power, row_sum, doppler):
    def near(e):
        distance = (cell - e["cell"]) % CELLS
        return min(distance, CELLS - distance) <= 4 and abs(row - e["row"]) <= 2

    if any(near(e) and e["power"] >= power for e in entries):
        return entries
    kept = [e for e in entries if not near(e)]
    place = 0
    for k, e in enumerate(kept):
        if e["power"] >= power:
            place = k + 1
    kept.insert(place, {"cell": cell, "row": row, "power": power, "row_sum": row_sum,
                        "doppler": doppler})
    return kept[:PEAKS]


def search_slot(acc, row_sum, rows, alpha):
    entries = []
    for r, d in enumerate(rows):
        for cell, power in row_candidates(acc[r], row_sum[r], alpha):
            entries = merge(entries, cell, r, power, int(row_sum[r]), d)
    return entries


def result_words(entries, slot, clipped=0):
    """Eight 64-bit words of a slot's result record."""
    words = []
    count = len(entries)
    clipped = min(clipped, 8191)
    for e in range(PEAKS):
        if e < count:
            entry = entries[e]
            first = (entry["power"] | (entry["cell"] << 32) | (1 << 47)
                     | ((entry["doppler"] & 0xFFFF) << 48))
            second = entry["row_sum"]
        else:
            first = 0
            second = 0
        words.append(first)
        words.append(second | (slot << 43) | (count << 48) | (clipped << 51))
    return words
