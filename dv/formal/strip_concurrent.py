#!/usr/bin/env python3
"""Remove the concurrent assertions of RTL copies that the proof front end cannot read."""

import re
import sys

# Concurrent assertions with their action blocks, and named properties
ASSERTION = re.compile(r"assert\s+property\s*\(.*?\)\s*(else\s*\$error\(.*?\))?\s*;", re.S)
PROPERTY = re.compile(r"^\s*property\s+\w+\s*;.*?endproperty", re.S | re.M)


def main():
    if len(sys.argv) < 2:
        sys.exit("strip_concurrent: no files given")
    for path in sys.argv[1:]:
        with open(path) as handle:
            text = handle.read()
        text, properties = PROPERTY.subn("", text)
        text, assertions = ASSERTION.subn("", text)
        if re.search(r"\b(assert|assume|cover)\s+property\b", text):
            sys.exit(f"strip_concurrent: {path} keeps a concurrent assertion it cannot remove")
        with open(path, "w") as handle:
            handle.write(text)
        print(f"strip_concurrent: {path}: {assertions} assertions, {properties} properties removed")


if __name__ == "__main__":
    main()
