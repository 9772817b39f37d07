#!/usr/bin/env python3
"""Run the mutant table

Each row is applied to its own copy of the tracked tree and the row's test
target is run there. A mutant is killed when the test reports a failing case,
an assertion fails or the cycle watchdog fires. A copy that does not build, a
wall-clock time-out or a failing case listed in dv/known_failures.txt is no
kill. Rows with a written waiver may survive, at most two.

A row's test is a make target, optionally followed by make variable settings that
narrow it to the cases that kill the row. A row also names in its case column
the one case that kills it, in the form its testbench takes. Where the test
target has a --case-run item, that case runs first, alone and in the smallest
build that holds it. When it does not kill the row, the whole test runs in the
same copy, so no row is judged on less than its test. A testbench that runs
all its cases in one short run has no such item, and its row runs the test. The run of a row stops at the
first sign of a kill, because the rest of the test cannot undo it: a failing
case, an assertion, a watchdog or, for a test target given an --error-mark,
the first line by which its testbench reports a failed check. Every copy
builds its testbenches under one job server with --jobs slots, through the
compiler cache that the Makefile names, so a copy compiles again only the
generated C++ that its mutant changed.

A row may name in its test a build that make test does not run, such as a
smaller network given by make variables (a setting with spaces is quoted).
Such a row is listed in --control-rows, and its whole test first runs in the
copy without the fault and must pass, so that no kill comes from the build
itself. The fault is then applied in the same copy.

A row whose removed column gives a reason (its line is gone or it does not
build) stays in the table but is not run.

Every other row must name the line it was drawn on, and that line must still
hold the row's old text. A row whose line no longer does fails and is not
run, because an edit above it has moved its line, and where the text stands
more than once the runner cannot tell which line the row was drawn on. Its
message names the lines that hold the text now, and the summary lists every
such row. With --check, only the lines of every row of the table are checked.
"""

import argparse
import concurrent.futures
import csv
import ctypes
import fcntl
import os
import re
import shlex
import shutil
import signal
import struct
import subprocess
import sys
import termios
import threading
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from run_tests import JobServer, load_known  # noqa: E402

CASE = re.compile(r"^(PASS|FAIL) (\S+)")

# A failed assertion, a stop or the cycle watchdog in the run is a kill
KILL_MARKS = ("Assertion failed", "Verilog $stop", "$fatal", "watchdog", "Watchdog")

# A build that fails prints one of these (Verilator, the compiler, the linker, make, the
# unit targets); no case line after it is a kill
BUILD_ERROR = re.compile(r"%Error: Exiting due to|^\S+:\d+(:\d+)?: (fatal )?error: |"
                         r"collect2: error|No rule to make target|^FAIL build")

# A case that the wall-clock limit of its recipe ended (timeout's exit code) is no kill
WALL_CLOCK_EXIT = re.compile(r"\(exit (124|137)\)")

PR_SET_CHILD_SUBREAPER = 36

# Seconds that a stopped row's makes have to give back their slots and exit
STOP_GRACE = 30


def copy_tree(destination, reuse=()):
    """Copy the tracked tree, then the build outputs in reuse that exist, times kept"""
    if os.path.exists(destination):
        shutil.rmtree(destination)
    files = subprocess.run(["git", "ls-files"], capture_output=True, text=True,
                           check=True).stdout.split()
    for path in files:
        target = os.path.join(destination, path)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(path, target)
    for path in reuse:
        target = os.path.join(destination, path)
        if os.path.isdir(path):
            shutil.copytree(path, target, ignore=shutil.ignore_patterns("*.lock"))
        elif os.path.isfile(path):
            os.makedirs(os.path.dirname(target), exist_ok=True)
            shutil.copy2(path, target)


def line_fault(row):
    """Why the row's line does not hold its old text, or None when it does"""
    path = row["file"]
    try:
        with open(path) as handle:
            lines = handle.read().split("\n")
    except OSError as error:
        return f"cannot read {path}: {error.strerror}"
    try:
        number = int(row["line"])
    except ValueError:
        return f"its line column '{row['line']}' is not a line number"
    if 1 <= number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return None
    found = [str(index + 1) for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not found:
        where = "the text is gone from the file, so give the row a removed reason"
    elif len(found) == 1:
        where = f"the text stands at line {found[0]}"
    else:
        where = (f"the text stands at lines {', '.join(found)}, so find the one the row "
                 "was drawn on in the history of the file")
    return f"{path}:{row['line']} no longer holds its text; {where}"


def apply_row(row, lines):
    """Apply the row's fault to its line of the file's lines; return the line index"""
    index = int(row["line"]) - 1
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    return index


def judge_line(line, state, known=frozenset(), error_mark=None):
    """Read one line of a row's run; return 'killed' when it shows a kill.

    A case of dv/known_failures.txt fails without the mutant, so its failure is no kill.
    A line of error_mark is a failed check of the testbench, which fails the run, and
    counts only while no case is known to fail, because it does not name its case.
    """
    if BUILD_ERROR.search(line):
        state["build_failed"] = True
        return None
    if error_mark and not known and not state["build_failed"] and error_mark.search(line):
        return "killed"
    match = CASE.match(line)
    if match:
        state["cases"] += 1
        if match.group(1) == "FAIL":
            if WALL_CLOCK_EXIT.search(line):
                state["wall_clock"] = True
                return None
            if match.group(2) in known:
                return None
            if not state["build_failed"]:
                return "killed"
        return None
    if not state["build_failed"] and any(mark in line for mark in KILL_MARKS):
        return "killed"
    return None


def session_processes(session):
    """Every process of a session as pid: (parent pid, name, state), read from /proc"""
    found = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                stat = handle.read()
        except OSError:
            continue
        name = stat[stat.index("(") + 1:stat.rindex(")")]
        fields = stat[stat.rindex(")") + 2:].split()
        if int(fields[3]) == session:
            found[int(entry)] = (int(fields[1]), name, fields[0])
    return found


class Stopper:
    """Stops a row's make and everything below it, and counts their CPU time.

    A make killed outright keeps the job server slots that it took for its jobs,
    and the runner then runs fewer rows than it has slots for the rest of the run.
    The stopper therefore kills only the processes without children that are not
    makes, pass after pass, so that every make sees its jobs fail, gives its slots
    back and exits. Past STOP_GRACE seconds it kills whatever is left. The row's
    processes are found by their session, which timeout(1) keeps, so none that
    lost its parent is missed. The runner is the subreaper of the session, so the
    processes whose parents died first are reaped here and their CPU time is
    counted with the row's.
    """

    def __init__(self, proc):
        self.proc = proc
        self.lock = threading.Lock()
        self.thread = None
        self.forced = False
        self.orphans = set()

    def start(self):
        """Stop the row on a thread of its own, so that its output is still read"""
        with self.lock:
            if self.thread is None:
                self.thread = threading.Thread(target=self.stop)
                self.thread.start()

    def stop(self):
        deadline = time.time() + STOP_GRACE
        runner = os.getpid()
        while True:
            processes = session_processes(self.proc.pid)
            self.orphans.update(pid for pid, (parent, _, _) in processes.items()
                                if parent == runner and pid != self.proc.pid)
            live = {pid: item for pid, item in processes.items() if item[2] != "Z"}
            if not live:
                break
            parents = {parent for parent, _, _ in live.values()}
            forced = time.time() > deadline
            self.forced = self.forced or forced
            for pid, (_, name, _) in live.items():
                if forced or (pid not in parents and name != "make"):
                    try:
                        os.kill(pid, signal.SIGKILL)
                    except OSError:
                        pass
            time.sleep(0.05)

    def join(self):
        if self.thread is not None:
            self.thread.join()

    def reap_orphans(self):
        """CPU seconds of the stopped processes that were handed to the runner"""
        seconds = 0.0
        for pid in self.orphans:
            try:
                reaped, _, usage = os.wait4(pid, 0)
            except ChildProcessError:
                continue
            if reaped:
                seconds += usage.ru_utime + usage.ru_stime
        return seconds


def free_slots(jobs):
    """Slots waiting in the job server's pipe, read without taking them"""
    handle = os.open(jobs.path, os.O_RDONLY | os.O_NONBLOCK)
    try:
        return struct.unpack("i", fcntl.ioctl(handle, termios.FIONREAD, b"\0" * 4))[0]
    finally:
        os.close(handle)


def run_step(command, cwd, log, timeout, jobs, known, error_mark=None):
    """Run one make command of a row; return its state, CPU seconds and exit code"""
    state = {"cases": 0, "build_failed": False, "wall_clock": False, "outcome": None}

    # Line-buffer the output of make and of every process below it. A testbench
    # writing to a pipe otherwise holds its lines until it ends, and the run cannot
    # stop at its first failed check.
    if shutil.which("stdbuf"):
        command = ["stdbuf", "-oL"] + command
    proc = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, env=jobs.environment(),
                            start_new_session=True)
    stopper = Stopper(proc)

    def expire():
        state["outcome"] = "timeout"
        stopper.start()

    timer = threading.Timer(timeout, expire)
    timer.start()
    try:
        for raw in proc.stdout:
            line = raw.decode(errors="replace")
            log.write(line)
            if (state["outcome"] is None
                    and judge_line(line, state, known, error_mark) == "killed"):
                state["outcome"] = "killed"
                log.write(f"mutant runner: stopped at the first kill: {line}")
                stopper.start()
    finally:
        timer.cancel()
        proc.stdout.close()
    stopper.join()
    if stopper.forced:
        log.write(f"mutant runner: killed what was left after {STOP_GRACE} s, so its "
                  "makes may have kept job server slots\n")
    _, status, usage = os.wait4(proc.pid, 0)
    proc.returncode = os.waitstatus_to_exitcode(status)
    seconds = usage.ru_utime + usage.ru_stime + stopper.reap_orphans()
    return state, seconds, proc.returncode


def keep_log(work, log_path):
    """Keep a copy's log beside it and remove the copy, whose builds fill the disk"""
    kept = work + ".log"
    shutil.move(log_path, kept)
    shutil.rmtree(work, ignore_errors=True)
    return kept


def outcome_of(state, code):
    """The verdict of one make step of a row"""
    if state["outcome"] in ("killed", "timeout"):
        return state["outcome"]
    if state["build_failed"]:
        return "no-build"
    if state["wall_clock"]:
        return "case past its wall-clock limit"
    if not state["cases"]:
        return "no-build"
    # A part that ran past its own time limit prints no case, so it is no survival either
    if code != 0:
        return f"exit {code} with no failing case"
    return "survived"


def case_command(row, case_runs):
    """Make words that run the row's case alone, or None when it names none"""
    case = (row.get("case") or "").strip()
    target = test_words(row)[0]
    if not case or target not in case_runs:
        return None
    words = []
    for word in case_runs[target].split():
        if word == "{test}":
            words += test_words(row)
        else:
            words.append(word.replace("{case}", case))
    return words


def test_words(row):
    """Make words of the row's test, where a quoted setting may hold spaces"""
    return shlex.split(row["test"])


def apply_fault(row, work):
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    apply_row(row, lines)
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def run_row(row, root, timeout, jobs, make_args, row_args, reuse, known, case_runs,
            control=False, error_marks=None):
    """Returns the row, its outcome, its log, its start and end, its CPU seconds and a note"""
    start = time.time()
    error_mark = (error_marks or {}).get(test_words(row)[0])
    work = os.path.join(root, row["id"])
    copy_tree(work, reuse)
    if not control:
        apply_fault(row, work)
    log_path = os.path.join(work, "mutant.log")
    base = ["make", "--no-print-directory"] + make_args + row_args.get(row["id"], [])
    steps = []
    case_words = case_command(row, case_runs)
    if case_words and case_words != test_words(row):
        steps.append(("case", base + case_words))
    steps.append(("test", base + test_words(row)))
    cpu = 0.0
    note = ""
    token = jobs.acquire()
    try:
        with open(log_path, "w") as log:
            log.write(f"mutant runner: {row['id']} {row['file']}:{row['line']}: "
                      f"{row['old']} -> {row['new']}\n")

            # Run the test of a row whose build make test does not run, without the
            # fault, so that a kill there cannot come from the build itself. The fault is
            # applied after it in the same copy, which then recompiles only what it changes.
            if control:
                log.write(f"mutant runner: running {' '.join(steps[-1][1][2:])} without the "
                          "fault\n")
                log.flush()
                state, seconds, code = run_step(steps[-1][1], work, log, timeout, jobs, known,
                                                error_mark)
                cpu += seconds
                outcome = outcome_of(state, code)
                if outcome != "survived":
                    note = f"its test without the fault ended {outcome}"
                    log.write(f"mutant runner: {note}\n")
                    steps = []
                else:
                    apply_fault(row, work)
            for kind, command in steps:
                log.write(f"mutant runner: running {' '.join(command[2:])}\n")
                log.flush()
                state, seconds, code = run_step(command, work, log, timeout, jobs, known,
                                                error_mark)
                cpu += seconds
                outcome = outcome_of(state, code)
                if kind == "case" and outcome != "killed":
                    note = f"its case {row['case']} ended {outcome}, so the whole test ran"
                    log.write(f"mutant runner: {note}\n")
                    continue
                if kind == "case":
                    note = f"case {row['case']}"
                break
    finally:
        jobs.release(token)
    end = time.time()
    log_path = keep_log(work, log_path)
    if note.startswith("its test without"):
        outcome = note
    return row, outcome, log_path, start, end, cpu, note


def row_order(rows, heavy):
    """Rows whose test target comes early in heavy start first, then table order"""
    rank = {target: index for index, target in enumerate(heavy)}
    return sorted(rows, key=lambda row: rank.get(test_words(row)[0], len(rank)))


def line_faults(rows):
    """Print a failing line for every row whose line does not hold its text; return them"""
    faults = []
    for row in rows:
        fault = line_fault(row)
        if fault:
            faults.append((row["id"], fault))
            print(f"FAIL mutant-{row['id']} line moved: {fault}", flush=True)
    return faults


def list_faults(faults, table):
    for row_id, fault in faults:
        print(f"Line moved: {row_id} {fault}")
    if faults:
        print(f"Give each of these rows the line it was drawn on in {table}")


def check_table(rows, table):
    """Check the line of every row of the table that is not removed"""
    rows = [row for row in rows if not (row.get("removed") or "").strip()]
    print(f"Checking the lines of {len(rows)} mutant rows", flush=True)
    if not rows:
        print("No mutant rows to check")
        print("0 passed, 1 failed")
        return 1
    faults = line_faults(rows)
    list_faults(faults, table)
    print(f"{len(rows) - len(faults)} passed, {len(faults)} failed")
    return 1 if faults else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--units", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--root", default="build/mutants")
    parser.add_argument("--heavy", default="", help="test targets that start first, longest first")
    parser.add_argument("--rows", default="", help="row ids to run, all rows of the units if empty")
    parser.add_argument("--reuse", default="", help="build outputs copied into every copy")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--row-args", default="", help="ID:NAME=VALUE items for single rows")
    parser.add_argument("--error-mark", action="append", default=[],
                        help="TARGET=REGEX: the lines by which the testbench of a test target "
                        "reports a failed check")
    parser.add_argument("--control-rows", default="",
                        help="rows whose test runs first without the fault, because make test "
                        "does not run their build")
    parser.add_argument("--case-run", action="append", default=[],
                        help="TARGET=WORDS: make words that run one case of a test target, "
                        "with {test} for the row's test and {case} for its case")
    parser.add_argument("--check", action="store_true",
                        help="check the line of every row of the table and run nothing")
    parser.add_argument("make_args", nargs="*", help="make variables given to every row")
    args = parser.parse_args()

    units = set(args.units.split())
    wanted = set(args.rows.split())
    with open(args.table) as handle:
        table = list(csv.DictReader(handle))
    if args.check:
        return check_table(table, args.table)
    rows = [row for row in table if row["unit"] in units]
    if wanted:
        rows = [row for row in rows if row["id"] in wanted]
    missing = sorted(wanted - {row["id"] for row in rows})
    for row_id in missing:
        print(f"FAIL mutant-{row_id} is no row of units {' '.join(sorted(units))}", flush=True)
    case_runs = {}
    for item in args.case_run:
        target, _, words = item.partition("=")
        case_runs[target] = words

    # Report the removed rows, which are not run
    for row in rows:
        if (row.get("removed") or "").strip():
            print(f"Not run: mutant-{row['id']} removed from the run: {row['removed']}",
                  flush=True)
    rows = [row for row in rows if not (row.get("removed") or "").strip()]
    if not rows and not missing:
        print("No mutant rows for the units given")
        print("0 passed, 1 failed")
        return 1

    # Fail the rows whose line no longer holds their text, without running them
    faults = line_faults(rows)
    moved = {row_id for row_id, _ in faults}
    rows = [row for row in rows if row["id"] not in moved]

    # Adopt the processes that a stopped row leaves behind, to reap them and count their time
    libc = ctypes.CDLL(None, use_errno=True)
    libc.prctl(PR_SET_CHILD_SUBREAPER, 1, 0, 0, 0)

    rows = row_order(rows, args.heavy.split())
    print(f"Running {len(rows)} mutants of units {' '.join(sorted(units))} on {args.jobs} jobs",
          flush=True)
    start = time.time()
    killed = waived = bad = 0
    total_cpu = 0.0
    times = []
    fallbacks = []
    jobs = JobServer(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        known = load_known(args.known)
        row_args = {}
        for item in args.row_args.split():
            row_id, _, setting = item.partition(":")
            row_args.setdefault(row_id, []).append(setting)
        control = set(args.control_rows.split())
        error_marks = {}
        for item in args.error_mark:
            target, _, pattern = item.partition("=")
            error_marks[target] = re.compile(pattern)
        futures = [pool.submit(run_row, row, args.root, args.timeout, jobs, args.make_args,
                               row_args, args.reuse.split(), known, case_runs,
                               row["id"] in control, error_marks)
                   for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, log, row_start, row_end, cpu, note = future.result()
            seconds = row_end - row_start
            total_cpu += cpu
            times.append((cpu, seconds, row["id"], row["test"]))
            label = f"{row['id']} {row['file']}:{row['line']} {row['operator']}"
            spent = (f"from {row_start - start:.0f} s to {row_end - start:.0f} s, "
                     f"{seconds:.0f} s, {cpu:.0f} CPU s")
            if note.startswith("its case"):
                fallbacks.append(f"{row['id']}: {note}")
            if outcome == "killed":
                killed += 1
                print(f"PASS mutant-{row['id']} killed by {row['test']}"
                      f"{', ' + note if note else ''} ({label}) {spent}", flush=True)
            elif outcome == "survived" and row["waiver"]:
                waived += 1
                print(f"PASS mutant-{row['id']} survived, waived: {row['waiver']} ({label}) "
                      f"{spent}", flush=True)
            else:
                bad += 1
                print(f"FAIL mutant-{row['id']} {outcome} ({label}) {spent}, log {log}",
                      flush=True)

    # Report slots that a stopped make kept, which left the run short of jobs
    returned = free_slots(jobs)
    if returned != args.jobs:
        print(f"Job server: {returned} of {args.jobs} slots came back, so rows ran on fewer "
              "jobs than given")
    jobs.close()

    wall = time.time() - start
    print(f"Costliest rows, of {wall:.0f} s and {total_cpu:.0f} CPU s in all:")
    for cpu, seconds, row_id, test in sorted(times, reverse=True)[:10]:
        print(f"  {cpu:6.0f} CPU s {seconds:6.0f} s  {row_id} {test}")
    print(f"Mutant rows took {total_cpu:.0f} CPU s in {wall:.0f} s on {args.jobs} jobs, "
          f"{total_cpu / max(wall, 1):.2f} CPU s per second")
    for line in fallbacks:
        print(f"Case did not kill: {line}")
    list_faults(faults, args.table)
    bad += len(faults) + len(missing)
    if waived > 2:
        print(f"FAIL mutant-waivers {waived} waived, at most two allowed")
        bad += 1
    print(f"{killed + waived} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
