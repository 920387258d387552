#!/usr/bin/env python3
import argparse
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

OUTCOMES = ("passed", "failed", "known", "skipped")


def read_known(path, benches):
    known, problems = {}, []
    lines = path.read_text().splitlines() if path.is_file() else []
    for number, raw in enumerate(lines, start=1):
        parts = raw.split(None, 1)
        if not parts or parts[0].startswith("#"):
            continue
        if "::" not in parts[0] or len(parts) < 2:
            problems.append(f"{path}:{number}: expected 'bench::test  reason'")
        elif parts[0].split("::", 1)[0] in benches:
            known[tuple(parts[0].split("::", 1))] = parts[1].strip()
    return known, problems


def read_cases(path):
    """(name, outcome, first line of the message) of every test case"""
    cases = []
    for testcase in ET.parse(path).getroot().iter("testcase"):
        failure = testcase.find("failure")
        failure = testcase.find("error") if failure is None else failure
        if failure is not None:
            message = (failure.get("message") or failure.text or "").strip()
            cases.append((testcase.get("name"), "failed", message.splitlines()[0] if message else ""))
        else:
            cases.append((testcase.get("name"), "skipped" if testcase.find("skipped") is not None else "passed", ""))
    return cases


def main():
    parser = argparse.ArgumentParser(description="Summarize the JUnit results of the test benches.")
    parser.add_argument("--sim-dir", type=Path, required=True)
    parser.add_argument("--known", type=Path, required=True)
    parser.add_argument("--summary", type=Path, required=True)
    parser.add_argument("benches", nargs="+")
    args = parser.parse_args()

    known, errors = read_known(args.known, set(args.benches))
    totals = dict.fromkeys(OUTCOMES, 0)
    seen, notes = set(), []
    print(f"{'bench':<24}{'tests':>7}{'passed':>8}{'failed':>8}{'known':>7}{'skipped':>9}")
    for bench in args.benches:
        counts = dict.fromkeys(OUTCOMES, 0)
        results = args.sim_dir / bench / "results.xml"
        try:
            cases = read_cases(results)
        except (OSError, ET.ParseError) as error:
            errors.append(f"{bench}: no readable results file {results}: {error}")
            cases = []
            counts["failed"] = 1
        else:
            if not cases:
                errors.append(f"{bench}: ran no test")
        for name, outcome, message in cases:
            seen.add((bench, name))
            counts[outcome] += 1
            if (bench, name) in known:
                if outcome == "failed":
                    counts["known"] += 1
                    notes.append(f"known failure {bench}::{name}: {known[(bench, name)]}")
                else:
                    notes.append(f"listed as known failure but {outcome}: {bench}::{name}")
            elif outcome == "failed":
                errors.append(f"{bench}::{name} failed: {message}")
        totals = {outcome: totals[outcome] + counts[outcome] for outcome in OUTCOMES}
        print(f"{bench:<24}{len(cases):>7}{counts['passed']:>8}{counts['failed']:>8}{counts['known']:>7}"
              f"{counts['skipped']:>9}")
    notes += [f"listed as known failure but not run: {bench}::{test}" for bench, test in sorted(set(known) - seen)]
    for line in notes + [f"error: {error}" for error in errors]:
        print(line)

    line = f"{totals['passed']} passed, {totals['failed']} failed"
    if totals["skipped"]:
        line += f", {totals['skipped']} skipped"
    if totals["known"]:
        print(f"known failures: {totals['known']} of the {totals['failed']} failed tests are listed in {args.known}")
    args.summary.parent.mkdir(parents=True, exist_ok=True)
    args.summary.write_text(line + "\n")
    print(line)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
