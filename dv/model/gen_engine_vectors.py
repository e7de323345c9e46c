#!/usr/bin/env python3
"""Word-level vectors for the engine testbench."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tsr_gf as gf  # noqa: E402
from tsr_model import SOFT_MAX, Mode, decode_word  # noqa: E402

BITS = gf.SYMBOL_BITS
KINDS = ["noisy", "noisy", "noisy", "zero", "saturated", "failing", "bypass", "bypass_edge", "shared_symbol", "random"]


def pack_symbol(values):
    word = 0
    for b, value in enumerate(values):
        word |= (int(value) & 0x3F) << (6 * b)
    return word


def codeword(rng, n, r):
    return gf.rs_encode(rng.integers(0, 64, n - r), r)


def signed(bits, magnitude):
    return np.where(bits == 1, -magnitude, magnitude)


def noisy_word(rng, n, r, errors, low=1, high=SOFT_MAX):
    bits = gf.symbols_to_bits(codeword(rng, n, r))
    magnitude = rng.integers(low, high + 1, n * BITS)
    rin = signed(bits, magnitude)
    flips = rng.choice(n * BITS, rng.integers(0, errors + 1), replace=False)
    rin[flips] = -np.sign(rin[flips]) * rng.integers(0, 8, flips.size)
    return rin


def make_word(kind, rng, mode, h):
    n, r = mode.n, mode.r
    nbits = n * BITS
    if kind == "noisy":
        return noisy_word(rng, n, r, mode.t + mode.p, low=int(rng.integers(1, 9)))
    if kind == "zero":
        return np.zeros(nbits, dtype=np.int64)
    if kind == "saturated":
        if rng.integers(2):
            return signed(gf.symbols_to_bits(codeword(rng, n, r)), SOFT_MAX)
        return rng.choice([-SOFT_MAX, SOFT_MAX], nbits)
    if kind == "failing":
        # Random words fail in every pattern more often for larger r
        rin = rng.integers(-SOFT_MAX, SOFT_MAX + 1, nbits)
        for _ in range(200):
            if decode_word(rin, mode, h).failed:
                break
            rin = rng.integers(-SOFT_MAX, SOFT_MAX + 1, nbits)
        return rin
    if kind in ("bypass", "bypass_edge"):
        bits = gf.symbols_to_bits(codeword(rng, n, r))
        rin = signed(bits, rng.integers(mode.bypass_thr, SOFT_MAX + 1, nbits))
        if kind == "bypass_edge":
            low = int(np.argmin(np.abs(rin)))
            edge = max(mode.bypass_thr - int(rng.integers(0, 2)), 0)
            rin[low] = np.sign(rin[low] or 1) * edge
        return rin
    if kind == "shared_symbol":
        rin = noisy_word(rng, n, r, (r - 1) // 2, low=10)
        symbol = int(rng.integers(n))
        bits = rng.choice(BITS, int(rng.integers(2, BITS + 1)), replace=False)
        positions = BITS * symbol + bits
        rin[positions] = rng.integers(-3, 4, positions.size)
        return rin
    return rng.integers(-SOFT_MAX, SOFT_MAX + 1, nbits)


def random_mode(rng, p=None):
    mode = Mode(
        n=int(rng.integers(32, 64)),
        r=int(rng.choice([3, 5, 7])),
        p=int(p if p is not None else rng.choice([3, 4, 5])),
        bypass_en=bool(rng.integers(2)),
        bypass_thr=int(rng.integers(0, SOFT_MAX + 1)),
        beta=[int(x) for x in rng.integers(0, 32, 16)],
    )
    mode.check()
    return mode


def write_vectors(out, seed, words, p=None):
    rng = np.random.default_rng(seed)
    failed = bypassed = 0
    for index in range(words):
        mode = random_mode(rng, p)
        kind = KINDS[index % len(KINDS)]
        if kind.startswith("bypass"):
            mode.bypass_en = True
        h = int(rng.integers(1, 17))
        rin = make_word(kind, rng, mode, h)
        result = decode_word(rin, mode, h)
        failed += result.failed
        bypassed += result.bypass

        beta = mode.beta[h - 1]
        out.write(f"WORD {mode.n:x} {mode.r:x} {mode.p:x} {int(mode.bypass_en):x} {mode.bypass_thr:x} {beta:x} {index:x}\n")
        for j in range(mode.n):
            out.write(f"{pack_symbol(rin[BITS * j : BITS * j + BITS]):09x}\n")
        for j in range(mode.n):
            w = pack_symbol(result.w[BITS * j : BITS * j + BITS])
            out.write(f"{w:09x} {result.decision[j]:02x}\n")
        out.write(f"DONE {int(result.failed)}\n")
    return failed, bypassed


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--words", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--p", type=int, choices=[3, 4, 5])
    args = parser.parse_args(argv)
    with open(args.out, "w") as out:
        failed, bypassed = write_vectors(out, args.seed, args.words, args.p)
    print(f"{args.words} words, {failed} failed, {bypassed} bypassed -> {args.out}")


if __name__ == "__main__":
    main()
