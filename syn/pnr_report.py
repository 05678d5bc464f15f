#!/usr/bin/env python3
"""Layout results per unit, read from the OpenROAD flow's reports."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
CORNER_LINE = re.compile(r"corner (\S+) (setup|hold) worst_slack (-?[\d.]+) tns (-?[\d.]+)$")
UNROUTED_LINE = re.compile(r"unrouted_nets (\d+)$")
VIOLATIONS_LINE = re.compile(r"Number of violations = (\d+)")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def corner_figures(path):
    slacks, unrouted = {}, None
    for line in read(path).splitlines():
        line = line.strip()
        if not line:
            continue
        match = CORNER_LINE.match(line)
        if match:
            corner, check, worst, total = match.groups()
            slacks[(corner, check)] = (float(worst), float(total))
            continue
        match = UNROUTED_LINE.match(line)
        if match:
            unrouted = int(match.group(1))
            continue
        raise ReportError(f"{path}: unparsed line '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"{path}: no {check} line for corner {corner}")
    if unrouted is None:
        raise ReportError(f"{path}: no unrouted net count")
    return slacks, unrouted


def drc_count(report_path, log_path):
    # Every violation in the router's report starts with its type
    listed = sum(1 for line in read(report_path).splitlines() if line.startswith("violation type:"))
    counts = VIOLATIONS_LINE.findall(read(log_path))
    if not counts:
        raise ReportError(f"{log_path}: no violation count from the router")
    if int(counts[-1]) != listed:
        raise ReportError(f"{report_path} lists {listed} violations, the router reported {counts[-1]}")
    return listed


def design_figures(path):
    metrics = json.loads(read(path))
    try:
        return int(metrics["finish__design__instance__count__stdcell"]), float(metrics["finish__design__instance__area__stdcell"])
    except KeyError as error:
        raise ReportError(f"{path}: no {error.args[0]}") from None


def unit_row(root, unit):
    reports = root / "reports" / "asap7" / unit / "base"
    logs = root / "logs" / "asap7" / unit / "base"
    cells, area = design_figures(logs / "6_report.json")
    slacks, unrouted = corner_figures(reports / "6_corners.rpt")
    drc = drc_count(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    met = unrouted == 0 and drc == 0 and all(worst >= 0 for worst, _ in slacks.values())
    row = [unit, str(cells), f"{area:.0f}"]
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = slacks[(corner, check)]
            row += [f"{worst:.1f}", f"{total:.1f}"]
    return row + [str(drc), str(unrouted), "met" if met else "MISSED"], met


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_report.py BUILD_DIR UNIT...", file=sys.stderr)
        return 2
    root = Path(sys.argv[1])
    header = ["unit", "cells", "area um2"]
    for corner in CORNERS:
        for check in CHECKS:
            header += [f"{corner} {check} WNS", f"{corner} {check} TNS"]
    header += ["DRC", "unrouted", "result"]
    rows, failed = [], False
    for unit in sys.argv[2:]:
        try:
            row, met = unit_row(root, unit)
        except (ReportError, ValueError) as error:
            row, met = [unit] + ["-"] * (len(header) - 2) + ["NO REPORT"], False
            print(f"pnr_report: {unit}: {error}", file=sys.stderr)
        rows.append(row)
        failed |= not met
    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
