#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from fnmatch import fnmatch
from pathlib import Path

import yaml

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))
from cover_points import POINTS  # noqa: E402

# one point per line: C '<key>\x02<value>\x01<key>\x02<value>...' <count>
POINT = re.compile(r"^C '(.*)' (\d+)$")
KINDS = ("line", "branch", "user")


def read_exclusions(path):
    """(file, line text, reason) rows of the exclusion file"""
    rows = []
    errors = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) != 3 or not all(field.strip() for field in fields):
            errors.append(f"{path}:{number}: expected file, line text and reason separated by tabs")
            continue
        rows.append(tuple(field.strip() for field in fields))
    return rows, errors


def excluded_lines(root, rules):
    """(file, line) of every excluded start line and every excluded file pattern (line text "*"),
    each with its reason; a rule that finds no line or file is an error"""
    lines = {}
    files = {}
    errors = []
    for name, text, reason in rules:
        if text == "*":
            if not any(root.glob(name)):
                errors.append(f"exclusion {name} matches no file")
            files[name] = reason
            continue
        path = root / name
        if not path.is_file():
            errors.append(f"exclusion names {name}, which does not exist")
            continue
        found = [number for number, raw in enumerate(path.read_text().splitlines(), start=1) if raw.strip() == text]
        if not found:
            errors.append(f"exclusion '{text}' matches no line of {name}")
        for number in found:
            lines[(name, str(number))] = reason
    return lines, files, errors


def read_cover_points(paths, required):
    """hits per cover point and bin, summed over the benches' exports"""
    hits = {name: {str(value): 0 for value in bins} for name, (bins, _) in required.items()}
    errors = []
    for path in paths:
        try:
            data = yaml.safe_load(path.read_text()) or {}
        except yaml.YAMLError as error:
            errors.append(f"{path}: {error}")
            continue
        for name, entry in data.items():
            if name not in hits or not isinstance(entry, dict):
                continue
            for value, count in (entry.get("bins:_hits") or {}).items():
                key = str(value)
                if key not in hits[name]:
                    errors.append(f"{path}: bin {key!r} of {name} is not in the list of cover points")
                    continue
                hits[name][key] += int(count)
    return hits, errors


def read_points(path, excluded, excluded_files):
    """hit and total per file and kind, after merging the points of every instance and
    parameterization that share one source position, without the excluded points; cover
    properties are kept in excluded files"""
    merged = {}
    dropped = defaultdict(set)
    unparsed = []
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), start=1):
        if not raw or raw.startswith("#"):
            continue
        match = POINT.match(raw)
        if not match:
            unparsed.append(f"{path}:{number}: {raw[:80]!r}")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        kind = fields.get("t", "")
        if kind not in KINDS or "f" not in fields:
            continue
        if (fields["f"], fields.get("l")) in excluded:
            dropped[(fields["f"], fields.get("l"))].add((kind, fields.get("n"), fields.get("o")))
            continue
        pattern = next((pattern for pattern in excluded_files if fnmatch(fields["f"], pattern)), None)
        if pattern is not None and kind != "user":
            dropped[pattern].add((fields["f"], kind, fields.get("l"), fields.get("n"), fields.get("o")))
            continue
        key = (fields["f"], kind, fields.get("l"), fields.get("n"), fields.get("o"))
        merged[key] = merged.get(key, 0) + int(match.group(2))
    points = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    for (name, kind, *_), count in merged.items():
        points[name][kind][1] += 1
        if count > 0:
            points[name][kind][0] += 1
    return points, dropped, unparsed


def read_built(paths):
    """source files named in the verilated models' file lists"""
    built = set()
    for path in paths:
        for raw in path.read_text(errors="replace").splitlines():
            if raw.startswith("S "):
                built.add(raw.rsplit('"', 2)[-2])
    return built


def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}%" if total else "     -"


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage per RTL file from merged Verilator data.")
    parser.add_argument("--goal", type=float, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--built", type=Path, nargs="+", required=True, help="Vtop__verFiles.dat of each model")
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--cover-points", type=Path, nargs="*", default=[], help="cover point export of each bench")
    parser.add_argument("data", type=Path)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    rules, errors = read_exclusions(args.exclusions)
    excluded, excluded_files, rule_errors = excluded_lines(Path.cwd(), rules)
    errors += rule_errors
    points, dropped, unparsed = read_points(args.data, excluded, excluded_files)
    built = read_built(args.built)
    errors += unparsed
    for name, counts in sorted(points.items()):
        if name not in args.files and (counts["line"][1] or counts["branch"][1]):
            errors.append(f"{name} has line or branch points but is neither listed nor excluded")
    rows = []
    totals = {"line": [0, 0], "branch": [0, 0]}
    for name in sorted(args.files):
        counts = points.get(name, {})
        line = counts.get("line", [0, 0])
        branch = counts.get("branch", [0, 0])
        for kind, value in (("line", line), ("branch", branch)):
            totals[kind][0] += value[0]
            totals[kind][1] += value[1]
        if line[1] or branch[1]:
            note = ""
        elif name in built:
            note = "no coverage points (no procedural code or condition)"
        else:
            note = "not built by any bench"
        rows.append((name, line, branch, note))

    if totals["line"][1] == 0:
        errors.append(f"no line coverage points for the RTL files in {args.data}")

    out = []
    out.append(f"{'file':<32}{'lines':>14}{'':>8}{'branches':>14}{'':>8}")
    for name, line, branch, note in rows:
        out.append(
            f"{name:<32}{line[0]:>7}/{line[1]:<6}{percent(*line):>8}"
            f"{branch[0]:>7}/{branch[1]:<6}{percent(*branch):>8}"
            + (f"  {note}" if note else "")
        )
    line, branch = totals["line"], totals["branch"]
    user = [sum(counts["user"][0] for counts in points.values()), sum(counts["user"][1] for counts in points.values())]
    out.append(
        f"{'total':<32}{line[0]:>7}/{line[1]:<6}{percent(*line):>8}"
        f"{branch[0]:>7}/{branch[1]:<6}{percent(*branch):>8}"
    )
    for (name, number), reason in sorted(excluded.items()):
        count = len(dropped.get((name, number), ()))
        out.append(f"excluded {name}:{number}, {count} point{'' if count == 1 else 's'}: {reason}")
    for pattern, reason in excluded_files.items():
        count = len(dropped.get(pattern, ()))
        out.append(f"excluded {pattern}, {count} point{'' if count == 1 else 's'}: {reason}")
    missing = [name for name, _, _, note in rows if note == "not built by any bench"]
    if missing:
        out.append(f"{len(missing)} of {len(rows)} files were not built by any bench and are not in the total")
    if user[1]:
        out.append(f"cover properties hit: {user[0]}/{user[1]} ({percent(*user).strip()})")
    else:
        out.append("cover properties: none in the design")
    out.append(
        "lines are Verilator's statement-block points and branches the arms of if, case and ?:, "
        "each merged over the instances and parameterizations that share its source position"
    )
    for kind, (hit, total) in (("line", line), ("branch", branch)):
        if total and 100.0 * hit / total < args.goal:
            errors.append(f"{kind} coverage {percent(hit, total).strip()} is below the {args.goal:g}% goal")

    hits, point_errors = read_cover_points(args.cover_points, POINTS)
    errors += point_errors
    out.append("")
    out.append(f"cover points, summed over {len(args.cover_points)} bench exports:")
    for name, (bins, meaning) in POINTS.items():
        counts = ", ".join(f"{value} {hits[name][str(value)]}" for value in bins)
        missed = [str(value) for value in bins if hits[name][str(value)] == 0]
        out.append(f"  {name:<30}{'missed' if missed else 'hit':<8}{counts}")
        for value in missed:
            errors.append(f"cover point {name} bin '{value}' was not hit ({meaning})")
    for error in errors:
        out.append(f"error: {error}")

    text = "\n".join(out) + "\n"
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(text)
    print(text, end="")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
