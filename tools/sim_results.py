#!/usr/bin/env python3
# a failed concurrent assertion or $error makes poppy exit with 1 while the
# running cocotb test still passes, so each such message is charged to the test
# whose simulated time span holds it, and anything left over becomes a failed
# test case named "simulator"

import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

TIME_UNITS_PS = {"fs": 1e-3, "ps": 1.0, "ns": 1e3, "us": 1e6, "ms": 1e9, "s": 1e12}

# "ERROR: file:line: text" or "FATAL: ...", then "  Time: N  Scope: S"
MESSAGE = re.compile(r"^(ERROR|FATAL): (.*)$")
STAMP = re.compile(r"^\s+Time: (\d+)\s+Scope: (.*)$")
COMPILE_ERROR = re.compile(r"^\S+:\d+: error: ")
TAIL_LINES = 20


def read_messages(log_lines):
    messages = []
    unplaced = []
    index = 0
    while index < len(log_lines):
        line = log_lines[index]
        match = MESSAGE.match(line)
        if match:
            stamp = STAMP.match(log_lines[index + 1]) if index + 1 < len(log_lines) else None
            if stamp:
                text = f"{match.group(1)}: {match.group(2)} (scope {stamp.group(2)}, {int(stamp.group(1))} ps)"
                messages.append((int(stamp.group(1)), text))
                index += 2
                continue
            unplaced.append(line)
        elif COMPILE_ERROR.match(line) or line.startswith("poppy: error"):
            unplaced.append(line)
        index += 1
    return messages, unplaced


def test_span(testcase):
    properties = {p.get("name"): p.get("value") for p in testcase.iter("property")}
    try:
        scale = TIME_UNITS_PS[properties["sim_time_unit"]]
        return float(properties["sim_time_start"]) * scale, float(properties["sim_time_stop"]) * scale
    except (KeyError, ValueError):
        return None


def add_failure(testcase, text):
    failure = testcase.find("failure")
    if failure is None:
        failure = ET.SubElement(testcase, "failure", message=text.splitlines()[0], type="SimulatorError")
        failure.text = text
    else:
        failure.text = (failure.text or "") + "\n" + text


def main():
    bench_dir = Path(sys.argv[1])
    bench = bench_dir.name
    log_lines = (bench_dir / "sim.log").read_text(errors="replace").splitlines()
    status_text = (bench_dir / "sim.status").read_text().strip()
    status = int(status_text) if status_text.isdigit() else -1
    messages, unplaced = read_messages(log_lines)

    cocotb_file = bench_dir / "cocotb_results.xml"
    problems = []
    if status == 124:
        problems.append("the simulation hit the wall-clock limit")
    if cocotb_file.is_file():
        tree = ET.parse(cocotb_file)
        root = tree.getroot()
    else:
        root = ET.Element("testsuites", name="cocotb tests")
        tree = ET.ElementTree(root)
        problems.append("the simulation wrote no cocotb results file")

    spans = [(test_span(tc), tc) for tc in root.iter("testcase")]
    for time_ps, text in messages:
        owner = None
        for span, testcase in spans:
            if span and span[0] <= time_ps <= span[1]:
                owner = testcase
                break
        if owner is not None:
            add_failure(owner, text)
        else:
            unplaced.append(text)
    problems.extend(unplaced)

    if status != 0 and not messages and not problems:
        problems.append(f"the simulator exited with status {status_text}")
    if problems:
        tail = "\n".join(log_lines[-TAIL_LINES:])
        suite = root.find("testsuite")
        if suite is None:
            suite = ET.SubElement(root, "testsuite", name=bench)
        testcase = ET.SubElement(suite, "testcase", classname=bench, name="simulator")
        add_failure(testcase, "\n".join(problems) + "\nlast lines of sim.log:\n" + tail)

    tree.write(bench_dir / "results.xml", encoding="utf-8", xml_declaration=True)


if __name__ == "__main__":
    main()
