#!/usr/bin/env python3
"""Coverage report

'points' reads the coverage points that Verilator placed in the C++ of a
converted testbench and writes them as a data file with zero counts.

'report' checks that every expected run left a readable data file, merges the
files of each build and of all builds with verilator_coverage, adds the points
of the configurations that Verilator only converts, applies the exclusions,
and writes line and branch figures per file under rtl/, per build and in total,
with the hit count of every cover point of the test plan. It exits 1 below
either target, on a missing or unreadable file, a stale or reached exclusion,
or a cover point of the plan never hit and not listed as a known miss.

A line is a source line that a line or branch point spans. It is hit when one
of those points has a count. A branch is one arm of a decision: an if or else
arm, a case item or an arm of ?:.
"""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '(.*)' (\d+)$")
INSERT = re.compile(r'__vlCoverInsert\([^,]+, first, (?:true|false), "([^"]*)", (\d+), (\d+), '
                    r'"([^"]*)", "([^"]*)", "([^"]*)", "([^"]*)"')
ARMS = ("if", "else", "elsif", "case")
KINDS = ("line", "branch", "user")


def say(text):
    print(f"coverage: {text}", flush=True)


class DataError(Exception):
    pass


def rtl_path(name):
    """Path under rtl/ of a recorded file name, or None outside rtl/"""
    name = name.replace("\\", "/")
    if name.startswith("rtl/"):
        return name
    index = name.rfind("/rtl/")
    return name[index + 1:] if index >= 0 else None


def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        name, sep, value = item.partition("\x02")
        if not sep:
            raise DataError(f"field without value: {item!r}")
        fields[name] = value
    return fields


def read_data(path):
    """Points of one data file as {(file, line, column, kind, comment): (count, spans)}"""
    points = {}
    try:
        with open(path, errors="strict") as handle:
            lines = handle.read().split("\n")
    except (OSError, UnicodeDecodeError) as error:
        raise DataError(f"{path}: unreadable ({error})")
    if not lines or lines[0].strip() != HEADER:
        raise DataError(f"{path}: no coverage header")
    for number, text in enumerate(lines[1:], start=2):
        if not text.strip():
            continue
        match = RECORD.match(text)
        if not match:
            raise DataError(f"{path}:{number}: unparsed line")
        try:
            fields = parse_key(match.group(1))
            kind = fields.get("t") or fields["page"].split("/")[0].removeprefix("v_")
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
        except (DataError, KeyError, ValueError) as error:
            raise DataError(f"{path}:{number}: unparsed record ({error})")
        if kind not in KINDS:
            raise DataError(f"{path}:{number}: coverage kind {kind} not expected")
        count, spans = points.get(key, (0, ""))
        points[key] = (count + int(match.group(2)), spans or fields.get("S", ""))
    if not points:
        raise DataError(f"{path}: holds no coverage point")
    return points


def write_data(path, points):
    with open(path, "w") as handle:
        handle.write(HEADER + "\n")
        for (name, line, column, kind, comment), (count, spans) in sorted(points.items()):
            fields = [("f", name), ("l", str(line)), ("n", str(column)), ("t", kind),
                      ("page", f"v_{kind}/points"), ("o", comment)]
            if spans:
                fields.append(("S", spans))
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields)
            handle.write(f"C '{key}' {count}\n")


def span_lines(spans, line):
    if not spans:
        return [line]
    result = []
    for part in spans.split(","):
        low, _, high = part.partition("-")
        result.extend(range(int(low), int(high or low) + 1))
    return result


def point_lines(kind, line, spans):
    """Source lines of a point: its spans, or its own line for a line point without them"""
    if kind == "user" or (not spans and kind != "line"):
        return []
    return span_lines(spans, line)


def is_arm(kind, comment):
    return kind == "branch" or (kind == "line" and comment in ARMS)


# Points of a converted testbench

def take_points(args):
    points = {}
    sources = sorted(glob.glob(os.path.join(args.source_dir, "*.cpp")))
    if not sources:
        say(f"no C++ in {args.source_dir}")
        return 1
    for source in sources:
        with open(source, errors="replace") as handle:
            for match in INSERT.finditer(handle.read()):
                name, line, column, _hier, page, comment, spans = match.groups()
                kind = page.split("/")[0].removeprefix("v_")
                if kind not in KINDS:
                    say(f"{source}: coverage kind {kind} not expected")
                    return 1
                points[(name, int(line), int(column), kind, comment)] = (0, spans)
    if not points:
        say(f"no coverage point in the C++ of {args.source_dir}")
        return 1
    write_data(args.out, points)
    say(f"{len(points)} points from {len(sources)} files of {args.source_dir}")
    return 0


# Exclusions

class Exclusion:
    def __init__(self, number, pattern, where, reason):
        self.number = number
        self.pattern = pattern
        self.where = where
        self.reason = reason
        self.points = 0
        self.lines = 0
        if where.startswith('"'):
            self.marker = where.strip('"')
            self.low = self.high = None
        else:
            self.marker = None
            low, _, high = where.partition("-")
            self.low, self.high = int(low), int(high or low)

    def covers(self, name, line, text):
        if not fnmatch.fnmatch(name, self.pattern):
            return False
        if self.marker is not None:
            return self.marker in text
        return self.low <= line <= self.high


def read_exclusions(path, problems):
    exclusions = []
    if not os.path.exists(path):
        problems.append(f"exclusion file {path} missing")
        return exclusions
    form = re.compile(r'^(\S+)\s+(\d+(?:-\d+)?|"[^"]+")\s+(\S.*)$')
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = form.match(text)
            if not match:
                problems.append(f"{path}:{number}: unparsed exclusion")
                continue
            exclusions.append(Exclusion(number, *match.groups()))
    return exclusions


# Test plan and known misses

def read_plan(path, problems):
    """Cover point names in the first column of the plan's list-tables"""
    if not os.path.exists(path):
        problems.append(f"test plan {path} missing")
        return []
    names = []
    first_cell = re.compile(r"^\s*\*\s+-\s+``(cp_\w+)``")
    with open(path) as handle:
        for text in handle:
            match = first_cell.match(text)
            if match and match.group(1) not in names:
                names.append(match.group(1))
    if not names:
        problems.append(f"test plan {path} lists no cover point")
    return names


def read_named_reasons(path, problems, what):
    entries = {}
    if not os.path.exists(path):
        problems.append(f"{what} file {path} missing")
        return entries
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            name, _, reason = text.partition(" ")
            if not reason.strip():
                problems.append(f"{path}:{number}: {what} entry without a reason")
                continue
            entries[name] = reason.strip()
    return entries


# Figures

class Figures:
    def __init__(self):
        self.lines = {}
        self.arms = {}

    def add(self, name, line, column, kind, comment, count, lines):
        if kind == "user":
            return
        for covered in lines:
            key = (name, covered)
            self.lines[key] = self.lines.get(key, 0) + count
        if is_arm(kind, comment):
            key = (name, line, column, comment)
            self.arms[key] = self.arms.get(key, 0) + count

    def by_file(self):
        files = defaultdict(lambda: [0, 0, 0, 0])
        for (name, _), count in self.lines.items():
            files[name][1] += 1
            files[name][0] += count > 0
        for (name, *_), count in self.arms.items():
            files[name][3] += 1
            files[name][2] += count > 0
        return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    return f"{percent(hit, total):5.1f}% ({hit}/{total})"


def merge(tool_files, out):
    command = ["verilator_coverage", "--write", out] + tool_files
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(out):
        raise DataError(f"verilator_coverage could not merge into {out}: "
                        f"{(result.stdout + result.stderr).strip()[-400:]}")


def source_lines(name, cache):
    if name not in cache:
        try:
            with open(name, errors="replace") as handle:
                cache[name] = handle.read().split("\n")
        except OSError:
            cache[name] = []
    return cache[name]


def report(args):
    problems = []
    notes = []
    out = []

    # Check every expected data file
    with open(args.runs) as handle:
        runs = sorted(set(handle.read().split()))
    if not runs:
        problems.append("the list of expected runs is empty")
    say(f"checking {len(runs)} data files in {args.data}")
    groups = defaultdict(list)
    for run in runs:
        path = os.path.join(args.data, run + ".dat")
        if not os.path.exists(path):
            problems.append(f"data file missing: {path}")
            continue
        try:
            read_data(path)
        except DataError as error:
            problems.append(str(error))
            continue
        target, build = run.split(".")[:2]
        groups[f"{target}.{build}"].append(path)
    present = {os.path.basename(p)[:-4] for p in glob.glob(os.path.join(args.data, "*.dat"))}
    for name in sorted(present - set(runs)):
        notes.append(f"data file {name}.dat is not expected and was not merged")

    # Merge each build, then every build
    os.makedirs(args.merged_dir, exist_ok=True)
    for old in glob.glob(os.path.join(args.merged_dir, "*.dat")):
        os.remove(old)
    builds = {}
    for group in sorted(groups):
        merged = os.path.join(args.merged_dir, group + ".dat")
        say(f"merging {len(groups[group])} runs of {group}")
        try:
            merge(groups[group], merged)
            builds[group] = read_data(merged)
        except DataError as error:
            problems.append(str(error))
    total_points = {}
    if builds:
        merged = os.path.join(args.merged_dir, "all.dat")
        say(f"merging {len(builds)} builds into {merged}")
        try:
            merge([os.path.join(args.merged_dir, g + ".dat") for g in sorted(builds)], merged)
            total_points = read_data(merged)
        except DataError as error:
            problems.append(str(error))

    # Add the points of the converted configurations
    converted = 0
    for path in args.points:
        try:
            extra = read_data(path)
        except DataError as error:
            problems.append(str(error))
            continue
        for key, (_, spans) in extra.items():
            if key not in total_points:
                total_points[key] = (0, spans)
                converted += 1 if rtl_path(key[0]) else 0
    say(f"{converted} points under rtl/ exist only in the converted configurations")

    # Apply the exclusions
    exclusions = read_exclusions(args.exclusions, problems)
    cache = {}
    excluded_lines = set()

    def excluded(name, line):
        hits = [e for e in exclusions if e.covers(name, line, source_lines(name, cache)[line - 1]
                                                  if line <= len(source_lines(name, cache)) else "")]
        return hits

    total = Figures()
    excluded_points = 0
    for (name, line, column, kind, comment), (count, spans) in sorted(total_points.items()):
        path = rtl_path(name)
        if path is None or kind == "user":
            continue
        matched = excluded(path, line)
        if matched:
            excluded_points += 1
            for exclusion in matched:
                exclusion.points += 1
                if count:
                    problems.append(f"exclusion {args.exclusions}:{exclusion.number} covers "
                                    f"{path}:{line} ({comment}), which runs reached {count} times")
            continue
        kept = []
        for covered in point_lines(kind, line, spans):
            if excluded(path, covered):
                excluded_lines.add((path, covered))
            else:
                kept.append(covered)
        total.add(path, line, column, kind, comment, count, kept)
    for exclusion in exclusions:
        exclusion.lines = sum(1 for name, n in excluded_lines
                              if exclusion.covers(name, n, source_lines(name, cache)[n - 1]))
        if not exclusion.points and not exclusion.lines:
            problems.append(f"exclusion {args.exclusions}:{exclusion.number} matches no point")

    # Files under rtl/
    files = total.by_file()
    rtl_files = sorted(os.path.relpath(p, os.path.dirname(os.path.abspath(args.rtl)))
                       for p in glob.glob(os.path.join(args.rtl, "**", "*.sv"), recursive=True))
    line_hit = sum(v[0] for v in files.values())
    line_all = sum(v[1] for v in files.values())
    arm_hit = sum(v[2] for v in files.values())
    arm_all = sum(v[3] for v in files.values())

    out.append("Coverage of the RTL")
    out.append("")
    out.append(f"Lines     {figure(line_hit, line_all)}   target {args.line_target}%")
    out.append(f"Branches  {figure(arm_hit, arm_all)}   target {args.branch_target}%")
    out.append(f"Runs merged: {sum(len(v) for v in groups.values())} of {len(runs)} expected, "
               f"in {len(builds)} builds")
    out.append(f"Points that exist only in configurations Verilator converts but does not "
               f"build (counted as missed unless reached elsewhere): {converted}")
    out.append(f"Exclusions: {len(exclusions)} entries, {excluded_points} points "
               f"and {len(excluded_lines)} lines excluded")
    out.append("")
    out.append("Per file (lines, branches)")
    width = max(len(name) for name in rtl_files) if rtl_files else 20
    for name in rtl_files:
        if name in files:
            hit, all_lines, arms_hit, arms_all = files[name]
            out.append(f"  {name:<{width}}  {figure(hit, all_lines):>22}  "
                       f"{figure(arms_hit, arms_all):>22}")
        else:
            out.append(f"  {name:<{width}}  no line or branch point in any build")
            text = "\n".join(source_lines(name, cache))
            if re.search(r"\b(always|always_ff|always_comb|assign)\b", text):
                problems.append(f"{name} holds logic but no build has a coverage point in it")
    for name in sorted(set(files) - set(rtl_files)):
        notes.append(f"points for {name}, which is not a file under {args.rtl}/")

    out.append("")
    out.append("Worst files, by lines and branches missed")
    ranked = sorted(files.items(), key=lambda item: -((item[1][1] - item[1][0])
                                                      + (item[1][3] - item[1][2])))
    for name, (hit, all_lines, arms_hit, arms_all) in ranked[:10]:
        out.append(f"  {name:<{width}}  {all_lines - hit:5d} lines and {arms_all - arms_hit:5d} "
                   f"branches missed")

    out.append("")
    out.append("Per build, over the points of its own RTL (lines, branches)")
    for group, points in sorted(builds.items()):
        figures = Figures()
        for (name, line, column, kind, comment), (count, spans) in points.items():
            path = rtl_path(name)
            if path is not None and not excluded(path, line):
                kept = [n for n in point_lines(kind, line, spans) if not excluded(path, n)]
                figures.add(path, line, column, kind, comment, count, kept)
        per = figures.by_file()
        hit = sum(v[0] for v in per.values())
        all_lines = sum(v[1] for v in per.values())
        arms_hit = sum(v[2] for v in per.values())
        arms_all = sum(v[3] for v in per.values())
        out.append(f"  {group:<32} {len(groups[group]):4d} runs  {figure(hit, all_lines):>22}  "
                   f"{figure(arms_hit, arms_all):>22}")

    # Configurations that Verilator cannot build
    out.append("")
    out.append("Configurations that Verilator does not build")
    unbuilt = read_named_reasons(args.unbuilt, problems, "unbuilt configuration")
    for name, reason in unbuilt.items():
        out.append(f"  {name}: {reason}")

    # Cover points of the test plan
    out.append("")
    plan = read_plan(args.test_plan, problems)
    known = read_named_reasons(args.known_unhit, problems, "known miss")
    user = defaultdict(int)
    for (name, line, column, kind, comment), (count, _) in total_points.items():
        if kind == "user":
            user[comment.split(".")[-1]] += count
    hit_points = sum(1 for name in plan if user.get(name, 0) > 0)
    out.append(f"Cover points of the test plan: {hit_points} of {len(plan)} hit")
    for name in plan:
        count = user.get(name)
        if count:
            out.append(f"  {name:<48} {count}")
        elif name in known:
            out.append(f"  {name:<48} {'missing' if count is None else 0}  known miss: {known[name]}")
        else:
            out.append(f"  {name:<48} {'missing' if count is None else 0}")
            problems.append(f"cover point {name} " +
                            ("is in no data file" if count is None else "was never hit"))
    for name in sorted(set(known) - set(plan)):
        notes.append(f"known miss {name} is not in the test plan")

    # Exclusions in full
    out.append("")
    out.append("Exclusions")
    for exclusion in exclusions:
        out.append(f"  {exclusion.pattern} {exclusion.where}: {exclusion.points} points, "
                   f"{exclusion.lines} lines; {exclusion.reason}")

    # Targets
    if percent(line_hit, line_all) < args.line_target:
        problems.append(f"lines {percent(line_hit, line_all):.1f}% below {args.line_target}%")
    if percent(arm_hit, arm_all) < args.branch_target:
        problems.append(f"branches {percent(arm_hit, arm_all):.1f}% below {args.branch_target}%")
    if not line_all or not arm_all:
        problems.append("no line or branch point was read")

    out.append("")
    out.extend(f"Note: {note}" for note in notes)
    out.extend(f"FAIL: {problem}" for problem in problems)
    out.append("coverage: " + ("FAILED" if problems else "passed"))
    os.makedirs(os.path.dirname(os.path.abspath(args.report)), exist_ok=True)
    with open(args.report, "w") as handle:
        handle.write("\n".join(out) + "\n")
    print("\n".join(out), flush=True)
    say(f"report written to {args.report}")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    points = commands.add_parser("points")
    points.add_argument("--source-dir", required=True)
    points.add_argument("--out", required=True)
    full = commands.add_parser("report")
    full.add_argument("--data", required=True)
    full.add_argument("--runs", required=True)
    full.add_argument("--points", nargs="*", default=[])
    full.add_argument("--unbuilt", required=True)
    full.add_argument("--exclusions", required=True)
    full.add_argument("--known-unhit", required=True)
    full.add_argument("--test-plan", required=True)
    full.add_argument("--rtl", required=True)
    full.add_argument("--merged-dir", required=True)
    full.add_argument("--report", required=True)
    full.add_argument("--line-target", type=float, required=True)
    full.add_argument("--branch-target", type=float, required=True)
    args = parser.parse_args()
    try:
        return take_points(args) if args.command == "points" else report(args)
    except DataError as error:
        say(f"FAIL: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
