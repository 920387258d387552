#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

# one point per line: C '<key>\x02<value>\x01<key>\x02<value>...' <count>
POINT = re.compile(r"^C '(.*)' (\d+)$")
KINDS = ("line", "branch", "user")

# code that is not logic, named by file and the exact text of the line where its points start
EXCLUDED = [
    (
        "rtl/evr_recip_rom.v",
        "default: begin",
        "the table holds entries 0 to 59 and a 10-bit Vin code never addresses 60 to 63, "
        "so the default arm only completes the decode",
    ),
]


def excluded_lines(root):
    """(file, line) of every excluded start line, with its reason; a rule that finds no line is an error"""
    lines = {}
    errors = []
    for name, text, reason in EXCLUDED:
        path = root / name
        found = [number for number, raw in enumerate(path.read_text().splitlines(), start=1) if raw.strip() == text]
        if not found:
            errors.append(f"exclusion '{text}' matches no line of {name}")
        for number in found:
            lines[(name, str(number))] = reason
    return lines, errors


def read_points(path, excluded):
    """hit and total per file and kind, after merging the points of every instance and
    parameterization that share one source position, without the excluded points"""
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
    parser.add_argument("data", type=Path)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    excluded, errors = excluded_lines(Path.cwd())
    points, dropped, unparsed = read_points(args.data, excluded)
    built = read_built(args.built)
    errors += unparsed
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
    out.append(f"{'file':<28}{'lines':>14}{'':>8}{'branches':>14}{'':>8}")
    for name, line, branch, note in rows:
        out.append(
            f"{name:<28}{line[0]:>7}/{line[1]:<6}{percent(*line):>8}"
            f"{branch[0]:>7}/{branch[1]:<6}{percent(*branch):>8}"
            + (f"  {note}" if note else "")
        )
    line, branch = totals["line"], totals["branch"]
    user = [sum(counts["user"][0] for counts in points.values()), sum(counts["user"][1] for counts in points.values())]
    out.append(
        f"{'total':<28}{line[0]:>7}/{line[1]:<6}{percent(*line):>8}"
        f"{branch[0]:>7}/{branch[1]:<6}{percent(*branch):>8}"
    )
    for (name, line), reason in sorted(excluded.items()):
        count = len(dropped.get((name, line), ()))
        out.append(f"excluded {name}:{line}, {count} point{'' if count == 1 else 's'}: {reason}")
    missing = [name for name, _, _, note in rows if note == "not built by any bench"]
    if missing:
        out.append(f"{len(missing)} of {len(rows)} files were not built by any bench and are not in the total")
    if user[1]:
        out.append(f"cover properties hit: {user[0]}/{user[1]} ({percent(*user).strip()})")
    else:
        out.append("cover properties: none in the design")
    out.append(
        "lines are Verilator's statement-block points and branches the arms of if, case and ?:, "
        "each merged over the instances and parameterizations that share its source position; "
        f"the {args.goal:g}% goal for lines and branches is reported here and not yet enforced"
    )
    for error in errors:
        out.append(f"error: {error}")

    text = "\n".join(out) + "\n"
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(text)
    print(text, end="")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
