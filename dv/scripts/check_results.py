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


def join_parts(bench_dir, parts):
    """Results of a bench run in parts, as if it had run whole. A part with no results or no test
    is a failed test of the bench. The cocotb results are joined only where every part has them,
    and the status is a time-out where a part timed out, else the first that is not 0."""
    joined = ET.Element("testsuites", name="cocotb tests")
    cocotb_joined = ET.Element("testsuites", name="cocotb tests")
    statuses, complete = [], True
    for part in parts:
        try:
            root = ET.parse(part / "results.xml").getroot()
            cases = read_cases(part / "results.xml")
        except (OSError, ET.ParseError) as error:
            root, cases = ET.Element("testsuites"), []
            problem = f"no readable results file: {error}"
        else:
            problem = None if cases else "ran no test"
        joined.extend(root.iter("testsuite"))
        if problem:
            suite = ET.SubElement(joined, "testsuite", name=part.name)
            testcase = ET.SubElement(suite, "testcase", classname=part.name, name=f"part {part.name}")
            ET.SubElement(testcase, "failure", message=f"{part.name}: {problem}", type="PartError")
        try:
            cocotb_joined.extend(ET.parse(part / "cocotb_results.xml").getroot().iter("testsuite"))
        except (OSError, ET.ParseError):
            complete = False
        status = part / "sim.status"
        statuses.append(status.read_text().strip() if status.is_file() else "")

    bench_dir.mkdir(parents=True, exist_ok=True)
    ET.ElementTree(joined).write(bench_dir / "results.xml", encoding="utf-8", xml_declaration=True)
    if complete:
        ET.ElementTree(cocotb_joined).write(bench_dir / "cocotb_results.xml", encoding="utf-8", xml_declaration=True)
    timed_out = [status for status in statuses if status in ("124", "137")]
    failed = [status for status in statuses if status != "0"]
    (bench_dir / "sim.status").write_text((timed_out or failed or ["0"])[0] + "\n")


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--join":
        if len(sys.argv) < 4:
            sys.exit("usage: check_results.py --join BENCH_DIR PART_DIR...")
        join_parts(Path(sys.argv[2]), [Path(part) for part in sys.argv[3:]])
        return 0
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
