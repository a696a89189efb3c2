import numpy as np

from hsd_model import AMP_TABLE, NORM, NUM_ANT, nv_field, nv_sigma2

IN_MAX = (1 << 15) - 1


def _to_int(value):
    return int(max(-IN_MAX - 1, min(IN_MAX, round(value))))


def random_channel(rng, layers, qm, scale=2048.0, columns=None):
    # Rayleigh entries of unit mean power, scaled to one lattice step
    width = layers if columns is None else columns
    h = (rng.standard_normal((NUM_ANT, width)) + 1j * rng.standard_normal((NUM_ANT, width))) / np.sqrt(2)
    h *= scale / np.sqrt(NORM[qm])
    return [[(_to_int(h[a, l].real), _to_int(h[a, l].imag)) for l in range(width)] for a in range(NUM_ANT)]


def random_symbols(rng, layers, qm):
    table = AMP_TABLE[qm]
    return [(int(rng.choice(table)), int(rng.choice(table))) for _ in range(layers)]


def noise_variance(layers, scale, snr_db):
    # SNR is the mean received signal power per antenna, layers x scale^2, over the noise power
    return layers * scale * scale / 10.0 ** (snr_db / 10.0)


def received(rng, H, symbols, sigma2):
    y = []
    for a in range(NUM_ANT):
        acc = 0j
        for l, (t, u) in enumerate(symbols):
            acc += complex(*H[a][l]) * complex(t, u)
        noise = (rng.standard_normal() + 1j * rng.standard_normal()) * np.sqrt(sigma2 / 2)
        acc += noise
        y.append((_to_int(acc.real), _to_int(acc.imag)))
    return y


def random_re(rng, layers, qm, snr_db, scale=2048.0, H=None):
    if H is None:
        H = random_channel(rng, layers, qm, scale)
    sigma2 = noise_variance(layers, scale, snr_db)
    nv = nv_field(sigma2)
    symbols = random_symbols(rng, layers, qm)
    y = received(rng, H, symbols, sigma2)
    return H, symbols, y, nv, nv_sigma2(nv)
