#!/usr/bin/env python3
"""Run the retry engine's top-level cases (dv/tests/cases/retry_*.json) in parallel.

Each case is generated once with dv/retry_gen_case.py into build/cases/<name>/ and
then simulated with tb_retry_top, compiled with the case's SLOTS, with its log in
build/retry_tests/<name>/. The simulator comes from the caller as in run_tests.py,
and the verdict lines and the known-issues list are read the same way. A case with
"random_init" starts the block from random register contents. With --verilator the
testbench is built once for each SLOTS with Verilator and every case runs there.
"""

import argparse
import glob
import os
import re
import shlex
import sys

from run_tests import (ROOT, SIM_CACHE_DIR, CompileGate, command_line, figures_in_log, gated_run, join_option_values,
                       load_known_failures, prepared, read_cases, read_verdict, run_and_report, verilate)

CASES = os.path.join("dv", "tests", "cases")
# The register probes bind to RTL units, so they have a list of their own that the netlist's
# testbench does not read
FILE_LISTS = ["rtl/tsr_retry.f", "dv/macros.f", "dv/retry_checkers.f", "dv/retry_tb/tb_retry.f",
              "dv/retry_tb/tb_retry_rtl_probes.f"]
CHECKERS = "dv/retry_checkers.f"
TOP = "tb_retry_top"
DUT = "tsr_retry_top"
TESTS_DIR = os.path.join("build", "retry_tests")
VERILATOR_DIR = os.path.join("build", "verilator", TOP)
GENERATOR = os.path.join("dv", "retry_gen_case.py")
MODEL_DIR = os.path.join("dv", "retry_model")
DEFAULT_SLOTS = 2
CASE_TIMEOUT = 1800

# Lines of a case's log that carry a figure, repeated in the summary
FIGURE_LINE = re.compile(r"^(?:idle: \d+ (?:chip enables|register changes) in \d+ cycles"
                         r"|accesses: \d+ reads, \d+ writes"
                         r"|throughput(?: (?:START|COMBINE|READOUT))?: [\d.]+ cycles a page|latency: \d+ cycles)$",
                         re.M)


def load_cases(names):
    return read_cases(names, lambda file_name: file_name.startswith("retry_"))


def slots_of(case):
    return int(case.get("slots", DEFAULT_SLOTS))


def file_lists():
    """The file lists that exist; a missing design list fails at compile time, not here."""
    return [path for path in FILE_LISTS if path != CHECKERS or os.path.exists(os.path.join(ROOT, path))]


def prepared_retry_case(name):
    """The generated files of a case in build/cases/<name>; (folder, error or None).

    The stamp of a generated folder covers the generator's own folder only, so the retry
    model's files are given as inputs, and a change to the model generates the case again.
    """
    case_file = os.path.join(CASES, name + ".json")
    model_files = sorted(os.path.relpath(path, ROOT) for path in glob.glob(os.path.join(ROOT, MODEL_DIR, "*.py")))
    return prepared(name, [GENERATOR, case_file, "--out", "{out}"], [case_file] + model_files)


def plusargs_of(case, case_dir):
    plusargs = [f"+case={case_dir}", f"+seed={case.get('seed', 1)}"]
    if case.get("timeout_cycles") is not None:
        plusargs.append(f"+watchdog={int(case['timeout_cycles'])}")
    if case.get("random_init") is not None:
        plusargs.append(f"+random_init={case['random_init']}")
    return plusargs


def verilator_binary(slots):
    return os.path.join(ROOT, VERILATOR_DIR, str(slots), f"V{TOP}_{slots}")


def build_verilator(slot_counts, jobs):
    """One Verilator build of the testbench for each SLOTS; returns error text or None."""
    for slots in sorted(slot_counts):
        error = verilate(TOP, file_lists(), [f"-GSLOTS={slots}"], os.path.join(VERILATOR_DIR, str(slots)),
                         verilator_binary(slots), jobs)
        if error:
            return error
    return None


def simulator_command(args, case, case_dir, run_dir):
    seed = str(case.get("seed", 1))
    slots = slots_of(case)
    plusargs = plusargs_of(case, case_dir)
    if args.verilator:
        # Random initial values in every run, so that no case passes on state that reset never set
        state_seed = str(case.get("random_init", seed))
        coverage_file = os.path.join(run_dir, "coverage.dat")
        return [verilator_binary(slots)] + plusargs + [f"+verilator+seed+{state_seed}", "+verilator+rand+reset+2",
                                                       f"+verilator+coverage+file+{coverage_file}"]
    params = [f"-GSLOTS={slots}"]
    init_seed = case.get("random_init")
    if init_seed is not None:
        if not args.random_init:
            raise RuntimeError("the case asks for a random start state, but no --random-init option was given")
        params += shlex.split(args.random_init.replace("{seed}", str(init_seed)).replace("{module}", DUT))
    if args.cache_opt:
        # One cache folder for each SLOTS, because each is its own build
        cache_dir = os.path.join(SIM_CACHE_DIR, f"{TOP}_{slots}")
        os.makedirs(os.path.join(ROOT, cache_dir), exist_ok=True)
        params += [args.cache_opt, cache_dir]
    return command_line(args, file_lists(), TOP, seed, params + plusargs)


def run_case(args, name, case, gate=None):
    run_dir = os.path.join(TESTS_DIR, name)
    os.makedirs(os.path.join(ROOT, run_dir), exist_ok=True)
    case_dir, error = prepared_retry_case(name)
    if error:
        return False, error, 0.0
    log_path = os.path.join(ROOT, run_dir, "verilator.log" if args.verilator else "sim.log")
    command = simulator_command(args, case, case_dir, run_dir)
    code, seconds = gated_run(gate, (TOP, slots_of(case)), command, log_path, timeout=args.timeout)
    passed, reason = read_verdict(log_path, name, code, args.timeout)
    return passed, reason, seconds


def figure_lines(name, verilator):
    return figures_in_log(os.path.join(ROOT, TESTS_DIR, name, "verilator.log" if verilator else "sim.log"), FIGURE_LINE)


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("names", nargs="*", help="cases to run (default: all retry_* cases)")
    parser.add_argument("--sim-cmd", help="simulator command prefix; file lists, top and seed are appended")
    parser.add_argument("--sim-template", help="simulator command with {files}, {top}, {seed} and {args}")
    parser.add_argument("--filelist-opt", default="-f", help="the simulator's option for a file list")
    parser.add_argument("--verilator", action="store_true", help="build with Verilator for each SLOTS and run there")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=CASE_TIMEOUT, help="seconds per case")
    parser.add_argument("--random-init", help="simulator options for a random start state, with {seed} and {module}")
    parser.add_argument("--cache-opt", help="the simulator's option for a folder of compiled builds")
    args = parser.parse_args(join_option_values(sys.argv[1:], ("--filelist-opt", "--random-init", "--cache-opt")))
    if not args.verilator and not args.sim_cmd and not args.sim_template:
        parser.error("give --sim-cmd, --sim-template or --verilator")

    cases = load_cases(args.names)
    known = load_known_failures()

    results = {}
    for name, case in cases.items():
        if slots_of(case) not in (1, 2, 3, 4):
            results[name] = (False, f"SLOTS {slots_of(case)} is out of range", 0.0)
    if args.verilator:
        error = build_verilator({slots_of(case) for name, case in cases.items() if name not in results}, args.jobs)
        if error:
            for name in cases:
                results.setdefault(name, (False, error, 0.0))

    gate = CompileGate() if args.cache_opt and not args.verilator else None
    return run_and_report(cases, results, known, args.jobs, lambda name: run_case(args, name, cases[name], gate),
                          lambda name: figure_lines(name, args.verilator))


if __name__ == "__main__":
    sys.exit(main())
