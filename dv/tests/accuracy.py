#!/usr/bin/env python3
"""Bit errors of the RTL against the floating-point decoder on identical noise.

At each Eb/N0 point the same frames go through the floating-point decoder
(on the unquantized received values) and through the RTL (on the quantized
samples, simulated as generated top-level cases). The information bit errors
of the RTL output are counted from the output stream the simulation captured.
"""

import argparse
import concurrent.futures
import importlib.util
import json
import os
import sys
import types

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import tsr_channel  # noqa: E402
import tsr_float  # noqa: E402
from tsr_model import Mode, decode_frame, unpack_output  # noqa: E402

_spec = importlib.util.spec_from_file_location("run_tests", os.path.join(ROOT, "dv", "run_tests.py"))
run_tests = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(run_tests)

# The 63/56 code at p = 4 and cap 8. On the tuning frames the floating-point
# decoder falls from a bit error rate of about 7e-3 to 4e-4 over these three
# points, between 1e-2 at 4.3 dB and one or two failed frames in 100 at 4.7 dB.
N, R, P, CAP = 63, 7, 4, 8
POINTS = [4.4, 4.5, 4.6]
FRAMES = 100
PART = 25
RATIO_MAX = 1.25
SEED_BASE = 900000
OUT = os.path.join("build", "accuracy")

# Each decoder runs with its own tables, chosen for its fewest bit errors on
# 200 tuning frames a point from seed 700000 up, away from the measurement
# seeds. Beta counts R_in LSBs, which are 1/16 of the channel's +1 at the
# sample scale, and the float tables are in units of that +1. Both decoders did
# better with beta near 1 than with the reset tables.
ALPHA = [0, 8, 12] + [15] * 13
BETA = [12, 14, 17] + [19] * 13
FLOAT_ALPHA = [value / 16.0 for value in [0, 6, 10] + [15] * 13]
FLOAT_BETA = [value / 16.0 for value in [12, 14, 17] + [19] * 13]


def frame_seed(point_index, frame):
    return SEED_BASE + 1000 * point_index + frame


def mode():
    return Mode(n=N, r=R, p=P, cap=CAP, early_stop=True, alpha=list(ALPHA), beta=list(BETA))


def reference_errors(point_index, ebn0, frames):
    """Float and fixed-point bit errors per frame, and the sent information."""
    fixed_mode = mode()
    rows = []
    for frame in range(frames):
        sent = tsr_channel.random_frame(frame_seed(point_index, frame), N, R, ebn0)
        floating = tsr_float.decode_frame_float(sent.received, N, R, P, FLOAT_ALPHA, FLOAT_BETA, CAP, early_stop=True)
        fixed = decode_frame(sent.samples, fixed_mode)
        rows.append({
            "info": sent.info,
            "float": tsr_channel.info_bit_errors(floating.decision, sent.info),
            "fixed": tsr_channel.info_bit_errors(fixed.decision, sent.info),
        })
    return rows


def write_case(name, point_index, ebn0, first, count):
    folder = os.path.join(ROOT, OUT, "cases")
    os.makedirs(folder, exist_ok=True)
    fixed_mode = mode()
    case = {
        "seed": frame_seed(point_index, first) % 100000 + 1,
        "mode": {"n": N, "r": R, "p": P, "cap": CAP, "early_stop": True, "alpha": list(ALPHA), "beta": list(BETA)},
        "jobs": [{"tag": (first + index) & 0xFF, "frame": {"ebn0": ebn0, "seed": frame_seed(point_index, first + index)}}
                 for index in range(count)],
    }
    assert fixed_mode.is_valid()
    path = os.path.join(folder, name + ".json")
    with open(path, "w") as handle:
        json.dump(case, handle, indent=1)
    return path, case


def read_capture(path, count):
    """Information symbols of each frame from the captured output beats."""
    frames, beats = [], []
    with open(path) as handle:
        for line in handle:
            user, last, data = line.split()
            beats.append((int(user), int(last), int(data, 16)))
            if int(last):
                frames.append(unpack_output(beats, N, R))
                beats = []
    if beats or len(frames) != count:
        raise RuntimeError(f"{path}: {len(frames)} frames captured, expected {count}")
    return frames


def run_part(sim_args, name, case_path, case, count, timeout):
    """Simulate one generated case; returns RTL information per frame or raises."""
    out_dir = os.path.join(OUT, name)
    os.makedirs(os.path.join(ROOT, out_dir), exist_ok=True)
    error = run_tests.generate_case(case_path, out_dir)
    if error:
        raise RuntimeError(f"{name}: {error} in {out_dir}")
    capture = os.path.join(ROOT, out_dir, "out_rtl.txt")
    if os.path.exists(capture):
        os.remove(capture)
    command = run_tests.simulator_command(sim_args, case, out_dir) + ["+capture_out"]
    log_path = os.path.join(ROOT, out_dir, "sim.log")
    code, seconds = run_tests.run_logged(command, log_path, timeout=timeout)
    with open(log_path, errors="replace") as handle:
        log = handle.read()
    if code is None:
        raise RuntimeError(f"{name}: time-out after {timeout} s")
    if f"TEST PASSED {name}" not in log or code != 0:
        raise RuntimeError(f"{name}: simulation failed, exit code {code} ({out_dir}/sim.log)")
    return read_capture(capture, count), seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--sim-cmd", help="simulator command prefix, as for run_tests.py")
    parser.add_argument("--sim-template", help="simulator command template, as for run_tests.py")
    parser.add_argument("--filelist-opt", default="-f")
    parser.add_argument("--verilator", action="store_true", help="run on the Verilator build of run_tests.py")
    parser.add_argument("--model-only", action="store_true", help="estimate with the fixed-point model, no simulation")
    parser.add_argument("--frames", type=int, default=FRAMES, help="frames per point")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per simulation")
    args = parser.parse_args(run_tests.join_option_values(sys.argv[1:], ("--filelist-opt",)))
    if not args.model_only and not (args.sim_cmd or args.sim_template or args.verilator):
        parser.error("give --sim-cmd, --sim-template or --verilator, or --model-only")
    sim_args = types.SimpleNamespace(verilator=args.verilator, sim_template=args.sim_template,
                                     sim_cmd=args.sim_cmd, filelist_opt=args.filelist_opt)

    references = [reference_errors(index, ebn0, args.frames) for index, ebn0 in enumerate(POINTS)]

    # RTL runs, PART frames per simulation
    rtl_errors = [[None] * args.frames for _ in POINTS]
    failures = []
    if not args.model_only:
        if args.verilator:
            error = run_tests.build_verilator({4}, args.jobs)
            if error:
                print(error)
                return 1
        parts = []
        for index, ebn0 in enumerate(POINTS):
            for first in range(0, args.frames, PART):
                count = min(PART, args.frames - first)
                name = f"acc_{int(round(ebn0 * 100))}_{first // PART}"
                path, case = write_case(name, index, ebn0, first, count)
                parts.append((index, first, count, name, os.path.relpath(path, ROOT), case))
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = {pool.submit(run_part, sim_args, name, path, case, count, args.timeout): (index, first, name)
                       for index, first, count, name, path, case in parts}
            for future in concurrent.futures.as_completed(futures):
                index, first, name = futures[future]
                try:
                    frames, seconds = future.result()
                except Exception as error:  # a failed part fails the figure, never drops out of it
                    failures.append(str(error))
                    print(f"FAIL {name}: {error}", flush=True)
                    continue
                for offset, (info, _status) in enumerate(frames):
                    sent = references[index][first + offset]["info"]
                    rtl_errors[index][first + offset] = tsr_channel.info_bit_errors(info, sent)
                print(f"ran {name} ({seconds:.0f} s)", flush=True)

    ok = not failures
    label = "fixed-point model" if args.model_only else "RTL"
    for index, ebn0 in enumerate(POINTS):
        rows = references[index]
        floating = sum(row["float"] for row in rows)
        fixed = sum(row["fixed"] for row in rows)
        if args.model_only:
            measured = fixed
        elif any(value is None for value in rtl_errors[index]):
            print(f"Eb/N0 {ebn0} dB: RTL results missing")
            ok = False
            continue
        else:
            measured = sum(rtl_errors[index])
            if measured != fixed:
                print(f"Eb/N0 {ebn0} dB: RTL {measured} bit errors, the fixed-point model {fixed}")
        bits = args.frames * (N - R) ** 2 * 6
        if floating:
            ratio = measured / floating
            met = ratio <= RATIO_MAX
            shown = f"{ratio:.3f}"
        else:
            met = measured == 0
            shown = "0" if met else "unbounded"
        ok &= met
        print(f"Eb/N0 {ebn0} dB, {args.frames} frames: floating point {floating} bit errors "
              f"(BER {floating / bits:.1e}), {label} {measured}, ratio {shown}, target at most {RATIO_MAX}: "
              f"{'met' if met else 'MISSED'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
