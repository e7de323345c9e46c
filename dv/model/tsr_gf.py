"""GF(2^6) tables and vector helpers for the Tsurugi-TPC models."""

import numpy as np

POLY = 0b1000011
ORDER = 63
SYMBOL_BITS = 6

# The log of zero is a sentinel large enough that any sum of two logs that
# involves it indexes the zero tail of EXP, so products with zero need no mask.
LOG_ZERO = 255


def _build_tables():
    exp = np.zeros(2 * LOG_ZERO + 2, dtype=np.int64)
    log = np.full(1 << SYMBOL_BITS, LOG_ZERO, dtype=np.int64)
    value = 1
    for e in range(ORDER):
        exp[e] = value
        exp[e + ORDER] = value
        log[value] = e
        value <<= 1
        if value & (1 << SYMBOL_BITS):
            value ^= POLY
    return exp, log


EXP, LOG = _build_tables()


def power(e):
    """alpha^e for any integer e."""
    return EXP[np.mod(e, ORDER)]


def mul(a, b):
    return EXP[LOG[a] + LOG[b]]


def mul_power(a, e):
    """a * alpha^e."""
    return EXP[LOG[a] + np.mod(e, ORDER)]


def inv(a):
    """Inverse of a nonzero element (zero maps to zero)."""
    a = np.asarray(a)
    out = EXP[np.mod(ORDER - LOG[a], ORDER)]
    return np.where(a == 0, 0, out)


def div(a, b):
    """a / b, zero where b is zero."""
    return mul(a, inv(b))


def syndromes(words, r):
    """S_1..S_r of words along the last axis, symbol j at degree n-1-j."""
    words = np.asarray(words, dtype=np.int64)
    n = words.shape[-1]
    degree = n - 1 - np.arange(n)
    out = [np.bitwise_xor.reduce(mul_power(words, i * degree), axis=-1) for i in range(1, r + 1)]
    return np.stack(out, axis=-1)


def bits_to_symbols(bits):
    """(..., 6n) bits, bit b of symbol j at 6j+b, to (..., n) symbols."""
    bits = np.asarray(bits, dtype=np.int64)
    shaped = bits.reshape(bits.shape[:-1] + (-1, SYMBOL_BITS))
    return (shaped << np.arange(SYMBOL_BITS)).sum(axis=-1)


def symbols_to_bits(symbols):
    """(..., n) symbols to (..., 6n) bits."""
    symbols = np.asarray(symbols, dtype=np.int64)
    bits = (symbols[..., None] >> np.arange(SYMBOL_BITS)) & 1
    return bits.reshape(symbols.shape[:-1] + (-1,))


def generator_poly(r):
    """Coefficients of (x + alpha)...(x + alpha^r), highest degree first."""
    poly = [1]
    for i in range(1, r + 1):
        root = int(power(i))
        poly = [a ^ int(mul(b, root)) for a, b in zip(poly + [0], [0] + poly)]
    return poly


def rs_encode(message, r):
    """Systematic encoding of messages along the last axis, parity last."""
    message = np.asarray(message, dtype=np.int64)
    taps = np.array(generator_poly(r)[1:], dtype=np.int64)
    remainder = np.zeros(message.shape[:-1] + (r,), dtype=np.int64)
    for j in range(message.shape[-1]):
        feedback = message[..., j] ^ remainder[..., 0]
        remainder = np.concatenate([remainder[..., 1:], np.zeros_like(remainder[..., :1])], axis=-1)
        remainder ^= mul(feedback[..., None], taps)
    return np.concatenate([message, remainder], axis=-1)


def galois_field():
    """The same field as a galois class, for cross-checks only."""
    import galois
    return galois.GF(2**SYMBOL_BITS, irreducible_poly="x^6 + x + 1")
