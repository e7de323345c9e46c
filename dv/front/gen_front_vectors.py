#!/usr/bin/env python3
"""Writes the front-end testbench vectors: words of R_in with their expected syndromes, LRBs, bypass flag and lane loads."""

import argparse
import random
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import tsr_model as model  # noqa: E402

BITS = 6
PMAX = 5
LANES = 16
MAX_MAG = 31


# Plain GF(2^6) tables, x^6 + x + 1
EXP = []
_value = 1
for _ in range(63):
    EXP.append(_value)
    _value <<= 1
    if _value & 0x40:
        _value ^= 0x43
LOG = {value: e for e, value in enumerate(EXP)}


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[(LOG[a] + LOG[b]) % 63]


def horner_syndromes(rin, n, r):
    """S_1..S_r of the hard decisions, symbol 0 first, as the front end folds them."""
    syn = [0] * r
    for j in range(n):
        y0 = sum(1 << b for b in range(BITS) if rin[BITS * j + b] < 0)
        for i in range(1, r + 1):
            syn[i - 1] = gf_mul(syn[i - 1], EXP[i % 63]) ^ y0
    return syn


def plain_lrbs(rin, p):
    return sorted(range(len(rin)), key=lambda pos: (abs(rin[pos]), pos))[:p]


# Word shapes

def generator(r):
    """g(x) = (x - alpha)(x - alpha^2)...(x - alpha^r), highest degree first."""
    poly = [1]
    for i in range(1, r + 1):
        root = EXP[i]
        poly = [a ^ gf_mul(root, b) for a, b in zip(poly + [0], [0] + poly)]
    return poly


def codeword_bits(rng, n, r, zero):
    """A codeword of the shortened code, symbol 0 first (highest degree)."""
    if zero:
        return [0] * (n * BITS)
    gen = generator(r)
    message = [rng.randrange(64) for _ in range(n - r)]
    remainder = message + [0] * r
    for j in range(n - r):
        lead = remainder[j]
        if lead:
            for d in range(1, r + 1):
                remainder[j + d] ^= gf_mul(lead, gen[d])
    word = message + remainder[n - r :]
    bits = [(symbol >> b) & 1 for symbol in word for b in range(BITS)]
    if any(horner_syndromes([-bit for bit in bits], n, r)):
        raise AssertionError("encoder made a word with nonzero syndromes")
    return bits


def signed(bits, magnitudes):
    return [(-m if bit else m) for bit, m in zip(bits, magnitudes)]


def make_word(rng, n, r, thr, shape):
    count = n * BITS
    if shape == "uniform":
        return [rng.randint(-MAX_MAG, MAX_MAG) for _ in range(count)]
    if shape == "ties":
        return [rng.randint(-3, 3) for _ in range(count)]
    if shape == "saturated":
        return [rng.choice((-31, 31, 31, -31, 0, 1, -1)) for _ in range(count)]
    if shape == "cluster":
        rin = [rng.choice((-1, 1)) * rng.randint(12, 31) for _ in range(count)]
        for _ in range(rng.randint(1, 2)):
            j = rng.randrange(n)
            for b in range(BITS):
                rin[BITS * j + b] = rng.randint(-4, 4)
        return rin
    # Codewords, for zero syndromes and the bypass threshold
    bits = codeword_bits(rng, n, r, zero=(shape == "zero"))
    if shape == "s1zero":
        # Two symbol errors that cancel in S_1 only
        first, second = rng.sample(range(n), 2)
        value = rng.randrange(1, 64)
        other = gf_mul(value, EXP[(second - first) % 63])
        for j, error in ((first, value), (second, other)):
            for b in range(BITS):
                bits[BITS * j + b] ^= error >> b & 1
    low = max(thr, 1)
    magnitudes = [rng.randint(low, MAX_MAG) for _ in range(count)]
    edge = rng.choice(("at", "below", "none", "noise"))
    if edge == "at":
        magnitudes[rng.randrange(count)] = thr
    elif edge == "below":
        magnitudes[rng.randrange(count)] = max(thr - 1, 0)
    rin = signed(bits, magnitudes)
    if edge == "noise":
        for _ in range(rng.randint(1, 3)):
            pos = rng.randrange(count)
            rin[pos] = -rin[pos] if rin[pos] else 5
    return rin


SHAPES = ("uniform", "ties", "saturated", "cluster", "codeword", "zero", "s1zero")


def folds_to_63(lrb, n, r):
    """True when an LRB's exponent b + i m is a nonzero multiple of 63 for some i up to r."""
    for pos in lrb:
        degree = n - 1 - pos // BITS
        for i in range(1, r + 1):
            raw = pos % BITS + i * degree
            if raw and raw % 63 == 0:
                return True
    return False


def exponent_63_word(rng, magnitude):
    """n = 63 with bit 1 of symbol 0 least reliable, so b + i m = 1 + 62 = 63 at i = 1."""
    rin = [rng.choice((-1, 1)) * rng.randint(magnitude + 1, MAX_MAG) for _ in range(63 * BITS)]
    rin[1] = rng.choice((-1, 1)) * magnitude
    return rin


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * index)
    return word


def expected(rin, n, r, p, bypass_en, thr):
    out = model.decode_words(np.array([rin]), n, r, p, 0, bypass_en, thr)
    base = [int(x) for x in out["base"][0]]
    lrb = [int(x) for x in out["lrb"][0]]
    if base != horner_syndromes(rin, n, r):
        raise AssertionError("model syndromes disagree with the Horner fold")
    if lrb != plain_lrbs(rin, p):
        raise AssertionError("model LRBs disagree with the sort by (|R_in|, position)")
    mags = [abs(rin[pos]) for pos in lrb]
    lanes = []
    for pattern in range(1 << p):
        syn = [int(x) for x in out["synd"][0, pattern]]
        metric = sum(mags[q] for q in range(p) if pattern >> q & 1)
        lanes.append((pattern >> 4, pattern & 15, pack(syn, 6), metric, pattern))
    return base, lrb, mags, bool(out["bypass"][0]), lanes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--batches", type=int, default=120)
    parser.add_argument("--out", default="build/front/front_vectors.txt")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    lines = ["# WORD n r p bypass_en thr word_index / n x RIN hex / SYN hex / LRB (pos mag) x 5 / BYPASS / LANE pass lane syn metric flips / END"]
    stats = {"words": 0, "bypass": 0, "zero_syn": 0, "s1_only": 0, "exponent63": 0}

    def add_word(rin, n, r, p, bypass_en, thr):
        base, lrb, mags, bypass, lanes = expected(rin, n, r, p, bypass_en, thr)
        stats["words"] += 1
        stats["bypass"] += bypass
        stats["zero_syn"] += not any(base)
        stats["s1_only"] += base[0] == 0 and any(base)
        stats["exponent63"] += folds_to_63(lrb, n, r)
        lines.append(f"WORD {n} {r} {p} {bypass_en} {thr} {rng.randrange(64)}")
        for j in range(n):
            lines.append(f"RIN {pack(rin[BITS * j : BITS * j + BITS], 6):09x}")
        lines.append(f"SYN {pack(base, 6):011x}")
        pairs = []
        for q in range(PMAX):
            pos = lrb[q] if q < p else 0
            pairs.append(f"{(pos // BITS) << 3 | pos % BITS:03x} {mags[q] if q < p else 0:02x}")
        lines.append("LRB " + " ".join(pairs))
        lines.append(f"BYPASS {int(bypass)}")
        for lane in lanes:
            lines.append("LANE {} {} {:011x} {:03x} {:02x}".format(*lane))
        lines.append("END")
        return lrb

    for batch in range(args.batches):
        n = rng.randint(32, 63)
        r = rng.choice((3, 5, 7))
        p = rng.choice((3, 4, 5))
        bypass_en = int(rng.random() < 0.6)
        thr = rng.randint(0, 20)
        lines.append(f"BATCH {batch}")
        for _ in range(rng.randint(1, 6)):
            shape = rng.choice(SHAPES)
            add_word(make_word(rng, n, r, thr, shape), n, r, p, bypass_en, thr)

    # Directed batch: an LRB exponent of exactly 63, at magnitude 0 and 1
    lines.append(f"BATCH {args.batches}")
    for magnitude in (0, 1):
        lrb = add_word(exponent_63_word(rng, magnitude), 63, 7, 5, 0, 0)
        if lrb[0] != 1 or not folds_to_63(lrb, 63, 7):
            raise AssertionError("directed word does not reach the exponent 63")
    lines.append("FINISH")

    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("\n".join(lines) + "\n")
    print(
        f"{stats['words']} words, {stats['bypass']} bypassed, {stats['zero_syn']} with zero syndromes,"
        f" {stats['s1_only']} with only S_1 zero, {stats['exponent63']} with an LRB exponent of 63 -> {out}"
    )


if __name__ == "__main__":
    main()
