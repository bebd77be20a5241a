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


def unit_totals(modules, top):
    """Cells, area, flip-flops and macros of every kept module, summed over its instances."""
    instances = Counter()
    totals = {}

    def own(name):
        module = modules[name]
        flops = sum(n for cell, n in module["cells"].items() if REGISTER_CELL.match(cell))
        latches = sum(n for cell, n in module["cells"].items() if LATCH_CELL.match(cell))
        macros = Counter({cell: n for cell, n in module["cells"].items() if MACRO_CELL.match(cell)})
        return sum(module["cells"].values()), sum(module["areas"].values()), flops, latches, macros

    def whole(name):
        if name in totals:
            return totals[name]
        if name not in modules:
            raise ReportError(f"module {name} is instantiated but has no usage block")
        cells, area, flops, latches, macros = own(name)
        for child, count in modules[name]["children"].items():
            child_cells, child_area, child_flops, child_latches, child_macros = whole(child)
            cells += count * child_cells
            area += count * child_area
            flops += count * child_flops
            latches += count * child_latches
            for macro, number in child_macros.items():
                macros[macro] += count * number
        totals[name] = (cells, area, flops, latches, macros)
        return totals[name]

    def count(name, factor):
        instances[name] += factor
        for child, number in modules[name]["children"].items():
            count(child, factor * number)

    whole(top)
    count(top, 1)
    return totals, instances


# path blocks of report_checks
def parse_paths(path, lines=None, start=0):
    lines = read_lines(path) if lines is None else lines
    paths = []
    current = None
    for number, line in enumerate(lines[start:], start + 1):
        text = line.strip()
        if not text:
            continue
        endpoint = re.match(r"^Endpoint (\S+), slack (" + NUMBER + r")$", text)
        if endpoint:
            current = {"end": endpoint.group(1), "slack": float(endpoint.group(2)), "start": None}
            paths.append(current)
            continue
        startpoint = re.match(r"^Startpoint (\S+?),? ", text + " ")
        if startpoint and current is not None:
            current["start"] = startpoint.group(1).rstrip(",")
            continue
        if text.startswith("delay ") and "pins (cell) net" in text:
            continue
        if re.match(r"^" + NUMBER + r"\s", text) and current is not None:
            continue
        if text in ("no path is found", "no path is named"):
            continue
        unparsed(path, number, line)
    for item in paths:
        if item["start"] is None:
            raise ReportError(f"{path.name}: the path to {item['end']} has no start point")
        item["start"] = re.sub(r"/(CLK|CK|QN?)$", "", item["start"])
        item["end"] = re.sub(r"/D$", "", item["end"])
    return paths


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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--port-rule", choices=("apb-only", "list"), default="list",
                        help="apb-only fails every port-to-port path outside the APB interface")
    parser.add_argument("--freeze", action="store_true", help="the run reported the freeze copies")
    parser.add_argument("--worst", type=int, default=20)
    parser.add_argument("--split", nargs="*", default=[], help="instances whose flip-flops are listed by sub-instance")
    args = parser.parse_args()
    folder = args.folder
    failures = []
    out = []

    try:
        estimate, relaxed = parse_log(folder / "log.txt")
        results = parse_results(folder / "results.rpt")
        modules, top = parse_cells(folder / "cells.rpt")
        top = top or args.top
        totals, instances = unit_totals(modules, top)
        worst = parse_paths(folder / "paths.rpt")
        untimed, patterns, other_ports, apb_ports = parse_ports(folder / "ports.rpt")
        removed, flops_by_instance = parse_removed(folder / "removed.txt", args.split)
        copies = parse_freeze(folder / "freeze.rpt") if args.freeze else None
    except ReportError as error:
        print(f"synthesis report: FAILED, {error}")
        return 1

    # whole design
    cells, area, flops, latches, macros = totals[top]
    out.append(f"design {top}")
    out.append(f"  cells {cells:,}, area {area:,.1f} um2, flip-flops {flops:,}, latches {latches}")
    out.append(f"  register bits removed as constant or equal: {removed['plain'] + removed['spare'] + removed['fixed']:,}"
               f" (unread {removed['dead']:,})")
    if flops != int(results["registers"]):
        failures.append(f"flip-flops counted by module ({flops}) differ from the run's {results['registers']}")
    if cells != int(results["cells"]):
        failures.append(f"cells counted by module ({cells}) differ from the run's {results['cells']}")
    if latches:
        failures.append(f"{latches} latches in the netlist")

    # units
    by_unit = defaultdict(lambda: [0, 0, 0.0, 0])
    for name in modules:
        if name == top:
            continue
        unit = base_module(name)
        unit_cells, unit_area, unit_flops, _, _ = totals.get(name, (0, 0.0, 0, 0, Counter()))
        count = instances[name]
        entry = by_unit[unit]
        entry[0] += count
        entry[1] += count * unit_cells
        entry[2] += count * unit_area
        entry[3] += count * unit_flops
    top_own = modules[top]
    own_cells = sum(top_own["cells"].values())
    own_area = sum(top_own["areas"].values())
    own_flops = sum(n for cell, n in top_own["cells"].items() if REGISTER_CELL.match(cell))
    width = max([len(top) + 12] + [len(unit) + 1 for unit in by_unit])
    out.append("")
    out.append(f"{'unit':<{width}}{'instances':>10}{'cells':>12}{'area um2':>12}{'flip-flops':>12}")
    for unit, (count, unit_cells, unit_area, unit_flops) in sorted(by_unit.items()):
        out.append(f"{unit:<{width}}{count:>10}{unit_cells:>12,}{unit_area:>12,.1f}{unit_flops:>12,}")
    out.append(f"{top + ' (own logic)':<{width}}{1:>10}{own_cells:>12,}{own_area:>12,.1f}{own_flops:>12,}")
    if by_unit:
        out.append("  units inside other units are counted in both rows")

    # flip-flops by instance, from the record of every register bit
    out.append("")
    out.append("flip-flops by instance (register record):")
    for name, count in sorted(flops_by_instance.items()):
        out.append(f"  {name:<{max(len(key) for key in flops_by_instance) + 2}}{count:>10,}")
    if sum(flops_by_instance.values()) != int(results["registers"]):
        failures.append(f"register bits kept ({sum(flops_by_instance.values())}) differ from the run's"
                        f" {results['registers']} registers")

    # macros
    out.append("")
    out.append("macros: " + (", ".join(f"{count} {name}" for name, count in sorted(macros.items())) or "none"))

    # timing
    out.append("")
    out.append(f"worst setup slack, layout estimate: {estimate['slack']:.0f} ps")
    out.append(f"worst setup slack, ideal clocks and fan-out wires: {float(results['worst slack']):.0f} ps"
               f" (total negative {float(results.get('total negative slack', 0)):.0f} ps)")
    if estimate["slack"] < 0:
        failures.append(f"the clock is missed by {-estimate['slack']:.0f} ps by the layout estimate")
    for line in relaxed:
        out.append("  " + line.split("] ", 1)[-1])
    if not worst:
        failures.append("paths.rpt lists no path")
    out.append("")
    out.append(f"{len(worst[:args.worst])} worst paths (ideal clocks):")
    out.append(f"{'slack ps':>10}  start -> end")
    for item in worst[:args.worst]:
        out.append(f"{item['slack']:>10.0f}  {item['start']} -> {item['end']}")

    # port to port
    out.append("")
    out.append("paths from an input port to an output port:")
    out.append(f"  left out: {' '.join(untimed) or 'none'} (the reset port, which gates the stream outputs by design)")
    port_paths = [(item, False) for item in other_ports] + [(item, True) for item in apb_ports]
    if not port_paths:
        out.append("  none")
    for item, from_apb in port_paths:
        allowed = from_apb and is_apb(item["end"], patterns)
        verdict = "apb" if allowed else ("FAIL" if args.port_rule == "apb-only" else "listed")
        out.append(f"  {verdict:<7}{item['slack']:>8.0f}  {item['start']} -> {item['end']}")
        if verdict == "FAIL":
            failures.append(f"port-to-port path {item['start']} -> {item['end']}")
        if item["slack"] < 0:
            failures.append(f"port-to-port path {item['start']} -> {item['end']} misses by {-item['slack']:.0f} ps")

    # freeze distribution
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
    (folder / "summary.txt").write_text(text + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
