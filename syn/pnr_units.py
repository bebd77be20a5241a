#!/usr/bin/env python3
"""Equivalence jobs of a netlist with kept units: which units each job boxes, and the cut netlists."""

import argparse
import re
import sys

MODULE_RE = re.compile(r"^\s*module\s+(\\\S+|\w+)")
INSTANCE_RE = re.compile(r"^\s*(\\\S+|[A-Za-z_]\w*)\s+(?:#\s*\(.*\)\s*)?(\\\S+|[A-Za-z_][\w\[\]\.]*)\s*\(")
BOX_PARAMETERS_RE = re.compile(r"^(\s*)(\\\S+|[A-Za-z_]\w*)\s+#\s*\(.*\)\s+(\S+\s*\(.*)$", re.DOTALL)
END_RE = re.compile(r"^\s*endmodule\b")
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "reg", "endmodule", "supply0", "supply1"}


def base_name(module):
    """Kept modules with parameters are written as NAME__HASH."""
    return re.sub(r"__[0-9a-f]{8,}$", "", module)


def read_modules(path):
    modules = {}
    current = None
    with open(path) as handle:
        for line in handle:
            match = MODULE_RE.match(line)
            if match:
                current = match.group(1)
                modules[current] = set()
                continue
            if current is None:
                continue
            if END_RE.match(line):
                current = None
                continue
            match = INSTANCE_RE.match(line)
            if match and match.group(1) not in KEYWORDS:
                modules[current].add(match.group(1))
    return modules


def children(modules, units):
    """Kept units reached from each kept unit, by base name."""
    inside = {unit: set() for unit in units}
    for module, types in modules.items():
        owner = base_name(module)
        if owner not in inside:
            continue
        for child in types:
            if base_name(child) in inside:
                inside[owner].add(base_name(child))
    changed = True
    while changed:
        changed = False
        for unit in units:
            reached = set(inside[unit])
            for child in inside[unit]:
                reached |= inside[child]
            if reached != inside[unit]:
                inside[unit] = reached
                changed = True
    return inside


def plan(arguments):
    """One line per unit: the unit, the top of its job, then the units that the job boxes."""
    modules = read_modules(arguments.netlist)
    units = arguments.units.split()
    chained = set(arguments.chained.split())
    unknown = sorted(chained - set(units))
    if unknown:
        sys.exit(f"units: chained units that are not kept: {' '.join(unknown)}")
    found = {base_name(module) for module in modules}
    missing = [unit for unit in units if unit not in found]
    if missing:
        sys.exit(f"units: not in the netlist: {' '.join(missing)}")
    # every module has to fall to some job
    uncovered = sorted(found - set(units) - {arguments.top})
    if uncovered:
        sys.exit(f"units: modules that no job covers: {' '.join(uncovered)}")
    inside = children(modules, units)
    for unit in units:
        holders = {other for other in units if unit in inside[other]}
        if unit in chained or holders & chained:
            # The unit is proved on its own, since a chained holder has no job
            # against the rtl with the top. Its reference takes the one set of
            # parameters that the design gives it, under the plain name.
            if unit not in modules:
                sys.exit(f"units: {unit} has several sets of parameters in the netlist")
            print(unit, unit, *[other for other in units if other in inside[unit]])
        else:
            boxed = [other for other in units if other != unit and other not in holders]
            print(unit, arguments.top, *boxed)


def outside(arguments):
    """Kept units that neither are the unit nor hold it, to be boxed around it."""
    modules = read_modules(arguments.netlist)
    units = arguments.units.split()
    inside = children(modules, units)
    print(*[other for other in units if other != arguments.unit and arguments.unit not in inside[other]])


def literal_value(text):
    """An integer from a Verilog literal such as 32'sh0000000a or 7."""
    text = text.replace("_", "")
    match = re.fullmatch(r"(\d+)'(s?)([bodh])([0-9a-fA-F]+)", text)
    if not match:
        if re.fullmatch(r"-?\d+", text):
            return int(text)
        return None
    width, signed, base, digits = match.groups()
    value = int(digits, {"b": 2, "o": 8, "d": 10, "h": 16}[base])
    if signed and value >> (int(width) - 1):
        value -= 1 << int(width)
    return value


def parameters(arguments):
    """The unit's parameters as NAME=VALUE, one a line, from the comments of a boxes file."""
    header_re = re.compile(r"^//\s*(\S+):\s*(\S+)\s*#\((.*)\)\s*$")
    setting_re = re.compile(r"\.(\w+)\(([^()]*)\)")
    sets = set()
    plain = False
    with open(arguments.boxes) as handle:
        for line in handle:
            match = header_re.match(line)
            if match and match.group(2) == arguments.unit:
                sets.add(match.group(3))
                continue
            match = MODULE_RE.match(line)
            if match and match.group(1) == arguments.unit:
                plain = True
    if len(sets) > 1:
        sys.exit(f"units: the design gives {arguments.unit} {len(sets)} sets of parameters")
    if not sets:
        if not plain:
            sys.exit(f"units: no box of {arguments.unit} in {arguments.boxes}")
        return
    for name, value in setting_re.findall(sets.pop()):
        number = literal_value(value.strip())
        if number is None:
            sys.exit(f"units: parameter {name} of {arguments.unit} is no integer ({value})")
        print(f"{name}={number}")


def cut(arguments):
    """The netlist without the boxed modules, whose instances must carry the names of the reference's boxes."""
    drop = set(arguments.drop.split())
    declared = set()
    with open(arguments.boxes) as handle:
        for line in handle:
            match = MODULE_RE.match(line)
            if match:
                declared.add(match.group(1))
    kept_lines = []
    skipping = False
    with open(arguments.netlist) as handle:
        for line in handle:
            match = MODULE_RE.match(line)
            if match and base_name(match.group(1)) in drop:
                skipping = True
            if not skipping:
                if arguments.plain_boxes:
                    line = plain_box(line, declared)
                kept_lines.append(line)
            elif END_RE.match(line):
                skipping = False
    if arguments.reference:
        kept_lines = rename_boxes(kept_lines, arguments.netlist, arguments.reference, arguments.top, drop, declared)
    with open(arguments.out, "w") as handle:
        handle.writelines(kept_lines)

    modules = read_modules(arguments.out)
    wrong = set()
    for types in modules.values():
        for child in types:
            if child not in modules and base_name(child) in drop and child not in declared:
                wrong.add(child)
    if wrong:
        sys.exit(f"units: boxed instances that the reference names otherwise: {' '.join(sorted(wrong))}")


def read_instances(path):
    """Instance type and name of every instance, by module."""
    instances = {}
    current = None
    with open(path) as handle:
        for line in handle:
            match = MODULE_RE.match(line)
            if match:
                current = match.group(1)
                instances[current] = []
                continue
            if current is None:
                continue
            if END_RE.match(line):
                current = None
                continue
            match = INSTANCE_RE.match(line)
            if match and match.group(1) not in KEYWORDS:
                instances[current].append((match.group(1), match.group(2).lstrip("\\")))
    return instances


def rename_boxes(lines, netlist, reference, top, drop, declared):
    """Kept units with parameters take the reference's box name of the same instance path.

    Synthesis and the reference hash the parameters of a kept unit differently, so
    each boxed module of the netlist is matched through the path of its instances
    in the flat reference.
    """
    reference_types = {}
    for module_types in read_instances(reference).values():
        for kind, name in module_types:
            if kind in declared:
                reference_types[name] = kind
    instances = read_instances(netlist)
    renames = {}

    def walk(module, prefix):
        for kind, name in instances.get(module, []):
            path = prefix + name
            if base_name(kind) in drop:
                if kind in declared:
                    continue
                if path not in reference_types:
                    sys.exit(f"units: no box of the reference at {path} ({kind})")
                if renames.setdefault(kind, reference_types[path]) != reference_types[path]:
                    sys.exit(f"units: {kind} stands for two boxes of the reference")
            elif kind in instances:
                walk(kind, path + ".")

    walk(top, "")
    if not renames:
        return lines
    renamed = []
    for line in lines:
        match = INSTANCE_RE.match(line)
        if match and match.group(1) in renames:
            start = line.index(match.group(1))
            line = line[:start] + renames[match.group(1)] + line[start + len(match.group(1)):]
        renamed.append(line)
    return renamed


def plain_box(line, declared):
    """A box instance without its parameters, as the layout's netlist writes a kept unit at its defaults."""
    match = BOX_PARAMETERS_RE.match(line)
    if match and match.group(2) in declared:
        return f"{match.group(1)}{match.group(2)} {match.group(3)}"
    return line


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    plan_parser = commands.add_parser("plan")
    plan_parser.add_argument("--netlist", required=True)
    plan_parser.add_argument("--top", required=True)
    plan_parser.add_argument("--units", required=True)
    plan_parser.add_argument("--chained", default="")
    outside_parser = commands.add_parser("outside")
    outside_parser.add_argument("--netlist", required=True)
    outside_parser.add_argument("--units", required=True)
    outside_parser.add_argument("--unit", required=True)
    parameters_parser = commands.add_parser("parameters")
    parameters_parser.add_argument("--boxes", required=True)
    parameters_parser.add_argument("--unit", required=True)
    cut_parser = commands.add_parser("cut")
    cut_parser.add_argument("--netlist", required=True)
    cut_parser.add_argument("--drop", required=True)
    cut_parser.add_argument("--boxes", required=True)
    cut_parser.add_argument("--out", required=True)
    cut_parser.add_argument("--plain-boxes", action="store_true")
    cut_parser.add_argument("--reference", help="flat reference whose box instances name the kept units with parameters")
    cut_parser.add_argument("--top", help="top of the netlist, with --reference")
    arguments = parser.parse_args()
    {"plan": plan, "outside": outside, "parameters": parameters, "cut": cut}[arguments.command](arguments)


if __name__ == "__main__":
    main()
