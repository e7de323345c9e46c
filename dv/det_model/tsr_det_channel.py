"""Page channel of the read detector: 2D blur, AWGN, quantization, equalizer design."""

import numpy as np

try:
    from . import tsr_det_model as model
except ImportError:
    import tsr_det_model as model

BLUR_WIDTH = {"mild": 0.5, "strong": 0.7}
SAMPLE_SCALE = 32
TARGET_SCALE = 32

# The equalizer halves the blur of the rows above and below. Stage 1 treats those rows
# as noise, and on the strong blur the full spread left it near 10 % bit errors at any SNR.
TARGET_CROSS_ROW = 0.5

# Seed bases: pages for tests and figures, training pages for the equalizer design
PAGE_SEED = 1000
TRAIN_SEED = 900000
TRAIN_PAGES = 4
TRAIN_W = 192
TRAIN_H = 64


def psf(blur):
    """5 x 5 point-spread function g[a + 2][b + 2], g(0, 0) = 1."""
    width = BLUR_WIDTH[blur]
    a = np.arange(-2, 3)
    dist2 = a[:, None] ** 2 + a[None, :] ** 2
    return np.exp(-dist2 / (2.0 * width * width))


def noise_sigma(blur, snr_db):
    return float(np.sqrt(np.sum(psf(blur) ** 2) / 10.0 ** (snr_db / 10.0)))


def _shifted(page, a, b):
    return model._shifted(page, a, b)


def blur_page(x, kernel):
    """sum over a, b of kernel(a, b) x(r + a, c + b), kernel of odd size, zero outside."""
    x = np.asarray(x, dtype=float)
    half = kernel.shape[0] // 2
    out = np.zeros_like(x)
    for a in range(-half, half + 1):
        for b in range(-half, half + 1):
            out += kernel[a + half, b + half] * _shifted(x, a, b)
    return out


def quantize(y):
    return np.clip(np.floor(SAMPLE_SCALE * np.asarray(y) + 0.5), -128, 127).astype(np.int64)


def page(blur, snr_db, W, H, seed):
    """A random page: bits (1 for x = -1), x, the unquantized y and the samples."""
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, size=(H, W), dtype=np.int64)
    x = 1 - 2 * bits
    y = blur_page(x, psf(blur)) + rng.normal(0.0, noise_sigma(blur, snr_db), size=(H, W))
    return {"bits": bits, "x": x, "y": y, "samples": quantize(y)}


def initial_target(blur):
    """The centre 3 x 3 of the blur in units of z, rows above and below scaled down."""
    target = TARGET_SCALE * psf(blur)[1:4, 1:4]
    target[0] *= TARGET_CROSS_ROW
    target[2] *= TARGET_CROSS_ROW
    return np.rint(target).astype(np.int64)


def _training(blur, snr_db):
    return [page(blur, snr_db, TRAIN_W, TRAIN_H, TRAIN_SEED + 17 * i + (0 if blur == "mild" else 7))
            for i in range(TRAIN_PAGES)]


def _tap_columns(page_values, size):
    half = size // 2
    return np.stack([_shifted(page_values, a, b).reshape(-1)
                     for a in range(-half, half + 1) for b in range(-half, half + 1)], axis=1)


def design_equalizer(blur, snr_db, target):
    """Least-squares 5 x 5 taps (64 = gain of one) that shape the samples to target applied to x."""
    rows = []
    goal = []
    for train in _training(blur, snr_db):
        rows.append(_tap_columns(train["samples"].astype(float), 5))
        goal.append(blur_page(train["x"], np.asarray(target, dtype=float)).reshape(-1))
    taps, *_ = np.linalg.lstsq(np.concatenate(rows), np.concatenate(goal), rcond=None)
    return np.clip(np.rint(64.0 * taps), -128, 127).astype(np.int64).reshape(5, 5)


def fit_target(blur, snr_db, eq):
    """Least-squares 3 x 3 target of the equalized training pages, in units of z."""
    mode = model.default_mode()
    mode["eq"] = eq
    rows = []
    goal = []
    for train in _training(blur, snr_db):
        rows.append(_tap_columns(train["x"].astype(float), 3))
        goal.append(model.equalize(train["samples"], mode).reshape(-1).astype(float))
    taps, *_ = np.linalg.lstsq(np.concatenate(rows), np.concatenate(goal), rcond=None)
    return np.clip(np.rint(taps), -128, 127).astype(np.int64).reshape(3, 3)


def _weight(noise_var):
    return int(np.clip(np.rint(65536.0 / max(noise_var, 1e-9)), 1, 4095))


def fit_weights(blur, snr_db, mode):
    """Stage weights 65536 / sigma_s^2 from the noise left in u on the training pages."""
    mode = dict(mode)
    mode["weights"] = list(mode["weights"])
    tgt = np.asarray(mode["tgt"], dtype=np.int64)
    trains = _training(blur, snr_db)
    zs = [model.equalize(t["samples"], mode) for t in trains]
    prevs = [None] * len(trains)
    for s in range(1, 4):
        residual = []
        for i, train in enumerate(trains):
            u = model.cancel_input(zs[i], prevs[i], mode)
            v = blur_page(train["x"], np.pad(tgt[1:2], ((1, 1), (0, 0))).astype(float))
            residual.append((u - v).reshape(-1))
        mode["weights"][s - 1] = _weight(float(np.mean(np.concatenate(residual) ** 2)))
        prevs = [model.stage(zs[i], prevs[i], mode, s) for i in range(len(trains))]
    return mode["weights"], prevs


def fit_gain(llr):
    """Gain that puts the median |L| of the last stage at 16, the decoder's unit amplitude."""
    median = float(np.median(np.abs(np.concatenate([np.asarray(p).reshape(-1) for p in llr]))))
    return int(np.clip(np.rint(256.0 / max(median, 1.0)), 1, 255))


_MODES = {}


def channel_mode(blur, snr_db, W=378, H=63, S=3, tag=0):
    """The default mode of a channel: designed equalizer, fitted target, weights and gain."""
    key = (blur, float(snr_db))
    if key not in _MODES:
        eq = design_equalizer(blur, snr_db, initial_target(blur))
        tgt = fit_target(blur, snr_db, eq)
        mode = model.default_mode()
        mode["eq"] = eq
        mode["tgt"] = tgt
        weights, last = fit_weights(blur, snr_db, mode)
        mode["weights"] = weights
        mode["gain"] = fit_gain(last)
        _MODES[key] = mode
    mode = dict(_MODES[key])
    mode.update({"W": W, "H": H, "S": S, "tag": tag,
                 "eq": _MODES[key]["eq"].copy(), "tgt": _MODES[key]["tgt"].copy(),
                 "weights": list(_MODES[key]["weights"])})
    return mode


def bit_errors(bits, llr):
    """Cells whose LLR sign disagrees with the bit; a zero LLR counts as bit 0."""
    return int(np.sum((np.asarray(llr) < 0).astype(np.int64) != np.asarray(bits)))
