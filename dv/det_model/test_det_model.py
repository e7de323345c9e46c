"""Tests of the read detector's models."""

import itertools
import math
import os
import re
import sys

import numpy as np
import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen_est_table  # noqa: E402
import tsr_det_channel as channel  # noqa: E402
import tsr_det_float as detfloat  # noqa: E402
import tsr_det_model as model  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(HERE))
EST_TABLE = os.path.join(ROOT, "rtl", "tsr_det_est_table.vh")
DEFS = os.path.join(ROOT, "rtl", "tsr_det_defs.vh")

EDGE_TAPS = [-128, -127, -1, 0, 1, 126, 127]


# Exhaustive max-log search, every sequence of a short row at once

def brute_metrics(u, taps):
    W = len(u)
    seqs = np.array(list(itertools.product([1, -1], repeat=W)), dtype=np.int64)
    padded = np.pad(seqs, ((0, 0), (1, 1)))
    v = taps[0] * padded[:, :-2] + taps[1] * padded[:, 1:-1] + taps[2] * padded[:, 2:]
    total = ((np.asarray(u, dtype=np.int64)[None, :] - v) ** 2).sum(axis=1)
    D = []
    for c in range(W):
        D.append(int(total[seqs[:, c] == -1].min() - total[seqs[:, c] == 1].min()))
    return D


# Straight reading of the window rule: a separate Viterbi search per cell and sign

def cut_metrics(u, taps):
    W = len(u)
    D = []
    for c in range(W):
        e = min(W, 16 * (c // 16 + 2))
        best = {}
        for sign in (1, -1):
            # paths keyed by (x_(i-1), x_i), metric over gamma_0 .. gamma_(i-1)
            paths = {(0, x0): 0 for x0 in (1, -1) if c != 0 or x0 == sign}
            for i in range(1, e + 1):
                values = (0,) if i == W else (1, -1)
                if i == c:
                    values = (sign,)
                grown = {}
                for (p, q), metric in paths.items():
                    for n in values:
                        v = taps[0] * p + taps[1] * q + taps[2] * n
                        total = metric + (int(u[i - 1]) - v) ** 2
                        if grown.get((q, n), 1 << 62) > total:
                            grown[(q, n)] = total
                paths = grown
            best[sign] = min(paths.values())
        D.append(best[-1] - best[1])
    return D


def random_taps(rng):
    if rng.random() < 0.3:
        return [int(t) for t in rng.choice(EDGE_TAPS, size=3)]
    return [int(t) for t in rng.integers(-128, 128, size=3)]


def random_row(rng, W):
    u = rng.integers(-256, 256, size=W)
    edges = rng.random(W) < 0.15
    u[edges] = rng.choice([-256, 255], size=int(edges.sum()))
    return u


def test_estimate_table():
    text = open(EST_TABLE).read()
    assert "gen_est_table.py" in text.splitlines()[0]
    entries = re.findall(r"8'h([0-9A-F]{2}): tsr_det_est = (-?)6'sd(\d+);", text)
    assert len(entries) == 256
    for code, sign, value in entries:
        llr = int(code, 16) - 256 if int(code, 16) >= 128 else int(code, 16)
        expected = int(math.copysign(math.floor(16 * math.tanh(abs(llr) / 16) + 0.5), llr))
        assert int(sign + value) == expected, llr
    assert model.estimate([8, 24, -128, 0, 127]).tolist() == [7, 14, -16, 0, 16]
    assert text == gen_est_table.table_text()


@pytest.mark.parametrize("W", range(2, 13))
def test_row_against_exhaustive_search(W):
    rng = np.random.default_rng(100 + W)
    for _ in range(6):
        u = random_row(rng, W)
        taps = random_taps(rng)
        D = model.row_metrics(u[None], taps)[0]
        assert D.tolist() == brute_metrics(u, taps), (u.tolist(), taps)


def test_row_extremes():
    for W in (2, 3, 12):
        for u_value in (-256, 255):
            for taps in ([-128] * 3, [127] * 3, [-128, 127, -128], [127, -128, 127]):
                u = np.full(W, u_value)
                D = model.row_metrics(u[None], taps)[0]
                assert D.tolist() == brute_metrics(u, taps)
                assert np.all(np.abs(D) < 3 << 19)
                for weight in (0, 4095):
                    L = model.weigh(D, weight)
                    expected = [max(-128, min(127, (d * weight + 8192) >> 14)) for d in D.tolist()]
                    assert L.tolist() == expected


@pytest.mark.parametrize("W", [32, 33, 47, 48, 49, 70])
def test_row_window_cut(W):
    rng = np.random.default_rng(200 + W)
    rows = [random_row(rng, W) for _ in range(2)]
    taps = [random_taps(rng) for _ in range(2)]
    for u, tap in zip(rows, taps):
        assert model.row_metrics(u[None], tap)[0].tolist() == cut_metrics(u, tap)


def test_window_differs_from_full_row():
    # With taps (100, 0, 100) and u = 0, x_c = -x_(c+2) along the whole row, so only the
    # far end decides cell 0; the cut at 32 must leave it undecided.
    u = np.zeros((1, 100), dtype=np.int64)
    u[0, 99] = 200
    windowed = model.row_metrics(u, [100, 0, 100])
    full = model.row_metrics(u, [100, 0, 100], cut=model.full_cut)
    assert windowed[0, 0] == 0 and full[0, 0] != 0

    # the last window ends at the row end
    rng = np.random.default_rng(5)
    u = rng.integers(-256, 256, size=(4, 100))
    windowed = model.row_metrics(u, [40, 60, 40])
    full = model.row_metrics(u, [40, 60, 40], cut=model.full_cut)
    assert np.array_equal(windowed[:, 80:], full[:, 80:])


def test_float_trellis_matches_fixed():
    rng = np.random.default_rng(7)
    u = rng.integers(-256, 256, size=(3, 50))
    taps = [23, 71, -40]
    D = model.row_metrics(u, taps, cut=model.full_cut)
    L = detfloat.row_llrs(u, taps, sigma=0.5)
    assert np.array_equal(L, 2.0 * D)


def test_equalizer_and_cancellation():
    rng = np.random.default_rng(3)
    H, W = 6, 35
    y = rng.integers(-128, 128, size=(H, W))
    mode = model.default_mode(W, H, 2)
    mode["eq"] = rng.integers(-128, 128, size=(5, 5))
    mode["tgt"] = rng.integers(-128, 128, size=(3, 3))
    z = model.equalize(y, mode)
    prev = rng.integers(-128, 128, size=(H, W))
    u = model.cancel_input(z, prev, mode)
    for r in range(H):
        for c in range(W):
            acc = sum(int(mode["eq"][a + 2][b + 2]) * int(y[r + a, c + b])
                      for a in range(-2, 3) for b in range(-2, 3)
                      if 0 <= r + a < H and 0 <= c + b < W)
            assert z[r, c] == max(-128, min(127, (acc + 32) >> 6))
            cancel = sum(int(mode["tgt"][a + 1][b + 1]) * int(model.estimate(prev[r + a, c + b]))
                         for a in (-1, 1) for b in (-1, 0, 1)
                         if 0 <= r + a < H and 0 <= c + b < W)
            assert u[r, c] == max(-256, min(255, int(z[r, c]) - ((cancel + 8) >> 4)))
    assert np.array_equal(model.cancel_input(z, None, mode), z)


def test_output_scaling():
    L = np.arange(-128, 128)
    for gain in (0, 1, 16, 37, 255):
        o = model.output_llr(L, {"gain": gain})
        expected = [max(-16, min(15, (int(v) * gain + 8) >> 4)) for v in L]
        assert o.tolist() == expected


def test_input_stream_w33():
    H, W = 4, 33
    y = np.array([[16 * r + c for c in range(W)] for r in range(H)])
    y[0, 0] = -1
    y[0, 1] = -128
    beats = model.input_beats(y, W, H)
    assert len(beats) == 17
    assert beats[0] == 0x07060504_030280FF
    # cell (0, 32), then row 1 from column 0
    assert beats[4] == 0x16151413_12111020
    # cells (3, 29) to (3, 32), lanes past the page zero
    assert beats[16] == 0x00000000_504F4E4D
    assert np.array_equal(model.input_samples(beats, W, H), y)


def test_input_stream_w378():
    H, W = 63, 378
    y = np.array([[(r * W + c) % 256 - 128 for c in range(W)] for r in range(H)])
    beats = model.input_beats(y, W, H)
    assert len(beats) == 2977
    # samples 752 to 759: row 1 columns 374 to 377, row 2 columns 0 to 3
    assert beats[94] == 0x77767574_73727170
    # samples 23808 to 23813 in lanes 0 to 5
    assert beats[2976] == 0x00008584_83828180
    assert np.array_equal(model.input_samples(beats, W, H), y)


def _ramp_llrs(H, W):
    return np.array([[(r * W + c) % 32 - 16 for c in range(W)] for r in range(H)])


def test_output_stream_w33():
    H, W = 4, 33
    o = _ramp_llrs(H, W)
    beats = model.output_beats(o)
    assert len(beats) == 11
    # LLRs -16 to -5, codes 16 to 27
    assert beats[0] == 0x0DEB38BDAB49CA30
    # LLRs 8 to 15, then -16 to -13
    assert beats[10] == 0x09CA307B9AC5A928
    assert all(beat >> 60 == 0 for beat in beats)
    assert np.array_equal(model.output_llrs(beats, W, H), o)


def test_output_stream_w378():
    H, W = 63, 378
    o = _ramp_llrs(H, W)
    beats = model.output_beats(o)
    assert len(beats) == 1985
    # six LLRs -16 to -11, the other six lanes zero
    assert beats[1984] == 0x2B49CA30
    assert np.array_equal(model.output_llrs(beats, W, H), o)


def test_output_is_a_decoder_frame():
    sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
    import tsr_model as decoder

    n = 63
    rng = np.random.default_rng(11)
    o = rng.integers(-16, 16, size=(n, 6 * n))
    frame = [data for _, _, data in decoder.pack_input(o.reshape(n, n, 6), n)]
    assert model.output_beats(o) == frame


def _define(name):
    match = re.search(r"`define " + name + r" (\S+)", open(DEFS).read())
    text = match.group(1)
    if "'h" in text:
        return int(text.split("'h")[1], 16)
    return int(text)


def test_register_words_and_packed_mode():
    mode = model.default_mode(378, 63, 3)
    words = model.register_words(mode)
    assert words[_define("TSR_DET_REG_SHAPE")] == _define("TSR_DET_SHAPE_RESET")
    assert words[_define("TSR_DET_REG_CTRL")] == _define("TSR_DET_CTRL_RESET")
    assert words[0x01C] == 0x40
    assert words[0x034] == 0x20
    assert words[_define("TSR_DET_REG_WEIGHT3")] == _define("TSR_DET_WEIGHT_RESET")
    assert sorted(words) == [0x008, 0x00C] + list(range(0x010, 0x02C, 4)) + \
        [0x030, 0x034, 0x038, 0x040, 0x044, 0x048]

    mode["eq"] = np.arange(-12, 13).reshape(5, 5)
    mode["tgt"] = np.array([[-128, 1, 2], [3, 127, 5], [6, 7, -1]])
    mode["weights"] = [1, 0x800, 4095]
    mode["gain"] = 200
    words = model.register_words(mode)
    # taps -12 to -9, then tap 24 = 12
    assert words[0x010] == 0xF7F6F5F4
    assert words[0x028] == 0x0C
    assert words[0x030] == 0x03020180
    assert words[0x038] == 0xFF
    assert words[0x00C] == 0xC803
    packed = model.pack_mode(mode)
    assert packed >> _define("TSR_DET_MODE_BITS") == 0
    assert (packed >> _define("TSR_DET_MODE_GAIN_LSB")) & 0xFF == 200
    assert (packed >> (_define("TSR_DET_MODE_TGT_LSB") + 8 * 4)) & 0xFF == 127
    assert (packed >> (_define("TSR_DET_MODE_WEIGHT_LSB") + 24)) & 0xFFF == 4095
    assert (packed >> (_define("TSR_DET_MODE_EQ_LSB") + 8 * 24)) & 0xFF == 12


# Accuracy on the strong blur, middle of its waterfall

SNR_DB = 15.0


@pytest.fixture(scope="module")
def strong_page():
    mode = channel.channel_mode("strong", SNR_DB, W=378, H=63, S=3)
    page = channel.page("strong", SNR_DB, 378, 63, channel.PAGE_SEED)
    return mode, page, detfloat.detect_page(page["samples"], mode), \
        model.detect_page(page["samples"], mode)


def test_float_stages_lower_errors(strong_page):
    mode, page, reference, _ = strong_page
    cells = page["bits"].size
    rates = [channel.bit_errors(page["bits"], llr) / cells for llr in reference["llr"]]
    print(f"float model, strong blur, {SNR_DB} dB, mode {mode['weights']} gain {mode['gain']}: "
          f"bit error rate by stage {['%.2e' % r for r in rates]}")
    assert 3e-3 < rates[0] < 1e-1
    assert rates[0] > rates[1] > rates[2]


def test_fixed_close_to_float(strong_page):
    _, page, reference, fixed = strong_page
    for s in range(3):
        ref_errors = channel.bit_errors(page["bits"], reference["llr"][s])
        fixed_errors = channel.bit_errors(page["bits"], fixed["llr"][s])
        print(f"stage {s + 1}: float {ref_errors} errors, fixed {fixed_errors}")
        assert fixed_errors <= 1.25 * ref_errors + 5
        agree = np.mean((fixed["llr"][s] < 0) == (reference["llr"][s] < 0))
        assert agree > 0.99
    assert np.all(fixed["llr"][-1][fixed["out"] < 0] < 0)
    assert np.all(fixed["llr"][-1][fixed["out"] > 0] > 0)


def test_channel_modes_are_legal():
    for blur in ("mild", "strong"):
        mode = channel.channel_mode(blur, SNR_DB)
        for taps in (mode["eq"], mode["tgt"]):
            assert np.all((np.asarray(taps) >= -128) & (np.asarray(taps) <= 127))
        assert all(1 <= w <= 4095 for w in mode["weights"])
        assert 1 <= mode["gain"] <= 255
        assert mode["tgt"][1][1] > 0
