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
    "# or fault signal, and data otherwise. A surviving row passes only if dv/equiv/<id>.eqy proves",
    "# the changed copy equal to the design from reset, or if its waiver column holds the reason",
    "# it is accepted (at most two rows).",
]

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


# the copy uses the environment of the calling make and never rebuilds it
def run_bench(folder, bench, known_path, venv):
    started = time.monotonic()
    with (folder / "make.log").open("w") as log:
        subprocess.run(
            ["make", "--no-print-directory", "-C", str(folder), f"VENV={venv}", "-o", f"{venv}/installed.txt",
             f"sim-{bench}"],
            stdout=log,
            stderr=subprocess.STDOUT,
            env=clean_environment(),
        )
    elapsed = time.monotonic() - started
    return (*judge(folder / "build" / "sim" / bench, bench, known_path), elapsed)


def judge(sim, bench, known_path):
    status_text = (sim / "sim.status").read_text().strip() if (sim / "sim.status").is_file() else ""
    status = int(status_text) if status_text.isdigit() else None
    if status in TIMEOUT_STATUS:
        return "time-out", "the bench hit its wall-clock limit"
    if not (sim / "cocotb_results.xml").is_file() or not (sim / "results.xml").is_file():
        return "no-build", "the bench started no test (see make.log and sim.log)"
    known, _ = read_known(known_path, {bench})
    cases = read_cases(sim / "results.xml")
    if not cases:
        return "no-build", "the bench ran no test"
    failed = [(name, message) for name, outcome, message in cases if outcome == "failed" and (bench, name) not in known]
    if failed:
        name, message = failed[0]
        detail = f"{len(failed)} failed, first {name}: {message}"
        return "killed", detail[:300]
    listed = sum(1 for name, outcome, _ in cases if outcome == "failed")
    detail = f"{len(cases) - listed} tests passed" + (f", {listed} listed known failures failed" if listed else "")
    return "survived", detail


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
        verdict, detail, elapsed = run_bench(folder, row["bench"], args.known, args.venv)
        write_verdict(folder, verdict, detail, elapsed)
    print(f"{row['id']}: {(folder / 'verdict.txt').read_text().split(chr(9))[0]}")
    return 0


# the bench's own run on the unchanged design, from make test
def baseline(args):
    folder = args.build / f"clean-{args.bench}"
    folder.mkdir(parents=True, exist_ok=True)
    verdict, detail = judge(args.sim / args.bench, args.bench, args.known)
    if verdict == "survived":
        verdict = "passed"
    write_verdict(folder, verdict, detail, 0)
    print(f"clean {args.bench}: {verdict}")
    return 0


def read_verdict(folder):
    path = folder / "verdict.txt"
    if not path.is_file():
        return "not run", 0, "no verdict was written"
    verdict, elapsed, detail = path.read_text().rstrip("\n").split("\t", 2)
    return verdict, int(elapsed), detail


# eqy leaves one empty file named after its result in its work folder
def read_status(folder):
    found = [name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT") if (folder / name).is_file()]
    if len(found) != 1:
        return "without a single result" if found else "without a result"
    return found[0]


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
        proof = args.proofs / f"{row['id']}.eqy"
        if verdict == "survived" and proof.is_file():
            status = read_status(args.equiv / row["id"])
            if status == "PASS":
                verdict = "equivalent"
                detail = f"proved equal to the unchanged design from reset by {proof.relative_to(ROOT)}"
            else:
                verdict = "unproved"
                detail = f"{proof.relative_to(ROOT)} ended {status}, which is no proof"
        elif verdict == "survived" and row["waiver"]:
            verdict = "waived"
            waived += 1
            detail = row["waiver"]
        counts[verdict] = counts.get(verdict, 0) + 1
        lines.append(
            f"{row['id']:<5} {row['bench']:<10} {verdict:<10} {elapsed:>5}s  "
            f"{row['file']}:{row['line']} {row['operator']} ({row['class']})  {detail}"
        )
        if verdict not in ("killed", "equivalent", "waived"):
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
    parser = argparse.ArgumentParser(description="Run the one-line faults of the table on copies of rtl/.")
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants.tsv")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--known", type=Path, default=ROOT / "dv" / "known_failures.txt")
    parser.add_argument("--venv", type=Path, default=ROOT / "build" / "venv")
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("run", help="apply one row to a copy and run its bench")
    command.add_argument("id")
    command.set_defaults(handler=run)

    command = commands.add_parser("baseline", help="judge a bench's run on the unchanged design")
    command.add_argument("bench")
    command.add_argument("--sim", type=Path, default=ROOT / "build" / "sim")
    command.set_defaults(handler=baseline)

    command = commands.add_parser("prune", help="remove the rows that did not build or whose line is gone")
    command.set_defaults(handler=prune)

    command = commands.add_parser("report", help="print every verdict and fail unless each row is killed, proved or waived")
    command.add_argument("--proofs", type=Path, default=ROOT / "dv" / "equiv")
    command.add_argument("--equiv", type=Path, default=ROOT / "build" / "equiv")
    command.set_defaults(handler=report)

    args = parser.parse_args()
    args.table = args.table.resolve()
    args.build = args.build.resolve()
    args.venv = args.venv.resolve()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
