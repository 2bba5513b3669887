"""GLONASS code, symbols and noisy baseband of one slot, shared by the acquisition scripts."""

import numpy as np

CODE_CHIPS = 511
CHIP_RATE = 511.0e3
BB_RATE = 1.024e6
SYMBOL_MS = 10


def ranging_code():
    """Chips 0 to 510 of the ranging code as +1 and -1, stage 7 of the register from all ones."""
    state = 0x1FF
    chips = np.empty(CODE_CHIPS)
    for k in range(CODE_CHIPS):
        chips[k] = -1.0 if (state >> 6) & 1 else 1.0
        feedback = ((state >> 4) ^ (state >> 8)) & 1
        state = ((state << 1) & 0x1FF) | feedback
    return chips


CODE = ranging_code()


def lowpass(taps, cutoff):
    """Windowed-sinc lowpass, cutoff in cycles per sample, unity gain at DC."""
    n = np.arange(taps) - (taps - 1) / 2.0
    h = np.sinc(2.0 * cutoff * n) * np.blackman(taps)
    return h / np.sum(h)


class Satellite:
    def __init__(self, code_chips, doppler_hz, cn0_dbhz, carrier_cycles=0.0,
                 symbols=None, epoch_in_symbol=0, rf_hz=1602.0e6):
        self.code_chips = code_chips
        self.doppler_hz = doppler_hz
        self.cn0_dbhz = cn0_dbhz
        self.carrier_cycles = carrier_cycles
        self.symbols = symbols if symbols is not None else np.ones(8)
        self.epoch_in_symbol = epoch_in_symbol
        self.rf_hz = rf_hz

    def waveform(self, t):
        """Complex signal at times t (seconds), with amplitude for unit noise per component
        at the sample rate of t."""
        chips = self.code_chips + CHIP_RATE * t * (1.0 + self.doppler_hz / self.rf_hz)
        epochs = np.floor(chips / CODE_CHIPS).astype(np.int64)
        index = np.floor(chips).astype(np.int64) % CODE_CHIPS
        symbol = self.symbols[(self.epoch_in_symbol + epochs) // SYMBOL_MS]
        phase = 2.0 * np.pi * (self.carrier_cycles + self.doppler_hz * t)
        return CODE[index] * symbol * np.exp(1j * phase)


def baseband(rng, sats, ms, oversample=16, taps=255, cutoff_hz=480.0e3):
    """Baseband at 1,024 samples per ms after an ideal mixer: satellites and complex
    Gaussian noise synthesized at a multiple of the rate, then lowpass filtered and
    decimated. Noise is one per component before the filter."""
    rate = BB_RATE * oversample
    count = int(round(ms * 1.0e-3 * rate))
    t = np.arange(count + taps - 1) / rate
    x = (rng.standard_normal(t.size) + 1j * rng.standard_normal(t.size))
    for sat in sats:
        amplitude = np.sqrt(2.0 * 10.0 ** (sat.cn0_dbhz / 10.0) / rate)
        x += amplitude * sat.waveform(t - (taps - 1) / 2.0 / rate)
    h = lowpass(taps, cutoff_hz / rate)
    y = np.convolve(x, h, mode="valid")
    return y[::oversample], np.sqrt(np.sum(h * h))


def random_symbols(rng, count):
    """10 ms symbols of 50 bit/s data XORed with the meander, as +1 and -1."""
    bits = rng.integers(0, 2, (count + 1) // 2 + 1)
    meander = np.tile([0, 1], bits.size)
    data = np.repeat(bits, 2) ^ meander
    return 1.0 - 2.0 * data[:count]
