"""Tests of the Tsurugi-TPC reference models."""

import io
import os
import sys
import time

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_engine_vectors  # noqa: E402
import tsr_channel as channel  # noqa: E402
import tsr_float  # noqa: E402
import tsr_gf as gf  # noqa: E402
import tsr_model as model  # noqa: E402
from tsr_model import Mode  # noqa: E402

GF = gf.galois_field()
ALPHA = GF(2)
BITS = 6


# Straight reading of the algorithm chapter, one pattern at a time

def ref_syndromes(word, r):
    word = GF(np.asarray(word, dtype=np.int64))
    degree = len(word) - 1 - np.arange(len(word))
    return [int(np.sum(word * ALPHA ** (i * degree))) for i in range(1, r + 1)]


def ref_pattern(z, n, r):
    """(valid, degree, corrections) of one test word."""
    t = (r - 1) // 2
    s = [None] + [GF(x) for x in ref_syndromes(z, r)]
    degree = 0
    for v in range(t, 0, -1):
        matrix = GF([[int(s[a + c + 1]) for c in range(v)] for a in range(v)])
        if np.linalg.det(matrix) != 0:
            degree = v
            break
    if degree == 0:
        return all(int(x) == 0 for x in s[1:]), 0, []

    v = degree
    matrix = GF([[int(s[a + c + 1]) for c in range(v)] for a in range(v)])
    solution = np.linalg.solve(matrix, GF([int(s[v + 1 + a]) for a in range(v)]))
    locator = [GF(1)] + [solution[v - u] for u in range(1, v + 1)]
    for j in range(v + 1, r + 1):
        predicted = GF(0)
        for u in range(1, v + 1):
            predicted += locator[u] * s[j - u]
        if predicted != s[j]:
            return False, v, []

    roots = []
    for m in range(63):
        x = ALPHA ** ((-m) % 63)
        value = GF(0)
        for u in range(v + 1):
            value += locator[u] * x ** u
        if value == 0:
            roots.append(m)
    if len(roots) != v or any(m >= n for m in roots):
        return False, v, []

    vandermonde = GF([[int(ALPHA ** ((i * m) % 63)) for m in roots] for i in range(1, v + 1)])
    values = np.linalg.solve(vandermonde, GF([int(s[i]) for i in range(1, v + 1)]))
    return True, v, sorted(((m, int(e)) for m, e in zip(roots, values)), reverse=True)


def ref_word(rin, n, r, p, beta, bypass_en=False, thr=0):
    rin = [int(x) for x in rin]
    hard = [1 if x < 0 else 0 for x in rin]
    y0 = [sum(hard[BITS * j + b] << b for b in range(BITS)) for j in range(n)]
    base = ref_syndromes(y0, r)
    lrbs = sorted(range(n * BITS), key=lambda q: (abs(rin[q]), q))[:p]
    sign_of = [1 - 2 * bit for bit in hard]

    if bypass_en and not any(base) and abs(rin[lrbs[0]]) >= thr:
        return {"bypass": True, "decision": y0, "w": [beta * d for d in sign_of], "failed": False, "patterns": []}

    patterns = []
    for index in range(1 << p):
        z = list(y0)
        for q in range(p):
            if index >> q & 1:
                z[lrbs[q] // BITS] ^= 1 << (lrbs[q] % BITS)
        valid, degree, corrections = ref_pattern(z, n, r)
        bits = None
        metric = None
        if valid:
            candidate = list(z)
            for m, e in corrections:
                candidate[n - 1 - m] ^= e
            bits = [(candidate[q // BITS] >> (q % BITS)) & 1 for q in range(n * BITS)]
            metric = sum(abs(rin[q]) for q in range(n * BITS) if bits[q] != hard[q])
        patterns.append((valid, degree, corrections, metric, bits))

    valid_ones = [(pat[3], index) for index, pat in enumerate(patterns) if pat[0]]
    if not valid_ones:
        w = [max(-31, min(31, beta * d - x)) for d, x in zip(sign_of, rin)]
        return {"bypass": False, "decision": y0, "w": w, "failed": True, "patterns": patterns, "best": None}

    best_metric, best = min(valid_ones)
    decided = patterns[best][4]
    w = []
    for q in range(n * BITS):
        d = 1 - 2 * decided[q]
        rivals = [pat[3] for pat in patterns if pat[0] and pat[4][q] != decided[q]]
        rprime = (min(rivals) - best_metric) * d if rivals else beta * d
        w.append(max(-31, min(31, rprime - rin[q])))
    decision = [sum(decided[BITS * j + b] << b for b in range(BITS)) for j in range(n)]
    return {"bypass": False, "decision": decision, "w": w, "failed": False, "patterns": patterns, "best": best}


def compare_with_reference(rin, mode, h):
    got = model.decode_word(rin, mode, h, check=True)
    want = ref_word(rin, mode.n, mode.r, mode.p, mode.beta[h - 1], mode.bypass_en, mode.bypass_thr)
    assert got.bypass == want["bypass"]
    assert got.failed == want["failed"]
    assert got.decision == want["decision"]
    assert got.w == want["w"]
    if not got.bypass:
        assert got.best == want["best"]
        for pattern, (valid, degree, corrections, metric, _) in zip(got.patterns, want["patterns"]):
            assert pattern.valid == valid
            assert pattern.degree == degree
            if valid:
                assert pattern.corrections == corrections
                assert pattern.metric == metric
    return got


def codeword(rng, n, r):
    rs = channel.reed_solomon(r)
    return np.array(rs.encode(rs.field(rng.integers(0, 64, n - r))), dtype=np.int64)


def soft_word(symbols, magnitude):
    bits = gf.symbols_to_bits(symbols)
    return np.where(bits == 1, -1, 1) * np.asarray(magnitude)


def word_with_syndromes(n, syndromes):
    """Zero word except the last r symbols, solved so that S_i are as given."""
    r = len(syndromes)
    vandermonde = GF([[int(ALPHA ** ((i * m) % 63)) for m in range(r - 1, -1, -1)] for i in range(1, r + 1)])
    tail = np.linalg.solve(vandermonde, GF([int(x) for x in syndromes]))
    word = np.zeros(n, dtype=np.int64)
    word[n - r :] = np.array(tail, dtype=np.int64)
    return word


# Field

def test_gf_tables_match_galois():
    assert gf.EXP[0] == 1 and gf.EXP[1] == 2 and gf.EXP[6] == 0b000011
    assert sorted(gf.EXP[:63].tolist()) == list(range(1, 64))
    values = np.arange(64)
    a, b = np.meshgrid(values, values)
    assert np.array_equal(gf.mul(a, b), np.array(GF(a) * GF(b), dtype=np.int64))
    nonzero = np.arange(1, 64)
    assert np.array_equal(gf.inv(nonzero), np.array(GF(nonzero) ** -1, dtype=np.int64))
    assert np.array_equal(gf.mul(nonzero, gf.inv(nonzero)), np.ones(63, dtype=np.int64))
    assert all(gf.power(e) == int(ALPHA ** (e % 63)) for e in range(-70, 130))


def test_table_encoder_matches_galois():
    rng = np.random.default_rng(4)
    for r in (3, 5, 7):
        rs = channel.reed_solomon(r)
        message = rng.integers(0, 64, (5, 50))
        assert gf.generator_poly(r) == [int(x) for x in rs.generator_poly.coeffs]
        assert np.array_equal(gf.rs_encode(message, r), np.array(rs.encode(rs.field(message)), dtype=np.int64))


def test_syndromes_match_scalar_reading():
    rng = np.random.default_rng(3)
    for r in (3, 5, 7):
        word = rng.integers(0, 64, 41)
        assert gf.syndromes(word, r).tolist() == ref_syndromes(word, r)


# Words

@pytest.mark.parametrize("r", [3, 5, 7])
def test_words_with_up_to_t_errors_decode_as_galois(r):
    rng = np.random.default_rng(10 + r)
    t = (r - 1) // 2
    for trial in range(12):
        n = int(rng.integers(32, 64))
        mode = Mode(n=n, r=r, p=int(rng.choice([3, 4, 5])))
        sent = codeword(rng, n, r)
        received = sent.copy()
        errors = trial % (t + 1)
        positions = rng.choice(n, errors, replace=False)
        received[positions] ^= rng.integers(1, 64, errors)
        magnitude = rng.integers(1, 32, n * BITS)
        result = model.decode_word(soft_word(received, magnitude), mode, 1, check=True)
        assert result.patterns[0].valid
        assert result.patterns[0].degree == errors
        assert not result.failed
        candidate = list(result.y0)
        for degree, value in result.patterns[0].corrections:
            candidate[n - 1 - degree] ^= value
        assert candidate == sent.tolist()


@pytest.mark.parametrize("r", [3, 5, 7])
def test_random_words_match_reference(r):
    rng = np.random.default_rng(20 + r)
    kinds = 0
    for trial in range(8):
        n = int(rng.integers(32, 64))
        mode = Mode(n=n, r=r, p=int(rng.choice([3, 4, 5])), beta=[int(x) for x in rng.integers(0, 32, 16)])
        h = int(rng.integers(1, 17))
        sent = codeword(rng, n, r)
        magnitude = rng.integers(0, 32, n * BITS)
        rin = soft_word(sent, magnitude)
        flips = rng.choice(n * BITS, int(rng.integers(0, r + 3)) if trial else 0, replace=False)
        rin[flips] = -rin[flips] // 3
        if trial % 4 == 3:
            rin = rng.integers(-31, 32, n * BITS)
        result = compare_with_reference(rin, mode, h)
        kinds |= 1 << int(result.failed)
    assert kinds == 3


def test_valid_candidates_have_zero_syndromes():
    rng = np.random.default_rng(30)
    checked = 0
    for trial in range(40):
        r = int(rng.choice([3, 5, 7]))
        n = int(rng.integers(32, 64))
        mode = Mode(n=n, r=r, p=5)
        rin = soft_word(codeword(rng, n, r), rng.integers(4, 32, n * BITS))
        flips = rng.choice(n * BITS, int(rng.integers(0, 8)), replace=False)
        rin[flips] = -np.sign(rin[flips]) * rng.integers(0, 4, flips.size)
        result = model.decode_word(rin, mode, 1)
        for pattern in result.patterns:
            if not pattern.valid:
                continue
            candidate = np.array(result.y0)
            for pos in pattern.flips:
                candidate[pos // BITS] ^= 1 << (pos % BITS)
            for degree, value in pattern.corrections:
                assert 0 <= degree < n and value != 0
                candidate[n - 1 - degree] ^= value
            assert not gf.syndromes(candidate, r).any()
            checked += 1
        if not result.failed:
            assert not gf.syndromes(result.decision, r).any()
    assert checked > 100


def test_dr1_syndromes_fail():
    five = gf.power(np.array([4, 38, 9, 31, 2]))
    for n in range(32, 64):
        valid, degree, _, _ = model.algebraic_decode(five[None, :], n, 5)
        assert not valid[0]
    three = np.array([[0, gf.power(e), 0] for e in range(63)])
    for n in (32, 47, 63):
        valid, _, _, _ = model.algebraic_decode(three, n, 3)
        assert not valid.any()

    # Same syndromes in real words, checked against galois as well
    rs5 = channel.reed_solomon(5)
    rs3 = channel.reed_solomon(3)
    for n, syndromes, rs in ((63, five, rs5), (40, five, rs5), (63, three[17], rs3), (33, three[5], rs3)):
        word = word_with_syndromes(n, syndromes)
        assert gf.syndromes(word, len(syndromes)).tolist() == list(syndromes)
        r = len(syndromes)
        t = (r - 1) // 2
        corrected, count = rs.decode(rs.field(word), output="codeword", errors=True)
        corrected = np.array(corrected, dtype=np.int64)
        assert count < 0 or (corrected != word).sum() > t or gf.syndromes(corrected, r).any()
        result = model.decode_word(soft_word(word, np.full(n * BITS, 20)), Mode(n=n, r=r, p=3), 1, check=True)
        assert not result.patterns[0].valid


# Tie rules

def test_lrb_ties_go_to_earlier_bit():
    rng = np.random.default_rng(40)
    n, r = 40, 5
    mode = Mode(n=n, r=r, p=5)
    rin = soft_word(codeword(rng, n, r), np.full(n * BITS, 9))
    result = model.decode_word(rin, mode, 1)
    assert [pos for pos, _ in result.lrbs] == [0, 1, 2, 3, 4]
    for pos in (200, 17, 150, 90):
        rin[pos] = 4 if rin[pos] > 0 else -4
    rin[3] = 0
    result = model.decode_word(rin, mode, 1)
    assert result.lrbs == [(3, 0), (17, 4), (90, 4), (150, 4), (200, 4)]


def test_best_ties_go_to_lowest_pattern():
    rng = np.random.default_rng(41)
    n, r = 36, 3
    mode = Mode(n=n, r=r, p=3)
    sent = codeword(rng, n, r)
    rin = soft_word(sent, np.full(n * BITS, 31))
    rin[6 * 4 + 2] = 3 if rin[6 * 4 + 2] < 0 else -3
    rin[6 * 20 + 5] = 5 if rin[6 * 20 + 5] < 0 else -5
    result = compare_with_reference(rin, mode, 1)
    assert [pos for pos, _ in result.lrbs[:2]] == [26, 125]
    metrics = {pattern.index: pattern.metric for pattern in result.patterns if pattern.valid}
    assert metrics[1] == metrics[2] == metrics[3] == 8
    assert result.best == 1
    assert result.decision == sent.tolist()


# Saturation

def test_soft_input_rounding_and_saturation():
    assert model.soft_input(15, 31, 15) == 31
    assert model.soft_input(-16, -31, 15) == -31
    assert model.soft_input(0, -1, 8) == 0
    assert model.soft_input(0, -3, 8) == -1
    assert model.soft_input(0, 1, 8) == 1
    assert model.soft_input(3, 31, 0) == 3
    assert model.soft_input(-2, -24, 2) == -5


def test_extrinsic_saturates():
    rng = np.random.default_rng(42)
    n, r = 32, 3
    sent = codeword(rng, n, r)
    bits = gf.symbols_to_bits(sent)
    zero_bit = int(np.flatnonzero(bits == 0)[3])
    one_bit = int(np.flatnonzero(bits == 1)[5])

    # A corrected bit gets r' and -R_in of the same sign, beyond the range
    for position, decided_sign in ((zero_bit, 1), (one_bit, -1)):
        rin = soft_word(sent, np.full(n * BITS, 31))
        rin[position] = -20 * decided_sign
        result = compare_with_reference(rin, Mode(n=n, r=r, p=3, beta=[31] * 16), 1)
        assert result.decision == sent.tolist()
        assert result.w[position] == 31 * decided_sign

    rin = rng.integers(-31, 32, n * BITS)
    for h in (1, 5):
        result = model.decode_word(rin, Mode(n=n, r=r, p=5, beta=[31] * 16), h)
        assert min(result.w) >= -31 and max(result.w) <= 31


def test_failed_word_keeps_hard_decision():
    rng = np.random.default_rng(43)
    n, r = 50, 7
    mode = Mode(n=n, r=r, p=3, beta=[13] * 16)
    for _ in range(50):
        rin = rng.integers(-31, 32, n * BITS)
        result = model.decode_word(rin, mode, 2, check=True)
        if result.failed:
            break
    assert result.failed and result.best is None
    assert result.decision == result.y0
    sign = np.where(rin < 0, -1, 1)
    assert result.w == np.clip(13 * sign - rin, -31, 31).tolist()


# Bypass

def test_bypass_at_and_next_to_threshold():
    rng = np.random.default_rng(44)
    n, r = 45, 5
    sent = codeword(rng, n, r)
    rin = soft_word(sent, rng.integers(12, 32, n * BITS))
    rin[77] = 10 if rin[77] > 0 else -10
    sign = np.where(rin < 0, -1, 1)

    at = Mode(n=n, r=r, p=4, bypass_en=True, bypass_thr=10, beta=[7] * 16)
    result = compare_with_reference(rin, at, 3)
    assert result.bypass and not result.failed and result.patterns == []
    assert result.decision == sent.tolist()
    assert result.w == (7 * sign).tolist()

    above = Mode(n=n, r=r, p=4, bypass_en=True, bypass_thr=11, beta=[7] * 16)
    result = compare_with_reference(rin, above, 3)
    assert not result.bypass and result.best == 0
    assert result.w == np.clip(7 * sign - rin, -31, 31).tolist()

    disabled = Mode(n=n, r=r, p=4, bypass_en=False, bypass_thr=0, beta=[7] * 16)
    assert not model.decode_word(rin, disabled, 3).bypass

    rin[5] = -rin[5]
    assert not model.decode_word(rin, at, 3).bypass


# Modes and registers

def test_mode_registers():
    mode = Mode(n=55, r=7, p=5, cap=16, early_stop=True, bypass_en=True, bypass_thr=19,
                alpha=list(range(16)), beta=[31 - h for h in range(16)])
    mode.check()
    regs = mode.registers()
    assert regs["MODE"] == 55 | 7 << 8 | 5 << 12 | 16 << 16 | 1 << 24 | 1 << 25
    assert regs["BYPASS"] == 19
    assert regs["ALPHA0"] == 0x76543210 and regs["ALPHA1"] == 0xFEDCBA98
    assert regs["BETA0"] == 0x1C1D1E1F and regs["BETA3"] == 0x10111213
    assert Mode.from_registers(regs) == mode
    vector = mode.mode_vector()
    assert vector & 0x3F == 55 and (vector >> 6) & 7 == 7 and (vector >> 12) & 0x1F == 16
    assert (vector >> 19) & 0x1F == 19 and (vector >> (24 + 4 * 9)) & 0xF == 9
    assert (vector >> (88 + 5 * 15)) & 0x1F == 16 and vector >> 168 == 0

    for bad in (Mode(n=31), Mode(n=64), Mode(r=4), Mode(p=6), Mode(cap=0), Mode(cap=17), Mode(alpha=[16] * 16)):
        assert not bad.is_valid()
        with pytest.raises(ValueError):
            bad.check()


# Stream formats

@pytest.mark.parametrize("n", [32, 33, 63])
def test_input_pack_round_trip(n):
    rng = np.random.default_rng(n)
    samples = rng.integers(-16, 16, (n, n, BITS))
    beats = model.pack_input(samples, n)
    assert len(beats) == (n * n + 1) // 2
    assert [b[0] for b in beats] == [1] + [0] * (len(beats) - 1)
    assert [b[1] for b in beats] == [0] * (len(beats) - 1) + [1]
    assert all(data >> 60 == 0 for _, _, data in beats)
    if n % 2:
        assert beats[-1][2] >> 30 == 0
    assert (beats[0][2] & 0x1F) == samples[0, 0, 0] & 0x1F
    assert (beats[0][2] >> 55) & 0x1F == samples[0, 1, 5] & 0x1F
    unpacked, error = model.unpack_input(beats, n)
    assert not error and np.array_equal(unpacked, samples)

    early = beats[:10]
    early[-1] = (early[-1][0], 1, early[-1][2])
    unpacked, error = model.unpack_input(early, n)
    assert error
    assert np.array_equal(unpacked.reshape(-1)[:120], samples.reshape(-1)[:120])
    assert not unpacked.reshape(-1)[120:].any()

    late = [(u, 0, d) for u, _, d in beats] + [(0, 0, 0xFFF), (0, 1, 0x3FF)]
    unpacked, error = model.unpack_input(late, n)
    assert error and np.array_equal(unpacked, samples)

    _, error = model.unpack_input([(u, 0, d) for u, _, d in beats], n)
    assert error


def test_split_frames_tuser_closes():
    n = 32
    beats = model.pack_input(np.ones((n, n, BITS), dtype=np.int64), n)
    frame = len(beats)
    junk = [(0, 1, 7), (0, 0, 8)]

    # Junk before a frame is dropped, and frames end at tlast
    frames = model.split_frames(junk + beats + junk + beats, 2)
    assert frames == [beats, beats]

    # A frame that lost its tlast ends at the next tuser beat, and the later frames keep their jobs
    lost = [(u, 0, d) for u, _, d in beats]
    frames = model.split_frames(lost + beats + beats, 3)
    assert [len(f) for f in frames] == [frame, frame, frame]
    assert frames[0] == lost and frames[1] == beats
    samples, error = model.unpack_input(frames[0], n)
    assert error and samples.all()

    # A tuser beat inside a frame cuts it short and opens the next one, so one frame more
    stray = list(beats)
    stray[100] = (1, 0, stray[100][2])
    frames = model.split_frames(stray + beats, 3)
    assert [len(f) for f in frames] == [100, frame - 100, frame]
    samples, error = model.unpack_input(frames[0], n)
    assert error
    assert samples.reshape(-1)[:1200].all() and not samples.reshape(-1)[1200:].any()

    # A tuser beat with tlast inside a frame is a frame of one beat
    frames = model.split_frames(beats[:10] + [(1, 1, 5)] + beats, 3)
    assert [len(f) for f in frames] == [10, 1, frame]

    # Late beats are dropped with their frame up to tlast
    late = [(u, 0, d) for u, _, d in beats] + [(0, 0, 9), (0, 1, 9)]
    assert model.split_frames(late + beats, 2) == [late, beats]

    with pytest.raises(ValueError):
        model.split_frames(beats, 2)
    with pytest.raises(ValueError):
        model.split_frames(beats + lost, 2)
    with pytest.raises(ValueError):
        model.split_frames(beats + junk, 1)


def test_output_pack_and_status():
    rng = np.random.default_rng(50)
    n, r = 37, 7
    k = n - r
    decision = rng.integers(0, 64, (n, n))
    status = model.status_word(tag=0xA5, hi_used=13, converged=True, aborted=False, len_err=True, failed=9)
    assert status == 0xA5 | 13 << 8 | 1 << 13 | 1 << 15 | 9 << 16 | 1 << 31
    beats = model.pack_output(decision, n, r, status)
    assert len(beats) == (6 * k * k + 63) // 64 + 1
    assert all(u == 0 and last == 0 for u, last, _ in beats[:-1])
    assert beats[-1][:2] == (1, 1)
    assert beats[-1][2] == status | n << 32 | k << 40
    assert beats[0][2] & 0x3F == decision[0, 0] and (beats[0][2] >> 6) & 0x3F == decision[0, 1]
    info, word = model.unpack_output(beats, n, r)
    assert np.array_equal(info, decision[:k, :k]) and word == status
    assert (6 * k * k) % 64 == 24 and beats[-2][2] >> 24 == 0


# Frames

@pytest.mark.parametrize("n,r", [(32, 3), (63, 5), (47, 7)])
def test_clean_frame_decodes_in_one_half_iteration(n, r):
    frame = channel.random_frame(n + r, n, r, 40.0)
    code = frame.codeword
    assert np.array_equal(code[: n - r, : n - r], frame.info)
    assert not gf.syndromes(code, r).any() and not gf.syndromes(code.T, r).any()
    result = model.decode_frame(frame.samples, Mode(n=n, r=r, p=4, cap=6))
    assert result.converged and result.hi_used == 1 and result.failed == 0
    assert np.array_equal(result.decision, code)


def test_small_frame_converges_with_early_stop():
    n, r = 32, 5
    frame = channel.random_frame(8, n, r, 4.5)
    raw = gf.bits_to_symbols((frame.samples < 0).astype(np.int64)) ^ frame.codeword
    assert raw.any()
    mode = Mode(n=n, r=r, p=4, cap=12, early_stop=True)
    result = model.decode_frame(frame.samples, mode)
    assert result.converged and 1 < result.hi_used < mode.cap
    assert len(result.w_dumps) == result.hi_used and len(result.decision_dumps) == result.hi_used
    assert result.failed_dumps[0]
    assert np.array_equal(result.decision, frame.codeword)

    mode.early_stop = False
    full = model.decode_frame(frame.samples, mode)
    assert full.hi_used == mode.cap
    assert np.array_equal(full.decision_dumps[result.hi_used - 1], result.decision)
    assert full.converged == (full.failed == 0 and model.frame_syndromes_zero(full.decision, r))

    alpha, beta = tsr_float.tables_from_mode(mode)
    reference = tsr_float.decode_frame_float(frame.received, n, r, mode.p, alpha, beta, mode.cap)
    assert reference.converged and np.array_equal(reference.decision, frame.codeword)


def test_frame_words_match_word_model():
    rng = np.random.default_rng(60)
    n, r = 34, 5
    mode = Mode(n=n, r=r, p=3, cap=3, early_stop=False, bypass_en=True, bypass_thr=20)
    frame = channel.random_frame(61, n, r, 4.5)
    result = model.decode_frame(frame.samples, mode)
    for h in range(1, 4):
        rin = result.rin_dumps[h - 1]
        expected_rin = model.soft_input(frame.samples, result.w_dumps[h - 2] if h > 1 else 0, mode.alpha[h - 1])
        assert np.array_equal(rin, expected_rin)
        for index in rng.choice(n, 4, replace=False):
            word = rin[index] if h % 2 else rin[:, index]
            single = model.decode_word(word.reshape(-1), mode, h)
            w = result.w_dumps[h - 1][index] if h % 2 else result.w_dumps[h - 1][:, index]
            decision = result.decision_dumps[h - 1][index] if h % 2 else result.decision_dumps[h - 1][:, index]
            assert single.w == w.reshape(-1).tolist()
            assert single.decision == decision.tolist()
            assert single.failed == (index in result.failed_dumps[h - 1])


def test_full_frame_speed():
    frame = channel.random_frame(70, 63, 5, 4.5)
    mode = Mode(n=63, r=5, p=4, cap=8, early_stop=False)
    start = time.perf_counter()
    model.decode_frame(frame.samples, mode)
    assert time.perf_counter() - start < 3.0


# Engine vectors

def test_engine_vector_file(tmp_path):
    path = tmp_path / "engine.vec"
    gen_engine_vectors.main(["--seed", "5", "--words", "30", "--out", str(path)])
    lines = path.read_text().split("\n")
    position = 0
    words = 0
    kinds = set()
    while position < len(lines) and lines[position]:
        fields = lines[position].split()
        assert fields[0] == "WORD"
        n, r, p, bypass_en, thr, beta, index = (int(x, 16) for x in fields[1:])
        assert index == words
        rin = []
        for line in lines[position + 1 : position + 1 + n]:
            assert len(line) == 9
            value = int(line, 16)
            rin += [((value >> (6 * b)) & 0x3F) - (64 if (value >> (6 * b)) & 0x20 else 0) for b in range(BITS)]
        mode = Mode(n=n, r=r, p=p, bypass_en=bool(bypass_en), bypass_thr=thr, beta=[beta] * 16)
        expected = model.decode_word(rin, mode, 1)
        for j, line in enumerate(lines[position + 1 + n : position + 1 + 2 * n]):
            w_text, dec_text = line.split()
            assert len(w_text) == 9 and len(dec_text) == 2
            value = int(w_text, 16)
            w = [((value >> (6 * b)) & 0x3F) - (64 if (value >> (6 * b)) & 0x20 else 0) for b in range(BITS)]
            assert w == expected.w[BITS * j : BITS * j + BITS]
            assert int(dec_text, 16) == expected.decision[j]
        assert lines[position + 1 + 2 * n] == f"DONE {int(expected.failed)}"
        kinds.add((expected.failed, expected.bypass))
        position += 2 + 2 * n
        words += 1
    assert words == 30
    assert kinds >= {(False, False), (True, False), (False, True)}


# Engine vector kinds

def read_vector_file(path):
    def values(text):
        value = int(text, 16)
        return [((value >> (6 * b)) & 0x3F) - (64 if (value >> (6 * b)) & 0x20 else 0) for b in range(BITS)]

    lines = path.read_text().split("\n")
    words = []
    position = 0
    while position < len(lines) and lines[position]:
        fields = lines[position].split()
        assert fields[0] == "WORD"
        header = tuple(int(x, 16) for x in fields[1:])
        n = header[0]
        rin = sum((values(line) for line in lines[position + 1 : position + 1 + n]), [])
        outputs = [line.split() for line in lines[position + 1 + n : position + 1 + 2 * n]]
        w = sum((values(text) for text, _ in outputs), [])
        decision = [int(text, 16) for _, text in outputs]
        done = lines[position + 1 + 2 * n].split()
        assert done[0] == "DONE"
        words.append((header, rin, w, decision, int(done[1])))
        position += 2 + 2 * n
    return words


@pytest.fixture(scope="module")
def vector_records():
    # Runs of 8 hold five words of the other kinds, so 96 words give each of them three turns
    return gen_engine_vectors.write_vectors(io.StringIO(), 11, 96, run=8)


def candidates_from_patterns(result, n):
    """Each valid candidate as bits, rebuilt from the flips and corrections the model reports."""
    found = []
    for pattern in result.patterns:
        if not pattern.valid:
            continue
        symbols = np.array(result.y0)
        for position in pattern.flips:
            symbols[position // BITS] ^= 1 << (position % BITS)
        for degree, value in pattern.corrections:
            symbols[n - 1 - degree] ^= value
        found.append((pattern.index, pattern.metric, gf.symbols_to_bits(symbols)))
    return found


def test_engine_vector_runs(tmp_path):
    path = tmp_path / "runs.vec"
    gen_engine_vectors.main(["--seed", "9", "--words", "40", "--run", "8", "--out", str(path)])
    words = read_vector_file(path)
    assert [header[-1] for header, *_ in words] == list(range(40))
    for start in range(0, 40, 8):
        assert len({header[:-1] for header, *_ in words[start : start + 8]}) == 1
    assert len({header[:-1] for header, *_ in words}) == 5

    for header, rin, w, decision, failed in words:
        n, r, p, bypass_en, thr, beta, _ = header
        mode = Mode(n=n, r=r, p=p, bypass_en=bool(bypass_en), bypass_thr=thr, beta=[beta] * 16)
        expected = model.decode_word(rin, mode, 1)
        assert w == expected.w and decision == expected.decision and failed == int(expected.failed)

    records = gen_engine_vectors.write_vectors(io.StringIO(), 9, 40, run=8)
    for start in range(0, 40, 8):
        kinds = [record["kind"] for record in records[start : start + 8]]
        assert len(set(kinds)) >= 5
        first = kinds.index("cancel")
        assert kinds.count("cancel") == 3 and kinds[first : first + 3] == ["cancel"] * 3


def test_competitor_kinds(vector_records):
    shares = {}
    for kind in gen_engine_vectors.COMPETITOR_KINDS:
        chosen = [record for record in vector_records if record["kind"] == kind]
        assert len(chosen) >= 3
        shares[kind] = np.mean([record["details"]["has_competitor"].any() for record in chosen])
        assert shares[kind] >= 0.8, (kind, shares[kind])
    everything = np.mean([record["details"]["has_competitor"].any() for record in vector_records])
    assert everything > 0.25

    # Competitor flags and r' against the candidates rebuilt from the pattern list
    for record in vector_records:
        result, details, rin, mode = record["result"], record["details"], record["rin"], record["mode"]
        if result.bypass:
            continue
        assert np.array_equal(np.clip(details["raw"], -31, 31), result.w)
        found = candidates_from_patterns(result, mode.n)
        decided = gf.symbols_to_bits(result.decision)
        distinct = {bits.tobytes() for _, _, bits in found}
        assert details["candidates"] == len(distinct)
        for q in range(rin.size):
            rivals = [metric for _, metric, bits in found if bits[q] != decided[q]]
            assert details["has_competitor"][q] == bool(rivals and not result.failed)
            sign = 1 - 2 * decided[q]
            rprime = (min(rivals) - result.metric) * sign if rivals else mode.beta[record["h"] - 1] * sign
            assert details["raw"][q] == rprime - rin[q]


def test_metric_tie_kinds(vector_records):
    chosen = [record for record in vector_records if record["kind"] in gen_engine_vectors.TIE_KINDS]
    winners = set()
    for record in chosen:
        result = record["result"]
        found = candidates_from_patterns(result, record["mode"].n)
        tied = [(index, bits) for index, metric, bits in found if metric == result.metric]
        decided = gf.symbols_to_bits(result.decision)
        assert result.best == min(index for index, _ in tied)
        assert any((bits != decided).any() for _, bits in tied)
        assert record["details"]["has_competitor"].any()
        winners.add(result.best > 0)
    assert winners == {False, True}


def test_lrb_tie_kind(vector_records):
    chosen = [record for record in vector_records if record["kind"] == "lrb_tie"]
    assert chosen
    for record in chosen:
        magnitude = np.abs(record["rin"])
        p = record["mode"].p
        last_position, last_magnitude = record["result"].lrbs[-1]
        same = np.flatnonzero(magnitude == last_magnitude)
        outside = [q for q in same if q not in {position for position, _ in record["result"].lrbs}]
        assert outside and min(outside) > last_position
        assert np.sort(magnitude)[p - 1] == np.sort(magnitude)[p] == last_magnitude


def test_edge_kind(vector_records):
    chosen = [record for record in vector_records if record["kind"] == "edge"]
    hit = set()
    for record in chosen:
        raw, w = record["details"]["raw"], np.array(record["result"].w)
        beta = record["mode"].beta[record["h"] - 1]
        edges = {edge for edge in gen_engine_vectors.EDGES if (raw == edge).any()}
        assert edges == ({-31, 31} if beta == 0 else set(gen_engine_vectors.EDGES))
        assert np.array_equal(w[np.abs(raw) >= 31], np.sign(raw[np.abs(raw) >= 31]) * 31)
        hit |= edges
    assert hit == set(gen_engine_vectors.EDGES)


def cancelled_flips(result, rin):
    """(pattern index, flipped LRBs its corrections set back) for every valid pattern, from the pattern list."""
    found = []
    for pattern in result.patterns:
        if not pattern.valid:
            continue
        corrected = set()
        for degree, value in pattern.corrections:
            symbol = len(result.y0) - 1 - degree
            corrected |= {BITS * symbol + b for b in range(BITS) if value >> b & 1}
        back = [position for position in pattern.flips if position in corrected and rin[position] != 0]
        found.append((pattern.index, back))
    return found


def test_cancel_kind(vector_records):
    chosen = [record for record in vector_records if record["kind"] == "cancel"]
    slots = [0, 0, 0]
    reached = set()
    for record in chosen:
        result, rin, n = record["result"], record["rin"], record["mode"].n
        assert not result.bypass and not result.failed
        found = candidates_from_patterns(result, n)
        assert len({bits.tobytes() for _, _, bits in found}) >= 2
        decided = gf.symbols_to_bits(result.decision)
        codeword = {index: bits for index, _, bits in found}
        with_back = [index for index, back in cancelled_flips(result, rin) if back]
        assert with_back
        reached |= {bool(np.array_equal(codeword[index], decided)) for index in with_back}
        slots[record["index"] % 3] += 1
    assert reached == {False, True}
    assert min(slots) >= 5, slots

    # Taking the cancelled bits off a second time must show at the outputs
    seen = []
    for record in chosen:
        rin, mode, h = record["rin"], record["mode"], record["h"]
        beta = mode.beta[h - 1]
        out = model.decode_words(rin[None, :], mode.n, mode.r, mode.p, beta, mode.bypass_en, mode.bypass_thr)
        flips, corrections = gen_engine_vectors.pattern_bits(out, mode.p)
        reliability = np.abs(rin)
        metric = ((flips ^ corrections) * reliability).sum(axis=1)
        metric -= 2 * ((flips & corrections) * reliability).sum(axis=1)
        decided, w = gen_engine_vectors.outcome_from_metrics(out, rin, metric, beta)
        seen.append(not (np.array_equal(decided, out["decided"][0]) and np.array_equal(w, record["result"].w)))
    assert np.mean(seen) >= 0.8, np.mean(seen)


def test_cancellation_never_changes_outcome(vector_records):
    # The same pattern without the cancelled flips reaches the same codeword at a lower index, so a
    # missed cancellation never shows at the outputs
    for record in vector_records:
        result, rin, mode = record["result"], record["rin"], record["mode"]
        if result.bypass or result.failed:
            continue
        found = candidates_from_patterns(result, mode.n)
        codeword = {index: bits for index, _, bits in found}
        lrbs = [position for position, _ in result.lrbs]
        for index, back in cancelled_flips(result, rin):
            if not back:
                continue
            plain = index & ~sum(1 << lrbs.index(position) for position in back)
            assert plain in codeword and np.array_equal(codeword[plain], codeword[index])

        details = record["cancellation"]
        assert not details["changes_outcome"]
        if record["kind"] == "cancel":
            assert details["cancelled"].max() > 0
