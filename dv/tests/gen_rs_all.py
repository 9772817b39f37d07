#!/usr/bin/env python3
"""RS vectors of the top-level and codec testbenches"""

import argparse
import importlib.util
import os
import pathlib
import sys

# Compile galois's arithmetic at numba's optimization level 1, set before galois is
# imported. The vectors are the same at every level. A run of this script took 24 to
# 26 CPU seconds at level 1, 28 at level 3 (numba's default) and 31 at level 0, which
# compiles faster but slowed the matrix product of the codec check by more.
os.environ.setdefault("NUMBA_OPT", "1")

ROOT = pathlib.Path(__file__).resolve().parents[2]
TOP_GENERATOR = ROOT / "dv/tests/gen_rs_vectors.py"
UNIT_GENERATOR = ROOT / "dv/unit/rs/gen_rs_vectors.py"


def load(path, name):
    spec = importlib.util.spec_from_file_location(name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def stale(output, generator):
    newest = max(generator.stat().st_mtime, pathlib.Path(__file__).stat().st_mtime)
    return not output.is_file() or output.stat().st_mtime <= newest


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", type=pathlib.Path, help="vector file of the top-level testbench")
    parser.add_argument("--top-seed", type=int, default=1)
    parser.add_argument("--unit", type=pathlib.Path, help="vector folder of the RS codec testbench")
    parser.add_argument("--unit-seed", type=int, default=1)
    args = parser.parse_args()

    # Both generators run in this process, because galois compiles its field arithmetic
    # once in each process. An output newer than its generator and this script is kept,
    # so that a target that waited on the lock of another writes nothing.

    # Write the top-level vectors beside their file, then move them in place, so that a
    # run that stops early leaves no file that looks complete
    if args.top and stale(args.top, TOP_GENERATOR):
        part = args.top.with_name(args.top.name + ".part")
        status = load(TOP_GENERATOR, "gen_rs_top").main([str(part), "--seed", str(args.top_seed)])
        if status:
            part.unlink(missing_ok=True)
            return status
        part.replace(args.top)

    # Write the codec vectors, then their stamp
    if args.unit and stale(args.unit / "done", UNIT_GENERATOR):
        status = load(UNIT_GENERATOR, "gen_rs_unit").main(["--out", str(args.unit), "--seed", str(args.unit_seed)])
        if status:
            return status
        (args.unit / "done").touch()
    return 0


if __name__ == "__main__":
    sys.exit(main())
