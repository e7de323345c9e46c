"""Equivalence proof of a hierarchical layout, unit by unit and then the top's own logic."""
import argparse
import json
import pathlib
import re
import subprocess
import sys
import time

MODULE = re.compile(r"^module\s+(\S+?)\s*\(", re.M)
INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+\s|[A-Za-z_]\w*)\s*\(", re.M)
BOX_PARAMETERS = re.compile(r"^// (\S+): (\S+) #\((.*)\)$", re.M)
PARAMETER = re.compile(r"\.(\w+)\((\d+)'s?([hdbo])([0-9a-fA-F_]+)\)")


def modules(text):
    """Each module's name and its text, from 'module' to 'endmodule'."""
    found = {}
    starts = [match.start() for match in MODULE.finditer(text)]
    for start in starts:
        end = text.index("endmodule", start) + len("endmodule")
        found[MODULE.match(text, start).group(1)] = text[start:end] + "\n"
    return found


def instances(body, names):
    """Instance name to module name, for the instances of the given modules."""
    found = {}
    for match in INSTANCE.finditer(body):
        if match.group(1) in names:
            found[match.group(2).strip().lstrip("\\")] = match.group(1)
    return found


def box_parameters(boxes_text):
    """Parameters of each box that the reference names by a hash of them."""
    found = {}
    for name, module, text in BOX_PARAMETERS.findall(boxes_text):
        values = {}
        for parameter, _, base, digits in PARAMETER.findall(text):
            values[parameter] = int(digits.replace("_", ""), {"h": 16, "d": 10, "b": 2, "o": 8}[base])
        found[name] = (module, values)
    return found


DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s*)?(\\\S+|[\w$]+)\s*;", re.M)
INSTANCE_BODY = re.compile(r"^\s*([\w$]+)\s+(\\\S+\s|[\w$]+)\s*\((.*?)\);", re.M | re.S)
CONNECTION = re.compile(r"\.(\w+)\(\s*(\{[^}]*\}|[^()]*?)\s*\)")
CELL_OUTPUTS = {"Y", "QN", "Q", "CON", "SN", "H", "L"}


def declarations(text):
    """Direction and range of each port and wire of a module."""
    return {name.strip(): (kind, int(msb or 0), int(lsb or 0)) for kind, msb, lsb, name in DECLARATION.findall(text)}


def bits(expression, declared):
    """The single-bit nets of a connection, most significant first."""
    found = []
    for part in expression.strip().strip("{}").split(","):
        part = part.strip()
        if not part:
            continue
        kind, msb, lsb = declared.get(part, ("wire", 0, 0))
        if msb == lsb or re.search(r"\[\d+\]$", part):
            found.append(part)
        else:
            step = -1 if msb > lsb else 1
            found += [f"{part}[{index}]" for index in range(msb, lsb + step, step)]
    return found


def pin_nets(text, ports):
    """Net of every pin: (instance, pin) to net, with bus pins as pin[index] by the ports of the boxes."""
    declared = declarations(text)
    nets = {}
    for cell, instance, body in INSTANCE_BODY.findall(text):
        instance = instance.strip().lstrip("\\")
        for pin, expression in CONNECTION.findall(body):
            connected = bits(expression, declared)
            direction, msb, lsb = ports.get(cell, {}).get(pin, ("", 0, 0))
            if len(connected) == 1 and msb == lsb:
                nets[(cell, instance, pin)] = connected[0]
                continue
            for offset, net in enumerate(connected):
                nets[(cell, instance, f"{pin}[{max(msb, lsb) - offset}]")] = net
    return nets


def tie_unread_inputs(routed_top, synthesized_top, ports, units):
    """Nets of the routed top that only feed unit inputs which the unit never reads, and their drivers.

    Layout can leave such a branch of a net behind when it buffers the rest, so the routed top holds it
    without a driver. The unit's own proof covers any value there, and the top's proof takes the driver
    that the synthesized netlist gives the same pin."""
    routed = pin_nets(routed_top, ports)
    declared = declarations(routed_top)
    driven = {name for name, (kind, _, _) in declared.items() if kind == "input"}
    driven |= {f"{name}[{index}]" for name, (kind, msb, lsb) in declared.items() if kind == "input"
               for index in range(min(msb, lsb), max(msb, lsb) + 1)}
    for (cell, _, pin), net in routed.items():
        direction = ports.get(cell, {}).get(pin.split("[")[0], ("", 0, 0))[0]
        if direction == "output" or (cell not in ports and pin in CELL_OUTPUTS):
            driven.add(net)
    synthesized = pin_nets(synthesized_top, ports)
    synthesized_inputs = {name for name, (kind, _, _) in declarations(synthesized_top).items() if kind == "input"}
    by_net = {}
    for key, net in synthesized.items():
        by_net.setdefault(net, []).append(key)
    used = {instance: set(re.findall(r"(?<![\w$])([\w$]+(?:\[\d+\])?)", text)) for instance, text in units.items()}
    words = {instance: re.findall(r"(?<![\w$])([\w$]+)(?![\w$\[])", text) for instance, text in units.items()}

    ties, problems = {}, []
    for (cell, instance, pin), net in sorted(routed.items()):
        if net in driven or re.fullmatch(r"\d+'[bh][01]", net):
            continue
        name = pin.split("[")[0]
        if cell not in ports or ports[cell].get(name, ("",))[0] != "input":
            problems.append(f"{net} at {instance}/{pin} of the routed top has no driver")
            continue
        # the port in the header and its declaration are the only places that may name it
        if words[instance].count(name) > 2 or (pin != name and pin in used[instance]):
            problems.append(f"{net} at {instance}/{pin} has no driver, and {instance} reads it")
            continue

        # its driver in the synthesized top: an output of another unit, an input port or a tie cell
        source = synthesized.get((cell, instance, pin))
        outputs = [key for key in by_net.get(source, [])
                   if ports.get(key[0], {}).get(key[2].split("[")[0], ("",))[0] == "output"
                   or (key[0] not in ports and key[2] in CELL_OUTPUTS)]
        if source in synthesized_inputs or re.fullmatch(r"[\w$]+\[\d+\]", source or "") and \
                source.split("[")[0] in synthesized_inputs:
            ties[net] = source
        elif len(outputs) == 1 and outputs[0][0].startswith(("TIELO", "TIEHI")):
            ties[net] = "1'b0" if outputs[0][0].startswith("TIELO") else "1'b1"
        elif len(outputs) == 1 and outputs[0][0] in ports and outputs[0] in routed:
            ties[net] = routed[outputs[0]]
        else:
            problems.append(f"{net} at {instance}/{pin} has no driver, nor one in the synthesized netlist")
    return ties, problems


def job(path, golden, candidate, golden_top, candidate_top, open_x, options, boxes=None):
    """A job of eqcheck; a golden with boxes is a reference of gatesyn, one without a netlist."""
    lines = [
        "input_paths:",
        f"  - ['{golden}', '{boxes}']" if boxes else f"  - ['{golden}']",
        f"  - ['{candidate}', '{boxes}']" if boxes else f"  - ['{candidate}']",
        f"verilog_design1_top: '{golden_top}'",
        f"verilog_design2_top: '{candidate_top}'",
        "liberty_files: [" + ", ".join(f"'{lib}'" for lib in options.lib) + "]",
        "mode: replace",
        f"golden_x: {'dont_care' if open_x else 'free'}",
        *(["coarse_cells: true"] if boxes else []),
        "clock: ['clk']",
        f"threads: {options.threads}",
        f"budget_wall_s: {options.wall}",
        f"report_json: {path.parent.name}/{path.stem}.json",
    ]
    if options.reset:
        lines += [f"reset: {{{options.reset}: 0}}", "reset_cycles: 2"]
    path.write_text("\n".join(lines) + "\n")


def run(command, log, cwd=None):
    begin = time.time()
    with open(log, "w") as handle:
        rc = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd, check=False).returncode
    return rc, round(time.time() - begin)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True, type=pathlib.Path)
    parser.add_argument("--synthesized", required=True, type=pathlib.Path)
    parser.add_argument("--eq", required=True, type=pathlib.Path)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--keep", nargs="+", required=True)
    parser.add_argument("--lib", nargs="+", required=True)
    parser.add_argument("--macro-lib", nargs="*", default=[])
    parser.add_argument("--threads", default="2")
    parser.add_argument("--wall", default="1800")
    parser.add_argument("--reset", default="")
    parser.add_argument("--open-x", nargs="*", default=[])
    parser.add_argument("--only", nargs="*", default=[])
    options = parser.parse_args()

    summary = options.eq / "units.json"
    summary.unlink(missing_ok=True)

    # The reference of the top, with the units as boxes, is already in eq/in
    reference_text = (options.eq / "in" / "ref.v").read_text()
    boxes_text = (options.eq / "in" / "ref.v.boxes").read_text()
    parameters = box_parameters(boxes_text)
    box_names = set(modules(boxes_text))
    golden_instances = instances(reference_text, box_names)

    # Units of the routed netlist, matched to the reference's boxes by instance name
    routed = modules(options.netlist.read_text())
    if options.top not in routed:
        sys.exit(f"{options.netlist} has no module {options.top}")
    top_body = routed[options.top]
    routed_instances = instances(top_body, set(routed) - {options.top})
    problems = []
    if set(routed_instances) != set(golden_instances):
        problems.append(f"units of the routed top {sorted(routed_instances)} "
                        f"differ from the reference's boxes {sorted(golden_instances)}")
    units = sorted(set(routed_instances) & set(golden_instances))
    pieces = []
    for instance in units:
        box = golden_instances[instance]
        module, values = parameters.get(box, (box, {}))
        if module not in options.keep:
            problems.append(f"{instance} is a {module}, which is not kept")
        pieces.append((instance, routed_instances[instance], module, values))

    # Top: its own cells and the units as the reference's boxes
    top_folder = options.eq / "top"
    top_folder.mkdir(parents=True, exist_ok=True)
    renamed = top_body
    for instance, netlist_module, _, _ in pieces:
        box = golden_instances[instance]
        renamed = re.sub(rf"^(\s*){re.escape(netlist_module)}(\s+\\?{re.escape(instance)}\s*\()",
                         rf"\g<1>{box}\g<2>", renamed, flags=re.M)
    ports = {module: {name: value for name, value in declarations(routed[module]).items() if value[0] != "wire"}
             for _, module, _, _ in pieces}
    synthesized_modules = modules(options.synthesized.read_text())
    synthesized = synthesized_modules[options.top]
    ties, unread_problems = tie_unread_inputs(top_body, synthesized, ports,
                                              {instance: routed[module] for instance, module, _, _ in pieces})
    problems += unread_problems
    (top_folder / "ties.txt").write_text("".join(f"{net} {source}\n" for net, source in sorted(ties.items())))
    assigns = "".join(f" assign {net} = {source};\n" for net, source in sorted(ties.items()))
    renamed = renamed[:renamed.rindex("endmodule")] + assigns + "endmodule\n"
    (top_folder / "net.v").write_text(renamed)
    for name in ("ref.v", "ref.v.boxes"):
        (top_folder / name).write_text((options.eq / "in" / name).read_text())

    # One folder per unit, with its module and the modules below it
    results = []
    for instance, netlist_module, module, values in pieces:
        folder = options.eq / ("unit_" + re.sub(r"\W+", "_", instance).strip("_"))
        folder.mkdir(parents=True, exist_ok=True)
        wanted, seen = [netlist_module], []
        while wanted:
            name = wanted.pop()
            seen.append(name)
            wanted += [child for child in set(instances(routed[name], set(routed)).values()) if child not in seen]
        (folder / "net.v").write_text("".join(routed[name] for name in seen))
        (folder / "synth.v").write_text("".join(synthesized_modules[name] for name in seen))
        reference = [
            "gatesyn", "ref", "--top", module, *[word for lib in options.macro_lib for word in ("--lib", lib)],
            *[f"-G{name}={value}" for name, value in values.items()],
            "-o", str(folder / "ref.v"), "--findings", str(folder / "ref.findings"), "-f", options.rtl,
        ]
        results.append((instance, module, netlist_module, folder, reference))
    results.append(("top", options.top, options.top, top_folder, None))

    # A unit is proved in two steps, its RTL against its module in the synthesized netlist and that module
    # against the routed one, because the synthesis stages that guide a flat proof describe the whole top
    verdicts = []
    for instance, module, netlist_module, folder, reference in sorted(
            results, key=lambda piece: (piece[3] / "net.v").stat().st_size):
        if options.only and instance not in options.only:
            continue
        spent = 0
        if reference:
            rc, spent = run(reference, folder / "ref.log")
            if rc:
                verdicts.append((instance, module, f"reference exit {rc}", spent))
                print(f"{instance} ({module}): reference exit {rc}", flush=True)
                continue
        golden_top = MODULE.search((folder / "ref.v").read_text()).group(1)
        if reference:
            steps = [("synthesis", "ref.v", "synth.v", golden_top, module in options.open_x, "ref.v.boxes"),
                     ("layout", "synth.v", "net.v", netlist_module, False, None)]
        else:
            steps = [("top", "ref.v", "net.v", golden_top, False, "ref.v.boxes")]
        outcome = []
        for step, golden, candidate, top, open_x, boxes in steps:
            job(folder / f"{step}.yaml", f"{folder.name}/{golden}", f"{folder.name}/{candidate}", top, netlist_module,
                open_x, options, boxes and f"{folder.name}/{boxes}")
            rc, proof = run(["eqcheck", "--config", f"{folder.name}/{step}.yaml"], folder / f"{step}.log",
                            cwd=options.eq)
            spent += proof
            outcome.append("proved" if rc == 0 else f"{step} exit {rc}")
            if rc:
                break
        verdict = "proved" if outcome == ["proved"] * len(steps) else outcome[-1]
        verdicts.append((instance, module, verdict, spent))
        print(f"{instance} ({module}): {verdict}, {spent} s", flush=True)

    summary.write_text(json.dumps(
        [{"instance": i, "module": m, "verdict": v, "seconds": s} for i, m, v, s in verdicts], indent=1) + "\n")
    for problem in problems:
        print(problem)
    failed = [verdict for verdict in verdicts if verdict[2] != "proved"]
    if problems or failed or (not options.only and len(verdicts) != len(results)):
        sys.exit(1)


if __name__ == "__main__":
    main()
