"""Table of the layout results of every unit, from each unit's result.txt."""

import sys
from pathlib import Path

COLUMNS = [
    ("synth_cells", "cells"),
    ("routed_cells", "routed"),
    ("setup_wns_ps_wc", "setup WC"),
    ("hold_wns_ps_wc", "hold WC"),
    ("setup_wns_ps_bc", "setup BC"),
    ("hold_wns_ps_bc", "hold BC"),
    ("unrouted_nets", "unrouted"),
    ("drc_violations", "DRC"),
    ("equivalence", "equivalence"),
    ("status", "status"),
]


def read_result(path):
    values = {}
    for line in path.read_text().splitlines():
        name, _, value = line.partition(" ")
        values[name] = value.strip()
    return values


def main():
    folder = Path(sys.argv[1])
    units = sys.argv[2:]
    rows = []
    failed = []
    for unit in units:
        path = folder / f"evr_{unit}" / "result.txt"
        values = read_result(path) if path.exists() else {"status": "not run"}
        if values.get("status") != "PASS":
            failed.append(unit)
        rows.append([unit] + [values.get(key, "-") for key, _ in COLUMNS])

    header = ["unit"] + [title for _, title in COLUMNS]
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    print("--- pnr, ps at the 3000 ps clock")
    for row in [header] + rows:
        print("  " + "  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)))
    if failed:
        print(f"pnr: FAILED ({', '.join(failed)})")
        return 1
    print("pnr: every unit passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
