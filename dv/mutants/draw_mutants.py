#!/usr/bin/env python3
"""Draws mutant lines from the design with shuf and adds them to the mutant table."""

import argparse
import math
import pathlib
import re
import subprocess
import sys
import tempfile

import run_mutants

ROOT = run_mutants.ROOT
RTL_F = ROOT / "rtl" / "tsr.f"
DET_RTL_F = ROOT / "rtl" / "tsr_det.f"
RETRY_RTL_F = ROOT / "rtl" / "tsr_retry.f"

# design file: unit, pool
FILES = {
    "tsr_apb_regs.v": ("host", "control"),
    "tsr_job_queue.v": ("host", "control"),
    "tsr_status_fifo.v": ("host", "control"),
    "tsr_input.v": ("store", "control"),
    "tsr_output.v": ("store", "control"),
    "tsr_scheduler.v": ("sched", "control"),
    "tsr_engine.v": ("engine", "control"),
    "tsr_frame_store.v": ("store", "datapath"),
    "tsr_xsyn_acc.v": ("xsyn", "datapath"),
    "tsr_front_end.v": ("front", "datapath"),
    "tsr_lrb_sorter.v": ("front", "datapath"),
    "tsr_word_buf.v": ("front", "datapath"),
    "tsr_pattern_syn.v": ("front", "datapath"),
    "tsr_locator.v": ("lane", "datapath"),
    "tsr_lane_sweep.v": ("lane", "datapath"),
    "tsr_alg_lane.v": ("lane", "datapath"),
    "tsr_cand_select.v": ("engine", "datapath"),
    "tsr_soft_out.v": ("engine", "datapath"),
    "tsr_det_apb_regs.v": ("det_host", "control"),
    "tsr_det_fifo.v": ("det_host", "control"),
    "tsr_det_input.v": ("det_input", "control"),
    "tsr_det_output.v": ("det_output", "control"),
    "tsr_det_seq.v": ("det_seq", "control"),
    "tsr_det_ring.v": ("det_ring", "control"),
    "tsr_det_equalizer.v": ("det_equalizer", "datapath"),
    "tsr_det_stage.v": ("det_stage", "datapath"),
    "tsr_det_row_det.v": ("det_row", "datapath"),
    "tsr_det_row_branch.v": ("det_row", "datapath"),
    "tsr_det_row_acs.v": ("det_row", "datapath"),
    "tsr_det_row_back.v": ("det_row", "datapath"),
    "tsr_retry_apb_regs.v": ("retry_host", "control"),
    "tsr_retry_fifo.v": ("retry_host", "control"),
    "tsr_retry_seq.v": ("retry_seq", "control"),
    "tsr_retry_input.v": ("retry_input", "control"),
    "tsr_retry_reader.v": ("retry_input", "control"),
    "tsr_retry_output.v": ("retry_output", "control"),
    "tsr_retry_datapath.v": ("retry_datapath", "datapath"),
    "tsr_retry_store.v": ("retry_store", "datapath"),
}
NOT_DRAWN = {"tsr_ram_1rw.v", "tsr_ram_1r1w.v", "tsr_top.v", "tsr_det_top.v", "tsr_retry_top.v"}

# The decoder, the read detector and the retry engine are drawn apart, each from its own file list
DESIGNS = {"decoder": RTL_F, "detector": DET_RTL_F, "retry": RETRY_RTL_F}

# Retry engine cases of its rows, the broad random ones first
RETRY_RANDOM = ["retry_random_s2_a", "retry_random_s1_a"]

UNIT_TESTS = {
    "host": ["host"],
    "store": ["store"],
    "front": ["front"],
    "lane": ["lane"],
    "engine": ["engine_p3", "engine_p4", "engine_p5"],
    "sched": ["sched"],
    "xsyn": ["xsyn"],
    "det_host": ["det_top"],
    "det_input": ["det_top"],
    "det_output": ["det_top"],
    "det_seq": ["det_top"],
    "det_ring": ["det_top"],
    "det_equalizer": ["det_top"],
    "det_stage": ["det_top"],
    "det_row": ["det_row"],
    "retry_host": RETRY_RANDOM + ["retry_registers", "retry_err_fields", "retry_err_overflow",
                                  "retry_err_status_full", "retry_queue_full", "retry_dr12_forgive"],
    "retry_seq": RETRY_RANDOM + ["retry_random_s2_b", "retry_k16", "retry_err_abort",
                                 "retry_dr13_cells_mismatch", "retry_err_empty_slot", "retry_throughput"],
    "retry_input": ["retry_random_s2_a", "retry_random_s1_b", "retry_err_junk", "retry_err_tuser_inside",
                    "retry_err_late_tlast", "retry_dr12_during_page", "retry_dr12_zero_fill", "retry_throughput"],
    "retry_output": RETRY_RANDOM + ["retry_latency", "retry_throughput", "retry_no_out", "retry_dr11_abort",
                                    "retry_reset_stalled"],
    "retry_datapath": ["retry_dp", "retry_random_s2_a", "retry_random_s1_b", "retry_k16", "retry_cells_partial"],
    "retry_store": RETRY_RANDOM + ["retry_access", "retry_idle", "retry_two_slots"],
}

# Pool of lines

DECLARATION = re.compile(r"^(input|output|inout|reg|integer|genvar|localparam|parameter|function|"
                         r"task|module|always|initial|generate|endgenerate|endmodule|endfunction|"
                         r"endcase|`)\b")
STRUCTURE = re.compile(r"\b(begin|end|else|endcase|default)\b|:\s*\w+|[;:]")


def code_lines(path):
    """Line numbers and code (comments taken off) of the statements inside the module body."""
    in_comment = False
    in_header = False
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        code = line
        if in_comment:
            if "*/" not in code:
                continue
            code = code[code.index("*/") + 2:]
            in_comment = False
        code = re.sub(r"/\*.*?\*/", "", code)
        if "/*" in code:
            code = code[:code.index("/*")]
            in_comment = True
        code = code.split("//")[0].strip()
        if not code:
            continue

        if code.startswith("module"):
            in_header = True
        if in_header:
            if code.endswith(");"):
                in_header = False
            continue
        if DECLARATION.match(code) or code.startswith("for ("):
            continue
        if code.startswith("wire") and not re.search(r"[^=!<>]=[^=]", code):
            continue
        if not re.search(r"\w", STRUCTURE.sub("", code)):
            continue
        yield number, code


def pools(design="decoder"):
    """Candidate lines as 'rtl/FILE:LINE' for the control and the datapath pool."""
    listed = [word.strip() for word in DESIGNS[design].read_text().splitlines()
              if word.strip().endswith(".v")]
    result = {"control": [], "datapath": []}
    for entry in listed:
        name = pathlib.Path(entry).name
        if name in NOT_DRAWN:
            continue
        if name not in FILES:
            raise SystemExit(f"{entry} is in no pool: add it to FILES or NOT_DRAWN")
        pool = FILES[name][1]
        result[pool] += [f"{entry}:{number}" for number, _ in code_lines(ROOT / entry)]
    return result


def shuffled(items, seed):
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as pool_file:
        pool_file.write("\n".join(items) + "\n")
        pool_file.flush()
        result = subprocess.run(["bash", "-c", 'shuf --random-source=<(yes "$1") "$2"', "shuf",
                                 str(seed), pool_file.name],
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


# Operators

TOKEN = re.compile(r"\s*(\d+'[bdhoBDHO][0-9a-fA-F_xzXZ?]+|'[01]|\d+|`?[A-Za-z_$][\w$]*|"
                   r"<<<|>>>|===|!==|<<|>>|<=|>=|==|!=|&&|\|\||~&|~\||~\^|\^~|\+:|-:|.)")


def tokenize(code):
    tokens = []
    position = 0
    while position < len(code):
        match = TOKEN.match(code, position)
        if not match or not match.group(1):
            break
        tokens.append((match.group(1), match.start(1), match.end(1)))
        position = match.end()
    return tokens


def context(tokens):
    """Per token: bracket depth, paren and brace depth, and whether it counts a replication."""
    depth_bracket = depth_paren = 0
    info = []
    for text, _, _ in tokens:
        if text in ")}":
            depth_paren -= 1
        if text == "]":
            depth_bracket -= 1
        info.append({"bracket": depth_bracket, "paren": depth_paren, "count": False})
        if text in "({":
            depth_paren += 1
        if text == "[":
            depth_bracket += 1

    # A brace whose first expression is followed by another brace is a replication.
    for index, (text, _, _) in enumerate(tokens):
        if text != "{":
            continue
        level = 0
        for inner in range(index + 1, len(tokens)):
            word = tokens[inner][0]
            if level == 0 and word == "{" and inner > index + 1:
                for marked in range(index + 1, inner):
                    info[marked]["count"] = True
                break
            if level == 0 and word in ",}{":
                break
            if word in "([":
                level += 1
            elif word in ")]":
                level -= 1
    return info


def is_operand_end(token):
    text = token[0]
    return bool(re.match(r"[\w`$']", text)) or text in ")]}"


def assignment_index(tokens, info):
    for index, (text, _, _) in enumerate(tokens):
        if text in ("=", "<=") and info[index]["paren"] == 0 and info[index]["bracket"] == 0:
            return index
    return None


def replace_token(code, token, new):
    return code[:token[1]] + new + code[token[2]:]


def swap(old, new, binary=False, outside_index=False):
    def operator(code, tokens, info):
        assign = assignment_index(tokens, info)
        for index, token in enumerate(tokens):
            if token[0] != old or index == assign:
                continue
            if binary and (index == 0 or not is_operand_end(tokens[index - 1])):
                continue
            if outside_index and (info[index]["bracket"] or info[index]["count"]):
                continue
            return replace_token(code, token, new)
        return None
    return operator


def drop_not(code, tokens, info):
    for token in tokens:
        if token[0] == "!":
            return replace_token(code, token, "")
        if token[0] == "~":
            return replace_token(code, token, "")
        if token[0] in ("~&", "~|", "~^"):
            return replace_token(code, token, token[0][1:])
    return None


def flip_bit(code, tokens, info):
    for token in tokens:
        if token[0] in ("1'b0", "1'b1"):
            return replace_token(code, token, "1'b1" if token[0] == "1'b0" else "1'b0")
    return None


def read_side_first(tokens, info):
    """Token positions, those right of the assignment first, so that a read changes, not a write."""
    assign = assignment_index(tokens, info)
    order = list(range(len(tokens)))
    if assign is None:
        return order
    return order[assign + 1:] + order[:assign]


def select_index(tokens, info, pattern):
    for index in read_side_first(tokens, info):
        if (2 <= index < len(tokens) - 1 and tokens[index - 1][0] == "["
                and tokens[index + 1][0] == "]" and re.match(pattern, tokens[index][0])
                and is_operand_end(tokens[index - 2])):
            return tokens[index]
    return None


def index_plus_one(code, tokens, info):
    token = select_index(tokens, info, r"[A-Za-z_]\w*$")
    return replace_token(code, token, token[0] + " + 1") if token else None


def bit_select(code, tokens, info):
    token = select_index(tokens, info, r"\d+$")
    return replace_token(code, token, str(int(token[0]) ^ 1)) if token else None


def invert_if(code, tokens, info):
    for index in range(len(tokens) - 1):
        if tokens[index][0] == "if" and tokens[index + 1][0] == "(":
            level = 0
            for close in range(index + 1, len(tokens)):
                if tokens[close][0] == "(":
                    level += 1
                elif tokens[close][0] == ")":
                    level -= 1
                    if level == 0:
                        start = tokens[index + 1][2]
                        end = tokens[close][1]
                        return code[:start] + "!(" + code[start:end] + ")" + code[end:]
            return None
    return None


# name, function; the first that applies to a line is taken, at its first place in the line
OPERATORS = [
    ("== to !=", swap("==", "!=")),
    ("!= to ==", swap("!=", "==")),
    ("< to <=", swap("<", "<=")),
    ("<= to <", swap("<=", "<")),
    ("> to >=", swap(">", ">=")),
    (">= to >", swap(">=", ">")),
    ("&& to ||", swap("&&", "||")),
    ("|| to &&", swap("||", "&&")),
    ("+ to -", swap("+", "-", binary=True, outside_index=True)),
    ("- to +", swap("-", "+", binary=True, outside_index=True)),
    ("! or ~ dropped", drop_not),
    ("1'b0 and 1'b1 swapped", flip_bit),
    ("index + 1", index_plus_one),
    ("bit-select changed", bit_select),
    ("^ to |", swap("^", "|")),
    ("& to |", swap("&", "|", outside_index=True)),
    ("| to &", swap("|", "&", outside_index=True)),
    ("if condition inverted", invert_if),
]


def mutate(line):
    """(operator name, new line) for the first operator that applies, or None."""
    text = line.strip()
    code = text.split("//")[0].rstrip()
    tokens = tokenize(code)
    info = context(tokens)
    for name, operator in OPERATORS:
        new_code = operator(code, tokens, info)
        if new_code is not None and new_code != code:
            return name, new_code + text[len(code):]
    return None


# Draw

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--control", type=int, default=15, help="control lines to add")
    parser.add_argument("--datapath", type=int, default=15, help="datapath lines to add")
    parser.add_argument("--check-build", action="store_true",
                        help="build each drawn mutant and take the next line if it does not build")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, leave the table")
    parser.add_argument("--table", type=pathlib.Path, default=run_mutants.TABLE)
    parser.add_argument("--design", choices=sorted(DESIGNS), default="decoder")
    args = parser.parse_args()

    design_files = {word.strip() for word in DESIGNS[args.design].read_text().splitlines()
                    if word.strip().endswith(".v")}
    existing = run_mutants.read_table(args.table)
    taken = {(row["file"], row["line"]) for row in existing}
    # Rows that left the mutant table stay in the table of removed rows, so ids are never reused.
    text = args.table.read_text()
    numbers = [int(number) for number in re.findall(r"^\s*\* - M(\d+)\s*$", text, re.MULTILINE)]
    next_id = max(numbers, default=0) + 1
    new_rows = []

    for pool_name, wanted in (("control", args.control), ("datapath", args.datapath)):
        candidates = pools(args.design)[pool_name]
        units = sorted({FILES[pathlib.Path(c.split(":")[0]).name][0] for c in candidates})
        count = {unit: 0 for unit in units}
        for row in existing:
            if row["file"] not in design_files:
                continue
            unit, pool = FILES[pathlib.Path(row["file"]).name]
            if pool == pool_name:
                count[unit] += 1
        cap = math.ceil((sum(count.values()) + wanted) / len(units))
        added = 0

        for entry in shuffled(candidates, args.seed):
            if added == wanted:
                break
            file_name, number = entry.rsplit(":", 1)
            number = int(number)
            unit = FILES[pathlib.Path(file_name).name][0]
            if (file_name, number) in taken or count[unit] >= cap:
                continue
            line = (ROOT / file_name).read_text().splitlines()[number - 1]
            mutation = mutate(line)
            if mutation is None:
                print(f"skip {entry}: no operator applies")
                continue
            operator, new_text = mutation
            row = {"id": f"M{next_id:02d}", "file": file_name, "line": number,
                   "old text": line.strip(), "new text": new_text, "test": UNIT_TESTS[unit],
                   "waiver": ""}
            if args.check_build and not builds(row):
                print(f"skip {entry}: the mutant ({operator}) does not build")
                continue
            print(f"{row['id']} {pool_name} {unit} {entry} ({operator})")
            new_rows.append(row)
            taken.add((file_name, number))
            count[unit] += 1
            next_id += 1
            added += 1

        if added < wanted:
            raise SystemExit(f"the {pool_name} pool ran out after {added} of {wanted} lines")
        empty = [unit for unit in units if count[unit] == 0]
        if empty:
            raise SystemExit(f"no {pool_name} line for {' '.join(empty)}")

    if not args.dry_run and new_rows:
        run_mutants.append_rows(new_rows, args.table)
    print(f"{len(new_rows)} rows drawn")
    return 0


def builds(row):
    folder = run_mutants.BUILD / "draw" / row["id"]
    folder.mkdir(parents=True, exist_ok=True)
    copy = run_mutants.make_copy(row, folder)
    ok, _ = run_mutants.lint_copy(copy, run_mutants.units_of(row["test"]), folder)
    return ok


if __name__ == "__main__":
    sys.exit(main())
