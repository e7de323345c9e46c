#!/usr/bin/env python3
"""Runs the unit testbenches and the top-level cases of the decoder and the read detector with Verilator
coverage and checks the figures."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import threading

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

import det_tests  # noqa: E402
import run_tests  # noqa: E402
import run_units  # noqa: E402

BUILD = ROOT / "build" / "coverage"
COVER_SOURCE = "dv/cover/tsr_cover.sv"
DET_COVER_SOURCE = "dv/cover/tsr_det_cover.sv"
COVER_SOURCES = [COVER_SOURCE, DET_COVER_SOURCE]
EXCLUSIONS = ROOT / "dv" / "cover" / "exclusions.txt"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
TIMEOUT_S = 1800
BUILD_TIMEOUT_S = 3600

VERILATOR = ["verilator", "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
             "-Wno-fatal", "-Wno-lint", "-Wno-style"]

# The reset test checks for unknown values, which a two-state build cannot hold
FOUR_STATE_ONLY = {"reset_x"}

# Decision arms of Verilator's line coverage, counted as branches
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


# Builds

def build_binary(name, filelists, top, extra, jobs, binary_name=None):
    """One Verilator build into build/coverage/build_<name>; returns (binary, error or None)."""
    folder = BUILD / f"build_{name}"
    folder.mkdir(parents=True, exist_ok=True)
    binary = folder / (binary_name or f"V{top}")
    command = VERILATOR + ["-j", str(jobs), "--top-module", top, "-Mdir", str(folder / "obj"),
                           "-o", str(binary)] + extra
    # One file list without repeats, because Verilator refuses a file, and so a bind, read twice
    merged = []
    for filelist in filelists:
        for line in (ROOT / filelist).read_text().splitlines():
            if line.strip() and line.strip() not in merged:
                merged.append(line.strip())
    (folder / "files.f").write_text("\n".join(merged) + "\n")
    command += ["-f", str(folder / "files.f")]
    log = folder / "build.log"
    with open(log, "w") as handle:
        try:
            code = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=BUILD_TIMEOUT_S).returncode
        except subprocess.TimeoutExpired:
            return binary, f"build time-out, {log.relative_to(ROOT)}"
    if code != 0 or not binary.exists():
        return binary, f"build failed, {log.relative_to(ROOT)}"
    return binary, None


def top_binary_dir():
    return BUILD / "build_tb_top"


def build_top(engines, jobs):
    """tb_top with the cover points bound in, named the way run_tests expects its binaries."""
    _, error = build_binary("tb_top", run_tests.FILE_LISTS, run_tests.TOP,
                            [f"-GENGINES={engines}", COVER_SOURCE], jobs,
                            f"V{run_tests.TOP}_{engines}")
    return error


def build_det_top(jobs):
    """tb_det_top with the read detector's cover points bound in."""
    _, error = build_binary("tb_det_top", det_tests.file_lists(), det_tests.TOP, [DET_COVER_SOURCE], jobs)
    return error


def det_binary():
    return BUILD / "build_tb_det_top" / f"V{det_tests.TOP}"


# Runs

def run_unit(unit, seed, build_future, gate):
    name, _, _, top, _, _ = unit
    label = f"{name}_s{seed}"
    binary, error = build_future.result()
    if error:
        return label, False, error
    dat = BUILD / label / "coverage.dat"
    if dat.exists():
        dat.unlink()
    template = (f"{binary} {{args}} +verilator+seed+{{seed}} +verilator+rand+reset+2 "
                f"+verilator+coverage+file+{dat}")
    with gate:
        label, ok, reason = run_units.run_one(unit, seed, template, "-f", BUILD, None, TIMEOUT_S)
    if ok and not dat.exists():
        return label, False, "no coverage written"
    return label, ok, reason


def run_case(name, case, build_future, gate):
    error = build_future.result()
    if error:
        return name, False, error
    dat = BUILD / name / "coverage.dat"
    if dat.exists():
        dat.unlink()
    args = argparse.Namespace(verilator=True, timeout=TIMEOUT_S, sim_template=None, sim_cmd=None,
                              filelist_opt="-f")
    with gate:
        ok, reason, _ = run_tests.run_case(args, name, case)
    if ok and not dat.exists():
        return name, False, "no coverage written"
    return name, ok, reason


def run_det_case(name, case, build_future, gate):
    """One read detector case, generated as det_tests does and run on the coverage build."""
    error = build_future.result()
    if error:
        return name, False, error
    folder = BUILD / name
    folder.mkdir(parents=True, exist_ok=True)
    dat = folder / "coverage.dat"
    if dat.exists():
        dat.unlink()
    out_dir = os.path.relpath(folder, ROOT)
    case_file = os.path.join(det_tests.CASES, name + ".json")
    code, _ = run_tests.run_logged([sys.executable, os.path.join("dv", "det_gen_case.py"), case_file,
                                    "--out", out_dir], str(folder / "gen.log"), timeout=det_tests.GEN_TIMEOUT)
    if code != 0:
        return name, False, "case generation failed or timed out (gen.log)"
    seed = str(case.get("seed", 1))
    command = [str(det_binary()), f"+case={out_dir}", f"+seed={seed}", f"+verilator+seed+{seed}",
               "+verilator+rand+reset+2", f"+verilator+coverage+file+{dat}"]
    log = folder / "sim.log"
    with gate:
        code, _ = run_tests.run_logged(command, str(log), timeout=TIMEOUT_S)
    ok, reason = run_tests.read_verdict(str(log), name, code, TIMEOUT_S)
    if ok and not dat.exists():
        return name, False, "no coverage written"
    return name, ok, reason


def simulator_command_with_coverage(args, case, out_dir):
    """run_tests' own command with the coverage file of the case added."""
    command = ORIGINAL_SIMULATOR_COMMAND(args, case, out_dir)
    return command + [f"+verilator+coverage+file+{os.path.join(out_dir, 'coverage.dat')}"]


ORIGINAL_SIMULATOR_COMMAND = run_tests.simulator_command


# Coverage database

def read_points(path):
    """Yields (fields, count) for every point of a Verilator coverage file."""
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            end = line.rindex("'")
            fields = {}
            for part in line[3:end].split("\001")[1:]:
                key, _, value = part.partition("\002")
                fields[key] = value
            yield fields, int(line[end + 1:])


def span_lines(fields):
    text = fields.get("S")
    if not text:
        return [int(fields["l"])]
    lines = []
    for piece in text.split(","):
        low, _, high = piece.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


def is_design_point(fields):
    path = fields.get("f", "")
    if not re.fullmatch(r"rtl/[^/]+\.(v|vh)", path):
        return False
    # Functions of an RTL header called from a checker are not design logic
    return not any(part.endswith("_sva") or part.startswith("u_cover")
                   for part in fields.get("h", "").split("."))


def is_detector_file(path):
    return pathlib.Path(path).name.startswith("tsr_det_")


def load_exclusions():
    """Rows of 'file line-or-range reason'; returns a list or raises ValueError."""
    rows = []
    if not EXCLUSIONS.exists():
        return rows
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 2)
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", words[1]) if len(words) > 1 else None
        if len(words) < 3 or not match:
            raise ValueError(f"exclusions line {number}: give a file, a line or range and a reason")
        if not (ROOT / words[0]).is_file():
            raise ValueError(f"exclusions line {number}: no file {words[0]}")
        low = int(match.group(1))
        high = int(match.group(2) or low)
        rows.append({"file": words[0], "low": low, "high": high, "reason": words[2], "used": False})
    return rows


def excluded(rows, path, line):
    for row in rows:
        if row["file"] == path and row["low"] <= line <= row["high"]:
            row["used"] = True
            return True
    return False


def design_coverage(merged, rows):
    """Per file: line hits and branch hits, both as {key: count}, after exclusions."""
    files = {}
    for fields, count in read_points(merged):
        if not is_design_point(fields):
            continue
        path = fields["f"]
        lines, branches = files.setdefault(path, ({}, {}))
        for line in span_lines(fields):
            if not excluded(rows, path, line):
                lines[line] = max(lines.get(line, 0), count)
        if fields.get("o") in BRANCH_KINDS and not excluded(rows, path, int(fields["l"])):
            key = (int(fields["l"]), int(fields.get("n", 0)), fields["o"])
            branches[key] = max(branches.get(key, 0), count)
    return files


def cover_names():
    """Cover point labels of every cover source, as (source, label)."""
    names = []
    for source in COVER_SOURCES:
        text = (ROOT / source).read_text()
        names += [(source, name) for name in re.findall(r"^\s*(\w+)\s*:\s*cover\s+property\b", text, re.M)]
    return names


def cover_hits(path):
    """Cover point counts of one coverage file, by (source, label)."""
    hits = {}
    for fields, count in read_points(path):
        if fields.get("f") not in COVER_SOURCES or fields.get("t") not in ("user", None):
            continue
        label = fields.get("o", "").split(".")[-1]
        if label.startswith("cover property "):
            label = label[len("cover property "):]
        key = (fields["f"], label)
        hits[key] = hits.get(key, 0) + count
    return hits


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--smoke", action="store_true",
                        help="first seed of each unit and the smoke cases only")
    parser.add_argument("--detector", action="store_true",
                        help="the read detector's units and cases only, its files in the figures")
    args = parser.parse_args()
    BUILD.mkdir(parents=True, exist_ok=True)

    try:
        rows = load_exclusions()
    except ValueError as error:
        print(error)
        print("coverage: 0 passed, 1 failed")
        return 1

    # Cases come from run_tests, written into build/coverage/<case> and run on this build's tb_top
    run_tests.TESTS_DIR = os.path.relpath(BUILD, ROOT)
    run_tests.VERILATOR_DIR = os.path.relpath(top_binary_dir(), ROOT)
    run_tests.simulator_command = simulator_command_with_coverage
    cases = {} if args.detector else run_tests.load_cases([], args.smoke)
    det_cases = det_tests.load_cases([])
    engine_counts = sorted({case.get("engines", run_tests.DEFAULT_ENGINES) for case in cases.values()})
    if len(engine_counts) > 1:
        print(f"cases need {len(engine_counts)} engine counts, one tb_top build is supported")
        print("coverage: 0 passed, 1 failed")
        return 1

    units = {}
    coverage_units = [unit for unit in run_units.UNITS if unit[0] not in FOUR_STATE_ONLY
                      and (not args.detector or unit[0].startswith("det_"))]
    for unit in coverage_units:
        units.setdefault(unit[3], unit)

    known = set(run_tests.load_known_failures())
    gate = threading.BoundedSemaphore(args.jobs)
    # At most --jobs builds at once, each with its own -j
    with concurrent.futures.ThreadPoolExecutor(max(1, min(len(units) + 2, args.jobs))) as builder, \
            concurrent.futures.ThreadPoolExecutor(args.jobs) as runner:
        top_build = builder.submit(build_top, engine_counts[0], args.jobs) if cases else None
        det_build = builder.submit(build_det_top, args.jobs)
        unit_builds = {top: builder.submit(build_binary, top, unit[2], top, [], 2)
                       for top, unit in units.items()}
        runs = []
        for unit in coverage_units:
            for seed in unit[4][:1] if args.smoke else unit[4]:
                runs.append(runner.submit(run_unit, unit, seed, unit_builds[unit[3]], gate))
        for name, case in cases.items():
            runs.append(runner.submit(run_case, name, case, top_build, gate))
        for name, case in det_cases.items():
            runs.append(runner.submit(run_det_case, name, case, det_build, gate))

        results = []
        for future in concurrent.futures.as_completed(runs):
            label, ok, reason = future.result()
            results.append((label, ok, reason))
            print(f"{'PASS' if ok else 'FAIL'} {label}{'' if ok else ': ' + reason}", flush=True)

    passed = failed = 0
    for label, ok, reason in sorted(results):
        if ok:
            passed += 1
        elif label in known or label.rsplit("_s", 1)[0] in known:
            print(f"known failure: {label}: {reason}")
        else:
            failed += 1

    # Merge, annotate and write the info file
    dats = sorted(str(path) for path in BUILD.glob("*/coverage.dat"))
    labels = {label for label, _, _ in results}
    dats = [path for path in dats if pathlib.Path(path).parent.name in labels]
    merged = BUILD / "merged.dat"
    if not dats:
        print("no coverage file was written")
        print(f"coverage: {passed} passed, {failed + 1} failed")
        return 1
    commands = [
        ["verilator_coverage", "--write", str(merged)] + dats,
        ["verilator_coverage", "--write-info", str(BUILD / "coverage.info"), str(merged)],
        ["verilator_coverage", "--annotate", str(BUILD / "annotated"), "--annotate-min", "1", str(merged)],
    ]
    for command in commands:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            print(f"{command[0]} failed: {result.stderr.strip()}")
            print(f"coverage: {passed} passed, {failed + 1} failed")
            return 1

    # Line and branch table
    files = design_coverage(merged, rows)
    if args.detector:
        files = {path: value for path, value in files.items() if is_detector_file(path)}
    print()
    print(f"{'unit':<22}{'lines':>16}{'':>9}{'branches':>16}")
    line_hit = line_total = branch_hit = branch_total = 0
    uncovered = []
    for path in sorted(files):
        lines, branches = files[path]
        hit_l = sum(1 for count in lines.values() if count)
        hit_b = sum(1 for count in branches.values() if count)
        line_hit += hit_l
        line_total += len(lines)
        branch_hit += hit_b
        branch_total += len(branches)
        unit = pathlib.Path(path).name
        print(f"{unit:<22}{hit_l:>7}/{len(lines):<6}{percent(hit_l, len(lines)):6.1f}%"
              f"{hit_b:>10}/{len(branches):<6}{percent(hit_b, len(branches)):6.1f}%")
        missed_lines = sorted(line for line, count in lines.items() if not count)
        missed_branches = sorted(key for key, count in branches.items() if not count)
        if missed_lines or missed_branches:
            uncovered.append(f"{path}")
            uncovered.append("  lines: " + " ".join(str(line) for line in missed_lines))
            uncovered.append("  branches: " + " ".join(f"{line}:{kind}" for line, _, kind in missed_branches))
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f"{'total':<22}{line_hit:>7}/{line_total:<6}{line_percent:6.1f}%"
          f"{branch_hit:>10}/{branch_total:<6}{branch_percent:6.1f}%")

    # The read detector's own files, against the same targets
    det_counts = [0, 0, 0, 0]
    for path, (lines, branches) in files.items():
        if is_detector_file(path):
            det_counts[0] += sum(1 for count in lines.values() if count)
            det_counts[1] += len(lines)
            det_counts[2] += sum(1 for count in branches.values() if count)
            det_counts[3] += len(branches)
    det_line_percent = percent(det_counts[0], det_counts[1])
    det_branch_percent = percent(det_counts[2], det_counts[3])
    print(f"{'read detector':<22}{det_counts[0]:>7}/{det_counts[1]:<6}{det_line_percent:6.1f}%"
          f"{det_counts[2]:>10}/{det_counts[3]:<6}{det_branch_percent:6.1f}%")
    (BUILD / "uncovered.txt").write_text("\n".join(uncovered) + "\n")
    print(f"uncovered lines and branches: {(BUILD / 'uncovered.txt').relative_to(ROOT)}")

    for row in rows:
        if not row["used"] and (not args.detector or is_detector_file(row["file"])):
            print(f"exclusion matches no coverage point: {row['file']} {row['low']}-{row['high']}")
            failed += 1
    if rows:
        print(f"{len(rows)} exclusions applied from {EXCLUSIONS.relative_to(ROOT)}")

    for ok, name, value, target in ((line_percent >= LINE_TARGET, "lines", line_percent, LINE_TARGET),
                                    (branch_percent >= BRANCH_TARGET, "branches", branch_percent,
                                     BRANCH_TARGET),
                                    (det_line_percent >= LINE_TARGET, "read detector lines", det_line_percent,
                                     LINE_TARGET),
                                    (det_branch_percent >= BRANCH_TARGET, "read detector branches",
                                     det_branch_percent, BRANCH_TARGET)):
        print(f"{'PASS' if ok else 'FAIL'} {name} {value:.1f}% (target {target:.0f}%)")
        passed += ok
        failed += not ok

    # Cover points, with the runs that hit each
    print()
    names = [key for key in cover_names() if not args.detector or key[0] == DET_COVER_SOURCE]
    total_hits = cover_hits(merged)
    hit_by = {name: [] for name in names}
    for path in dats:
        for name, count in cover_hits(path).items():
            if count and name in hit_by:
                hit_by[name].append(pathlib.Path(path).parent.name)
    for key in names:
        name = key[1]
        count = total_hits.get(key)
        if count is None:
            print(f"FAIL cover {name}: not in the coverage database")
            failed += 1
        elif count == 0:
            print(f"FAIL cover {name}: never hit")
            failed += 1
        else:
            runs_text = ", ".join(sorted(hit_by[key])[:4]) + (" ..." if len(hit_by[key]) > 4 else "")
            print(f"PASS cover {name}: {count} ({runs_text})")
            passed += 1
    unknown = sorted(set(total_hits) - set(names))
    if unknown:
        print(f"cover points not recognised: {' '.join(f'{source}:{name}' for source, name in unknown)}")
        failed += 1

    print(f"coverage: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
