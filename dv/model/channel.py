import zlib

import numpy as np

NOMINAL = 128.0
SYM_LIMIT = 512


def stream(seed, name):
    return np.random.default_rng([int(seed), zlib.crc32(name.encode())])


def sync_symbols(word):
    bits = np.array([(word >> b) & 1 for b in range(128)], dtype=np.int64)
    i = 1 - 2 * bits[0::2]
    q = 1 - 2 * bits[1::2]
    return i + 1j * q


def qpsk(rng, count):
    i = 1 - 2 * rng.integers(0, 2, count)
    q = 1 - 2 * rng.integers(0, 2, count)
    return (i + 1j * q) / np.sqrt(2)


def quantize(values):
    i = np.clip(np.floor(values.real + 0.5), -SYM_LIMIT, SYM_LIMIT - 1).astype(np.int64)
    q = np.clip(np.floor(values.imag + 0.5), -SYM_LIMIT, SYM_LIMIT - 1).astype(np.int64)
    return i, q


class Channel:
    def __init__(self, seed, name, baud=30.72e9, linewidth=100e3):
        self.rng = stream(seed, name)
        self.baud = baud
        self.linewidth = linewidth

    def phases(self, count, freq):
        step = 2 * np.pi * self.linewidth / self.baud
        wiener = np.cumsum(self.rng.normal(0.0, np.sqrt(step), count))
        wiener -= wiener[0]
        k = np.arange(count)
        return 2 * np.pi * freq / self.baud * k + wiener

    def burst(self, count, snr_db=None, freq=0.0, sync_word=None, sync_offset=0, scale=1.0, static=None):
        # snr_db is Es/N0 per symbol and polarization, and None leaves the burst noiseless
        data = [qpsk(self.rng, count), qpsk(self.rng, count)]
        if sync_word is not None:
            word = sync_symbols(sync_word) / np.sqrt(2)
            first = 64 * sync_offset
            span = max(0, min(64, count - first))
            for pol in data:
                pol[first:first + span] = word[:span]
        common = self.phases(count, freq)
        if static is None:
            static = self.rng.uniform(0, 2 * np.pi, 2)
        amplitude = NOMINAL * np.sqrt(2) * scale
        out = []
        for pol, theta in zip(data, static):
            signal = amplitude * pol * np.exp(1j * (common + theta))
            if snr_db is not None:
                sigma = amplitude / np.sqrt(2 * 10 ** (snr_db / 10))
                signal = signal + sigma * (self.rng.normal(size=count) + 1j * self.rng.normal(size=count))
            out.append(signal)
        return out[0], out[1]

    def noise(self, count, sigma=NOMINAL):
        return tuple(sigma * (self.rng.normal(size=count) + 1j * self.rng.normal(size=count))
                     for _ in range(2))

    def burst_int(self, *args, **kwargs):
        x, y = self.burst(*args, **kwargs)
        return quantize(x), quantize(y)

    def noise_int(self, count, sigma=NOMINAL):
        x, y = self.noise(count, sigma)
        return quantize(x), quantize(y)
