"""Table of the layout results of every unit, from each unit's result.txt."""

import sys
from pathlib import Path

COLUMNS = {
    "synth_cells": "cells",
    "routed_cells": "routed",
    "setup_wns_ps_wc": "setup WC",
    "hold_wns_ps_wc": "hold WC",
    "setup_wns_ps_bc": "setup BC",
    "hold_wns_ps_bc": "hold BC",
    "unrouted_nets": "unrouted",
    "drc_violations": "DRC",
    "equivalence": "equivalence",
    "status": "status",
}


def main():
    folder, units = Path(sys.argv[1]), sys.argv[2:]
    rows = [["unit"] + list(COLUMNS.values())]
    failed = []
    for unit in units:
        path = folder / f"evr_{unit}" / "result.txt"
        lines = path.read_text().splitlines() if path.exists() else ["status not run"]
        values = dict((line.partition(" ")[0], line.partition(" ")[2].strip()) for line in lines)
        if values.get("status") != "PASS":
            failed.append(unit)
        rows.append([unit] + [values.get(key, "-") for key in COLUMNS])

    widths = [max(len(row[i]) for row in rows) for i in range(len(rows[0]))]
    print("--- pnr, ps at the 3000 ps clock")
    for row in rows:
        print("  " + "  ".join(cell.ljust(width) for cell, width in zip(row, widths)))
    print(f"pnr: FAILED ({', '.join(failed)})" if failed else "pnr: every unit passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
