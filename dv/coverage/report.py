#!/usr/bin/env python3
import argparse
import collections
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
CODE_TYPES = ("line", "branch")


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as stream:
        for number, text in enumerate(stream, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            if not text.startswith("C '") or "' " not in text:
                raise ValueError(f"{path}:{number}: unparsed line")
            body, count = text[3:].rsplit("' ", 1)
            fields = {}
            for item in body.split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            fields["count"] = int(count)
            fields["text"] = text
            points.append(fields)
    return points


def source_name(name):
    path = pathlib.Path(name)
    if path.is_absolute():
        try:
            path = path.resolve().relative_to(ROOT)
        except ValueError:
            return name
    return path.as_posix()


def is_rtl(name):
    path = pathlib.PurePosixPath(name)
    return len(path.parts) == 2 and path.parts[0] == "rtl" and path.suffix == ".sv"


def read_exclusions(path, errors):
    exclusions = []
    if not path.is_file():
        errors.append(f"exclusion file {path} is missing")
        return exclusions
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        place, _, reason = text.partition(" ")
        name, _, lines = place.partition(":")
        first, _, last = lines.partition("-")
        last = last or first
        if not (first.isdigit() and last.isdigit() and reason.strip()):
            errors.append(f"{path}:{number}: expected 'file:first-last reason'")
            continue
        if not is_rtl(name) or not (ROOT / name).is_file():
            errors.append(f"{path}:{number}: {name} is not an RTL file")
            continue
        exclusions.append({"file": name, "first": int(first), "last": int(last),
                           "reason": reason.strip(), "where": f"{path.name}:{number}", "used": 0})
    return exclusions


def line_span(point):
    spans = []
    for part in point.get("S", point["l"]).split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            spans.append((int(first), int(last or first)))
    return spans or [(int(point["l"]), int(point["l"]))]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, type=pathlib.Path)
    parser.add_argument("--exclusions", required=True, type=pathlib.Path)
    parser.add_argument("--minimum", required=True, type=float)
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    errors = []
    out = args.build / "coverage"
    out.mkdir(parents=True, exist_ok=True)

    # runs and their data
    inputs = []
    for test in args.tests:
        folder = args.build / "test" / test
        status_file = folder / "verilator.status"
        status = status_file.read_text().strip() if status_file.is_file() else "missing"
        if status != "pass":
            errors.append(f"{test}: verilator run is {status}")
        data = folder / "coverage.dat"
        if data.is_file():
            inputs.append(data)
        else:
            errors.append(f"{test}: {data} is missing")
    if not inputs:
        errors.append("no coverage data to merge")
        return finish(errors, [], out)

    # merge
    merged = out / "merged.dat"
    for option, target in (("--write", merged), ("--write-info", out / "merged.info")):
        run = subprocess.run(["verilator_coverage", option, str(target)] + [str(path) for path in inputs],
                             capture_output=True, text=True)
        if run.returncode != 0 or not target.is_file():
            errors.append(f"verilator_coverage {option} failed: {run.stderr.strip()}")
            return finish(errors, [], out)
    try:
        points = read_points(merged)
    except ValueError as error:
        errors.append(str(error))
        return finish(errors, [], out)

    # rtl points, one per source point over every instance
    exclusions = read_exclusions(args.exclusions, errors)
    code = {}
    user = {}
    kept = []
    for point in points:
        name = source_name(point.get("f", ""))
        kind = point.get("t", "")
        if kind in CODE_TYPES:
            if not is_rtl(name):
                continue
            key = (name, int(point["l"]), point.get("n", ""), kind, point.get("o", ""))
            entry = code.setdefault(key, {"count": 0, "spans": line_span(point), "excluded": None})
            entry["count"] += point["count"]
            kept.append((key, point["text"]))
        else:
            key = (name, int(point.get("l", 0)), cover_label(name, point))
            user[key] = user.get(key, 0) + point["count"]

    for (name, line, _, _, _), entry in code.items():
        for exclusion in exclusions:
            if exclusion["file"] == name and exclusion["first"] <= line <= exclusion["last"]:
                entry["excluded"] = exclusion
                exclusion["used"] += 1
                break
    for exclusion in exclusions:
        if not exclusion["used"]:
            errors.append(f"{exclusion['where']}: {exclusion['file']}:{exclusion['first']}-{exclusion['last']} "
                          "matches no coverage point")

    # the simulator's own summary of the kept points, one per instance
    instance_data = out / "rtl.dat"
    with open(instance_data, "w", encoding="latin-1") as stream:
        stream.write("# SystemC::Coverage-3\n")
        for key, text in kept:
            if not code[key]["excluded"]:
                stream.write(text + "\n")
    run = subprocess.run(["verilator_coverage", "--report", "summary", str(instance_data)],
                         capture_output=True, text=True)
    summary = [text for text in run.stdout.splitlines() if text.strip().split(":")[0].strip() in CODE_TYPES]
    if run.returncode != 0 or len(summary) != len(CODE_TYPES):
        errors.append(f"verilator_coverage --report summary gave no line and branch figures: {run.stderr.strip()}")

    # per file
    rtl_files = sorted(path.relative_to(ROOT).as_posix() for path in (ROOT / "rtl").glob("*.sv"))
    table = collections.OrderedDict((name, collections.Counter()) for name in rtl_files)
    for (name, _, _, kind, _), entry in code.items():
        counter = table.setdefault(name, collections.Counter())
        if entry["excluded"]:
            counter["excluded"] += 1
            continue
        counter[kind] += 1
        counter[kind + "_hit"] += entry["count"] > 0

    lines = []
    lines.append(f"runs merged: {' '.join(args.tests)}")
    lines.append("coverage points of rtl/*.sv, each source point counted once over all its instances and tests")
    lines.append("line points are statement blocks and the bodies of if, else and case items, branch points are")
    lines.append("both sides of each if and ?:, and all is verilator_coverage's own total of the two")
    lines.append("")
    lines.append(f"{'file':34} {'line':>13} {'branch':>13} {'all':>13} {'%':>6} {'excl':>4}")
    total = collections.Counter()
    for name, counter in table.items():
        total.update(counter)
        if not (counter["line"] or counter["branch"] or counter["excluded"]):
            lines.append(f"{name:34} {'no points':>13}")
            continue
        hit = counter["line_hit"] + counter["branch_hit"]
        count = counter["line"] + counter["branch"]
        lines.append(f"{name:34} {fraction(counter, 'line'):>13} {fraction(counter, 'branch'):>13} "
                     f"{f'{hit}/{count}':>13} {percent(hit, count):6.1f} {counter['excluded']:>4}")
    hit = total["line_hit"] + total["branch_hit"]
    count = total["line"] + total["branch"]
    score = percent(hit, count)
    lines.append(f"{'total':34} {fraction(total, 'line'):>13} {fraction(total, 'branch'):>13} "
                 f"{f'{hit}/{count}':>13} {score:6.1f} {total['excluded']:>4}")
    lines.append(f"line {percent(total['line_hit'], total['line']):.1f}%, branch "
                 f"{percent(total['branch_hit'], total['branch']):.1f}%, all {score:.1f}%, minimum {args.minimum:g}%")
    lines.append("per instance, from verilator_coverage --report summary of the same points:")
    lines.extend("  " + text.strip() for text in summary)
    if count == 0:
        errors.append("no RTL coverage points were found")
    for kind in CODE_TYPES:
        kind_score = percent(total[kind + "_hit"], total[kind])
        if kind_score < args.minimum:
            errors.append(f"RTL {kind} coverage {kind_score:.1f}% is below {args.minimum:g}%")

    # uncovered points
    missed = sorted((key, entry) for key, entry in code.items() if entry["count"] == 0 and not entry["excluded"])
    with open(out / "uncovered.txt", "w") as stream:
        for (name, line, column, kind, comment), entry in missed:
            spans = ",".join(f"{first}-{last}" if last != first else str(first) for first, last in entry["spans"])
            stream.write(f"{name}:{line}:{column} {kind} {comment} lines {spans}\n")
    with open(out / "excluded.txt", "w") as stream:
        for (name, line, column, kind, comment), entry in sorted(code.items()):
            if entry["excluded"]:
                stream.write(f"{name}:{line}:{column} {kind} {comment} hits {entry['count']} "
                             f"({entry['excluded']['reason']})\n")

    # cover points, testbench and rtl apart
    for title, group in (("testbench", lambda name: not is_rtl(name)), ("rtl", is_rtl)):
        chosen = {key: value for key, value in user.items() if group(key[0])}
        chosen_hit = sum(1 for value in chosen.values() if value > 0)
        lines.append("")
        lines.append(f"{title} cover points: {chosen_hit}/{len(chosen)} hit")
        for (name, line, label), value in sorted(chosen.items()):
            if value == 0:
                lines.append(f"  not hit: {name}:{line} {label}")
                errors.append(f"{title} cover point {name}:{line} {label} is not hit")
        if not chosen:
            errors.append(f"no {title} cover points were found")
    with open(out / "cover_points.txt", "w") as stream:
        for (name, line, label), value in sorted(user.items()):
            stream.write(f"{value:>10} {name}:{line} {label}\n")

    return finish(errors, lines, out)


def cover_label(name, point):
    if point.get("t") == "covergroup":
        return point.get("h") or point.get("bin", "")
    comment = point.get("o", "")
    if comment and comment != "cover":
        return comment
    path = ROOT / name
    if path.is_file():
        text = path.read_text(errors="replace").splitlines()
        line = int(point.get("l", 0))
        if 0 < line <= len(text):
            source = text[line - 1].strip()
            label, colon, _ = source.partition(":")
            if colon and label.isidentifier():
                return label
            return source[:70]
    return comment or point.get("page", "")


def fraction(counter, kind):
    return f"{counter[kind + '_hit']}/{counter[kind]}"


def finish(errors, lines, out=None):
    for text in errors:
        lines.append(f"coverage: FAILED, {text}")
    if not errors:
        lines.append("coverage: pass")
    report = "\n".join(lines) + "\n"
    if out:
        (out / "report.txt").write_text(report)
    sys.stdout.write(report)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
