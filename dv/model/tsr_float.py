"""Floating-point Chase-Pyndiah decoder, the accuracy reference."""

from dataclasses import dataclass

import numpy as np

try:
    from . import tsr_gf as gf
    from .tsr_model import chase_search
    from .tsr_channel import SCALE
except ImportError:
    import tsr_gf as gf
    from tsr_model import chase_search
    from tsr_channel import SCALE


def tables_from_mode(mode, scale=SCALE):
    """Float alpha and beta matching a fixed-point mode at a sample scale."""
    alpha = np.array(mode.alpha, dtype=float) / 16.0
    beta = np.array(mode.beta, dtype=float) / scale
    return alpha, beta


def decode_words_float(rin, n, r, p, beta):
    """Chase decoding with Pyndiah's soft output on real-valued words."""
    rin = np.asarray(rin, dtype=float)
    words = rin.shape[0]
    hard = (rin < 0).astype(np.int64)
    search = chase_search(hard, np.abs(rin), n, r, p)
    valid = search["valid"]
    candidates = hard[:, None, :] ^ search["diff"]

    # Squared Euclidean distance of each +/-1 candidate to R_in
    distance = ((rin[:, None, :] - (1.0 - 2.0 * candidates)) ** 2).sum(axis=2)
    distance = np.where(valid, distance, np.inf)
    best = np.argmin(distance, axis=1)
    any_valid = valid.any(axis=1)
    decided = np.where(any_valid[:, None], candidates[np.arange(words), best], hard)
    sign = 1.0 - 2.0 * decided

    # Competitor with the opposite bit, relations (10) and (11)
    differs = (candidates != decided[:, None, :]) & valid[:, :, None]
    competitor = np.where(differs, distance[:, :, None], np.inf).min(axis=1)
    found = np.isfinite(competitor) & any_valid[:, None]
    best_distance = np.where(any_valid, distance[np.arange(words), best], 0.0)
    gap = np.where(found, competitor, 0.0) - best_distance[:, None]
    rprime = np.where(found, gap / 4.0 * sign, beta * sign)
    return decided, rprime - rin, ~any_valid


@dataclass
class FloatResult:
    decision: np.ndarray
    hi_used: int
    converged: bool
    failed: int


def decode_frame_float(received, n, r, p, alpha, beta, cap, early_stop=True):
    """Half-iterations over an n x n x 6 array of real received values."""
    received = np.asarray(received, dtype=float)
    extrinsic = np.zeros_like(received)
    converged = False
    for h in range(1, cap + 1):
        rin = received + alpha[h - 1] * extrinsic
        columns = h % 2 == 0
        layout = rin.transpose(1, 0, 2) if columns else rin
        decided, extrinsic, failed = decode_words_float(layout.reshape(n, n * gf.SYMBOL_BITS), n, r, p, beta[h - 1])
        extrinsic = extrinsic.reshape(n, n, gf.SYMBOL_BITS)
        decision = gf.bits_to_symbols(decided).reshape(n, n)
        if columns:
            extrinsic = extrinsic.transpose(1, 0, 2)
            decision = decision.T
        decision = np.ascontiguousarray(decision)
        zero = not gf.syndromes(decision, r).any() and not gf.syndromes(decision.T, r).any()
        converged = not failed.any() and zero
        if early_stop and converged:
            break
    return FloatResult(decision=decision, hi_used=h, converged=converged, failed=int(failed.sum()))
