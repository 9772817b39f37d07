#!/usr/bin/env python3
"""Run the mutant table

Each row is applied to its own copy of the tracked tree and the row's test
target is run there. A mutant is killed when the test reports a failing case,
an assertion fails or the cycle watchdog fires. A copy that does not build or a wall-clock
time-out is no kill. Rows with a written waiver may survive, at most two.

A row's test is a make target, optionally followed by make variable settings that
narrow it to the cases that kill the row. Every copy builds its testbench with the
generated C++ at --opt, under one job server with --jobs slots.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from run_tests import JobServer  # noqa: E402

CASE = re.compile(r"^(PASS|FAIL) \S+", re.MULTILINE)

# A failed assertion, a stop or the cycle watchdog in the run is a kill
KILL_MARKS = ("Assertion failed", "Verilog $stop", "$fatal", "watchdog", "Watchdog")


def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    files = subprocess.run(["git", "ls-files"], capture_output=True, text=True,
                           check=True).stdout.split()
    for path in files:
        target = os.path.join(destination, path)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(path, target)


def apply_row(row, lines):
    """Apply the row's fault to the file's lines; return the line index, or None if gone"""
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that edits above it have moved: the nearest line of the same text
        matches = sorted((abs(i - index), i) for i, text in enumerate(lines)
                         if text.strip() == row["old"])
        if not matches or (len(matches) > 1 and matches[0][0] == matches[1][0]):
            return None
        index = matches[0][1]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    return index


def keep_log(work, log_path):
    """Keep a copy's log beside it and remove the copy, whose builds fill the disk"""
    kept = work + ".log"
    shutil.move(log_path, kept)
    shutil.rmtree(work, ignore_errors=True)
    return kept


def run_row(row, root, timeout, jobs, opt):
    work = os.path.join(root, row["id"])
    copy_tree(work)
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    if apply_row(row, lines) is None:
        return row, "line-gone", ""
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    log_path = os.path.join(work, "mutant.log")
    command = ["make", "--no-print-directory", "-C", work, f"VERILATOR_OPT_FAST={opt}",
               f"SHORT_RUN_OPT={opt}"]
    command += row["test"].split()
    token = jobs.acquire()
    try:
        with open(log_path, "w") as log:
            proc = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                    env=jobs.environment(), start_new_session=True)
            try:
                code = proc.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                return row, "timeout", keep_log(work, log_path)
    finally:
        jobs.release(token)
    log_path = keep_log(work, log_path)
    with open(log_path, errors="replace") as handle:
        text = handle.read()
    cases = CASE.findall(text)
    if "FAIL" in cases or any(mark in text for mark in KILL_MARKS):
        return row, "killed", log_path
    if not cases:
        return row, "no-build", log_path
    # A part that ran past its own time limit prints no case, so it is no survival either
    if code != 0:
        return row, f"exit {code} with no failing case", log_path
    return row, "survived", log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--units", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--root", default="build/mutants")
    parser.add_argument("--opt", default="-O1", help="optimization of the generated C++")
    args = parser.parse_args()

    units = set(args.units.split())
    with open(args.table) as handle:
        rows = [row for row in csv.DictReader(handle) if row["unit"] in units]
    if not rows:
        print("No mutant rows for the units given")
        print("0 passed, 1 failed")
        return 1

    print(f"Running {len(rows)} mutants of units {' '.join(sorted(units))}", flush=True)
    killed = waived = bad = 0
    jobs = JobServer(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, row, args.root, args.timeout, jobs, args.opt)
                   for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, log = future.result()
            label = f"{row['id']} {row['file']}:{row['line']} {row['operator']}"
            if outcome == "killed":
                killed += 1
                print(f"PASS mutant-{row['id']} killed by {row['test']} ({label})", flush=True)
            elif outcome == "survived" and row["waiver"]:
                waived += 1
                print(f"PASS mutant-{row['id']} survived, waived: {row['waiver']} ({label})",
                      flush=True)
            else:
                bad += 1
                print(f"FAIL mutant-{row['id']} {outcome} ({label}) log {log}", flush=True)
    jobs.close()
    if waived > 2:
        print(f"FAIL mutant-waivers {waived} waived, at most two allowed")
        bad += 1
    print(f"{killed + waived} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
