#!/usr/bin/env python3
"""Figures and checks of a gatesyn run of tools/synth.tcl, or of the 8-chain build's two jobs."""

import argparse
import fnmatch
import re
import sys
from collections import Counter
from pathlib import Path

NUM = r"-?\d+(?:\.\d+)?"
FLOP, LATCH, MACRO, PASSING = (re.compile(text) for text in ("DFF|ASYNC_DFF|SDF", "DHL|DLL", "fake", "BUF|INV|HB"))
RESULTS = {"cells": r"cells (\d+)$", "registers": r"registers (\d+)$", "area": rf"area ({NUM})$",
           "worst slack": rf"worst slack ({NUM}|none)$", "total negative slack": rf"total negative slack ({NUM})$",
           "cpu": rf"cpu ({NUM}) s$", "peak memory": r"peak memory (\d+) MB$"}
FATES = ("kept", "plain", "spare", "fixed", "dead")
ENDPOINT = re.compile(rf"Endpoint (\S+), slack ({NUM})$")
END_LINE = re.compile(rf"Endpoint (\S+), slack ({NUM}), from (\S+)$")
NO_PATH = re.compile(r"no path is (found|named)$")
STEP = rf"({NUM})\s+{NUM}\s+[\^v]\s+\d+\s+{NUM}\s+{NUM}\s+"
PATH_LINES = {"start": r"Startpoint (\S+?),? ", "input": rf"({NUM})\s+{NUM}\s+input delay and latency$",
              "port": STEP + r"\S+ \(port\) \S+$", "cell": STEP + r"\S+ -> \S+ \((\S+)\) \S+$",
              "arrival": rf"({NUM})\s+arrival at \S+ \(\S+\)$", "required": rf"{NUM}\s+required$",
              "slack": rf"{NUM}\s+slack \((met|violated)\)$",
              "header": r"delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$"}


class Failed(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Failed(f"missing report {path}")
    return path.read_text().splitlines()


def unparsed(path, number, line):
    raise Failed(f"unparsed line {number} of {path}: {line.strip()}")


def bus(name):
    return re.sub(r"\[\d+\]$", "", name)


def unit_of(module):
    return re.split(r"__|\$", module)[0]


def first_match(patterns, text):
    return next(((key, match) for key, pattern in patterns.items() if (match := re.match(pattern, text))),
                (None, None))


def read_log(path):
    log = {"slack": None, "period": None, "relaxed": [], "latest": "not named in the log"}
    errors, constraints = [], []
    for line in read(path):
        errors += [line] if line.startswith("ERROR") else []
        constraints += [line] if re.search(r"\[SDC-\d+\]", line) else []
        log["relaxed"] += [line.split("] ", 1)[-1]] if "[FLOW-042]" in line else []
        if match := re.search(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)(?: in module (\S+))?;", line):
            where = f" in {match[3]}" if match[3] else ""
            log["latest"] = f"{re.sub(r'/QN?$', '', match[1])} -> {re.sub(r'/D$', '', match[2])}{where}"
        if "[FLOW-040]" in line:
            match = re.search(rf"\] \d+ cells, \d+ of them registers, area {NUM}; the clock of ({NUM}) ps is"
                              rf" (met with|missed by) ({NUM}) ps", line)
            if not match:
                raise Failed(f"unparsed estimate in {path}: {line}")
            log["period"] = float(match[1])
            log["slack"] = float(match[3]) * (1 if match[2] == "met with" else -1)
    if errors:
        raise Failed("synthesis errors:\n" + "\n".join(errors))
    if constraints:
        raise Failed("the constraints were not read as written:\n" + "\n".join(constraints))
    if log["slack"] is None:
        raise Failed(f"{path} has no layout estimate (FLOW-040), so synthesis did not finish")
    return log


def read_results(path):
    results = {}
    for number, line in enumerate(read(path), 1):
        if line.strip() and not line.startswith(("# generated-by:", "slacks are by ideal clocks")):
            key, match = first_match(RESULTS, line)
            if key is None:
                unparsed(path, number, line)
            results[key] = match[1]
    if any(key not in results for key in RESULTS):
        raise Failed(f"{path} gives no {', '.join(key for key in RESULTS if key not in results)}")
    if results["worst slack"] == "none":
        raise Failed("no path was timed, so the clock did not reach the design")
    return {key: float(value) for key, value in results.items()}


def read_usage(path):
    modules, module, top = {}, None, None
    for number, line in enumerate(read(path), 1):
        text = line.strip()
        if not text or text.startswith("of which used for sequential elements"):
            continue
        if match := re.fullmatch(r"=== \\?(.+) ===", text):
            module = None if match[1] == "design hierarchy" else {"cells": Counter(), "areas": Counter(),
                                                                  "children": Counter()}
            if module is not None:
                modules[match[1]] = module
        elif match := re.fullmatch(rf"Chip area for top module '\\?(.+)': {NUM}", text):
            top = match[1]
        elif module is None:
            if not re.fullmatch(rf"\d+\s+({NUM}|-)\s+\S+", text):
                unparsed(path, number, line)
        elif re.fullmatch(rf"\d+\s+({NUM}|-)\s+(ports|port bits|cells|submodules)|Chip area for module .*", text):
            continue
        elif match := re.fullmatch(r"(\d+)\s+-\s+\\?(\S+)", text):
            module["children"][match[2]] += int(match[1])
        elif match := re.fullmatch(rf"(\d+)\s+({NUM})\s+\\?(\S+)", text):
            module["cells"][match[3]] += int(match[1])
            module["areas"][match[3]] += float(match[2])
        else:
            unparsed(path, number, line)
    if not modules:
        raise Failed(f"{path} lists no module")
    return modules, top


def own_totals(module, boxes):
    total = Counter()
    for cell, count in module["cells"].items():
        if cell in boxes:
            total["box " + cell] += count
            continue
        total.update({"cells": count, "area": module["areas"][cell], "flops": count * bool(FLOP.match(cell)),
                      "latches": count * bool(LATCH.match(cell))})
        total["macro " + cell] += count if MACRO.match(cell) else 0
    return +total


def sum_modules(modules, top, boxes):
    totals, instances = {}, Counter()

    def whole(name, factor):
        if name not in modules:
            raise Failed(f"module {name} has no block in cells.rpt")
        total = own_totals(modules[name], boxes)
        for child, count in modules[name]["children"].items():
            instances[child] += factor * count
            for key, value in whole(child, factor * count).items():
                total[key] += count * value
        totals[name] = total
        return total

    whole(top, 1)
    return totals, instances


def read_paths(path, lines, first=0, last=None):
    paths = []
    for number, line in enumerate(lines[first:last], first + 1):
        text = line.strip()
        if not text or NO_PATH.match(text):
            continue
        if match := ENDPOINT.match(text):
            paths.append({"end": re.sub(r"/D$", "", match[1]), "slack": float(match[2]), "start": None,
                          "launch": None, "input_delay": 0.0, "arrival": None, "logic": 0})
            continue
        kind, match = first_match(PATH_LINES, text)
        if kind is None or not paths:
            unparsed(path, number, line)
        item = paths[-1]
        if kind == "start":
            item["start"] = re.sub(r"/(CLK|CK|QN?)$", "", match[1])
        elif kind in ("input", "arrival"):
            item["input_delay" if kind == "input" else "arrival"] = float(match[1])
        elif kind in ("port", "cell") and item["launch"] is None:
            item["launch"] = 0.0 if kind == "port" else float(match[1])
        elif kind == "cell":
            item["logic"] += not PASSING.match(match[2])
    if any(item["start"] is None or item["arrival"] is None for item in paths):
        raise Failed(f"{path}: a path has no start point or no arrival")
    return paths


def sections(path, lines, header, opener):
    if not lines or not lines[0].startswith(header):
        raise Failed(f"{path}: the first line should begin with '{header}'")
    marks = [index for index, line in enumerate(lines) if re.fullmatch(opener, line)] + [len(lines)]
    if any(line.strip() for line in lines[1:marks[0]]):
        raise Failed(f"{path}: text before the first section")
    return [(re.fullmatch(opener, lines[start]), start + 1, stop) for start, stop in zip(marks, marks[1:])]


def read_ends(path, lines, first, last):
    ends = []
    for number in range(first, last):
        if (text := lines[number].strip()) and not NO_PATH.match(text):
            if not (match := END_LINE.match(text)):
                unparsed(path, number + 1, lines[number])
            ends.append((match[1], float(match[2]), match[3]))
    return ends


def read_ports(path):
    lines = read(path)
    for index, prefix in enumerate(["untimed inputs:", "apb patterns:", "from other inputs"]):
        if index >= len(lines) or not lines[index].startswith(prefix):
            raise Failed(f"{path}: line {index + 1} should begin with '{prefix}'")
    if "from apb inputs" not in lines:
        raise Failed(f"{path} has no section of APB inputs")
    split = lines.index("from apb inputs")
    return {"untimed": lines[0].split(":", 1)[1].split(), "patterns": lines[1].split(":", 1)[1].split(),
            "paths": [(item, False) for item in read_paths(path, lines, 3, split)]
            + [(item, True) for item in read_paths(path, lines, split + 1)]}


def read_freeze(path):
    lines = read(path)
    found = sections(path, lines, "freeze copies:", r"copy (\S+)")
    if not re.fullmatch(r"freeze copies: \d+", lines[0]) or int(lines[0].split(":")[1]) != len(found):
        raise Failed(f"{path}: the count of copies does not match its sections")
    return {match[1]: [slack for _, slack, _ in read_ends(path, lines, first, last)] for match, first, last in found}


def read_edges(path):
    lines = read(path)
    found = sections(path, lines, "edges of", r"port (\S+) (input|output)")
    return {match[1]: (read_paths(path, lines, first, last) or [None])[0] for match, first, last in found}


def read_boundary(path, boxes):
    lines = read(path)
    found = sections(path, lines, "boxes:", r"box (\S+) pin (\S+) (input|output)")
    if sorted(lines[0].split(":", 1)[1].split()) != sorted(boxes):
        raise Failed(f"{path} covers the boxes {lines[0].split(':', 1)[1].strip()}, not {' '.join(boxes)}")
    pins = {}
    for match, first, last in found:
        if lines[first:first + 1] != ["worst"] or "all" not in lines[first:last]:
            raise Failed(f"{path}: pin {match[2]} lacks its worst path or its list of paths")
        split = lines.index("all", first, last)
        pins[match[2]] = {"box": match[1], "direction": match[3],
                          "worst": (read_paths(path, lines, first + 1, split) or [None])[0],
                          "ends": read_ends(path, lines, split + 1, last)}
    return pins


def read_record(path):
    kept = 0
    for number, line in enumerate(read(path), 1):
        if line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or fields[1] not in FATES:
            unparsed(path, number, line)
        kept += fields[1] == "kept"
    return kept


def read_run(folder, top, freeze=False, boxes=(), edges=False):
    wall = read(folder / "wall.txt")
    if not wall or not re.fullmatch(r"wall \d+ s", wall[0]):
        raise Failed(f"{folder / 'wall.txt'} does not give the wall time")
    modules, found = read_usage(folder / "cells.rpt")
    top = found or (next(iter(modules)) if len(modules) == 1 else top)
    run = {"top": top, "boxes": list(boxes), "wall": int(wall[0].split()[1]), "modules": modules,
           "log": read_log(folder / "log.txt"), "results": read_results(folder / "results.rpt"),
           "worst": read_paths(folder / "paths.rpt", read(folder / "paths.rpt")),
           "ports": read_ports(folder / "ports.rpt"), "kept": read_record(folder / "removed.txt"),
           "edges": read_edges(folder / "edges.rpt") if edges else {},
           "copies": read_freeze(folder / "freeze.rpt") if freeze else None,
           "pins": read_boundary(folder / "boundary.rpt", boxes) if boxes else {}}
    run["totals"], run["instances"] = sum_modules(modules, top, boxes)
    return run


def check_run(run, period, failures):
    name, results, total = run["top"], run["results"], run["totals"][run["top"]]
    # the estimate names the period of the constraints, not the share that synthesis aims at
    if run["log"]["period"] != period:
        failures.append(f"{name}: the layout estimate times a clock of {run['log']['period']:g} ps, not the"
                        f" constraints' {period:g} ps")
    boxed = sum(value for key, value in total.items() if key.startswith("box "))
    if not total["flops"] == run["kept"] == results["registers"]:
        failures.append(f"{name}: flip-flops by module ({total['flops']}) and kept register bits ({run['kept']})"
                        f" should both equal the run's {results['registers']:.0f} registers")
    if total["cells"] + boxed != results["cells"]:
        failures.append(f"{name}: cells by module ({total['cells']}) and boxes ({boxed}) differ from the run's"
                        f" {results['cells']:.0f}")
    if total["latches"]:
        failures.append(f"{name}: {total['latches']} latches in the netlist")
    if run["log"]["slack"] < 0:
        failures.append(f"{name}: the clock is missed by {-run['log']['slack']:.0f} ps by the layout estimate")
    if not run["worst"]:
        failures.append(f"{name}: paths.rpt lists no path")


def far_kind(name, box_instances, reset):
    if "/" not in name:
        return "reset" if bus(name) == reset else "port"
    return "box" if name.rsplit("/", 1)[0] in box_instances else "register"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--port-rule", choices=("apb-only", "list"), default="list",
                        help="apb-only fails every port-to-port path outside the APB interface")
    parser.add_argument("--freeze", action="store_true", help="the run reported the freeze copies")
    parser.add_argument("--boxes", nargs="*", default=[], help="units that the run kept as black boxes")
    parser.add_argument("--box-run", action="append", default=[], metavar="MODULE=FOLDER",
                        help="run of a boxed unit alone, whose figures take the place of the box")
    parser.add_argument("--reset", default="i_rst_n")
    parser.add_argument("--period", type=float, required=True, help="clock period of the constraints in ps")
    parser.add_argument("--units", nargs="*", default=[], help="kept units, each of which must have an instance")
    parser.add_argument("--summary", type=Path, help="summary file (default summary.txt in the folder)")
    args = parser.parse_args()

    box_folders = dict(item.partition("=")[::2] for item in args.box_run)
    if any(module not in args.boxes or not folder for module, folder in box_folders.items()):
        print("synthesis report: FAILED, a --box-run names no box of --boxes")
        return 1
    try:
        run = read_run(args.folder, args.top, args.freeze, args.boxes)
        box_runs = {module: read_run(Path(folder), module, edges=True) for module, folder in box_folders.items()}
    except Failed as error:
        print(f"synthesis report: FAILED, {error}")
        return 1

    failures, out = [], []
    top, runs = run["top"], [run] + list(box_runs.values())
    for item in runs:
        check_run(item, args.period, failures)
    box_instances = {name.rsplit("/", 1)[0]: pin["box"] for name, pin in run["pins"].items()}

    # a boxed unit and the units inside it are found in its own job
    found = {top} | {unit_of(name) for item in runs for name in item["instances"]}
    found |= {module for module in args.boxes if run["totals"][top]["box " + module]} | set(box_runs)
    failures += [f"the kept unit {unit} has no instance in cells.rpt" for unit in args.units if unit not in found]

    # jobs
    out.append(f"design {top}" + (f" with {' '.join(args.boxes)} as a box" if args.boxes else ""))
    out.append(f"{'job':<40}{'wall s':>8}{'cpu s':>10}{'peak MB':>10}")
    for item in runs:
        name = item["top"] + (f" without {' '.join(item['boxes'])}" if item["boxes"] else "")
        out.append(f"{name:<40}{item['wall']:>8,}{item['results']['cpu']:>10,.0f}"
                   f"{item['results']['peak memory']:>10,.0f}")

    # whole design, each box replaced by its own job
    total = Counter(run["totals"][top])
    for module in args.boxes:
        count = total.pop("box " + module, 0)
        if count == 0:
            failures.append(f"no instance of the box {module} in the netlist")
        elif module in box_runs:
            total.update({key: count * value for key, value in box_runs[module]["totals"][module].items()})
        else:
            out.append(f"  {count} {module} counted as a box only")
    macros = ", ".join(f"{value} {key[6:]}" for key, value in sorted(total.items()) if key.startswith("macro "))
    out.append("")
    out.append(f"cells {total['cells']:,}, area {total['area']:,.1f} um2, flip-flops {total['flops']:,},"
               f" latches {total['latches']}, macros {macros or 'none'}")

    # units, each with the units inside it
    rows = Counter()
    for name, count in run["instances"].items():
        unit = unit_of(name)
        rows.update({(unit, "instances"): count, **{(unit, key): count * run["totals"][name][key]
                                                    for key in ("cells", "area", "flops")}})
    for module, item in box_runs.items():
        count = run["totals"][top]["box " + module]
        rows.update({(module, "instances"): count, **{(module, key): count * item["totals"][module][key]
                                                      for key in ("cells", "area", "flops")}})
    rows.update({(f"{top} (own logic)", key): value for key, value in own_totals(run["modules"][top], args.boxes)
                 .items() if key in ("cells", "area", "flops")})
    rows[f"{top} (own logic)", "instances"] = 1
    units = sorted({unit for unit, _ in rows}, key=lambda unit: (unit.startswith(top + " "), unit))
    width = max(len(unit) + 1 for unit in units)
    out.append("")
    out.append(f"{'unit':<{width}}{'instances':>10}{'cells':>12}{'area um2':>12}{'flip-flops':>12}")
    out.extend(f"{unit:<{width}}{rows[unit, 'instances']:>10}{rows[unit, 'cells']:>12,}{rows[unit, 'area']:>12,.1f}"
               f"{rows[unit, 'flops']:>12,}" for unit in units)

    # timing, where a boxed unit's paths from or to its own ports count only joined with the top's
    out.append("")
    worst = []
    for item in runs:
        label = f" ({item['top']} job)" if box_runs else ""
        out.append(f"worst setup slack, layout estimate{label}: {item['log']['slack']:.0f} ps,"
                   f" latest path {item['log']['latest']}")
        out.append(f"worst setup slack, ideal clocks{label}: {item['results']['worst slack']:.0f} ps"
                   f" (total negative {item['results']['total negative slack']:.0f} ps)")
        out.extend("  " + line for line in item["log"]["relaxed"])
        prefix = "" if item is run else next((name + "/" for name, module in box_instances.items()
                                             if module == item["top"]), item["top"] + "/")
        worst += [(path["slack"], path["logic"], prefix + path["start"], prefix + path["end"]) for path in item["worst"]
                  if item is run or not {bus(path["start"]), bus(path["end"])} & set(item["edges"])]
    out.append("")
    out.append(f"{'slack ps':>10}{'logic':>7}  start -> end, ideal clocks")
    out.extend(f"{slack:>10.0f}{logic:>7}  {start} -> {end}" for slack, logic, start, end in sorted(worst)[:20])

    # port to port, without the reset, which gates the stream outputs by design
    ports = run["ports"]
    out.append("")
    out.append(f"paths from an input port to an output port, {' '.join(ports['untimed']) or 'none'} left out:")
    out.extend(["  none"] if not ports["paths"] else [])
    for path, from_apb in ports["paths"]:
        allowed = from_apb and any(fnmatch.fnmatchcase(bus(path["end"]), pattern) for pattern in ports["patterns"])
        verdict = "apb" if allowed else ("FAIL" if args.port_rule == "apb-only" else "listed")
        out.append(f"  {verdict:<7}{path['slack']:>8.0f}  {path['start']} -> {path['end']}")
        failures += [f"port-to-port path {path['start']} -> {path['end']}"] if verdict == "FAIL" else []
        if path["slack"] < 0:
            failures.append(f"port-to-port path {path['start']} -> {path['end']} misses by {-path['slack']:.0f} ps")

    # A box times every pin as a register, so a path through its unit from port to port would go untimed.
    for module, item in box_runs.items():
        failures += [f"{module} has a path from {path['start']} to {path['end']}, which its box does not time"
                     for path, _ in item["ports"]["paths"]]

    # box pins, joined end to end with the unit's own paths
    if run["pins"]:
        out.append("")
        out.append(f"  {'box pin':<24}{'top slack':>10}{'logic':>6}{'ends':>8}{'unit slack':>11}{'logic':>6}"
                   f"{'joined':>8}  other end")
    for name, pin in sorted(run["pins"].items()):
        module, port, top_path, inward = pin["box"], name.rsplit("/", 1)[-1], pin["worst"], pin["direction"] == "input"
        odd = Counter(kind for end, _, start in pin["ends"]
                      if (kind := far_kind(start if inward else end, box_instances, args.reset)) in ("port", "box"))
        if odd:
            failures.append(f"{module} pin {port} meets {', '.join(f'{n} {kind}' for kind, n in odd.items())} paths")
        if top_path is None:
            out.append(f"  {port:<24}{'no path':>10}")
            failures += [f"{module} pin {port} has no timed path in the top"] if port != args.reset else []
            continue
        unit_path = box_runs[module]["edges"].get(port) if module in box_runs else None
        if module in box_runs and unit_path is None and port != args.reset:
            failures.append(f"the job of {module} times no path of its port {port}")
        joined = None
        if unit_path is not None:
            joined = (unit_path["slack"] + unit_path["input_delay"] - top_path["arrival"] if inward
                      else top_path["slack"] + top_path["launch"] - unit_path["arrival"])
        unit = f"{unit_path['slack']:>11.0f}{unit_path['logic']:>6}{joined:>8.0f}" if unit_path else f"{'-':>25}"
        out.append(f"  {port:<24}{top_path['slack']:>10.0f}{top_path['logic']:>6}{len(pin['ends']):>8,}{unit}"
                   f"  {top_path['start'] if inward else top_path['end']}")
        if top_path["slack"] < 0:
            failures.append(f"{module} pin {port} misses by {-top_path['slack']:.0f} ps in the top")
        if joined is not None and joined < 0:
            failures.append(f"{module} pin {port} misses by {-joined:.0f} ps across the boundary")

    # freeze copies
    if run["copies"] is not None:
        out.append("")
        out.append("freeze copies, timed endpoints and worst slack (ideal clocks):")
        failures += ["no freeze copy was found"] if not run["copies"] else []
    for name, slacks in sorted((run["copies"] or {}).items()):
        out.append(f"  {name}: {len(slacks):,} endpoints" + (f", worst slack {min(slacks):.0f} ps" if slacks else ""))
        if not slacks or min(slacks) < 0:
            failures.append(f"freeze copy {name} " + (f"misses by {-min(slacks):.0f} ps" if slacks
                                                      else "reaches no endpoint"))

    out.append("")
    out.extend(f"FAIL: {failure}" for failure in failures)
    out.append(f"synthesis report: {'FAILED' if failures else 'passed'}")
    print("\n".join(out))
    (args.summary or args.folder / "summary.txt").write_text("\n".join(out) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
