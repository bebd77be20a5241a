#!/usr/bin/env python3
"""Liberty model of a black box whose every pin times as one flip-flop.

Inputs take the setup and hold tables of the flip-flop's D pin, outputs its clock-to-output tables.
"""

import argparse
import gzip
import json
import re
import sys
from pathlib import Path


class ModelError(Exception):
    pass


def groups(text, kind, name=None):
    """(name, body) of every group of one kind inside text."""
    found = []
    for match in re.finditer(r"\b" + kind + r"\s*\(\s*([^)]*?)\s*\)\s*\{", text):
        depth = 0
        for end in range(match.end() - 1, len(text)):
            depth += {"{": 1, "}": -1}.get(text[end], 0)
            if depth == 0:
                break
        else:
            raise ModelError("unbalanced braces")
        if name is None or match[1].strip('"') == name:
            found.append((match[1].strip('"'), text[match.end():end]))
    return found


def attribute(body, name):
    match = re.search(r"^\s*" + name + r"\s*:\s*([^;]+);", body, re.MULTILINE)
    if not match:
        raise ModelError(f"no attribute {name}")
    return match[1].strip().strip('"')


def one_pin(cell, direction, clock):
    pins = [body for _, body in groups(cell, "pin") if attribute(body, "direction") == direction
            and bool(re.search(r"^\s*clock\s*:\s*true", body, re.MULTILINE)) == clock]
    if len(pins) != 1:
        raise ModelError(f"{len(pins)} {direction} pins with clock {clock}")
    return pins[0]


def timing(pin, kinds, clock):
    """The pin's unconditional timing groups of the given kinds, related to the clock pin of the box."""
    kept = {}
    for _, body in groups(pin, "timing"):
        if attribute(body, "timing_type") in kinds and not re.search(r"^\s*when\s*:", body, re.MULTILINE):
            lines = [line for line in body.splitlines() if not re.match(r"\s*(sdf_cond|when|related_pin)\s*:", line)]
            kept[attribute(body, "timing_type")] = "\n".join(lines)
    if sorted(kept) != sorted(kinds):
        raise ModelError(f"the flip-flop lacks one of the tables {' '.join(kinds)}")
    return "\n".join(f'timing () {{\n  related_pin : "{clock}";{kept[kind]}\n}}' for kind in kinds)


def indent(text, depth):
    return "\n".join(("  " * depth + line.strip()) if line.strip() else "" for line in text.splitlines())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ports", type=Path, help="ports of the box in the JSON layout of Yosys")
    parser.add_argument("--module", required=True)
    parser.add_argument("--library", type=Path, required=True, help="Liberty file that holds the flip-flop")
    parser.add_argument("--flop", required=True, help="flip-flop cell whose tables every pin takes")
    parser.add_argument("--clock", required=True, help="clock pin of the box")
    parser.add_argument("-o", "--output", type=Path, required=True)
    args = parser.parse_args()

    try:
        ports = json.loads(args.ports.read_text())["modules"][args.module]["ports"]
        if ports[args.clock]["direction"] != "input":
            raise KeyError(args.clock)
    except (OSError, ValueError, KeyError) as error:
        print(f"box model: FAILED, no ports of {args.module} with the input {args.clock} in {args.ports} ({error})")
        return 1

    try:
        opener = gzip.open if args.library.suffix == ".gz" else open
        with opener(args.library, "rt") as handle:
            library = groups(handle.read(), "library")[0][1]
        cells = groups(library, "cell", args.flop)
        if len(cells) != 1:
            raise ModelError(f"{len(cells)} cells of that name")
        clock, data, output = (one_pin(cells[0][1], "input", True), one_pin(cells[0][1], "input", False),
                               one_pin(cells[0][1], "output", False))
        bodies = {"input": f"  direction : input;\n  capacitance : {attribute(data, 'capacitance')};\n"
                  + timing(data, ["setup_rising", "hold_rising"], args.clock),
                  "output": f"  direction : output;\n  max_capacitance : {attribute(output, 'max_capacitance')};\n"
                  + timing(output, ["rising_edge"], args.clock),
                  "clock": f"  direction : input;\n  clock : true;\n  capacitance : {attribute(clock, 'capacitance')};"}
        out = [f"library ({args.module}_box) {{", "  delay_model : table_lookup;"]
        for name in ("time_unit", "voltage_unit", "current_unit", "pulling_resistance_unit", "leakage_power_unit"):
            out.append(f'  {name} : "{attribute(library, name)}";')
        load_unit = re.search(r"capacitive_load_unit\s*\(([^)]*)\)", library)[1]
        out.append(f"  capacitive_load_unit ({load_unit});")
        for name in ("nom_process", "nom_temperature", "nom_voltage"):
            out.append(f"  {name} : {attribute(library, name)};")
        out.extend(indent(f"lu_table_template ({name}) {{{body}}}", 1)
                   for name, body in groups(library, "lu_table_template"))
    except (OSError, IndexError, TypeError, ModelError) as error:
        print(f"box model: FAILED, {args.flop} of {args.library}: {error}")
        return 1

    for width in sorted({len(port["bits"]) for port in ports.values() if len(port["bits"]) > 1}):
        out.append(f"  type (bus_{width}) {{")
        out.append(f"    base_type : array; data_type : bit; bit_width : {width};"
                   f" bit_from : {width - 1}; bit_to : 0; downto : true;")
        out.append("  }")
    out += [f"  cell ({args.module}) {{", "    area : 0;", "    dont_touch : true;"]
    for name, port in ports.items():
        width = len(port["bits"])
        kind = "clock" if name == args.clock else port["direction"]
        if kind not in bodies:
            print(f"box model: FAILED, port {name} of {args.module} is {port['direction']}")
            return 1
        opening = f"bus ({name}) {{\n  bus_type : bus_{width};" if width > 1 else f"pin ({name}) {{"
        out.append(indent(f"{opening}\n{bodies[kind]}\n}}", 2))
    out += ["  }", "}"]
    args.output.write_text("\n".join(out) + "\n")
    print(f"box model: {args.module}, {len(ports)} ports, each pin timed as {args.flop}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
