#!/usr/bin/env python3
# a failed concurrent assertion or $error makes poppy exit with 1 while the
# running cocotb test still passes, so its log is read into the cocotb results
# by the shared merge of dv/scripts/cocotb_results.py

import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "dv" / "scripts"))
from cocotb_results import merge  # noqa: E402

# "ERROR: file:line: text" or "FATAL: ...", then "  Time: N  Scope: S"
MESSAGE = re.compile(r"^(ERROR|FATAL): (.*)$")
STAMP = re.compile(r"^\s+Time: (\d+)\s+Scope: (.*)$")
COMPILE_ERROR = re.compile(r"^\S+:\d+: error: ")


def poppy_messages(log_lines):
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


if __name__ == "__main__":
    merge(Path(sys.argv[1]), poppy_messages)
