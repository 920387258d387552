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
KNOWN = ROOT / "dv" / "known_failures.txt"
PROOFS = ROOT / "dv" / "equiv"


def read_table(path):
    rows = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        fields = raw.split("\t")
        if not raw.strip() or raw.startswith("#") or fields[0] == "id":
            continue
        if len(fields) < len(COLUMNS) - 1:
            raise SystemExit(f"{path}:{number}: expected {len(COLUMNS)} tab-separated columns")
        row = dict(zip(COLUMNS, fields + [""]))
        row["line"] = int(row["line"])
        rows.append(row)
    return rows


def removed_ids(path):
    return set(re.findall(r"^# removed (M\d+)", path.read_text(), flags=re.M))


def judge(sim, bench):
    status = (sim / "sim.status").read_text().strip() if (sim / "sim.status").is_file() else ""
    if status in ("124", "137"):
        return "time-out", "the bench hit its wall-clock limit"
    if not (sim / "cocotb_results.xml").is_file() or not (sim / "results.xml").is_file():
        return "no-build", "the bench started no test (see make.log and sim.log)"
    cases = read_cases(sim / "results.xml")
    if not cases:
        return "no-build", "the bench ran no test"
    known, _ = read_known(KNOWN, {bench})
    failed = [(name, message) for name, outcome, message in cases if outcome == "failed" and (bench, name) not in known]
    if failed:
        return "killed", f"{len(failed)} failed, first {failed[0][0]}: {failed[0][1]}"[:300]
    listed = sum(outcome == "failed" for _, outcome, _ in cases)
    return "survived", f"{len(cases) - listed} tests passed" + (f", {listed} listed known failures failed" if listed else "")


def write_verdict(folder, verdict, detail, elapsed=0.0):
    (folder / "verdict.txt").write_text(f"{verdict}\t{elapsed:.0f}\t{detail}\n")


def read_verdict(folder):
    path = folder / "verdict.txt"
    if not path.is_file():
        return "not run", 0, "no verdict was written"
    verdict, elapsed, detail = path.read_text().rstrip("\n").split("\t", 2)
    return verdict, int(elapsed), detail


def run(args):
    rows = {row["id"]: row for row in read_table(args.table)}
    if args.id not in rows:
        raise SystemExit(f"no row {args.id} in {args.table}")
    row = rows[args.id]

    # a copy of rtl/ with the row applied, beside links to everything else
    folder = args.build / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    (folder / "build").mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    for name in ("Makefile", "dv", "tools"):
        (folder / name).symlink_to(ROOT / name)
    target = folder / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    if row["line"] > len(lines) or lines[row["line"] - 1].strip() != row["old"]:
        moved = [str(number) for number, text in enumerate(lines, start=1) if text.strip() == row["old"]]
        where = f", the text is now on line {', '.join(moved)}" if moved else ""
        write_verdict(folder, "line gone", f"{row['file']}:{row['line']} no longer holds the old text{where}")
    else:
        original = lines[row["line"] - 1]
        lines[row["line"] - 1] = original[: len(original) - len(original.lstrip())] + row["new"] + "\n"
        target.write_text("".join(lines))

        # the bench in the copy, on the environment of the calling make, which it never rebuilds
        environment = {name: value for name, value in os.environ.items()
                       if not name.startswith(("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "MAKE_TERM"))}
        started = time.monotonic()
        with (folder / "make.log").open("w") as log:
            subprocess.run(["make", "--no-print-directory", "-C", str(folder), f"VENV={args.venv}",
                            "-o", f"{args.venv}/installed.txt", f"sim-{row['bench']}"],
                           stdout=log, stderr=subprocess.STDOUT, env=environment)
        write_verdict(folder, *judge(folder / "build" / "sim" / row["bench"], row["bench"]),
                      time.monotonic() - started)
    print(f"{row['id']}: {read_verdict(folder)[0]}")
    return 0


# the bench's own run on the unchanged design, from make test
def baseline(args):
    folder = args.build / f"clean-{args.bench}"
    folder.mkdir(parents=True, exist_ok=True)
    verdict, detail = judge(args.sim / args.bench, args.bench)
    verdict = "passed" if verdict == "survived" else verdict
    write_verdict(folder, verdict, detail)
    print(f"clean {args.bench}: {verdict}")
    return 0


def report(args):
    rows = read_table(args.table)
    lines = []
    problems = [] if rows else [f"{args.table} holds no rows"]
    for bench in sorted({row["bench"] for row in rows}):
        verdict, elapsed, detail = read_verdict(args.build / f"clean-{bench}")
        lines.append(f"{'clean':<5} {bench:<10} {verdict:<10} {elapsed:>5}s  {detail}")
        if verdict != "passed":
            problems.append(f"bench {bench} does not pass on the unchanged copy, so its rows prove nothing")

    counts = {}
    for row in rows:
        verdict, elapsed, detail = read_verdict(args.build / row["id"])
        proof = PROOFS / f"{row['id']}.eqy"
        if verdict == "survived" and proof.is_file():
            # eqy leaves one empty file named after its result in its work folder
            found = [name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
                     if (args.equiv / row["id"] / name).is_file()]
            status = found[0] if len(found) == 1 else "without a single result" if found else "without a result"
            if status == "PASS":
                verdict, detail = "equivalent", f"proved equal to the unchanged design from reset by {proof.relative_to(ROOT)}"
            else:
                verdict, detail = "unproved", f"{proof.relative_to(ROOT)} ended {status}, which is no proof"
        elif verdict == "survived" and row["waiver"]:
            verdict, detail = "waived", row["waiver"]
        counts[verdict] = counts.get(verdict, 0) + 1
        lines.append(f"{row['id']:<5} {row['bench']:<10} {verdict:<10} {elapsed:>5}s  "
                     f"{row['file']}:{row['line']} {row['operator']} ({row['class']})  {detail}")
        if verdict not in ("killed", "equivalent", "waived"):
            problems.append(f"{row['id']} {verdict}")
    if counts.get("waived", 0) > 2:
        problems.append(f"{counts['waived']} rows are waived, at most two may be")

    lines.append("mutants: " + ", ".join(f"{counts[name]} {name}" for name in sorted(counts)) + f" of {len(rows)}")
    lines.extend(f"error: {problem}" for problem in problems)
    text = "\n".join(lines) + "\n"
    args.build.mkdir(parents=True, exist_ok=True)
    (args.build / "summary.txt").write_text(text)
    print(text, end="")
    return 1 if problems else 0


def prune(args):
    """take out the rows whose last run found their line gone or could not build them"""
    kept, removed = [], []
    for raw in args.table.read_text().splitlines(keepends=True):
        fields = raw.rstrip("\n").split("\t")
        verdict, _, detail = read_verdict(args.build / fields[0]) if re.fullmatch(r"M\d+", fields[0]) else ("", 0, "")
        if verdict in ("line gone", "no-build"):
            removed.append(f"# removed {fields[0]} ({fields[1]}, {fields[2]}:{fields[3]}): {verdict}, {detail}\n")
        else:
            kept.append(raw)
    if removed:
        args.table.write_text("".join(kept + removed))
    print("".join(removed) or "no row to remove", end="" if removed else "\n")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Run the one-line faults of the table on copies of rtl/.")
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants.tsv")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--venv", type=Path, default=ROOT / "build" / "venv")
    parser.add_argument("--sim", type=Path, default=ROOT / "build" / "sim")
    parser.add_argument("--equiv", type=Path, default=ROOT / "build" / "equiv")
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("run", help="apply one row to a copy and run its bench")
    command.add_argument("id")
    command.set_defaults(handler=run)
    command = commands.add_parser("baseline", help="judge a bench's run on the unchanged design")
    command.add_argument("bench")
    command.set_defaults(handler=baseline)
    commands.add_parser("prune", help="remove the rows that did not build or whose line is gone").set_defaults(handler=prune)
    commands.add_parser("report", help="print every verdict and fail unless each row is killed, proved or waived") \
        .set_defaults(handler=report)
    args = parser.parse_args()
    args.table, args.build, args.venv = args.table.resolve(), args.build.resolve(), args.venv.resolve()
    args.sim, args.equiv = args.sim.resolve(), args.equiv.resolve()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
