"""Floating-point model of the read detector, the accuracy reference.

It takes the same mode dict as the fixed-point model. LLRs are in natural-log
units, and the noise of stage s is sigma_s^2 = 65536 / w_s in the units of z
unless sigmas are given.
"""

import numpy as np


def _shifted(page, a, b):
    H, W = page.shape
    out = np.zeros_like(page)
    r0, r1 = max(0, -a), min(H, H - a)
    c0, c1 = max(0, -b), min(W, W - b)
    if r0 < r1 and c0 < c1:
        out[r0:r1, c0:c1] = page[r0 + a:r1 + a, c0 + b:c1 + b]
    return out


def equalize(y, mode):
    y = np.asarray(y, dtype=float)
    eq = np.asarray(mode["eq"], dtype=float) / 64.0
    z = np.zeros_like(y)
    for a in range(-2, 3):
        for b in range(-2, 3):
            z += eq[a + 2, b + 2] * _shifted(y, a, b)
    return z


def cancel_input(z, prev_llr, mode):
    if prev_llr is None:
        return np.array(z, dtype=float)
    tgt = np.asarray(mode["tgt"], dtype=float)
    m = np.tanh(np.asarray(prev_llr, dtype=float) / 2.0)
    u = np.array(z, dtype=float)
    for a in (-1, 1):
        for b in (-1, 0, 1):
            u -= tgt[a + 1, b + 1] * _shifted(m, a, b)
    return u


def row_llrs(u, taps, sigma):
    """Exact max-log-MAP LLRs over whole rows u (R x W), in natural-log units."""
    u = np.atleast_2d(np.asarray(u, dtype=float))
    R, W = u.shape
    xs = np.array([-1.0, 1.0])
    scale = 1.0 / (2.0 * sigma * sigma)

    # gamma[c][p, q, n] for x_(c-1), x_c, x_(c+1) in {-1, +1}, edges patched below
    def gamma(c, prev, nxt):
        v = (taps[0] * prev[:, None, None] + taps[1] * xs[None, :, None]
             + taps[2] * nxt[None, None, :])
        return (u[:, c, None, None, None] - v[None]) ** 2 * scale

    zero = np.array([0.0])
    inner = xs

    # forward: alpha[c][p, q] over gamma_0 .. gamma_(c-1); at c = 0 only p = 0
    alpha = [np.zeros((R, 1, 2))]
    for c in range(1, W):
        prev = zero if c == 1 else inner
        g = gamma(c - 1, prev, inner)
        alpha.append((alpha[-1][:, :, :, None] + g).min(axis=1))

    # backward: beta[c][p, q] over gamma_c .. gamma_(W-1), x_W = 0
    llr = np.zeros((R, W))
    beta = None
    for c in range(W - 1, -1, -1):
        prev = zero if c == 0 else inner
        nxt = zero if c == W - 1 else inner
        g = gamma(c, prev, nxt)
        if beta is None:
            beta = g.min(axis=3)
        else:
            beta = (g + beta[:, None, :, :]).min(axis=3)
        total = alpha[c] + beta
        llr[:, c] = total[:, :, 0].min(axis=1) - total[:, :, 1].min(axis=1)
    return llr


def stage(z, prev_llr, mode, s, sigma=None):
    if sigma is None:
        sigma = float(np.sqrt(65536.0 / mode["weights"][s - 1]))
    u = cancel_input(z, prev_llr if s > 1 else None, mode)
    tgt = np.asarray(mode["tgt"], dtype=float)
    return row_llrs(u, tgt[1], sigma)


def detect_page(y, mode, sigmas=None):
    """{'z', 'llr' (one page a stage), 'bits'}: bits are the hard decisions of the last stage."""
    z = equalize(y, mode)
    llr = []
    prev = None
    for s in range(1, mode["S"] + 1):
        prev = stage(z, prev, mode, s, None if sigmas is None else sigmas[s - 1])
        llr.append(prev)
    return {"z": z, "llr": llr, "bits": (llr[-1] < 0).astype(np.int64)}
