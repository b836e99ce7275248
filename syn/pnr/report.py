#!/usr/bin/env python3
"""Per-unit layout figures from the flow's reports: report.py PNR_DIR UNIT..."""
import json
import sys
from pathlib import Path

COLUMNS = ("unit", "cells", "area_um2", "util", "setup_wc", "hold_wc", "setup_bc", "hold_bc",
           "drc", "unrouted", "hold_bufs", "ref_wc", "ref_bc")


def unit_row(base, unit):
    logs = base / unit / "logs" / "asap7" / unit / "base"
    reports = base / unit / "reports" / "asap7" / unit / "base"
    finish = json.loads((logs / "6_report.json").read_text())
    route = json.loads((logs / "5_2_route.json").read_text())
    corners = {}
    unrouted = None
    hold_buffers = None
    for line in (reports / "6_unit.rpt").read_text().splitlines():
        words = line.split()
        if words[:1] == ["corner"]:
            corners[words[1]] = (words[3], words[5])
        elif words[:1] == ["unrouted"]:
            unrouted = int(words[1])
        elif words[:1] == ["hold_buffers"]:
            hold_buffers = int(words[1])
    if set(corners) != {"WC", "BC"} or unrouted is None or hold_buffers is None:
        raise KeyError("6_unit.rpt lacks a corner, the unrouted count or the hold buffers")

    # port reference register of the clock tree step, none in a unit without registers
    reference = {"registers": None, "ref_wc": "-", "ref_bc": "-"}
    for line in (reports / "4_port_reference.rpt").read_text().splitlines():
        words = line.split()
        if words[:1] == ["registers"]:
            reference["registers"] = int(words[1])
        elif words[:1] == ["reference"]:
            reference["ref_wc"] = words[3]
            reference["ref_bc"] = words[5]
    if reference["registers"] is None or (reference["registers"] and reference["ref_wc"] == "-"):
        raise KeyError("4_port_reference.rpt lacks the register count or the reference")

    # no hold path is expected only in a unit without registers
    slacks = {}
    for corner, (setup, hold) in corners.items():
        if setup == "none" or (hold == "none" and reference["registers"]):
            raise ValueError(f"no timed path at {corner}")
        slacks[corner] = (float(setup), None if hold == "none" else float(hold))
    cells = (finish["finish__design__instance__count__stdcell"] +
             finish["finish__design__instance__count__macros"])
    return {
        "unit": unit,
        "cells": cells,
        "area_um2": round(finish["finish__design__instance__area"], 1),
        "util": round(finish["finish__design__instance__utilization"], 3),
        "setup_wc": slacks["WC"][0],
        "hold_wc": slacks["WC"][1],
        "setup_bc": slacks["BC"][0],
        "hold_bc": slacks["BC"][1],
        "drc": route["detailedroute__route__drc_errors"],
        "unrouted": unrouted,
        "hold_bufs": hold_buffers,
        "ref_wc": reference["ref_wc"],
        "ref_bc": reference["ref_bc"],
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
        slacks = [row[column] for column in ("setup_wc", "hold_wc", "setup_bc", "hold_bc")]
        met = (row["drc"] == 0 and row["unrouted"] == 0 and
               min(slack for slack in slacks if slack is not None) >= 0)
        failed = failed or not met
        cells = ["none" if row[column] is None else str(row[column]) for column in COLUMNS]
        rows.append(cells + ["met" if met else "failed"])
    table = [list(COLUMNS) + ["verdict"]] + rows
    widths = [max(len(line[i]) for line in table) for i in range(len(table[0]))]
    for line in table:
        print("  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
