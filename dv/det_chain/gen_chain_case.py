#!/usr/bin/env python3
"""Stimulus and expected beats of the chained test, read detector into decoder.

One product codeword of the decoder (n = 32, r = 5, p = 3) is written as one page
of H = n rows and W = 6n cells, with bit b of symbol (i, j) in cell (i, 6j + b).
The page goes through the detector's channel model on the strong blur, and the
detector's fixed-point model gives the LLR beats on the link between the blocks.
The decoder's model then decodes those LLRs as its channel samples.

The file holds one item a line, a keyword and then hexadecimal fields:

  config  seed source_stall sink_stall watchdog decoder_delay (stalls in per mille;
          decoder_delay 0 submits the decoder's job before the page is sent,
          otherwise that many cycles after the first LLR beat is offered)
  det_reg offset value     a detector register write before its submit
  det_tag tag
  dec_reg offset value     a decoder register write before its submit
  dec_tag tag
  in      tuser tlast data  a raw sample beat into the detector
  link    tuser tlast data  an LLR beat from the detector into the decoder
  out     tuser tlast data  a decoder output beat, the last one its status beat
  det_status word
  dec_status word
  end
"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "det_model"))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import tsr_channel  # noqa: E402
import tsr_det_channel as det_channel  # noqa: E402
import tsr_det_model as det_model  # noqa: E402
import tsr_gf as gf  # noqa: E402
from tsr_model import Mode, decode_frame, input_beats, pack_output, status_word  # noqa: E402

N = 32
R = 5
P = 3
CAP = 8
STAGES = 3
BLUR = "strong"
SNR_DB = 13.0

# Seed bases of the codeword and noise, apart from the channel's own page seeds
CHAIN_SEED = 5000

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
WATCHDOG_CYCLES = 50000


def codeword_page(rng):
    """The information symbols, the n x n codeword and its bits as an n x 6n page."""
    info = tsr_channel.random_info(rng, N, R)
    codeword = tsr_channel.encode_product(info, N, R)
    if gf.syndromes(codeword, R).any() or gf.syndromes(codeword.T, R).any():
        raise RuntimeError("encoded frame is not a product codeword")
    bits = (codeword[..., None] >> np.arange(gf.SYMBOL_BITS)) & 1
    return info, codeword, bits.reshape(N, gf.SYMBOL_BITS * N)


def build(seed):
    rng = np.random.default_rng(CHAIN_SEED + seed)
    det_tag = int(rng.integers(0, 256))
    dec_tag = int(rng.integers(0, 256))
    info, codeword, cells = codeword_page(rng)

    # Channel: blur, noise and 8-bit samples
    x = 1 - 2 * cells
    y = det_channel.blur_page(x, det_channel.psf(BLUR))
    y = y + rng.normal(0.0, det_channel.noise_sigma(BLUR, SNR_DB), size=y.shape)
    samples = det_channel.quantize(y)

    # Detector
    W, H = gf.SYMBOL_BITS * N, N
    det_mode = det_channel.channel_mode(BLUR, SNR_DB, W=W, H=H, S=STAGES, tag=det_tag)
    llr = det_model.detect_page(samples, det_mode)["out"]
    raw_errors = det_channel.bit_errors(cells, llr)
    in_beats = det_model.input_beats(samples, W, H)
    link_beats = det_model.output_beats(llr)
    if len(link_beats) != input_beats(N):
        raise RuntimeError("detector page and decoder frame differ in beats")

    # Decoder
    dec_mode = Mode(n=N, r=R, p=P, cap=CAP)
    result = decode_frame(llr.reshape(N, N, gf.SYMBOL_BITS), dec_mode)
    status = status_word(dec_tag, result.hi_used, result.converged, False, False, result.failed)
    out_beats = pack_output(result.decision, N, R, status)

    # The case must show the chain at work: raw errors left that the decoder removes.
    if raw_errors == 0 or not result.converged or not np.array_equal(result.decision, codeword):
        raise RuntimeError(f"seed {seed}: {raw_errors} raw bit errors, converged {result.converged}, "
                           f"codeword {'restored' if np.array_equal(result.decision, codeword) else 'lost'}")

    source_stall = int(rng.integers(100, 400))
    sink_stall = int(rng.integers(100, 400))
    # Even seeds hold the link back, so the detector's output, stages and input fill and stall.
    decoder_delay = int(rng.integers(1500, 3000)) if seed % 2 == 0 else 0
    lines = [f"config {seed:x} {source_stall:x} {sink_stall:x} {WATCHDOG_CYCLES:x} {decoder_delay:x}"]
    for offset, value in sorted(det_model.register_words(det_mode).items()):
        lines.append(f"det_reg {offset:x} {value:x}")
    lines.append(f"det_tag {det_tag:x}")
    for name, value in dec_mode.registers().items():
        lines.append(f"dec_reg {DECODER_REGS[name]:x} {value:x}")
    lines.append(f"dec_tag {dec_tag:x}")
    for index, data in enumerate(in_beats):
        lines.append(f"in {int(index == 0)} {int(index == len(in_beats) - 1)} {data:x}")
    for index, data in enumerate(link_beats):
        lines.append(f"link {int(index == 0)} {int(index == len(link_beats) - 1)} {data:x}")
    for tuser, tlast, data in out_beats:
        lines.append(f"out {tuser} {tlast} {data:x}")
    lines.append(f"det_status {det_tag | DET_STATUS_VALID:x}")
    lines.append(f"dec_status {status:x}")
    lines.append("end")
    summary = (f"seed {seed}: {raw_errors} raw bit errors of {W * H}, decoder HI_USED {result.hi_used}, "
               f"{len(in_beats)} input beats, {len(link_beats)} link beats, {len(out_beats)} output beats, "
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
