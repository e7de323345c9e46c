#!/usr/bin/env python3
"""Run every formal proof of dv/formal and report one line per proof."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
DONE_RE = re.compile(r"DONE \((\w+), rc=(\d+)\)")


def proofs():
    """Every (sby file, task) pair, tasks taken from each file's [tasks] section."""
    found = []
    for sby in sorted(HERE.glob("*.sby")):
        tasks = []
        section = None
        for line in sby.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line.startswith("["):
                section = line
            elif section == "[tasks]" and line:
                tasks.append(line.split()[0])
        for task in tasks or [None]:
            found.append((sby, task))
    return found


def run_one(sby, task, build, timeout):
    name = sby.stem + (f"_{task}" if task else "")
    workdir = build / name
    if workdir.exists():
        shutil.rmtree(workdir)
    cmd = ["sby", "-f", sby.name] + ([task] if task else []) + ["-d", str(workdir)]
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.monotonic()
    try:
        proc = subprocess.Popen(cmd, cwd=HERE, env=env, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, start_new_session=True)
    except FileNotFoundError:
        return name, False, "ERROR: sby not found", 0.0, ""
    try:
        output, _ = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        # sby leaves its solvers behind when only sby itself is stopped
        os.killpg(proc.pid, signal.SIGTERM)
        output, _ = proc.communicate()
        (build / f"{name}.log").write_text(output)
        return name, False, f"TIMEOUT after {timeout} s", time.monotonic() - start, output
    elapsed = time.monotonic() - start
    build.mkdir(parents=True, exist_ok=True)
    (build / f"{name}.log").write_text(output)
    match = DONE_RE.search(output)
    status = match.group(1) if match else "ERROR: no status"
    passed = bool(match) and status == "PASS" and proc.returncode == 0
    how = ""
    if passed:
        if "successful proof by k-induction" in output:
            how = " (k-induction)"
        elif re.search(r"engine_\d+ \(abc pdr\) returned pass", output, re.IGNORECASE):
            how = " (pdr)"
    else:
        failed = re.findall(r"failed assertion (\S+)", output)
        if failed:
            how = " " + ", ".join(sorted(set(failed)))
    return name, passed, status + how, elapsed, output


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"), help="output folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="proofs run at once")
    # The longest proof took up to 171 s with eight at once on a loaded machine
    parser.add_argument("--timeout", type=int, default=900, help="seconds allowed per proof")
    parser.add_argument("only", nargs="*", help="run only proofs whose name contains one of these")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("sby not found", file=sys.stderr)
        return 1

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    selected = [(sby, task) for sby, task in proofs()
                if not args.only or any(word in sby.stem + f"_{task}" for word in args.only)]
    if not selected:
        print("no proof selected", file=sys.stderr)
        return 1

    passed_count = 0
    failed_count = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, sby, task, build, args.timeout) for sby, task in selected]
        for future in futures:
            name, passed, status, elapsed, _ = future.result()
            print(f"{'PASS' if passed else 'FAIL'}  {name:<28} {elapsed:6.1f} s  {status}", flush=True)
            if passed:
                passed_count += 1
            else:
                failed_count += 1

    print(f"{passed_count} passed, {failed_count} failed")
    return 0 if failed_count == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
