#!/usr/bin/env python3
"""Judge the throughput, power and idle figures from the logs of the perf_ cases."""

import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

THROUGHPUT_MAX = 10600
POWER_MAX = 0.35
IDLE_CYCLES = 10000

FRAME_LINE = re.compile(
    r"^perf: frame (\d+) cycles (\d+) engine_active (\d+) sram_ce (\d+) start (\d+) end (\d+)", re.M)
TOTAL_LINE = re.compile(r"^perf: total frames (\d+) cycles (\d+) engine_active (\d+) sram_ce (\d+)", re.M)
IDLE_LINE = re.compile(r"^perf: idle cycles (\d+) engine_active (\d+) sram_ce (\d+) toggles (\d+)", re.M)


class Missing(Exception):
    pass


def read_log(folder, name, log_name):
    path = os.path.join(folder, name, log_name)
    if not os.path.exists(path):
        raise Missing(f"{name}: no log at {os.path.relpath(path, ROOT)}")
    with open(path, errors="replace") as handle:
        text = handle.read()
    if not re.search(rf"^TEST PASSED {re.escape(name)}\s*$", text, re.M):
        raise Missing(f"{name}: the test did not pass, so its figures do not count")
    return text


def frames_of(text, name, count):
    frames = [tuple(int(x) for x in match) for match in FRAME_LINE.findall(text)]
    if len(frames) != count:
        raise Missing(f"{name}: {len(frames)} frame lines, expected {count}")
    return frames


def total_of(text, name):
    match = TOTAL_LINE.search(text)
    if not match:
        raise Missing(f"{name}: no total line")
    frames, cycles, active, ce = (int(x) for x in match.groups())
    return {"frames": frames, "cycles": cycles, "engine_active": active, "sram_ce": ce}


def verdict(ok):
    return "met" if ok else "MISSED"


def throughput(folder, log_name):
    name = "perf_throughput"
    frames = frames_of(read_log(folder, name, log_name), name, 5)
    starts = [frame[4] for frame in frames]

    # The first frame waits for its own load, so steady state starts with the second.
    intervals = [later - earlier for earlier, later in zip(starts[1:], starts[2:])]
    worst = max(intervals)
    ok = worst <= THROUGHPUT_MAX
    print(f"throughput: {worst:,} cycles per frame (decode start to decode start, worst of "
          f"{', '.join(f'{x:,}' for x in intervals)}), target at most {THROUGHPUT_MAX:,}: {verdict(ok)}")
    return ok


def power(folder, log_name):
    early = total_of(read_log(folder, "perf_power_early", log_name), "perf_power_early")
    fixed = total_of(read_log(folder, "perf_power_fixed", log_name), "perf_power_fixed")
    if early["frames"] != fixed["frames"] or early["frames"] == 0:
        raise Missing(f"power: {early['frames']} frames with early stop against {fixed['frames']} without")
    ok = True
    for key, label in (("engine_active", "engine-active cycles"), ("sram_ce", "SRAM enables")):
        if fixed[key] == 0:
            raise Missing(f"power: no {label} counted at the fixed cap")
        ratio = early[key] / fixed[key]
        met = ratio <= POWER_MAX
        ok &= met
        print(f"power: {label} {early[key] // early['frames']:,} per frame with early stop against "
              f"{fixed[key] // fixed['frames']:,} at cap 8, {100 * ratio:.1f}%, target at most "
              f"{100 * POWER_MAX:.0f}%: {verdict(met)}")
    return ok


def idle(folder, log_name):
    name = "perf_idle"
    match = IDLE_LINE.search(read_log(folder, name, log_name))
    if not match:
        raise Missing(f"{name}: no idle line")
    cycles, active, ce, toggles = (int(x) for x in match.groups())
    if cycles < IDLE_CYCLES:
        raise Missing(f"{name}: idle for {cycles:,} cycles only, {IDLE_CYCLES:,} needed")
    ok = ce == 0
    print(f"idle: {ce} SRAM enables in {cycles:,} cycles without a job, target zero: {verdict(ok)}")
    quiet = active == 0 and toggles == 0
    print(f"idle: {active} engine-busy cycles and {toggles} toggles of the engine outputs, target zero: "
          f"{verdict(quiet)}")
    return ok and quiet


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", default=os.path.join(ROOT, "build", "tests"), help="folder of the case runs")
    parser.add_argument("--log", default="sim.log", help="log file name in each case folder")
    args = parser.parse_args()
    ok = True
    for figure in (throughput, power, idle):
        try:
            ok &= figure(args.tests, args.log)
        except Missing as problem:
            print(f"{figure.__name__}: {problem}")
            ok = False
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
