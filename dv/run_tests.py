#!/usr/bin/env python3
"""Run the top-level test cases of dv/tests/cases in parallel.

Each case is generated once with dv/gen_case.py into build/cases/<name>/,
where every other runner finds it too, and then simulated with tb_top, with
its log in build/tests/<name>/. The simulator comes from the caller, either as
a command prefix (--sim-cmd) or as a template with {files}, {top}, {seed} and
{args} (--sim-template). --cache-opt names the simulator's option for a folder
of compiled builds, so that tb_top is compiled once for every case. With
--verilator the testbench is built once with Verilator, with the coverage
build that make coverage uses, and every case runs on that binary.

A case with "random_init" starts the block from random register contents.
The simulator's option for that is a template with {seed} and {module}
(--random-init), which make takes from SIM_RANDOM_INIT of the tool settings.
Verilator randomizes every run and only takes the seed from the case.

--sweep N runs each mode-sweep case (a "random" block with "modes": "sweep")
with N further seeds, which is too long for CI.
"""

import argparse
import concurrent.futures
import fcntl
import functools
import glob
import hashlib
import importlib.util
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CASES = os.path.join("dv", "tests", "cases")
KNOWN_ISSUES = os.path.join("doc", "known_issues.rst")
FILE_LISTS = ["rtl/tsr.f", "dv/macros.f", "dv/checkers.f", "dv/tb/tb.f"]
TOP = "tb_top"
DUT = "tsr_top"
TESTS_DIR = os.path.join("build", "tests")
CASES_DIR = os.path.join("build", "cases")
SIM_CACHE_DIR = os.path.join("build", "sim_cache")
VERILATOR_DIR = os.path.join("build", "verilator", "tb_top")
COVER_SOURCE = os.path.join("dv", "cover", "tsr_cover.sv")
DEFAULT_ENGINES = 4
GEN_TIMEOUT = 900
CASE_TIMEOUT = 3600
VERILATOR_BUILD_TIMEOUT = 3600

# Verilator with line and cover-point coverage, for the smoke runs and make coverage alike. The
# functions of the lanes and the row detectors run to thousands of lines, on which the C++ compiler
# spends many minutes each, so they are split.
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
             "--output-split-cfuncs", "1000", "-Wno-fatal", "-Wno-lint", "-Wno-style"]

# One thread for the model's numpy and numba, because the runners already keep every core busy
GENERATOR_ENV = dict(os.environ, OMP_NUM_THREADS="1", OPENBLAS_NUM_THREADS="1", MKL_NUM_THREADS="1",
                     NUMBA_NUM_THREADS="1")


def load_known_failures():
    """Rows of the known-issues list that begin with 'test NAME', with their reason."""
    known = {}
    with open(os.path.join(ROOT, KNOWN_ISSUES)) as handle:
        for line in handle:
            match = re.match(r"test (\S+)\s+(.*)", line)
            if match:
                known[match.group(1)] = match.group(2).strip()
    return known


def read_cases(names, wanted):
    """The cases of dv/tests/cases whose file names pass wanted, or only those named."""
    folder = os.path.join(ROOT, CASES)
    cases = {}
    for file_name in sorted(os.listdir(folder)):
        if file_name.endswith(".json") and wanted(file_name):
            with open(os.path.join(folder, file_name)) as handle:
                cases[file_name[:-5]] = json.load(handle)
    if names:
        unknown = [name for name in names if name not in cases]
        if unknown:
            sys.exit(f"unknown test case: {' '.join(unknown)}")
        cases = {name: cases[name] for name in names}
    return cases


def load_cases(names, smoke):
    # The read detector's cases (det_*) run under det_tests.py, the retry engine's (retry_*) under retry_tests.py.
    cases = read_cases(names, lambda file_name: not file_name.startswith(("det_", "retry_")))
    if not names and smoke:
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


def run_logged(command, log_path, timeout, cwd=ROOT, env=None):
    """Run a command into a log file; returns (exit code or None on time-out, seconds)."""
    started = time.time()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(part) for part in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT, env=env,
                                       start_new_session=True)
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


def generate_case(case_file, out_dir, generator="gen_case.py"):
    """Stimulus and expected files of a case into out_dir; returns error text or None."""
    code, _ = run_logged([sys.executable, os.path.join("dv", generator), case_file, "--out", out_dir],
                         os.path.join(ROOT, out_dir, "gen.log"), timeout=GEN_TIMEOUT, env=GENERATOR_ENV)
    if code is None:
        return f"case generation timed out after {GEN_TIMEOUT} s ({out_dir}/gen.log)"
    if code != 0:
        return f"case generation failed ({out_dir}/gen.log)"
    return None


def generator_server(script):
    """The warm server of a generator script (gen_server.py), loaded by path for scripts that load
    this file by path too."""
    if "gen_server" not in sys.modules:
        spec = importlib.util.spec_from_file_location("gen_server", os.path.join(ROOT, "dv", "gen_server.py"))
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        sys.modules["gen_server"] = module
    return sys.modules["gen_server"].server(script, GENERATOR_ENV)


@functools.lru_cache(maxsize=None)
def code_digest(script):
    """Digest of a generator script and the model code that it imports.

    A unit's generator may import scripts beside it, but the runners beside the case generators in
    dv/ are left out.
    """
    digest = hashlib.sha256()
    folder = os.path.dirname(script)
    paths = [os.path.join(ROOT, script)]
    if os.path.normpath(folder) != "dv":
        paths = sorted(glob.glob(os.path.join(ROOT, folder, "*.py")))
    for folder in ("model", "det_model", "retry_model"):
        paths += sorted(glob.glob(os.path.join(ROOT, "dv", folder, "*.py")))
    for path in paths:
        with open(path, "rb") as handle:
            digest.update(os.path.relpath(path, ROOT).encode() + b"\0" + handle.read())
    return digest.hexdigest()


def prepared(name, command, inputs=()):
    """Runs a generator once into build/cases/<name> for every runner that asks for its output.

    command is the generator script and its arguments, with {out} for that folder. Returns
    (folder, error text or None). A folder is kept while its stamp matches the command, the input
    files and the generator's code. A file lock makes a second runner wait for a generation that is
    under way.
    """
    folder = os.path.join(CASES_DIR, name)
    digest = hashlib.sha256((code_digest(command[0]) + "\0".join(command)).encode())
    for path in inputs:
        with open(os.path.join(ROOT, path), "rb") as handle:
            digest.update(handle.read())
    stamp = digest.hexdigest()
    stamp_path = os.path.join(ROOT, folder, "stamp")
    os.makedirs(os.path.join(ROOT, CASES_DIR), exist_ok=True)
    with open(os.path.join(ROOT, CASES_DIR, name + ".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.exists(stamp_path):
            with open(stamp_path) as handle:
                if handle.read() == stamp:
                    return folder, None
        shutil.rmtree(os.path.join(ROOT, folder), ignore_errors=True)
        os.makedirs(os.path.join(ROOT, folder))
        words = [word.replace("{out}", folder) for word in command]
        log_path = os.path.join(ROOT, folder, "gen.log")
        with open(log_path, "w") as log:
            log.write("$ " + " ".join(shlex.quote(word) for word in words) + "\n")
        code = generator_server(words[0]).run(words[1:], log_path, GEN_TIMEOUT)
        if code is None:
            return folder, f"generation timed out after {GEN_TIMEOUT} s ({folder}/gen.log)"
        if code != 0:
            return folder, f"generation failed ({folder}/gen.log)"
        with open(stamp_path, "w") as handle:
            handle.write(stamp)
    return folder, None


def prepared_case(case_file, generator="gen_case.py"):
    """The generated files of a top-level case, in build/cases/<name>; (folder, error or None)."""
    name = os.path.splitext(os.path.basename(case_file))[0]
    script = os.path.join("dv", generator)
    return prepared(name, [script, case_file, "--out", "{out}"], [case_file])


class CompileGate:
    """Lets the first run of each build go alone, so that the simulator's cache is written once.

    The rest of that build's runs wait for it and then share its compiled image.
    """

    def __init__(self):
        self._lock = threading.Lock()
        self._first = {}

    def enter(self, key):
        """True for the first run of a key; other runs return once the first has finished."""
        with self._lock:
            done = self._first.get(key)
            if done is None:
                self._first[key] = threading.Event()
                return True
        done.wait()
        return False

    def leave(self, key):
        self._first[key].set()


def gated_run(gate, key, command, log_path, timeout, env=None):
    """run_logged behind a compile gate; with no gate it just runs."""
    if gate is None:
        return run_logged(command, log_path, timeout, env=env)
    first = gate.enter(key)
    try:
        return run_logged(command, log_path, timeout, env=env)
    finally:
        if first:
            gate.leave(key)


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


def command_line(args, lists, top, seed, extra):
    """The simulator's command for the file lists and top, from --sim-template or else --sim-cmd."""
    if args.sim_template:
        files = " ".join(f"{args.filelist_opt} {path}" for path in lists)
        text = args.sim_template.replace("{files}", files).replace("{top}", top).replace("{seed}", seed)
        text = text.replace("{args}", " ".join(shlex.quote(part) for part in extra))
        return shlex.split(text)
    command = shlex.split(args.sim_cmd)
    for path in lists:
        command += [args.filelist_opt, path]
    return command + ["--top", top, "--seed", seed] + extra


def figures_in_log(log_path, pattern):
    """The lines of a log that match pattern, or none when the log is missing."""
    if not os.path.exists(log_path):
        return []
    with open(log_path, errors="replace") as handle:
        return [match.group(0) for match in pattern.finditer(handle.read())]


def simulator_command(args, case, out_dir, run_dir=None):
    """The command of one case whose generated files are in out_dir; a Verilator run writes its
    coverage file into run_dir (out_dir when not given)."""
    seed = str(case.get("seed", 1))
    plusargs = [f"+case={out_dir}", f"+seed={seed}"]
    engines = case.get("engines", DEFAULT_ENGINES)
    params = [f"-GENGINES={engines}"] if engines != DEFAULT_ENGINES else []
    init_seed = case.get("random_init")
    if init_seed is not None:
        plusargs.append(f"+random_init={init_seed}")
    if args.verilator:
        # Random initial values, so that no test passes on state that reset never set
        state_seed = seed if init_seed is None else str(init_seed)
        coverage_file = os.path.join(run_dir or out_dir, "coverage.dat")
        return [verilator_binary(engines)] + plusargs + [f"+verilator+seed+{state_seed}", "+verilator+rand+reset+2",
                                                         f"+verilator+coverage+file+{coverage_file}"]
    if init_seed is not None:
        template = getattr(args, "random_init", None)
        if not template:
            raise RuntimeError("the case asks for a random start state, but no --random-init option was given "
                               "(make passes SIM_RANDOM_INIT of the tool settings)")
        params += shlex.split(template.replace("{seed}", str(init_seed)).replace("{module}", DUT))
    cache_opt = getattr(args, "cache_opt", None)
    if cache_opt:
        # The simulator silently compiles without its cache when the folder's parent is missing
        os.makedirs(os.path.join(ROOT, SIM_CACHE_DIR, TOP), exist_ok=True)
        params += [cache_opt, os.path.join(SIM_CACHE_DIR, TOP)]
    return command_line(args, FILE_LISTS, TOP, seed, params + plusargs)


def verilator_binary(engines):
    return os.path.join(ROOT, VERILATOR_DIR, f"V{TOP}_{engines}")


def verilate(top, filelists, extra, folder, binary, jobs):
    """One Verilator build of a testbench with coverage into folder; returns error text or None.

    The file lists are merged without repeats, because Verilator refuses a file, and so a bind, read
    twice. A second call with the same command and unchanged sources finds the build up to date.
    """
    os.makedirs(os.path.join(ROOT, folder), exist_ok=True)
    merged = []
    for filelist in filelists:
        with open(os.path.join(ROOT, filelist)) as handle:
            for line in handle:
                if line.strip() and line.strip() not in merged:
                    merged.append(line.strip())
    files = os.path.join(folder, "files.f")
    with open(os.path.join(ROOT, files), "w") as handle:
        handle.write("\n".join(merged) + "\n")
    command = VERILATOR + ["-j", str(jobs), "--top-module", top, "-Mdir", os.path.join(folder, "obj"),
                           "-o", binary] + extra + ["-f", files]
    log_path = os.path.join(ROOT, folder, "build.log")
    # A second runner that wants the same build waits for it and then finds it up to date
    with open(os.path.join(ROOT, folder, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        code, seconds = run_logged(command, log_path, timeout=VERILATOR_BUILD_TIMEOUT)
        if code is None:
            # A killed compiler can leave an object file that make would take as done
            shutil.rmtree(os.path.join(ROOT, folder, "obj"), ignore_errors=True)
    relative = os.path.relpath(log_path, ROOT)
    if code is None:
        return f"Verilator build timed out after {VERILATOR_BUILD_TIMEOUT} s, see {relative}"
    if code != 0 or not os.path.exists(binary):
        return f"Verilator build failed, see {relative}"
    return None


def build_verilator(engine_counts, jobs):
    """One Verilator build of tb_top per engine count, cover points bound in; returns error text or None."""
    for engines in sorted(engine_counts):
        error = verilate(TOP, FILE_LISTS, [f"-GENGINES={engines}", COVER_SOURCE],
                         os.path.join(VERILATOR_DIR, str(engines)), verilator_binary(engines), jobs)
        if error:
            return error
    return None


def run_case(args, name, case, tests_dir=None, gate=None):
    """Generates (or finds) the case and simulates it with its log in tests_dir/name."""
    run_dir = os.path.join(tests_dir or TESTS_DIR, name)
    os.makedirs(os.path.join(ROOT, run_dir), exist_ok=True)
    case_file = case.get("case_file", os.path.join(CASES, name + ".json"))

    case_dir, error = prepared_case(case_file)
    if error:
        return False, error, 0.0

    log_path = os.path.join(ROOT, run_dir, "verilator.log" if args.verilator else "sim.log")
    command = simulator_command(args, case, case_dir, run_dir)
    build = (TOP, case.get("engines", DEFAULT_ENGINES))
    code, seconds = gated_run(gate, build, command, log_path, timeout=args.timeout)
    passed, reason = read_verdict(log_path, name, code, args.timeout)
    return passed, reason, seconds


def run_and_report(cases, results, known, jobs, run, figures=None):
    """Runs the cases that have no result yet on jobs threads and prints the summary; returns the exit code.

    results may already hold failures found before any run. figures(name) gives the log lines
    that a passing case repeats in the summary. Only a failure missing from the known-issues
    list fails the run.
    """
    if not cases:
        print("no test case selected")
        print("0 passed, 1 failed")
        return 1

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        futures = {pool.submit(run, name): name for name in cases if name not in results}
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
    if figures:
        for name in sorted(results):
            if results[name][0]:
                for line in figures(name):
                    print(f"{name}: {line}")
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("names", nargs="*", help="cases to run (default: all)")
    parser.add_argument("--sim-cmd", help="simulator command prefix; file lists, top and seed are appended")
    parser.add_argument("--sim-template", help="simulator command with {files}, {top}, {seed} and {args}")
    parser.add_argument("--filelist-opt", default="-f", help="the simulator's option for a file list")
    parser.add_argument("--verilator", action="store_true", help="build once with Verilator and run on it")
    parser.add_argument("--smoke", action="store_true", help="only the cases marked smoke")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=CASE_TIMEOUT, help="seconds per case")
    parser.add_argument("--random-init",
                        help="simulator options for a random start state, with {seed} and {module}")
    parser.add_argument("--cache-opt", help="the simulator's option for a folder of compiled builds")
    parser.add_argument("--sweep", type=int, metavar="SEEDS", help="run the mode-sweep cases with SEEDS new seeds each")
    args = parser.parse_args(join_option_values(sys.argv[1:], ("--filelist-opt", "--random-init", "--cache-opt")))
    if not args.verilator and not args.sim_cmd and not args.sim_template:
        parser.error("give --sim-cmd, --sim-template or --verilator")

    cases = load_cases(args.names, args.smoke)
    if args.sweep:
        cases = sweep_cases(cases, args.sweep)
    known = load_known_failures()

    results = {}
    if args.verilator:
        engine_counts = {case.get("engines", DEFAULT_ENGINES) for case in cases.values()}
        error = build_verilator(engine_counts, args.jobs)
        if error:
            for name in cases:
                results[name] = (False, error, 0.0)

    gate = CompileGate() if args.cache_opt and not args.verilator else None
    return run_and_report(cases, results, known, args.jobs,
                          lambda name: run_case(args, name, cases[name], None, gate))


if __name__ == "__main__":
    sys.exit(main())
