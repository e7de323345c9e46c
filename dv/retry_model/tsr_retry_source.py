"""Read passes of random pages over an AWGN channel, as LLRs for the retry engine."""

import math

import numpy as np

LLR_MIN = -16
LLR_MAX = 15

# A noiseless cell quantizes to +12 or -12. Three quarters of full scale leaves
# room above the noiseless level for the reliable cells, while the cells near
# zero, which decide the sign errors, still get steps of 1/12 of the amplitude.
NOISELESS_LEVEL = 12

# Seed bases for tests and figures
PAGE_SEED = 2000


def noise_sigma(esn0_db):
    """Noise deviation of one pass at Es/N0 in dB, for cells of unit amplitude."""
    return math.sqrt(1.0 / (2.0 * 10.0 ** (esn0_db / 10.0)))


def esn0_from_ebn0(ebn0_db, rate):
    """Es/N0 of a cell when the page carries a code of this rate."""
    return ebn0_db + 10.0 * math.log10(rate)


def llr_scale(esn0_db):
    """LSBs per natural-log unit that put a noiseless cell at NOISELESS_LEVEL."""
    sigma = noise_sigma(esn0_db)
    return NOISELESS_LEVEL * sigma * sigma / 2.0


def channel_llr(received, sigma):
    return 2.0 * np.asarray(received, dtype=float) / (sigma * sigma)


def round_half_away(values):
    values = np.asarray(values, dtype=float)
    return np.sign(values) * np.floor(np.abs(values) + 0.5)


def quantize(llr, scale):
    """5-bit input LLRs: scale, round half away from zero, saturate to -16..15."""
    return np.clip(round_half_away(scale * np.asarray(llr, dtype=float)), LLR_MIN, LLR_MAX).astype(np.int64)


def _stream(seed, index):
    # Stream 0 draws the bits and stream p + 1 the noise of pass p, so a pass
    # does not depend on how many passes are drawn.
    return np.random.default_rng(np.random.SeedSequence(entropy=seed, spawn_key=(index,)))


def page_bits(seed, cells):
    return _stream(seed, 0).integers(0, 2, size=cells, dtype=np.int64)


def passes(seed, cells, esn0_db, count, scale=None):
    """count read passes of the page of this seed.

    esn0_db is one value for every pass or a list with one a pass. Every pass is
    quantized with one scale, by default llr_scale() of the first pass, so the
    quantized LLRs of all passes stay proportional to the channel LLRs.
    """
    levels = list(esn0_db) if np.ndim(esn0_db) else [float(esn0_db)] * count
    if len(levels) != count:
        raise ValueError(f"{len(levels)} Es/N0 values for {count} passes")
    if scale is None:
        scale = llr_scale(levels[0])
    bits = page_bits(seed, cells)
    amplitude = 1.0 - 2.0 * bits
    sigmas = np.array([noise_sigma(level) for level in levels])
    received = np.stack([amplitude + sigma * _stream(seed, index + 1).standard_normal(cells)
                         for index, sigma in enumerate(sigmas)])
    llr = channel_llr(received, sigmas[:, None])
    return {
        "bits": bits,
        "received": received,
        "sigma": sigmas,
        "llr": llr,
        "scale": scale,
        "quantized": quantize(llr, scale),
    }
