#!/usr/bin/env python3
"""Count with the model how often the corner cases of a test case occur.

Each case may list the counters it relies on under "properties", and the
most half-iterations any of its jobs may take under "hi_used_max". The script
decodes every job of the case as gen_case.py does, prints the counters per
job and for the whole case, and exits nonzero when a listed counter is zero.
"""

import argparse
import importlib.util
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

# Loaded by path to keep dv/ off the module path, where its coverage folder
# would hide the installed package of that name.
_spec = importlib.util.spec_from_file_location("gen_case", os.path.join(HERE, "..", "gen_case.py"))
gen_case = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(gen_case)

import tsr_gf as gf  # noqa: E402
from tsr_model import SOFT_MAX, decode_frame, decode_words, soft_input  # noqa: E402

COUNTERS = {
    "words": "words decoded, bypassed ones included",
    "all_fail": "words in which no test pattern was valid",
    "no_competitor": "bits of decoded words that fell back to beta for want of a competitor",
    "shared_symbol": "words with two or more least reliable bits in one symbol",
    "cancel": "of those, words with a valid candidate that corrects a flipped bit of such a symbol back",
    "zero_samples": "channel samples equal to zero",
    "rail_samples": "channel samples at -16 or 15",
    "sat_rin": "bits whose R + alpha*W was clamped",
    "sat_w": "bits whose extrinsic value was clamped",
    "bypass": "words bypassed",
    "bypass_at_threshold": "bypassed words whose least reliability equals the threshold",
    "below_threshold": "codeword inputs, bypass enabled, least reliability one below the threshold (not bypassed)",
    "bypass_disabled": "codeword inputs at or above the threshold in jobs with the bypass off",
}


def half_iteration_counts(rin, extrinsic_in, samples, mode, h):
    """Counters of one half-iteration; returns (counts, extrinsic, decision)."""
    n, r, p = mode.n, mode.r, mode.p
    counts = dict.fromkeys(COUNTERS, 0)
    columns = h % 2 == 0
    layout = rin.transpose(1, 0, 2) if columns else rin
    words = layout.reshape(n, n * gf.SYMBOL_BITS)
    beta = mode.beta[h - 1]

    # Clamping of R + alpha*W
    raw = samples + ((mode.alpha[h - 1] * extrinsic_in + 8) >> 4)
    counts["sat_rin"] = int((np.abs(raw) > SOFT_MAX).sum())

    out = decode_words(words, n, r, p, beta, mode.bypass_en, mode.bypass_thr)
    bypass = out["bypass"]
    decoded = ~bypass
    valid = out["valid"]
    diff = out["diff"]
    lrb = out["lrb"]
    counts["words"] = n
    counts["bypass"] = int(bypass.sum())
    counts["all_fail"] = int((~out["any_valid"] & decoded).sum())

    # Bypass threshold edges
    reliability = np.abs(words)
    least = reliability[np.arange(n), lrb[:, 0]]
    codeword = (out["base"] == 0).all(axis=1)
    if mode.bypass_en:
        counts["bypass_at_threshold"] = int((bypass & (least == mode.bypass_thr)).sum())
        counts["below_threshold"] = int((codeword & (least == mode.bypass_thr - 1)).sum())
    else:
        counts["bypass_disabled"] = int((codeword & (least >= mode.bypass_thr)).sum())

    # Competitors of the decision
    chosen = diff[np.arange(n), out["best"]]
    differs = (diff ^ chosen[:, None, :]).astype(bool) & valid[:, :, None]
    has_competitor = differs.any(axis=1)
    live = decoded & out["any_valid"]
    counts["no_competitor"] = int((~has_competitor & live[:, None]).sum())

    # Least reliable bits sharing a symbol, and flips corrected back
    patterns = 1 << p
    flips = np.zeros_like(diff)
    for q in range(p):
        pick = ((np.arange(patterns) >> q) & 1).astype(np.int8)
        flips[np.arange(n)[:, None], np.arange(patterns)[None, :], lrb[:, q : q + 1]] |= pick[None, :]
    corrected = diff ^ flips
    cancelled = (flips & corrected).astype(bool) & valid[:, :, None]
    for word in range(n):
        if not decoded[word]:
            continue
        symbols = lrb[word] // gf.SYMBOL_BITS
        values, sizes = np.unique(symbols, return_counts=True)
        shared = values[sizes >= 2]
        if shared.size == 0:
            continue
        counts["shared_symbol"] += 1
        in_shared = np.isin(np.arange(n * gf.SYMBOL_BITS) // gf.SYMBOL_BITS, shared)
        hits = (cancelled[word] & in_shared[None, :]).any(axis=1)
        if hits.any():
            counts["cancel"] += 1

    # Extrinsic clamping, outside bypassed words
    sign = 1 - 2 * out["decided"]
    metric = np.where(valid, out["metric"], 0)
    competitor = np.where(differs, metric[:, :, None], 1 << 20).min(axis=1)
    rprime = np.where(has_competitor & live[:, None], (competitor - out["best_metric"][:, None]) * sign, beta * sign)
    unclamped = rprime - words
    counts["sat_w"] = int(((np.abs(unclamped) > SOFT_MAX) & decoded[:, None]).sum())

    extrinsic = out["extrinsic"].reshape(n, n, gf.SYMBOL_BITS)
    decision = gf.bits_to_symbols(out["decided"]).reshape(n, n)
    if columns:
        extrinsic = extrinsic.transpose(1, 0, 2)
        decision = decision.T
    return counts, np.ascontiguousarray(extrinsic), np.ascontiguousarray(decision)


def job_counts(samples, mode):
    """Counters summed over the half-iterations the model runs for one job."""
    result = decode_frame(samples, mode)
    total = dict.fromkeys(COUNTERS, 0)
    total["zero_samples"] = int((samples == 0).sum())
    total["rail_samples"] = int(((samples == -16) | (samples == 15)).sum())
    extrinsic = np.zeros_like(samples)
    for h in range(1, result.hi_used + 1):
        rin = soft_input(samples, extrinsic, mode.alpha[h - 1])
        counts, extrinsic, decision = half_iteration_counts(rin, extrinsic, samples, mode, h)
        if not np.array_equal(extrinsic, result.w_dumps[h - 1]) or not np.array_equal(decision, result.decision_dumps[h - 1]):
            raise AssertionError(f"half-iteration {h}: counting loop disagrees with decode_frame")
        for key, value in counts.items():
            if key not in ("zero_samples", "rail_samples"):
                total[key] += value
    return result, total


def check_case(path, verbose):
    with open(path) as handle:
        case = json.load(handle)
    case.setdefault("seed", 1)
    if "random" in case:
        case = gen_case.random_case(case)
    name = os.path.splitext(os.path.basename(path))[0]
    totals = dict.fromkeys(COUNTERS, 0)
    hi_used_max = case.get("hi_used_max")
    over = []
    for index, job in enumerate(case["jobs"]):
        mode = gen_case.job_mode(case, job)
        samples = gen_case.frame_samples(case, index, job, mode)
        result, counts = job_counts(samples, mode)
        for key, value in counts.items():
            totals[key] += value
        if hi_used_max is not None and result.hi_used > hi_used_max:
            over.append(index)
        if verbose:
            shown = " ".join(f"{key} {value}" for key, value in counts.items() if value)
            print(f"{name} job {index} n {mode.n} r {mode.r} p {mode.p}: hi_used {result.hi_used} "
                  f"converged {int(result.converged)} failed {result.failed}: {shown}")

    claimed = case.get("properties", [])
    unknown = [key for key in claimed if key not in COUNTERS]
    missing = [key for key in claimed if key in COUNTERS and totals[key] == 0]
    print(f"{name}: " + ", ".join(f"{key} {totals[key]}" for key in claimed if key in COUNTERS))
    for key in unknown:
        print(f"{name}: unknown property {key}")
    for key in missing:
        print(f"{name}: property {key} does not occur")
    for index in over:
        print(f"{name}: job {index} runs past {hi_used_max} half-iterations")
    return not unknown and not missing and not over


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("cases", nargs="+", help="case JSON files")
    parser.add_argument("-v", "--verbose", action="store_true", help="print every counter of every job")
    parser.add_argument("--list", action="store_true", help="describe the counters and stop")
    args = parser.parse_args()
    if args.list:
        for key, text in COUNTERS.items():
            print(f"{key:20s} {text}")
        return 0
    ok = True
    for path in args.cases:
        ok &= check_case(path, args.verbose)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
