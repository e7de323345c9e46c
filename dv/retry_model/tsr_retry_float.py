"""Floating-point reference of the retry engine: weighted sums of unquantized pass LLRs."""

import numpy as np

UNIT_WEIGHT = 16


def running_sums(llrs, weights=None):
    """The weighted sum of passes 0 to p for every p, one row a pass.

    llrs holds one row of channel LLRs a pass. weights are the jobs' 6-bit
    pass weights, UNIT_WEIGHT being 1.0, and default to that for every pass.
    """
    llrs = np.atleast_2d(np.asarray(llrs, dtype=float))
    if weights is None:
        weights = [UNIT_WEIGHT] * llrs.shape[0]
    weights = np.asarray(weights, dtype=float)
    if weights.shape != (llrs.shape[0],):
        raise ValueError(f"{weights.size} weights for {llrs.shape[0]} passes")
    return np.cumsum(llrs * (weights[:, None] / UNIT_WEIGHT), axis=0)


def decisions(llr):
    """Hard decisions, 1 for a negative LLR. A zero decides bit 0, as in the decoder."""
    return (np.asarray(llr) < 0).astype(np.int64)


def sign_errors(bits, llr):
    """Cells whose decision differs from the sent bit; llr may be float or integer."""
    return int(np.count_nonzero(decisions(llr) != np.asarray(bits)))
