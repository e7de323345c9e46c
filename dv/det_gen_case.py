#!/usr/bin/env python3
"""Turn a read detector test case into stimulus and expected files for tb_det_top.

A case is a JSON object:

  seed        seed of the case, also passed to the simulator
  watchdog    cycle limit (default estimated from the pages)
  source      {"stall": per mille of cycles the read channel holds back}
  sink        {"mode": "none" | "random" | "long" | "toggle", "stall": per
              mille, "long": rare long stalls per 100,000 cycles, "long_min",
              "long_max"}; "long" also stalls once near every page's start
  poll        [min, max] idle cycles between the host's LEVEL polls
  mode        fields shared by every page: W, H, S, blur ("mild" or
              "strong"), snr (dB), taps ("channel": the channel's designed
              equalizer, target, weights and gain; "reset": the registers'
              reset values), and optional gain, eq (25 taps), tgt (9 taps),
              weights (3)
  pages       list of pages in submission order, each with tag and any mode
              field, phase (count of block resets before it, default 0),
              data ("channel", "zero", "max", "min", "alternate",
              "random"), seed, tlast (beats early when negative, late when
              positive, or "lost"), cut (the next page's first beat comes
              after this many beats, so it cuts the page), one_beat (the
              first beat carries tlast too), junk (beats without tuser ahead
              of the page, data of a page still open before it), delay
              (idle cycles ahead of it), gate (it waits
              for the host's "go N"), garbage (false leaves the ignored
              lanes of the last beat at zero) and carry (true on the first
              page of a phase after the first: the read channel offers its
              first beat once the phase before has sent its pages, and holds
              it through the reset that begins the page's phase)
  script      the host's script, a list of lines and {"submit": [page
              indices]} or "submit all" (the pages not yet submitted); the
              default submits every page and drains the statuses. A line may
              name @outN (output beats of pages 0 to N-1) or @inN (input
              beats ahead of page N's first beat) plus or minus a number
  perf        {"page_cycles_max": N, "skip": K}: measure the steady-state
              cycles a page past the first K pages and fail above N
  random      {"pages": N, "errors": F, "w_max": N, "h_max": N}: draws N
              pages from the seed (shape, S, channel, tag and data), a share
              F of them with a stream error, and the default script

The host's script commands are those of tb_det_host.sv. Every number in the
files written here is hexadecimal except counts in the script and config.
"""

import argparse
import json
import os
import re
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path = [path for path in sys.path if os.path.abspath(path or ".") != HERE]
sys.path.insert(0, os.path.join(HERE, "det_model"))

import tsr_det_channel as channel  # noqa: E402
import tsr_det_model as model  # noqa: E402

STATUS_VALID = 1 << 31
STATUS_LEN_ERR = 1 << 15
SINK_MODES = {"none": 0, "random": 1, "long": 2, "toggle": 3}
BEAT_MASK = (1 << 64) - 1


def page_mode(case, page):
    """The page's mode: the case's base mode with the page's overrides."""
    spec = dict(case.get("mode", {}))
    spec.update({key: page[key] for key in ("W", "H", "S", "blur", "snr", "taps", "gain", "eq", "tgt", "weights")
                 if key in page})
    W, H, S = int(spec.get("W", 32)), int(spec.get("H", 4)), int(spec.get("S", 3))
    if spec.get("taps", "channel") == "channel":
        mode = channel.channel_mode(spec.get("blur", "mild"), float(spec.get("snr", 12.0)), W=W, H=H, S=S)
    else:
        mode = model.default_mode(W=W, H=H, S=S)
    for key in ("gain", "weights"):
        if key in spec:
            mode[key] = spec[key] if key == "gain" else [int(w) for w in spec[key]]
    if "eq" in spec:
        mode["eq"] = np.array(spec["eq"], dtype=np.int64).reshape(5, 5)
    if "tgt" in spec:
        mode["tgt"] = np.array(spec["tgt"], dtype=np.int64).reshape(3, 3)
    mode["tag"] = int(page["tag"])
    return mode, spec


def page_samples(case, page, index, spec):
    W, H = int(spec.get("W", 32)), int(spec.get("H", 4))
    kind = page.get("data", "channel")
    seed = int(page.get("seed", case.get("seed", 1) * 1000 + index))
    if kind == "channel":
        return channel.page(spec.get("blur", "mild"), float(spec.get("snr", 12.0)), W, H, seed)["samples"]
    if kind == "zero":
        return np.zeros((H, W), dtype=np.int64)
    if kind == "max":
        return np.full((H, W), 127, dtype=np.int64)
    if kind == "min":
        return np.full((H, W), -128, dtype=np.int64)
    if kind == "alternate":
        rows, cols = np.indices((H, W))
        return np.where((rows + cols) % 2 == 0, 127, -128).astype(np.int64)
    if kind == "random":
        return np.random.default_rng(seed).integers(-128, 128, size=(H, W), dtype=np.int64)
    raise ValueError(f"unknown page data {kind}")


def random_pages(case):
    """Pages drawn from the case's seed, a share of them with stream errors."""
    spec = case["random"]
    rng = np.random.default_rng(case.get("seed", 1) + 7919)
    count = int(spec.get("pages", 6))
    pages = []
    for index in range(count):
        page = {
            "tag": int(rng.integers(0, 256)),
            "W": int(rng.integers(32, int(spec.get("w_max", 384)) + 1)),
            "H": int(rng.integers(4, int(spec.get("h_max", 16)) + 1)),
            "S": int(rng.integers(1, 4)),
            "blur": str(rng.choice(["mild", "strong"])),
            "snr": float(rng.choice([8.0, 11.0, 14.0])),
            "data": str(rng.choice(["channel"] * 6 + ["random", "zero", "max"])),
        }
        if rng.random() < spec.get("errors", 0.0):
            error = str(rng.choice(["early", "late", "lost", "cut", "junk", "one_beat"]))
            beats = (page["W"] * page["H"] + 7) // 8
            last = index == count - 1
            if error == "early":
                page["tlast"] = -int(rng.integers(1, beats))
            elif error == "late":
                page["tlast"] = int(rng.integers(1, 6))
            elif error == "lost" and not last:
                page["tlast"] = "lost"
            elif error == "cut" and not last:
                page["cut"] = int(rng.integers(1, beats))
            elif error == "one_beat":
                page["one_beat"] = True
            else:
                page["junk"] = int(rng.integers(1, 6))
        pages.append(page)
    return pages


def build_pages(case):
    """Every page's beats as sent, the samples the detector sees, and its expected results."""
    rng = np.random.default_rng(case.get("seed", 1) + 4099)
    specs = case["pages"]
    pages = []
    for index, page in enumerate(specs):
        mode, spec = page_mode(case, page)
        y = page_samples(case, page, index, spec)
        W, H = mode["W"], mode["H"]
        beats = model.input_beats(y, W, H)
        count = len(beats)
        used = W * H - 8 * (count - 1)
        if page.get("garbage", True) and used < 8:
            beats[-1] |= int(rng.integers(0, 1 << 62)) << (8 * used) & BEAT_MASK

        # The page as the input closes it
        tlast = page.get("tlast", 0)
        cut = page.get("cut")
        sent = count
        len_err = False
        last_flag = True
        if page.get("one_beat"):
            sent = 1
            len_err = count != 1
        elif cut is not None:
            if index + 1 >= len(specs):
                raise ValueError("a cut page needs a page after it")
            sent = int(cut)
            last_flag = False
            len_err = True
        elif tlast == "lost":
            last_flag = False
            len_err = True
            if index + 1 >= len(specs):
                raise ValueError("a page with a lost tlast needs a page after it")
        elif tlast < 0:
            sent = count + int(tlast)
            len_err = True
        elif tlast > 0:
            len_err = True
        if not 1 <= sent <= count:
            raise ValueError(f"page {index}: {sent} beats sent of {count}")

        stream = []
        for t in range(sent):
            last = last_flag and (t == sent - 1) and not (isinstance(tlast, int) and tlast > 0)
            if page.get("one_beat"):
                last = True
            stream.append((int(t == 0), int(last), beats[t]))
        if isinstance(tlast, int) and tlast > 0 and not page.get("one_beat") and cut is None:
            for t in range(tlast):
                stream.append((0, int(t == tlast - 1), int(rng.integers(0, 1 << 63))))
        junk = [(0, int(rng.integers(0, 2)), int(rng.integers(0, 1 << 63))) for _ in range(int(page.get("junk", 0)))]

        pages.append({
            "index": index,
            "phase": int(page.get("phase", 0)),
            "mode": mode,
            "stream": stream,
            "junk": junk,
            "delay": int(page.get("delay", 0)),
            "gate": page.get("gate"),
            "carry": bool(page.get("carry", False)),
            "beats": beats,
            "sent": sent,
            "open": not last_flag,
            "len_err": len_err,
        })

    for index, page in enumerate(pages):
        mode = page["mode"]
        W, H = mode["W"], mode["H"]
        taken = page["beats"][:page["sent"]]
        len_err = page["len_err"]

        # A page left open takes the next page's junk as its own beats until a
        # junk beat with tlast closes it. Junk past the page's length is dropped
        # as after a late tlast, and the tlast decides the length error.
        following = pages[index + 1] if index + 1 < len(pages) else None
        if page["open"] and following is not None and following["phase"] == page["phase"]:
            position = page["sent"]
            for _, last, data in following["junk"]:
                if position < len(page["beats"]):
                    taken.append(data)
                position += 1
                if last:
                    len_err = position != len(page["beats"])
                    break

        # Samples past the last beat taken read as zero
        taken = taken + [0] * (len(page["beats"]) - len(taken))
        seen = model.input_samples(taken, W, H)
        result = model.detect_page(seen, mode)
        page["llr"] = result["llr"]
        page["out"] = model.output_beats(result["out"])
        page["status"] = STATUS_VALID | (STATUS_LEN_ERR if len_err else 0) | (mode["tag"] & 0xFF)
    return pages


def expand_token(text, pages):
    """@outN and @inN with an optional offset, as counts of beats since time zero."""
    def value(match):
        kind, index, offset = match.group(1), int(match.group(2)), int(match.group(3) or 0)
        if kind == "out":
            total = sum(len(page["out"]) for page in pages[:index])
        else:
            total = sum(len(page["junk"]) + len(page["stream"]) for page in pages[:index])
            if index < len(pages):
                total += len(pages[index]["junk"])
        return str(total + offset)
    return re.sub(r"@(out|in)(\d+)([+-]\d+)?", value, text)


def submit_lines(page):
    lines = [f"wr {offset:03x} {word:08x}" for offset, word in sorted(model.register_words(page["mode"]).items())]
    lines.append(f"submit {page['mode']['tag'] & 0xFF:02x}")
    return lines


def host_script(case, pages):
    script = case.get("script", ["submit all", "drain"])
    submitted = set()
    lines = []
    for item in script:
        if isinstance(item, dict) and "submit" in item:
            indices = item["submit"]
        elif item == "submit all":
            indices = [i for i in range(len(pages)) if i not in submitted]
        else:
            lines.append(expand_token(item, pages))
            continue
        for index in indices:
            submitted.add(index)
            lines += submit_lines(pages[index])
    return lines


def estimate_watchdog(case, pages):
    cycles = 20000
    for page in pages:
        mode = page["mode"]
        stripes = (mode["H"] + 3) // 4
        cycles += (stripes + 8) * (mode["W"] + 40) * 2 + 3 * len(page["stream"]) + page["delay"]
    sink = case.get("sink", {})
    source = case.get("source", {})
    factor = 1.0 + 4.0 * (sink.get("stall", 0) + source.get("stall", 0)) / 1000.0
    if sink.get("mode") == "toggle":
        factor += 1.0
    cycles = int(cycles * factor)
    if sink.get("mode") == "long":
        cycles += (len(pages) + 4) * sink.get("long_max", 5000) * 2
    for line in case.get("script", []):
        if isinstance(line, str) and line.startswith(("wait ", "idle ")):
            cycles += int(line.split()[1])
    return cycles


def write_case(case, name, out_dir):
    pages = build_pages(case)
    os.makedirs(out_dir, exist_ok=True)
    sink = case.get("sink", {})
    poll = case.get("poll", [10, 200])
    perf = case.get("perf", {})
    config = {
        "name": name,
        "watchdog": case.get("watchdog", estimate_watchdog(case, pages)),
        "source_stall": case.get("source", {}).get("stall", 0),
        "sink_mode": SINK_MODES[sink.get("mode", "none")],
        "sink_stall": sink.get("stall", 0),
        "sink_long": sink.get("long", 0),
        "sink_long_min": sink.get("long_min", 2000),
        "sink_long_max": sink.get("long_max", 5000),
        "poll_min": poll[0],
        "poll_max": poll[1],
        "page_cycles_max": perf.get("page_cycles_max", 0),
        "perf_skip": perf.get("skip", 2),
        "carries": sum(1 for page in pages if page["carry"]),
    }
    with open(os.path.join(out_dir, "config.txt"), "w") as handle:
        for key, value in config.items():
            handle.write(f"{key} {value}\n")

    phases = sorted({page["phase"] for page in pages})
    carried = {}
    for page in pages:
        if not page["carry"]:
            continue
        first = next(other for other in pages if other["phase"] == page["phase"])
        if page["phase"] == 0 or first is not page or page["junk"] or page["delay"] or page["gate"] is not None:
            raise ValueError(f"page {page['index']}: a carried page begins a later phase, without junk, delay or gate")
        carried[page["phase"] - 1] = page["phase"]
    phases = sorted(set(phases) | set(carried))
    with open(os.path.join(out_dir, "source.txt"), "w") as handle:
        for phase in phases:
            handle.write(f"p {phase}\n")
            for page in pages:
                if page["phase"] != phase:
                    continue
                if page["gate"] is not None:
                    handle.write(f"g {page['gate']}\n")
                if page["delay"]:
                    handle.write(f"d {page['delay']}\n")
                for user, last, data in page["junk"] + page["stream"]:
                    handle.write(f"b {user} {last} {data & BEAT_MASK:016x}\n")
            if phase in carried:
                handle.write(f"c {carried[phase]}\n")

    with open(os.path.join(out_dir, "out.txt"), "w") as handle:
        for phase in phases:
            handle.write(f"p {phase}\n")
            for page in pages:
                if page["phase"] != phase:
                    continue
                handle.write(f"page {page['index']}\n")
                count = len(page["out"])
                for t, data in enumerate(page["out"]):
                    handle.write(f"o {int(t == 0)} {int(t == count - 1)} {data:016x}\n")

    with open(os.path.join(out_dir, "status.txt"), "w") as handle:
        for page in pages:
            handle.write(f"{page['phase']} {page['status']:08x} {page['index']}\n")

    with open(os.path.join(out_dir, "llr.txt"), "w") as handle:
        for page in pages:
            mode = page["mode"]
            handle.write(f"page {page['phase']} {mode['tag'] & 0xFF:02x} {mode['H']} {mode['W']} {mode['S']}\n")
            for llr in page["llr"]:
                for row in np.asarray(llr, dtype=np.int64):
                    handle.write(" ".join(f"{int(v) & 0xFF:02x}" for v in row) + "\n")

    with open(os.path.join(out_dir, "host.txt"), "w") as handle:
        for line in host_script(case, pages):
            handle.write(line + "\n")
    return pages


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("case", help="case file (JSON)")
    parser.add_argument("--out", required=True, help="folder for the generated files")
    args = parser.parse_args()
    with open(args.case) as handle:
        case = json.load(handle)
    if "random" in case:
        case["pages"] = random_pages(case)
    name = os.path.splitext(os.path.basename(args.case))[0]
    pages = write_case(case, name, args.out)
    beats = sum(len(page["out"]) for page in pages)
    print(f"{name}: {len(pages)} pages, {beats} output beats")


if __name__ == "__main__":
    main()
