import zlib

import numpy as np

BAUD = 30.72e9
WAVELENGTH = 1550e-9
LIGHT = 299792458.0
NOMINAL = 128.0
SYM_MIN = -512
SYM_MAX = 511
GUARD = 64


def stream(seed, name):
    return np.random.default_rng([int(seed), zlib.crc32(name.encode())])


def training_nibbles(rng, count):
    return rng.integers(0, 16, count)


def nibbles_to_symbols(nibbles):
    # bit set for -1: bits 0 and 1 are I and Q of X, bits 2 and 3 of Y
    bits = (np.asarray(nibbles)[:, None] >> np.arange(4)) & 1
    d = 1 - 2 * bits
    return d[:, 0] + 1j * d[:, 1], d[:, 2] + 1j * d[:, 3]


def haar_su2(rng):
    a, b, c, d = rng.normal(size=4)
    norm = np.sqrt(a * a + b * b + c * c + d * d)
    alpha = (a + 1j * b) / norm
    beta = (c + 1j * d) / norm
    return np.array([[alpha, -np.conj(beta)], [beta, np.conj(alpha)]])


def quantize(values):
    return np.clip(np.floor(values + 0.5), SYM_MIN, SYM_MAX).astype(np.int64)


class Draw:
    """One burst's channel: fiber, carrier and receiver front end."""

    def __init__(self, rng, offset=None, offset_max=3e9, dgd=None, dispersion=None, swap=False,
                 skew=None, amp_db=None, phase_deg=None, jones=None, common=None):
        self.offset = rng.uniform(-offset_max, offset_max) if offset is None else float(offset)
        self.dgd = rng.uniform(0, 15e-12) if dgd is None else float(dgd)
        self.dispersion = rng.uniform(0, 340.0) if dispersion is None else float(dispersion)
        self.common = rng.uniform(0, 2 * np.pi) if common is None else float(common)
        if jones is None:
            self.jones_in = haar_su2(rng)
            self.jones_out = haar_su2(rng)
        else:
            self.jones_in = np.eye(2)
            self.jones_out = np.asarray(jones, dtype=complex)
        if swap:
            self.jones_out = np.array([[0, 1], [1, 0]]) @ self.jones_out
        self.skew = rng.uniform(-2e-12, 2e-12, 2) if skew is None else np.asarray(skew, float)
        self.amp_db = rng.uniform(-0.5, 0.5, 2) if amp_db is None else np.asarray(amp_db, float)
        self.phase_deg = (rng.uniform(-3, 3, 2) if phase_deg is None
                          else np.asarray(phase_deg, float))

    def step(self):
        """true offset as a phase step, turns per symbol"""
        return self.offset / BAUD

    def fiber(self, freq):
        # response at baseband frequency freq, 2x2 per bin
        beta = np.pi * WAVELENGTH ** 2 * self.dispersion * 1e-3 / LIGHT
        cd = np.exp(-1j * beta * freq ** 2)
        half = np.pi * freq * self.dgd
        delay = np.zeros((len(freq), 2, 2), dtype=complex)
        delay[:, 0, 0] = np.exp(-1j * half)
        delay[:, 1, 1] = np.exp(1j * half)
        response = np.einsum("ij,fjk,kl->fil", self.jones_out, delay, self.jones_in)
        return np.exp(1j * self.common) * cd[:, None, None] * response

    def linear(self, z):
        """received tributaries (4, N) from the rotated transmit signal z (2, N), noiseless"""
        count = z.shape[1]
        size = 1 << int(np.ceil(np.log2(count + 2 * GUARD)))
        padded = np.zeros((2, size), dtype=complex)
        padded[:, GUARD:GUARD + count] = z
        freq = np.fft.fftfreq(size, 1 / BAUD)

        # the fiber acts before the carrier offset, so in the rotated frame its response moves by it
        spectrum = np.fft.fft(padded, axis=1)
        response = self.fiber(freq - self.offset)
        pol = np.fft.ifft(np.einsum("fij,jf->if", response, spectrum), axis=1)

        out = np.zeros((4, size))
        for p in range(2):
            i = pol[p].real
            q = np.fft.ifft(np.fft.fft(pol[p].imag) * np.exp(-2j * np.pi * freq * self.skew[p])).real
            gain = 10 ** (self.amp_db[p] / 40)
            psi = np.radians(self.phase_deg[p])
            out[2 * p] = gain * i
            out[2 * p + 1] = (np.sin(psi) * i + np.cos(psi) * q) / gain
        return out[:, GUARD:GUARD + count]

    def response(self, span=24):
        """4x4 real response g[l][a, b] of tributary a to rotated input tributary b at lag l - span"""
        count = 2 * span + 1
        g = np.zeros((count, 4, 4))
        for b in range(4):
            z = np.zeros((2, count), dtype=complex)
            z[b // 2, span] = 1 if b % 2 == 0 else 1j
            g[:, :, b] = self.linear(z).T
        return g


class Channel:
    def __init__(self, seed, name, linewidth=100e3, offset_max=3e9):
        self.rng = stream(seed, name)
        self.linewidth = linewidth
        self.offset_max = offset_max

    def draw(self, **options):
        options.setdefault("offset_max", self.offset_max)
        return Draw(self.rng, **options)

    def phases(self, count, draw):
        """carrier phase of each symbol in radians, offset plus laser phase noise"""
        variance = 2 * np.pi * self.linewidth / BAUD
        walk = np.cumsum(self.rng.normal(0.0, np.sqrt(variance), count))
        walk -= walk[0]
        return 2 * np.pi * draw.step() * np.arange(count) + walk

    def burst(self, training, payload, snr_db=None, draw=None, gain=1.0, **options):
        """A burst of len(training) training symbols then payload random QPSK symbols.

        training holds the 4-bit reference of each training symbol. snr_db is Es/N0 per symbol
        and polarization (None for no noise). gain above 1 clips at full scale. Returns the
        received tributaries (4, N) as integers and a dict with the truth."""
        draw = draw or self.draw(**options)
        dx, dy = nibbles_to_symbols(training)
        count = len(training) + payload
        sx = np.concatenate([dx, self.qpsk(payload)])
        sy = np.concatenate([dy, self.qpsk(payload)])
        theta = self.phases(count, draw)
        z = NOMINAL * np.stack([sx, sy]) * np.exp(1j * theta)
        x = gain * draw.linear(z)
        sigma = 0.0
        if snr_db is not None:
            sigma = gain * NOMINAL / np.sqrt(10 ** (snr_db / 10))
            x = x + sigma * self.rng.normal(size=x.shape)
        truth = dict(draw=draw, theta=theta, symbols=np.stack([sx, sy]), sigma=sigma, gain=gain,
                     step=draw.step(), training=len(training))
        return quantize(x), truth

    def qpsk(self, count):
        return (1 - 2 * self.rng.integers(0, 2, count)) + 1j * (1 - 2 * self.rng.integers(0, 2, count))

    def noise(self, count, sigma=NOMINAL):
        return quantize(sigma * self.rng.normal(size=(4, count)))

    @staticmethod
    def zeros(count):
        return np.zeros((4, count), dtype=np.int64)
