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


def read_exclusions(path, errors):
    """excluded (file, line) pairs and file patterns (line text "*"), each with its reason;
    a rule that is malformed or matches nothing is an error"""
    lines, files = {}, {}
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = [field.strip() for field in raw.split("\t")]
        if len(fields) != 3 or not all(fields):
            errors.append(f"{path}:{number}: expected file, line text and reason separated by tabs")
            continue
        name, text, reason = fields
        if text == "*":
            if not any(Path.cwd().glob(name)):
                errors.append(f"exclusion {name} matches no file")
            files[name] = reason
        elif not Path(name).is_file():
            errors.append(f"exclusion names {name}, which does not exist")
        else:
            found = [n for n, line in enumerate(Path(name).read_text().splitlines(), start=1) if line.strip() == text]
            if not found:
                errors.append(f"exclusion '{text}' matches no line of {name}")
            lines.update({(name, str(n)): reason for n in found})
    return lines, files


def read_points(path, excluded, excluded_files, errors):
    """hit and total per file and kind, after merging the points of every instance and
    parameterization that share one source position, without the excluded points; cover
    properties are kept in excluded files"""
    merged = defaultdict(int)
    dropped = defaultdict(set)
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), start=1):
        if not raw or raw.startswith("#"):
            continue
        match = POINT.match(raw)
        if not match:
            errors.append(f"{path}:{number}: {raw[:80]!r}")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        kind = fields.get("t", "")
        if kind not in ("line", "branch", "user") or "f" not in fields:
            continue
        key = (fields["f"], kind, fields.get("l"), fields.get("n"), fields.get("o"))
        pattern = next((p for p in excluded_files if fnmatch(fields["f"], p)), None)
        if (fields["f"], fields.get("l")) in excluded:
            dropped[(fields["f"], fields.get("l"))].add(key[1:])
        elif pattern is not None and kind != "user":
            dropped[pattern].add(key)
        else:
            merged[key] += int(match.group(2))
    points = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    for (name, kind, *_), count in merged.items():
        points[name][kind][0] += count > 0
        points[name][kind][1] += 1
    return points, dropped


def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}%" if total else "     -"


def row(name, line, branch):
    return (f"{name:<32}{line[0]:>7}/{line[1]:<6}{percent(*line):>8}"
            f"{branch[0]:>7}/{branch[1]:<6}{percent(*branch):>8}")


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

    errors = []
    excluded, excluded_files = read_exclusions(args.exclusions, errors)
    points, dropped = read_points(args.data, excluded, excluded_files, errors)
    built = {raw.rsplit('"', 2)[-2] for path in args.built
             for raw in path.read_text(errors="replace").splitlines() if raw.startswith("S ")}
    for name, counts in sorted(points.items()):
        if name not in args.files and (counts["line"][1] or counts["branch"][1]):
            errors.append(f"{name} has line or branch points but is neither listed nor excluded")

    out = [f"{'file':<32}{'lines':>14}{'':>8}{'branches':>14}{'':>8}"]
    totals = {"line": [0, 0], "branch": [0, 0]}
    missing = 0
    for name in sorted(args.files):
        counts = points.get(name, {})
        line, branch = counts.get("line", [0, 0]), counts.get("branch", [0, 0])
        for kind, value in (("line", line), ("branch", branch)):
            totals[kind] = [totals[kind][0] + value[0], totals[kind][1] + value[1]]
        note = ""
        if not line[1] and not branch[1]:
            note = "  no coverage points (no procedural code or condition)" if name in built \
                else "  not built by any bench"
            missing += name not in built
        out.append(row(name, line, branch) + note)
    line, branch = totals["line"], totals["branch"]
    if line[1] == 0:
        errors.append(f"no line coverage points for the RTL files in {args.data}")
    out.append(row("total", line, branch))
    for (name, number), reason in sorted(excluded.items()):
        count = len(dropped.get((name, number), ()))
        out.append(f"excluded {name}:{number}, {count} point{'' if count == 1 else 's'}: {reason}")
    for pattern, reason in excluded_files.items():
        count = len(dropped.get(pattern, ()))
        out.append(f"excluded {pattern}, {count} point{'' if count == 1 else 's'}: {reason}")
    if missing:
        out.append(f"{missing} of {len(args.files)} files were not built by any bench and are not in the total")
    user = [sum(counts["user"][i] for counts in points.values()) for i in (0, 1)]
    out.append(f"cover properties hit: {user[0]}/{user[1]} ({percent(*user).strip()})" if user[1]
               else "cover properties: none in the design")
    out.append("lines are Verilator's statement-block points and branches the arms of if, case and ?:, "
               "each merged over the instances and parameterizations that share its source position")
    for kind, (hit, total) in totals.items():
        if total and 100.0 * hit / total < args.goal:
            errors.append(f"{kind} coverage {percent(hit, total).strip()} is below the {args.goal:g}% goal")

    # cover points of the test plan, summed over the benches' exports
    hits = {name: {str(value): 0 for value in bins} for name, (bins, _) in POINTS.items()}
    for path in args.cover_points:
        try:
            data = yaml.safe_load(path.read_text()) or {}
        except yaml.YAMLError as error:
            errors.append(f"{path}: {error}")
            continue
        for name, entry in data.items():
            if name not in hits or not isinstance(entry, dict):
                continue
            for value, count in (entry.get("bins:_hits") or {}).items():
                if str(value) not in hits[name]:
                    errors.append(f"{path}: bin {str(value)!r} of {name} is not in the list of cover points")
                    continue
                hits[name][str(value)] += int(count)
    out.append("")
    out.append(f"cover points, summed over {len(args.cover_points)} bench exports:")
    for name, (bins, meaning) in POINTS.items():
        missed = [str(value) for value in bins if hits[name][str(value)] == 0]
        counts = ", ".join(f"{value} {hits[name][str(value)]}" for value in bins)
        out.append(f"  {name:<30}{'missed' if missed else 'hit':<8}{counts}")
        errors.extend(f"cover point {name} bin '{value}' was not hit ({meaning})" for value in missed)
    out.extend(f"error: {error}" for error in errors)

    text = "\n".join(out) + "\n"
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(text)
    print(text, end="")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
