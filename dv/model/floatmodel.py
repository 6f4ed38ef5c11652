import numpy as np


def wrap_turn(values):
    return values - np.floor(values + 0.5)


def lag_sums(zx, zy, m_count):
    c0 = (np.abs(zx) ** 2 + np.abs(zy) ** 2).sum(axis=1)
    lags = np.zeros((zx.shape[0], m_count + 1), dtype=complex)
    for m in range(1, m_count + 1):
        lags[:, m] = (zx[:, m:] * np.conj(zx[:, :-m])).sum(axis=1) + \
            (zy[:, m:] * np.conj(zy[:, :-m])).sum(axis=1)
    return c0, lags


def estimate(x, y, m_count):
    # x, y are (bursts, W) windows in any scale; the offset comes back in turns per symbol
    zx = np.asarray(x, dtype=complex) ** 4
    zy = np.asarray(y, dtype=complex) ** 4
    c0, lags = lag_sums(zx, zy, m_count)
    phi = np.angle(lags) / (2 * np.pi)
    big_phi = np.zeros_like(phi)
    sums = np.zeros_like(phi)
    sq = np.cumsum(np.arange(m_count + 1) ** 2)
    for m in range(1, m_count + 1):
        if m == 1:
            big_phi[:, 1] = phi[:, 1]
        else:
            if m == 2:
                pred = 2 * big_phi[:, 1]
            else:
                k = 2 * ((m + 1) // 2) - 2
                pred = m * sums[:, k] / sq[k]
            big_phi[:, m] = pred + wrap_turn(phi[:, m] - pred)
        sums[:, m] = sums[:, m - 1] + m * big_phi[:, m]
    slope = sums[:, m_count] / sq[m_count]
    with np.errstate(divide="ignore", invalid="ignore"):
        ratio = np.abs(lags[:, 1:]).sum(axis=1) / (m_count * c0)
    return slope / 4, np.nan_to_num(ratio)


def mcrb_std(snr_db, n, baud):
    # the modified Cramer-Rao bound for one polarization is var(f T) >= 3 / (2 pi^2 N^3 SNR)
    # (Least-Squares Carrier Frequency Offset Estimation for Coherent Optical QPSK
    # Receivers, eq. 7). X and Y see the same offset with independent noise, so their
    # information adds and the variance bound for both is half of it.
    snr = 10 ** (np.asarray(snr_db, dtype=float) / 10)
    var = 3.0 / (2 * np.pi ** 2 * float(n) ** 3 * snr) / 2
    return np.sqrt(var) * baud
