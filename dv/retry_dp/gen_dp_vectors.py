#!/usr/bin/env python3
"""Beat vectors for the retry datapath testbench, with A, O, FLIPS and MAG computed in numpy."""

import argparse
import math
import pathlib

import numpy as np

REPO = pathlib.Path(__file__).resolve().parents[2]
OUTPUT = REPO / "build" / "retry_dp" / "vectors.txt"

LANES = 12
LLR_W = 5
ACC_W = 9
ADDR_W = 11
WEIGHT_W = 6
GAIN_W = 8
FLIPS_W = 15
MAG_W = 19
GAP_W = 4
VECTOR_BITS = 408

START, COMBINE, READOUT = 0, 1, 2

# Fields of a vector word, lowest bit first: (name, width)
FIELDS = [
    ("llr", LANES * LLR_W),
    ("old", LANES * ACC_W),
    ("weight", WEIGHT_W),
    ("gain", GAIN_W),
    ("addr", ADDR_W),
    ("first", 1),
    ("last", 1),
    ("use_old", 1),
    ("write", 1),
    ("send", 1),
    ("zero", 1),
    ("new_job", 1),
    ("gap", GAP_W),
    ("acc", LANES * ACC_W),
    ("out", LANES * LLR_W),
    ("flips", FLIPS_W),
    ("mag", MAG_W),
]

CORNER_WEIGHTS = (0, 1, 16, 63)
CORNER_GAINS = (0, 1, 128, 255)
CORNER_LLRS = (-16, 15, 0)
CORNER_OLDS = (-256, 255)


def round_half_away(x, shift):
    """x / 2^shift rounded to the nearest integer, halves away from zero."""
    x = np.asarray(x, dtype=np.int64)
    return np.sign(x) * ((np.abs(x) + (1 << (shift - 1))) >> shift)


def combine(llr, old, weight, gain):
    """A, O, flips and magnitude of one beat; old is zero for a START."""
    llr = np.asarray(llr, dtype=np.int64)
    old = np.asarray(old, dtype=np.int64)
    contribution = round_half_away(weight * llr, 3)
    acc = np.clip(old + contribution, -256, 255)
    out = np.clip(round_half_away(acc * gain, 8), -16, 15)
    flips = int(np.count_nonzero((llr != 0) & (old != 0) & (np.sign(llr) != np.sign(old))))
    mag = int(np.sum(np.abs(llr)))
    return acc, out, flips, mag


def pack_lanes(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (lane * width)
    return word


def pack_vector(fields):
    word = 0
    offset = 0
    for name, width in FIELDS:
        value = int(fields.get(name, 0))
        if value < 0 or value >= 1 << width:
            raise ValueError(f"{name} = {value} does not fit {width} bits")
        word |= value << offset
        offset += width
    assert offset <= VECTOR_BITS
    return word


class Vectors:
    """Jobs of beats, each beat with its stimulus and its expected results."""

    def __init__(self, rng):
        self.rng = rng
        self.jobs = []
        self.tally = {"half_c_pos": 0, "half_c_neg": 0, "half_o_pos": 0, "half_o_neg": 0,
                      "sat_acc_high": 0, "sat_acc_low": 0, "sat_out_high": 0, "sat_out_low": 0,
                      "flips": 0, "beats": 0}

    def gap(self):
        pick = self.rng.random()
        if pick < 0.6:
            return 0
        if pick < 0.9:
            return int(self.rng.integers(1, 4))
        return int(self.rng.integers(4, 1 << GAP_W))

    def beat(self, op, addr, llr, old, weight, gain, send, first, last, zero=False):
        """One beat; old is ignored by the model for a START and for a close beat."""
        used_old = old if (op != START and not zero) else np.zeros(LANES, dtype=np.int64)
        used_llr = np.zeros(LANES, dtype=np.int64) if zero else np.asarray(llr)
        acc, out, flips, mag = combine(used_llr, used_old, weight, gain)
        self.count(used_llr, used_old, acc, weight, gain, flips)
        return {
            "llr": pack_lanes(llr, LLR_W),
            "old": pack_lanes(old, ACC_W),
            "weight": weight,
            "gain": gain,
            "addr": addr,
            "first": int(first),
            "last": int(last),
            "use_old": int(op != START and not zero),
            "write": int(op != READOUT and not zero),
            "send": int(send or zero),
            "zero": int(zero),
            "gap": self.gap(),
            "acc": pack_lanes(acc, ACC_W),
            "out": pack_lanes(out, LLR_W),
            "beat_flips": flips,
            "beat_mag": mag,
        }

    def count(self, llr, old, acc, weight, gain, flips):
        weighted = weight * llr
        scaled = acc * gain
        self.tally["half_c_pos"] += int(np.count_nonzero((weighted > 0) & (weighted % 8 == 4)))
        self.tally["half_c_neg"] += int(np.count_nonzero((weighted < 0) & (weighted % 8 == 4)))
        self.tally["half_o_pos"] += int(np.count_nonzero((scaled > 0) & (scaled % 256 == 128)))
        self.tally["half_o_neg"] += int(np.count_nonzero((scaled < 0) & (scaled % 256 == 128)))
        total = old + round_half_away(weighted, 3)
        self.tally["sat_acc_high"] += int(np.count_nonzero(total > 255))
        self.tally["sat_acc_low"] += int(np.count_nonzero(total < -256))
        rounded = round_half_away(scaled, 8)
        self.tally["sat_out_high"] += int(np.count_nonzero(rounded > 15))
        self.tally["sat_out_low"] += int(np.count_nonzero(rounded < -16))
        self.tally["flips"] += flips
        self.tally["beats"] += 1

    def random_llrs(self, count):
        pick = self.rng.random(count)
        values = self.rng.integers(-16, 16, count)
        values[pick < 0.25] = self.rng.choice(CORNER_LLRS, count)[pick < 0.25]
        return values

    def random_olds(self, count):
        pick = self.rng.random(count)
        values = self.rng.integers(-256, 256, count)
        small = self.rng.integers(-8, 9, count)
        corner = self.rng.choice((-256, -255, -1, 0, 1, 254, 255), count)
        values[pick < 0.3] = small[pick < 0.3]
        values[pick > 0.8] = corner[pick > 0.8]
        return values

    def random_scale(self):
        weight = int(self.rng.choice(CORNER_WEIGHTS)) if self.rng.random() < 0.3 else \
            int(self.rng.integers(0, 1 << WEIGHT_W))
        gain = int(self.rng.choice(CORNER_GAINS)) if self.rng.random() < 0.3 else \
            int(self.rng.integers(0, 1 << GAIN_W))
        return weight, gain

    def add_job(self, op, cells, weight, gain, send, per_beat_scale=False, stop=None,
                fill_from=None, llrs=None, olds=None):
        """A job of ceil(cells / 12) beats. stop ends it early (an abort) after that many
        beats, with a close beat when output pages have started; fill_from zero-fills the
        LLRs from that beat on (an early end)."""
        beats = math.ceil(cells / LANES)
        issued = beats if stop is None else stop
        job = []
        for q in range(issued):
            valid = min(LANES, cells - LANES * q)
            llr = self.random_llrs(LANES) if llrs is None else np.asarray(llrs[q])
            old = self.random_olds(LANES) if olds is None else np.asarray(olds[q])
            if op == READOUT or (fill_from is not None and q >= fill_from):
                llr = np.zeros(LANES, dtype=np.int64)
            llr[valid:] = 0
            if op == START:
                old = self.rng.integers(-256, 256, LANES)
            else:
                old[valid:] = 0
            if per_beat_scale:
                weight, gain = self.random_scale()
            job.append(self.beat(op, q, llr, old, weight, gain, send, q == 0, q == beats - 1))
        if stop is not None and send and stop > 0:
            junk_llr = self.rng.integers(-16, 16, LANES)
            junk_old = self.rng.integers(-256, 256, LANES)
            job.append(self.beat(op, stop, junk_llr, junk_old, weight, gain, True, False, True,
                                 zero=True))
        if job:
            self.jobs.append(job)

    def directed(self):
        # Every corner weight and gain on lanes that pair the corner LLRs with saturated and
        # small old values
        pairs = [(l, a) for l in CORNER_LLRS + (4, -4, 1, -1) for a in CORNER_OLDS + (0, 1, -1)]
        for weight in CORNER_WEIGHTS:
            for gain in CORNER_GAINS:
                rows = [pairs[i:i + LANES] for i in range(0, len(pairs), LANES)]
                llrs = [[p[0] for p in row] + [0] * (LANES - len(row)) for row in rows]
                olds = [[p[1] for p in row] + [0] * (LANES - len(row)) for row in rows]
                self.add_job(COMBINE, LANES * len(rows), weight, gain, True, llrs=llrs, olds=olds)

        # START at unit weight and gain passes every LLR through
        values = list(range(-16, 16))
        llrs = [values[i:i + LANES] + [0] * (LANES - len(values[i:i + LANES]))
                for i in range(0, len(values), LANES)]
        self.add_job(START, len(values), 16, 128, True, llrs=llrs)
        for beat, row in zip(self.jobs[-1], llrs):
            out = [(beat["out"] >> (LLR_W * j)) & 31 for j in range(LANES)]
            if out != [v & 31 for v in row]:
                raise AssertionError("START at w = 16, G = 128 does not pass the LLRs through")

        # Rounding halves of c (w L = 4 mod 8) and of O (A G = 128 mod 256), both signs
        for weight, llr in ((1, 4), (3, 4), (4, 1), (12, 1), (20, 1), (2, 2), (28, 3)):
            row = [llr, -llr] * (LANES // 2)
            self.add_job(START, LANES, weight, 128, True, llrs=[row])
        for gain, acc in ((128, 1), (128, 3), (1, 128), (64, 2), (128, 255), (192, 2), (255, 128)):
            row = [acc, -acc] * (LANES // 2)
            self.add_job(READOUT, LANES, 0, gain, True, olds=[row])

        # Sums from the old value's saturation ends and the largest contributions
        for weight in (63, 62, 48):
            llrs = [[-16, 15] * 6, [15, -16] * 6]
            olds = [[-256, 255] * 6, [-256, 255] * 6]
            self.add_job(COMBINE, 2 * LANES, weight, 255, True, llrs=llrs, olds=olds)

    def random_jobs(self, count):
        for _ in range(count):
            op = int(self.rng.choice((START, COMBINE, READOUT), p=(0.3, 0.5, 0.2)))
            pick = self.rng.random()
            if pick < 0.5:
                cells = int(self.rng.integers(12, 241))
            elif pick < 0.8:
                cells = int(self.rng.integers(12, 25)) if self.rng.random() < 0.5 else \
                    LANES * int(self.rng.integers(1, 9))
            else:
                cells = int(self.rng.integers(241, 1201))
            weight, gain = self.random_scale()
            send = op == READOUT or self.rng.random() < 0.75
            beats = math.ceil(cells / LANES)
            stop = None
            fill_from = None
            if op != READOUT and self.rng.random() < 0.1:
                stop = int(self.rng.integers(0, beats))
            elif op != READOUT and self.rng.random() < 0.1:
                fill_from = int(self.rng.integers(1, beats + 1))
            self.add_job(op, cells, weight, gain, send, per_beat_scale=self.rng.random() < 0.2,
                         stop=stop, fill_from=fill_from)

    def long_jobs(self):
        self.add_job(COMBINE, 23814, 16, 64, True)
        self.add_job(START, 24576, 20, 100, False)
        self.add_job(READOUT, 24576, 0, 128, True)

    def words(self):
        words = []
        for job in self.jobs:
            flips = sum(beat["beat_flips"] for beat in job)
            mag = sum(beat["beat_mag"] for beat in job)
            for index, beat in enumerate(job):
                fields = dict(beat, new_job=int(index == 0), flips=flips, mag=mag)
                words.append(pack_vector(fields))
        return words


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=300, help="random jobs")
    parser.add_argument("--out", type=pathlib.Path, default=OUTPUT)
    args = parser.parse_args()

    vectors = Vectors(np.random.default_rng(args.seed))
    vectors.directed()
    vectors.random_jobs(args.jobs)
    vectors.long_jobs()
    words = vectors.words()

    missing = [name for name, value in vectors.tally.items() if value == 0]
    if missing:
        raise SystemExit(f"vectors miss {', '.join(missing)}")

    digits = VECTOR_BITS // 4
    args.out.parent.mkdir(parents=True, exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write(f"{len(words):0{digits}x}\n")
        for word in words:
            handle.write(f"{word:0{digits}x}\n")
    print(f"{len(words)} beats in {len(vectors.jobs)} jobs, " +
          ", ".join(f"{name} {value}" for name, value in vectors.tally.items()))


if __name__ == "__main__":
    main()
