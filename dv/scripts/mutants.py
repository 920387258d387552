#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

from check_results import read_cases, read_known

ROOT = Path(__file__).resolve().parents[2]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "class", "bench", "waiver"]
TIMEOUT_STATUS = {124, 137}
HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that dv/scripts/mutants.py applies to a",
    "# copy of rtl/ under build/mutants/, never to the product, and runs against the listed bench,",
    "# which must fail. A row leaves the table only if it does not build or its line is gone.",
    "# A row is control where its fault changes a condition or a state, enable, count, valid, flag",
    "# or fault signal, and data otherwise. The waiver column holds the reason where a surviving",
    "# row is accepted (at most two).",
]

# operators in the order in which they are tried on a line
OPERATORS = [
    "eq_ne",
    "lt_le",
    "gt_ge",
    "and_or_logical",
    "and_or_bitwise",
    "plus_minus",
    "const_bit",
    "drop_not",
    "swap_ternary",
    "negate_if",
    "reset_value",
    "off_by_one",
]
CONDITION_OPERATORS = {"eq_ne", "lt_le", "gt_ge", "and_or_logical", "negate_if", "off_by_one"}
CONTROL_WORDS = set(
    """
    state stage fsm ctrl count cnt counter timer dwell ptr index idx valid vld en enable req ack busy
    pend pending flag fault latch kill lock hold ready start stop stopping restart upd update commit
    mask sel select done err error mismatch trip hiccup retry run good pg strobe stb load wr rd write
    read blank arm armed hit match ok stuck timeout alarm warn irq scrub repair seen accept take
    shutdown first last fire apply tick edge rise rose fall fell wrap expire trigger head seq
    """.split()
)

TOKEN = re.compile(
    r"\s+|"
    r"(?P<number>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+(\.\d+)?)|"
    r"(?P<name>[A-Za-z_$][\w$]*)|"
    r"(?P<op><<<|>>>|===|!==|<<|>>|<=|>=|==|!=|&&|\|\||~&|~\||~\^|\^~|\+:|-:|->|[-+*/%<>!~&|^?:(){}\[\],;=@#.'])"
)

SKIP_LINE = re.compile(
    r"^\s*(`|module\b|endmodule\b|input\b|output\b|inout\b|parameter\b|localparam\b|integer\b|genvar\b|"
    r"function\b|endfunction\b|generate\b|endgenerate\b|for\b|always\b|initial\b|case\b|casez\b|"
    r"endcase\b|default\b|begin\b|end\b|else\s*(begin)?\s*$|\)|\.)"
)
DECLARATION_ONLY = re.compile(r"^\s*(wire|reg)\b[^=]*;\s*$")
ASSIGNMENT = re.compile(
    r"^\s*(assign\s+)?((wire|reg)\s+(signed\s+)?(\[[^\]]*\]\s*)?)?"
    r"(?P<lhs>[A-Za-z_][\w]*)(\s*\[[^\]]*\])*\s*(?P<op><=|=)(?!=)\s*"
)
IF_LINE = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")
RESET_PARAMETER = re.compile(r"^\s*\.RESET_VALUE\((?P<value>.*)\)\s*,?\s*$")
GENERATE_LABEL = re.compile(r"\bbegin\s*:\s*\w+")
RESET_CONDITION = re.compile(r"^\s*if\s*\(\s*(!|~)\s*rst_n\s*\)\s*begin\b")


# table
def read_table(path):
    rows = []
    if not path.is_file():
        return rows
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) < len(COLUMNS) - 1:
            raise SystemExit(f"{path}:{number}: expected {len(COLUMNS)} tab-separated columns")
        fields += [""] * (len(COLUMNS) - len(fields))
        row = dict(zip(COLUMNS, fields))
        row["line"] = int(row["line"])
        rows.append(row)
    return rows


def removed_ids(path):
    if not path.is_file():
        return set()
    return set(re.findall(r"^# removed (M\d+)", path.read_text(), flags=re.M))


def read_units(path):
    units = {}
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.split("#", 1)[0].split()
        if not line:
            continue
        if len(line) < 4:
            raise SystemExit(f"{path}:{number}: expected 'unit control data bench file...'")
        name, control, data, bench, *files = line
        units[name] = {"control": int(control), "data": int(data), "bench": bench, "files": files}
    return units


# lexing and candidate faults
def tokens(code):
    out = []
    position = 0
    while position < len(code):
        match = TOKEN.match(code, position)
        if not match:
            return None
        if match.lastgroup:
            out.append((match.lastgroup, match.group(match.lastgroup), match.start(), match.end()))
        position = match.end()
    return out


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def balanced_end(code, open_index):
    depth = 0
    for index in range(open_index, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def expression_region(code):
    """span of the line that holds an expression, the name it drives, and whether it is a condition"""
    match = IF_LINE.match(code)
    if match:
        start = code.index("(", match.end() - 1)
        end = balanced_end(code, start)
        if end is None:
            return None
        return start + 1, end, "", True
    match = ASSIGNMENT.match(code)
    if match and code.rstrip().endswith(";"):
        return match.end(), len(code.rstrip()) - 1, match.group("lhs"), False
    return None


def replace(code, start, end, text):
    return code[:start] + text + code[end:]


def is_operand_end(token):
    kind, text = token[0], token[1]
    return kind in ("number", "name") or text in (")", "]", "}")


def literal_plus(text, step):
    match = re.fullmatch(r"(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", text)
    if match:
        width, signed, base, digits = match.groups()
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix) + step
        if value < 0 or (width and value >= 1 << int(width)):
            return None
        formatted = {2: format(value, "b"), 8: format(value, "o"), 10: str(value), 16: format(value, "x")}[radix]
        return f"{width}'{signed}{base}{formatted}"
    if re.fullmatch(r"\d+", text):
        value = int(text) + step
        return str(value) if value >= 0 else None
    return None


def reset_fill(value):
    """{W{1'b0}} becomes {{(W - 1){1'b0}}, 1'b1}"""
    fill = re.fullmatch(r"\{(?P<width>.+)\{1'b0\}\}", value)
    if not fill:
        return None
    return f"{{{{({fill.group('width').strip()} - 1){{1'b0}}}}, 1'b1}}"


def replication_counts(lexed):
    """token indices inside the parenthesized count of a replication, as in {(W - 1) {1'b0}}"""
    inside = set()
    for index, token in enumerate(lexed):
        if token[1] != "(" or index == 0 or lexed[index - 1][1] != "{":
            continue
        depth = 0
        for close in range(index, len(lexed)):
            depth += {"(": 1, ")": -1}.get(lexed[close][1], 0)
            if depth == 0:
                break
        if close + 1 < len(lexed) and lexed[close + 1][1] == "{":
            inside.update(range(index, close + 1))
    return inside


def candidate_faults(text, in_reset, instance=""):
    """every (operator, new line, drives, condition) that applies to one source line"""
    code = code_part(text)
    indent = code[: len(code) - len(code.lstrip())]
    if not code.strip() or "rst_n" in code:
        return []

    match = RESET_PARAMETER.match(code)
    if match:
        value = match.group("value").strip()
        new_value = reset_fill(value)
        if new_value:
            return [("reset_value", indent + code.strip().replace(value, new_value, 1), instance, False)]
        bumped = literal_plus(value, 1)
        if bumped:
            return [("reset_value", indent + code.strip().replace(value, bumped, 1), instance, False)]
        return []

    if not IF_LINE.match(code) and (SKIP_LINE.match(code) or DECLARATION_ONLY.match(code)):
        return []
    if GENERATE_LABEL.search(code):
        return []
    region = expression_region(code)
    if region is None:
        return []
    start, end, drives, condition = region
    lexed = tokens(code[start:end])
    if lexed is None:
        return []
    lexed = [(kind, value, begin + start, finish + start) for kind, value, begin, finish in lexed]

    counts = replication_counts(lexed)
    faults = []
    depth_square = 0
    depth_any = 0
    top_question = []
    top_colon = []
    previous = None
    for index, token in enumerate(lexed):
        kind, value, begin, finish = token
        if value == "[":
            depth_square += 1
        elif value == "]":
            depth_square -= 1
        if value in "([{" and kind == "op":
            depth_any += 1
        elif value in ")]}" and kind == "op":
            depth_any -= 1
        if (depth_square > 0 and value != "[") or index in counts:
            previous = token
            continue
        binary = previous is not None and is_operand_end(previous)
        swaps = {
            "==": ("eq_ne", "!="),
            "!=": ("eq_ne", "=="),
            "<": ("lt_le", "<="),
            "<=": ("lt_le", "<"),
            ">": ("gt_ge", ">="),
            ">=": ("gt_ge", ">"),
            "&&": ("and_or_logical", "||"),
            "||": ("and_or_logical", "&&"),
        }
        if kind == "op" and value in swaps:
            operator, new = swaps[value]
            faults.append((operator, replace(code, begin, finish, new)))
            following = lexed[index + 1] if index + 1 < len(lexed) else None
            if following and value not in ("&&", "||"):
                if following[0] == "number":
                    step = -1 if literal_plus(following[1], -1) else 1
                    bumped = literal_plus(following[1], step)
                    if bumped:
                        faults.append(("off_by_one", replace(code, following[2], following[3], bumped)))
                elif following[0] == "name" and re.fullmatch(r"[A-Z][A-Z0-9_]*", following[1]):
                    after = lexed[index + 2] if index + 2 < len(lexed) else None
                    if after is None or after[1] not in ("[", "("):
                        new_name = f"({following[1]} - 1)"
                        faults.append(("off_by_one", replace(code, following[2], following[3], new_name)))
        elif kind == "op" and value in ("&", "|") and binary:
            faults.append(("and_or_bitwise", replace(code, begin, finish, "|" if value == "&" else "&")))
        elif kind == "op" and value in ("+", "-") and binary:
            faults.append(("plus_minus", replace(code, begin, finish, "-" if value == "+" else "+")))
        elif kind == "number" and value in ("1'b0", "1'b1"):
            operator = "reset_value" if in_reset else "const_bit"
            faults.append((operator, replace(code, begin, finish, "1'b1" if value == "1'b0" else "1'b0")))
        elif kind == "op" and value in ("~", "!") and not binary:
            faults.append(("drop_not", replace(code, begin, finish, ""), value == "!"))
        elif kind == "op" and value == "?" and depth_any == 0:
            top_question.append(token)
        elif kind == "op" and value == ":" and depth_any == 0:
            top_colon.append(token)
        previous = token

    if in_reset and not condition and drives:
        value = code[start:end].strip()
        new_value = reset_fill(value)
        if new_value:
            faults.append(("reset_value", replace(code, start, end, new_value)))
        else:
            bumped = literal_plus(value, 1)
            if bumped and value not in ("1'b0", "1'b1"):
                faults.append(("reset_value", replace(code, start, end, bumped)))

    if len(top_question) == 1 and len(top_colon) == 1 and top_question[0][2] < top_colon[0][2]:
        question, colon = top_question[0], top_colon[0]
        first = code[question[3] : colon[2]].strip()
        second = code[colon[3] : end].strip()
        if first and second and first != second:
            swapped = code[: question[3]] + f" {second} :" + f" {first}" + code[end:]
            faults.append(("swap_ternary", swapped))

    if condition:
        inner = code[start:end]
        faults.append(("negate_if", replace(code, start, end, f"!({inner})")))

    result = []
    seen = set()
    for fault in faults:
        operator, new_code = fault[0], fault[1]
        logical = condition or (len(fault) > 2 and fault[2])
        new_code = indent + new_code.strip()
        if new_code.strip() == code.strip() or new_code in seen:
            continue
        seen.add(new_code)
        result.append((operator, new_code, drives, logical))
    result.sort(key=lambda fault: OPERATORS.index(fault[0]))
    return result


def instance_names(lines):
    """the instance that each '.RESET_VALUE(...)' line belongs to, from the following ') u_name (' line"""
    names = {}
    for number, text in enumerate(lines, start=1):
        if RESET_PARAMETER.match(code_part(text)):
            for following in lines[number : number + 20]:
                match = re.match(r"^\s*\)\s*(\w+)\s*\(", following)
                if match:
                    names[number] = re.sub(r"^u_", "", match.group(1))
                    break
    return names


def reset_lines(lines):
    """line numbers inside an 'if (!rst_n) begin ... end' branch"""
    inside = set()
    depth = None
    for number, text in enumerate(lines, start=1):
        code = code_part(text)
        opens = len(re.findall(r"\bbegin\b", code))
        closes = len(re.findall(r"\bend\b", code))
        if depth is None:
            if RESET_CONDITION.match(code):
                depth = opens - closes
            continue
        depth += opens - closes
        if depth <= 0:
            depth = None
            continue
        inside.add(number)
    return inside


def classify(operator, drives, logical):
    if logical or operator in CONDITION_OPERATORS:
        return "control"
    words = re.split(r"_|(?<=[a-z])(?=\d)", drives.lower())
    return "control" if CONTROL_WORDS.intersection(words) else "data"


def shuffled(items, seed):
    completed = subprocess.run(
        ["bash", "-c", 'shuf --random-source=<(yes -- "$1")', "shuffle", seed],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return completed.stdout.splitlines()


# draw
def draw(args):
    units = read_units(args.units)
    selected = args.unit or [name for name in units if units[name]["bench"] != "-"]
    unknown = [name for name in selected if name not in units]
    if unknown:
        raise SystemExit(f"unknown units: {' '.join(unknown)}")
    rows = read_table(args.table)
    used = {(row["file"], row["line"]) for row in rows}
    taken = {row["id"] for row in rows} | removed_ids(args.table)
    next_number = max((int(name[1:]) for name in taken), default=0) + 1

    added = []
    for name in selected:
        unit = units[name]
        if unit["bench"] == "-" or not unit["files"]:
            raise SystemExit(f"unit {name} has no bench or no files yet")
        need = {"control": unit["control"], "data": unit["data"]}
        for row in rows:
            if row["unit"] == name:
                need[row["class"]] -= 1
        if need["control"] <= 0 and need["data"] <= 0:
            continue

        candidates = {}
        for file in unit["files"]:
            lines = (ROOT / file).read_text().splitlines()
            in_reset = reset_lines(lines)
            instances = instance_names(lines)
            for number, text in enumerate(lines, start=1):
                if (file, number) in used:
                    continue
                faults = candidate_faults(text, number in in_reset, instances.get(number, ""))
                if faults:
                    candidates[f"{file}:{number}"] = (file, number, text, faults)

        for key in shuffled(sorted(candidates), args.seed):
            file, number, text, faults = candidates[key]
            pick = int(shuffled([str(index) for index in range(len(faults))], f"{args.seed}:{key}")[0])
            operator, new_code, drives, condition = faults[pick]
            kind = classify(operator, drives, condition)
            if need[kind] <= 0:
                continue
            need[kind] -= 1
            row = {
                "id": f"M{next_number:02d}",
                "unit": name,
                "file": file,
                "line": number,
                "old": text.strip(),
                "new": new_code.strip(),
                "operator": operator,
                "class": kind,
                "bench": unit["bench"],
                "waiver": "",
            }
            next_number += 1
            added.append(row)
            if need["control"] <= 0 and need["data"] <= 0:
                break
        if need["control"] > 0 or need["data"] > 0:
            raise SystemExit(f"unit {name}: not enough candidate lines ({need} still needed)")

    if not added:
        print("nothing to draw: every selected unit has its share")
        return 0
    new_table = not args.table.is_file()
    with args.table.open("a") as table:
        if new_table:
            table.write("\n".join(HEADER) + "\n")
            table.write("\t".join(COLUMNS) + "\n")
        table.write(f"# draw with seed {args.seed}: {' '.join(selected)}\n")
        for row in added:
            table.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
            print(f"{row['id']} {row['unit']:<8} {row['file']}:{row['line']} {row['operator']} {row['class']}")
    return 0


# run
def clean_environment():
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "MAKE_TERMOUT", "MAKE_TERMERR"):
        environment.pop(name, None)
    return environment


def prepare_copy(folder):
    if folder.exists():
        shutil.rmtree(folder)
    (folder / "build").mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    for name in ("Makefile", "dv", "tools"):
        (folder / name).symlink_to(ROOT / name)
    (folder / "build" / "venv").symlink_to(ROOT / "build" / "venv")


def run_bench(folder, bench, known_path):
    started = time.monotonic()
    with (folder / "make.log").open("w") as log:
        subprocess.run(
            ["make", "--no-print-directory", "-C", str(folder), f"sim-{bench}"],
            stdout=log,
            stderr=subprocess.STDOUT,
            env=clean_environment(),
        )
    elapsed = time.monotonic() - started
    sim = folder / "build" / "sim" / bench
    status_text = (sim / "sim.status").read_text().strip() if (sim / "sim.status").is_file() else ""
    status = int(status_text) if status_text.isdigit() else None
    if status in TIMEOUT_STATUS:
        return "time-out", "the bench hit its wall-clock limit", elapsed
    if not (sim / "cocotb_results.xml").is_file() or not (sim / "results.xml").is_file():
        return "no-build", "the bench started no test (see make.log and sim.log)", elapsed
    known, _ = read_known(known_path, {bench})
    cases = read_cases(sim / "results.xml")
    if not cases:
        return "no-build", "the bench ran no test", elapsed
    failed = [(name, message) for name, outcome, message in cases if outcome == "failed" and (bench, name) not in known]
    if failed:
        name, message = failed[0]
        detail = f"{len(failed)} failed, first {name}: {message}"
        return "killed", detail[:300], elapsed
    listed = sum(1 for name, outcome, _ in cases if outcome == "failed")
    detail = f"{len(cases) - listed} tests passed" + (f", {listed} listed known failures failed" if listed else "")
    return "survived", detail, elapsed


def write_verdict(folder, verdict, detail, elapsed):
    (folder / "verdict.txt").write_text(f"{verdict}\t{elapsed:.0f}\t{detail}\n")


def run(args):
    rows = {row["id"]: row for row in read_table(args.table)}
    if args.id not in rows:
        raise SystemExit(f"no row {args.id} in {args.table}")
    row = rows[args.id]
    folder = args.build / row["id"]
    prepare_copy(folder)
    target = folder / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    if row["line"] > len(lines) or lines[row["line"] - 1].strip() != row["old"]:
        moved = [number for number, text in enumerate(lines, start=1) if text.strip() == row["old"]]
        where = f", the text is now on line {', '.join(map(str, moved))}" if moved else ""
        write_verdict(folder, "line gone", f"{row['file']}:{row['line']} no longer holds the old text{where}", 0)
    else:
        original = lines[row["line"] - 1]
        indent = original[: len(original) - len(original.lstrip())]
        lines[row["line"] - 1] = indent + row["new"] + "\n"
        target.write_text("".join(lines))
        verdict, detail, elapsed = run_bench(folder, row["bench"], args.known)
        write_verdict(folder, verdict, detail, elapsed)
    print(f"{row['id']}: {(folder / 'verdict.txt').read_text().split(chr(9))[0]}")
    return 0


def baseline(args):
    folder = args.build / f"clean-{args.bench}"
    prepare_copy(folder)
    verdict, detail, elapsed = run_bench(folder, args.bench, args.known)
    if verdict == "survived":
        verdict = "passed"
    write_verdict(folder, verdict, detail, elapsed)
    print(f"clean {args.bench}: {verdict}")
    return 0


def read_verdict(folder):
    path = folder / "verdict.txt"
    if not path.is_file():
        return "not run", 0, "no verdict was written"
    verdict, elapsed, detail = path.read_text().rstrip("\n").split("\t", 2)
    return verdict, int(elapsed), detail


def report(args):
    rows = read_table(args.table)
    lines = []
    problems = []
    if not rows:
        problems.append(f"{args.table} holds no rows")
    for bench in sorted({row["bench"] for row in rows}):
        verdict, elapsed, detail = read_verdict(args.build / f"clean-{bench}")
        lines.append(f"{'clean':<5} {bench:<10} {verdict:<10} {elapsed:>5}s  {detail}")
        if verdict != "passed":
            problems.append(f"bench {bench} does not pass on the unchanged copy, so its rows prove nothing")

    counts = {}
    waived = 0
    for row in rows:
        verdict, elapsed, detail = read_verdict(args.build / row["id"])
        if verdict == "survived" and row["waiver"]:
            verdict = "waived"
            waived += 1
            detail = row["waiver"]
        counts[verdict] = counts.get(verdict, 0) + 1
        lines.append(
            f"{row['id']:<5} {row['bench']:<10} {verdict:<10} {elapsed:>5}s  "
            f"{row['file']}:{row['line']} {row['operator']} ({row['class']})  {detail}"
        )
        if verdict not in ("killed", "waived"):
            problems.append(f"{row['id']} {verdict}")
    if waived > 2:
        problems.append(f"{waived} rows are waived, at most two may be")

    lines.append("mutants: " + ", ".join(f"{counts[name]} {name}" for name in sorted(counts)) + f" of {len(rows)}")
    lines.extend(f"error: {problem}" for problem in problems)
    text = "\n".join(lines) + "\n"
    args.build.mkdir(parents=True, exist_ok=True)
    (args.build / "summary.txt").write_text(text)
    print(text, end="")
    return 1 if problems else 0


def prune(args):
    """take out the rows whose last run found their line gone or could not build them"""
    text = args.table.read_text().splitlines(keepends=True)
    kept = []
    removed = []
    for raw in text:
        fields = raw.rstrip("\n").split("\t")
        if re.fullmatch(r"M\d+", fields[0]):
            verdict, _, detail = read_verdict(args.build / fields[0])
            if verdict in ("line gone", "no-build"):
                removed.append(f"# removed {fields[0]} ({fields[1]}, {fields[2]}:{fields[3]}): {verdict}, {detail}\n")
                continue
        kept.append(raw)
    if not removed:
        print("no row to remove")
        return 0
    args.table.write_text("".join(kept + removed))
    for line in removed:
        print(line, end="")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Draw one-line faults into the table and run them on copies of rtl/.")
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants.tsv")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--known", type=Path, default=ROOT / "dv" / "known_failures.txt")
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("draw", help="append rows for units below their share")
    command.add_argument("--units", type=Path, default=ROOT / "dv" / "mutant_units.txt")
    command.add_argument("--seed", required=True)
    command.add_argument("unit", nargs="*")
    command.set_defaults(handler=draw)

    command = commands.add_parser("run", help="apply one row to a copy and run its bench")
    command.add_argument("id")
    command.set_defaults(handler=run)

    command = commands.add_parser("baseline", help="run a bench on an unchanged copy")
    command.add_argument("bench")
    command.set_defaults(handler=baseline)

    command = commands.add_parser("prune", help="remove the rows that did not build or whose line is gone")
    command.set_defaults(handler=prune)

    command = commands.add_parser("report", help="print every verdict and fail unless each row is killed or waived")
    command.set_defaults(handler=report)

    args = parser.parse_args()
    args.table = args.table.resolve()
    args.build = args.build.resolve()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
