#!/usr/bin/env python3
"""Stimulus and expected beats of the chained test, read detector, retry engine and decoder.

One product codeword of the decoder (n = 32, r = 5, p = 3) is written as one page
of H = n rows and W = 6n cells, with bit b of symbol (i, j) in cell (i, 6j + b).
Each read pass of the page goes through the detector's channel model on the strong
blur with noise of its own, and the detector's fixed-point model gives the LLR
beats into the retry engine. The engine's model combines the passes in slot
jobs, and the decoder's model decodes the pages the engine sends.

Odd seeds read the page three times at a low SNR, as firmware does after a failed
decode: a START whose output the decoder fails on, a COMBINE with NO_OUT and a
COMBINE that sends the mean of the three passes, which decodes. Even seeds read it
once at a high SNR through a START at unit weight and gain, which the engine
passes through unchanged, and hold the decoder's job back so that the chain stalls.

The file holds one item a line, a keyword and then hexadecimal fields:

  config  seed source_stall sink_stall watchdog decoder_delay through (stalls in per
          mille; decoder_delay 0 submits each decoder job before its pass starts,
          otherwise that many cycles after the engine offers its first beat;
          through 1 when the engine's output must equal its input)
  det_reg offset value     a detector register write, once before the first pass
  dec_reg offset value     a decoder register write, once before the first pass
  pass    det_tag job_ctrl job_scale job_cells retry_tag dec_tag in link mid out
          one read pass: the detector's tag, the engine's job registers and tag,
          the decoder's tag and the pass's beat counts on each stream (mid 0 for
          NO_OUT, out 0 when the decoder gets no job)
  det_status word          one a pass
  retry_status word flips mag slot_word
                           one a pass, with the SLOT register after the job
  dec_status word          one a decoder job
  in      tuser tlast data  a raw sample beat into the detector
  link    tuser tlast data  an LLR beat from the detector into the engine
  mid     tuser tlast data  a combined LLR beat from the engine into the decoder
  out     tuser tlast data  a decoder output beat, the last of a job its status beat
  sent    data             a data beat of the sent information symbols, as the
                           decoder's last job must deliver them
  end
"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "det_model"))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "retry_model"))

import tsr_channel  # noqa: E402
import tsr_det_channel as det_channel  # noqa: E402
import tsr_det_model as det_model  # noqa: E402
import tsr_gf as gf  # noqa: E402
import tsr_retry_model as retry_model  # noqa: E402
from tsr_model import Mode, decode_frame, input_beats, pack_output, status_word  # noqa: E402

N = 32
R = 5
P = 3
CAP = 8
STAGES = 3
BLUR = "strong"
SLOTS = 2
CELLS = gf.SYMBOL_BITS * N * N

# Seed bases of the codeword and of the noise of each pass, apart from the channel's own page seeds
CHAIN_SEED = 5000
NOISE_SEED = 7000
SEARCH_LIMIT = 50

UNIT_WEIGHT = 16
UNIT_GAIN = 128

# One job a pass: (op, slot, weight, gain, NO_OUT), and a decoder job for every page sent. At 10 dB
# one pass leaves about 6 % raw bit errors, far more than the decoder corrects, and the mean of three
# passes at unit weight (G = 128 / 3, rounded) leaves about 1.5 %, which it decodes, so the noise
# search below almost always takes its first draw. The middle gain, that of two passes, is never
# seen because of NO_OUT.
RETRY = {
    "snr_db": 10.0,
    "passes": [
        (retry_model.OP_START, 0, UNIT_WEIGHT, UNIT_GAIN, False),
        (retry_model.OP_COMBINE, 0, UNIT_WEIGHT, 64, True),
        (retry_model.OP_COMBINE, 0, UNIT_WEIGHT, 43, False),
    ],
    "through": False,
}
THROUGH = {
    "snr_db": 13.0,
    "passes": [(retry_model.OP_START, 1, UNIT_WEIGHT, UNIT_GAIN, False)],
    "through": True,
}

DECODER_REGS = {
    "MODE": 0x004,
    "BYPASS": 0x008,
    "ALPHA0": 0x010,
    "ALPHA1": 0x014,
    "BETA0": 0x018,
    "BETA1": 0x01C,
    "BETA2": 0x020,
    "BETA3": 0x024,
}
DET_STATUS_VALID = 1 << 31
WATCHDOG_CYCLES_PER_PASS = 40000


def codeword_page(rng):
    """The information symbols, the n x n codeword and its bits as an n x 6n page."""
    info = tsr_channel.random_info(rng, N, R)
    codeword = tsr_channel.encode_product(info, N, R)
    if gf.syndromes(codeword, R).any() or gf.syndromes(codeword.T, R).any():
        raise RuntimeError("encoded frame is not a product codeword")
    bits = (codeword[..., None] >> np.arange(gf.SYMBOL_BITS)) & 1
    return info, codeword, bits.reshape(N, gf.SYMBOL_BITS * N)


def read_pass(blurred, snr_db, det_mode, rng):
    """Samples and detector LLRs of one read pass with its own noise."""
    y = blurred + rng.normal(0.0, det_channel.noise_sigma(BLUR, snr_db), size=blurred.shape)
    samples = det_channel.quantize(y)
    return samples, det_model.detect_page(samples, det_mode)["out"]


def combine(passes, llrs):
    """The engine's output LLRs of each pass from its per-cell functions, None for NO_OUT."""
    acc = np.zeros(CELLS, dtype=np.int64)
    outputs = []
    for (op, _, weight, gain, no_out), llr in zip(passes, llrs):
        acc, out, _, _ = retry_model.pass_cells(op, acc, llr.reshape(-1), weight, gain)
        outputs.append(None if no_out else out)
    return outputs


def decode(llr, dec_mode):
    return decode_frame(np.asarray(llr).reshape(N, N, gf.SYMBOL_BITS), dec_mode)


def decoded(result, codeword):
    return result.converged and result.failed == 0 and np.array_equal(result.decision, codeword)


def search_noise(seed, case, codeword, cells, det_mode, dec_mode):
    """The first noise draw, in a fixed order, on which every decoded pass but the last fails and
    the last decodes, every pass with raw bit errors; (draw, samples, LLRs, decoder results)."""
    blurred = det_channel.blur_page(1 - 2 * cells, det_channel.psf(BLUR))
    passes = case["passes"]
    for draw in range(SEARCH_LIMIT):
        reads = [read_pass(blurred, case["snr_db"], det_mode,
                           np.random.default_rng([NOISE_SEED, seed, draw, index]))
                 for index in range(len(passes))]
        llrs = [llr for _, llr in reads]
        if any(det_channel.bit_errors(cells, llr) == 0 for llr in llrs):
            continue
        results = [decode(out, dec_mode) if out is not None else None for out in combine(passes, llrs)]
        outcomes = [decoded(result, codeword) for result in results if result is not None]
        if not outcomes[-1] or any(outcomes[:-1]):
            continue
        return draw, [samples for samples, _ in reads], llrs, results
    raise RuntimeError(f"seed {seed}: no noise draw of {SEARCH_LIMIT} gives the case its decoder outcomes")


def build(seed):
    case = RETRY if seed % 2 else THROUGH
    passes = case["passes"]
    rng = np.random.default_rng(CHAIN_SEED + seed)
    det_tags = [int(t) for t in rng.integers(0, 256, size=len(passes))]
    retry_tags = [int(t) for t in rng.integers(0, 256, size=len(passes))]
    dec_tags = [int(t) for t in rng.integers(0, 256, size=len(passes))]
    info, codeword, cells = codeword_page(rng)

    W, H = gf.SYMBOL_BITS * N, N
    det_mode = det_channel.channel_mode(BLUR, case["snr_db"], W=W, H=H, S=STAGES, tag=det_tags[0])
    dec_mode = Mode(n=N, r=R, p=P, cap=CAP)
    draw, samples, llrs, results = search_noise(seed, case, codeword, cells, det_mode, dec_mode)

    # Retry engine, one job a pass, each status read before the next submit
    engine = retry_model.RetryModel(slots=SLOTS)
    expected = combine(passes, llrs)
    pass_lines = []
    status_lines = []
    in_lines, link_lines, mid_lines, out_lines = [], [], [], []
    raw_errors = []
    for index, (op, slot, weight, gain, no_out) in enumerate(passes):
        in_beats = det_model.input_beats(samples[index], W, H)
        link_data = det_model.output_beats(llrs[index])
        if len(link_data) != input_beats(N):
            raise RuntimeError("detector page and decoder frame differ in beats")
        link_beats = [(int(q == 0), int(q == len(link_data) - 1), data) for q, data in enumerate(link_data)]
        raw_errors.append(det_channel.bit_errors(cells, llrs[index]))

        sent_before = len(engine.output)
        if engine.submit(op, slot, weight, gain, CELLS, no_out, retry_tags[index]):
            raise RuntimeError(f"pass {index + 1}: the engine's model refused the job")
        engine.offer(link_beats)
        mid_beats = engine.output[sent_before:]
        word, flips, mag = engine.read_status()
        if engine.pending or engine.level() != 0 or not word & retry_model.STATUS_VALID:
            raise RuntimeError(f"pass {index + 1}: the engine's model did not finish the job")
        if no_out != (len(mid_beats) == 0):
            raise RuntimeError(f"pass {index + 1}: the engine's model sent {len(mid_beats)} beats")
        if mid_beats and not np.array_equal(retry_model.unpack_beats([d for _, _, d in mid_beats], CELLS),
                                            expected[index]):
            raise RuntimeError(f"pass {index + 1}: job model and per-cell functions disagree")
        if case["through"] and mid_beats != link_beats:
            raise RuntimeError(f"pass {index + 1}: the engine does not pass the page through")

        out_beats = []
        result = results[index]
        if result is not None:
            status = status_word(dec_tags[index], result.hi_used, result.converged, False, False, result.failed)
            out_beats = pack_output(result.decision, N, R, status)

        job_ctrl = op | slot << 4 | int(no_out) << 8
        job_scale = weight | gain << 8
        pass_lines.append(f"pass {det_tags[index]:x} {job_ctrl:x} {job_scale:x} {CELLS:x} {retry_tags[index]:x} "
                          f"{dec_tags[index]:x} {len(in_beats):x} {len(link_beats):x} {len(mid_beats):x} "
                          f"{len(out_beats):x}")
        status_lines.append(f"det_status {det_tags[index] | DET_STATUS_VALID:x}")
        status_lines.append(f"retry_status {word:x} {flips:x} {mag:x} {engine.slot_word(slot):x}")
        if out_beats:
            status_lines.append(f"dec_status {status:x}")
        for q, data in enumerate(in_beats):
            in_lines.append(f"in {int(q == 0)} {int(q == len(in_beats) - 1)} {data:x}")
        link_lines += [f"link {user} {last} {data:x}" for user, last, data in link_beats]
        mid_lines += [f"mid {user} {last} {data:x}" for user, last, data in mid_beats]
        out_lines += [f"out {user} {last} {data:x}" for user, last, data in out_beats]

    # The sent symbols in the decoder's output format, without the status beat
    sent = pack_output(codeword, N, R, 0)[:-1]

    source_stall = int(rng.integers(100, 400))
    sink_stall = int(rng.integers(100, 400))
    # Even seeds hold the engine's output back, so the engine, the detector's output, stages and
    # input fill and stall.
    decoder_delay = int(rng.integers(1500, 3000)) if seed % 2 == 0 else 0
    watchdog = WATCHDOG_CYCLES_PER_PASS * len(passes)
    lines = [f"config {seed:x} {source_stall:x} {sink_stall:x} {watchdog:x} {decoder_delay:x} "
             f"{int(case['through'])}"]
    for offset, value in sorted(det_model.register_words(det_mode).items()):
        lines.append(f"det_reg {offset:x} {value:x}")
    for name, value in dec_mode.registers().items():
        lines.append(f"dec_reg {DECODER_REGS[name]:x} {value:x}")
    lines += pass_lines + status_lines + in_lines + link_lines + mid_lines + out_lines
    lines += [f"sent {data:x}" for _, _, data in sent]
    lines.append("end")

    outcomes = ", ".join(f"pass {index + 1} HI_USED {result.hi_used} converged {int(result.converged)} "
                         f"failed {result.failed}" for index, result in enumerate(results) if result is not None)
    summary = (f"seed {seed}: {len(passes)} pass{'es' if len(passes) > 1 else ''} at {case['snr_db']} dB, "
               f"noise draw {draw}, raw bit errors {raw_errors} of {W * H}, decoder {outcomes}, "
               f"decoder delay {decoder_delay}")
    return lines, summary


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    lines, summary = build(args.seed)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(summary)


if __name__ == "__main__":
    main()
