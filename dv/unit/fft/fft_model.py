"""Bit-exact model of jsh_fft, written from the FFT section of
the Acquisition chapter (the in-place array algorithm), and the error bound
of that section.

Values are Python ints, so nothing here depends on NumPy's integer widths.
"""

import math

N = 1024
LOG2N = 10
FRAC = 14  # twiddle fraction bits


def _round_half_up(x):
    return math.floor(x + 0.5)


def twiddle_cs(e):
    """C[e], S[e]: round(2^14 cos), round(2^14 sin) of 2 pi e / 1024."""
    ang = 2.0 * math.pi * e / N
    return _round_half_up((1 << FRAC) * math.cos(ang)), _round_half_up((1 << FRAC) * math.sin(ang))


TW = [twiddle_cs(e) for e in range(N)]

BR2 = (0, 2, 1, 3)


def bitrev(v, bits=LOG2N):
    r = 0
    for _ in range(bits):
        r = (r << 1) | (v & 1)
        v >>= 1
    return r


class Overflow(Exception):
    pass


class FftModel:
    """One build of jsh_fft. run() takes a list of 1,024 (re, im) int pairs in
    the input order and returns the 1,024 output pairs in output order."""

    def __init__(self, inverse, data_w=16, scale=0x3FF, strict=False):
        self.inverse = bool(inverse)
        self.w = data_w
        self.scale = scale
        self.strict = strict
        self.overflows = 0
        self.twiddle_max = []  # largest modulus entering each twiddle pass, dataflow order

    def wrap(self, v):
        lo = -(1 << (self.w - 1))
        m = 1 << self.w
        r = ((v - lo) % m) + lo
        if r != v:
            self.overflows += 1
            if self.strict:
                raise Overflow(v)
        return r

    def rnd(self, s, v):
        """Result of radix-2 stage s from the exact sum or difference v."""
        if (self.scale >> s) & 1:
            v = (v + 1) >> 1
        return self.wrap(v)

    def twiddle(self, x, e):
        c, s = TW[e]
        xr, xi = x
        if self.inverse:  # times C + jS
            re = xr * c - xi * s
            im = xi * c + xr * s
        else:  # times C - jS
            re = xr * c + xi * s
            im = xi * c - xr * s
        half = 1 << (FRAC - 1)
        return (self.wrap((re + half) >> FRAC), self.wrap((im + half) >> FRAC))

    def _twiddle_pass(self, x, p):
        m = N >> (2 * p)
        d = m // 4
        self.twiddle_max.append(max(math.hypot(*v) for v in x))
        for b in range(0, N, m):
            for q in range(4):
                for n in range(d):
                    e = (n * BR2[q]) << (2 * p)
                    x[b + q * d + n] = self.twiddle(x[b + q * d + n], e)

    def run(self, data):
        assert len(data) == N
        x = [(int(r), int(i)) for r, i in data]
        self.twiddle_max = []
        if not self.inverse:
            s = 0
            for p in range(5):
                m = N >> (2 * p)
                d = m // 4
                # BF2I, span 2D
                for b in range(0, N, m):
                    for a in range(2 * d):
                        (ur, ui), (vr, vi) = x[b + a], x[b + a + 2 * d]
                        x[b + a] = (self.rnd(s, ur + vr), self.rnd(s, ui + vi))
                        x[b + a + 2 * d] = (self.rnd(s, ur - vr), self.rnd(s, ui - vi))
                s += 1
                # BF2II, span D, -j on the lower input of the second half
                for b in range(0, N, m):
                    for h in range(2):
                        base = b + 2 * d * h
                        for a in range(d):
                            (ur, ui), (vr, vi) = x[base + a], x[base + a + d]
                            if h:
                                vr, vi = vi, -vr
                            x[base + a] = (self.rnd(s, ur + vr), self.rnd(s, ui + vi))
                            x[base + a + d] = (self.rnd(s, ur - vr), self.rnd(s, ui - vi))
                s += 1
                if p < 4:
                    self._twiddle_pass(x, p)
        else:
            s = 0
            for p in range(4, -1, -1):
                m = N >> (2 * p)
                d = m // 4
                if p < 4:
                    self._twiddle_pass(x, p)
                # BF2II transposed, span D, +j on the difference of the second half
                for b in range(0, N, m):
                    for h in range(2):
                        base = b + 2 * d * h
                        for a in range(d):
                            (ur, ui), (vr, vi) = x[base + a], x[base + a + d]
                            dr, di = ur - vr, ui - vi
                            if h:
                                dr, di = -di, dr
                            x[base + a] = (self.rnd(s, ur + vr), self.rnd(s, ui + vi))
                            x[base + a + d] = (self.rnd(s, dr), self.rnd(s, di))
                s += 1
                # BF2I, span 2D
                for b in range(0, N, m):
                    for a in range(2 * d):
                        (ur, ui), (vr, vi) = x[b + a], x[b + a + 2 * d]
                        x[b + a] = (self.rnd(s, ur + vr), self.rnd(s, ui + vi))
                        x[b + a + 2 * d] = (self.rnd(s, ur - vr), self.rnd(s, ui - vi))
                s += 1
        return x

    def out_index(self, pos):
        """Natural index of the output at position pos."""
        return pos if self.inverse else bitrev(pos)

    def in_index(self, pos):
        """Natural index of the input at position pos."""
        return bitrev(pos) if self.inverse else pos

    # Error bound of the specification

    def stage_order(self):
        """Dataflow list of ('bf', s) and ('tw', k) items."""
        items = []
        if not self.inverse:
            for p in range(5):
                items += [('bf', 2 * p), ('bf', 2 * p + 1)]
                if p < 4:
                    items.append(('tw', p))
        else:
            for p in range(4, -1, -1):
                if p < 4:
                    items.append(('tw', p))
                items += [('bf', 8 - 2 * p), ('bf', 9 - 2 * p)]
        return items

    def gain_after(self):
        """For each dataflow item, 2^(unscaled stages after it)."""
        items = self.stage_order()
        gains = []
        for i in range(len(items)):
            g = 0
            for kind, s in items[i + 1:]:
                if kind == 'bf' and not (self.scale >> s) & 1:
                    g += 1
            gains.append(2 ** g)
        return items, gains

    def unscaled(self):
        return sum(1 for s in range(10) if not (self.scale >> s) & 1)

    def error_bound(self, tw_in_max=None, in_max=None):
        """Bound on |output - exact DFT / 2^scaled| for each output, complex modulus.

        tw_in_max: the largest modulus entering each twiddle pass (dataflow order);
        when None it is bounded from in_max, the largest input modulus."""
        items, gains = self.gain_after()
        k = 1.0 + EPS_W
        bound = 0.0
        tw = 0
        g_so_far = 0
        for (kind, s), g in zip(items, gains):
            if kind == 'bf':
                if (self.scale >> s) & 1:
                    bound += RND * g * k ** 4
                else:
                    g_so_far += 1
            else:
                if tw_in_max is not None:
                    m = tw_in_max[tw]
                else:
                    m = (in_max + RND * 10) * 2 ** g_so_far * k ** 4
                bound += (RND + EPS_W * m) * g * k ** 4
                tw += 1
        return bound

    def safe_input(self):
        """Largest input modulus A for which no value can wrap:
        (A + 10) * 2^G * 1.0002 <= 2^(W-1) - 1."""
        return ((1 << (self.w - 1)) - 1) / (2 ** self.unscaled() * 1.0002) - 10


# Largest twiddle coefficient error |W_quantized - W| and largest rounding error
EPS_W = max(math.hypot(TW[e][0] / (1 << FRAC) - math.cos(2 * math.pi * e / N),
                       TW[e][1] / (1 << FRAC) - math.sin(2 * math.pi * e / N)) for e in range(N))
RND = 0.5 * math.sqrt(2.0)


def reference(data, inverse, scale):
    """Float result in output order: NumPy's transform of the natural-order
    input, divided by 2 for every scaled stage, read out in output order."""
    import numpy as np
    nat = np.zeros(N, dtype=complex)
    mdl = FftModel(inverse, scale=scale)
    for pos, (r, i) in enumerate(data):
        nat[mdl.in_index(pos)] = complex(r, i)
    if inverse:
        y = np.fft.ifft(nat) * N
    else:
        y = np.fft.fft(nat)
    y = y / 2 ** bin(scale & 0x3FF).count('1')
    return np.array([y[mdl.out_index(pos)] for pos in range(N)])
