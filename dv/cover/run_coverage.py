#!/usr/bin/env python3
"""Runs the unit testbenches and the top-level cases of the decoder, the read detector and the retry
engine with Verilator coverage and checks the figures."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

import det_tests  # noqa: E402
import retry_tests  # noqa: E402
import run_tests  # noqa: E402
import run_units  # noqa: E402

BUILD = ROOT / "build" / "coverage"
VERILATOR_BUILDS = os.path.join("build", "verilator")
COVER_SOURCE = run_tests.COVER_SOURCE
DET_COVER_SOURCE = "dv/cover/tsr_det_cover.sv"
RETRY_COVER_SOURCE = "dv/cover/tsr_retry_cover.sv"
COVER_SOURCES = [COVER_SOURCE, DET_COVER_SOURCE, RETRY_COVER_SOURCE]
EXCLUSIONS = ROOT / "dv" / "cover" / "exclusions.txt"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
TIMEOUT_S = 1800
BUILDS_AT_ONCE = 2

# The reset test checks for unknown values, which a two-state build cannot hold
FOUR_STATE_ONLY = {"reset_x"}

# Decision arms of Verilator's line coverage, counted as branches
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


# Builds

def unit_binary(top):
    return ROOT / VERILATOR_BUILDS / top / f"V{top}"


def build_unit(unit, jobs):
    """A unit testbench with line and cover-point coverage; returns error text or None.

    A unit testbench runs one to three short seeds, so its build leaves out the C++ optimizer, which
    takes most of the build's time (on tb_engine about half of it, for runs three times as long).
    """
    top = unit[3]
    return run_tests.verilate(top, unit[2], ["-CFLAGS", "-O0"], os.path.join(VERILATOR_BUILDS, top),
                              str(unit_binary(top)), jobs)


def build_det_top(jobs):
    """tb_det_top with the read detector's cover points bound in."""
    return run_tests.verilate(det_tests.TOP, det_tests.file_lists(), [DET_COVER_SOURCE],
                              os.path.join(VERILATOR_BUILDS, det_tests.TOP), str(unit_binary(det_tests.TOP)), jobs)


def retry_build(slots):
    """Key of the tb_retry_top build for one SLOTS, in the build list and the runs."""
    return f"{retry_tests.TOP}_{slots}"


def retry_binary(slots):
    return ROOT / VERILATOR_BUILDS / "tb_retry_top_cover" / str(slots) / f"V{retry_tests.TOP}_{slots}"


def build_retry_top(slots, jobs):
    """tb_retry_top for one SLOTS with the retry engine's cover points bound in.

    The runner of make test-retry builds the same testbench without them in a folder of its own,
    so the two never rebuild each other's objects.
    """
    binary = retry_binary(slots)
    return run_tests.verilate(retry_tests.TOP, retry_tests.file_lists(), [f"-GSLOTS={slots}", RETRY_COVER_SOURCE],
                              os.path.relpath(binary.parent, ROOT), str(binary), jobs)


def build_list(engine_counts, units, jobs, detector=True, retry_slots=()):
    """(top, build, arguments) of every build, the longest first. Each build runs on every core.

    The builds that hold the whole decoder (tb_top and the chained test) take about ten minutes
    each, tb_det_top two, and tb_retry_top and a unit testbench less than one.
    """
    builds = []
    if engine_counts:
        builds.append(("tb_top", run_tests.build_verilator, (engine_counts, jobs)))
    whole = [top for top, unit in units.items() if "rtl/tsr.f" in unit[2]]
    builds += [(top, build_unit, (units[top], jobs)) for top in whole]
    if detector:
        builds.append((det_tests.TOP, build_det_top, (jobs,)))
    builds += [(retry_build(slots), build_retry_top, (slots, jobs)) for slots in sorted(retry_slots)]
    builds += [(top, build_unit, (unit, jobs)) for top, unit in units.items() if top not in whole]
    return builds


def build_only(engine_counts, units, jobs, detector, retry_slots):
    """The builds one after another; prints one line a build and no count."""
    status = 0
    for top, build, build_args in build_list(engine_counts, units, jobs, detector, retry_slots):
        started = time.monotonic()
        error = build(*build_args)
        print(f"{top}: {error or 'built'} ({time.monotonic() - started:.0f} s)", flush=True)
        status |= bool(error)
    return status


# Runs

def run_unit(unit, seed, error):
    name, _, _, top, _, _ = unit
    label = f"{name}_s{seed}"
    if error:
        return label, False, error
    dat = BUILD / label / "coverage.dat"
    if dat.exists():
        dat.unlink()
    template = (f"{unit_binary(top)} {{args}} +verilator+seed+{{seed}} +verilator+rand+reset+2 "
                f"+verilator+coverage+file+{dat}")
    label, ok, reason = run_units.run_one(unit, seed, template, "-f", BUILD, None, TIMEOUT_S)
    if ok and not dat.exists():
        return label, False, "no coverage written"
    return label, ok, reason


def run_case(name, case, error):
    if error:
        return name, False, error
    dat = BUILD / name / "coverage.dat"
    if dat.exists():
        dat.unlink()
    args = argparse.Namespace(verilator=True, timeout=TIMEOUT_S, sim_template=None, sim_cmd=None,
                              filelist_opt="-f")
    ok, reason, _ = run_tests.run_case(args, name, case, os.path.relpath(BUILD, ROOT))
    if ok and not dat.exists():
        return name, False, "no coverage written"
    return name, ok, reason


def run_det_case(name, case, error):
    """One read detector case, generated once for every runner and run on the coverage build."""
    if error:
        return name, False, error
    folder = BUILD / name
    folder.mkdir(parents=True, exist_ok=True)
    dat = folder / "coverage.dat"
    if dat.exists():
        dat.unlink()
    case_dir, error = run_tests.prepared_case(os.path.join(det_tests.CASES, name + ".json"), det_tests.GENERATOR)
    if error:
        return name, False, error
    seed = str(case.get("seed", 1))
    command = [str(unit_binary(det_tests.TOP)), f"+case={case_dir}", f"+seed={seed}", f"+verilator+seed+{seed}",
               "+verilator+rand+reset+2", f"+verilator+coverage+file+{dat}"]
    log = folder / "sim.log"
    code, _ = run_tests.run_logged(command, str(log), timeout=TIMEOUT_S)
    ok, reason = run_tests.read_verdict(str(log), name, code, TIMEOUT_S)
    if ok and not dat.exists():
        return name, False, "no coverage written"
    return name, ok, reason


def run_retry_case(name, case, error):
    """One retry engine case on the build of its SLOTS, with the options of make test-retry's Verilator runs."""
    if error:
        return name, False, error
    folder = BUILD / name
    folder.mkdir(parents=True, exist_ok=True)
    dat = folder / "coverage.dat"
    if dat.exists():
        dat.unlink()
    case_dir, error = retry_tests.prepared_retry_case(name)
    if error:
        return name, False, error
    seed = str(case.get("seed", 1))
    state_seed = str(case.get("random_init", seed))
    command = ([str(retry_binary(retry_tests.slots_of(case)))] + retry_tests.plusargs_of(case, case_dir)
               + [f"+verilator+seed+{state_seed}", "+verilator+rand+reset+2", f"+verilator+coverage+file+{dat}"])
    log = folder / "sim.log"
    code, _ = run_tests.run_logged(command, str(log), timeout=TIMEOUT_S)
    ok, reason = run_tests.read_verdict(str(log), name, code, TIMEOUT_S)
    if ok and not dat.exists():
        return name, False, "no coverage written"
    return name, ok, reason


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


def is_retry_file(path):
    return pathlib.Path(path).name.startswith("tsr_retry_")


# Blocks with a total of their own: name, option, files, cover source
BLOCKS = [("read detector", "detector", is_detector_file, DET_COVER_SOURCE),
          ("retry engine", "retry", is_retry_file, RETRY_COVER_SOURCE)]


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
    global BUILD, VERILATOR_BUILDS
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--smoke", action="store_true",
                        help="first seed of each unit and the smoke cases only")
    only = parser.add_mutually_exclusive_group()
    only.add_argument("--detector", action="store_true",
                      help="the read detector's units and cases only, its files in the figures")
    only.add_argument("--retry", action="store_true",
                      help="the retry engine's units and cases only, its files in the figures")
    parser.add_argument("--build-dir",
                        help="folder for the results and the runner's own Verilator builds (default build); "
                             "tb_top stays where make test-top-verilator builds it")
    parser.add_argument("--build-only", action="store_true",
                        help="make the Verilator builds and run nothing, so that a later run finds them done")
    args = parser.parse_args()
    if args.build_dir:
        BUILD = ROOT / args.build_dir / "coverage"
        VERILATOR_BUILDS = os.path.join(args.build_dir, "verilator")
    BUILD.mkdir(parents=True, exist_ok=True)

    selected = "detector" if args.detector else "retry" if args.retry else None
    blocks = [block for block in BLOCKS if selected in (None, block[1])]
    with_detector = selected in (None, "detector")
    with_retry = selected in (None, "retry")

    try:
        rows = load_exclusions()
    except ValueError as error:
        print(error)
        print("coverage: 0 passed, 1 failed")
        return 1

    cases = run_tests.load_cases([], args.smoke) if selected is None else {}
    det_cases = det_tests.load_cases([]) if with_detector else {}
    retry_cases = retry_tests.load_cases([]) if with_retry else {}
    engine_counts = sorted({case.get("engines", run_tests.DEFAULT_ENGINES) for case in cases.values()})
    if len(engine_counts) > 1:
        print(f"cases need {len(engine_counts)} engine counts, one tb_top build is supported")
        print("coverage: 0 passed, 1 failed")
        return 1
    retry_slots = sorted({retry_tests.slots_of(case) for case in retry_cases.values()})

    units = {}
    prefix = {"detector": "det_", "retry": "retry_"}.get(selected, "")
    coverage_units = [unit for unit in run_units.UNITS if unit[0] not in FOUR_STATE_ONLY
                      and unit[0].startswith(prefix)]
    for unit in coverage_units:
        units.setdefault(unit[3], unit)

    # Runs of each build
    runs = {}
    if cases:
        runs["tb_top"] = [(run_case, name, case) for name, case in cases.items()]
    if with_detector:
        runs[det_tests.TOP] = [(run_det_case, name, case) for name, case in det_cases.items()]
    for name, case in retry_cases.items():
        runs.setdefault(retry_build(retry_tests.slots_of(case)), []).append((run_retry_case, name, case))
    for unit in coverage_units:
        for seed in unit[4][:1] if args.smoke else unit[4]:
            runs.setdefault(unit[3], []).append((run_unit, unit, seed))

    if args.build_only:
        return build_only(engine_counts, units, args.jobs, with_detector, retry_slots)

    known = set(run_tests.load_known_failures())
    results = []
    builds = {}
    with concurrent.futures.ThreadPoolExecutor(BUILDS_AT_ONCE) as builder, \
            concurrent.futures.ThreadPoolExecutor(args.jobs) as runner:
        for top, build, build_args in build_list(engine_counts if cases else [], units, args.jobs, with_detector,
                                                 retry_slots):
            builds[builder.submit(build, *build_args)] = top

        # Each build's runs start as soon as it is done
        started = []
        for build in concurrent.futures.as_completed(builds):
            try:
                error = build.result()
            except Exception as fault:  # a runner fault fails the build's runs, never skips them
                error = f"build error: {fault}"
            for run, *run_args in runs.get(builds[build], []):
                started.append(runner.submit(run, *run_args, error))
        for future in concurrent.futures.as_completed(started):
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
    if selected:
        files = {path: value for path, value in files.items() if blocks[0][2](path)}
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
    targets = [("lines", line_percent, LINE_TARGET), ("branches", branch_percent, BRANCH_TARGET)]

    # Each block's own files, against the same targets
    for name, _, is_block_file, _ in blocks:
        counts = [0, 0, 0, 0]
        for path, (lines, branches) in files.items():
            if is_block_file(path):
                counts[0] += sum(1 for count in lines.values() if count)
                counts[1] += len(lines)
                counts[2] += sum(1 for count in branches.values() if count)
                counts[3] += len(branches)
        block_lines = percent(counts[0], counts[1])
        block_branches = percent(counts[2], counts[3])
        print(f"{name:<22}{counts[0]:>7}/{counts[1]:<6}{block_lines:6.1f}%"
              f"{counts[2]:>10}/{counts[3]:<6}{block_branches:6.1f}%")
        if not counts[1]:
            print(f"FAIL {name}: none of its files is in the coverage database")
            failed += 1
        targets += [(f"{name} lines", block_lines, LINE_TARGET), (f"{name} branches", block_branches, BRANCH_TARGET)]
    (BUILD / "uncovered.txt").write_text("\n".join(uncovered) + "\n")
    print(f"uncovered lines and branches: {os.path.relpath(BUILD / 'uncovered.txt', ROOT)}")

    # Exclusions of the files reported, each with its reason
    for row in rows:
        if selected and not blocks[0][2](row["file"]):
            continue
        span = f"{row['low']}-{row['high']}" if row["high"] != row["low"] else f"{row['low']}"
        if row["used"]:
            print(f"excluded {row['file']} {span}: {row['reason']}")
        else:
            print(f"FAIL exclusion matches no coverage point: {row['file']} {span}")
            failed += 1

    for name, value, target in targets:
        ok = value >= target
        print(f"{'PASS' if ok else 'FAIL'} {name} {value:.1f}% (target {target:.0f}%)")
        passed += ok
        failed += not ok

    # Cover points, with the runs that hit each
    print()
    sources = [block[3] for block in blocks] if selected else COVER_SOURCES
    names = [key for key in cover_names() if key[0] in sources]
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
