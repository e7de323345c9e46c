"""Bit-exact fixed-point model of the read detector.

A mode is a dict with the keys W, H, S, gain, eq (5 x 5 taps, eq[a + 2][b + 2]),
tgt (3 x 3 taps, tgt[a + 1][b + 1]), weights (three stage weights) and tag. Pages
are H x W integer arrays indexed [r, c].
"""

import numpy as np

try:
    from .gen_est_table import est
except ImportError:
    from gen_est_table import est

WIN = 16
EQ_SHIFT = 6
CANCEL_SHIFT = 4
WEIGHT_SHIFT = 14
GAIN_SHIFT = 4
Y_W = 8
Z_W = 8
U_W = 9
LLR_W = 8
OUT_W = 5
TAP_W = 8
WEIGHT_W = 12
SAMPLES_PER_BEAT = 8
LLRS_PER_BEAT = 12

# Larger than any path metric, and small enough that sums of a few stay in int64
NO_METRIC = 1 << 40

REG_SHAPE = 0x008
REG_CTRL = 0x00C
REG_EQ0 = 0x010
REG_TGT0 = 0x030
REG_WEIGHT1 = 0x040

MODE_W_LSB = 0
MODE_H_LSB = 9
MODE_S_LSB = 20
MODE_GAIN_LSB = 22
MODE_EQ_LSB = 30
MODE_TGT_LSB = 230
MODE_WEIGHT_LSB = 302
MODE_TAG_LSB = 338

EST_TABLE = np.array([est(v) for v in range(-128, 128)], dtype=np.int64)


def rnd(v, k):
    return (np.asarray(v, dtype=np.int64) + (1 << (k - 1))) >> k


def sat(v, n):
    return np.clip(np.asarray(v, dtype=np.int64), -(1 << (n - 1)), (1 << (n - 1)) - 1)


def estimate(llr):
    """Soft estimates m in sixteenths of 8-bit LLRs."""
    return EST_TABLE[np.asarray(llr, dtype=np.int64) + 128]


def default_mode(W=64, H=8, S=1):
    """The reset values of the staging registers with a chosen shape and S."""
    eq = np.zeros((5, 5), dtype=np.int64)
    eq[2, 2] = 64
    tgt = np.zeros((3, 3), dtype=np.int64)
    tgt[1, 1] = 32
    return {"W": W, "H": H, "S": S, "gain": 16, "eq": eq, "tgt": tgt,
            "weights": [0x400, 0x400, 0x400], "tag": 0}


def _shifted(page, a, b):
    """page[r + a, c + b], zero outside the page."""
    H, W = page.shape
    out = np.zeros_like(page)
    r0, r1 = max(0, -a), min(H, H - a)
    c0, c1 = max(0, -b), min(W, W - b)
    if r0 < r1 and c0 < c1:
        out[r0:r1, c0:c1] = page[r0 + a:r1 + a, c0 + b:c1 + b]
    return out


def equalize(y, mode):
    y = np.asarray(y, dtype=np.int64)
    eq = np.asarray(mode["eq"], dtype=np.int64)
    acc = np.zeros_like(y)
    for a in range(-2, 3):
        for b in range(-2, 3):
            acc += eq[a + 2, b + 2] * _shifted(y, a, b)
    return sat(rnd(acc, EQ_SHIFT), Z_W)


def cancel_input(z, prev_llr, mode):
    """u of a stage: z itself in stage 1 (prev_llr None), else z less the rows above and below."""
    z = np.asarray(z, dtype=np.int64)
    if prev_llr is None:
        return z.copy()
    tgt = np.asarray(mode["tgt"], dtype=np.int64)
    m = estimate(prev_llr)
    cancel = np.zeros_like(z)
    for a in (-1, 1):
        for b in (-1, 0, 1):
            cancel += tgt[a + 1, b + 1] * _shifted(m, a, b)
    return sat(z - rnd(cancel, CANCEL_SHIFT), U_W)


def _branch_metrics(u, taps):
    """gamma of every cell for x_(c-1), x_c, x_(c+1) in {-1, 0, +1}: shape (R, W, 3, 3, 3)."""
    xs = np.array([-1, 0, 1], dtype=np.int64)
    v = (taps[0] * xs[:, None, None] + taps[1] * xs[None, :, None] + taps[2] * xs[None, None, :])
    diff = u[:, :, None, None, None] - v[None, None]
    return diff * diff


def _limit(metric):
    return np.minimum(metric, NO_METRIC)


def _allowed(c, W):
    """Mask over x in {-1, 0, +1} of the values cell c may take (x_(-1) = x_W = 0)."""
    if 0 <= c < W:
        return np.array([True, False, True])
    return np.array([False, True, False])


def row_metrics(u, taps, cut=None):
    """D of every cell of rows u (R x W) with in-row taps (h(0,-1), h(0,0), h(0,1)).

    cut(c, W) gives the end e of the row cut for cell c; by default the sliding
    windows, e = min(W, WIN (floor(c / WIN) + 2)), with x_e free when e < W.
    """
    u = np.atleast_2d(np.asarray(u, dtype=np.int64))
    R, W = u.shape
    taps = [int(t) for t in taps]
    gamma = _branch_metrics(u, taps)
    if cut is None:
        cut = window_cut

    # forward metrics alpha[c][p, q], p = x_(c-1), q = x_c, over gamma_0 .. gamma_(c-1)
    alpha = np.full((W, R, 3, 3), NO_METRIC, dtype=np.int64)
    alpha[0][:, 1, 0] = 0
    alpha[0][:, 1, 2] = 0
    for c in range(1, W):
        step = alpha[c - 1][:, :, :, None] + gamma[:, c - 1]
        nxt = _limit(step.min(axis=1))
        nxt[:, :, ~_allowed(c, W)] = NO_METRIC
        nxt[:, ~_allowed(c - 1, W), :] = NO_METRIC
        alpha[c] = nxt

    # backward metrics from each distinct cut, equal at the cut
    D = np.zeros((R, W), dtype=np.int64)
    ends = {}
    for c in range(W):
        ends.setdefault(cut(c, W), []).append(c)
    for e, cells in ends.items():
        first = min(cells)
        members = set(cells)
        beta = np.full((R, 3, 3), NO_METRIC, dtype=np.int64)
        end_values = _allowed(e, W) if e < W else np.array([False, True, False])
        for p in range(3):
            for q in range(3):
                if _allowed(e - 1, W)[p] and end_values[q]:
                    beta[:, p, q] = 0
        for c in range(e - 1, first - 1, -1):
            step = gamma[:, c] + beta[:, None, :, :]
            beta = _limit(step.min(axis=3))
            beta[:, :, ~_allowed(c, W)] = NO_METRIC
            beta[:, ~_allowed(c - 1, W), :] = NO_METRIC
            if c in members:
                total = _limit(alpha[c] + beta)
                best_minus = total[:, :, 0].min(axis=1)
                best_plus = total[:, :, 2].min(axis=1)
                D[:, c] = best_minus - best_plus
    return D


def window_cut(c, W):
    return min(W, WIN * (c // WIN + 2))


def full_cut(c, W):
    return W


def weigh(D, weight):
    return sat(rnd(np.asarray(D, dtype=np.int64) * int(weight), WEIGHT_SHIFT), LLR_W)


def row_llrs(u, taps, weight):
    """8-bit LLRs of rows u (R x W), as one row detector computes them."""
    return weigh(row_metrics(u, taps), weight)


def stage(z, prev_llr, mode, s):
    """LLRs of stage s (1 to 3); prev_llr is the LLR page of stage s - 1, None for stage 1."""
    u = cancel_input(z, prev_llr if s > 1 else None, mode)
    tgt = np.asarray(mode["tgt"], dtype=np.int64)
    return row_llrs(u, tgt[1], mode["weights"][s - 1])


def output_llr(L, mode):
    return sat(rnd(np.asarray(L, dtype=np.int64) * int(mode["gain"]), GAIN_SHIFT), OUT_W)


def detect_page(y, mode):
    z = equalize(y, mode)
    llr = []
    prev = None
    for s in range(1, mode["S"] + 1):
        prev = stage(z, prev, mode, s)
        llr.append(prev)
    return {"z": z, "llr": llr, "out": output_llr(llr[-1], mode)}


# Streams

def _pack(values, per_beat, width):
    values = [int(v) & ((1 << width) - 1) for v in values]
    beats = []
    for start in range(0, len(values), per_beat):
        word = 0
        for k, value in enumerate(values[start:start + per_beat]):
            word |= value << (width * k)
        beats.append(word)
    return beats


def _unpack(beats, count, per_beat, width):
    values = []
    for q in range(count):
        field = (beats[q // per_beat] >> (width * (q % per_beat))) & ((1 << width) - 1)
        values.append(field - (1 << width) if field >> (width - 1) else field)
    return values


def input_beats(y, W, H):
    """The page's input stream; lanes past the last sample are zero."""
    samples = np.asarray(y, dtype=np.int64)[:H, :W].reshape(-1)
    return _pack(samples, SAMPLES_PER_BEAT, Y_W)


def input_samples(beats, W, H):
    return np.array(_unpack(beats, W * H, SAMPLES_PER_BEAT, Y_W), dtype=np.int64).reshape(H, W)


def output_beats(o):
    """The page's output stream, twelve 5-bit LLRs a beat."""
    return _pack(np.asarray(o, dtype=np.int64).reshape(-1), LLRS_PER_BEAT, OUT_W)


def output_llrs(beats, W, H):
    return np.array(_unpack(beats, W * H, LLRS_PER_BEAT, OUT_W), dtype=np.int64).reshape(H, W)


# Registers and the packed mode

def _tap_words(taps, count):
    flat = [int(t) & 0xFF for t in np.asarray(taps, dtype=np.int64).reshape(-1)]
    words = []
    for i in range(0, count, 4):
        word = 0
        for k, tap in enumerate(flat[i:i + 4]):
            word |= tap << (8 * k)
        words.append(word)
    return words


def register_words(mode):
    """{offset: value} of SHAPE, CTRL, EQ0-6, TGT0-2 and WEIGHT1-3 for a mode."""
    words = {
        REG_SHAPE: (mode["W"] & 0x1FF) | ((mode["H"] & 0x7FF) << 16),
        REG_CTRL: (mode["S"] & 0x3) | ((mode["gain"] & 0xFF) << 8),
    }
    for i, word in enumerate(_tap_words(mode["eq"], 25)):
        words[REG_EQ0 + 4 * i] = word
    for i, word in enumerate(_tap_words(mode["tgt"], 9)):
        words[REG_TGT0 + 4 * i] = word
    for i, weight in enumerate(mode["weights"]):
        words[REG_WEIGHT1 + 4 * i] = int(weight) & 0xFFF
    return words


def pack_mode(mode):
    """The packed mode of TSR_DET_MODE_BITS bits as an integer."""
    value = (mode["W"] << MODE_W_LSB) | (mode["H"] << MODE_H_LSB) | (mode["S"] << MODE_S_LSB)
    value |= (mode["gain"] & 0xFF) << MODE_GAIN_LSB
    for i, tap in enumerate(np.asarray(mode["eq"], dtype=np.int64).reshape(-1)):
        value |= (int(tap) & 0xFF) << (MODE_EQ_LSB + TAP_W * i)
    for j, tap in enumerate(np.asarray(mode["tgt"], dtype=np.int64).reshape(-1)):
        value |= (int(tap) & 0xFF) << (MODE_TGT_LSB + TAP_W * j)
    for s, weight in enumerate(mode["weights"]):
        value |= (int(weight) & 0xFFF) << (MODE_WEIGHT_LSB + WEIGHT_W * s)
    return value


def pack_job(mode):
    """A job entry: the packed mode with the tag above it."""
    return pack_mode(mode) | ((mode["tag"] & 0xFF) << MODE_TAG_LSB)
