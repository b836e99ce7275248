#!/usr/bin/env python3
"""Per-unit layout figures from the flow's reports: report.py PNR_DIR UNIT..."""
import json
import sys
from pathlib import Path

COLUMNS = ("unit", "cells", "area_um2", "util", "setup_wc", "hold_wc", "setup_bc", "hold_bc",
           "drc", "unrouted")


def unit_row(base, unit):
    logs = base / unit / "logs" / "asap7" / unit / "base"
    reports = base / unit / "reports" / "asap7" / unit / "base"
    finish = json.loads((logs / "6_report.json").read_text())
    route = json.loads((logs / "5_2_route.json").read_text())
    corners = {}
    unrouted = None
    for line in (reports / "6_unit.rpt").read_text().splitlines():
        words = line.split()
        if words[:1] == ["corner"]:
            corners[words[1]] = (float(words[3]), float(words[5]))
        elif words[:1] == ["unrouted"]:
            unrouted = int(words[1])
    if set(corners) != {"WC", "BC"} or unrouted is None:
        raise KeyError("6_unit.rpt lacks a corner or the unrouted count")
    cells = (finish["finish__design__instance__count__stdcell"] +
             finish["finish__design__instance__count__macros"])
    return {
        "unit": unit,
        "cells": cells,
        "area_um2": round(finish["finish__design__instance__area"], 1),
        "util": round(finish["finish__design__instance__utilization"], 3),
        "setup_wc": corners["WC"][0],
        "hold_wc": corners["WC"][1],
        "setup_bc": corners["BC"][0],
        "hold_bc": corners["BC"][1],
        "drc": route["detailedroute__route__drc_errors"],
        "unrouted": unrouted,
    }


def main():
    base = Path(sys.argv[1])
    rows = []
    failed = False
    for unit in sys.argv[2:]:
        try:
            row = unit_row(base, unit)
        except (OSError, KeyError, ValueError, IndexError) as error:
            print(f"{unit}: missing report or section ({error})", file=sys.stderr)
            failed = True
            continue
        met = (row["drc"] == 0 and row["unrouted"] == 0 and
               min(row["setup_wc"], row["hold_wc"], row["setup_bc"], row["hold_bc"]) >= 0)
        failed = failed or not met
        rows.append([str(row[column]) for column in COLUMNS] + ["met" if met else "failed"])
    table = [list(COLUMNS) + ["verdict"]] + rows
    widths = [max(len(line[i]) for line in table) for i in range(len(table[0]))]
    for line in table:
        print("  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
