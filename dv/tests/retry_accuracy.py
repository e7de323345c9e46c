#!/usr/bin/env python3
"""Sign errors of the retry engine's RTL against the floating-point sum of the same passes.

At each Es/N0 point every page is read three times with independent noise. The
engine loads the first pass into a slot, adds the other two and sends the slot
after each pass, and the floating-point reference adds the unquantized channel
LLRs of the same passes. Both are counted against the sent bits after one, two
and three passes, the RTL from the output beats that the testbench captured.
"""

import argparse
import concurrent.futures
import importlib.util
import os
import sys
import time
import types

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "retry_model"))

import tsr_retry_float as retry_float  # noqa: E402
import tsr_retry_source as source  # noqa: E402


def _load(name, path):
    spec = importlib.util.spec_from_file_location(name, os.path.join(ROOT, path))
    module = importlib.util.module_from_spec(spec)
    sys.modules[name] = module
    spec.loader.exec_module(module)
    return module


# Loaded by path, as the other accuracy runs do, to keep dv/ off the module path
run_tests = _load("run_tests", os.path.join("dv", "run_tests.py"))

# Es/N0 of every pass. 3.0 dB is Eb/N0 4.0 dB for the 63/56 code, just below
# the decoder's waterfall, where single passes fail and retries are read. The
# floating-point sum of three passes makes about 7e-3, 1.8e-3 and 2.8e-4 sign
# errors here (Q(sqrt(3) / sigma)), so the last point still has over 600 errors
# on 100 pages. The ratio grows with Es/N0, because at G = 43 every sum with
# |A| <= 2 leaves as zero: on pages of other seeds it was 1.13 at 3.0 dB and
# 1.21 to 1.28 at 3.5 dB, with the sum before the output gain within 1.04.
POINTS = [0.0, 1.5, 3.0]
PAGES = 100
PART = 25
CELLS = 23814
PASSES = 3
SLOTS = 2
WEIGHT = 16
GAINS = [128, 64, 43]
RATIO_MAX = 1.25
SEED_BASE = 800000
OUT = os.path.join("build", "retry_accuracy")

# Cycles a page may take in the testbench, about three times its passes at one beat a cycle
WATCHDOG_PAGE = 20000

LANES = 12
BEATS = -(-CELLS // LANES)
OP_START, OP_COMBINE = 0, 1


def page_seed(point_index, page):
    return SEED_BASE + 1000 * point_index + page


def jobs_of_page(page):
    """(op, slot, weight, gain, tag) of the three jobs of a page: a START and two COMBINEs."""
    slot = page % SLOTS
    return [(OP_START if index == 0 else OP_COMBINE, slot, WEIGHT, GAINS[index], (PASSES * page + index) & 0xFF)
            for index in range(PASSES)]


# Per-cell arithmetic of the chapter "Retry engine algorithm", written here on its own so that the
# bit-exact model's expected pages are checked against a second reading of the rules

def _round_shift(values, shift):
    values = np.asarray(values, dtype=np.int64)
    return (values + (1 << (shift - 1)) - (values < 0)) >> shift


def fixed_passes(quantized):
    """Accumulations A and outputs O after each pass of one page, as the algorithm chapter gives them."""
    sums, outputs = [], []
    accumulation = np.zeros(quantized.shape[1], dtype=np.int64)
    for index, (llr, gain) in enumerate(zip(quantized, GAINS)):
        contribution = _round_shift(WEIGHT * llr, 3)
        accumulation = np.clip(contribution if index == 0 else accumulation + contribution, -256, 255)
        sums.append(accumulation)
        outputs.append(np.clip(_round_shift(accumulation * gain, 8), -16, 15))
    return sums, outputs


def pass_statistics(quantized):
    """FLIPS and MAG of each pass of one page."""
    sums, _ = fixed_passes(quantized)
    result = []
    for index, llr in enumerate(quantized):
        old = sums[index - 1] if index else np.zeros_like(llr)
        flips = int(np.count_nonzero((llr != 0) & (old != 0) & ((llr < 0) != (old < 0))))
        result.append((flips, int(np.abs(llr).sum())))
    return result


# Stream beats

def pack_beats(llrs):
    """A page's LLRs as 64-bit beats, LLR 12q + j in bits 5j+4:5j of beat q, lanes past the page zero."""
    padded = np.zeros(BEATS * LANES, dtype=np.int64)
    padded[:len(llrs)] = np.asarray(llrs, dtype=np.int64) & 0x1F
    lanes = padded.reshape(BEATS, LANES)
    words = np.zeros(BEATS, dtype=np.uint64)
    for lane in range(LANES):
        words |= lanes[:, lane].astype(np.uint64) << np.uint64(5 * lane)
    return [int(word) for word in words]


def unpack_beats(words):
    """The first CELLS signed LLRs of a page's beats."""
    words = np.asarray(words, dtype=np.uint64)
    lanes = np.stack([(words >> np.uint64(5 * lane)) & np.uint64(0x1F) for lane in range(LANES)], axis=1)
    values = lanes.astype(np.int64).reshape(-1)[:CELLS]
    return np.where(values >= 16, values - 32, values)


def beat_lines(words):
    return [f"{int(index == 0)} {int(index == len(words) - 1)} {word:016x}" for index, word in enumerate(words)]


# Pages, references and cases

def draw_point(point_index, esn0_db, pages):
    """Every page of a point: bits, quantized passes and the sign errors of the references."""
    rows = []
    for page in range(pages):
        drawn = source.passes(page_seed(point_index, page), CELLS, esn0_db, PASSES)
        sums = retry_float.running_sums(drawn["llr"], [WEIGHT] * PASSES)
        fixed_sums, fixed_outputs = fixed_passes(drawn["quantized"])
        rows.append({
            "bits": drawn["bits"],
            "quantized": drawn["quantized"],
            "float": [retry_float.sign_errors(drawn["bits"], total) for total in sums],
            "sum": [retry_float.sign_errors(drawn["bits"], total) for total in fixed_sums],
            "fixed": [retry_float.sign_errors(drawn["bits"], out) for out in fixed_outputs],
            "outputs": fixed_outputs,
            "statistics": pass_statistics(drawn["quantized"]),
        })
    return rows


def model_outputs(model, rows, first):
    """Output beats and status of every job from the bit-exact model, run through the script's events.

    The model's pages must also equal fixed_passes(), the second reading of the algorithm.
    """
    block = model.RetryModel(slots=SLOTS)
    results = []
    for offset, row in enumerate(rows):
        for op, slot, weight, gain, tag in jobs_of_page(first + offset):
            if block.submit(op, slot, weight, gain, CELLS, 0, tag):
                raise RuntimeError(f"page {first + offset}: the model refused the submit of tag {tag}")
        for index in range(PASSES):
            words = pack_beats(row["quantized"][index])
            block.offer([(int(q == 0), int(q == BEATS - 1), word) for q, word in enumerate(words)])
        for index in range(PASSES):
            word, flips, mag = block.read_status()
            results.append({"status": word, "flips": flips, "mag": mag})
    if block.pending or block.level():
        raise RuntimeError(f"the model left beats, jobs or statuses behind (LEVEL {block.level():08x})")
    if len(block.output) != PASSES * len(rows) * BEATS:
        raise RuntimeError(f"the model sent {len(block.output)} beats, not {PASSES * len(rows) * BEATS}")

    for number, result in enumerate(results):
        page, index = divmod(number, PASSES)
        beats = block.output[BEATS * number:BEATS * (number + 1)]
        framing = [(user, last) for user, last, _ in beats]
        if framing != [(int(q == 0), int(q == BEATS - 1)) for q in range(BEATS)]:
            raise RuntimeError(f"page {first + page} pass {index + 1}: the model's output is not one framed page")
        result["beats"] = [word for _, _, word in beats]
        if not np.array_equal(unpack_beats(result["beats"]), rows[page]["outputs"][index]):
            raise RuntimeError(f"page {first + page} pass {index + 1}: the bit-exact model's output differs "
                               f"from the algorithm chapter's arithmetic")
        flips, mag = rows[page]["statistics"][index]
        op, slot, _, _, tag = jobs_of_page(first + page)[index]
        status = model.status_word(tag, op, slot, index + 1, committed=True)
        if (result["status"], result["flips"], result["mag"]) != (status, flips, mag):
            raise RuntimeError(f"page {first + page} pass {index + 1}: the model's status "
                               f"{result['status']:08x} {result['flips']} {result['mag']} differs from "
                               f"{status:08x} {flips} {mag}")
    return results


def write_case(folder, rows, first, results):
    """script.txt, stream.hex and expect.hex of pages first .. first + len(rows) - 1."""
    os.makedirs(folder, exist_ok=True)
    stream, expect = [], []
    script = [f"slots {SLOTS}", "sink 1", "stall 0"]
    for offset, row in enumerate(rows):
        jobs = jobs_of_page(first + offset)
        for index, (op, slot, weight, gain, tag) in enumerate(jobs):
            script.append(f"submit {op} {slot} {weight} {gain} {CELLS} 0 {tag} 0")
        begin = len(stream)
        for index in range(PASSES):
            stream += beat_lines(pack_beats(row["quantized"][index]))
            expect += beat_lines(results[PASSES * offset + index]["beats"])
        script.append(f"send {begin} {len(stream) - begin}")
        for index in range(PASSES):
            result = results[PASSES * offset + index]
            script.append(f"status {result['status']:08x} {result['flips']} {result['mag']}")
    script.append("end")
    for name, lines in (("script.txt", script), ("stream.hex", stream), ("expect.hex", expect)):
        with open(os.path.join(folder, name), "w") as handle:
            handle.write("\n".join(lines) + "\n")


def read_capture(path, pages):
    """Output LLRs of every job, [page][pass], from the captured beats, each page checked for its framing."""
    jobs, words = [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 3:
                raise RuntimeError(f"{path}: line {number} is not an output beat: {line.strip()}")
            user, last, data = fields
            if int(user) != (len(words) == 0):
                raise RuntimeError(f"{path}: line {number}: tuser {user} at beat {len(words)} of a page")
            words.append(int(data, 16))
            if int(last):
                if len(words) != BEATS:
                    raise RuntimeError(f"{path}: output page {len(jobs)} has {len(words)} beats, not {BEATS}")
                jobs.append(unpack_beats(words))
                words = []
    if words or len(jobs) != PASSES * pages:
        raise RuntimeError(f"{path}: {len(jobs)} output pages captured, expected {PASSES * pages}")
    return [jobs[PASSES * page:PASSES * (page + 1)] for page in range(pages)]


# Simulation

def simulator_command(sim_args, folder, seed, pages):
    """The testbench's command for one case folder, from the top-level runner of this block."""
    runner = sys.modules.get("retry_tests")
    if runner is None:
        runner = _load("retry_tests", os.path.join("dv", "retry_tests.py"))
    case = {"slots": SLOTS, "seed": seed, "timeout_cycles": WATCHDOG_PAGE * pages}
    return runner.simulator_command(sim_args, case, folder, folder)


def run_part(sim_args, gate, name, folder, seed, pages, timeout):
    """Simulate one case folder; returns the output LLRs and the seconds taken, or raises."""
    capture = os.path.join(folder, "out_rtl.txt")
    if os.path.exists(os.path.join(ROOT, capture)):
        os.remove(os.path.join(ROOT, capture))
    command = simulator_command(sim_args, folder, seed, pages) + [f"+capture_out={capture}"]
    log_path = os.path.join(ROOT, folder, "sim.log")
    code, seconds = run_tests.gated_run(gate, SLOTS, command, log_path, timeout)
    passed, reason = run_tests.read_verdict(log_path, name, code, timeout)
    if not passed:
        raise RuntimeError(f"{name}: {reason} ({folder}/sim.log)")
    if not os.path.exists(os.path.join(ROOT, capture)):
        raise RuntimeError(f"{name}: the testbench wrote no capture of its output ({capture})")
    return read_capture(os.path.join(ROOT, capture), pages), seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--sim-cmd", help="simulator command prefix, as for retry_tests.py")
    parser.add_argument("--sim-template", help="simulator command template, as for retry_tests.py")
    parser.add_argument("--filelist-opt", default="-f")
    parser.add_argument("--cache-opt", help="simulator option for a folder of compiled builds")
    parser.add_argument("--model-only", action="store_true",
                        help="count the errors of the algorithm's arithmetic, no model run and no simulation")
    parser.add_argument("--generate-only", action="store_true", help="write the case folders and stop")
    parser.add_argument("--pages", type=int, default=PAGES, help="pages per point")
    parser.add_argument("--out", default=OUT, help="folder of the case folders and logs")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=7200, help="seconds per simulation")
    args = parser.parse_args(run_tests.join_option_values(sys.argv[1:], ("--filelist-opt", "--cache-opt")))
    if not (args.model_only or args.generate_only) and not (args.sim_cmd or args.sim_template):
        parser.error("give --sim-cmd or --sim-template, or --model-only")
    sim_args = types.SimpleNamespace(sim_template=args.sim_template, sim_cmd=args.sim_cmd,
                                     filelist_opt=args.filelist_opt, cache_opt=args.cache_opt,
                                     random_init=None, verilator=False)
    started = time.time()
    ok = True

    references = [draw_point(index, esn0, args.pages) for index, esn0 in enumerate(POINTS)]
    print(f"pages: seeds {page_seed(0, 0)} up, {args.pages} a point of {CELLS} cells, "
          f"{PASSES} passes at weight {WEIGHT} with gains {', '.join(map(str, GAINS))}", flush=True)

    # RTL runs, parts of PART pages side by side
    rtl = [[None] * args.pages for _ in POINTS]
    if not args.model_only:
        model = _load("tsr_retry_model", os.path.join("dv", "retry_model", "tsr_retry_model.py"))
        parts = []
        for index, esn0 in enumerate(POINTS):
            for first in range(0, args.pages, PART):
                rows = references[index][first:first + PART]
                name = f"retry_acc_{int(round(esn0 * 10))}_{first // PART}"
                folder = os.path.join(args.out, name)
                try:
                    write_case(os.path.join(ROOT, folder), rows, first, model_outputs(model, rows, first))
                except Exception as error:  # a part that cannot be generated fails its point
                    print(f"FAIL {name}: {error}", flush=True)
                    ok = False
                    continue
                parts.append((index, first, len(rows), name, folder))
        if args.generate_only:
            print(f"wrote {len(parts)} case folders in {args.out}")
            return 0 if ok else 1
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            # With a cache of compiled builds the first run compiles alone and the others reuse it
            gate = run_tests.CompileGate() if args.cache_opt else None
            futures = {pool.submit(run_part, sim_args, gate, name, folder, 1 + index * 100 + first // PART, count,
                                   args.timeout): (index, first, name)
                       for index, first, count, name, folder in parts}
            for future in concurrent.futures.as_completed(futures):
                index, first, name = futures[future]
                try:
                    pages, seconds = future.result()
                except Exception as error:  # a failed part fails the figure, never drops out of it
                    print(f"FAIL {error}", flush=True)
                    ok = False
                    continue
                rtl[index][first:first + len(pages)] = pages
                print(f"ran {name} ({seconds:.0f} s)", flush=True)

    # Figures
    label = "algorithm arithmetic" if args.model_only else "RTL"
    bits = args.pages * CELLS
    for index, esn0 in enumerate(POINTS):
        rows = references[index]
        floating = [sum(row["float"][count] for row in rows) for count in range(PASSES)]
        summed = [sum(row["sum"][count] for row in rows) for count in range(PASSES)]
        if args.model_only:
            measured = [sum(row["fixed"][count] for row in rows) for count in range(PASSES)]
            zeros = sum(int(np.count_nonzero(row["outputs"][-1] == 0)) for row in rows)
        elif any(page is None for page in rtl[index]):
            print(f"Es/N0 {esn0} dB: RTL results missing")
            ok = False
            continue
        else:
            measured = [sum(retry_float.sign_errors(row["bits"], out[count]) for row, out in zip(rows, rtl[index]))
                        for count in range(PASSES)]
            zeros = sum(int(np.count_nonzero(out[-1] == 0)) for out in rtl[index])
        print(f"Es/N0 {esn0} dB, {args.pages} pages: sign errors after 1, 2, 3 passes: "
              f"floating point {', '.join(map(str, floating))}; {label} {', '.join(map(str, measured))}; "
              f"fixed-point sum before the output gain {', '.join(map(str, summed))}")
        if floating[-1]:
            ratio = measured[-1] / floating[-1]
            met = ratio <= RATIO_MAX
            shown = f"{ratio:.3f}"
        else:
            met = False
            shown = "undefined, no floating-point errors"
        ok &= met
        print(f"Es/N0 {esn0} dB, after {PASSES} passes: floating point {floating[-1]} "
              f"(rate {floating[-1] / bits:.2e}), {label} {measured[-1]} (rate {measured[-1] / bits:.2e}, "
              f"{zeros} zero outputs counted as bit 0), ratio {shown}, target at most {RATIO_MAX}: "
              f"{'met' if met else 'MISSED'}", flush=True)
    print(f"retry accuracy: {'PASSED' if ok else 'FAILED'} in {time.time() - started:.0f} s")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
