"""Product-code encoder and channel models for the Tsurugi-TPC testbenches."""

from dataclasses import dataclass

import numpy as np

try:
    from . import tsr_gf as gf
except ImportError:
    import tsr_gf as gf

# Received values are quantized as round(y * SCALE) clamped to -16..15. At 16
# a noiseless +1 sits on the rail and about half the samples clip, but the
# samples near zero, which pick the least reliable bits, get steps of 1/16. On
# the steep waterfall of the 63/56 code the fixed-point decoder, with tables
# tuned at each scale, made fewer bit errors at 16 than at 10 to 14, and far
# fewer than at 8 with the reset tables.
SCALE = 16.0
SAMPLE_MIN = -16
SAMPLE_MAX = 15

_CODES = {}


def reed_solomon(r):
    if r not in _CODES:
        import galois
        field_class = gf.galois_field()
        _CODES[r] = galois.ReedSolomon(gf.ORDER, gf.ORDER - r, field=field_class, alpha=field_class(2), c=1)
    return _CODES[r]


def encode_product(info, n, r):
    """k x k information symbols to the n x n product codeword."""
    k = n - r
    rs = reed_solomon(r)
    field_class = rs.field
    info = np.asarray(info, dtype=np.int64)
    if info.shape != (k, k):
        raise ValueError(f"information must be {k} x {k}")
    rows = np.array(rs.encode(field_class(info)), dtype=np.int64)
    columns = np.array(rs.encode(field_class(rows.T.copy())), dtype=np.int64)
    return columns.T.copy()


def random_info(rng, n, r):
    k = n - r
    return rng.integers(0, 64, size=(k, k), dtype=np.int64)


def bpsk(codeword):
    """n x n symbols to n x n x 6 values, bit 0 at +1."""
    bits = (np.asarray(codeword, dtype=np.int64)[..., None] >> np.arange(gf.SYMBOL_BITS)) & 1
    return 1.0 - 2.0 * bits


def noise_sigma(ebn0_db, n, r):
    k = n - r
    rate = (k * k) / (n * n)
    return np.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))


def quantize(received, scale=SCALE):
    return np.clip(np.rint(np.asarray(received) * scale), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)


@dataclass
class Frame:
    info: np.ndarray
    codeword: np.ndarray
    received: np.ndarray
    samples: np.ndarray
    sigma: float


def transmit(info, n, r, ebn0_db, rng, fading=False, scale=SCALE):
    """Encode, map, pass through AWGN (optionally Rayleigh) and quantize.

    With fading every bit gets its own Rayleigh amplitude of unit mean power,
    and the receiver is assumed to know nothing about it.
    """
    codeword = encode_product(info, n, r)
    symbols = bpsk(codeword)
    sigma = noise_sigma(ebn0_db, n, r)
    if fading:
        gain = np.abs(rng.standard_normal(symbols.shape) + 1j * rng.standard_normal(symbols.shape)) / np.sqrt(2.0)
        symbols = symbols * gain
    received = symbols + sigma * rng.standard_normal(symbols.shape)
    return Frame(info=np.asarray(info), codeword=codeword, received=received, samples=quantize(received, scale), sigma=sigma)


def random_frame(seed, n, r, ebn0_db, fading=False, scale=SCALE):
    rng = np.random.default_rng(seed)
    info = random_info(rng, n, r)
    return transmit(info, n, r, ebn0_db, rng, fading=fading, scale=scale)


def info_bit_errors(decision, info):
    """Bit errors between the information part of a decision and the sent symbols."""
    k = np.asarray(info).shape[0]
    diff = np.asarray(decision, dtype=np.int64)[:k, :k] ^ np.asarray(info, dtype=np.int64)
    return int(sum(bin(int(x)).count("1") for x in diff.reshape(-1)))
