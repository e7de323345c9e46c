#!/usr/bin/env python3
"""Frames of the 63/56 code that the decoder leaves undecoded after one, two and three combined passes."""

import argparse
import importlib.util
import multiprocessing
import os
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "retry_model"))

import tsr_channel  # noqa: E402
import tsr_retry_model as retry_model  # noqa: E402
from tsr_model import Mode, decode_frame  # noqa: E402


def _load(name, path):
    spec = importlib.util.spec_from_file_location(name, os.path.join(ROOT, path))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


# The decoder's code, search and tables are those of its own accuracy run
accuracy = _load("accuracy", os.path.join("dv", "tests", "accuracy.py"))
N, R, P, CAP = accuracy.N, accuracy.R, accuracy.P, accuracy.CAP
ALPHA, BETA = list(accuracy.ALPHA), list(accuracy.BETA)

# Found with --seed-base 1100000 on 100 frames a point, 0.1 dB apart: one pass
# left 100, 99, 91, 63 and 23 frames undecoded at 4.2, 4.3, 4.4, 4.5 and 4.6 dB.
# We take the highest point that meets the condition of the target. The
# measurement seeds below leave 71 there.
EBN0_DB = 4.5
FRAMES = 100
SEED_BASE = 1000000

# Unit weight for every pass, and the gain that makes the output the mean of
# the passes, so the combined page stays on the scale the decoder's tables were
# tuned for
WEIGHTS = [16, 16, 16]
GAINS = [128, 64, 43]

SINGLE_MIN = 50
DECODED_MIN = 95


def mode():
    return Mode(n=N, r=R, p=P, cap=CAP, early_stop=True, alpha=list(ALPHA), beta=list(BETA))


def stream(seed, index):
    # Stream 0 draws the information and stream p + 1 the noise of pass p, so
    # a pass does not depend on how many passes are drawn
    return np.random.default_rng(np.random.SeedSequence(entropy=seed, spawn_key=(index,)))


def run_frame(task):
    """Decoder outcome after each number of passes: (converged, decision matches the sent frame)."""
    seed, ebn0, weights, gains = task
    info = tsr_channel.random_info(stream(seed, 0), N, R)
    codeword = tsr_channel.encode_product(info, N, R)
    symbols = tsr_channel.bpsk(codeword)
    sigma = tsr_channel.noise_sigma(ebn0, N, R)
    decoder_mode = mode()

    outcomes = []
    acc = np.zeros(symbols.size, dtype=np.int64)
    for index, (weight, gain) in enumerate(zip(weights, gains)):
        # Quantized as the decoder's own input, round(16 y), because its tables were tuned at that scale
        received = symbols + sigma * stream(seed, index + 1).standard_normal(symbols.shape)
        llr = tsr_channel.quantize(received).reshape(-1)
        op = retry_model.OP_START if index == 0 else retry_model.OP_COMBINE
        acc, out, _, _ = retry_model.pass_cells(op, acc, llr, weight, gain)
        result = decode_frame(out.reshape(symbols.shape), decoder_mode)
        outcomes.append((result.converged, bool(np.array_equal(result.decision, codeword))))
    return outcomes


def parse_list(text):
    return [int(value) for value in text.split(",")]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ebn0", type=float, default=EBN0_DB, help="Eb/N0 of every pass, dB")
    parser.add_argument("--frames", type=int, default=FRAMES)
    parser.add_argument("--seed-base", type=int, default=SEED_BASE, help="seed of the first frame")
    parser.add_argument("--weights", type=parse_list, default=WEIGHTS, help="weight of each pass, 16 = 1.0")
    parser.add_argument("--gains", type=parse_list, default=GAINS, help="output gain after each pass, 128 = 1.0")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()
    if len(args.weights) != len(args.gains):
        parser.error("give one weight and one gain for every pass")
    if any(not 0 <= w < 1 << retry_model.WEIGHT_W for w in args.weights):
        parser.error("weights must be 0 to 63")
    if any(not 0 <= g < 1 << retry_model.GAIN_W for g in args.gains):
        parser.error("gains must be 0 to 255")
    passes = len(args.gains)
    mode().check()

    # Build the code once before the workers fork, since its construction takes seconds
    tsr_channel.reed_solomon(R)
    begin = time.time()
    tasks = [(args.seed_base + frame, args.ebn0, args.weights, args.gains) for frame in range(args.frames)]
    with multiprocessing.get_context("fork").Pool(max(1, args.jobs)) as pool:
        frames = pool.map(run_frame, tasks, chunksize=1)
    seconds = time.time() - begin

    # Results table
    print(f"Eb/N0 {args.ebn0} dB, {args.frames} frames from seed {args.seed_base}, "
          f"n = {N}, r = {R}, p = {P}, cap {CAP}")
    print(f"{'passes':>6}  {'weight':>6}  {'gain':>4}  {'not converged':>13}  {'wrong':>5}  "
          f"{'undecoded':>9}  {'decoded':>7}  {'decoded by now':>14}")
    undecoded = []
    ever = np.zeros(args.frames, dtype=bool)
    for index in range(passes):
        converged = np.array([frame[index][0] for frame in frames])
        correct = np.array([frame[index][1] for frame in frames])
        good = converged & correct
        ever |= good
        undecoded.append(int(np.count_nonzero(~good)))
        print(f"{index + 1:>6}  {args.weights[index]:>6}  {args.gains[index]:>4}  "
              f"{np.count_nonzero(~converged):>13}  {np.count_nonzero(converged & ~correct):>5}  "
              f"{undecoded[-1]:>9}  {np.count_nonzero(good):>7}  {np.count_nonzero(ever):>14}")
    print(f"run time {seconds:.0f} s on {args.jobs} jobs")

    # The target holds only at a point where one pass fails at least half the frames
    ok = True
    single_min = SINGLE_MIN * args.frames / FRAMES
    decoded_min = DECODED_MIN * args.frames / FRAMES
    if undecoded[0] < single_min:
        print(f"one pass leaves {undecoded[0]} frames undecoded, fewer than {single_min:g}: "
              f"Eb/N0 {args.ebn0} dB is not an operating point of the target")
        ok = False
    decoded = args.frames - undecoded[-1]
    met = decoded >= decoded_min
    print(f"{passes} combined passes decode {decoded} of {args.frames} frames, target at least {decoded_min:g}: "
          f"{'met' if met else 'MISSED'}")
    return 0 if ok and met else 1


if __name__ == "__main__":
    sys.exit(main())
