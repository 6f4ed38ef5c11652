import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "eq" / "model"))

import eqfloat  # noqa: E402
import mmse  # noqa: E402
from channel import quantize  # noqa: E402
from eqaccuracy import AMP, LAMBDA  # noqa: E402
from eqparams import EqParams  # noqa: E402

TRAINING = 256
OFFSET_LAGS = 16
PAYLOAD = 2048
NTAPS = EqParams().ntaps

# windowed sinc over 2 HALF samples; the signal stays within 0.7 of the Nyquist frequency of two
# samples a symbol, so the images fall far down the window's stop band
HALF = 16
BETA = 8.0


def resample(wave, positions):
    """(2, N) complex wave at fractional sample positions"""
    base = np.floor(positions).astype(np.int64)
    offsets = np.arange(-HALF + 1, HALF + 1)
    distance = (positions - base)[:, None] - offsets[None, :]
    window = np.i0(BETA * np.sqrt(np.clip(1 - (distance / HALF) ** 2, 0, None))) / np.i0(BETA)
    kernel = np.sinc(distance) * window
    index = base[:, None] + offsets[None, :]
    if index.min() < 0 or index.max() >= wave.shape[1]:
        raise ValueError("symbol centres too close to the ends of the stream")
    return np.stack([np.sum(wave[p][index] * kernel, axis=1) for p in range(2)])


def centres(truth, length):
    """sample positions at which symbols 0 to length - 1 of a burst are sent"""
    return 2 * (truth.start + np.arange(length) / (1 + truth.ppm * 1e-6))


def ideal(wave, truth, length):
    """the burst at its symbol centres, scaled to the nominal level and quantized, (4, length)"""
    z = resample(wave, centres(truth, length)) / 10 ** (truth.level_db / 20)
    return quantize(np.stack([z[0].real, z[0].imag, z[1].real, z[1].imag]))


def output_snr(x, training, symbols, theta):
    """output SNR in dB of the equalizer's double model on x (4, L) over the symbols after the
    training"""
    fit = eqfloat.solve(x, training, TRAINING, OFFSET_LAGS, NTAPS, amp=AMP, lam=LAMBDA)
    y = eqfloat.fir(x, fit["taps"], NTAPS)
    return mmse.output_snr(y, symbols, theta, AMP, TRAINING, x.shape[1])
