#!/usr/bin/env python3
"""Read the reports of one layout and fail on any miss or on a report it cannot read."""

import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")
CORNER_FIELDS = ("setup_wns", "setup_tns", "setup_worst", "hold_wns", "hold_tns", "hold_worst")
COUNT_FIELDS = ("signal_nets", "unrouted_nets", "cells", "macros")
FIGURE_FIELDS = ("area", "core_area", "utilization")
NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"
DRC_ENTRY_RE = re.compile(r"^\s*violation type:\s*(\S.*)$")
DRC_DETAIL_RE = re.compile(r"^\s*(srcs:|bbox\s*=|comment:|layer\s|on layer)", re.IGNORECASE)


class ReportError(Exception):
    pass


def read_summary(path):
    """Parse the summary that the layout's final hook writes."""
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    corners = {}
    figures = {}
    with open(path) as text:
        for number, line in enumerate(text, 1):
            words = line.split()
            if not words:
                continue
            if words[0] == "corner" and len(words) == 2 + 2 * len(CORNER_FIELDS):
                fields = dict(zip(words[2::2], words[3::2]))
                if set(fields) != set(CORNER_FIELDS):
                    raise ReportError(f"{path}:{number}: unexpected fields {sorted(fields)}")
                for name, value in fields.items():
                    if not re.fullmatch(NUMBER, value):
                        raise ReportError(f"{path}:{number}: {name} is not a number: {value}")
                corners[words[1]] = {name: float(value) for name, value in fields.items()}
            elif len(words) == 2 and words[0] in COUNT_FIELDS and words[1].isdigit():
                figures[words[0]] = int(words[1])
            elif len(words) == 2 and words[0] in FIGURE_FIELDS and re.fullmatch(NUMBER, words[1]):
                figures[words[0]] = float(words[1])
            else:
                raise ReportError(f"{path}:{number}: cannot parse: {line.rstrip()}")
    for corner in CORNERS:
        if corner not in corners:
            raise ReportError(f"{path}: no section for corner {corner}")
    for name in COUNT_FIELDS + FIGURE_FIELDS:
        if name not in figures:
            raise ReportError(f"{path}: no line {name}")
    return corners, figures


def count_drc(path):
    """Count the violations in the router's final DRC report."""
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    violations = 0
    with open(path) as text:
        for number, line in enumerate(text, 1):
            if not line.strip():
                continue
            if DRC_ENTRY_RE.match(line):
                violations += 1
            elif not DRC_DETAIL_RE.match(line):
                raise ReportError(f"{path}:{number}: cannot parse: {line.rstrip()}")
    return violations


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", required=True)
    parser.add_argument("--reports", required=True, help="report folder of the flow")
    args = parser.parse_args()

    # Read the reports
    print(f"pnr_check: reading the reports of layout {args.name}", flush=True)
    try:
        corners, figures = read_summary(os.path.join(args.reports, "pnr_summary.txt"))
        drc = count_drc(os.path.join(args.reports, "5_route_drc.rpt"))
    except ReportError as error:
        print(f"FAIL {args.name}: {error}")
        return 1

    # Print the figures
    for corner in CORNERS:
        values = corners[corner]
        print(f"{args.name} {corner}: setup WNS {values['setup_wns']:.2f} ps, "
              f"TNS {values['setup_tns']:.2f} ps, worst {values['setup_worst']:.2f} ps; "
              f"hold WNS {values['hold_wns']:.2f} ps, TNS {values['hold_tns']:.2f} ps, "
              f"worst {values['hold_worst']:.2f} ps")
    print(f"{args.name}: {figures['cells']} cells ({figures['macros']} macros), "
          f"area {figures['area']:.1f} um2, core {figures['core_area']:.1f} um2, "
          f"utilization {figures['utilization']:.1f}%")
    print(f"{args.name}: {figures['signal_nets']} signal nets, {figures['unrouted_nets']} unrouted, "
          f"{drc} DRC violations")

    # Judge
    failures = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            worst = corners[corner][f"{check}_worst"]
            total = corners[corner][f"{check}_tns"]
            if worst < 0 or total < 0:
                failures.append(f"{check} slack {worst:.2f} ps (TNS {total:.2f} ps) at {corner}")
    if figures["unrouted_nets"]:
        failures.append(f"{figures['unrouted_nets']} unrouted nets")
    if figures["signal_nets"] == 0:
        failures.append("no signal net in the layout")
    if drc:
        failures.append(f"{drc} DRC violations")
    for failure in failures:
        print(f"FAIL {args.name}: {failure}")
    if not failures:
        print(f"PASS {args.name}: routed, DRC clean, no negative slack at {' and '.join(CORNERS)}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
