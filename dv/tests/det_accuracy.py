#!/usr/bin/env python3
"""Bit errors of the read detector's RTL against its floating-point model on identical pages.

At each SNR point of the strong blur the same pages go through the floating-point
model and, as one case of back-to-back pages, through the RTL. The RTL's bit errors
are the signs of the output LLRs that the simulation captured, against the sent bits.
"""

import argparse
import concurrent.futures
import importlib.util
import json
import os
import sys
import time
import types

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "det_model"))

import tsr_det_channel as channel  # noqa: E402
import tsr_det_float as detfloat  # noqa: E402
import tsr_det_model as model  # noqa: E402


def _load(name, path):
    spec = importlib.util.spec_from_file_location(name, os.path.join(ROOT, path))
    module = importlib.util.module_from_spec(spec)
    sys.modules[name] = module
    spec.loader.exec_module(module)
    return module


# Loaded by path, as accuracy.py does, to keep dv/ off the module path
run_tests = _load("run_tests", os.path.join("dv", "run_tests.py"))
det_tests = _load("det_tests", os.path.join("dv", "det_tests.py"))

# On tuning pages drawn from seeds 500000 and 600000 up, the floating-point model's
# last stage made about 9e-3 bit errors at 13 dB, 1e-3 at 15 dB and 1e-4 at 17 dB.
BLUR = "strong"
POINTS = [13.0, 15.0, 17.0]
W, H, S = 378, 63, 3
PAGES = 100
RATIO_MAX = 1.25
SEED_BASE = 700000
OUT = os.path.join("build", "det_accuracy")


def page_seed(point_index, page):
    return SEED_BASE + 1000 * point_index + page


def designed_mode(snr):
    """The channel's designed mode at this SNR, and the seeds of the pages it was trained on."""
    seeds = []
    draw = channel.page

    def recording(blur, snr_db, width, height, seed):
        seeds.append(seed)
        return draw(blur, snr_db, width, height, seed)

    channel.page = recording
    try:
        channel._MODES.pop((BLUR, float(snr)), None)
        mode = channel.channel_mode(BLUR, snr, W=W, H=H, S=S)
    finally:
        channel.page = draw
    return mode, seeds


def reference(point_index, snr, mode, pages, fixed):
    """Sent bits, float bit errors per stage and, when asked, the fixed-point model's output errors."""
    rows = []
    for index in range(pages):
        page = channel.page(BLUR, snr, W, H, page_seed(point_index, index))
        floating = detfloat.detect_page(page["samples"], mode)
        row = {
            "bits": page["bits"].astype(np.int8),
            "float": [channel.bit_errors(page["bits"], llr) for llr in floating["llr"]],
        }
        if fixed:
            row["fixed"] = channel.bit_errors(page["bits"], model.detect_page(page["samples"], mode)["out"])
        rows.append(row)
    return rows


def case_of(point_index, snr, mode, pages):
    """A case of back-to-back pages with the designed mode written out, so the RTL runs exactly it."""
    return {
        "seed": point_index + 1,
        "source": {"stall": 0},
        "sink": {"mode": "none"},
        "mode": {
            "W": W, "H": H, "S": S, "blur": BLUR, "snr": snr, "taps": "reset",
            "gain": int(mode["gain"]),
            "eq": [int(v) for v in np.asarray(mode["eq"]).reshape(-1)],
            "tgt": [int(v) for v in np.asarray(mode["tgt"]).reshape(-1)],
            "weights": [int(v) for v in mode["weights"]],
        },
        "pages": [{"tag": index & 0xFF, "seed": page_seed(point_index, index)} for index in range(pages)],
    }


def read_capture(path, pages):
    """Output LLR pages from the captured beats, each checked for its start mark and length."""
    beats_a_page = -(-W * H // model.LLRS_PER_BEAT)
    result, beats = [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            user, last, data = line.split()
            if int(user) != (len(beats) == 0):
                raise RuntimeError(f"{path}: line {number}: tuser {user} at beat {len(beats)} of a page")
            beats.append(int(data, 16))
            if int(last):
                if len(beats) != beats_a_page:
                    raise RuntimeError(f"{path}: page {len(result)} has {len(beats)} beats, not {beats_a_page}")
                result.append(model.output_llrs(beats, W, H))
                beats = []
    if beats or len(result) != pages:
        raise RuntimeError(f"{path}: {len(result)} pages captured, expected {pages}")
    return result


def run_point(sim_args, name, case, pages, timeout):
    """Generate and simulate one point; returns the output LLR pages, seconds and the verdict line."""
    out_dir = os.path.join(OUT, name)
    os.makedirs(os.path.join(ROOT, out_dir), exist_ok=True)
    case_path = os.path.join(ROOT, out_dir, name + ".json")
    with open(case_path, "w") as handle:
        json.dump(case, handle, indent=1)
    started = time.time()
    code, _ = run_tests.run_logged([sys.executable, os.path.join("dv", "det_gen_case.py"), case_path, "--out", out_dir],
                                   os.path.join(ROOT, out_dir, "gen.log"), timeout=timeout)
    if code != 0:
        raise RuntimeError(f"{name}: case generation failed or timed out ({out_dir}/gen.log)")
    capture = os.path.join(ROOT, out_dir, "out_rtl.txt")
    if os.path.exists(capture):
        os.remove(capture)
    command = det_tests.simulator_command(sim_args, case, out_dir) + ["+capture_out"]
    log_path = os.path.join(ROOT, out_dir, "sim.log")
    code, _ = run_tests.run_logged(command, log_path, timeout=timeout)
    if code is None:
        raise RuntimeError(f"{name}: time-out after {timeout} s")
    with open(log_path, errors="replace") as handle:
        log = handle.read()
    passed = f"TEST PASSED {name}" in log and code == 0

    # The capture is read even from a failed run, so its errors are shown, but the point then fails.
    llrs = read_capture(capture, pages)
    return llrs, time.time() - started, passed, f"{out_dir}/sim.log"


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--sim-cmd", help="simulator command prefix, as for det_tests.py")
    parser.add_argument("--sim-template", help="simulator command template, as for det_tests.py")
    parser.add_argument("--filelist-opt", default="-f")
    parser.add_argument("--model-only", action="store_true", help="estimate with the fixed-point model, no simulation")
    parser.add_argument("--pages", type=int, default=PAGES, help="pages per point")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=7200, help="seconds per point")
    args = parser.parse_args(run_tests.join_option_values(sys.argv[1:], ("--filelist-opt",)))
    if not args.model_only and not (args.sim_cmd or args.sim_template):
        parser.error("give --sim-cmd or --sim-template, or --model-only")
    sim_args = types.SimpleNamespace(sim_template=args.sim_template, sim_cmd=args.sim_cmd,
                                     filelist_opt=args.filelist_opt)
    started = time.time()
    ok = True

    # Modes, and training pages kept apart from the measured ones
    modes = []
    training = set()
    for index, snr in enumerate(POINTS):
        mode, trained = designed_mode(snr)
        training.update(trained)
        measured = {page_seed(index, page) for page in range(args.pages)}
        shared = sorted(measured.intersection(trained))
        if not trained or shared:
            print(f"SNR {snr} dB: training seeds {sorted(set(trained))} overlap the measured pages in {shared}")
            ok = False
        modes.append(mode)
    print(f"training pages of the equalizer design: seeds {sorted(training)}; "
          f"measured pages: seeds {page_seed(0, 0)} up, {args.pages} a point")

    # RTL runs, one simulation of back-to-back pages a point
    rtl = [None] * len(POINTS)
    if not args.model_only:
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, min(args.jobs, len(POINTS)))) as pool:
            futures = {}
            for index, snr in enumerate(POINTS):
                name = f"det_acc_{int(round(snr * 10))}"
                case = case_of(index, snr, modes[index], args.pages)
                futures[pool.submit(run_point, sim_args, name, case, args.pages, args.timeout)] = (index, name)
            references = [reference(index, snr, modes[index], args.pages, False) for index, snr in enumerate(POINTS)]
            for future in concurrent.futures.as_completed(futures):
                index, name = futures[future]
                try:
                    llrs, seconds, passed, log = future.result()
                except Exception as error:  # a failed point fails the figure, never drops out of it
                    print(f"FAIL {name}: {error}", flush=True)
                    ok = False
                    continue
                if not passed:
                    print(f"FAIL {name}: the simulation did not pass ({log}); its bit errors are shown but do not count")
                    ok = False
                rtl[index] = {
                    "errors": sum(channel.bit_errors(row["bits"], llr) for row, llr in zip(references[index], llrs)),
                    "zeros": sum(int(np.sum(llr == 0)) for llr in llrs),
                    "passed": passed,
                }
                print(f"ran {name} ({seconds:.0f} s)", flush=True)
    else:
        references = [reference(index, snr, modes[index], args.pages, True) for index, snr in enumerate(POINTS)]

    # Figures
    bits = args.pages * W * H
    label = "fixed-point model" if args.model_only else "RTL"
    for index, snr in enumerate(POINTS):
        rows = references[index]
        stages = [sum(row["float"][s] for row in rows) for s in range(S)]
        floating = stages[-1]
        print(f"SNR {snr} dB: floating-point bit error rate by stage "
              f"{', '.join(f'{count / bits:.2e} ({count})' for count in stages)}")
        if index == len(POINTS) // 2:
            lowered = all(later < earlier for earlier, later in zip(stages, stages[1:]))
            ok &= lowered
            print(f"SNR {snr} dB: every stage lowers the floating-point bit errors: {'met' if lowered else 'MISSED'}")
        if args.model_only:
            measured, zeros = sum(row["fixed"] for row in rows), None
        elif rtl[index] is None:
            print(f"SNR {snr} dB: RTL results missing")
            ok = False
            continue
        else:
            measured, zeros = rtl[index]["errors"], rtl[index]["zeros"]
        if floating:
            ratio = measured / floating
            met = ratio <= RATIO_MAX
            shown = f"{ratio:.3f}"
        else:
            met = False
            shown = "undefined, no floating-point errors"
        ok &= met
        zero_text = "" if zeros is None else f", {zeros} zero output LLRs counted as bit 0"
        print(f"SNR {snr} dB, {args.pages} pages of {H} x {W}: floating point {floating} bit errors "
              f"(BER {floating / bits:.2e}), {label} {measured} (BER {measured / bits:.2e}){zero_text}, "
              f"ratio {shown}, target at most {RATIO_MAX}: {'met' if met else 'MISSED'}")
    print(f"detector accuracy: {'PASSED' if ok else 'FAILED'} in {time.time() - started:.0f} s")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
