#!/usr/bin/env python3
import argparse
import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def read_known(path, benches):
    known = {}
    problems = []
    if not path.is_file():
        return known, problems
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if "::" not in parts[0] or len(parts) < 2:
            problems.append(f"{path}:{number}: expected 'bench::test  reason'")
            continue
        bench, test = parts[0].split("::", 1)
        if bench in benches:
            known[(bench, test)] = parts[1].strip()
    return known, problems


def read_cases(path):
    cases = []
    for testcase in ET.parse(path).getroot().iter("testcase"):
        failure = testcase.find("failure")
        if failure is None:
            failure = testcase.find("error")
        if failure is not None:
            message = (failure.get("message") or failure.text or "").strip()
            outcome = "failed"
        elif testcase.find("skipped") is not None:
            message = ""
            outcome = "skipped"
        else:
            message = ""
            outcome = "passed"
        cases.append((testcase.get("name"), outcome, message.splitlines()[0] if message else ""))
    return cases


def main():
    parser = argparse.ArgumentParser(description="Summarize the JUnit results of the test benches.")
    parser.add_argument("--sim-dir", type=Path, required=True)
    parser.add_argument("--known", type=Path, required=True)
    parser.add_argument("--summary", type=Path, required=True)
    parser.add_argument("benches", nargs="+")
    args = parser.parse_args()

    known, errors = read_known(args.known, set(args.benches))
    totals = {"passed": 0, "failed": 0, "skipped": 0, "known": 0}
    seen = set()
    notes = []
    rows = []

    for bench in args.benches:
        results = args.sim_dir / bench / "results.xml"
        if not results.is_file():
            errors.append(f"{bench}: no results file {results}")
            totals["failed"] += 1
            rows.append((bench, 0, 0, 1, 0, 0))
            continue
        try:
            cases = read_cases(results)
        except ET.ParseError as exc:
            errors.append(f"{bench}: unreadable results file {results}: {exc}")
            totals["failed"] += 1
            rows.append((bench, 0, 0, 1, 0, 0))
            continue
        if not cases:
            errors.append(f"{bench}: ran no test")
        counts = {"passed": 0, "failed": 0, "skipped": 0, "known": 0}
        for name, outcome, message in cases:
            key = (bench, name)
            seen.add(key)
            counts[outcome] += 1
            if key in known:
                if outcome == "failed":
                    counts["known"] += 1
                    notes.append(f"known failure {bench}::{name}: {known[key]}")
                else:
                    notes.append(f"listed as known failure but {outcome}: {bench}::{name}")
            elif outcome == "failed":
                errors.append(f"{bench}::{name} failed: {message}")
        for outcome in counts:
            totals[outcome] += counts[outcome]
        rows.append((bench, len(cases), counts["passed"], counts["failed"], counts["known"], counts["skipped"]))

    for bench, test in sorted(set(known) - seen):
        notes.append(f"listed as known failure but not run: {bench}::{test}")

    print(f"{'bench':<24}{'tests':>7}{'passed':>8}{'failed':>8}{'known':>7}{'skipped':>9}")
    for bench, tests, passed, failed, listed, skipped in rows:
        print(f"{bench:<24}{tests:>7}{passed:>8}{failed:>8}{listed:>7}{skipped:>9}")
    for note in notes:
        print(note)
    for error in errors:
        print(f"error: {error}")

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
