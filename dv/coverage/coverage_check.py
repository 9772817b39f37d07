#!/usr/bin/env python3
# Coverage data checks

import argparse
import glob
import os
import re
import sys

HEADER = "# SystemC::Coverage-3"
INSERT = re.compile(r'__vlCoverInsert\([^,]+, first, (?:true|false), "([^"]*)", (\d+), (\d+), '
                    r'"([^"]*)", "([^"]*)", "([^"]*)", "([^"]*)"')
SUMMARY = re.compile(r"^\s*(lines|branches)\.+: [\d.]+% \((\d+) of (\d+) (?:lines|branches)\)$")


def say(text):
    print(f"coverage: {text}", flush=True)


def record(fields, count):
    key = "".join(f"\x01{name}\x02{value}" for name, value in fields)
    return f"C '{key}' {count}\n"


def take_points(args):
    """Write the points of a converted top as a data file with zero counts"""
    points = set()
    for source in sorted(glob.glob(os.path.join(args.source_dir, "*.cpp"))):
        with open(source, errors="replace") as handle:
            points.update(INSERT.findall(handle.read()))
    if not points:
        say(f"FAIL: no coverage point in the C++ of {args.source_dir}")
        return 1
    with open(args.out, "w") as handle:
        handle.write(HEADER + "\n")
        for name, line, column, hier, page, comment, spans in sorted(points):
            fields = [("f", name), ("l", line), ("n", column), ("t", page.split("/")[0][2:]),
                      ("page", page), ("o", comment), ("S", spans), ("h", hier)]
            handle.write(record([f for f in fields if f[1]], 0))
    say(f"{len(points)} points of {args.source_dir} written to {args.out}")
    return 0


def fold(args):
    """Drop the hierarchy and the module variant of every point, so that merging sums
    the copies of one source point"""
    with open(args.data, errors="strict") as source, open(args.out, "w") as out:
        for text in source:
            if text.startswith("C '"):
                key, _, count = text.rstrip().rpartition("' ")
                fields = [f.split("\x02", 1) for f in key[3:].split("\x01") if f]
                kind = dict(fields)["t"]
                text = record([(name, f"v_{kind}" if name == "page" else value)
                               for name, value in fields if name != "h"], count)
            out.write(text)
    return 0


def check_runs(args):
    """List the data file of every expected run, and fail on a missing or empty one"""
    with open(args.runs) as handle:
        runs = sorted(set(handle.read().split()))
    found, failed = [], not runs
    if not runs:
        say("FAIL: the list of expected runs is empty")
    for run in runs:
        path = os.path.join(args.data, run + ".dat")
        if not os.path.exists(path):
            say(f"FAIL: data file {path} is missing")
            failed = True
            continue
        with open(path, errors="replace") as handle:
            if handle.readline().strip() != HEADER:
                say(f"FAIL: data file {path} has no coverage header")
                failed = True
                continue
        found.append(path)
    expected = {os.path.join(args.data, run + ".dat") for run in runs}
    for path in sorted(set(glob.glob(os.path.join(args.data, "*.dat"))) - expected):
        say(f"data file {path} is not expected and is not merged")
    with open(args.out, "w") as handle:
        handle.write("\n".join(found) + "\n")
    say(f"{len(found)} of {len(runs)} expected data files found")
    return 1 if failed else 0


def read_summary(path):
    figures = {}
    with open(path) as handle:
        for text in handle:
            match = SUMMARY.match(text.rstrip())
            if match:
                figures[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    if set(figures) != {"lines", "branches"}:
        raise ValueError(f"no line and branch summary in {path}")
    return figures


def check_figures(args):
    """Check the summary against the targets, and that no excluded line was reached"""
    try:
        counted = read_summary(args.summary)
        whole = read_summary(args.unexcluded)
    except (OSError, ValueError) as error:
        say(f"FAIL: {error}")
        return 1
    failed = False
    for kind, target in (("lines", args.line_target), ("branches", args.branch_target)):
        hit, total = counted[kind]
        rate = 100.0 * hit / total if total else 0.0
        say(f"{kind} {rate:.1f}% ({hit} of {total}), target {target}%")
        if rate < target:
            say(f"FAIL: {kind} below {target}%")
            failed = True
    with open(args.info) as handle:
        counted_files = {text[3:].strip() for text in handle if text.startswith("SF:")}
    for path in sorted(glob.glob("rtl/**/*.sv", recursive=True)):
        with open(path) as handle:
            logic = re.search(r"\balways(_ff|_comb|_latch)?\b", handle.read())
        if logic and path not in counted_files:
            say(f"FAIL: {path} holds logic but no build has a coverage point in it")
            failed = True
    reached = whole["lines"][0] - counted["lines"][0]
    say(f"{whole['lines'][1] - counted['lines'][1]} lines excluded, {reached} of them reached")
    if reached:
        say("FAIL: an exclusion covers a line that a run reached")
        failed = True
    return 1 if failed else 0


def read_names(path, pattern):
    if not os.path.exists(path):
        return {}
    with open(path) as handle:
        return dict(m.groups() for m in map(re.compile(pattern).match, handle) if m)


def check_cover(args):
    """Hit counts of the test plan's cover points in the merged data"""
    counts = {}
    with open(args.merged) as handle:
        for text in handle:
            if text.startswith("C '"):
                key, _, count = text.rstrip().rpartition("' ")
                fields = dict(f.split("\x02", 1) for f in key[3:].split("\x01") if f)
                if fields.get("t") == "user":
                    name = fields["o"].split(".")[-1]
                    counts[name] = counts.get(name, 0) + int(count)
    plan = read_names(args.plan, r"^\s*\*\s+-\s+``(cp_\w+)``()")
    known = read_names(args.known_unhit, r"^(cp_\w+)\s+(\S.*)$")
    failed = not plan
    if not plan:
        say(f"FAIL: no cover point read from {args.plan}")
    for name in plan:
        count = counts.get(name)
        state = "missing" if count is None else str(count)
        if count is None or (count == 0 and name not in known):
            failed = True
            state += "  FAIL"
        elif count == 0:
            state += "  known miss: " + known[name]
        elif name in known:
            failed = True
            state += "  FAIL: hit, but listed in " + args.known_unhit
        print(f"  {name:<48} {state}")
    for name in sorted(set(known) - set(plan)):
        say(f"FAIL: {name} of {args.known_unhit} is not in the test plan")
        failed = True
    hit = sum(1 for name in plan if counts.get(name))
    say(f"cover points of the test plan: {hit} of {len(plan)} hit, {len(known)} known misses")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    points = commands.add_parser("points")
    points.add_argument("--source-dir", required=True)
    points.add_argument("--out", required=True)
    folded = commands.add_parser("fold")
    folded.add_argument("--data", required=True)
    folded.add_argument("--out", required=True)
    runs = commands.add_parser("runs")
    runs.add_argument("--data", required=True)
    runs.add_argument("--runs", required=True)
    runs.add_argument("--out", required=True)
    figures = commands.add_parser("figures")
    figures.add_argument("--summary", required=True)
    figures.add_argument("--unexcluded", required=True)
    figures.add_argument("--info", required=True)
    figures.add_argument("--line-target", type=float, required=True)
    figures.add_argument("--branch-target", type=float, required=True)
    cover = commands.add_parser("cover")
    cover.add_argument("--merged", required=True)
    cover.add_argument("--plan", required=True)
    cover.add_argument("--known-unhit", required=True)
    args = parser.parse_args()
    action = {"points": take_points, "fold": fold, "runs": check_runs, "figures": check_figures,
              "cover": check_cover}[args.command]
    return action(args)


if __name__ == "__main__":
    sys.exit(main())
