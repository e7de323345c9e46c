#!/usr/bin/env python3
"""Test vectors for the algebraic lane testbench, with expected results from galois."""

import argparse
import pathlib
import random

import galois
import numpy as np

REPO = pathlib.Path(__file__).resolve().parents[2]
DIRECTED = REPO / "dv" / "tests" / "cases" / "lane_directed.txt"
OUTPUT = REPO / "build" / "lane" / "lane_vectors.txt"

GF = galois.GF(2**6, irreducible_poly="x^6 + x + 1")
ALPHA = GF(2)
ORDER = 63
BITS = 6
PMAX = 5
NO_LRB = 511
METRIC_MAX = 1023

KIND_RANDOM = 0
KIND_SHORTENED = 1
KIND_DIRECTED = 2

_codes = {}


def code(r):
    if r not in _codes:
        _codes[r] = galois.ReedSolomon(ORDER, ORDER - r, field=GF, alpha=ALPHA, c=1)
    return _codes[r]


def syndromes(word, r):
    """S_1..S_r of a word whose symbol j has degree n-1-j."""
    n = len(word)
    degrees = np.arange(n - 1, -1, -1)
    return [int(np.sum(GF(word) * ALPHA ** (i * degrees))) for i in range(1, r + 1)]


def pack_syndromes(synd):
    value = 0
    for i, s in enumerate(synd):
        value |= int(s) << (BITS * i)
    return value


def expected_result(word, r):
    """Bounded-distance decoding of the pattern word by galois.

    galois decodes a shortened word as if the leading symbols were zero and can
    place a correction there, then drop it. Only an answer that is a codeword
    of the shortened code within t symbols counts as valid.
    """
    n = len(word)
    t = (r - 1) // 2
    rs = code(r)
    decoded, count = rs.decode(GF(word), output="codeword", errors=True)
    decoded = np.array(decoded, dtype=np.int64)
    distance = int(np.count_nonzero(decoded != word))
    valid = (
        int(count) >= 0
        and distance <= t
        and not rs.detect(GF(decoded))
        and not any(syndromes(decoded, r))
    )
    if not valid:
        return False, []
    fixes = [(n - 1 - j, int(decoded[j] ^ word[j])) for j in range(n) if decoded[j] != word[j]]
    return True, sorted(fixes)


def random_codeword(rng, n, r):
    message = GF([rng.randrange(64) for _ in range(n - r)])
    return np.array(code(r).encode(message), dtype=np.int64)


def add_errors(rng, word, count):
    word = word.copy()
    for j in rng.sample(range(len(word)), count):
        word[j] ^= rng.randrange(1, 64)
    return word


def shortened_region_word(rng, n, r):
    """A word whose nearest full-length codeword is corrected at a degree >= n.

    The full-length error has up to t symbols, at least one at a degree of the
    shortened region. A systematic full-length codeword that equals the error on
    the shortened region cancels it there, so the word is zero-padded as usual.
    """
    t = (r - 1) // 2
    high = rng.randint(1, min(t, ORDER - n))
    low = rng.randint(0, t - high)
    error = np.zeros(ORDER, dtype=np.int64)
    for j in rng.sample(range(ORDER - n), high):
        error[j] = rng.randrange(1, 64)
    for j in rng.sample(range(ORDER - n, ORDER), low):
        error[j] = rng.randrange(1, 64)
    message = [rng.randrange(64) for _ in range(ORDER - r)]
    message[: ORDER - n] = error[: ORDER - n]
    full = np.array(code(r).encode(GF(message)), dtype=np.int64) ^ error
    assert not full[: ORDER - n].any()
    return full[ORDER - n :]


def word_from_syndromes(synd, n):
    """A word of length n with the given syndromes, nonzero only at degrees 0..r-1."""
    r = len(synd)
    matrix = GF([[int(ALPHA ** (i * m)) for m in range(r)] for i in range(1, r + 1)])
    low = np.linalg.solve(matrix, GF(list(synd)))
    word = np.zeros(n, dtype=np.int64)
    for m in range(r):
        word[n - 1 - m] = int(low[m])
    assert syndromes(word, r) == list(synd)
    return word


def read_directed(path):
    vectors = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        r, n = int(fields[0]), int(fields[1])
        powers = fields[2:]
        if len(powers) != r:
            raise ValueError(f"{path.name}: expected {r} syndromes in '{line}'")
        synd = [0 if p == "z" else int(ALPHA ** int(p)) for p in powers]
        vectors.append((r, n, synd))
    return vectors


def soft_side(rng, word, fixes):
    """Magnitudes, LRB positions and flips for one pattern word.

    Some LRBs are placed on bits that the decoder corrects, so that a flip and a
    correction of the same bit cancel in the metric.
    """
    n = len(word)
    mags = [[rng.randrange(32) for _ in range(BITS)] if m < n else [0] * BITS for m in range(ORDER)]
    p = rng.choice((3, 4, 5))
    corrected = [(m, b) for m, value in fixes for b in range(BITS) if value >> b & 1]
    chosen = []
    if corrected and rng.random() < 0.6:
        chosen = rng.sample(corrected, min(len(corrected), rng.randint(1, 3)))
    while len(chosen) < PMAX:
        spot = (rng.randrange(n), rng.randrange(BITS))
        if spot not in chosen:
            chosen.append(spot)
    lrbs = chosen[:PMAX]
    rng.shuffle(lrbs)
    flips = 0
    for q in range(p):
        if rng.random() < 0.6:
            flips |= 1 << q
    return mags, lrbs, flips


def metric_of(mags, lrbs, flips, fixes):
    """Sum of magnitudes over the bits where the candidate differs from Y0."""
    changed = set()
    for q, (m, b) in enumerate(lrbs):
        if flips >> q & 1:
            changed ^= {(m, b)}
    for m, value in fixes:
        for b in range(BITS):
            if value >> b & 1:
                changed ^= {(m, b)}
    return sum(mags[m][b] for m, b in changed)


def cancels(lrbs, flips, fixes):
    """Whether a flipped bit is also corrected."""
    flipped = {lrbs[q] for q in range(PMAX) if flips >> q & 1}
    return any((m, b) in flipped for m, value in fixes for b in range(BITS) if value >> b & 1)


def vector_line(kind, r, n, synd, mags, lrbs, flips, valid, fixes):
    load_metric = sum(mags[m][b] for q, (m, b) in enumerate(lrbs) if flips >> q & 1)
    positions = [8 * m + b for m, b in lrbs] + [NO_LRB] * (PMAX - len(lrbs))
    packed = [sum(mags[m][b] << (5 * b) for b in range(BITS)) for m in range(ORDER)]
    degrees = [m for m, _ in fixes] + [0] * (3 - len(fixes))
    values = [v for _, v in fixes] + [0] * (3 - len(fixes))
    metric = metric_of(mags, lrbs, flips, fixes) if valid else 0
    assert metric <= METRIC_MAX
    fields = [kind, r, n, f"{pack_syndromes(synd):x}", load_metric, f"{flips:x}"]
    fields += positions
    fields += [f"{value:x}" for value in packed]
    fields += [int(valid), len(fixes)] + degrees + [f"{v:x}" for v in values] + [metric]
    return " ".join(str(f) for f in fields)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=3000, help="random vectors")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, default=OUTPUT)
    parser.add_argument("--directed", type=pathlib.Path, default=DIRECTED)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    lines = []
    tally = {"valid": 0, "invalid": 0, "shortened": 0, "directed": 0, "cancelling": 0}

    for r, n, synd in read_directed(args.directed):
        word = word_from_syndromes(synd, n)
        valid, fixes = expected_result(word, r)
        if valid:
            raise AssertionError(f"directed vector r={r} n={n} decodes, but must fail")
        mags, lrbs, flips = soft_side(rng, word, fixes)
        lines.append(vector_line(KIND_DIRECTED, r, n, synd, mags, lrbs, flips, valid, fixes))
        tally["directed"] += 1

    for _ in range(args.count):
        r = rng.choice((3, 5, 7))
        t = (r - 1) // 2
        n = rng.randint(32, ORDER)
        if n < ORDER and rng.random() < 0.15:
            kind = KIND_SHORTENED
            word = shortened_region_word(rng, n, r)
        else:
            kind = KIND_RANDOM
            errors = rng.randint(0, t + 2)
            word = add_errors(rng, random_codeword(rng, n, r), errors)
        valid, fixes = expected_result(word, r)
        if kind == KIND_SHORTENED and valid:
            raise AssertionError("a shortened-region word decoded inside the word")
        if kind == KIND_RANDOM and errors <= t and not valid:
            raise AssertionError(f"{errors} errors at t={t} did not decode")
        synd = syndromes(word, r)
        mags, lrbs, flips = soft_side(rng, word, fixes)
        lines.append(vector_line(kind, r, n, synd, mags, lrbs, flips, valid, fixes))
        if valid and cancels(lrbs, flips, fixes):
            tally["cancelling"] += 1
        tally["shortened" if kind == KIND_SHORTENED else ("valid" if valid else "invalid")] += 1

    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(f"{len(lines)}\n" + "\n".join(lines) + "\n")
    print(f"wrote {len(lines)} vectors to {args.out}: " + ", ".join(f"{k} {v}" for k, v in tally.items()))


if __name__ == "__main__":
    main()
