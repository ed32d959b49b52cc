#!/usr/bin/env python3
"""Layout figures of each unit in one table, from the router's reports."""

import re
import sys
from pathlib import Path

FIELDS = ["cells", "macros", "core_area_um2", "unrouted_nets",
          "setup_WC", "hold_WC", "setup_BC", "hold_BC"]


class ReportError(Exception):
    pass


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(r"(\w+) (-?\d+(?:\.\d+)?)", line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        values[match.group(1)] = float(match.group(2))
    for field in FIELDS:
        if field not in values:
            raise ReportError(f"{path}: no {field}")
    return values


# Every violation in the router's DRC report starts with this line, and a
# clean route leaves the report empty.
def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line.startswith(("\t", " ")):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    return count


def main():
    build = Path(sys.argv[1])
    units = sys.argv[2:]
    header = ("unit", "cells", "macros", "core um2", "WC setup", "WC hold",
              "BC setup", "BC hold", "unrouted", "DRC", "status")
    rows = []
    status = 0
    for unit in units:
        reports = build / unit / "reports" / "asap7" / unit / "base"
        try:
            values = read_corners(reports / "6_corners.rpt")
            drc = count_drc(reports / "5_route_drc.rpt")
        except ReportError as error:
            print(f"{unit}: {error}", file=sys.stderr)
            rows.append((unit,) + ("-",) * 9 + ("no report",))
            status = 1
            continue
        met = (values["unrouted_nets"] == 0 and drc == 0
               and values["setup_WC"] >= 0 and values["hold_BC"] >= 0
               and values["hold_WC"] >= 0 and values["setup_BC"] >= 0)
        if not met:
            status = 1
        rows.append((unit, f"{values['cells']:,.0f}", f"{values['macros']:.0f}",
                     f"{values['core_area_um2']:,.0f}",
                     f"{values['setup_WC']:.1f}", f"{values['hold_WC']:.1f}",
                     f"{values['setup_BC']:.1f}", f"{values['hold_BC']:.1f}",
                     f"{values['unrouted_nets']:.0f}", str(drc),
                     "met" if met else "missed"))
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.rjust(width) if column else cell.ljust(width)
                        for column, (cell, width) in enumerate(zip(row, widths))))
    return status


if __name__ == "__main__":
    sys.exit(main())
