#!/usr/bin/env python3
"""Formal proof runner

Runs every SymbiYosys job dv/formal/*.sby, task by task, and every mutant
equivalence proof of dv/formal/mutant_proofs.csv that has a limit, side by side under one job
server. Each task prints one 'PASS name' or 'FAIL name' line and the run ends
with one 'N passed, N failed' line. A task fails when the solver finds a
counterexample, leaves the property undecided, leaves a cover unreached, runs
past its limit or cannot start.

Each .sby carries a '# limit: SECONDS' line, the wall-clock limit of each of its
tasks, and a task in bmc mode also a '# depth: N because ...' line. Each job
has at least one prove or bmc task and one cover task. An optional
'# cost: TASK SECONDS, ...' line gives the CPU seconds that each task took
when last measured. Tasks start in order of that cost, the longest first, so
that no long task starts last; a task without one is placed by its limit.
"""

import argparse
import csv
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from run_tests import JobServer  # noqa: E402

LIMIT_LINE = re.compile(r"^#\s*limit:\s*(\d+)\s*$", re.M)
COST_LINE = re.compile(r"^#\s*cost:\s*(.*)$", re.M)
DEPTH_LINE = re.compile(r"^#\s*depth:\s*(\d+)\s+because\s+\S", re.M)
SECTION_LINE = re.compile(r"^\[(\w+)\]\s*$")
PROVE_MODES = ("prove", "bmc")


class Task:
    def __init__(self, name, command, limit, work, log, error=None, cost=None):
        self.name = name
        self.command = command
        self.limit = limit
        self.work = work
        self.log = log
        self.error = error
        self.cost = limit if cost is None else cost


def sections(text):
    """Split a .sby file into its sections' lines"""
    result = {}
    current = None
    for line in text.splitlines():
        match = SECTION_LINE.match(line.strip())
        if match:
            current = match.group(1)
            result.setdefault(current, [])
        elif current is not None:
            result[current].append(line)
    return result


def task_mode(options, task):
    """The mode that the options section gives a task, with 'name:' and '~name:' prefixes"""
    mode = None
    for line in options:
        line = line.split("#", 1)[0].strip()
        prefix, colon, rest = line.partition(":")
        if colon:
            names = prefix.split()
            chosen = [n for n in names if not n.startswith("~")]
            refused = [n[1:] for n in names if n.startswith("~")]
            if task in refused or (chosen and task not in chosen):
                continue
            line = rest.strip()
        words = line.split()
        if len(words) == 2 and words[0] == "mode":
            mode = words[1]
    return mode


def sby_tasks(path, out):
    """Tasks of one .sby job, or one task that fails at once if the job is malformed"""
    name = os.path.splitext(os.path.basename(path))[0]
    work_root = os.path.join(out, name)
    with open(path) as handle:
        text = handle.read()

    def broken(reason):
        return [Task(name, None, 0, work_root, os.path.join(work_root, "job.log"), reason)]

    limit = LIMIT_LINE.search(text)
    if not limit:
        return broken("no '# limit: SECONDS' line")
    parts = sections(text)
    task_names = [line.split(":")[0].strip() for line in parts.get("tasks", [])
                  if line.split("#", 1)[0].strip()]
    task_names = [task.split()[0] for task in task_names]
    if not task_names:
        return broken("no [tasks] section with a proof and a cover task")
    modes = {task: task_mode(parts.get("options", []), task) for task in task_names}
    if "cover" not in modes.values():
        return broken("no task in cover mode, so the harness may be vacuous")
    if not any(mode in PROVE_MODES for mode in modes.values()):
        return broken("no task in prove or bmc mode")
    if "bmc" in modes.values() and not DEPTH_LINE.search(text):
        return broken("a bmc task without a '# depth: N because ...' line")

    costs = {}
    cost_line = COST_LINE.search(text)
    if cost_line:
        for item in cost_line.group(1).split(","):
            words = item.split()
            if len(words) != 2 or words[0] not in task_names or not words[1].isdigit():
                return broken(f"cannot read '{item.strip()}' of its '# cost:' line")
            costs[words[0]] = int(words[1])

    tasks = []
    for task in task_names:
        work = os.path.join(work_root, task)
        command = ["sby", "-f", path, task, "-d", work]
        tasks.append(Task(f"{name}.{task}", command, int(limit.group(1)), work,
                          os.path.join(work_root, f"{task}.log"), cost=costs.get(task)))
    return tasks


def mutant_tasks(table, out, notes):
    """One equivalence proof task for each row of the mutant proof list"""
    tasks = []
    with open(table) as handle:
        for row in csv.DictReader(handle):
            name = f"mutant-{row['id']}"
            work = os.path.join(out, "mutant")
            log = os.path.join(work, f"{row['id']}.log")
            if not row.get("limit", "").strip():
                notes.append((name, f"Not run: {name}, listed without a limit (the Formal proofs "
                              "document says why)"))
                continue
            if not row["limit"].strip().isdigit():
                tasks.append(Task(name, None, 0, work, log, "limit is not a number"))
                continue
            limit = int(row["limit"])
            command = [sys.executable, "dv/formal/prove_mutant.py", row["id"], "--out", work,
                       "--timeout", str(max(limit - 15, 1))]
            tasks.append(Task(name, command, limit, os.path.join(work, row["id"]), log))
    return tasks


def wait_child(proc, limit):
    """Wait for a task and every process it waited for; return the exit code and
    CPU seconds, or None for the code when it ran past its limit"""
    deadline = time.time() + limit
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid == proc.pid:
            proc.returncode = os.waitstatus_to_exitcode(status)
            return proc.returncode, usage.ru_utime + usage.ru_stime
        if time.time() > deadline:
            os.killpg(proc.pid, signal.SIGKILL)
            _, status, usage = os.wait4(proc.pid, 0)
            proc.returncode = os.waitstatus_to_exitcode(status)
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(0.5)


def run_task(task, jobs):
    """Run one task under the job server; kill its whole group at the limit"""
    token = jobs.acquire()
    start = time.time()
    try:
        if os.path.isdir(task.work):
            shutil.rmtree(task.work)
        os.makedirs(os.path.dirname(task.work), exist_ok=True)
        with open(task.log, "w") as log:
            try:
                proc = subprocess.Popen(task.command, stdout=log, stderr=subprocess.STDOUT,
                                        start_new_session=True)
            except OSError as error:
                return f"cannot start: {error}", time.time() - start, 0.0
            code, cpu = wait_child(proc, task.limit)
            if code is None:
                return f"ran past its limit of {task.limit} s", time.time() - start, cpu
    finally:
        jobs.release(token)
    return verdict(task, code), time.time() - start, cpu


def verdict(task, code):
    """None for a pass, else the reason the task failed"""
    status_path = os.path.join(task.work, "status")
    status = ""
    if os.path.exists(status_path):
        with open(status_path) as handle:
            words = handle.read().split()
            status = words[0] if words else ""
    if task.command[0] == "sby":
        if code == 0 and status == "PASS":
            return None
        with open(task.log, errors="replace") as handle:
            text = handle.read()
        if "unreached cover statements" in text:
            return "a cover statement was not reached"
        return f"sby ended {status or 'without a status'} (exit {code})"
    if code == 0:
        return None
    return f"exit {code}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--jobs-dir", default="dv/formal")
    parser.add_argument("--mutants", default="dv/formal/mutant_proofs.csv")
    parser.add_argument("--only", default="", help="job names to run, all when empty")
    args = parser.parse_args()

    # Refuse to run without the solvers' front end
    for tool in ("sby", "yosys", "yosys-abc"):
        if shutil.which(tool) is None:
            print(f"FAIL formal: {tool} is not installed", flush=True)
            print("0 passed, 1 failed", flush=True)
            return 1

    # Collect the tasks, costliest first
    tasks = []
    for path in sorted(glob.glob(os.path.join(args.jobs_dir, "*.sby"))):
        tasks += sby_tasks(path, args.out)
    notes = []
    if os.path.exists(args.mutants):
        tasks += mutant_tasks(args.mutants, args.out, notes)
    wanted = args.only.split()
    if wanted:
        tasks = [task for task in tasks
                 if task.name in wanted or task.name.split(".")[0] in wanted]
    for name, note in notes:
        if not wanted or name in wanted:
            print(note, flush=True)
    if not tasks:
        print("FAIL formal: no proof to run", flush=True)
        print("0 passed, 1 failed", flush=True)
        return 1
    tasks.sort(key=lambda task: (-task.cost, task.name))
    print(f"Running {len(tasks)} formal tasks on {args.jobs} jobs", flush=True)

    jobs = JobServer(args.jobs)
    lock = threading.Lock()
    results = []
    queue = list(tasks)

    def worker():
        while True:
            with lock:
                if not queue:
                    return
                task = queue.pop(0)
            if task.error:
                reason, seconds, cpu = task.error, 0.0, 0.0
            else:
                print(f"Starting {task.name} (limit {task.limit} s)", flush=True)
                reason, seconds, cpu = run_task(task, jobs)
            with lock:
                results.append((task, reason, seconds, cpu))
                if reason is None:
                    print(f"PASS {task.name} in {seconds:.0f} s of {task.limit} s, "
                          f"{cpu:.0f} CPU s", flush=True)
                else:
                    print(f"FAIL {task.name}: {reason}, {seconds:.0f} s, {cpu:.0f} CPU s, "
                          f"log {task.log}", flush=True)

    start = time.time()
    threads = [threading.Thread(target=worker) for _ in range(args.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    jobs.close()

    passed = sum(1 for _, reason, _, _ in results if reason is None)
    failed = len(results) - passed
    total_cpu = sum(cpu for _, _, _, cpu in results)
    print(f"Formal run took {time.time() - start:.0f} s and {total_cpu:.0f} CPU s")
    for task, reason, seconds, cpu in sorted(results, key=lambda item: item[0].name):
        print(f"  {seconds:6.0f} s {cpu:6.0f} CPU s  {task.name}  "
              f"{'PASS' if reason is None else 'FAIL'}")
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
