#!/usr/bin/env python3
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

# "%Error: ..." and "[time] %Error: ..." from the verilated model, including failed assertions
ERROR = re.compile(r"^(\[\d+\] )?%(Error|Fatal)")
TAIL_LINES = 20
TIMEOUT_STATUS = {124, 137}


def main():
    bench_dir = Path(sys.argv[1])
    bench = bench_dir.name
    log_path = bench_dir / "sim.log"
    log_lines = log_path.read_text(errors="replace").splitlines() if log_path.is_file() else []
    status_path = bench_dir / "sim.status"
    status_text = status_path.read_text().strip() if status_path.is_file() else ""
    status = int(status_text) if status_text.isdigit() else -1

    problems = []
    if status in TIMEOUT_STATUS:
        problems.append("the simulation hit the wall-clock limit")
    problems.extend(line for line in log_lines if ERROR.match(line))

    cocotb_file = bench_dir / "cocotb_results.xml"
    if cocotb_file.is_file():
        tree = ET.parse(cocotb_file)
        root = tree.getroot()
    else:
        root = ET.Element("testsuites", name="cocotb tests")
        tree = ET.ElementTree(root)
        problems.append("the simulation wrote no cocotb results file")

    if not (bench_dir / "coverage.dat").is_file():
        problems.append("the simulation wrote no coverage data")
    if status != 0 and not problems:
        problems.append(f"the simulation exited with status {status_text or 'unknown'}")

    if problems:
        suite = root.find("testsuite")
        if suite is None:
            suite = ET.SubElement(root, "testsuite", name=bench)
        testcase = ET.SubElement(suite, "testcase", classname=bench, name="simulator")
        text = "\n".join(problems) + "\nlast lines of sim.log:\n" + "\n".join(log_lines[-TAIL_LINES:])
        failure = ET.SubElement(testcase, "failure", message=problems[0], type="SimulatorError")
        failure.text = text

    tree.write(bench_dir / "results.xml", encoding="utf-8", xml_declaration=True)


if __name__ == "__main__":
    main()
