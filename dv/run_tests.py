#!/usr/bin/env python3
"""Test runner

Runs make test targets side by side, reads the PASS and FAIL lines that each
case prints, and ends with one 'N passed, N failed' line. A target that exits
non-zero, times out or reports no case at all counts as a failed case of its
own. Cases listed in dv/known_failures.txt are reported as known failures and
do not fail the run; each of them is described in doc/known_issues.rst.
"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

CASE_LINE = re.compile(r"^(PASS|FAIL) (\S+)")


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


def run_target(target, log_dir, timeout):
    log_path = os.path.join(log_dir, target + ".make.log")
    start = time.time()
    with open(log_path, "w") as log:
        try:
            proc = subprocess.run(
                ["make", "--no-print-directory", target],
                stdout=log,
                stderr=subprocess.STDOUT,
                timeout=timeout,
            )
            code = proc.returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    return target, code, log_path, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("targets", nargs="+")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1500)
    parser.add_argument("--log-dir", default="build/logs")
    parser.add_argument("--known", default="dv/known_failures.txt")
    args = parser.parse_args()

    os.makedirs(args.log_dir, exist_ok=True)
    known = load_known(args.known)
    passed = failed = known_failed = 0
    failures = []

    print(f"Running {len(args.targets)} test targets on {args.jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_target, t, args.log_dir, args.timeout) for t in args.targets]
        for future in concurrent.futures.as_completed(futures):
            target, code, log_path, seconds = future.result()
            cases = []
            with open(log_path, errors="replace") as log:
                for line in log:
                    match = CASE_LINE.match(line)
                    if match:
                        cases.append((match.group(1), match.group(2)))
                    elif re.match(r"^(Stream efficiency|RS detection|BIRA coverage|Boot load)", line):
                        print(f"  {target}: {line.rstrip()}", flush=True)
            for verdict, name in cases:
                if verdict == "PASS":
                    passed += 1
                elif name in known:
                    known_failed += 1
                    print(f"  known failure {name} (doc/known_issues.rst)", flush=True)
                else:
                    failed += 1
                    failures.append(f"{target}: {name}")
            if code == "timeout":
                failed += 1
                failures.append(f"{target}: timed out after {args.timeout} s")
            elif code != 0 and not any(v == "FAIL" for v, _ in cases):
                failed += 1
                failures.append(f"{target}: exited with {code} and reported no failing case")
            elif not cases:
                failed += 1
                failures.append(f"{target}: ran no case")
            status = "ok" if code == 0 else f"exit {code}"
            print(f"{target}: {len(cases)} cases, {status}, {seconds:.0f} s, log {log_path}", flush=True)

    for line in failures:
        print(f"FAILED {line}")
    if known_failed:
        print(f"{known_failed} known failures listed in doc/known_issues.rst")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
