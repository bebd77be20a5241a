#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CONSTRAINT_CHECKS = ("unconstrained_endpoints", "inputs_without_delay", "outputs_without_delay", "unclocked_pins")


def parse_signoff(path):
    slacks = {}
    figures = {"periods": {}, "constraints": {}}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 6 and words[0] in ("setup", "hold") and words[2] == "worst" and words[4] == "total":
            slacks[(words[0], words[1])] = (float(words[3]), float(words[5]))
        elif len(words) == 4 and words[0] == "clock" and words[2] == "period":
            figures["periods"][words[1]] = float(words[3])
        elif len(words) == 3 and words[0] == "constraints" and words[1] in CONSTRAINT_CHECKS and words[2].isdigit():
            figures["constraints"][words[1]] = int(words[2])
        elif len(words) == 5 and words[:2] == ["nets", "routed"] and words[3] == "unrouted":
            figures["routed"] = int(words[2])
            figures["unrouted"] = int(words[4])
        elif len(words) == 7 and words[0] == "cells" and words[2] == "area" and words[4] == "die":
            figures["cells"] = int(words[1])
            figures["area"] = float(words[3])
            figures["die"] = (float(words[5]), float(words[6]))
        elif line.strip():
            raise ValueError(f"{path}: unparsed line: {line}")
    return slacks, figures


def count_drc(path):
    # the router writes one "violation type" header per marker
    text = path.read_text()
    markers = len(re.findall(r"^\s*violation type:", text, re.M))
    if markers == 0 and text.strip():
        raise ValueError(f"{path}: no marker found in a report that is not empty")
    return markers


def elapsed_seconds(log_dir):
    total = 0.0
    pattern = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec")
    for log in sorted(log_dir.glob("*.log")):
        for match in pattern.finditer(log.read_text(errors="replace")):
            hours, minutes, seconds = match.groups()
            total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--wall", type=float, help="wall time of the whole run in seconds")
    args = parser.parse_args()

    failures = []
    signoff = args.reports / "6_signoff.rpt"
    drc = args.reports / "5_route_drc.rpt"
    for path in (signoff, drc):
        if not path.is_file():
            print(f"pnr: FAILED, {path} is missing")
            return 1
    try:
        slacks, figures = parse_signoff(signoff)
    except ValueError as error:
        print(f"pnr: FAILED, {error}")
        return 1
    for key in ("routed", "unrouted", "cells", "area"):
        if key not in figures:
            failures.append(f"{signoff.name} has no {key} figure")

    # A timed path has less slack than a period, so a larger worst slack is the sentinel of no path.
    periods = figures["periods"]
    print("clocks: " + (", ".join(f"{name} {period:g} ps" for name, period in sorted(periods.items())) or "none"))
    if not periods:
        failures.append("no clock in the constraints")
    print(f"{'check':<7}{'corner':<8}{'worst (ps)':>14}{'total (ps)':>14}")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if (check, corner) not in slacks:
                failures.append(f"no {check} slack at {corner}")
                continue
            worst, total = slacks[(check, corner)]
            print(f"{check:<7}{corner:<8}{worst:>14.6g}{total:>14.6g}")
            if not (worst >= 0 and total >= 0):
                failures.append(f"negative {check} slack at {corner}")
            if periods and not worst < min(periods.values()):
                failures.append(f"no {check} path timed at {corner} (worst slack {worst:g} ps)")

    for name in CONSTRAINT_CHECKS:
        count = figures["constraints"].get(name)
        print(f"{name.replace('_', ' ')}: {'missing' if count is None else count}")
        if count is None:
            failures.append(f"{signoff.name} has no count of {name.replace('_', ' ')}")
        elif count:
            failures.append(f"{count} {name.replace('_', ' ')} (listed in 6_{name}.rpt)")

    try:
        violations = count_drc(drc)
    except ValueError as error:
        print(f"pnr: FAILED, {error}")
        return 1
    print(f"router DRC violations: {violations}")
    if violations:
        failures.append(f"{violations} router DRC violations")
    if figures.get("routed", 0) == 0:
        failures.append("no routed net")
    if figures.get("unrouted", 1):
        failures.append(f"{figures.get('unrouted', 'unknown')} unrouted nets")
    if "cells" in figures:
        width, height = figures["die"]
        print(f"cells without fill and taps: {figures['cells']}, cell area: {figures['area']:.1f} um2, die: {width:.1f} x {height:.1f} um")
    print(f"nets routed: {figures.get('routed')}, unrouted: {figures.get('unrouted')}")
    print(f"layout steps: {elapsed_seconds(args.logs) / 60:.1f} min" + (f", whole run: {args.wall / 60:.1f} min" if args.wall else ""))

    if failures:
        for failure in failures:
            print(f"pnr: FAILED, {failure}")
        return 1
    print("pnr: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
