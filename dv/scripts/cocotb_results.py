#!/usr/bin/env python3
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

TIME_UNITS_PS = {"fs": 1e-3, "ps": 1.0, "ns": 1e3, "us": 1e6, "ms": 1e9, "s": 1e12}
TAIL_LINES = 20
TIMEOUT_STATUS = {124, 137}

# verilator: "[time] %Error: ..." from a failed assertion, with the time in ps under
# --timescale-override 1ns/1ps; an "%Error" or "%Fatal" without a time is charged to the bench
STAMPED = re.compile(r"^\[(\d+)\] %(Error|Fatal)")
UNSTAMPED = re.compile(r"^%(Error|Fatal)")


def verilator_messages(log_lines):
    messages = []
    unplaced = []
    for line in log_lines:
        stamped = STAMPED.match(line)
        if stamped:
            messages.append((int(stamped.group(1)), line))
        elif UNSTAMPED.match(line):
            unplaced.append(line)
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


def merge(bench_dir, read_messages, required=()):
    """Writes results.xml: the cocotb results with each simulator message
    charged to the test whose simulated time holds it, and a failed test
    named "simulator" for anything left over, a time-out, a missing file or
    a non-zero exit with no message."""
    bench = bench_dir.name
    log_path = bench_dir / "sim.log"
    log_lines = log_path.read_text(errors="replace").splitlines() if log_path.is_file() else []
    status_path = bench_dir / "sim.status"
    status_text = status_path.read_text().strip() if status_path.is_file() else ""
    status = int(status_text) if status_text.isdigit() else -1
    messages, unplaced = read_messages(log_lines)

    problems = []
    if status in TIMEOUT_STATUS:
        problems.append("the simulation hit the wall-clock limit")
    cocotb_file = bench_dir / "cocotb_results.xml"
    if cocotb_file.is_file():
        tree = ET.parse(cocotb_file)
        root = tree.getroot()
    else:
        root = ET.Element("testsuites", name="cocotb tests")
        tree = ET.ElementTree(root)
        problems.append("the simulation wrote no cocotb results file")

    spans = [(test_span(testcase), testcase) for testcase in root.iter("testcase")]
    for time_ps, text in messages:
        owner = next((testcase for span, testcase in spans if span and span[0] <= time_ps <= span[1]), None)
        if owner is not None:
            add_failure(owner, text)
        else:
            unplaced.append(text)
    problems.extend(unplaced)
    problems.extend(f"the simulation wrote no {name}" for name in required if not (bench_dir / name).is_file())
    if status != 0 and not messages and not problems:
        problems.append(f"the simulator exited with status {status_text or 'unknown'}")

    if problems:
        suite = root.find("testsuite")
        if suite is None:
            suite = ET.SubElement(root, "testsuite", name=bench)
        testcase = ET.SubElement(suite, "testcase", classname=bench, name="simulator")
        add_failure(testcase, "\n".join(problems) + "\nlast lines of sim.log:\n" + "\n".join(log_lines[-TAIL_LINES:]))
    tree.write(bench_dir / "results.xml", encoding="utf-8", xml_declaration=True)


if __name__ == "__main__":
    merge(Path(sys.argv[1]), verilator_messages, required=("coverage.dat",))
