#!/usr/bin/env python3
"""Run the read detector's top-level cases (dv/tests/cases/det_*.json) in parallel.

Each case is generated once with dv/det_gen_case.py into build/cases/<name>/ and
then simulated with tb_det_top, with its log in build/det_tests/<name>/. The
simulator comes from the caller as in run_tests.py, and the verdict lines and
the known-issues list are read the same way. A case with "random_init" starts
the block from random register contents, with the simulator's options from
--random-init as in run_tests.py.
"""

import argparse
import concurrent.futures
import json
import os
import re
import shlex
import sys

from run_tests import (ROOT, SIM_CACHE_DIR, CompileGate, gated_run, join_option_values, load_known_failures,
                       prepared_case, read_verdict)

CASES = os.path.join("dv", "tests", "cases")
FILE_LISTS = ["rtl/tsr_det.f", "dv/macros.f", "dv/det_checkers.f", "dv/det_tb/tb_det.f"]
TOP = "tb_det_top"
DUT = "tsr_det_top"
TESTS_DIR = os.path.join("build", "det_tests")
GENERATOR = "det_gen_case.py"
CASE_TIMEOUT = 1800

# Lines of a case's log that carry a figure, repeated in the summary
FIGURE_LINE = re.compile(r"^(?:(?:throughput|latency|enables): .*|\[\d+\] no RAM chip enable in .*)$", re.M)


def load_cases(names):
    cases = {}
    for file_name in sorted(os.listdir(os.path.join(ROOT, CASES))):
        if file_name.startswith("det_") and file_name.endswith(".json"):
            with open(os.path.join(ROOT, CASES, file_name)) as handle:
                cases[file_name[:-5]] = json.load(handle)
    if names:
        unknown = [name for name in names if name not in cases]
        if unknown:
            sys.exit(f"unknown test case: {' '.join(unknown)}")
        cases = {name: cases[name] for name in names}
    return cases


def file_lists():
    """The file lists that exist; a missing design or checker list fails at compile time, not here."""
    return [path for path in FILE_LISTS if path != "dv/det_checkers.f" or os.path.exists(os.path.join(ROOT, path))]


def simulator_command(args, case, out_dir, lists=None, cache_dir=None):
    """The command of one case whose generated files are in out_dir, from the given file lists."""
    seed = str(case.get("seed", 1))
    plusargs = [f"+case={out_dir}", f"+seed={seed}"]
    init_seed = case.get("random_init")
    if init_seed is not None:
        template = getattr(args, "random_init", None)
        if not template:
            raise RuntimeError("the case asks for a random start state, but no --random-init option was given")
        plusargs = shlex.split(template.replace("{seed}", str(init_seed)).replace("{module}", DUT)) + plusargs
        plusargs.append(f"+random_init={init_seed}")
    lists = lists or file_lists()
    cache_opt = getattr(args, "cache_opt", None)
    if cache_opt:
        cache_dir = cache_dir or os.path.join(SIM_CACHE_DIR, TOP)
        os.makedirs(os.path.join(ROOT, cache_dir), exist_ok=True)
        plusargs = [cache_opt, cache_dir] + plusargs
    if args.sim_template:
        files = " ".join(f"{args.filelist_opt} {path}" for path in lists)
        text = args.sim_template.replace("{files}", files).replace("{top}", TOP).replace("{seed}", seed)
        text = text.replace("{args}", " ".join(shlex.quote(part) for part in plusargs))
        return shlex.split(text)
    command = shlex.split(args.sim_cmd)
    for path in lists:
        command += [args.filelist_opt, path]
    return command + ["--top", TOP, "--seed", seed] + plusargs


def run_case(args, name, gate=None):
    run_dir = os.path.join(TESTS_DIR, name)
    os.makedirs(os.path.join(ROOT, run_dir), exist_ok=True)
    case_file = os.path.join(CASES, name + ".json")
    case_dir, error = prepared_case(case_file, GENERATOR)
    if error:
        return False, error, 0.0
    with open(os.path.join(ROOT, case_file)) as handle:
        case = json.load(handle)
    log_path = os.path.join(ROOT, run_dir, "sim.log")
    code, seconds = gated_run(gate, TOP, simulator_command(args, case, case_dir), log_path, timeout=args.timeout)
    passed, reason = read_verdict(log_path, name, code, args.timeout)
    return passed, reason, seconds


def figure_lines(name):
    log_path = os.path.join(ROOT, TESTS_DIR, name, "sim.log")
    if not os.path.exists(log_path):
        return []
    with open(log_path, errors="replace") as handle:
        return [match.group(0) for match in FIGURE_LINE.finditer(handle.read())]


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("names", nargs="*", help="cases to run (default: all det_* cases)")
    parser.add_argument("--sim-cmd", help="simulator command prefix; file lists, top and seed are appended")
    parser.add_argument("--sim-template", help="simulator command with {files}, {top}, {seed} and {args}")
    parser.add_argument("--filelist-opt", default="-f", help="the simulator's option for a file list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=CASE_TIMEOUT, help="seconds per case")
    parser.add_argument("--random-init", help="simulator options for a random start state, with {seed} and {module}")
    parser.add_argument("--cache-opt", help="the simulator's option for a folder of compiled builds")
    args = parser.parse_args(join_option_values(sys.argv[1:], ("--filelist-opt", "--random-init", "--cache-opt")))
    if not args.sim_cmd and not args.sim_template:
        parser.error("give --sim-cmd or --sim-template")

    cases = load_cases(args.names)
    known = load_known_failures()
    if not cases:
        print("no test case selected")
        print("0 passed, 1 failed")
        return 1

    results = {}
    gate = CompileGate() if args.cache_opt else None
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_case, args, name, gate): name for name in cases}
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            try:
                results[name] = future.result()
            except Exception as error:  # a runner fault fails the case, never skips it
                results[name] = (False, f"runner error: {error}", 0.0)
            ok, reason, seconds = results[name]
            print(f"{'PASS' if ok else 'FAIL'} {name} ({seconds:.0f} s){'' if ok else ': ' + reason}", flush=True)

    passed = failed = unexpected = 0
    print()
    for name in sorted(results):
        ok, reason, _ = results[name]
        if ok:
            passed += 1
            if name in known:
                print(f"unexpected pass: {name} is listed as a known failure ({known[name]})")
        else:
            failed += 1
            if name in known:
                print(f"known failure: {name}: {reason} (listed: {known[name]})")
            else:
                unexpected += 1
                print(f"FAILED: {name}: {reason}")
    for name in sorted(results):
        if results[name][0]:
            for line in figure_lines(name):
                print(f"{name}: {line}")
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
