#!/usr/bin/env python3
"""Bit-exact CW notch cascade, its float theory, jammed scenarios and the figures of the CW notch chapter."""

import argparse
import math
import multiprocessing
import sys

import numpy as np

import acq_signal

DATA_MIN = -(1 << 17)
DATA_MAX = (1 << 17) - 1
GRAD_BITS = 37
POWER_MASK = (1 << 43) - 1
WORD = 1 << 32
TABLE_SIZE = 1024
SAMPLE_RATE = 20.0e6
CHIP_RATE = 511.0e3
MODE_OFF, MODE_FIXED, MODE_ADAPTIVE, MODE_AUTOMATIC = range(4)

COS_TABLE = [int(round(16384.0 * math.cos(2.0 * math.pi * i / TABLE_SIZE))) for i in range(TABLE_SIZE)]
SIN_TABLE = [int(round(16384.0 * math.sin(2.0 * math.pi * i / TABLE_SIZE))) for i in range(TABLE_SIZE)]


def word_of_hz(hz, rate=SAMPLE_RATE):
    return int(math.floor(hz / rate * WORD + 0.5)) % WORD


def hz_of_word(w, rate=SAMPLE_RATE):
    signed = w - WORD if w >= WORD // 2 else w
    return signed * rate / WORD


def coefficient(w):
    """a_re and a_im of a frequency word, in units of 2^-14."""
    index = w >> 22
    d24 = (((w >> 6) & 0xFFFF) * 25736) >> 14
    c = COS_TABLE[index]
    s = SIN_TABLE[index]
    return c - ((s * d24 + (1 << 23)) >> 24), s + ((c * d24 + (1 << 23)) >> 24)


def clamp(value, low, high):
    return low if value < low else high if value > high else value


def wrap_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Section:
    """One notch section with its settings in force, state and detector."""

    def __init__(self):
        self.mode = MODE_OFF
        self.k = 5
        self.m = 3
        self.l = 12
        self.t = 128
        self.w = 0
        self.detect = False
        self.pin = 0
        self.pout = 0
        self.clear()

    def clear(self):
        self.xp_re = self.xp_im = 0
        self.yp_re = self.yp_im = 0
        self.grad = 0
        self.sum_in = self.sum_out = self.count = 0

    def load(self, ctrl, freq):
        self.mode = ctrl & 3
        self.k = max(2, (ctrl >> 4) & 0xF)
        self.m = (ctrl >> 8) & 0x1F
        self.l = max(8, (ctrl >> 20) & 0xF)
        self.t = (ctrl >> 24) & 0xFF
        if not (ctrl >> 16) & 1:
            self.w = freq
        self.clear()
        self.detect = False

    def process(self, x_re, x_im):
        """One sample: returns the output, whether the section applied and a rising detector."""
        if self.mode == MODE_OFF:
            return x_re, x_im, False, False
        a_re, a_im = coefficient(self.w)
        k = self.k
        u_re = self.yp_re - (self.yp_re >> k) - self.xp_re
        u_im = self.yp_im - (self.yp_im >> k) - self.xp_im
        p_re = (a_re * u_re - a_im * u_im + (1 << 13)) >> 14
        p_im = (a_re * u_im + a_im * u_re + (1 << 13)) >> 14
        y_re = clamp(x_re + p_re, DATA_MIN, DATA_MAX)
        y_im = clamp(x_im + p_im, DATA_MIN, DATA_MAX)
        g = wrap_signed(y_re * p_im - y_im * p_re, GRAD_BITS)

        applies = self.mode != MODE_AUTOMATIC or self.detect
        if self.mode >= MODE_ADAPTIVE:
            self.w = (self.w + (self.grad >> self.m)) % WORD
        self.grad = g
        self.xp_re, self.xp_im, self.yp_re, self.yp_im = x_re, x_im, y_re, y_im

        rose = False
        self.sum_in = (self.sum_in + ((x_re * x_re + x_im * x_im) >> 8)) & POWER_MASK
        self.sum_out = (self.sum_out + ((y_re * y_re + y_im * y_im) >> 8)) & POWER_MASK
        self.count += 1
        if self.count == 1 << self.l:
            detect = 256 * self.sum_out < self.t * self.sum_in
            rose = detect and not self.detect
            self.detect = detect
            self.pin = self.sum_in >> self.l
            self.pout = self.sum_out >> self.l
            self.sum_in = self.sum_out = self.count = 0

        if applies:
            return y_re, y_im, True, rose
        return x_re, x_im, False, rose


class Cascade:
    """The two sections of a band with staging, commit, bypass, gain and requantization."""

    def __init__(self, sections=2):
        self.sections = [Section() for _ in range(sections)]
        self.staged_ctrl = [0x80C00350] * sections
        self.staged_freq = [0] * sections
        self.staged_gain = 256
        self.gain = 256
        self.pending = None
        self.saturated = 0
        self.rises = 0
        self.notched = False
        self.bypassed = False

    def stage(self, section, ctrl=None, freq=None):
        if ctrl is not None:
            k = max(2, (ctrl >> 4) & 0xF)
            l = max(8, (ctrl >> 20) & 0xF)
            self.staged_ctrl[section] = (ctrl & 0xFF01_1F03) | (k << 4) | (l << 20)
        if freq is not None:
            self.staged_freq[section] = freq % WORD

    def commit(self, at, index_now=None):
        """Returns "", "LATE" or "BUSY" as the write is judged."""
        if self.pending is not None:
            return "BUSY"
        if index_now is not None and at < index_now:
            return "LATE"
        self.pending = (at, list(self.staged_ctrl), list(self.staged_freq), self.staged_gain)
        return ""

    def process(self, index, c_re, c_im, first_after_break=False, in_cal=False):
        """One formatted sample (canonical codes); returns the output codes and the notched flag."""
        if self.pending is not None and index >= self.pending[0]:
            _, ctrls, freqs, gain = self.pending
            for section, ctrl, freq in zip(self.sections, ctrls, freqs):
                section.load(ctrl, freq)
            self.gain = gain
            self.pending = None
        if first_after_break:
            for section in self.sections:
                section.clear()
        self.bypassed = in_cal
        if in_cal:
            self.notched = False
            return c_re, c_im, False

        x_re = (2 * c_re + 1) * 256
        x_im = (2 * c_im + 1) * 256
        notched = False
        for section in self.sections:
            x_re, x_im, applied, rose = section.process(x_re, x_im)
            notched |= applied
            if rose:
                self.rises += 1
        self.notched = notched
        if not notched:
            return c_re, c_im, False
        raw_re = (x_re * self.gain) >> 17
        raw_im = (x_im * self.gain) >> 17
        out_re = clamp(raw_re, -8, 7)
        out_im = clamp(raw_im, -8, 7)
        if (out_re != raw_re or out_im != raw_im) and self.saturated < WORD - 1:
            self.saturated += 1
        return out_re, out_im, True


def ctrl_word(mode, k=5, m=3, l=12, t=128, keep=False):
    return mode | (k << 4) | (m << 8) | (int(keep) << 16) | (l << 20) | (t << 24)


# Float theory

def response(distance, k):
    """H of one section at a distance (radians per sample) from its zero."""
    r = 1.0 - 2.0 ** -k
    z = np.exp(-1j * np.asarray(distance))
    return (1.0 - z) / (1.0 - r * z)


def group_delay(distance, k):
    r = 1.0 - 2.0 ** -k
    return 0.5 + r * (np.cos(distance) - r) / (1.0 - 2.0 * r * np.cos(distance) + r * r)


def code_spectrum(f, rate=SAMPLE_RATE, aliases=40):
    s = np.sinc(f / CHIP_RATE) ** 2
    for n in range(1, aliases):
        s += np.sinc((f + n * rate) / CHIP_RATE) ** 2 + np.sinc((f - n * rate) / CHIP_RATE) ** 2
    return s


def theory_loss_db(distance_hz, k, rate=SAMPLE_RATE):
    """Correlation loss of a BPSK(1) GLONASS code through one section, white noise."""
    f = np.linspace(-rate / 2, rate / 2, 400001)[:-1]
    s = code_spectrum(f, rate)
    h = response(2.0 * np.pi * (f - distance_hz) / rate, k)
    ratio = np.abs(np.sum(h * s)) ** 2 / (np.sum(s) * np.sum(np.abs(h) ** 2 * s))
    return -10.0 * np.log10(ratio)


def float_section(x, w, k):
    """The same recursion in floats with the exact coefficient, for comparison."""
    a = np.exp(2j * np.pi * w / WORD)
    r = 1.0 - 2.0 ** -k
    y = np.empty_like(x)
    xp = yp = 0.0
    for n, value in enumerate(x):
        y[n] = value + a * (r * yp - xp)
        xp, yp = value, y[n]
    return y


# Scenario synthesis

def adc_codes(z, width, noise):
    """Canonical codes of a complex analog signal in v units: the nearest odd level, clipped."""
    top = 1 << (width - 1)

    def part(x):
        return np.clip(np.floor(x / 2.0), -top, top - 1).astype(np.int64)
    return part(z.real), part(z.imag)


def jammed(rng, count, width, noise, tones, sat=None, rate=SAMPLE_RATE):
    """Noise of sigma `noise` per component (v units), CW tones given as (hz, dB over the noise power
    per sample) and an optional satellite (hz, dB over the noise power, code phase in chips)."""
    n = np.arange(count)
    z = noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    for hz, db in tones:
        amplitude = math.sqrt(2.0 * noise * noise * 10.0 ** (db / 10.0))
        z += amplitude * np.exp(1j * (2.0 * np.pi * hz / rate * n + rng.uniform(0, 2 * np.pi)))
    if sat is not None:
        z += satellite(n, sat, noise, rate)
    return adc_codes(z, width, noise)


def satellite(n, sat, noise, rate=SAMPLE_RATE):
    hz, db, chips = sat
    amplitude = math.sqrt(2.0 * noise * noise * 10.0 ** (db / 10.0))
    chip = np.floor(chips + n * CHIP_RATE / rate).astype(np.int64) % acq_signal.CODE_CHIPS
    return amplitude * acq_signal.CODE[chip] * np.exp(2j * np.pi * hz / rate * n)


def run_section(codes_re, codes_im, ctrl, freq, gain=256, trace_every=0):
    """One section (section 1 off) over a stream; returns output codes, the section and w trace."""
    cascade = Cascade()
    cascade.stage(0, ctrl=ctrl, freq=freq)
    cascade.staged_gain = gain
    cascade.commit(0)
    out_re = np.empty(len(codes_re), dtype=np.int64)
    out_im = np.empty(len(codes_re), dtype=np.int64)
    trace = []
    section = cascade.sections[0]
    for index, (c_re, c_im) in enumerate(zip(codes_re.tolist(), codes_im.tolist())):
        out_re[index], out_im[index], _ = cascade.process(index, c_re, c_im)
        if trace_every and index % trace_every == 0:
            trace.append(section.w)
    return out_re, out_im, cascade, trace


def section_line(codes_re, codes_im, ctrl, freq, tone_hz, settle, rate=SAMPLE_RATE):
    """Tone line at the section's input and output (x and y), after `settle` samples."""
    section = Section()
    section.load(ctrl, freq)
    count = len(codes_re)
    xs = np.empty(count, dtype=complex)
    ys = np.empty(count, dtype=complex)
    ws = np.empty(count, dtype=np.int64)
    for index, (c_re, c_im) in enumerate(zip(codes_re.tolist(), codes_im.tolist())):
        x_re = (2 * c_re + 1) * 256
        x_im = (2 * c_im + 1) * 256
        y_re, y_im, _, _ = section.process(x_re, x_im)
        xs[index] = complex(x_re, x_im)
        ys[index] = complex(y_re, y_im)
        ws[index] = section.w
    rot = np.exp(-2j * np.pi * tone_hz / rate * np.arange(count))
    line_in = abs(np.mean(xs[settle:] * rot[settle:])) ** 2
    line_out = abs(np.mean(ys[settle:] * rot[settle:])) ** 2
    return line_in, line_out, ws


def converged_after(ws, tone_hz, limit_hz=50.0e3, rate=SAMPLE_RATE):
    """Seconds until w stays within limit_hz of the tone, or None if it does not stay."""
    distance = np.abs(np.array([hz_of_word((w - word_of_hz(tone_hz, rate)) % WORD, rate) for w in ws]))
    outside = np.nonzero(distance > limit_hz)[0]
    if outside.size == 0:
        return 0.0
    if outside[-1] == len(ws) - 1:
        return None
    return (outside[-1] + 1) / rate


# Figures

SETTINGS = {4: dict(noise=3.0, k=5, m=3, l=12), 2: dict(noise=1.0, k=5, m=0, l=12)}


def suppression_job(job):
    width, k, tone_db, tone_hz, seed = job
    setting = SETTINGS[width]
    rng = np.random.default_rng(seed)
    count = 60000
    codes = jammed(rng, count, width, setting["noise"], [(tone_hz, tone_db)])
    ctrl = ctrl_word(MODE_ADAPTIVE, k=k, m=setting["m"], l=setting["l"])
    start = word_of_hz(tone_hz + 300.0e3)
    line_in, line_out, ws = section_line(*codes, ctrl, start, tone_hz, settle=count // 2)
    return 10.0 * math.log10(line_in / max(line_out, 1e-30)), converged_after(ws, tone_hz)


def convergence_job(job):
    width, k, tone_db, tone_hz, start_hz, seconds, seed = job
    setting = SETTINGS[width]
    rng = np.random.default_rng(seed)
    count = int(seconds * SAMPLE_RATE)
    codes = jammed(rng, count, width, setting["noise"], [(tone_hz, tone_db)])
    ctrl = ctrl_word(MODE_ADAPTIVE, k=k, m=setting["m"], l=setting["l"])
    _, _, ws = section_line(*codes, ctrl, word_of_hz(start_hz), tone_hz, settle=count - 1)
    return converged_after(ws, tone_hz)


def loss_job(job):
    """C/N0 loss of a satellite through a fixed section at a distance from its carrier, no tone.
    Returns the loss at the section output y and after the requantization with the gain."""
    width, k, distance_hz, gain, seed, count = job
    noise = SETTINGS[width]["noise"]
    rng = np.random.default_rng(seed)
    n = np.arange(count)
    carrier_hz = 1.0e6
    z_noise = noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    z_sat = satellite(n, (carrier_hz, -20.0, 0.0), noise)
    reference = np.conj(z_sat) / np.abs(z_sat)
    ctrl = ctrl_word(MODE_FIXED, k=k)
    freq = word_of_hz(carrier_hz + distance_hz)
    period = 20000
    blocks = count // period

    def stream(z, point):
        codes_re, codes_im = adc_codes(z, width, noise)
        if point == "input":
            return (2 * codes_re + 1) + 1j * (2 * codes_im + 1)
        if point == "section":
            section = Section()
            section.load(ctrl, freq)
            out = np.empty(count, dtype=complex)
            for index, (c_re, c_im) in enumerate(zip(codes_re.tolist(), codes_im.tolist())):
                y_re, y_im, _, _ = section.process((2 * c_re + 1) * 256, (2 * c_im + 1) * 256)
                out[index] = complex(y_re, y_im)
            return out
        out_re, out_im, _, _ = run_section(codes_re, codes_im, ctrl, freq, gain=gain)
        return (2 * out_re + 1) + 1j * (2 * out_im + 1)

    ratio = {}
    for point in ("input", "section", "output"):
        with_sat = stream(z_noise + z_sat, point)
        alone = stream(z_noise, point)
        signal = np.mean(((with_sat - alone) * reference)[: blocks * period].reshape(blocks, period).sum(axis=1))
        # Noise of a coherent period, from the noise-only stream against the code at many shifts
        noise_corr = [(alone * np.roll(reference, shift * 40))[: blocks * period].reshape(blocks, period).sum(axis=1)
                      for shift in range(0, 511, 7)]
        ratio[point] = abs(signal) ** 2 / np.var(np.concatenate(noise_corr))
    return (10.0 * math.log10(ratio["input"] / ratio["section"]),
            10.0 * math.log10(ratio["input"] / ratio["output"]))


def figures(args):
    jobs = max(1, args.jobs)
    pool = multiprocessing.Pool(jobs)
    print("CW notch figures at 20 MS/s, one section in use (make -C dv/unit/notch figures_truth)")
    print()

    print("Tone suppression (line at the section input over output, 1.5 ms after a start 300 kHz off)")
    cases = [(width, k, db, hz, args.seed + i)
             for width in (4, 2) for k in (4, 5) for db in (10.0, 15.0, 20.0)
             for i, hz in enumerate((1.37e6, -4.21e6))]
    results = pool.map(suppression_job, cases)
    worst = {}
    for (width, k, db, hz, _), (sup, conv) in zip(cases, results):
        print(f"  {width} bits K={k} tone {db:4.1f} dB at {hz / 1e6:+.2f} MHz: {sup:6.1f} dB")
        key = width
        worst[key] = min(worst.get(key, 1e9), sup)
    for width in (4, 2):
        verdict = "meets" if worst[width] >= 30.0 else "MISSES"
        print(f"  worst at {width} bits: {worst[width]:.1f} dB, target 30 dB: {verdict}")
    print()

    print("Convergence (time until w stays within 50 kHz of the tone)")
    tone_hz = 2.13e6
    near = [(width, k, db, tone_hz, tone_hz + off, 0.004, args.seed + 100 + i)
            for width in (4, 2) for k in (4, 5) for db in (10.0, 20.0)
            for i, off in enumerate((-2.5e6, -1.0e6, 0.5e6, 2.5e6))]
    far = [(width, 4, db, tone_hz, tone_hz + off, 0.025, args.seed + 200 + i)
           for width in (4, 2) for db in (10.0, 20.0)
           for i, off in enumerate((-9.9e6, -6.0e6, 4.0e6, 7.87e6))]
    for title, cases, target in (("start within 2.5 MHz", near, 2.0e-3), ("any start, K=4", far, 20.0e-3)):
        results = pool.map(convergence_job, cases)
        worst = 0.0
        missed = 0
        for (width, k, db, _, start, _, _), seconds in zip(cases, results):
            text = "not converged" if seconds is None else f"{seconds * 1e3:6.3f} ms"
            print(f"  {title}: {width} bits K={k} tone {db:4.1f} dB, start {(start - tone_hz) / 1e6:+.2f} MHz: {text}")
            if seconds is None:
                missed += 1
            else:
                worst = max(worst, seconds)
        verdict = "meets" if missed == 0 and worst <= target else "MISSES"
        print(f"  {title}: worst {worst * 1e3:.3f} ms, {missed} not converged, target {target * 1e3:.0f} ms: {verdict}")
    print()

    print("C/N0 loss, K=5, section fixed at a distance from the carrier, no tone")
    print("  (at the section output y, and after the requantization with the gain G)")
    distances = (0.0, 250.0e3, 562.5e3, 1125.0e3)
    cases = [(width, 5, d, gain, args.seed + 300 + i, args.loss_samples)
             for width, gains in ((4, (256, 320)), (2, (512, 640))) for gain in gains
             for i, d in enumerate(distances)]
    results = pool.map(loss_job, cases)
    for (width, k, d, gain, _, _), (at_section, at_output) in zip(cases, results):
        theory = theory_loss_db(d, k)
        verdict = "meets" if abs(at_output - theory) <= 0.5 else "MISSES"
        print(f"  {width} bits at {d / 1e3:7.1f} kHz: y {at_section:5.2f} dB, G={gain} {at_output:5.2f} dB, "
              f"theory {theory:4.2f} dB: {verdict}")
    pool.close()


def theory(args):
    print("Theory of one section at 20 MS/s")
    for k in (4, 5, 6, 8):
        losses = " / ".join(f"{theory_loss_db(d, k):.2f}" for d in (0.0, 250.0e3, 562.5e3, 1125.0e3))
        print(f"  K={k}: C/N0 loss at 0 / 250 / 562.5 / 1125 kHz: {losses} dB")
    for k in (4, 6, 8):
        for d in (100.0e3, 250.0e3, 562.5e3, 1125.0e3, 2250.0e3):
            distance = 2.0 * math.pi * d / SAMPLE_RATE
            h = response(distance, k)
            print(f"  K={k} at {d / 1e3:7.1f} kHz: {20 * math.log10(abs(h)):5.2f} dB, "
                  f"{math.degrees(np.angle(h)):5.1f} deg, {group_delay(distance, k) / SAMPLE_RATE * 1e9:6.1f} ns")
    worst = 0.0
    for w in range(0, WORD, WORD // 4099):
        a_re, a_im = coefficient(w)
        exact = 2.0 * math.pi * w / WORD
        worst = max(worst, abs(math.atan2(a_im, a_re) - math.atan2(math.sin(exact), math.cos(exact))))
    print(f"  coefficient angle error over 4,100 words: at most {worst:.2e} rad")

    # The fixed-point section against the float recursion with the exact coefficient
    rng = np.random.default_rng(args.seed)
    codes_re, codes_im = jammed(rng, 20000, 4, 3.0, [(1.37e6, 15.0)])
    x = ((2 * codes_re + 1) + 1j * (2 * codes_im + 1)).astype(complex)
    w = word_of_hz(1.37e6)
    section = Section()
    section.load(ctrl_word(MODE_FIXED, k=5), w)
    y = np.array([complex(*section.process(int(re) * 256, int(im) * 256)[:2])
                  for re, im in zip((2 * codes_re + 1).tolist(), (2 * codes_im + 1).tolist())]) / 256.0
    error = np.max(np.abs(y - float_section(x, w, 5)))
    print(f"  fixed-point section against the float one, 20,000 samples at 4 bits: at most {error:.3f} v")


# Vector export for the SystemVerilog model's self-test and the unit testbench

def export(args):
    """Random settings, commits, breaks and a calibration interval over a jammed stream, with the
    model's output per sample. One line per sample:
    index c_re c_im brk cal out_re out_im notched w0 w1 detect saturated rises."""
    rng = np.random.default_rng(args.seed)
    count = args.samples
    width = 4 if args.seed % 2 else 2
    noise = SETTINGS[width]["noise"]
    tones = [(rng.uniform(-8e6, 8e6), rng.uniform(10, 20)), (rng.uniform(-8e6, 8e6), rng.uniform(5, 15))]
    codes_re, codes_im = jammed(rng, count, width, noise, tones)
    cascade = Cascade()
    events = {}
    at = 0
    m_low = 2 if width == 4 else 0
    while at < count:
        settings = []
        for s in range(2):
            tone_hz = tones[s][0] + rng.uniform(-400e3, 400e3)
            freq = word_of_hz(tone_hz) if rng.uniform() < 0.7 else int(rng.integers(0, WORD))
            settings.append((int(rng.choice([3, 3, 2, 1, 0])), int(rng.integers(2, 7)),
                             int(rng.integers(m_low, m_low + 3)), int(rng.integers(0, 10)),
                             int(rng.integers(96, 256)), int(rng.integers(0, 2)), freq))
        events[at] = settings + [int(rng.integers(128, 1024))]
        at += int(rng.integers(count // 8, count // 3))
    breaks = set(int(b) for b in rng.integers(1, count, 3))
    cal_start = int(rng.integers(count // 4, count // 2))
    cal_end = cal_start + int(rng.integers(50, 500))
    lines = [f"# generated by dv/scripts/notch_truth.py export --seed {args.seed} --samples {count}"]
    for index in range(count):
        if index in events:
            *settings, gain = events[index]
            for s, (mode, k, m, l, t, keep, freq) in enumerate(settings):
                cascade.stage(s, ctrl=ctrl_word(mode, k=k, m=m, l=l, t=t, keep=keep), freq=freq)
                lines.append(f"# stage {s} {ctrl_word(mode, k=k, m=m, l=l, t=t, keep=keep)} {freq}")
            cascade.staged_gain = gain
            lines.append(f"# gain {gain}")
            lines.append(f"# commit {index}")
            cascade.commit(index)
        brk = index in breaks
        cal = cal_start <= index < cal_end
        out_re, out_im, notched = cascade.process(index, int(codes_re[index]), int(codes_im[index]), brk, cal)
        detect = sum(int(s.detect) << i for i, s in enumerate(cascade.sections))
        lines.append(f"{index} {codes_re[index]} {codes_im[index]} {int(brk)} {int(cal)} {out_re} {out_im} "
                     f"{int(notched)} {cascade.sections[0].w} {cascade.sections[1].w} {detect} "
                     f"{cascade.saturated} {cascade.rises}")
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{args.out}: {count} samples, {width} bits, {len(events)} commits, {cascade.rises} detector rises, "
          f"{cascade.saturated} saturated")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=("figures", "theory", "export"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--samples", type=int, default=4000)
    parser.add_argument("--loss-samples", type=int, default=600_000)
    parser.add_argument("--out", default="notch_vectors.txt")
    args = parser.parse_args()
    if args.command == "figures":
        theory(args)
        print()
        figures(args)
    elif args.command == "theory":
        theory(args)
    else:
        export(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
