#!/usr/bin/env python3
"""Word-level vectors for the engine testbench."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tsr_gf as gf  # noqa: E402
from tsr_model import NO_METRIC, SOFT_MAX, Mode, decode_word, decode_words, sat  # noqa: E402

BITS = gf.SYMBOL_BITS
KINDS = [
    "noisy", "competitor", "noisy", "low_snr", "edge", "zero", "metric_tie", "saturated", "lrb_tie",
    "failing", "competitor", "bypass", "bypass_edge", "low_snr", "noisy", "edge", "shared_symbol",
    "balanced_tie", "random",
]
COMPETITOR_KINDS = ("competitor", "metric_tie", "balanced_tie", "low_snr")
TIE_KINDS = ("metric_tie", "balanced_tie")
EDGES = (-32, -31, 31, 32)
SEARCH_TRIES = 40
# Three in a row cover the three word-buffer slots whatever slot the run starts in
CANCEL_RUN = 3
CANCEL_BLOCK = 8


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


# Model details the written file does not show

def soft_details(rin, mode, h):
    """Competitor flags, r' - R_in before the clamp and the candidates of one word."""
    rin = np.asarray(rin, dtype=np.int64)
    beta = mode.beta[h - 1]
    out = decode_words(rin[None, :], mode.n, mode.r, mode.p, beta, mode.bypass_en, mode.bypass_thr)
    valid = out["valid"][0]
    diff = out["diff"][0].astype(np.int64)
    metric = out["metric"][0]
    decided_usable = bool(out["any_valid"][0]) and not bool(out["bypass"][0])

    chosen = diff[out["best"][0]]
    differs = (diff != chosen[None, :]) & valid[:, None]
    competitor = np.where(differs, metric[:, None], NO_METRIC).min(axis=0)
    has_competitor = (competitor < NO_METRIC) & decided_usable
    sign = 1 - 2 * out["decided"][0]
    best_metric = int(out["best_metric"][0])
    raw = np.where(has_competitor, (competitor - best_metric) * sign, beta * sign) - rin

    # Distinct candidate codewords, each with its lowest pattern index
    candidates = {}
    for index in np.flatnonzero(valid):
        key = diff[index].tobytes()
        if key not in candidates:
            candidates[key] = (int(index), int(metric[index]))
    tied = [index for index, value in candidates.values() if value == best_metric]
    magnitude = np.sort(np.abs(rin))
    return {
        "has_competitor": has_competitor,
        "raw": None if out["bypass"][0] else raw,
        "candidates": len(candidates),
        "tied": sorted(tied) if decided_usable else [],
        "lrb_boundary_tie": bool(magnitude[mode.p - 1] == magnitude[mode.p]),
    }


# Two codewords at distance r+1

def min_weight_values(n, support):
    """Values of the codeword whose nonzero symbols are exactly at support.

    With X_u = alpha^(n-1-j_u), e_u = 1 / (X_u * prod over w != u of (X_u + X_w))
    makes sum of e_u X_u^i vanish for i = 1 to r by Lagrange's identity.
    """
    x = gf.power(n - 1 - np.asarray(support))
    values = []
    for u in range(len(support)):
        denominator = int(x[u])
        for w in range(len(support)):
            if w != u:
                denominator = int(gf.mul(denominator, int(x[u]) ^ int(x[w])))
        values.append(int(gf.inv(denominator)))
    return np.array(values, dtype=np.int64)


def single_bit(value):
    return value != 0 and value & (value - 1) == 0


def pair_codeword(rng, n, r, singles):
    """A weight r+1 codeword with at least `singles` single-bit symbols."""
    while True:
        support = np.sort(rng.choice(n, r + 1, replace=False))
        base = min_weight_values(n, support)
        scalings = [gf.mul(base, int(gf.power(s))) for s in range(gf.ORDER)]
        counts = [sum(single_bit(int(v)) for v in values) for values in scalings]
        best = int(np.argmax(counts))
        if counts[best] >= singles:
            error = np.zeros(n, dtype=np.int64)
            error[support] = scalings[best]
            assert not gf.syndromes(error, r).any()
            return support, error


def balance_metrics(rin, y0_bits, first, second, locked, low):
    """Change non-LRB magnitudes until both codewords have the same metric."""
    magnitude = np.abs(rin)
    toward_first = np.flatnonzero((first != y0_bits) & ~locked)
    toward_second = np.flatnonzero((second != y0_bits) & ~locked)
    delta = int(magnitude[first != y0_bits].sum() - magnitude[second != y0_bits].sum())
    # Raise the lighter side first, then lower the heavier one
    for raise_bits, lower_bits, sign in ((toward_second, toward_first, 1), (toward_first, toward_second, -1)):
        if sign * delta <= 0:
            continue
        for q in raise_bits:
            step = min(sign * delta, SOFT_MAX - magnitude[q])
            magnitude[q] += step
            delta -= sign * step
        for q in lower_bits:
            step = min(sign * delta, magnitude[q] - (low + 1))
            magnitude[q] -= step
            delta -= sign * step
    if delta:
        return None
    return signed(y0_bits, magnitude)


def two_codeword_word(rng, mode, balanced, tie, low=None, high=SOFT_MAX):
    """A received word between two codewords C1 and C2 = C1 + E.

    Unbalanced: Y0 is t symbols from C1 and two LRBs at single-bit symbols of E
    lead to C2. Balanced: Y0 is t+1 symbols from both, one LRB leads to each.
    """
    n, r, p, t = mode.n, mode.r, mode.p, mode.t
    support, error = pair_codeword(rng, n, r, 2)
    first = codeword(rng, n, r)
    second = first ^ error
    singles = [j for j in rng.permutation(support) if single_bit(int(error[j]))]
    if balanced:
        keys = singles[:2]
        rest = [j for j in rng.permutation(support) if j not in keys]
        near_second = [keys[1]] + rest[:t]
    else:
        keys = singles[: int(rng.integers(2, min(len(singles), p) + 1))]
        rest = [j for j in rng.permutation(support) if j not in keys]
        near_second = rest[:t]
    y0 = first.copy()
    y0[near_second] = second[near_second]
    y0_bits = gf.symbols_to_bits(y0)
    first_bits = gf.symbols_to_bits(first)
    second_bits = gf.symbols_to_bits(second)

    # LRBs: the key bits plus random others, all below every other magnitude
    key_bits = [BITS * j + int(error[j]).bit_length() - 1 for j in keys]
    others = np.setdiff1d(np.arange(n * BITS), key_bits)
    lrbs = np.concatenate([key_bits, rng.choice(others, p - len(key_bits), replace=False)]).astype(np.int64)
    if low is None:
        low = int(rng.integers(1, 8))
    magnitude = rng.integers(low + 1, high + 1, n * BITS)
    apart = np.flatnonzero(first_bits != second_bits)
    magnitude[apart] = rng.integers(low + 1, min(low + 12, high) + 1, apart.size)
    magnitude[lrbs] = rng.integers(0, low + 1, p)
    magnitude[lrbs] = np.maximum(magnitude[lrbs], y0_bits[lrbs])
    rin = signed(y0_bits, magnitude)
    if tie:
        locked = np.zeros(n * BITS, dtype=bool)
        locked[lrbs] = True
        rin = balance_metrics(rin, y0_bits, first_bits, second_bits, locked, low)
    return rin


# Other constructed kinds

def low_snr_word(rng, mode):
    """Magnitudes 1 to 6 around two nearby codewords, with extra bit errors."""
    n = mode.n
    rin = two_codeword_word(rng, mode, balanced=bool(rng.integers(2)), tie=False, low=1, high=6)
    flips = rng.choice(n * BITS, int(rng.choice([0, 1, 2, mode.t + 1])), replace=False)
    rin[flips] = -rin[flips]
    return rin


def edge_word(rng, mode, h):
    """One symbol error whose bits put r' - R_in on -32, -31, 31 and 32.

    Without a competitor r' = beta * d, so a corrected bit needs |R_in| = |edge| - beta.
    A zero R_in decides 0, which also serves the 31 edge at beta 31.
    """
    n, r = mode.n, mode.r
    beta = mode.beta[h - 1]
    message = rng.integers(0, 64, n - r)
    symbol = int(rng.integers(n - r))
    while not 2 <= bin(int(message[symbol])).count("1") <= 4:
        message[symbol] = rng.integers(0, 64)
    sent = gf.rs_encode(message, r)
    bits = gf.symbols_to_bits(sent)
    rin = signed(bits, rng.integers(8, SOFT_MAX + 1, n * BITS))

    zeros = [b for b in rng.permutation(BITS) if not sent[symbol] >> b & 1]
    ones = [b for b in rng.permutation(BITS) if sent[symbol] >> b & 1]
    for edge, b in zip(EDGES, [ones[0], ones[1], zeros[0], zeros[1]]):
        level = abs(edge) - beta
        if level > SOFT_MAX:
            continue
        decided = -1 if edge < 0 else 1
        rin[BITS * symbol + b] = -decided * level
    return rin


def lrb_tie_word(rng, mode):
    """Equal magnitudes straddle the last LRB, and one of the tied bits is wrong."""
    n, r, p = mode.n, mode.r, mode.p
    bits = gf.symbols_to_bits(codeword(rng, n, r))
    level = int(rng.integers(0, 10))
    magnitude = rng.integers(level + 1, SOFT_MAX + 1, n * BITS)
    below = p - 1 if level else 0
    group = p - below + int(rng.integers(1, 4))
    picks = rng.choice(n * BITS, below + group, replace=False)
    magnitude[picks[:below]] = rng.integers(0, level, below) if level else 0
    magnitude[picks[below:]] = level
    rin = signed(bits, magnitude)

    # Wrong signs on one tied bit and on a few others
    tied = picks[below:]
    wrong = [int(rng.choice(tied))]
    wrong += list(rng.choice(picks[:below], min(below, int(rng.integers(0, 3))), replace=False))
    wrong += list(rng.choice(n * BITS, int(rng.integers(0, mode.t + 1)), replace=False))
    # A zero R_in stays zero, so it is already wrong where the bit is 1
    rin[wrong] = -rin[wrong]
    return rin


# Flip-and-correct cancellation

def pattern_bits(out, p):
    """Flipped and corrected bits of every pattern of the first word of a decode_words result."""
    lrb = out["lrb"][0]
    patterns = 1 << p
    flips = np.zeros((patterns, out["diff"].shape[2]), dtype=np.int64)
    for q in range(p):
        flips[np.arange(patterns) >> q & 1 == 1, lrb[q]] = 1
    corrections = out["diff"][0].astype(np.int64) ^ flips
    return flips, corrections


def outcome_from_metrics(out, rin, metric, beta):
    """Decision bits and W of the first word for the given pattern metrics."""
    valid = out["valid"][0]
    diff = out["diff"][0].astype(np.int64)
    if out["bypass"][0]:
        return out["decided"][0], out["extrinsic"][0]
    if not valid.any():
        return out["hard"][0], sat(beta * (1 - 2 * out["hard"][0]) - rin)
    metric = np.where(valid, metric, NO_METRIC)
    best = int(np.argmin(metric))
    chosen = diff[best]
    decided = out["hard"][0] ^ chosen
    differs = (diff != chosen[None, :]) & valid[:, None]
    competitor = np.where(differs, metric[:, None], NO_METRIC).min(axis=0)
    sign = 1 - 2 * decided
    rprime = np.where(competitor < NO_METRIC, (competitor - metric[best]) * sign, beta * sign)
    return decided, sat(rprime - rin)


def cancellation_details(rin, mode, h):
    """What the flip-and-correct cancellation does in one word.

    Without the cancellation a bit that is flipped and corrected back adds
    its |R_in| twice. Every codeword reached by such a pattern is also reached
    by the same pattern without that flip, at a lower index and with no
    cancellation, so the decision and W should come out the same either way.
    """
    rin = np.asarray(rin, dtype=np.int64)
    beta = mode.beta[h - 1]
    out = decode_words(rin[None, :], mode.n, mode.r, mode.p, beta, mode.bypass_en, mode.bypass_thr)
    reliability = np.abs(rin)
    valid = out["valid"][0]
    flips, corrections = pattern_bits(out, mode.p)
    cancelled = ((flips & corrections) * reliability[None, :]).sum(axis=1)
    metric = ((flips + corrections) * reliability[None, :]).sum(axis=1)
    decided, extrinsic = outcome_from_metrics(out, rin, metric, beta)

    diff = out["diff"][0]
    chosen = diff[out["best"][0]]
    reaches_decision = valid & (diff == chosen[None, :]).all(axis=1)
    usable = bool(out["any_valid"][0]) and not bool(out["bypass"][0])
    distinct = len({diff[index].tobytes() for index in np.flatnonzero(valid)})
    return {
        "cancelled": np.where(valid, cancelled, 0),
        "in_decision": usable and bool((cancelled[reaches_decision] > 0).any()),
        "in_competitor": usable and bool((cancelled[valid & ~reaches_decision] > 0).any()),
        "distinct": distinct,
        "changes_outcome": usable and not (
            np.array_equal(decided, out["decided"][0]) and np.array_equal(extrinsic, out["extrinsic"][0])
        ),
    }


def shows_cancellation(details):
    return details["distinct"] >= 2 and (details["in_decision"] or details["in_competitor"])


def cancel_word(rng, mode, h):
    """Two nearby codewords, with an LRB moved into a corrected symbol of one of them.

    The bit takes the magnitude of an LRB that the target pattern does not flip,
    and hands its own magnitude to that LRB, so Y0 stays as it was. The target
    pattern plus the moved bit then reaches the same codeword, correcting the
    moved bit back.
    """
    n, p = mode.n, mode.p
    beta = mode.beta[h - 1]
    rin = None
    for _ in range(SEARCH_TRIES):
        if rng.integers(3):
            made = two_codeword_word(rng, mode, balanced=bool(rng.integers(2)), tie=False)
        else:
            made = low_snr_word(rng, mode)
        if made is None:
            continue
        rin = made
        out = decode_words(rin[None, :], n, mode.r, p, beta, mode.bypass_en, mode.bypass_thr)
        if out["bypass"][0] or not out["any_valid"][0]:
            continue

        # Target a corrected pattern of the decision or of another codeword
        valid = out["valid"][0]
        diff = out["diff"][0]
        chosen = diff[out["best"][0]]
        reaches_decision = (diff == chosen[None, :]).all(axis=1)
        corrected = valid & (out["degree"][0] > 0)
        targets = np.flatnonzero(corrected & (reaches_decision == bool(rng.integers(2))))
        if targets.size == 0:
            targets = np.flatnonzero(corrected)
        if targets.size == 0:
            continue
        target = int(rng.choice(targets))

        flips, corrections = pattern_bits(out, p)
        lrb = out["lrb"][0]
        spare = [int(lrb[q]) for q in range(p) if not target >> q & 1 and rin[lrb[q]] != 0]
        symbols = {int(bit) // BITS for bit in np.flatnonzero(corrections[target])}
        movable = [
            BITS * j + b for j in sorted(symbols) for b in range(BITS)
            if not corrections[target, BITS * j + b] and BITS * j + b not in lrb and rin[BITS * j + b] != 0
        ]
        if not spare or not movable:
            continue
        moved = int(rng.choice(movable))
        swapped = int(rng.choice(spare))
        magnitude = np.abs(rin)
        magnitude[[moved, swapped]] = magnitude[[swapped, moved]]
        candidate = signed((rin < 0).astype(np.int64), magnitude)
        if shows_cancellation(cancellation_details(candidate, mode, h)):
            return candidate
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
    if kind in COMPETITOR_KINDS:
        # Keep the first word that shows what the kind is for
        rin = None
        for _ in range(SEARCH_TRIES):
            if kind == "low_snr":
                rin = low_snr_word(rng, mode)
            else:
                balanced = kind == "balanced_tie" or kind == "competitor" and bool(rng.integers(2))
                made = two_codeword_word(rng, mode, balanced, tie=kind in TIE_KINDS)
                if made is None:
                    continue
                rin = made
            details = soft_details(rin, mode, h)
            if kind in TIE_KINDS and len(details["tied"]) >= 2:
                break
            if kind not in TIE_KINDS and details["has_competitor"].any():
                break
        return rin
    if kind == "edge":
        rin = None
        for _ in range(SEARCH_TRIES):
            rin = edge_word(rng, mode, h)
            if not soft_details(rin, mode, h)["has_competitor"].any():
                break
        return rin
    if kind == "lrb_tie":
        return lrb_tie_word(rng, mode)
    if kind == "cancel":
        return cancel_word(rng, mode, h)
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


def write_word(out, index, mode, h, rin, result):
    """Header, n lines of R_in, n lines of W and decision, then DONE with the failed flag.

    Bit b of a symbol takes bits 6b+5..6b of a packed value, and every number is hexadecimal.
    """
    beta = mode.beta[h - 1]
    out.write(f"WORD {mode.n:x} {mode.r:x} {mode.p:x} {int(mode.bypass_en):x} {mode.bypass_thr:x} {beta:x} {index:x}\n")
    for j in range(mode.n):
        out.write(f"{pack_symbol(rin[BITS * j : BITS * j + BITS]):09x}\n")
    for j in range(mode.n):
        w = pack_symbol(result.w[BITS * j : BITS * j + BITS])
        out.write(f"{w:09x} {result.decision[j]:02x}\n")
    out.write(f"DONE {int(result.failed)}\n")


def word_kinds(rng, words, run):
    """Three cancel words in a row somewhere in every run, the other kinds in turn around them.

    Runs shorter than three take the cancel words in blocks of eight words instead.
    """
    block = run if run >= CANCEL_RUN else CANCEL_BLOCK
    kinds = []
    turn = 0
    for start in range(0, words, block):
        size = min(block, words - start)
        first = int(rng.integers(0, size - CANCEL_RUN + 1)) if size >= CANCEL_RUN else size
        for position in range(size):
            if first <= position < first + CANCEL_RUN:
                kinds.append("cancel")
            else:
                kinds.append(KINDS[turn % len(KINDS)])
                turn += 1
    return kinds


def write_vectors(out, seed, words, p=None, run=1):
    """Write the words and return one record per word."""
    rng = np.random.default_rng(seed)
    kinds_of = word_kinds(rng, words, run)
    records = []
    for start in range(0, words, run):
        indices = range(start, min(start + run, words))
        kinds = [kinds_of[index] for index in indices]
        mode = random_mode(rng, p)
        if any(kind.startswith("bypass") for kind in kinds):
            mode.bypass_en = True
        h = int(rng.integers(1, 17))
        for index, kind in zip(indices, kinds):
            rin = np.asarray(make_word(kind, rng, mode, h), dtype=np.int64)
            result = decode_word(rin, mode, h)
            write_word(out, index, mode, h, rin, result)
            records.append({
                "kind": kind,
                "mode": mode,
                "h": h,
                "index": index,
                "rin": rin,
                "result": result,
                "details": soft_details(rin, mode, h),
                "cancellation": cancellation_details(rin, mode, h),
            })
    return records


def summary(records):
    lines = []
    failed = sum(record["result"].failed for record in records)
    bypassed = sum(record["result"].bypass for record in records)
    lines.append(f"{len(records)} words, {failed} failed, {bypassed} bypassed")

    def competitor_line(label, chosen):
        if not chosen:
            return
        with_bits = sum(bool(record["details"]["has_competitor"].any()) for record in chosen)
        bits = sum(int(record["details"]["has_competitor"].sum()) for record in chosen)
        total = sum(record["rin"].size for record in chosen)
        lines.append(
            f"{label}: competitor in {with_bits} of {len(chosen)} words ({100 * with_bits / len(chosen):.0f}%), "
            f"{bits} of {total} bits ({100 * bits / total:.2f}%)"
        )

    competitor_line("all words", records)
    for kind in COMPETITOR_KINDS:
        competitor_line(kind, [record for record in records if record["kind"] == kind])

    edges = dict.fromkeys(EDGES, 0)
    for record in records:
        raw = record["details"]["raw"]
        if raw is None or record["result"].bypass:
            continue
        for edge in EDGES:
            edges[edge] += int((raw == edge).sum())
    lines.append("bits with r' - R_in on " + ", ".join(f"{edge}: {count}" for edge, count in edges.items()))
    ties = sum(len(record["details"]["tied"]) >= 2 for record in records)
    boundary = sum(record["details"]["lrb_boundary_tie"] for record in records)
    lines.append(f"{ties} words with tied distinct candidates, {boundary} with tied magnitudes at the LRB boundary")

    cancel = [record for record in records if record["kind"] == "cancel"]
    shown = [record for record in cancel if shows_cancellation(record["cancellation"])]
    by_slot = [sum(record["index"] % 3 == slot for record in shown) for slot in range(3)]
    lines.append(
        f"cancel: {len(shown)} of {len(cancel)} words reach a candidate through a flipped bit corrected back, "
        "by word number mod 3: " + ", ".join(f"{slot}: {count}" for slot, count in enumerate(by_slot))
    )
    everywhere = [record for record in records if shows_cancellation(record["cancellation"])]
    changed = sum(record["cancellation"]["changes_outcome"] for record in records)
    lines.append(f"all words: {len(everywhere)} show the cancellation, {changed} change outcome without it")
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(description="Word-level vectors for the engine testbench.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--words", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--p", type=int, choices=[3, 4, 5])
    parser.add_argument("--run", type=int, default=1, help="words that share one mode and half-iteration")
    args = parser.parse_args(argv)
    if args.run < 1:
        parser.error("--run must be at least 1")
    with open(args.out, "w") as out:
        records = write_vectors(out, args.seed, args.words, args.p, args.run)
    lines = summary(records)
    lines[0] += f" -> {args.out}"
    print("\n".join(lines))


if __name__ == "__main__":
    main()
