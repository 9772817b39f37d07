#!/usr/bin/env python3
"""Prove a mutant of dv/mutants/mutants.csv equivalent to the RTL with SymbiYosys."""

import argparse
import csv
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mutants"))
from run_mutants import apply_row, line_fault  # noqa: E402

# Concurrent assertions of the RTL, which the proof front end does not take
CONCURRENT = re.compile(r"assert\s+property\s*\(.*?\)\s*(else\s*\$error\(.*?\))?\s*;", re.S)


def apply_mutant(row, lines):
    """Apply the row's fault the way the mutant runner does."""
    fault = line_fault(row)
    if fault is not None:
        sys.exit(f"prove_mutant: {row['id']}: {fault}")
    index = apply_row(row, lines)
    print(f"prove_mutant: {row['id']} applied at {row['file']}:{index + 1}", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("id", help="mutant row, also a row of the proof list")
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--proofs", default="dv/formal/mutant_proofs.csv")
    parser.add_argument("--depth", type=int, default=20)
    # PDR without the anytime schedule, whose wall-clock slices make the
    # CPU time follow the load of the machine
    parser.add_argument("--engine", default="abc pdr -l")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--out", default="build/formal")
    args = parser.parse_args()

    # Find the miter, its sources and the files between it and the mutant
    with open(args.proofs) as handle:
        proofs = [proof for proof in csv.DictReader(handle) if proof["id"] == args.id]
    if not proofs:
        sys.exit(f"prove_mutant: no proof listed for {args.id}")
    top = proofs[0]["top"]
    files = proofs[0]["files"].split()
    wrap = proofs[0]["wrap"].split()

    with open(args.table) as handle:
        rows = [row for row in csv.DictReader(handle) if row["id"] == args.id]
    if not rows:
        sys.exit(f"prove_mutant: no row {args.id}")
    row = rows[0]

    # Copy the mutated file and its wrappers, each module renamed
    copies = [row["file"]] + wrap
    texts = {}
    names = set()
    for path in copies:
        with open(path) as handle:
            texts[path] = handle.read()
        names.update(re.findall(r"^\s*module\s+(\w+)", texts[path], re.M))
    work = os.path.abspath(os.path.join(args.out, args.id))
    os.makedirs(work, exist_ok=True)
    mutant_files = []
    for path in copies:
        lines = texts[path].split("\n")
        if path == row["file"]:
            apply_mutant(row, lines)
        text = "\n".join(lines)
        for name in names:
            text = re.sub(rf"\b{name}\b", f"{name}_mutant", text)
        target = os.path.join(work, os.path.basename(path).replace(".sv", "_mutant.sv"))
        with open(target, "w") as handle:
            handle.write(text)
        mutant_files.append(target)

    # Copy the RTL without its concurrent assertions
    sources = []
    for path in files:
        with open(path) as handle:
            text = CONCURRENT.sub("", handle.read())
        target = os.path.join(work, os.path.basename(path))
        with open(target, "w") as handle:
            handle.write(text)
        sources.append(target)
    for path in mutant_files:
        with open(path) as handle:
            text = CONCURRENT.sub("", handle.read())
        with open(path, "w") as handle:
            handle.write(text)
    sources += mutant_files

    # Write and run the proof
    sby = os.path.join(work, f"{args.id}.sby")
    with open(sby, "w") as handle:
        handle.write(f"[options]\nmode prove\ndepth {args.depth}\ntimeout {args.timeout}\n\n")
        handle.write(f"[engines]\n{args.engine}\n\n")
        handle.write("[script]\n")
        handle.write(f"read_slang --top {top} " +
                     " ".join(os.path.basename(path) for path in sources) + "\n")
        handle.write(f"prep -top {top}\n")
        # Registers and arrays without a reset start equal, at zero, in both copies
        handle.write("memory_map\nsetundef -zero -init\n\n")
        handle.write("[files]\n" + "\n".join(sources) + "\n")
    print(f"prove_mutant: proving {args.id} equivalent with {args.engine} in {work}", flush=True)
    result = subprocess.run(["sby", "-f", sby], cwd=work, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    for line in result.stdout.splitlines():
        if "summary" in line or "DONE" in line or "Assert failed" in line:
            print(line, flush=True)
    status = "PASS" if result.returncode == 0 else "FAIL"
    print(f"{status} mutant-{args.id}-equivalent", flush=True)
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
