#!/usr/bin/env python3
"""Liberty model of a black box whose every pin times as one flip-flop.

Inputs take the setup and hold tables of the flip-flop's D pin, outputs its
clock-to-output tables, and the clock pin its clock pin, so the paths of the
design around the box end and start as they would at a register stage.
"""

import argparse
import gzip
import json
import re
import sys
from pathlib import Path


class ModelError(Exception):
    pass


def read_text(path):
    opener = gzip.open if path.suffix == ".gz" else open
    with opener(path, "rt") as handle:
        return handle.read()


def group_end(text, start):
    """Index just past the brace that closes the group whose opening brace is at start."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "{":
            depth += 1
        elif text[index] == "}":
            depth -= 1
            if depth == 0:
                return index + 1
    raise ModelError("unbalanced braces in the Liberty file")


def groups(text, kind, name=None):
    """Every group of one kind (and name) directly or deeper inside text, as (name, body)."""
    found = []
    pattern = re.compile(r"\b" + kind + r"\s*\(\s*([^)]*?)\s*\)\s*\{")
    for match in pattern.finditer(text):
        if name is not None and match.group(1).strip('"') != name:
            continue
        end = group_end(text, match.end() - 1)
        found.append((match.group(1).strip('"'), text[match.end():end - 1]))
    return found


def only(items, what):
    if len(items) != 1:
        raise ModelError(f"expected one {what}, found {len(items)}")
    return items[0][1]


def attribute(body, name):
    match = re.search(r"^\s*" + name + r"\s*:\s*([^;]+);", body, re.MULTILINE)
    if not match:
        raise ModelError(f"no attribute {name}")
    return match.group(1).strip().strip('"')


def timing_groups(pin_body, types, clock_pin):
    """The pin's timing groups of the given types, power and conditions left out, related to clock_pin."""
    kept = {}
    for _, body in groups(pin_body, "timing"):
        kind = attribute(body, "timing_type")
        if kind not in types:
            continue
        if re.search(r"^\s*when\s*:", body, re.MULTILINE):
            continue
        lines = [line for line in body.splitlines()
                 if not re.match(r"\s*(sdf_cond|when|related_pin)\s*:", line)]
        kept[kind] = "\n".join(lines)
    missing = [kind for kind in types if kind not in kept]
    if missing:
        raise ModelError(f"the flip-flop has no {', '.join(missing)} table")
    return [f'timing () {{\n  related_pin : "{clock_pin}";{kept[kind]}\n}}' for kind in types]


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
    except (OSError, ValueError, KeyError) as error:
        print(f"box model: FAILED, no ports of {args.module} in {args.ports} ({error})")
        return 1

    try:
        text = read_text(args.library)
        library = only(groups(text, "library"), "library")
        cell = only(groups(library, "cell", args.flop), f"cell {args.flop}")
        clock_body = only([item for item in groups(cell, "pin") if attribute(item[1], "direction") == "input"
                           and re.search(r"^\s*clock\s*:\s*true", item[1], re.MULTILINE)], "clock pin")
        data_body = only([item for item in groups(cell, "pin") if attribute(item[1], "direction") == "input"
                          and not re.search(r"^\s*clock\s*:\s*true", item[1], re.MULTILINE)], "data pin")
        output_body = only([item for item in groups(cell, "pin") if attribute(item[1], "direction") == "output"],
                           "output pin")
        setup_hold = timing_groups(data_body, ["setup_rising", "hold_rising"], args.clock)
        clock_to_output = timing_groups(output_body, ["rising_edge"], args.clock)
        templates = [f"lu_table_template ({name}) {{{body}}}" for name, body in groups(library, "lu_table_template")]
        header = {name: attribute(library, name) for name in
                  ("time_unit", "voltage_unit", "current_unit", "pulling_resistance_unit", "leakage_power_unit",
                   "nom_process", "nom_temperature", "nom_voltage")}
        load_unit = re.search(r"capacitive_load_unit\s*\(([^)]*)\)", library).group(1)
        clock_capacitance = attribute(clock_body, "capacitance")
        data_capacitance = attribute(data_body, "capacitance")
        max_capacitance = attribute(output_body, "max_capacitance")
    except (OSError, ModelError, AttributeError) as error:
        print(f"box model: FAILED, {args.flop} of {args.library}: {error}")
        return 1

    if args.clock not in ports or ports[args.clock]["direction"] != "input":
        print(f"box model: FAILED, {args.module} has no input {args.clock}")
        return 1

    out = [f"library ({args.module}_box) {{", "  delay_model : table_lookup;"]
    for name in ("time_unit", "voltage_unit", "current_unit", "pulling_resistance_unit", "leakage_power_unit"):
        out.append(f'  {name} : "{header[name]}";')
    out.append(f"  capacitive_load_unit ({load_unit});")
    for name in ("nom_process", "nom_temperature", "nom_voltage"):
        out.append(f"  {name} : {header[name]};")
    out.extend(indent(template, 1) for template in templates)

    widths = sorted({len(port["bits"]) for port in ports.values() if len(port["bits"]) > 1})
    for width in widths:
        out.append(f"  type (bus_{width}) {{")
        out.append(f"    base_type : array; data_type : bit; bit_width : {width};"
                   f" bit_from : {width - 1}; bit_to : 0; downto : true;")
        out.append("  }")

    out.append(f"  cell ({args.module}) {{")
    out.append("    area : 0;")
    out.append("    dont_touch : true;")
    for name, port in ports.items():
        width = len(port["bits"])
        opening = f"bus ({name}) {{\n  bus_type : bus_{width};" if width > 1 else f"pin ({name}) {{"
        if port["direction"] == "input" and name == args.clock:
            body = f"  direction : input;\n  clock : true;\n  capacitance : {clock_capacitance};"
        elif port["direction"] == "input":
            body = f"  direction : input;\n  capacitance : {data_capacitance};\n" + "\n".join(setup_hold)
        elif port["direction"] == "output":
            body = f"  direction : output;\n  max_capacitance : {max_capacitance};\n" + "\n".join(clock_to_output)
        else:
            print(f"box model: FAILED, port {name} of {args.module} is {port['direction']}")
            return 1
        out.append(indent(f"{opening}\n{body}\n}}", 2))
    out.append("  }")
    out.append("}")
    args.output.write_text("\n".join(out) + "\n")
    print(f"box model: {args.module}, {len(ports)} ports, each pin timed as {args.flop}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
