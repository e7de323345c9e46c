#!/usr/bin/env python3
"""Runs the unit testbenches in the simulator and prints one summary line."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import sys
import threading
import time

from run_tests import SIM_CACHE_DIR, CompileGate, gated_run, join_option_values, load_known_failures, prepared

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "units"
TIMEOUT_S = 900

# name, vector generator (or None), file lists, top, seeds, plusargs
UNITS = [
    ("host", None, ["dv/host/host.f"], "tb_host_unit", [1, 2, 3], "+seed={seed}"),
    ("store", None, ["dv/store/store.f"], "tb_store", [1, 2], "+seed={seed}"),
    ("front",
     ["dv/front/gen_front_vectors.py", "--seed", "{seed}", "--out", "{dir}/vectors.txt"],
     ["dv/front/front.f"], "tb_front", [1, 2], "+vectors={dir}/vectors.txt"),
    ("lane",
     ["dv/lane/gen_lane_vectors.py", "--seed", "{seed}", "--out", "{dir}/vectors.txt"],
     ["dv/lane/lane.f"], "tb_alg_lane", [1], "+vectors={dir}/vectors.txt"),
    ("engine_p3",
     ["dv/model/gen_engine_vectors.py", "--seed", "{seed}", "--words", "160", "--run", "8", "--p", "3",
      "--out", "{dir}/vectors.txt"],
     ["dv/engine/engine.f"], "tb_engine", [1], "+vectors={dir}/vectors.txt"),
    ("engine_p4",
     ["dv/model/gen_engine_vectors.py", "--seed", "{seed}", "--words", "160", "--run", "8", "--p", "4",
      "--out", "{dir}/vectors.txt"],
     ["dv/engine/engine.f"], "tb_engine", [2], "+vectors={dir}/vectors.txt"),
    ("engine_p5",
     ["dv/model/gen_engine_vectors.py", "--seed", "{seed}", "--words", "96", "--run", "8", "--p", "5",
      "--out", "{dir}/vectors.txt"],
     ["dv/engine/engine.f"], "tb_engine", [3], "+vectors={dir}/vectors.txt"),
    ("sched", None, ["dv/sched/sched.f"], "tb_sched", [1, 2], "+seed={seed}"),
    ("xsyn", None, ["dv/sched/xsyn.f"], "tb_xsyn", [1], "+seed={seed}"),
    ("det_row",
     ["dv/det_row/gen_row_vectors.py", "--seed", "{seed}", "--out", "{dir}/vectors.txt"],
     ["dv/det_row/tb_det_row_det.f"], "tb_det_row_det", [1, 2], "+seed={seed} +vectors={dir}/vectors.txt"),
    ("det_chain",
     ["dv/det_chain/gen_chain_case.py", "--seed", "{seed}", "--out", "{dir}/vectors.txt"],
     ["rtl/tsr.f", "rtl/tsr_det.f", "rtl/tsr_retry.f", "dv/macros.f", "dv/checkers.f", "dv/det_checkers.f",
      "dv/retry_checkers.f", "dv/det_chain/tb_det_chain.f"],
     "tb_det_chain", [1, 2], "+vectors={dir}/vectors.txt"),
    ("reset_x", None, ["rtl/tsr.f", "dv/macros.f", "dv/checkers.f", "dv/gate/tb_reset_x.f"], "tb_reset_x", [1], ""),
    ("retry_dp",
     ["dv/retry_dp/gen_dp_vectors.py", "--seed", "{seed}", "--out", "{dir}/vectors.txt"],
     ["dv/retry_dp/tb_retry_datapath.f"], "tb_retry_datapath", [1, 2], "+vectors={dir}/vectors.txt"),
]

PASS_LINE = re.compile(r"PASSED|\b[1-9]\d* passed, 0 failed")
FAIL_LINE = re.compile(r"FAILED|\bpassed, [1-9]\d* failed")


def copy_filelist(filelist, rtl_dir, folder=None):
    """Writes a copy of a file list whose rtl/ paths point into rtl_dir.

    The copy goes beside rtl_dir unless a folder is given, so that every run against one copy of
    rtl/ names the same file lists and shares the simulator's build. It is written by rename,
    because parallel runs write it at once.
    """
    lines = []
    for line in (ROOT / filelist).read_text().splitlines():
        word = line.strip()
        if word == "+incdir+rtl":
            line = f"+incdir+{rtl_dir}"
        elif word.startswith("rtl/"):
            line = f"{rtl_dir}/{word[len('rtl/'):]}"
        lines.append(line)
    folder = pathlib.Path(folder) if folder else pathlib.Path(rtl_dir).parent / "filelists"
    folder.mkdir(parents=True, exist_ok=True)
    copy = folder / pathlib.Path(filelist).name
    text = "\n".join(lines) + "\n"
    if not copy.exists() or copy.read_text() != text:
        partial = folder / f".{copy.name}.{threading.get_ident()}"
        partial.write_text(text)
        os.replace(partial, copy)
    return str(copy)


def vectors_of(unit, seed):
    """The folder of a run's vectors, generated once for every runner; (folder or None, error or None)."""
    name, generator = unit[0], unit[1]
    if not generator:
        return None, None
    command = [word.format(seed=seed, dir="{out}") for word in generator]
    return prepared(f"{name}_s{seed}", command)


def run_one(unit, seed, template, filelist_opt, build=BUILD, rtl_dir=None, timeout=TIMEOUT_S,
            cache_opt=None, cache_dir=None, gate=None):
    """One seed of a unit: (label, passed, reason). With cache_opt the simulator keeps its compiled
    build in cache_dir, and a gate lets the first run of each testbench compile it alone."""
    name, _, filelists, top, _, plusargs = unit
    label = f"{name}_s{seed}"
    folder = build / label
    folder.mkdir(parents=True, exist_ok=True)
    if rtl_dir:
        filelists = [copy_filelist(f, rtl_dir) for f in filelists]
    log = folder / "sim.log"

    vectors, error = vectors_of(unit, seed)
    if error:
        log.write_text(error + "\n")
        return label, False, "vector generator failed"
    fill = {"seed": seed, "dir": vectors}

    files = " ".join(f"{filelist_opt} {f}" for f in filelists)
    args = plusargs.format(**fill)
    if cache_opt:
        cache_dir = pathlib.Path(cache_dir or pathlib.Path(ROOT, SIM_CACHE_DIR, top))
        cache_dir.mkdir(parents=True, exist_ok=True)
        args = f"{cache_opt} {cache_dir} {args}"
    command = template.format(files=files, top=top, seed=seed, args=args)
    code, _ = gated_run(gate, (top, tuple(filelists)), shlex.split(command), str(log), timeout)
    if code is None:
        return label, False, "time-out"
    output = log.read_text(errors="replace")
    if code != 0:
        return label, False, f"exit code {code}"
    if FAIL_LINE.search(output):
        return label, False, "failure reported"
    if not PASS_LINE.search(output):
        return label, False, "no pass line"
    return label, True, ""


def timed_run(*args):
    started = time.monotonic()
    return run_one(*args), time.monotonic() - started


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim-template", required=True)
    parser.add_argument("--filelist-opt", default="-f")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--rtl-dir", help="run against this copy of rtl/ instead")
    parser.add_argument("--build-dir", help="build folder, build/units by default")
    parser.add_argument("--cache-opt", help="the simulator's option for a folder of compiled builds")
    parser.add_argument("--timeout", type=int, default=TIMEOUT_S, help="seconds per run")
    parser.add_argument("names", nargs="*")
    args = parser.parse_args(join_option_values(sys.argv[1:], ("--filelist-opt", "--cache-opt")))

    build = pathlib.Path(args.build_dir).resolve() if args.build_dir else BUILD
    rtl_dir = str(pathlib.Path(args.rtl_dir).resolve()) if args.rtl_dir else None

    selected = [u for u in UNITS if not args.names or u[0] in args.names]
    expected_fail = set(load_known_failures())
    runs = [(unit, seed) for unit in selected for seed in unit[4]]
    passed = failed = 0
    gate = CompileGate() if args.cache_opt else None
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(timed_run, unit, seed, args.sim_template, args.filelist_opt, build,
                               rtl_dir, args.timeout, args.cache_opt, None, gate)
                   for unit, seed in runs]
        for future in futures:
            (label, ok, reason), seconds = future.result()
            known = label in expected_fail or label.rsplit("_s", 1)[0] in expected_fail
            if ok:
                passed += 1
                print(f"PASS {label} ({seconds:.0f} s)" + ("  (listed as a known failure)" if known else ""))
            elif known:
                print(f"XFAIL {label}: {reason} (known issue)")
            else:
                failed += 1
                log = build / label / "sim.log"
                if log.is_relative_to(ROOT):
                    log = log.relative_to(ROOT)
                print(f"FAIL {label}: {reason}, log {log}")
    print(f"units: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
