#!/usr/bin/env python3
"""Summary of one gatesyn run written by tools/synth.tcl.

Every report line must be understood. A missing report, an unknown line or a
missed check fails the run with exit status 1.
"""

import argparse
import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"
REGISTER_CELL = re.compile(r"^(DFF|ASYNC_DFF|SDF)")
LATCH_CELL = re.compile(r"^(DHL|DLL)")
MACRO_CELL = re.compile(r"^fakeram")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def unparsed(path, number, line):
    raise ReportError(f"unparsed line {number} of {path.name}: {line.strip()}")


def base_module(name):
    return re.split(r"__|\$", name.lstrip("\\"))[0]


# log: the layout estimate and errors
def parse_log(path):
    estimate = None
    relaxed = []
    errors = []
    for line in read_lines(path):
        if line.startswith("ERROR"):
            errors.append(line)
        if "[FLOW-042]" in line:
            relaxed.append(line)
        if "[FLOW-040]" in line:
            match = re.search(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area (" + NUMBER + r"); (.*)", line)
            if not match:
                raise ReportError(f"unparsed estimate line: {line}")
            text = match.group(4)
            met = re.search(r"is met with (" + NUMBER + r") ps to spare", text)
            missed = re.search(r"is missed by (" + NUMBER + r") ps", text)
            if met:
                slack = float(met.group(1))
            elif missed:
                slack = -float(missed.group(1))
            else:
                raise ReportError(f"unparsed estimate line: {line}")
            estimate = {"cells": int(match.group(1)), "registers": int(match.group(2)), "slack": slack}
    if errors:
        raise ReportError("synthesis errors:\n" + "\n".join(errors))
    if estimate is None:
        raise ReportError(f"{path.name} has no layout estimate, so synthesis did not finish")
    return estimate, relaxed


def parse_results(path):
    results = {}
    patterns = [
        (re.compile(r"^# generated-by: .*"), None),
        (re.compile(r"^cells (\d+)$"), "cells"),
        (re.compile(r"^registers (\d+)$"), "registers"),
        (re.compile(r"^area (" + NUMBER + r")$"), "area"),
        (re.compile(r"^worst slack (" + NUMBER + r"|none)$"), "worst slack"),
        (re.compile(r"^total negative slack (" + NUMBER + r")$"), "total negative slack"),
        (re.compile(r"^slacks are by ideal clocks.*"), None),
        (re.compile(r"^cpu (" + NUMBER + r") s$"), "cpu"),
        (re.compile(r"^peak memory (\d+) MB$"), "memory"),
    ]
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip():
            continue
        for pattern, key in patterns:
            match = pattern.match(line)
            if match:
                if key:
                    results[key] = match.group(1)
                break
        else:
            unparsed(path, number, line)
    for key in ("cells", "registers", "area", "worst slack"):
        if key not in results:
            raise ReportError(f"{path.name} has no {key}")
    if results["worst slack"] == "none":
        raise ReportError("no path was timed, so the clock did not reach the design")
    return results


# cell usage by module, with the instances of kept modules
def parse_cells(path):
    modules = {}
    current = None
    hierarchy = False
    top = None
    for number, line in enumerate(read_lines(path), 1):
        text = line.strip()
        if not text:
            continue
        header = re.match(r"^=== (.+) ===$", text)
        if header:
            hierarchy = header.group(1) == "design hierarchy"
            current = None if hierarchy else header.group(1)
            if current is not None:
                modules[current] = {"cells": Counter(), "areas": Counter(), "children": Counter(), "area": None}
            continue
        top_match = re.match(r"^Chip area for top module '\\?(.+)': (" + NUMBER + r")$", text)
        if top_match:
            top = top_match.group(1)
            continue
        if hierarchy:
            if re.match(r"^\d+\s+(" + NUMBER + r")\s+cells$", text) or re.match(r"^\d+\s+" + NUMBER + r"\s+\S+$", text):
                continue
            if re.match(r"^of which used for sequential elements", text):
                continue
            unparsed(path, number, line)
        if current is None:
            unparsed(path, number, line)
        module = modules[current]
        if re.match(r"^\d+\s+-\s+(ports|port bits)$", text):
            continue
        if re.match(r"^\d+\s+" + NUMBER + r"\s+cells$", text):
            continue
        if re.match(r"^\d+\s+-\s+submodules$", text):
            continue
        child = re.match(r"^(\d+)\s+-\s+(\S+)$", text)
        if child:
            module["children"][child.group(2).lstrip("\\")] += int(child.group(1))
            continue
        cell = re.match(r"^(\d+)\s+(" + NUMBER + r")\s+(\S+)$", text)
        if cell:
            module["cells"][cell.group(3)] += int(cell.group(1))
            module["areas"][cell.group(3)] += float(cell.group(2))
            continue
        area = re.match(r"^Chip area for module '\\?(.+)': (" + NUMBER + r")$", text)
        if area:
            module["area"] = float(area.group(2))
            continue
        if re.match(r"^of which used for sequential elements", text):
            continue
        unparsed(path, number, line)
    if not modules:
        raise ReportError(f"{path.name} lists no module")
    return modules, top


def unit_totals(modules, top, boxes=()):
    """Cells, area, flip-flops, macros and boxes of every kept module, summed over its instances."""
    instances = Counter()
    totals = {}

    def own(name):
        module = modules[name]
        box_cells = Counter({cell: n for cell, n in module["cells"].items() if cell in boxes})
        cells = sum(n for cell, n in module["cells"].items() if cell not in boxes)
        area = sum(value for cell, value in module["areas"].items() if cell not in boxes)
        flops = sum(n for cell, n in module["cells"].items() if REGISTER_CELL.match(cell))
        latches = sum(n for cell, n in module["cells"].items() if LATCH_CELL.match(cell))
        macros = Counter({cell: n for cell, n in module["cells"].items() if MACRO_CELL.match(cell)})
        return cells, area, flops, latches, macros, box_cells

    def whole(name):
        if name in totals:
            return totals[name]
        if name not in modules:
            raise ReportError(f"module {name} is instantiated but has no usage block")
        cells, area, flops, latches, macros, box_cells = own(name)
        for child, count in modules[name]["children"].items():
            child_cells, child_area, child_flops, child_latches, child_macros, child_boxes = whole(child)
            cells += count * child_cells
            area += count * child_area
            flops += count * child_flops
            latches += count * child_latches
            for macro, number in child_macros.items():
                macros[macro] += count * number
            for box, number in child_boxes.items():
                box_cells[box] += count * number
        totals[name] = (cells, area, flops, latches, macros, box_cells)
        return totals[name]

    def count(name, factor):
        instances[name] += factor
        for child, number in modules[name]["children"].items():
            count(child, factor * number)

    whole(top)
    count(top, 1)
    return totals, instances


# path blocks of report_checks
PATH_CELL = re.compile(r"^(" + NUMBER + r")\s+(" + NUMBER + r")\s+[\^v]\s+\d+\s+" + NUMBER + r"\s+" + NUMBER
                       + r"\s+(\S+) -> (\S+) \((\S+)\)")
PASSING_CELL = re.compile(r"^(BUF|INV|HB)")


def parse_paths(path, lines=None, start=0, end=None):
    lines = read_lines(path) if lines is None else lines
    paths = []
    current = None
    for number, line in enumerate(lines[start:end], start + 1):
        text = line.strip()
        if not text:
            continue
        endpoint = re.match(r"^Endpoint (\S+), slack (" + NUMBER + r")$", text)
        if endpoint:
            current = {"end": endpoint.group(1), "slack": float(endpoint.group(2)), "start": None,
                       "cells": [], "launch": None, "input_delay": 0.0, "arrival": None, "required": None}
            paths.append(current)
            continue
        startpoint = re.match(r"^Startpoint (\S+?),? ", text + " ")
        if startpoint and current is not None:
            current["start"] = startpoint.group(1).rstrip(",")
            continue
        if text.startswith("delay ") and "pins (cell) net" in text:
            continue
        if current is not None:
            cell = PATH_CELL.match(text)
            delay = re.match(r"^(" + NUMBER + r")\s+" + NUMBER + r"\s+input delay", text)
            arrival = re.match(r"^(" + NUMBER + r")\s+arrival at ", text)
            required = re.match(r"^(" + NUMBER + r")\s+required$", text)
            if cell:
                if current["launch"] is None and not current["cells"]:
                    current["launch"] = float(cell.group(1))
                else:
                    current["cells"].append(cell.group(5))
                continue
            if delay:
                current["input_delay"] = float(delay.group(1))
                continue
            if arrival:
                current["arrival"] = float(arrival.group(1))
                continue
            if required:
                current["required"] = float(required.group(1))
                continue
            if re.match(r"^" + NUMBER + r"\s", text):
                if re.search(r"\(port\)", text) and current["launch"] is None:
                    current["launch"] = 0.0
                continue
        if text in ("no path is found", "no path is named"):
            continue
        unparsed(path, number, line)
    for item in paths:
        if item["start"] is None:
            raise ReportError(f"{path.name}: the path to {item['end']} has no start point")
        item["start"] = re.sub(r"/(CLK|CK|QN?)$", "", item["start"])
        item["end"] = re.sub(r"/D$", "", item["end"])
        item["logic"] = sum(1 for cell in item["cells"] if not PASSING_CELL.match(cell))
    return paths


def parse_sections(path, header, opener):
    """Sections of a report that begins with a header line, each opened by a line that opener matches."""
    lines = read_lines(path)
    if not lines or not lines[0].startswith(header):
        raise ReportError(f"{path.name}: first line should begin with '{header}'")
    marks = [index for index, line in enumerate(lines) if opener.match(line)]
    sections = []
    for position, index in enumerate(marks):
        stop = marks[position + 1] if position + 1 < len(marks) else len(lines)
        sections.append((opener.match(lines[index]), lines, index + 1, stop))
    if marks and any(line.strip() for line in lines[1:marks[0]]):
        raise ReportError(f"{path.name}: text before the first section")
    return lines[0], sections


# worst path behind each input port and ahead of each output port
def parse_edges(path):
    _, sections = parse_sections(path, "edges of", re.compile(r"^port (\S+) (input|output)$"))
    edges = {}
    for match, lines, start, stop in sections:
        found = parse_paths(path, lines, start, stop)
        edges[match.group(1)] = {"direction": match.group(2), "path": found[0] if found else None}
    return edges


# paths into and out of the boxes, by box port
def parse_boundary(path):
    first, sections = parse_sections(path, "boxes:", re.compile(r"^box (\S+) pin (\S+) (input|output)$"))
    boxes = first.split(":", 1)[1].split()
    pins = {}
    for match, lines, start, stop in sections:
        try:
            split = lines.index("all", start, stop)
        except ValueError as error:
            raise ReportError(f"{path.name}: pin {match.group(2)} has no list of paths") from error
        if lines[start] != "worst":
            raise ReportError(f"{path.name}: pin {match.group(2)} has no worst path")
        worst = parse_paths(path, lines, start + 1, split)
        ends = []
        for number in range(split + 1, stop):
            text = lines[number].strip()
            if not text or text in ("no path is found", "no path is named"):
                continue
            end = re.match(r"^Endpoint (\S+), slack (" + NUMBER + r"), from (\S+)$", text)
            if not end:
                unparsed(path, number + 1, lines[number])
            ends.append((end.group(1), float(end.group(2)), end.group(3)))
        pins[match.group(2)] = {"box": match.group(1), "direction": match.group(3),
                                "worst": worst[0] if worst else None, "ends": ends}
    return boxes, pins


def parse_wall(path):
    lines = read_lines(path)
    match = re.match(r"^wall (\d+) s$", lines[0]) if lines else None
    if not match:
        raise ReportError(f"{path.name} does not give the wall time")
    return int(match.group(1))


def parse_ports(path):
    lines = read_lines(path)
    expected = ["untimed inputs:", "apb patterns:", "from other inputs"]
    for index, prefix in enumerate(expected):
        if index >= len(lines) or not lines[index].startswith(prefix):
            raise ReportError(f"{path.name}: line {index + 1} should begin with '{prefix}'")
    untimed = lines[0].split(":", 1)[1].split()
    patterns = lines[1].split(":", 1)[1].split()
    try:
        split = lines.index("from apb inputs")
    except ValueError as error:
        raise ReportError(f"{path.name} has no section of APB inputs") from error
    other = parse_paths(path, lines[:split], 3)
    apb = parse_paths(path, lines, split + 1)
    return untimed, patterns, other, apb


def parse_freeze(path):
    copies = {}
    current = None
    lines = read_lines(path)
    if not lines or not re.match(r"^freeze copies: \d+$", lines[0]):
        raise ReportError(f"{path.name}: first line should count the freeze copies")
    for number, line in enumerate(lines[1:], 2):
        text = line.strip()
        if not text:
            continue
        copy = re.match(r"^copy (\S+)$", text)
        if copy:
            current = copy.group(1)
            copies[current] = []
            continue
        endpoint = re.match(r"^Endpoint (\S+), slack (" + NUMBER + r"), from (\S+)$", text)
        if endpoint and current is not None:
            copies[current].append(float(endpoint.group(2)))
            continue
        if text in ("no path is found", "no path is named") and current is not None:
            continue
        unparsed(path, number, line)
    if int(lines[0].split(":")[1]) != len(copies):
        raise ReportError(f"{path.name}: the count of copies does not match the sections")
    return copies


def instance_of(register, split):
    """The path to the first instance, or for those in split down to the next instance."""
    parts = re.split(r"[./]", register)[:-1]
    instances = [index for index, part in enumerate(parts) if part.startswith("u_")]
    if not instances:
        return "(top)"
    end = instances[0]
    if parts[end] in split and len(instances) > 1:
        end = instances[1]
    return "/".join(parts[:end + 1])


def parse_removed(path, split):
    classes = Counter()
    by_instance = Counter()
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or fields[1] not in ("kept", "plain", "spare", "fixed", "dead"):
            unparsed(path, number, line)
        classes[fields[1]] += 1
        if fields[1] == "kept":
            by_instance[instance_of(fields[0], split)] += 1
    return classes, by_instance


def is_apb(port, patterns):
    name = re.sub(r"\[\d+\]$", "", port)
    return any(re.fullmatch(pattern.replace("*", ".*"), name) or re.fullmatch(pattern.replace("*", ".*"), port)
               for pattern in patterns)


def read_run(folder, top, split, freeze, boxes, edges=False):
    """Every report of one run, parsed, with the totals of the design."""
    run = {"folder": folder}
    run["estimate"], run["relaxed"] = parse_log(folder / "log.txt")
    run["results"] = parse_results(folder / "results.rpt")
    run["wall"] = parse_wall(folder / "wall.txt")
    run["modules"], found_top = parse_cells(folder / "cells.rpt")
    run["top"] = found_top or top
    run["totals"], run["instances"] = unit_totals(run["modules"], run["top"], boxes)
    run["worst"] = parse_paths(folder / "paths.rpt")
    run["untimed"], run["patterns"], run["other_ports"], run["apb_ports"] = parse_ports(folder / "ports.rpt")
    run["removed"], run["flops_by_instance"] = parse_removed(folder / "removed.txt", split)
    run["edges"] = parse_edges(folder / "edges.rpt") if edges else {}
    run["copies"] = parse_freeze(folder / "freeze.rpt") if freeze else None
    run["boxes"], run["box_pins"] = parse_boundary(folder / "boundary.rpt") if boxes else ([], {})
    if sorted(run["boxes"]) != sorted(boxes):
        raise ReportError(f"boundary.rpt covers the boxes {run['boxes']}, not {boxes}")
    return run


def check_run(run, failures):
    """Checks of one run on its own: totals against the run's, latches, the layout estimate."""
    results = run["results"]
    cells, _, flops, latches, _, box_cells = run["totals"][run["top"]]
    if flops != int(results["registers"]):
        failures.append(f"{run['top']}: flip-flops counted by module ({flops}) differ from the run's"
                        f" {results['registers']}")
    if cells + sum(box_cells.values()) != int(results["cells"]):
        failures.append(f"{run['top']}: cells counted by module ({cells}) and boxes ({sum(box_cells.values())})"
                        f" differ from the run's {results['cells']}")
    if latches:
        failures.append(f"{run['top']}: {latches} latches in the netlist")
    if sum(run["flops_by_instance"].values()) != int(results["registers"]):
        failures.append(f"{run['top']}: register bits kept ({sum(run['flops_by_instance'].values())}) differ from"
                        f" the run's {results['registers']} registers")
    if run["estimate"]["slack"] < 0:
        failures.append(f"{run['top']}: the clock is missed by {-run['estimate']['slack']:.0f} ps by the layout"
                        " estimate")
    if not run["worst"]:
        failures.append(f"{run['top']}: paths.rpt lists no path")


def unit_rows(run):
    """Instances, cells, area and flip-flops of every kept unit, and of the top's own logic."""
    modules, top, totals, instances = run["modules"], run["top"], run["totals"], run["instances"]
    by_unit = defaultdict(lambda: [0, 0, 0.0, 0])
    for name in modules:
        if name == top:
            continue
        unit_cells, unit_area, unit_flops = totals.get(name, (0, 0.0, 0))[:3]
        count = instances[name]
        entry = by_unit[base_module(name)]
        entry[0] += count
        entry[1] += count * unit_cells
        entry[2] += count * unit_area
        entry[3] += count * unit_flops
    own = modules[top]
    own_cells = sum(n for cell, n in own["cells"].items() if cell not in run["boxes"])
    own_area = sum(area for cell, area in own["areas"].items() if cell not in run["boxes"])
    own_flops = sum(n for cell, n in own["cells"].items() if REGISTER_CELL.match(cell))
    return by_unit, (own_cells, own_area, own_flops)


def box_port(pin):
    return re.sub(r"^.*/", "", pin)


def end_kind(name, boxes, reset):
    """What stands at the far end of a boundary path: a register, a macro, a box, the reset or another port."""
    if "/" not in name:
        return "reset" if re.sub(r"\[\d+\]$", "", name) == reset else "port"
    instance = name.rsplit("/", 1)[0]
    if any(instance == box or instance.endswith("/" + box) for box in boxes):
        return "box"
    return "register or macro"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--port-rule", choices=("apb-only", "list"), default="list",
                        help="apb-only fails every port-to-port path outside the APB interface")
    parser.add_argument("--freeze", action="store_true", help="the run reported the freeze copies")
    parser.add_argument("--worst", type=int, default=20)
    parser.add_argument("--split", nargs="*", default=[], help="instances whose flip-flops are listed by sub-instance")
    parser.add_argument("--boxes", nargs="*", default=[], help="units that the run kept as black boxes")
    parser.add_argument("--box-run", action="append", default=[], metavar="MODULE=FOLDER",
                        help="run of a boxed unit alone, whose figures take the place of the box")
    parser.add_argument("--reset", default="i_rst_n")
    parser.add_argument("--summary", type=Path, help="file for the summary (default summary.txt in the folder)")
    args = parser.parse_args()
    failures = []
    out = []

    box_folders = {}
    for item in args.box_run:
        module, _, folder = item.partition("=")
        if module not in args.boxes or not folder:
            print(f"synthesis report: FAILED, --box-run {item} names no box of --boxes")
            return 1
        box_folders[module] = Path(folder)

    try:
        run = read_run(args.folder, args.top, args.split, args.freeze, args.boxes)
        box_runs = {module: read_run(folder, module, [], False, [], edges=True)
                    for module, folder in box_folders.items()}
    except ReportError as error:
        print(f"synthesis report: FAILED, {error}")
        return 1

    top = run["top"]
    runs = [run] + list(box_runs.values())
    for item in runs:
        check_run(item, failures)
    joint = bool(box_runs)
    box_instances = {}
    for name, pin in run["box_pins"].items():
        box_instances[name.rsplit("/", 1)[0]] = pin["box"]

    # jobs
    out.append(f"design {top}" + (f", {len(runs)} jobs" if joint else "")
               + (f" with {' '.join(args.boxes)} as a box" if args.boxes else ""))
    out.append("")
    out.append(f"{'job':<40}{'wall s':>8}{'cpu s':>10}{'peak MB':>10}")
    for item in runs:
        name = item["top"] + (f" without {' '.join(item['boxes'])}" if item["boxes"] else "")
        out.append(f"{name:<40}{item['wall']:>8,}{float(item['results'].get('cpu', 'nan')):>10,.0f}"
                   f"{int(item['results'].get('memory', 0)):>10,}")

    # whole design, each box replaced by the run of its unit
    cells, area, flops, latches, macros, box_cells = run["totals"][top]
    macros = Counter(macros)
    for module, count in box_cells.items():
        if module not in box_runs:
            out.append(f"  {count} {module} counted as a box only")
            continue
        unit = box_runs[module]["totals"][module]
        cells += count * unit[0]
        area += count * unit[1]
        flops += count * unit[2]
        latches += count * unit[3]
        for macro, number in unit[4].items():
            macros[macro] += count * number
    missing = [module for module in args.boxes if box_cells.get(module, 0) == 0]
    if missing:
        failures.append(f"no instance of the box {' '.join(missing)} in the netlist")
    removed = Counter()
    for item in runs:
        removed.update(item["removed"])
    out.append("")
    out.append(f"  cells {cells:,}, area {area:,.1f} um2, flip-flops {flops:,}, latches {latches}")
    merged = removed["plain"] + removed["spare"] + removed["fixed"]
    out.append(f"  register bits removed as constant or equal: {merged:,}"
               f" (unread {removed['dead']:,})")

    # units
    by_unit, own = unit_rows(run)
    for module, count in box_cells.items():
        if module in box_runs:
            unit = box_runs[module]["totals"][module]
            by_unit[module] = [count, count * unit[0], count * unit[1], count * unit[2]]
    width = max([len(top) + 12] + [len(unit) + 1 for unit in by_unit])
    out.append("")
    out.append(f"{'unit':<{width}}{'instances':>10}{'cells':>12}{'area um2':>12}{'flip-flops':>12}")
    for unit, (count, unit_cells, unit_area, unit_flops) in sorted(by_unit.items()):
        out.append(f"{unit:<{width}}{count:>10}{unit_cells:>12,}{unit_area:>12,.1f}{unit_flops:>12,}")
    out.append(f"{top + ' (own logic)':<{width}}{1:>10}{own[0]:>12,}{own[1]:>12,.1f}{own[2]:>12,}")
    if by_unit:
        out.append("  units inside other units are counted in both rows")
    if joint:
        out.append("  " + ", ".join(f"{module} from its own job" for module in box_runs))

    # flip-flops by instance, from the record of every register bit
    flops_by_instance = Counter(run["flops_by_instance"])
    for instance, module in box_instances.items():
        if module in box_runs:
            flops_by_instance[instance] += sum(box_runs[module]["flops_by_instance"].values())
    out.append("")
    out.append("flip-flops by instance (register record):")
    for name, count in sorted(flops_by_instance.items()):
        out.append(f"  {name:<{max(len(key) for key in flops_by_instance) + 2}}{count:>10,}")

    # macros
    out.append("")
    out.append("macros: " + (", ".join(f"{count} {name}" for name, count in sorted(macros.items())) or "none"))

    # timing
    out.append("")
    for item in runs:
        label = f" ({item['top']} job)" if joint else ""
        out.append(f"worst setup slack, layout estimate{label}: {item['estimate']['slack']:.0f} ps")
        ideal = float(item["results"]["worst slack"])
        out.append(f"worst setup slack, ideal clocks and fan-out wires{label}: {ideal:.0f}"
                   f" ps (total negative {float(item['results'].get('total negative slack', 0)):.0f} ps)")
        for line in item["relaxed"]:
            out.append("  " + line.split("] ", 1)[-1])
    worst = []
    for item in runs:
        prefix = "" if item is run else next((instance + "/" for instance, module in box_instances.items()
                                             if module == item["top"]), item["top"] + "/")
        for path in item["worst"]:
            # a boxed unit's paths from or to its own ports count only joined with the top's, below
            ends = {re.sub(r"\[\d+\]$", "", path["start"]), re.sub(r"\[\d+\]$", "", path["end"])}
            if item is not run and ends & set(item["edges"]):
                continue
            worst.append((path["slack"], prefix + path["start"], prefix + path["end"]))
    worst.sort()
    out.append("")
    out.append(f"{len(worst[:args.worst])} worst paths (ideal clocks{', both jobs' if joint else ''}):")
    out.append(f"{'slack ps':>10}  start -> end")
    for slack, start, end in worst[:args.worst]:
        out.append(f"{slack:>10.0f}  {start} -> {end}")

    # port to port
    out.append("")
    out.append("paths from an input port to an output port:")
    out.append(f"  left out: {' '.join(run['untimed']) or 'none'} (the reset port, which gates the stream outputs by"
               " design)")
    port_paths = [(item, False) for item in run["other_ports"]] + [(item, True) for item in run["apb_ports"]]
    if not port_paths:
        out.append("  none")
    for item, from_apb in port_paths:
        allowed = from_apb and is_apb(item["end"], run["patterns"])
        verdict = "apb" if allowed else ("FAIL" if args.port_rule == "apb-only" else "listed")
        out.append(f"  {verdict:<7}{item['slack']:>8.0f}  {item['start']} -> {item['end']}")
        if verdict == "FAIL":
            failures.append(f"port-to-port path {item['start']} -> {item['end']}")
        if item["slack"] < 0:
            failures.append(f"port-to-port path {item['start']} -> {item['end']} misses by {-item['slack']:.0f} ps")

    # Inside a box every pin is a register, so a path through the unit from
    # one of its ports to another would go untimed.
    for module, item in box_runs.items():
        through = item["other_ports"] + item["apb_ports"]
        out.append(f"paths through {module} from an input to an output (its own job): {len(through) or 'none'}")
        for path in through:
            out.append(f"  FAIL {path['slack']:>8.0f}  {path['start']} -> {path['end']}")
            failures.append(f"{module} has a path from {path['start']} to {path['end']}, which its box does not time")

    # box boundaries
    if args.boxes:
        out.append("")
        out.append("box boundaries: worst path of each port on the side of the top, by the box model, and on the side"
                   " of the unit, by its own job; logic counts cells other than buffers and inverters")
        out.append(f"  {'port':<28}{'top slack':>10}{'logic':>6}{'ends':>8}{'unit slack':>11}{'logic':>6}"
                   f"{'joined':>8}  registered")
        for name, pin in sorted(run["box_pins"].items()):
            module = pin["box"]
            port = box_port(name)
            top_path = pin["worst"]
            kinds = Counter(end_kind(start if pin["direction"] == "input" else end, box_instances, args.reset)
                            for end, _, start in pin["ends"])
            if top_path is None:
                out.append(f"  {port:<28}{'no path':>10}")
                if port != args.reset:
                    failures.append(f"{module} port {port} has no timed path in the top")
                continue
            unit_path = None
            if module in box_runs:
                edge = box_runs[module]["edges"].get(port)
                if edge is None:
                    failures.append(f"the job of {module} reports no path of its port {port}")
                else:
                    unit_path = edge["path"]
            joined = None
            if unit_path is not None:
                if pin["direction"] == "input":
                    # the unit's path less its input delay, after the top's arrival at the pin
                    joined = unit_path["slack"] + unit_path["input_delay"] - top_path["arrival"]
                else:
                    # the top's path less the model's clock to output, after the unit's arrival at the port
                    joined = top_path["slack"] + top_path["launch"] - unit_path["arrival"]
            registered = top_path["logic"] == 0 and (unit_path is None or unit_path["logic"] == 0)
            odd = {kind: count for kind, count in kinds.items() if kind in ("port", "box")}
            out.append(f"  {port:<28}{top_path['slack']:>10.0f}{top_path['logic']:>6}{len(pin['ends']):>8,}"
                       + (f"{unit_path['slack']:>11.0f}{unit_path['logic']:>6}{joined:>8.0f}" if unit_path
                          else f"{'-':>11}{'-':>6}{'-':>8}")
                       + ("  reset port" if port == args.reset else f"  {'yes' if registered else 'no'}"
                          + (f", other end {top_path['start'] if pin['direction'] == 'input' else top_path['end']}"
                             if not registered else "")))
            if odd:
                failures.append(f"{module} port {port} meets {', '.join(f'{n} {kind}' for kind, n in odd.items())}"
                                " paths in the top")
            if top_path["slack"] < 0:
                failures.append(f"{module} port {port} misses by {-top_path['slack']:.0f} ps in the top")
            if joined is not None and joined < 0:
                failures.append(f"{module} port {port} misses by {-joined:.0f} ps across the boundary")
            if module in box_runs and unit_path is None and port != args.reset:
                failures.append(f"the job of {module} times no path of its port {port}")

    # freeze distribution
    copies = run["copies"]
    if copies is not None:
        out.append("")
        out.append("freeze copies (fan-out in timed endpoints, registers or ports, and the worst slack of their paths,"
                   " ideal clocks):")
        if not copies:
            failures.append("no freeze copy was found")
        for name, slacks in sorted(copies.items()):
            if not slacks:
                failures.append(f"freeze copy {name} reaches no endpoint")
                out.append(f"  {name}: no endpoint")
                continue
            out.append(f"  {name}: {len(slacks):,} endpoints, worst slack {min(slacks):.0f} ps")
            if min(slacks) < 0:
                failures.append(f"freeze copy {name} misses by {-min(slacks):.0f} ps")

    out.append("")
    if failures:
        out.extend(f"FAIL: {failure}" for failure in failures)
        out.append("synthesis report: FAILED")
    else:
        out.append("synthesis report: passed")
    text = "\n".join(out)
    print(text)
    (args.summary or args.folder / "summary.txt").write_text(text + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
