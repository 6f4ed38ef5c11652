import numpy as np

from channel import NOMINAL

TRIBS = 4


def taps(response, sigma, ntaps, amp=128):
    """Known-channel MMSE taps (4K x 4) for the target amp/NOMINAL times the rotated input.

    response[l, a, b] is the gain from rotated input tributary b at symbol k - (l - span) to
    received tributary a at symbol k, as Draw.response gives it. Each rotated tributary is
    taken as white with variance NOMINAL^2 and the noise as white with variance sigma^2."""
    span = (response.shape[0] - 1) // 2
    half = (ntaps - 1) // 2
    reach = span + half
    offsets = np.arange(-reach, reach + 1)
    dim = TRIBS * ntaps

    # u[(a, n)] at symbol k is received a at k + n - half, a sum over z[b] at k + o
    phi = np.zeros((dim, TRIBS * len(offsets)))
    for a in range(TRIBS):
        for n in range(ntaps):
            for j, o in enumerate(offsets):
                lag = n - half - o
                if -span <= lag <= span:
                    phi[a * ntaps + n, j::len(offsets)] = response[lag + span, a, :]
    power = NOMINAL ** 2
    r = power * phi @ phi.T + sigma ** 2 * np.eye(dim)
    zero = list(offsets).index(0)
    p = power * (amp / NOMINAL) * phi[:, [b * len(offsets) + zero for b in range(TRIBS)]]
    return np.linalg.solve(r, p)


def output_snr(y, symbols, theta, amp, first, last):
    """SNR in dB of outputs y (4, N) over symbols first..last-1, after the true carrier is removed
    and a complex gain is fitted per polarization"""
    ratios = []
    for pol in range(2):
        out = (y[2 * pol] + 1j * y[2 * pol + 1])[first:last] * np.exp(-1j * theta[first:last])
        ref = amp * symbols[pol][first:last]
        gain = np.vdot(ref, out) / np.vdot(ref, ref)
        error = out - gain * ref
        ratios.append(np.sum(np.abs(gain * ref) ** 2) / np.sum(np.abs(error) ** 2))
    return float(10 * np.log10(np.mean(ratios)))
