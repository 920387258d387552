#!/usr/bin/env python3
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

TIME_UNITS_PS = {"fs": 1e-3, "ps": 1.0, "ns": 1e3, "us": 1e6, "ms": 1e9, "s": 1e12}


def verilator_messages(log_lines):
    """'[time] %Error: ...' of a failed assertion, with the time in ps under --timescale-override
    1ns/1ps; an %Error or %Fatal without a time is charged to the bench"""
    messages, unplaced = [], []
    for line in log_lines:
        stamped = re.match(r"^\[(\d+)\] %(Error|Fatal)", line)
        if stamped:
            messages.append((int(stamped.group(1)), line))
        elif re.match(r"^%(Error|Fatal)", line):
            unplaced.append(line)
    return messages, unplaced


def add_failure(testcase, text):
    failure = testcase.find("failure")
    if failure is None:
        failure = ET.SubElement(testcase, "failure", message=text.splitlines()[0], type="SimulatorError")
    failure.text = f"{failure.text}\n{text}" if failure.text else text


def merge(bench_dir, read_messages, required=()):
    """Writes results.xml: the cocotb results with each simulator message charged to the test
    whose simulated time holds it, and a failed test named "simulator" for anything left over,
    a time-out, a missing file or a non-zero exit with no message."""
    log_path, status_path = bench_dir / "sim.log", bench_dir / "sim.status"
    log_lines = log_path.read_text(errors="replace").splitlines() if log_path.is_file() else []
    status_text = status_path.read_text().strip() if status_path.is_file() else ""
    messages, problems = read_messages(log_lines)
    if status_text in ("124", "137"):
        problems.append("the simulation hit the wall-clock limit")
    cocotb_file = bench_dir / "cocotb_results.xml"
    if cocotb_file.is_file():
        tree = ET.parse(cocotb_file)
    else:
        tree = ET.ElementTree(ET.Element("testsuites", name="cocotb tests"))
        problems.append("the simulation wrote no cocotb results file")

    spans = []
    for testcase in tree.getroot().iter("testcase"):
        properties = {p.get("name"): p.get("value") for p in testcase.iter("property")}
        try:
            scale = TIME_UNITS_PS[properties["sim_time_unit"]]
            spans.append((float(properties["sim_time_start"]) * scale, float(properties["sim_time_stop"]) * scale,
                          testcase))
        except (KeyError, ValueError):
            continue
    charged = {}
    for time_ps, text in messages:
        owner = next((testcase for start, stop, testcase in spans if start <= time_ps <= stop), None)
        if owner is not None:
            charged.setdefault(owner, []).append(text)
        else:
            problems.append(text)
    # joined once per test, because a failing run can hold many thousand messages
    for owner, texts in charged.items():
        add_failure(owner, "\n".join(texts))
    problems += [f"the simulation wrote no {name}" for name in required if not (bench_dir / name).is_file()]
    if status_text != "0" and not messages and not problems:
        problems.append(f"the simulator exited with status {status_text or 'unknown'}")

    if problems:
        suite = tree.getroot().find("testsuite")
        if suite is None:
            suite = ET.SubElement(tree.getroot(), "testsuite", name=bench_dir.name)
        testcase = ET.SubElement(suite, "testcase", classname=bench_dir.name, name="simulator")
        add_failure(testcase, "\n".join(problems) + "\nlast lines of sim.log:\n" + "\n".join(log_lines[-20:]))
    tree.write(bench_dir / "results.xml", encoding="utf-8", xml_declaration=True)


if __name__ == "__main__":
    merge(Path(sys.argv[1]), verilator_messages, required=("coverage.dat",))
