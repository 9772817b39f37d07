#!/usr/bin/env python3
"""Read the reports of one layout and fail on any miss or on a report it cannot read."""

import argparse
import collections
import os
import re
import sys

CORNERS = ("WC", "BC")
CORNER_FIELDS = ("setup_wns", "setup_tns", "setup_worst", "hold_wns", "hold_tns", "hold_worst")
COUNT_FIELDS = ("signal_nets", "unrouted_nets", "cells", "macros")
FIGURE_FIELDS = ("area", "core_area", "utilization", "wire_length")
NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"
DRC_ENTRY_RE = re.compile(r"^\s*violation type:\s*(\S.*)$")
DRC_LAYER_RE = re.compile(r"^\s*bbox\s*=.*\bon Layer\s+(\S+)\s*$")
DRC_DETAIL_RE = re.compile(r"^\s*(srcs:|comment:|layer\s|on layer)", re.IGNORECASE)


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
                if set(fields) != set(CORNER_FIELDS) or not all(re.fullmatch(NUMBER, v) for v in fields.values()):
                    raise ReportError(f"{path}:{number}: cannot parse: {line.rstrip()}")
                corners[words[1]] = {name: float(value) for name, value in fields.items()}
            elif len(words) == 2 and words[0] in COUNT_FIELDS and words[1].isdigit():
                figures[words[0]] = int(words[1])
            elif len(words) == 2 and words[0] in FIGURE_FIELDS and re.fullmatch(NUMBER, words[1]):
                figures[words[0]] = float(words[1])
            else:
                raise ReportError(f"{path}:{number}: cannot parse: {line.rstrip()}")
    for name in CORNERS:
        if name not in corners:
            raise ReportError(f"{path}: no line for corner {name}")
    for name in COUNT_FIELDS + FIGURE_FIELDS:
        if name not in figures:
            raise ReportError(f"{path}: no line {name}")
    return corners, figures


def read_drc(path):
    """Count the router's violations of its final DRC report by rule and layer."""
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    counts = collections.Counter()
    rule = None
    with open(path) as text:
        for number, line in enumerate(text, 1):
            entry = DRC_ENTRY_RE.match(line)
            layer = DRC_LAYER_RE.match(line)
            if entry:
                if rule is not None:
                    raise ReportError(f"{path}:{number}: violation {rule} has no layer")
                rule = entry.group(1).strip()
            elif layer and rule is not None:
                counts[(rule, layer.group(1))] += 1
                rule = None
            elif line.strip() and not DRC_DETAIL_RE.match(line):
                raise ReportError(f"{path}:{number}: cannot parse: {line.rstrip()}")
    if rule is not None:
        raise ReportError(f"{path}: violation {rule} has no layer")
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", required=True)
    parser.add_argument("--reports", required=True, help="report folder of the flow")
    parser.add_argument("--drc-only", action="store_true",
                        help="print the violations only, for a layout that did not finish, and fail")
    args = parser.parse_args()

    # Read the reports
    print(f"pnr_check: reading the reports of layout {args.name}", flush=True)
    try:
        violations = read_drc(os.path.join(args.reports, "5_route_drc.rpt"))
        if not args.drc_only:
            corners, figures = read_summary(os.path.join(args.reports, "pnr_summary.txt"))
    except ReportError as error:
        print(f"FAIL {args.name}: {error}")
        return 1

    # Print the figures
    drc = sum(violations.values())
    print(f"{args.name}: {drc} DRC violations")
    for (rule, layer), count in violations.most_common():
        print(f"    {count:6d}  {rule}, {layer}")
    if args.drc_only:
        return 1
    for corner in CORNERS:
        values = corners[corner]
        print(f"{args.name} {corner}: setup worst {values['setup_worst']:.2f} ps, TNS {values['setup_tns']:.2f} ps; "
              f"hold worst {values['hold_worst']:.2f} ps, TNS {values['hold_tns']:.2f} ps")
    print(f"{args.name}: {figures['cells']} cells ({figures['macros']} macros), area {figures['area']:.1f} um2, "
          f"core {figures['core_area']:.1f} um2, utilization {figures['utilization']:.1f}%")
    print(f"{args.name}: {figures['signal_nets']} signal nets, {figures['unrouted_nets']} unrouted, "
          f"{figures['wire_length']:.0f} um of routed wire")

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
