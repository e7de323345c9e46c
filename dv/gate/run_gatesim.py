#!/usr/bin/env python3
"""Runs the reset-from-X testbenches and top-level cases on the synthesized netlists of the three blocks."""

import argparse
import json
import os
import re
import shlex
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from run_tests import CASES, ROOT, generate_case, join_option_values, read_verdict, run_logged  # noqa: E402
from retry_tests import plusargs_of, slots_of  # noqa: E402

GATE_DEFINE = "TSR_GATE"
NETLIST_TOP = "tsr_top_netlist"
WRAPPER = "dv/gate/tsr_top_gate.v"
RESET_TEST = "reset_x"
RESET_FILES = ["dv/macros.f", "dv/gate/tb_reset_x.f"]
TOP_FILES = ["dv/macros.f", "dv/tb/tb.f", "dv/gate/tb_gate_top.f"]

# Read detector: its cases are named det_*, and its netlist keeps the RTL's name
DET_PREFIX = "det_"
DET_RESET_TEST = "det_reset_x"
DET_RESET_FILES = ["dv/macros.f", "dv/gate/tb_det_reset_x.f"]
DET_PAGE_FILES = ["dv/macros.f", "dv/gate/tb_det_page.f"]
DET_GEN_TIMEOUT = 900

# Retry engine: its cases are named retry_*, and its netlist is wrapped like the decoder's. The RTL
# testbench runs as it is, but for its RAM probe, which binds to the RAM wrapper that synthesis flattens.
RETRY_PREFIX = "retry_"
RETRY_NETLIST_TOP = "tsr_retry_top_netlist"
RETRY_WRAPPER = "dv/gate/tsr_retry_top_gate.v"
RETRY_SLOTS = 2
RETRY_RESET_TEST = "retry_reset_x"
RETRY_RESET_FILES = ["dv/macros.f", "dv/gate/tb_retry_reset_x.f"]
RETRY_BENCH_LIST = "dv/retry_tb/tb_retry.f"
RETRY_RTL_PROBE = "dv/retry_tb/tb_retry_ram_probe.sv"
RETRY_GATE_PROBE = "dv/gate/tb_retry_gate_probe.sv"


def fill(template, filelist_opt, file_lists, top, seed, plusargs):
    files = " ".join(f"{filelist_opt} {path}" for path in file_lists)
    text = template.replace("{files}", files).replace("{top}", top).replace("{seed}", str(seed))
    return shlex.split(text.replace("{args}", " ".join(plusargs)))


def rename_netlist(netlist, folder, top="tsr_top", new_name=NETLIST_TOP):
    """Copy of the netlist whose top is renamed, so that the wrapper can take the RTL's name."""
    header = re.compile(rf"^module {top}\b")
    copy = os.path.join(folder, new_name + ".v")
    renamed = 0
    with open(netlist) as source, open(copy, "w") as target:
        for line in source:
            if not renamed and header.match(line):
                line = header.sub(f"module {new_name}", line, count=1)
                renamed = 1
            target.write(line)
    if not renamed:
        raise RuntimeError(f"no module {top} in {netlist}")
    return copy


def write_netlist_list(args, folder):
    """File list of the netlist, its wrapper, the cell models and the define that guards the RTL probes."""
    path = os.path.join(folder, "netlist.f")
    lines = [f"+define+{GATE_DEFINE}", rename_netlist(args.netlist, folder), os.path.join(ROOT, WRAPPER)]
    lines += [os.path.abspath(model) for model in args.cell_models.split()]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return path


def write_det_netlist_list(args, folder):
    """File list of the detector's netlist and the cell models."""
    path = os.path.join(folder, "det_netlist.f")
    lines = [os.path.abspath(args.det_netlist)] + [os.path.abspath(model) for model in args.cell_models.split()]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return path


def write_retry_netlist_list(args, folder):
    """File list of the retry engine's renamed netlist, its wrapper and the cell models."""
    path = os.path.join(folder, "retry_netlist.f")
    lines = [rename_netlist(args.retry_netlist, folder, "tsr_retry_top", RETRY_NETLIST_TOP),
             os.path.join(ROOT, RETRY_WRAPPER)]
    lines += [os.path.abspath(model) for model in args.cell_models.split()]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return path


def write_retry_bench_list(folder):
    """The retry testbench's own file list with the netlist's RAM probe in place of the RTL's."""
    with open(os.path.join(ROOT, RETRY_BENCH_LIST)) as handle:
        lines = handle.read().splitlines()
    if lines.count(RETRY_RTL_PROBE) != 1:
        raise RuntimeError(f"{RETRY_BENCH_LIST} does not list {RETRY_RTL_PROBE} once")
    path = os.path.join(folder, "tb_retry_gate.f")
    with open(path, "w") as handle:
        handle.write("\n".join(RETRY_GATE_PROBE if line == RETRY_RTL_PROBE else line for line in lines) + "\n")
    return path


def build_and_run(args, netlist_list, file_lists, top, seed, plusargs, folder, name):
    """Build check, then the run; returns (passed, reason, build seconds, run seconds)."""
    lists = [netlist_list] + file_lists
    build_log = os.path.join(folder, "build.log")
    command = fill(args.build_template, args.filelist_opt, lists, top, seed, [])
    code, build_seconds = run_logged(command, build_log, timeout=args.timeout)
    if code is None:
        return False, f"build timed out after {args.timeout} s", build_seconds, 0.0
    if code != 0:
        return False, f"cannot build, exit code {code} ({os.path.relpath(build_log, ROOT)})", build_seconds, 0.0

    sim_log = os.path.join(folder, "sim.log")
    command = fill(args.sim_template, args.filelist_opt, lists, top, seed, plusargs)
    code, run_seconds = run_logged(command, sim_log, timeout=args.timeout)
    passed, reason = read_verdict(sim_log, name, code, args.timeout)
    if not passed:
        reason = f"{reason} ({os.path.relpath(sim_log, ROOT)})"
    return passed, reason, build_seconds, run_seconds


def run_reset(args, netlist_list, build):
    folder = os.path.join(build, RESET_TEST)
    os.makedirs(folder, exist_ok=True)
    return build_and_run(args, netlist_list, RESET_FILES, "tb_reset_x", 1, [], folder, RESET_TEST)


def run_case(args, netlist_list, build, name):
    case_file = os.path.join(ROOT, CASES, name + ".json")
    if not os.path.exists(case_file):
        return False, f"no case file {os.path.relpath(case_file, ROOT)}", 0.0, 0.0
    with open(case_file) as handle:
        case = json.load(handle)

    folder = os.path.join(build, "tests", name)
    os.makedirs(folder, exist_ok=True)
    error = generate_case(case_file, folder)
    if error:
        return False, error, 0.0, 0.0

    seed = case.get("seed", 1)
    plusargs = [f"+case={folder}", f"+seed={seed}"]
    return build_and_run(args, netlist_list, TOP_FILES, "tb_top", seed, plusargs, folder, name)


def run_det_reset(args, netlist_list, build):
    folder = os.path.join(build, DET_RESET_TEST)
    os.makedirs(folder, exist_ok=True)
    return build_and_run(args, netlist_list, DET_RESET_FILES, "tb_det_reset_x", 1, [], folder, DET_RESET_TEST)


def run_det_case(args, netlist_list, build, name):
    case_file = os.path.join(ROOT, CASES, name + ".json")
    if not os.path.exists(case_file):
        return False, f"no case file {os.path.relpath(case_file, ROOT)}", 0.0, 0.0
    with open(case_file) as handle:
        case = json.load(handle)

    folder = os.path.join(build, "det_tests", name)
    os.makedirs(folder, exist_ok=True)
    command = [sys.executable, os.path.join(ROOT, "dv", "det_gen_case.py"), case_file, "--out", folder]
    try:
        generated = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=DET_GEN_TIMEOUT)
    except subprocess.TimeoutExpired:
        return False, f"case generation timed out after {DET_GEN_TIMEOUT} s", 0.0, 0.0
    with open(os.path.join(folder, "gen.log"), "w") as handle:
        handle.write(generated.stdout + generated.stderr)
    if generated.returncode != 0:
        return False, f"case generation failed, exit code {generated.returncode} (gen.log)", 0.0, 0.0

    seed = case.get("seed", 1)
    plusargs = [f"+case={folder}", f"+seed={seed}"]
    return build_and_run(args, netlist_list, DET_PAGE_FILES, "tb_det_page", seed, plusargs, folder, name)


def run_retry_reset(args, netlist_list, build):
    folder = os.path.join(build, RETRY_RESET_TEST)
    os.makedirs(folder, exist_ok=True)
    return build_and_run(args, netlist_list, RETRY_RESET_FILES, "tb_retry_reset_x", 1, [], folder, RETRY_RESET_TEST)


def run_retry_case(args, netlist_list, build, name):
    case_file = os.path.join(ROOT, CASES, name + ".json")
    if not os.path.exists(case_file):
        return False, f"no case file {os.path.relpath(case_file, ROOT)}", 0.0, 0.0
    with open(case_file) as handle:
        case = json.load(handle)
    if slots_of(case) != RETRY_SLOTS:
        return False, f"the case needs SLOTS {slots_of(case)}, the netlist has {RETRY_SLOTS}", 0.0, 0.0
    if case.get("random_init") is not None:
        return False, "the case asks for a random start state, which the netlist runs do not give", 0.0, 0.0

    folder = os.path.join(build, "retry_tests", name)
    os.makedirs(folder, exist_ok=True)
    error = generate_case(case_file, os.path.relpath(folder, ROOT), generator="retry_gen_case.py")
    if error:
        return False, error, 0.0, 0.0

    bench_list = write_retry_bench_list(folder)
    return build_and_run(args, netlist_list, ["dv/macros.f", bench_list], "tb_retry_top", case.get("seed", 1),
                         plusargs_of(case, folder), folder, name)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="+",
                        help="cases to run on the netlists, det_* on the detector's and retry_* on the retry engine's")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--det-netlist", help="the read detector's netlist, which its reset test and det_* cases need")
    parser.add_argument("--retry-netlist",
                        help="the retry engine's netlist, which its reset test and retry_* cases need")
    parser.add_argument("--cell-models", required=True, help="the cell library's simulation models, space-separated")
    parser.add_argument("--build-template", required=True, help="the simulator's build check, with {files} and {top}")
    parser.add_argument("--sim-template", required=True, help="simulator command with {files}, {top}, {seed}, {args}")
    parser.add_argument("--filelist-opt", default="-f")
    parser.add_argument("--build-dir", default=os.path.join("build", "gatesim"))
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per build and per run")
    args = parser.parse_args(join_option_values(sys.argv[1:], ("--filelist-opt",)))

    build = os.path.join(ROOT, args.build_dir)
    os.makedirs(build, exist_ok=True)
    decoder_cases = [name for name in args.cases if not name.startswith((DET_PREFIX, RETRY_PREFIX))]
    det_cases = [name for name in args.cases if name.startswith(DET_PREFIX)]
    retry_cases = [name for name in args.cases if name.startswith(RETRY_PREFIX)]
    runs = [RESET_TEST] + decoder_cases
    if args.det_netlist:
        runs += [DET_RESET_TEST] + det_cases
    elif det_cases:
        parser.error("det_* cases need --det-netlist")
    if args.retry_netlist:
        runs += [RETRY_RESET_TEST] + retry_cases
    elif retry_cases:
        parser.error("retry_* cases need --retry-netlist")
    results = {}

    # Each block's runs fail together on a missing file or a netlist that cannot be prepared
    models = args.cell_models.split()
    lists = {}
    problems = {}
    for block, netlist, writer in (("decoder", args.netlist, write_netlist_list),
                                   ("detector", args.det_netlist, write_det_netlist_list),
                                   ("retry", args.retry_netlist, write_retry_netlist_list)):
        if not netlist:
            continue
        missing = [path for path in [netlist] + models if not os.path.isfile(path)]
        if missing:
            problems[block] = f"missing {' '.join(missing)}"
            continue
        try:
            lists[block] = writer(args, build)
        except (OSError, RuntimeError) as error:
            problems[block] = f"cannot prepare the netlist: {error}"

    for name in runs:
        block = "detector" if name.startswith(DET_PREFIX) else "retry" if name.startswith(RETRY_PREFIX) else "decoder"
        if block not in lists:
            results[name] = (False, problems[block], 0.0, 0.0)
            continue
        try:
            if name == RESET_TEST:
                results[name] = run_reset(args, lists[block], build)
            elif name == DET_RESET_TEST:
                results[name] = run_det_reset(args, lists[block], build)
            elif name == RETRY_RESET_TEST:
                results[name] = run_retry_reset(args, lists[block], build)
            elif block == "detector":
                results[name] = run_det_case(args, lists[block], build, name)
            elif block == "retry":
                results[name] = run_retry_case(args, lists[block], build, name)
            else:
                results[name] = run_case(args, lists[block], build, name)
        except Exception as error:  # a runner fault fails the run, never skips it
            results[name] = (False, f"runner error: {error}", 0.0, 0.0)

    passed = 0
    for name in runs:
        ok, reason, build_seconds, run_seconds = results[name]
        passed += ok
        times = f"build {build_seconds:.0f} s, run {run_seconds:.0f} s"
        print(f"{'PASS' if ok else 'FAIL'} {name} on the netlist ({times}){'' if ok else ': ' + reason}", flush=True)
    print(f"gatesim: {passed} passed, {len(runs) - passed} failed")
    return 0 if passed == len(runs) else 1


if __name__ == "__main__":
    sys.exit(main())
