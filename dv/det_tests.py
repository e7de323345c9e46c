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
import json
import os
import re
import shlex
import sys

from run_tests import (ROOT, SIM_CACHE_DIR, CompileGate, command_line, figures_in_log, gated_run, join_option_values,
                       load_known_failures, prepared_case, read_cases, read_verdict, run_and_report)

CASES = os.path.join("dv", "tests", "cases")
FILE_LISTS = ["rtl/tsr_det.f", "dv/macros.f", "dv/det_checkers.f", "dv/det_tb/tb_det.f"]
TOP = "tb_det_top"
DUT = "tsr_det_top"
TESTS_DIR = os.path.join("build", "det_tests")
GENERATOR = "det_gen_case.py"
CASE_TIMEOUT = 1800

# Lines of a case's log that carry a figure, repeated in the summary
FIGURE_LINE = re.compile(r"^(?:(?:throughput|latency|enables|rate): .*|\[\d+\] no RAM chip enable in .*)$", re.M)


def load_cases(names):
    return read_cases(names, lambda file_name: file_name.startswith("det_"))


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
    cache_opt = getattr(args, "cache_opt", None)
    if cache_opt:
        cache_dir = cache_dir or os.path.join(SIM_CACHE_DIR, TOP)
        os.makedirs(os.path.join(ROOT, cache_dir), exist_ok=True)
        plusargs = [cache_opt, cache_dir] + plusargs
    return command_line(args, lists or file_lists(), TOP, seed, plusargs)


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
    return figures_in_log(os.path.join(ROOT, TESTS_DIR, name, "sim.log"), FIGURE_LINE)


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
    gate = CompileGate() if args.cache_opt else None
    return run_and_report(cases, {}, known, args.jobs, lambda name: run_case(args, name, gate), figure_lines)


if __name__ == "__main__":
    sys.exit(main())
