#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from pathlib import Path

from mutants import read_table, removed_ids

ROOT = Path(__file__).resolve().parents[2]

# fixed operator list, tried in this order on a drawn line: name, pattern, replacement, class
OPERATORS = [
    ("eq_ne", r" == ", " != ", "control"),
    ("ne_eq", r" != ", " == ", "control"),
    ("and_or_logical", r" && ", " || ", "control"),
    ("or_and_logical", r" \|\| ", " && ", "control"),
    ("negate_if", r"\bif \((.+)\) begin$", r"if (!(\1)) begin", "control"),
    ("lt_ge", r" < ", " >= ", "control"),
    ("gt_le", r" > ", " <= ", "control"),
    ("plus_minus", r" \+ ", " - ", "data"),
    ("minus_plus", r" - ", " + ", "data"),
    ("and_or_bitwise", r" & ", " | ", "data"),
    ("or_and_bitwise", r" \| ", " & ", "data"),
    ("const_bit", r"1'b0", "1'b1", "data"),
    ("const_bit", r"1'b1", "1'b0", "data"),
]
CONTROL_WORD = re.compile(
    r"(state|count|cnt|timer|dwell|valid|vld|_en\b|enable|pend|flag|fault|latch|kill|lock|hold|"
    r"ready|start|stop|commit|mask|sel|done|err|trip|hiccup|retry|run|strobe|load|arm|hit|match|"
    r"ok|timeout|warn|irq|scrub|repair|fire|apply|wrap|upd)",
    re.I,
)
RESET_BRANCH = re.compile(r"\bif\s*\(\s*[!~]\s*rst_n\s*\)")
SKIP = re.compile(r"^(`|//|module|endmodule|input|output|parameter|localparam|integer|genvar|function|"
                  r"endfunction|generate|endgenerate|for\b|always|initial|case|endcase|default|begin|end\b|"
                  r"else\s*(begin)?$|\)|\.)")


def fault(text):
    code = text.split("//", 1)[0].rstrip()
    stripped = code.strip()
    if not stripped or SKIP.match(stripped) or not (stripped.endswith(";") or stripped.startswith("if")):
        return None
    for name, pattern, replacement, kind in OPERATORS:
        new, hits = re.subn(pattern, replacement, stripped, count=1)
        if hits:
            target = stripped.split("=", 1)[0]
            if kind == "data" and CONTROL_WORD.search(target):
                kind = "control"
            return name, new, kind
    return None


def shuffled(items, seed):
    script = 'shuf --random-source=<(yes -- "$1")'
    result = subprocess.run(["bash", "-c", script, "shuffle", seed], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description="Append mutant rows for units below their share.")
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants.tsv")
    parser.add_argument("--units", type=Path, default=ROOT / "dv" / "mutant_units.txt")
    parser.add_argument("--seed", required=True)
    parser.add_argument("unit", nargs="+")
    args = parser.parse_args()

    units = {}
    for raw in args.units.read_text().splitlines():
        fields = raw.split("#", 1)[0].split()
        if fields:
            units[fields[0]] = {"control": int(fields[1]), "data": int(fields[2]), "bench": fields[3],
                                "files": fields[4:]}
    rows = read_table(args.table)
    used = {(row["file"], row["line"]) for row in rows}
    taken = {row["id"] for row in rows} | removed_ids(args.table)
    number = max((int(name[1:]) for name in taken), default=0) + 1

    added = []
    for name in args.unit:
        unit = units[name]
        if unit["bench"] == "-":
            raise SystemExit(f"unit {name} has no passing bench yet")
        need = {"control": unit["control"], "data": unit["data"]}
        for row in rows:
            if row["unit"] == name:
                need[row["class"]] -= 1
        candidates = {}
        for file in unit["files"]:
            in_reset = False
            for line, text in enumerate((ROOT / file).read_text().splitlines(), start=1):
                # reset branches hold constants, not logic under test, so they are not drawn
                if RESET_BRANCH.search(text):
                    in_reset = True
                    continue
                if in_reset:
                    in_reset = not re.match(r"\s*end\b", text)
                    continue
                found = fault(text)
                if found and (file, line) not in used:
                    candidates[f"{file}:{line}"] = (file, line, text.strip(), *found)
        for key in shuffled(sorted(candidates), args.seed):
            file, line, old, operator, new, kind = candidates[key]
            if need[kind] <= 0:
                continue
            need[kind] -= 1
            added.append([f"M{number:02d}", name, file, line, old, new, operator, kind, unit["bench"], ""])
            number += 1
        if max(need.values()) > 0:
            raise SystemExit(f"unit {name}: not enough candidate lines, still needed {need}")

    with args.table.open("a") as table:
        table.write(f"# draw with seed {args.seed}: {' '.join(args.unit)}\n")
        for row in added:
            table.write("\t".join(str(field) for field in row) + "\n")
            print(" ".join(str(field) for field in row[:4] + row[6:8]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
