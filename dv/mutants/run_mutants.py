#!/usr/bin/env python3
"""Runs the mutants of the mutant table, each on its own copy of rtl/, against its test."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import det_tests  # noqa: E402
import retry_tests  # noqa: E402
import run_tests as top_tests  # noqa: E402
import run_units  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.rst"
BUILD = ROOT / "build" / "mutants"
EQUIV = ROOT / "dv" / "mutants" / "equiv"
TABLE_DIRECTIVE = ".. list-table:: Mutants"
COLUMNS = ["id", "file", "line", "old text", "new text", "test", "waiver"]
DET_PREFIX = "rtl/tsr_det_"
RETRY_PREFIX = "rtl/tsr_retry_"
# design, its files, most waived rows
SHARES = [("read detector", DET_PREFIX, 2), ("retry engine", RETRY_PREFIX, 1), ("decoder", "rtl/", 2)]
MOVE_LIMIT = 30
TIMEOUT_S = 900
# The equivalence proof of M36 took 5 minutes on eight cores and 11 on two
PROOF_TIMEOUT_S = 3600
EQY_JOBS = 4


class LineGone(Exception):
    pass


# Table

def table_block(lines):
    """Index of the table directive and one past the last line of its block, or None."""
    for start, line in enumerate(lines):
        if line.strip() == TABLE_DIRECTIVE:
            break
    else:
        return None
    end = start + 1
    for index in range(start + 1, len(lines)):
        if lines[index].strip() and not lines[index].startswith("   "):
            break
        if lines[index].strip():
            end = index + 1
    return start, end


def unquote(cell):
    cell = cell.strip()
    if len(cell) >= 4 and cell.startswith("``") and cell.endswith("``"):
        return cell[2:-2]
    return cell


def read_table(path=TABLE):
    """Rows of the mutant table as dictionaries, in table order."""
    if not path.exists():
        return []
    lines = path.read_text().splitlines()
    block = table_block(lines)
    if block is None:
        return []
    cells = []
    rows = []
    for line in lines[block[0] + 1:block[1]]:
        text = line.strip()
        if text.startswith("* - "):
            if cells:
                rows.append(cells)
            cells = [text[4:]]
        elif text.startswith("- ") or text == "-":
            cells.append(text[2:])
    if cells:
        rows.append(cells)
    if not rows or [unquote(c) for c in rows[0]] != COLUMNS:
        raise SystemExit(f"{path.name}: the mutant table needs the columns {', '.join(COLUMNS)}")

    result = []
    for cells in rows[1:]:
        if len(cells) != len(COLUMNS):
            raise SystemExit(f"{path.name}: row {cells[0]} has {len(cells)} cells")
        row = dict(zip(COLUMNS, (unquote(c) for c in cells)))
        row["line"] = int(row["line"])
        row["test"] = row["test"].split()
        result.append(row)
    return result


def format_row(row):
    cells = [row["id"], row["file"], str(row["line"]), f"``{row['old text']}``",
             f"``{row['new text']}``", " ".join(row["test"]), row.get("waiver", "")]
    text = [f"   * - {cells[0]}"]
    text += [f"     - {cell}".rstrip() for cell in cells[1:]]
    return text


def append_rows(rows, path=TABLE):
    """Adds rows at the end of the mutant table, creating the table if the file has none."""
    lines = path.read_text().splitlines()
    block = table_block(lines)
    new_lines = [text for row in rows for text in format_row(row)]
    if block is None:
        header_lines = [f"   * - {COLUMNS[0]}"] + [f"     - {c}" for c in COLUMNS[1:]]
        lines += ["", TABLE_DIRECTIVE, "   :header-rows: 1", ""] + header_lines + new_lines
    else:
        lines[block[1]:block[1]] = new_lines
    path.write_text("\n".join(lines) + "\n")


# Copies of the design

def make_copy(row, folder):
    """Copies rtl/ into folder/rtl and applies the row's change, or raises LineGone."""
    copy = folder / "rtl"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy)
    if row is None:
        return copy

    target = copy / pathlib.Path(row["file"]).relative_to("rtl")
    if not target.exists():
        raise LineGone(f"{row['file']} is gone")
    lines = target.read_text().split("\n")
    number = row["line"]
    if number > len(lines) or lines[number - 1].strip() != row["old text"]:
        # Edits above the line move it: follow the text to the nearest line that reads it
        places = [k + 1 for k, text in enumerate(lines) if text.strip() == row["old text"]]
        places.sort(key=lambda place: abs(place - number))
        near = [place for place in places if abs(place - number) <= MOVE_LIMIT]
        if not near or (len(near) > 1 and abs(near[0] - number) == abs(near[1] - number)):
            raise LineGone(f"{row['file']}:{number} no longer reads the old text")
        number = near[0]
    current = lines[number - 1]
    indent = current[:len(current) - len(current.lstrip())]
    lines[number - 1] = indent + row["new text"]
    target.write_text("\n".join(lines))
    return copy


def lint_copy(copy, units, folder):
    """Builds the design files of the units' file lists from the copy in Verilator's lint."""
    sources = []
    for unit in units:
        for filelist in unit[2]:
            if filelist == "dv/macros.f" and filelist not in sources:
                sources += ["-f", filelist]
                continue
            for line in (ROOT / filelist).read_text().splitlines():
                word = line.strip()
                if word.startswith("rtl/") and word.endswith(".v"):
                    source = f"{copy}/{word[len('rtl/'):]}"
                    if source not in sources:
                        sources.append(source)
                elif word.startswith("-f ") and word.split()[1] not in sources:
                    sources += word.split()
    command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--Mdir", str(folder / "lint_obj"), f"+incdir+{copy}"] + sources
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=600)
    except FileNotFoundError:
        return False, "verilator not found"
    except subprocess.TimeoutExpired:
        return False, "lint time-out"
    output = result.stdout + result.stderr
    (folder / "lint.log").write_text(output)
    return result.returncode == 0, output


# The read detector's top-level cases as one test, the broad random cases first so that a kill
# comes early. It has the shape of a run_units entry, so that lint_copy finds its design files.
DET_TOP = ("det_top", None, det_tests.FILE_LISTS, det_tests.TOP, [], "")
DET_FIRST = ["det_random_1", "det_random_2", "det_random_3", "det_s_change"]


def det_case_names():
    names = list(det_tests.load_cases([]))
    return [name for name in DET_FIRST if name in names] + [name for name in names if name not in DET_FIRST]


def run_det_case(name, copy, folder, args, cache_dir, gate=None):
    """One read detector case against the copy: (ok, reason)."""
    out_dir = folder / name
    out_dir.mkdir(parents=True, exist_ok=True)
    case_dir, error = top_tests.prepared_case(os.path.join(det_tests.CASES, name + ".json"), det_tests.GENERATOR)
    if error:
        return False, "vector generator failed"
    case = det_tests.load_cases([name])[name]
    lists = [run_units.copy_filelist(path, str(copy)) for path in det_tests.file_lists()]
    command = det_tests.simulator_command(args, case, case_dir, lists, str(cache_dir))
    log = out_dir / "sim.log"
    code, _ = top_tests.gated_run(gate, DET_TOP[0], command, str(log), args.timeout)
    if code is None:
        return False, "time-out"
    ok, reason = top_tests.read_verdict(str(log), name, code, args.timeout)
    return ok, f"{name}: {reason}"


# A retry engine row names its top-level cases one by one, because the whole set takes too long
# for every row. Each case is an entry of the same shape as DET_TOP.
def retry_entry(name):
    return (name, None, retry_tests.FILE_LISTS, retry_tests.TOP, [], "")


def is_retry_case(unit):
    return unit[3] == retry_tests.TOP


def run_retry_case(name, copy, folder, args, cache_dir, gate=None):
    """One retry engine case against the copy: (state, reason), the state pass, fail, time-out
    or error."""
    out_dir = folder / name
    out_dir.mkdir(parents=True, exist_ok=True)
    case_dir, error = retry_tests.prepared_retry_case(name)
    if error:
        return "error", f"{name}: vector generator failed"
    case = retry_tests.load_cases([name])[name]
    slots = retry_tests.slots_of(case)
    params = [f"-GSLOTS={slots}"]
    if case.get("random_init") is not None:
        if not args.random_init:
            return "error", f"{name}: the case needs --random-init"
        text = args.random_init.replace("{seed}", str(case["random_init"])).replace("{module}", retry_tests.DUT)
        params += shlex.split(text)
    if args.cache_opt:
        # One cache folder for each SLOTS, as in the retry runner
        slots_cache = pathlib.Path(cache_dir) / f"{retry_tests.TOP}_{slots}"
        slots_cache.mkdir(parents=True, exist_ok=True)
        params += [args.cache_opt, str(slots_cache)]

    lists = [run_units.copy_filelist(path, str(copy)) for path in retry_tests.file_lists()]
    files = " ".join(f"{args.filelist_opt} {path}" for path in lists)
    extra = params + retry_tests.plusargs_of(case, case_dir)
    seed = str(case.get("seed", 1))
    text = args.sim_template.replace("{files}", files).replace("{top}", retry_tests.TOP).replace("{seed}", seed)
    command = shlex.split(text.replace("{args}", " ".join(shlex.quote(part) for part in extra)))

    log = out_dir / "sim.log"
    code, _ = top_tests.gated_run(gate, (retry_tests.TOP, slots), command, str(log), args.timeout)
    if code is None:
        return "time-out", name
    ok, reason = top_tests.read_verdict(str(log), name, code, args.timeout)
    return ("pass", "") if ok else ("fail", f"{name}: {reason}")


def units_of(test_names):
    """The run_units entries for a row's tests, or None if one is not a unit test."""
    by_name = {unit[0]: unit for unit in run_units.UNITS}
    by_name[DET_TOP[0]] = DET_TOP
    by_name.update({name: retry_entry(name) for name in retry_tests.load_cases([])})
    if not all(name in by_name for name in test_names):
        return None
    return [by_name[name] for name in test_names]


# Equivalence proofs

def proof_of(test_names):
    """The .sby or .eqy file of a row whose test is one equivalence proof, or None."""
    if len(test_names) != 1:
        return None
    for suffix in (".sby", ".eqy"):
        proof = EQUIV / f"{test_names[0]}{suffix}"
        if proof.exists():
            return proof
    return None


def run_proof(sby, copy, folder, timeout):
    """Proves the mutated copy equal to rtl/ with every task of the .sby: (state, detail)."""
    work = folder / sby.stem
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(EQUIV, work)
    shutil.copytree(ROOT / "rtl", work / "gold")

    # The copy's modules take a _mutant suffix so that both designs elaborate side by side
    names = set()
    for path in copy.glob("*.v"):
        names.update(re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE))
    pattern = re.compile(r"\b(" + "|".join(sorted(names)) + r")\b")
    (work / "mutant").mkdir()
    for path in copy.iterdir():
        if path.suffix in (".v", ".vh"):
            (work / "mutant" / path.name).write_text(pattern.sub(r"\1_mutant", path.read_text()))

    if sby.suffix == ".eqy":
        return prove_eqy(sby, work, timeout)

    # The tasks run side by side, because the proof takes far longer than the cover task
    tasks = re.search(r"^\[tasks\]\n(.*?)^\[", sby.read_text(), re.MULTILINE | re.DOTALL)
    names = tasks.group(1).split() if tasks else [None]
    with concurrent.futures.ThreadPoolExecutor(len(names)) as pool:
        outcomes = list(pool.map(lambda task: prove_task(sby, task, work, timeout), names))
    for outcome in outcomes:
        if outcome is not None:
            return outcome
    return "proven", f"{sby.stem} passes"


def prove_eqy(eqy, work, timeout):
    """A structural equivalence proof, whose partitions run on EQY_JOBS cores: (state, detail)."""
    command = ["eqy", "-f", eqy.name, "-d", eqy.stem, "-j", str(EQY_JOBS)]
    log = work / "eqy.log"
    code, _ = top_tests.run_logged(command, str(log), timeout, cwd=str(work), env=dict(os.environ, TMPDIR="/tmp"))
    if code is None:
        return "time-out", eqy.stem
    if code == 127 and "cannot start" in log.read_text():
        return "error", "eqy not found"
    status = re.search(r"DONE \((\w+), rc=\d+\)", log.read_text(errors="replace"))
    if code != 0 or not status or status.group(1) != "PASS":
        return "not proven", f"{eqy.stem}: {status.group(1) if status else 'no status'}"
    return "proven", f"{eqy.stem} passes"


def prove_task(sby, task, work, timeout):
    """One task of a proof: None when it passes, else (state, detail).

    Each task names its own folder, which then holds its own status database. Without it the
    tasks of one file share a database, and two tasks at once break it.
    """
    folder = sby.stem + (f"_{task}" if task else "")
    command = ["sby", "-f", sby.name] + ([task] if task else []) + ["-d", folder]
    log = work / f"{task}.log"
    code, _ = top_tests.run_logged(command, str(log), timeout, cwd=str(work), env=dict(os.environ, TMPDIR="/tmp"))
    if code is None:
        return "time-out", f"{sby.stem} {task}"
    if code == 127 and "cannot start" in log.read_text():
        return "error", "sby not found"
    status = re.search(r"DONE \((\w+), rc=\d+\)", log.read_text(errors="replace"))
    if code != 0 or not status or status.group(1) != "PASS":
        return "not proven", f"{sby.stem} {task}: {status.group(1) if status else 'no status'}"
    return None


# Runs

def run_tests(units, copy, folder, args, det_names=None, cache_dir=None, gate=None):
    """Runs the units against the copy, stopping at the first failure: (state, detail).

    The simulator keeps its builds of the copy in folder/sim_cache, so that a testbench is compiled
    once for all its runs, and that folder is removed at the end. A caller that shares a cache
    among parallel runs gives its own folder and a gate instead. det_names narrows the read
    detector's cases.
    """
    if cache_dir is not None:
        return run_units_on(units, copy, folder, args, cache_dir, det_names, gate)
    cache_dir = folder / "sim_cache"
    try:
        return run_units_on(units, copy, folder, args, cache_dir, det_names, None)
    finally:
        shutil.rmtree(cache_dir, ignore_errors=True)


def run_units_on(units, copy, folder, args, cache_dir, det_names, gate):
    timed_out = []
    for unit in units:
        if unit is DET_TOP:
            for name in det_names or det_case_names():
                ok, reason = run_det_case(name, copy, folder / "det_top", args, cache_dir, gate)
                if ok:
                    continue
                if reason == "time-out":
                    timed_out.append(name)
                elif reason == "vector generator failed":
                    return "error", f"{name}: vector generator failed"
                else:
                    return "fail", reason
            continue
        if is_retry_case(unit):
            state, reason = run_retry_case(unit[0], copy, folder / "retry", args, cache_dir, gate)
            if state == "time-out":
                timed_out.append(reason)
            elif state != "pass":
                return state, reason
            continue
        for seed in unit[4]:
            label, ok, reason = run_units.run_one(unit, seed, args.sim_template, args.filelist_opt,
                                                  folder / "units", str(copy), args.timeout,
                                                  args.cache_opt, str(cache_dir), gate)
            if ok:
                continue
            if reason == "time-out":
                timed_out.append(label)
            elif reason == "vector generator failed":
                return "error", f"{label}: vector generator failed"
            else:
                return "fail", f"{label}: {reason}"
    if timed_out:
        return "time-out", ", ".join(timed_out)
    return "pass", ""


def run_mutant(row, args):
    folder = BUILD / row["id"]
    folder.mkdir(parents=True, exist_ok=True)
    units = units_of(row["test"])
    sby = proof_of(row["test"])
    if units is None and sby is None:
        return "error", f"no unit test named {' '.join(row['test'])}"
    try:
        copy = make_copy(row, folder)
    except LineGone as gone:
        return "line gone", str(gone)
    if sby is not None:
        return run_proof(sby, copy, folder, args.proof_timeout)
    ok, _ = lint_copy(copy, units, folder)
    if not ok:
        return "no build", f"log {(folder / 'lint.log').relative_to(ROOT)}"
    return run_tests(units, copy, folder, args)


def run_baseline(unit_name, copy, args, gate, det_name=None):
    """One test, or one read detector case, on the unchanged copy, with one build of each testbench."""
    folder = BUILD / "baseline" / (det_name or unit_name)
    return run_tests(units_of([unit_name]), copy, folder, args, [det_name] if det_name else None,
                     BUILD / "baseline" / "sim_cache", gate)


def timed(function, *args):
    started = time.monotonic()
    return function(*args), time.monotonic() - started


def run_order(rows):
    """Equivalence proofs and the rows that are expected to pass every run of their test go first,
    then the read detector's top-level rows, so that the longest rows do not start last."""
    def weight(row):
        if proof_of(row["test"]) or row["waiver"]:
            return 0
        return 1 if DET_TOP[0] in row["test"] else 2
    return sorted(rows, key=weight)


def share_of(row):
    """The design a row belongs to, from its file's prefix: (name, prefix, most waivers)."""
    return next(share for share in SHARES if row["file"].startswith(share[1]))


def classify(row, state, detail, baseline):
    broken = [name for name in row["test"] if baseline.get(name, ("pass", ""))[0] != "pass"]
    if state == "fail" and broken:
        return "ERROR", f"test {' '.join(broken)} fails without the mutant"
    if state == "fail":
        return "KILLED", detail
    if state == "proven":
        return "EQUIVALENT", detail
    if state == "pass" and row["waiver"]:
        return "WAIVED", row["waiver"]
    if state == "pass":
        return "SURVIVED", "the test passes"
    names = {"time-out": "TIME-OUT", "no build": "NO BUILD", "line gone": "LINE GONE",
             "not proven": "NOT PROVEN"}
    return names.get(state, "ERROR"), detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim-template", required=True)
    parser.add_argument("--filelist-opt", default="-f")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=TIMEOUT_S, help="wall-clock seconds per run")
    parser.add_argument("--proof-timeout", type=int, default=PROOF_TIMEOUT_S,
                        help="wall-clock seconds per task of an equivalence proof")
    parser.add_argument("--cache-opt", help="the simulator's option for a folder of compiled builds")
    parser.add_argument("--random-init",
                        help="simulator options for a random start state, with {seed} and {module}, for the "
                             "read detector's cases that ask for one")
    parser.add_argument("--build-only", action="store_true",
                        help="apply and build each mutant, run no test")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args(top_tests.join_option_values(sys.argv[1:], ("--filelist-opt", "--cache-opt", "--random-init")))

    rows = read_table(args.table)
    if not rows:
        print("no mutant table")
        print("mutants: 0 passed, 1 failed")
        return 1
    unknown = set(args.ids) - {row["id"] for row in rows}
    if unknown:
        print(f"no mutant named {' '.join(sorted(unknown))}")
        print("mutants: 0 passed, 1 failed")
        return 1
    waivers = {share: [] for share, _, _ in SHARES}
    for row in rows:
        if row["waiver"]:
            waivers[share_of(row)[0]].append(row["id"])
    selected = [row for row in rows if not args.ids or row["id"] in args.ids]
    BUILD.mkdir(parents=True, exist_ok=True)

    if args.build_only:
        return build_only(selected, args.jobs)

    # The baseline runs each test once on an unchanged copy, so that a test that fails on its own
    # is never counted as a kill. The read detector's cases run there one by one in parallel.
    baseline_copy = make_copy(None, BUILD / "baseline")
    unit_names = sorted({name for row in selected for name in row["test"]
                         if units_of([name]) is not None})
    gate = top_tests.CompileGate()
    ordered = run_order(selected)
    proofs = [row for row in ordered if proof_of(row["test"])]
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        # The proofs need no baseline and take longest, so they start first
        futures = {row["id"]: pool.submit(timed, run_mutant, row, args) for row in proofs}
        baseline_futures = {}
        for name in unit_names:
            if name == DET_TOP[0]:
                baseline_futures[name] = [pool.submit(run_baseline, name, baseline_copy, args, gate, case)
                                          for case in det_case_names()]
            else:
                baseline_futures[name] = [pool.submit(run_baseline, name, baseline_copy, args, gate)]
        futures.update({row["id"]: pool.submit(timed, run_mutant, row, args) for row in ordered
                        if row not in proofs})
        baseline = {}
        for name, parts in baseline_futures.items():
            states = [part.result() for part in parts]
            baseline[name] = next((state for state in states if state[0] != "pass"), ("pass", ""))
        for name, (state, detail) in baseline.items():
            if state != "pass":
                print(f"BASELINE {name}: {state} {detail}")

        counts = {}
        for row in selected:
            (state, detail), seconds = futures[row["id"]].result()
            verdict, reason = classify(row, state, detail, baseline)
            counts[verdict] = counts.get(verdict, 0) + 1
            print(f"{verdict} {row['id']} {row['file']}:{row['line']} "
                  f"({' '.join(row['test'])}, {seconds:.0f} s): {reason}", flush=True)

    killed = counts.get("KILLED", 0)
    equivalent = counts.get("EQUIVALENT", 0)
    survived = counts.get("SURVIVED", 0) + counts.get("WAIVED", 0)
    passed = killed + equivalent + counts.get("WAIVED", 0)
    failed = len(selected) - passed
    for share, _, limit in SHARES:
        ids = waivers[share]
        if len(ids) > limit:
            print(f"{len(ids)} {share} waivers ({' '.join(ids)}), at most {limit} are allowed")
            failed += 1
    print(f"{killed} killed, {equivalent} proven equivalent, {survived} survived")
    print(f"mutants: {passed} passed, {failed} failed")
    return 1 if failed else 0


def build_one(row):
    folder = BUILD / row["id"]
    folder.mkdir(parents=True, exist_ok=True)
    units = units_of(row["test"])
    if units is None and proof_of(row["test"]) and row["file"].startswith(DET_PREFIX):
        units = [DET_TOP]
    if units is None and proof_of(row["test"]) and row["file"].startswith(RETRY_PREFIX):
        units = [retry_entry(None)]
    if units is None:
        return "ERROR", f"no unit test named {' '.join(row['test'])}"
    try:
        copy = make_copy(row, folder)
    except LineGone as gone:
        return "LINE GONE", str(gone)
    ok, _ = lint_copy(copy, units, folder)
    if ok:
        return "BUILDS", ""
    return "NO BUILD", f"log {(folder / 'lint.log').relative_to(ROOT)}"


def build_only(selected, jobs):
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        futures = [pool.submit(build_one, row) for row in selected]
        for row, future in zip(selected, futures):
            verdict, detail = future.result()
            if verdict == "BUILDS":
                passed += 1
            else:
                failed += 1
            suffix = f": {detail}" if detail else ""
            print(f"{verdict} {row['id']} {row['file']}:{row['line']}{suffix}")
    print(f"mutant builds: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
