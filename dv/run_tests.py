#!/usr/bin/env python3
"""Run the top-level test cases of dv/tests/cases in parallel.

Each case is generated with dv/gen_case.py into build/tests/<name>/ and then
simulated with tb_top. The simulator comes from the caller, either as a
command prefix (--sim-cmd) or as a template with {files}, {top}, {seed} and
{args} (--sim-template). With --verilator the testbench is built once with
Verilator and every case runs on that binary.

A case with "random_init" starts the block from random register contents.
The simulator's option for that is a template with {seed} and {module}
(--random-init), which make takes from SIM_RANDOM_INIT of the tool settings.
Verilator randomizes every run and only takes the seed from the case.

--sweep N runs each mode-sweep case (a "random" block with "modes": "sweep")
with N further seeds, which is too long for CI.
"""

import argparse
import concurrent.futures
import json
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CASES = os.path.join("dv", "tests", "cases")
KNOWN_ISSUES = os.path.join("doc", "known_issues.rst")
FILE_LISTS = ["rtl/tsr.f", "dv/macros.f", "dv/checkers.f", "dv/tb/tb.f"]
TOP = "tb_top"
DUT = "tsr_top"
TESTS_DIR = os.path.join("build", "tests")
VERILATOR_DIR = os.path.join("build", "tb", "verilator")
DEFAULT_ENGINES = 4
GEN_TIMEOUT = 900


def load_known_failures():
    """Rows of the known-issues list that begin with 'test NAME', with their reason."""
    known = {}
    with open(os.path.join(ROOT, KNOWN_ISSUES)) as handle:
        for line in handle:
            match = re.match(r"test (\S+)\s+(.*)", line)
            if match:
                known[match.group(1)] = match.group(2).strip()
    return known


def load_cases(names, smoke):
    folder = os.path.join(ROOT, CASES)
    cases = {}
    for file_name in sorted(os.listdir(folder)):
        # The read detector's cases (det_*) run under det_tests.py.
        if file_name.endswith(".json") and not file_name.startswith("det_"):
            with open(os.path.join(folder, file_name)) as handle:
                cases[file_name[:-5]] = json.load(handle)
    if names:
        unknown = [name for name in names if name not in cases]
        if unknown:
            sys.exit(f"unknown test case: {' '.join(unknown)}")
        cases = {name: cases[name] for name in names}
    elif smoke:
        cases = {name: case for name, case in cases.items() if case.get("smoke")}
    return cases


def sweep_cases(cases, seeds):
    """Copies of the mode-sweep cases with new seeds, each with its own case file."""
    swept = {}
    for name, case in cases.items():
        if case.get("random", {}).get("modes") != "sweep":
            continue
        for index in range(1, seeds + 1):
            variant = json.loads(json.dumps(case))
            variant["seed"] = case.get("seed", 1) * 100 + index
            variant_name = f"{name}_seed{variant['seed']}"
            folder = os.path.join(ROOT, TESTS_DIR, variant_name)
            os.makedirs(folder, exist_ok=True)
            variant_file = os.path.join(TESTS_DIR, variant_name, variant_name + ".json")
            with open(os.path.join(ROOT, variant_file), "w") as handle:
                json.dump(variant, handle, indent=2)
            variant["case_file"] = variant_file
            swept[variant_name] = variant
    return swept


def run_logged(command, log_path, timeout, cwd=ROOT):
    """Run a command into a log file; returns (exit code or None on time-out, seconds)."""
    started = time.time()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(part) for part in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            code = None
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            code = 127
    return code, time.time() - started


def join_option_values(argv, options):
    """The command line with each of these options joined to its value.

    The values start with a dash, which argparse would take for an option.
    """
    joined = []
    words = iter(argv)
    for word in words:
        if word in options:
            word = f"{word}={next(words, '')}"
        joined.append(word)
    return joined


def generate_case(case_file, out_dir):
    """Stimulus and expected files of a case into out_dir; returns error text or None."""
    code, _ = run_logged([sys.executable, os.path.join("dv", "gen_case.py"), case_file, "--out", out_dir],
                         os.path.join(ROOT, out_dir, "gen.log"), timeout=GEN_TIMEOUT)
    if code is None:
        return f"case generation timed out after {GEN_TIMEOUT} s (gen.log)"
    if code != 0:
        return "case generation failed (gen.log)"
    return None


def read_verdict(log_path, name, code, timeout):
    """(passed, reason) of a run from its verdict line and exit code (None after a time-out)."""
    with open(log_path, errors="replace") as handle:
        log = handle.read()
    passed = re.search(rf"^TEST PASSED {re.escape(name)}\s*$", log, re.M)
    failed = re.search(rf"^TEST FAILED {re.escape(name)}: (.*)$", log, re.M)
    if code is None:
        return False, f"time-out after {timeout} s"
    if failed:
        return False, failed.group(1).strip()
    if not passed:
        return False, f"no verdict line, exit code {code}"
    if code != 0:
        return False, f"verdict PASSED but exit code {code}"
    return True, ""


def simulator_command(args, case, out_dir):
    seed = str(case.get("seed", 1))
    plusargs = [f"+case={out_dir}", f"+seed={seed}"]
    engines = case.get("engines", DEFAULT_ENGINES)
    params = [f"-GENGINES={engines}"] if engines != DEFAULT_ENGINES else []
    init_seed = case.get("random_init")
    if init_seed is not None:
        plusargs.append(f"+random_init={init_seed}")
    if args.verilator:
        binary = os.path.join(VERILATOR_DIR, f"V{TOP}_{engines}")
        # Random initial values, so that no test passes on state that reset never set
        state_seed = seed if init_seed is None else str(init_seed)
        return [binary] + plusargs + [f"+verilator+seed+{state_seed}", "+verilator+rand+reset+2"]
    if init_seed is not None:
        template = getattr(args, "random_init", None)
        if not template:
            raise RuntimeError("the case asks for a random start state, but no --random-init option was given "
                               "(make passes SIM_RANDOM_INIT of the tool settings)")
        params += shlex.split(template.replace("{seed}", str(init_seed)).replace("{module}", DUT))
    if args.sim_template:
        files = " ".join(f"{args.filelist_opt} {path}" for path in FILE_LISTS)
        text = args.sim_template.replace("{files}", files).replace("{top}", TOP).replace("{seed}", seed)
        text = text.replace("{args}", " ".join(shlex.quote(part) for part in params + plusargs))
        return shlex.split(text)
    command = shlex.split(args.sim_cmd)
    for path in FILE_LISTS:
        command += [args.filelist_opt, path]
    return command + ["--top", TOP, "--seed", seed] + params + plusargs


def build_verilator(engine_counts, jobs):
    """One Verilator build per engine count; returns error text or None."""
    for engines in sorted(engine_counts):
        out = os.path.join(VERILATOR_DIR, str(engines))
        os.makedirs(os.path.join(ROOT, out), exist_ok=True)
        command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "-j", str(jobs), "--top-module", TOP, f"-GENGINES={engines}", "-Mdir", out,
                   "-o", os.path.join(ROOT, VERILATOR_DIR, f"V{TOP}_{engines}")]
        for path in FILE_LISTS:
            command += ["-f", path]
        log_path = os.path.join(ROOT, VERILATOR_DIR, f"build_{engines}.log")
        code, _ = run_logged(command, log_path, timeout=3600)
        if code != 0:
            return f"Verilator build for {engines} engines failed, see {os.path.relpath(log_path, ROOT)}"
    return None


def run_case(args, name, case):
    out_dir = os.path.join(TESTS_DIR, name)
    os.makedirs(os.path.join(ROOT, out_dir), exist_ok=True)
    case_file = case.get("case_file", os.path.join(CASES, name + ".json"))

    error = generate_case(case_file, out_dir)
    if error:
        return False, error, 0.0

    log_path = os.path.join(ROOT, out_dir, "verilator.log" if args.verilator else "sim.log")
    code, seconds = run_logged(simulator_command(args, case, out_dir), log_path, timeout=args.timeout)
    passed, reason = read_verdict(log_path, name, code, args.timeout)
    return passed, reason, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("names", nargs="*", help="cases to run (default: all)")
    parser.add_argument("--sim-cmd", help="simulator command prefix; file lists, top and seed are appended")
    parser.add_argument("--sim-template", help="simulator command with {files}, {top}, {seed} and {args}")
    parser.add_argument("--filelist-opt", default="-f", help="the simulator's option for a file list")
    parser.add_argument("--verilator", action="store_true", help="build once with Verilator and run on it")
    parser.add_argument("--smoke", action="store_true", help="only the cases marked smoke")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per case")
    parser.add_argument("--random-init",
                        help="simulator options for a random start state, with {seed} and {module}")
    parser.add_argument("--sweep", type=int, metavar="SEEDS", help="run the mode-sweep cases with SEEDS new seeds each")
    args = parser.parse_args(join_option_values(sys.argv[1:], ("--filelist-opt", "--random-init")))
    if not args.verilator and not args.sim_cmd and not args.sim_template:
        parser.error("give --sim-cmd, --sim-template or --verilator")

    cases = load_cases(args.names, args.smoke)
    if args.sweep:
        cases = sweep_cases(cases, args.sweep)
    known = load_known_failures()
    if not cases:
        print("no test case selected")
        print("0 passed, 1 failed")
        return 1

    results = {}
    if args.verilator:
        engine_counts = {case.get("engines", DEFAULT_ENGINES) for case in cases.values()}
        error = build_verilator(engine_counts, args.jobs)
        if error:
            for name in cases:
                results[name] = (False, error, 0.0)

    if not results:
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = {pool.submit(run_case, args, name, case): name for name, case in cases.items()}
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
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
