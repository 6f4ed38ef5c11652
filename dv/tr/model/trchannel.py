import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

_EQ_MODEL = str(Path(__file__).resolve().parents[2] / "eq" / "model")
if _EQ_MODEL not in sys.path:
    sys.path.append(_EQ_MODEL)

import channel as eqchannel  # noqa: E402
from channel import BAUD, nibbles_to_symbols, quantize  # noqa: E402

ROLLOFF = 0.2
NOMINAL = 128.0
OVERSAMPLE = 64
SPAN = 24


def rc_spectrum(f, rolloff=ROLLOFF):
    """raised cosine of unit area at f in baud, so that the pulse is 1 at its centre"""
    f = np.abs(np.asarray(f, dtype=float))
    low = (1 - rolloff) / 2
    high = (1 + rolloff) / 2
    edge = 0.5 * (1 + np.cos(np.pi / rolloff * (f - low)))
    return np.where(f <= low, 1.0, np.where(f < high, edge, 0.0))


def rrc_spectrum(f, rolloff=ROLLOFF):
    return np.sqrt(rc_spectrum(f, rolloff))


def level_amplitude(level_db):
    """symbol-centre amplitude of each real part at a level in dB of nominal"""
    return NOMINAL * 10 ** (level_db / 20)


@dataclass
class BurstSpec:
    start: float
    length: int
    pattern: np.ndarray
    level_db: float = 0.0
    snr_db: float = None
    ppm: float = 0.0
    draw: object = None
    clip_gain: float = 1.0
    noise_margin: int = 0
    symbols: np.ndarray = field(default=None, repr=False)


@dataclass
class BurstTruth:
    start: float
    first: int
    phase: float
    ppm: float
    level_db: float
    snr_db: float
    dgd: float
    dispersion: float
    offset_hz: float

    def phase_at(self, k):
        """true sampling phase of output symbol k, in symbols, against the symbol time first + k"""
        eps = self.ppm * 1e-6
        return self.start + k / (1 + eps) - self.first - k


class TrChannel:
    """the ADC stream of one scenario: bursts through the fiber and front end, noise, silence"""

    def __init__(self, seed, name, lanes, beats, linewidth=100e3, offset_max=3e9):
        self.eq = eqchannel.Channel(seed, name, linewidth=linewidth, offset_max=offset_max)
        self.rng = self.eq.rng
        self.lanes = lanes
        self.spb = 2 * lanes
        self.beats = beats
        self.samples = beats * self.spb
        self.wave = np.zeros((2, self.samples), dtype=complex)
        self.truths = []

    # channel pieces
    def draw(self, **options):
        return self.eq.draw(**options)

    def qpsk(self, count):
        return np.stack([self.eq.qpsk(count), self.eq.qpsk(count)])

    def pulse(self, draw):
        """2x2 response at OVERSAMPLE points a symbol over +-SPAN symbols, in the carrier's frame"""
        count = 2 * SPAN * OVERSAMPLE
        f = np.fft.fftfreq(count, 1.0 / OVERSAMPLE)
        shift = draw.offset / BAUD
        spectrum = (rrc_spectrum(f + shift) * rrc_spectrum(f))[:, None, None] * draw.fiber(f * BAUD)
        g = np.fft.ifft(spectrum, axis=0) * OVERSAMPLE
        return np.fft.fftshift(g, axes=0)

    def filtered_noise(self, count, n0):
        """complex noise of both polarizations at two samples a symbol, after the matched filter"""
        size = 1 << int(np.ceil(np.log2(count + 64)))
        white = self.rng.normal(size=(2, size)) + 1j * self.rng.normal(size=(2, size))
        white *= np.sqrt(n0)
        f = np.fft.fftfreq(size, 0.5)
        return np.fft.ifft(np.fft.fft(white, axis=1) * rrc_spectrum(f), axis=1)[:, :count]

    def noise(self, first, count, rms):
        """noise alone of rms per real part over samples first to first + count - 1"""
        lo, hi = max(0, first), min(self.samples, first + count)
        if hi > lo:
            self.wave[:, lo:hi] += self.filtered_noise(hi - lo, 2 * rms * rms)

    def add_burst(self, spec):
        draw = spec.draw or self.draw()
        amp = level_amplitude(spec.level_db)
        eps = spec.ppm * 1e-6
        sx, sy = nibbles_to_symbols(spec.pattern)
        count = spec.length
        symbols = spec.symbols
        if symbols is None:
            rest = self.qpsk(max(0, count - len(spec.pattern)))
            symbols = np.concatenate([np.stack([sx, sy]), rest], axis=1)[:, :count]
        spec.symbols = symbols

        # sample n is at transmitter time (n / 2 - start) (1 + eps), in symbols
        first = int(np.floor(2 * spec.start)) - 2 * SPAN
        last = int(np.ceil(2 * (spec.start + count / (1 + eps)))) + 2 * SPAN
        n = np.arange(first, last + 1)
        tau = (n / 2 - spec.start) * (1 + eps)

        g = self.pulse(draw)
        phases = self.eq.phases(count + 4 * SPAN, draw)
        phase_time = np.arange(count + 4 * SPAN) - 2 * SPAN

        # Q of each polarization is sampled later by its skew
        skew = np.asarray(draw.skew) * BAUD
        out = np.zeros((2, len(n)), dtype=complex)
        skewed = np.zeros((2, len(n)), dtype=complex)
        for p in range(2):
            for target, times in ((out, tau), (skewed, tau - skew[p])):
                rotation = np.exp(1j * np.interp(times, phase_time, phases))
                target[p] = self._synth(times, symbols, g, p) * rotation
        out *= amp
        skewed *= amp

        margin = spec.noise_margin
        sigma2 = None
        if spec.snr_db is not None:
            n0 = 2 * amp * amp / 10 ** (spec.snr_db / 10)
            sigma2 = n0 / 2
            lo = first - 2 * margin
            noise = self.filtered_noise(last + 2 * margin - lo + 1, n0)
            start = first - lo
            out += noise[:, start:start + len(n)]
            skewed += noise[:, start:start + len(n)]
            self._place(lo, noise[:, :start])
            self._place(last + 1, noise[:, start + len(n):])

        # front end: skew of Q, gain and phase imbalance of each polarization
        for p in range(2):
            i = out[p].real
            q = skewed[p].imag
            gain = 10 ** (draw.amp_db[p] / 40)
            psi = np.radians(draw.phase_deg[p])
            out[p] = spec.clip_gain * (gain * i + 1j * (np.sin(psi) * i + np.cos(psi) * q) / gain)
        self._place(first, out)

        start_int = int(np.floor(spec.start + 0.5))
        truth = BurstTruth(start=spec.start, first=start_int, phase=spec.start - start_int,
                           ppm=spec.ppm, level_db=spec.level_db, snr_db=spec.snr_db, dgd=draw.dgd,
                           dispersion=draw.dispersion, offset_hz=draw.offset)
        truth.sigma2 = sigma2
        truth.symbols = symbols
        truth.theta = phases[2 * SPAN:2 * SPAN + count]
        self.truths.append(truth)
        return truth

    def _synth(self, times, symbols, g, p):
        # sum over the symbols within SPAN of each sample time, g interpolated linearly
        centre = np.rint(times).astype(np.int64)
        k = centre[:, None] + np.arange(-SPAN + 1, SPAN)[None, :]
        valid = (k >= 0) & (k < symbols.shape[1])
        kc = np.clip(k, 0, symbols.shape[1] - 1)
        pos = (times[:, None] - k) * OVERSAMPLE + SPAN * OVERSAMPLE
        lo = np.clip(np.floor(pos).astype(np.int64), 0, g.shape[0] - 2)
        frac = pos - lo
        total = np.zeros(len(times), dtype=complex)
        for q in range(2):
            resp = g[lo, p, q] * (1 - frac) + g[lo + 1, p, q] * frac
            total += np.sum(np.where(valid, resp * symbols[q][kc], 0), axis=1)
        return total

    def _place(self, first, values):
        count = values.shape[1]
        lo = max(0, first)
        hi = min(self.samples, first + count)
        if hi > lo:
            self.wave[:, lo:hi] += values[:, lo - first:hi - first]

    def samples_int(self):
        """(4, samples) integers XI, XQ, YI, YQ, clipped to 10 bits"""
        w = self.wave
        return quantize(np.stack([w[0].real, w[0].imag, w[1].real, w[1].imag]))


def random_pattern(rng, d):
    return rng.integers(0, 16, d)

