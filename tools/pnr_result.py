"""Verdict line of one unit of make pnr, from the step status files and the layout reports."""
import json
import pathlib
import re
import sys


def step_status(work, name):
    path = work / "status" / name
    if not path.is_file():
        return None, 0
    fields = path.read_text().split()
    return int(fields[0]), int(fields[1])


def main():
    unit, work, reports = sys.argv[1], pathlib.Path(sys.argv[2]), pathlib.Path(sys.argv[4])
    hold_required = float(sys.argv[5])
    problems = []
    parts = []
    seconds = 0

    # steps
    for name, label in (("synth", "synthesis"), ("layout", "layout"), ("drc", "final DRC check"), ("eq_ref", "reference"),
                        ("eq", "equivalence")):
        rc, spent = step_status(work, name)
        seconds += spent
        if rc is None:
            problems.append(f"{label} not run")
        elif rc != 0:
            problems.append(f"{label} exit {rc} (see {name}.log)")
    # synthesized size
    synth_log = work / "synth.log"
    size = re.search(r"FLOW-040\] (\d+) cells", synth_log.read_text()) if synth_log.is_file() else None
    if size:
        parts.append(f"cells {size.group(1)}")
    # a constraint that synthesis could not apply is only a warning there
    if synth_log.is_file() and "SDC-002" in synth_log.read_text():
        problems.append("a constraint failed in synthesis (SDC-002 in synth.log)")

    eq_rc, _ = step_status(work, "eq")
    parts.append(f"equivalence {'proved' if eq_rc == 0 else 'exit ' + str(eq_rc) if eq_rc is not None else 'not run'}")
    # a block with kept modules is proved unit by unit
    units = work / "eq" / "units.json"
    if eq_rc is not None and units.is_file():
        pieces = json.loads(units.read_text())
        parts[-1] += f" in {len(pieces)} parts"
        for piece in pieces:
            if piece["verdict"] != "proved":
                problems.append(f"{piece['instance']} {piece['verdict']} (see eq/)")

    # routed nets and slack per corner
    checks = reports / "6_unit_checks.rpt"
    slacks = {}
    ports = {}
    if checks.is_file():
        nets = None
        for line in checks.read_text().splitlines():
            m = re.fullmatch(r"corner (\S+) setup (\S+) hold (\S+)", line)
            if m:
                slacks[m.group(1)] = (float(m.group(2)), float(m.group(3)))
                continue
            m = re.fullmatch(r"ports (\S+) input setup (\S+) hold (\S+) output setup (\S+) hold (\S+)", line)
            if m and all(re.fullmatch(r"none|-?[\d.]+(e-?\d+)?", value) for value in m.groups()[1:]):
                ports[m.group(1)] = m.groups()[1:]
                continue
            m = re.fullmatch(r"nets (\d+) unrouted (\d+)", line)
            if m:
                nets = (int(m.group(1)), int(m.group(2)))
                continue
            if line.startswith("unrouted_net "):
                continue
            problems.append(f"unparsed line in {checks.name}: {line}")
        if nets is None:
            problems.append("no net count")
        else:
            parts.insert(1, f"nets {nets[0]} unrouted {nets[1]}")
            if nets[1]:
                problems.append(f"{nets[1]} nets unrouted")
    else:
        problems.append("no final layout report")
    for corner in ("WC", "BC"):
        if corner not in slacks:
            problems.append(f"no slack at {corner}")
            continue
        setup, hold = slacks[corner]
        parts.append(f"{corner} setup {setup:.1f} hold {hold:.1f} ps")
        if setup < 0:
            problems.append(f"setup {setup:.1f} ps at {corner}")
        if hold < hold_required:
            problems.append(f"hold {hold:.1f} ps at {corner}, under {hold_required:g} ps")

    # port paths, for the record; their slack is already part of the worst slack above
    for corner in ("WC", "BC"):
        if corner not in ports:
            problems.append(f"no port slack at {corner}")
            continue
        values = [value if value == "none" else f"{float(value):.1f}" for value in ports[corner]]
        parts.append(f"{corner} ports in {values[0]}/{values[1]} out {values[2]}/{values[3]} ps")

    # router DRC, from its report and from the last count in the route log
    drc = reports / "5_route_drc.rpt"
    route_log = work / "logs" / "asap7" / unit / "base" / "5_2_route.log"
    if drc.is_file() and route_log.is_file():
        listed = sum(1 for line in drc.read_text().splitlines() if line.startswith("violation type"))
        counts = re.findall(r"DRT-0199\]\s+Number of violations = (\d+)", route_log.read_text())
        if not counts:
            problems.append("no violation count in the route log")
        count = max([listed] + [int(counts[-1])] if counts else [listed])
        parts.insert(2, f"DRC {count}")
        if count:
            problems.append(f"{count} DRC violations")
    else:
        problems.append("no router DRC report or route log")

    # final rule check of the finished layout: the count that the check writes last, and its report
    final_count = reports / "6_final_drc_count.rpt"
    final_report = reports / "6_final_drc.rpt"
    m = re.fullmatch(r"final_drc (\d+)\n?", final_count.read_text()) if final_count.is_file() else None
    if not m:
        problems.append("final DRC check left no count")
    else:
        final_drc = int(m.group(1))
        listed = 0
        if final_report.is_file():
            listed = sum(1 for line in final_report.read_text().splitlines() if line.startswith("violation type"))
        elif final_drc:
            problems.append("no final DRC report")
        if listed != final_drc:
            problems.append(f"final DRC report lists {listed}, the check counted {final_drc}")
        count = max(listed, final_drc)
        parts.insert(3, f"final DRC {count}")
        if count:
            problems.append(f"{count} final DRC violations")

    verdict = "PASS" if not problems else "FAIL"
    line = f"{unit}: {verdict}, " + ", ".join(parts) + f", {seconds} s"
    if problems:
        line += " [" + "; ".join(problems) + "]"
    print(line)


if __name__ == "__main__":
    main()
