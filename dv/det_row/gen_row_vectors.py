#!/usr/bin/env python3
"""Long-row vectors for the row detector testbench, from the fixed-point model.

The file holds the number of rows, then for each row a line "W h_m h_0 h_p weight"
followed by W lines "u llr", all in signed decimal.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "det_model"))

import tsr_det_channel as channel  # noqa: E402
import tsr_det_model as model  # noqa: E402

LENGTHS = [32, 33, 100, 384]
# window edges and the row ends next to them
EDGE_LENGTHS = [17, 31, 47, 48, 49, 63, 64, 65, 383]
RANDOM_LONG_ROWS = 10
SHORT_ROWS = 24
EDGE_TAPS = [-128, 127, -1, 0, 1]
CHANNEL_SNR_DB = 15.0


def random_row(rng, W):
    u = rng.integers(-256, 256, size=W)
    spikes = rng.random(W) < 0.1
    u[spikes] = rng.choice([-256, 255], size=int(spikes.sum()))
    if rng.random() < 0.3:
        taps = [int(t) for t in rng.choice(EDGE_TAPS, size=3)]
    else:
        taps = [int(t) for t in rng.integers(-128, 128, size=3)]
    # small weights keep most LLRs off the rails, so their D shows through
    weight = int(rng.choice([rng.integers(0, 64), rng.integers(0, 4096), 4095]))
    return u, taps, weight


def channel_rows(rng, W):
    """One row of stage 1 and one of stage 2 on the strong blur, with the channel's mode."""
    mode = channel.channel_mode("strong", CHANNEL_SNR_DB, W=W, H=8, S=2)
    page = channel.page("strong", CHANNEL_SNR_DB, W, 8, int(rng.integers(1 << 30)))
    z = model.equalize(page["samples"], mode)
    first = model.stage(z, None, mode, 1)
    row = int(rng.integers(1, 7))
    taps = [int(t) for t in mode["tgt"][1]]
    return [(z[row], taps, mode["weights"][0]),
            (model.cancel_input(z, first, mode)[row], taps, mode["weights"][1])]


def chain_row(W):
    # With taps (100, 0, 100) and u = 0 every other cell is tied to its neighbour two
    # cells on, so only the row end decides, and every window short of it gives zero.
    u = np.zeros(W, dtype=np.int64)
    u[-1] = 200
    return u, [100, 0, 100], 4095


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    rows = []
    for W in LENGTHS:
        rows += [random_row(rng, W) for _ in range(2)]
        rows += channel_rows(rng, W)
        rows.append(chain_row(W))
    rows += [random_row(rng, W) for W in EDGE_LENGTHS]
    rows += [random_row(rng, int(rng.integers(17, 385))) for _ in range(RANDOM_LONG_ROWS)]
    rows += [random_row(rng, int(rng.integers(2, 17))) for _ in range(SHORT_ROWS)]
    order = rng.permutation(len(rows))

    lines = [str(len(rows))]
    for index in order:
        u, taps, weight = rows[index]
        D = model.row_metrics(np.asarray(u)[None], taps)[0]
        if index % 3 == 0 and len(u) > 16:
            # the largest weight that keeps the row off the rails
            weight = int(min(4095, 127 * 16384 // max(1, int(np.abs(D).max()))))
        llr = model.weigh(D, weight)
        lines.append(f"{len(u)} {taps[0]} {taps[1]} {taps[2]} {weight}")
        lines += [f"{int(a)} {int(b)}" for a, b in zip(u, llr)]
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
