#!/usr/bin/env python3
"""Print the figures of each finished layout and fail on any violation or missing report."""

import argparse
import json
import os
import re
import sys

PLATFORM = "asap7"
DRC_METRIC = "detailedroute__route__drc_errors"

COUNTS = {
    "cells": "cells",
    "flops": "flops",
    "macros": "macros",
    "routed nets": "routed",
    "unrouted nets": "unrouted",
}
SLACKS = {
    "worst setup slack at WC, all paths": ("WC", "setup"),
    "worst setup slack at WC, register to register": ("WC", "setup_internal"),
    "worst hold slack at BC, all paths": ("BC", "hold"),
    "worst setup slack at BC, all paths": ("BC", "setup"),
    "worst hold slack at WC, all paths": ("WC", "hold"),
}
UNIT_LINE = re.compile(r"unit \S+: (-?\d+\.\d from \S+ to \S+|no register-to-register path)")
PORT_LINE = re.compile(r"worst setup slack at WC, (input to register|register to output|input to output): "
                       r"(-?\d+\.\d|no timed path)")


class ReportError(Exception):
    pass


def read_sta(path):
    """Header lines of sta_final.txt, up to the first timing path."""
    figures = {}
    with open(path) as report:
        for number, line in enumerate(report, 1):
            line = line.rstrip("\n")
            if line.startswith("Startpoint"):
                break
            match = re.fullmatch(r"(.+) (\d+)", line)
            if match and match.group(1) in COUNTS:
                figures[COUNTS[match.group(1)]] = int(match.group(2))
                continue
            match = re.fullmatch(r"(.+): (-?\d+\.\d)", line)
            if match and match.group(1) in SLACKS:
                figures[SLACKS[match.group(1)]] = float(match.group(2))
                continue
            if UNIT_LINE.fullmatch(line) or PORT_LINE.fullmatch(line):
                continue
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    missing = [key for key in list(COUNTS.values()) + list(SLACKS.values()) if key not in figures]
    if missing:
        raise ReportError(f"{path}: no figure for {', '.join(map(str, missing))}")
    return figures


def read_drc(metrics_path, report_path):
    """Router violations from the route metrics, which the router's own report must agree with."""
    with open(metrics_path) as metrics:
        try:
            value = json.load(metrics)[DRC_METRIC]
        except (ValueError, KeyError) as error:
            raise ReportError(f"{metrics_path}: no {DRC_METRIC} ({error})")
    if not isinstance(value, int) or value < 0:
        raise ReportError(f"{metrics_path}: {DRC_METRIC} is '{value}'")
    with open(report_path) as report:
        listed = sum(1 for line in report if line.lstrip().startswith("violation type:"))
    if listed != value:
        raise ReportError(f"{report_path} lists {listed} violations, {metrics_path} counts {value}")
    return value


def module_figures(work, variant, module):
    def place(kind, name):
        path = os.path.join(work, kind, PLATFORM, module, variant, name)
        if not os.path.isfile(path):
            raise ReportError(f"{path} is missing")
        return path

    odb = place("results", "6_final.odb")
    sta = place("reports", "sta_final.txt")
    route = place("logs", "5_2_route.json")
    drc = place("reports", "5_route_drc.rpt")

    # a report older than the layout it describes comes from an earlier run
    if os.path.getmtime(sta) < os.path.getmtime(odb):
        raise ReportError(f"{sta} is older than {odb}")
    if os.path.getmtime(odb) < os.path.getmtime(route):
        raise ReportError(f"{odb} is older than {route}, so the last layout did not finish")

    figures = read_sta(sta)
    figures["drc"] = read_drc(route, drc)
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, help="WORK_HOME of the flow")
    parser.add_argument("--variant", required=True, help="FLOW_VARIANT of the layout build")
    parser.add_argument("modules", nargs="+")
    args = parser.parse_args()

    failed = False
    row = "{:<20} {:<6} {:>8} {:>8} {:>9} {:>5} {:>10} {:>10}  {}"
    print(row.format("module", "corner", "cells", "routed", "unrouted", "drc", "setup ps", "hold ps",
                     "result"))
    for module in args.modules:
        try:
            figures = module_figures(args.work, args.variant, module)
        except (OSError, ReportError) as error:
            print(f"{module:<20} FAIL {error}")
            failed = True
            continue
        for corner in ("WC", "BC"):
            setup = figures[(corner, "setup")]
            hold = figures[(corner, "hold")]
            good = (setup >= 0 and hold >= 0 and figures["unrouted"] == 0 and figures["drc"] == 0
                    and figures["routed"] > 0)
            failed |= not good
            print(row.format(module, corner, figures["cells"], figures["routed"],
                             figures["unrouted"], figures["drc"], f"{setup:.1f}", f"{hold:.1f}",
                             "PASS" if good else "FAIL"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
