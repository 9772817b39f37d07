#!/usr/bin/env python3
"""Test runner

Runs make test targets side by side, reads the PASS and FAIL lines that each
case prints, and ends with one 'N passed, N failed' line. It prints when each
target starts and ends, in seconds from the start of the run, and the CPU time
of the run over its wall time. A target that exits
non-zero, runs past its wall-clock limit or reports no case at all counts as
a failed case of its own. Cases listed in dv/known_failures.txt are reported
as known failures and do not fail the run; each of them is described in
doc/known_issues.rst.

Build targets run first, each ahead of the test targets that need it, and
report no cases; a build that fails counts as one failed case and fails the
targets that need it without running them. Every make started here shares
one job server with --jobs slots, so the builds of the model's C++ and the
test runs together never use more than --jobs cores.

Targets start in queue order, which should put the longest first. A target
that holds several slots waits for them at the head of the queue. While it
waits, a slot that it cannot use yet is lent to the last ready one-slot
target of the queue, the shortest, so no core stays idle behind a long target.
Lending stops once the slots that have come free and those lent out would
start it, so it starts at most one short target late.
"""

import argparse
import os
import re
import signal
import subprocess
import sys
import tempfile
import threading
import time

CASE_LINE = re.compile(r"^(PASS|FAIL) (\S+)")
FIGURE_LINE = re.compile(r"^(Stream efficiency|Chain bits per port bit|RS detection|BIRA coverage|Boot load|Scrub pass)")


class JobServer:
    """GNU make job server on a named pipe, shared by every make started here"""

    def __init__(self, slots):
        self.slots = slots
        self.folder = tempfile.mkdtemp(prefix="cpn-jobs-")
        self.path = os.path.join(self.folder, "fifo")
        os.mkfifo(self.path)
        self.fd = os.open(self.path, os.O_RDWR)
        self.many_lock = threading.Lock()
        os.write(self.fd, b"+" * slots)

    def acquire(self):
        return os.read(self.fd, 1)

    def acquire_many(self, count):
        # One taker of several slots at a time, so that two of them cannot each
        # hold part of what they need
        with self.many_lock:
            return [self.acquire() for _ in range(count)]

    def release(self, token):
        os.write(self.fd, token)

    def environment(self):
        env = dict(os.environ)
        env["MAKEFLAGS"] = f" -j{self.slots} --jobserver-auth=fifo:{self.path}"
        env.pop("MFLAGS", None)
        env.pop("MAKELEVEL", None)
        return env

    def close(self):
        os.close(self.fd)
        os.unlink(self.path)
        os.rmdir(self.folder)


def load_known(path):
    known = set()
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line.split()[0])
    return known


def pairs(text):
    """Read 'name=value name=value' into a dictionary"""
    result = {}
    for item in text.split():
        name, _, value = item.partition("=")
        if not value:
            raise SystemExit(f"run_tests: expected name=value, got {item}")
        result[name] = value
    return result


def run_make(target, log_path, limit, jobs, weight):
    """Run one make target under the job server, holding weight slots for it; kill
    its whole group at the limit.

    Returns the exit code, the wall time and the CPU seconds of the make and of
    every process that it waited for.
    """
    start = time.time()
    tokens = jobs.acquire_many(weight)
    try:
        with open(log_path, "w") as log:
            proc = subprocess.Popen(["make", "--no-print-directory", target], stdout=log,
                                    stderr=subprocess.STDOUT, env=jobs.environment(),
                                    start_new_session=True)
            expired = threading.Event()

            def expire():
                expired.set()
                os.killpg(proc.pid, signal.SIGKILL)

            timer = threading.Timer(limit, expire)
            timer.start()
            _, status, usage = os.wait4(proc.pid, 0)
            timer.cancel()
            proc.returncode = os.waitstatus_to_exitcode(status)
            code = "timeout" if expired.is_set() else proc.returncode
    finally:
        for token in tokens:
            jobs.release(token)
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


class Runner:
    def __init__(self, args):
        self.args = args
        self.known = load_known(args.known)
        self.limits = {name: int(value) for name, value in pairs(args.limits).items()}
        self.weights = {name: int(value) for name, value in pairs(args.weights).items()}
        self.needs = {}
        for item in args.needs.split():
            target, _, builds = item.partition("=")
            self.needs.setdefault(target, []).extend(builds.split(","))
        self.builds = args.builds.split()
        self.lock = threading.Condition()
        self.done = {}
        self.passed = self.failed = self.known_failed = 0
        self.failures = []
        self.times = []
        self.cpu = 0.0
        self.used = 0
        self.lent = {}
        self.start = time.time()

    def limit(self, target, build):
        default = self.args.build_timeout if build else self.args.timeout
        return self.limits.get(target, default)

    def clock(self):
        return time.time() - self.start

    def report(self, target, code, log_path, seconds, cpu, build):
        cases = []
        with open(log_path, errors="replace") as log:
            for line in log:
                match = CASE_LINE.match(line)
                if match:
                    cases.append((match.group(1), match.group(2)))
                elif FIGURE_LINE.match(line):
                    print(f"  {target}: {line.rstrip()}", flush=True)
        for verdict, name in cases:
            if verdict == "PASS":
                self.passed += 1
            elif name in self.known:
                self.known_failed += 1
                print(f"  known failure {name} (doc/known_issues.rst)", flush=True)
            else:
                self.failed += 1
                self.failures.append(f"{target}: {name}")
        limit = self.limit(target, build)
        if code == "timeout":
            self.failed += 1
            self.failures.append(f"{target}: ran past its limit of {limit} s")
        elif code != 0 and not any(v == "FAIL" for v, _ in cases):
            self.failed += 1
            self.failures.append(f"{target}: exited with {code} and reported no failing case")
        elif not cases and not build:
            self.failed += 1
            self.failures.append(f"{target}: ran no case")
        status = "ok" if code == 0 else ("timeout" if code == "timeout" else f"exit {code}")
        kind = "build" if build else f"{len(cases)} cases"
        end = self.clock()
        print(f"{target}: {kind}, {status}, {seconds:.0f} s of {limit} s, {cpu:.0f} CPU s, "
              f"from {end - seconds:.0f} s to {end:.0f} s, log {log_path}", flush=True)
        self.times.append((seconds, cpu, target))
        self.cpu += cpu

    def ready(self, target):
        """True when every build the target needs has ended; None when one failed"""
        for build in self.needs.get(target, []):
            if build not in self.builds:
                continue
            if build not in self.done:
                return False
            if not self.done[build]:
                return None
        return True

    def weight(self, target):
        return min(self.weights.get(target, 1), self.args.jobs)

    def choose(self, queue):
        """Take the next target to start from the queue, or None to wait"""
        head = None
        for index, target in enumerate(queue):
            state = self.ready(target)
            if state is None:
                queue.pop(index)
                self.failed += 1
                self.failures.append(f"{target}: not run, its build failed")
                print(f"{target}: not run, its build failed", flush=True)
                self.lock.notify_all()
                return self.choose(queue)
            if state:
                head = target
                break
        if head is None:
            return None
        free = self.args.jobs - self.used
        if self.weight(head) <= free:
            self.lent.clear()
            queue.remove(head)
            return head

        # Lend a free slot to the shortest ready target while the head cannot start
        if free and free + sum(self.lent.values()) < self.weight(head):
            for target in reversed(queue):
                if target != head and self.weight(target) == 1 and self.ready(target):
                    queue.remove(target)
                    self.lent[target] = 1
                    return target
        return None

    def worker(self, queue, jobs):
        while True:
            with self.lock:
                while True:
                    if not queue:
                        return
                    choice = self.choose(queue)
                    if choice is not None:
                        break
                    self.lock.wait()
                weight = self.weight(choice)
                self.used += weight
                lent = " on a lent slot" if choice in self.lent else ""
                print(f"{choice}: started at {self.clock():.0f} s, {weight} of {self.args.jobs} "
                      f"slots{lent}", flush=True)
            build = choice in self.builds
            log_path = os.path.join(self.args.log_dir, choice + ".make.log")
            code, seconds, cpu = run_make(choice, log_path, self.limit(choice, build), jobs,
                                          weight)
            with self.lock:
                self.report(choice, code, log_path, seconds, cpu, build)
                self.done[choice] = code == 0
                self.used -= weight
                self.lent.pop(choice, None)
                self.lock.notify_all()

    def run(self, targets):
        # Long targets start first, so that short ones end the run
        first = [t for t in self.args.first.split() if t in targets]
        rest = [t for t in targets if t not in self.builds and t not in first]
        queue = self.builds + first + rest
        jobs = JobServer(self.args.jobs)
        print(f"Running {len(self.builds)} builds and {len(queue) - len(self.builds)} test "
              f"targets on {self.args.jobs} jobs", flush=True)
        self.start = time.time()
        threads = [threading.Thread(target=self.worker, args=(queue, jobs))
                   for _ in range(self.args.jobs)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        jobs.close()

        wall = self.clock()
        print(f"Longest targets, of {wall:.0f} s and {self.cpu:.0f} CPU s in all:")
        for seconds, cpu, target in sorted(self.times, reverse=True)[:12]:
            print(f"  {seconds:6.0f} s {cpu:6.0f} CPU s  {target}")
        print(f"CPU time over wall time: {self.cpu / max(wall, 1e-9):.2f} on {self.args.jobs} jobs "
              f"({self.cpu:.0f} CPU s in {wall:.0f} s)")
        for line in self.failures:
            print(f"FAILED {line}")
        if self.known_failed:
            print(f"{self.known_failed} known failures listed in doc/known_issues.rst")
        print(f"{self.passed} passed, {self.failed} failed")
        return 1 if self.failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("targets", nargs="+")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--builds", default="", help="build targets, run first")
    parser.add_argument("--needs", default="", help="TARGET=BUILD[,BUILD] items")
    parser.add_argument("--limits", default="", help="TARGET=SECONDS items")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--build-timeout", type=int, default=900)
    parser.add_argument("--first", default="", help="test targets that start first")
    parser.add_argument("--weights", default="",
                        help="TARGET=SLOTS items for targets that use more than one core")
    parser.add_argument("--log-dir", default="build/logs")
    parser.add_argument("--known", default="dv/known_failures.txt")
    args = parser.parse_args()

    os.makedirs(args.log_dir, exist_ok=True)
    return Runner(args).run(args.targets)


if __name__ == "__main__":
    sys.exit(main())
