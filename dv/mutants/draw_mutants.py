#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table

Lines are drawn with shuf from a fixed random source, half from control
logic and half from the rest, and each drawn line gets the first operator of
OPERATORS that applies to its right-hand side. With --since, only lines added
or changed after that git revision are drawn, so a new feature's rows fall on
its own lines. Rows are only ever added. A drawn row leaves the case and
removed columns empty, so it runs its whole test.

Lines that only feed a check are never drawn, because their fault changes no
output of the design. They are the lines of assertion, cover and assume
statements, of property and sequence declarations, of checker instances and
of ifdef sections of checkers, and the lines that assign only signals whose
every read lies in such a statement or in another such line (for example
bookkeeping registers that only an assert property reads). A read anywhere
else, in logic, a port connection or a function, is a real read. slang finds
these lines: its syntax trees give the checks and the ifdef sections, and
the design that it elaborates from both tops gives who reads and assigns
each signal in each instance body. A line counts only where it feeds only
checks in every instance body that holds it. With --list-checker-lines the
script prints the lines of logic of the given files that it skips so, and
draws nothing.
"""

import argparse
import csv
import json
import os
import re
import subprocess
import sys
import tempfile

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r">=", ">"),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![->])>(?![>=])", ">="),
    ("add-to-sub", r"(?<![+])\+(?![+:])", "-"),
    ("sub-to-add", r"(?<![-])-(?![-:>])", "+"),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|])", "&"),
    ("xor-to-xnor", r"\^", "~^"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?!\^)", ""),
]

CONTROL_WORDS = re.compile(
    r"(\bif\b|\bcase\b|state|valid|ready|_en\b|enable|count|ptr|pointer|busy|grant|"
    r"start|done|last|first|stall|commit|rollback|verdict)", re.IGNORECASE)
SKIP = re.compile(
    r"^\s*(//|module|endmodule|input|output|inout|parameter|localparam|typedef|"
    r"logic|wire|reg|import|package|endpackage|function|endfunction|task|"
    r"`|assert|cover|assume|else \$|\$|begin|end\b|end else|default:|generate|"
    r"endgenerate|genvar|int\b|for\s*\()")


# Macros whose ifdef sections hold checkers
CHECKER_MACRO = re.compile(r"ASSERT|CHECK|COVER|FORMAL", re.IGNORECASE)

# File lists of the design, elaborated together
DESIGN_LISTS = ("rtl/ground.f", "rtl/flight.f", "dv/macros/macros.f")

# Syntax nodes of checks
CHECK_SYNTAX = re.compile(r"((Assert|Assume|Cover|Restrict|Expect)Property|CoverSequence|"
                          r"Immediate(Assert|Assume|Cover))Statement|"
                          r"(Property|Sequence|Checker|Covergroup)Declaration")

# AST keys that hold statements, statements that are checks or assign nothing, operators
# that assign, and references to signals
BRANCHES = ("body", "stmt", "list", "ifTrue", "ifFalse", "defaultCase", "items")
CHECKS = ("ConcurrentAssertion", "ImmediateAssertion", "ProceduralChecker")
QUIET = ("Empty", "VariableDeclaration")
STEPS = ("Preincrement", "Predecrement", "Postincrement", "Postdecrement")
VALUES = ("NamedValue", "HierarchicalValue")


def slang(files, *options, design=True):
    """Run slang on the files and the design; return the outputs that options name {0} and {1}"""
    with tempfile.TemporaryDirectory() as folder:
        outputs = [os.path.join(folder, name) for name in ("0", "1")]
        command = ["slang", "-q"]
        command += [word for path in DESIGN_LISTS for word in ("-f", path)] if design else []
        run = subprocess.run(command + files + [option.format(*outputs) for option in options],
                             capture_output=True, text=True)
        if run.returncode:
            sys.exit(f"slang failed:\n{run.stdout}{run.stderr}")
        return [open(path).read() for path in outputs if os.path.exists(path)]


class Syntax:
    """Lines of checks and of checker sections, and names in other ifdef sections, by file"""

    def __init__(self, files):
        paths, trees = slang(files, "--parse-only", "--Mmodule={0}", "--cst-json={1}",
                             "--cst-json-mode=full", design=False)
        self.checks, self.sections, self.names, self.macros = set(), set(), set(), set()
        paths, trees = paths.split(), json.loads(trees)["syntaxTrees"]
        if len(paths) != len(trees):
            sys.exit(f"slang gave {len(trees)} syntax trees for {len(paths)} files")

        # Count lines through each tree's tokens and trivia, and check the count
        for path, tree in zip(paths, trees):
            self.path, self.line, self.nesting, self.open = path, 1, [], []
            self.walk(tree, "text")
            with open(self.path) as handle:
                if handle.read().count("\n") + 1 != self.line:
                    sys.exit(f"{self.path}: the syntax tree misses lines of the file")

    def walk(self, node, code):
        if isinstance(node, list):
            for item in node:
                self.walk(item, code)
        elif isinstance(node, dict) and "text" in node:
            for trivia in node.get("trivia", []):
                if "syntax" in trivia:
                    self.directive(trivia["syntax"])
                self.line += trivia.get("text", "").count("\n")
            for opened in self.open if code == "text" else ():
                opened[0] = opened[0] or self.line
            if code and any(self.nesting):
                self.sections.add((self.path, self.line))
            elif code and self.nesting and node["kind"] == "Identifier":
                self.names.add((self.path, node["text"]))
            self.line += node["text"].count("\n")
        elif isinstance(node, dict):
            check = CHECK_SYNTAX.fullmatch(node.get("kind") or "")
            self.open.append([0])
            for value in node.values():
                self.walk(value, code)
            first = self.open.pop()[0]
            if check:
                self.checks.update((self.path, line) for line in range(first, self.line + 1))

    def directive(self, node):
        """Follow the nesting of ifdef sections, then walk the directive"""
        kind, name = node["kind"], node.get("expr", {}).get("name", {}).get("text", "")
        checker = name == "SYNTHESIS" if kind == "IfNDefDirective" else bool(
            CHECKER_MACRO.search(name))
        if kind in ("IfDefDirective", "IfNDefDirective"):
            self.nesting.append(checker)
        elif kind in ("ElsIfDirective", "ElseDirective"):
            self.nesting[-1] = checker
        elif kind == "EndIfDirective":
            self.nesting.pop()
        if checker and kind != "IfNDefDirective":
            self.macros.add(name)
        for key, value in node.items():
            self.walk(value, "disabled" if key == "disabledTokens" else "")


def lines(node):
    """(file, line) of each line that an AST node spans"""
    if isinstance(node, list):
        return set().union(set(), *map(lines, node))
    if not isinstance(node, dict):
        return set()
    if "source_line_start" in node:
        return {(node["source_file_start"], line)
                for line in range(node["source_line_start"], node["source_line_end"] + 1)}
    return lines(list(node.values()))


class Design:
    """Who reads and assigns what in the elaborated design, to find the signals only checks read"""

    def __init__(self, files, syntax, tops=()):
        options = [f"-D{name}" for name in sorted(syntax.macros)]
        options += [f"--top={top}" for top in tops]
        tree = json.loads(slang(files, *options, "--ast-json={0}", "--ast-json-source-info")[0])
        self.syntax, self.reads, self.logic = syntax, [], {}
        self.checks = syntax.checks | syntax.sections
        self.targets, self.ports, self.bodies = set(), set(), set()
        self.member(tree["design"], False)
        self.tops = [top["name"] for top in tree["design"]["members"] if top["kind"] == "Instance"]
        self.unreached = [module["name"] for module in tree["definitions"]
                          if module["definitionKind"] == "Module" and module["name"] not in
                          self.bodies and os.path.relpath(module["source_file"]) in files]

    def expression(self, node, reads, targets, assigned=False):
        """Collect the signals that an expression reads and those that it assigns"""
        if isinstance(node, list):
            for item in node:
                self.expression(item, reads, targets, assigned)
        elif not isinstance(node, dict):
            return
        elif node.get("kind") in VALUES:
            (targets if assigned else reads).add(node["symbol"])
        elif node.get("kind") == "Assignment":
            self.expression(node["left"], reads, targets, True)
            compound = node["left"] if node.get("op") else None
            self.expression([node["right"], compound], reads, targets)
        elif node.get("kind") == "UnaryOp" and node["op"] in STEPS:
            self.expression(node["operand"], reads, targets, True)
            self.expression(node["operand"], reads, targets)
        elif assigned and node.get("kind") in ("ElementSelect", "RangeSelect", "MemberAccess"):
            self.expression(node["value"], reads, targets, True)
            self.expression([node.get("selector"), node.get("left"), node.get("right")], reads,
                            targets)
        else:
            self.expression(list(node.values()), reads, targets, assigned)

    def note(self, node, targets, kind, reads=None, marks=True):
        """Record the reads of a node, and its lines as check or as logic that assigns targets"""
        if reads is None:
            reads = set()
            self.expression(node, reads, set())
        self.reads += [(name, frozenset(targets), kind) for name in reads]
        if kind == "check":
            self.checks |= lines(node)
        elif kind == "logic" and marks:
            for line in lines(node):
                self.logic.setdefault(line, []).append(frozenset(targets))

    def statement(self, node, check):
        """Record a statement; return the signals that it assigns and whether it does more"""
        where = (node.get("source_file_start"), node.get("source_line_start"))
        if check or where in self.syntax.sections or node.get("kind") in CHECKS:
            self.note(node, (), "check")
            return set(), False
        if any(key in node for key in BRANCHES):
            targets, effect, heads = set(), False, []
            for key, value in node.items():
                if key not in BRANCHES:
                    heads.append(value)
                    continue
                for branch in value if isinstance(value, list) else [value] if value else []:
                    found, more = self.statement(branch, check)
                    targets |= found
                    effect |= more

            # Give the conditions the signals of their branches, but no line to an event control
            marks = node.get("kind") != "Timed"
            self.note(heads, targets, "sink" if effect else "logic", marks=marks)
            return targets, effect
        if node.get("kind") in QUIET:
            return set(), False
        reads, targets = set(), set()
        self.expression(node, reads, targets)
        self.targets |= targets
        self.note(node, targets, "logic" if targets else "sink", reads)
        return targets, not targets

    def member(self, node, check):
        """Record the members of a scope and of the scopes below it"""
        if isinstance(node, list):
            for item in node:
                self.member(item, check)
            return
        if not isinstance(node, dict):
            return
        kind = node.get("kind")
        check = check or (node.get("source_file"), node.get("source_line")) in self.syntax.sections
        sink = "check" if check else "sink"
        if kind in VALUES or kind == "Subroutine":
            self.note(node, (), sink)
        elif kind == "CheckerInstance":
            self.note(node, (), "check")
        elif kind == "Instance":
            body = node["body"]
            self.bodies.add(body["name"] if isinstance(body, dict) else body.split(" ", 1)[1])
            self.note([connection.get("expr") for connection in node["connections"]], (), sink)
            self.member(body, check)
        elif kind == "ProceduralBlock" and node["procedureKind"] in ("Initial", "Final"):
            self.note(node["body"], (), sink)
        elif kind == "ProceduralBlock":
            self.statement(node["body"], check)
        elif kind == "ContinuousAssign":
            self.statement(node["assignment"], check)
        elif kind == "Port":
            self.ports.add(node["internalSymbol"])
        elif kind in ("Variable", "Net"):
            self.note(node.get("initializer"), (), sink)

            # Count a name in the text of another ifdef section as a read
            if (node["source_file"], node["name"]) in self.syntax.names:
                self.reads.append((f"{node['addr']} {node['name']}", frozenset(), "sink"))
        elif not node.get("isUninstantiated"):
            self.member(list(node.values()), check)

    def flagged(self):
        """(file, line) of the logic whose every assignment feeds only checks"""

        # Drop the signals that something other than a check or such a signal reads
        only = self.targets - self.ports
        while dropped := {name for name, targets, kind in self.reads if name in only and (
                kind == "sink" or kind == "logic" and not targets <= only)}:
            only -= dropped

        # Keep those that a check reads, directly or through other such signals
        reached = {name for name, _, kind in self.reads if kind == "check"} & only
        while found := {name for name, targets, _ in self.reads
                        if name in only and targets & reached} - reached:
            reached |= found
        return {line for line, assigned in self.logic.items()
                if all(targets and targets <= reached for targets in assigned)}


def checker_lines(files, logic_only=False):
    """Line numbers of each file that only feed an assertion, cover or checker"""
    paths = {os.path.relpath(path): path for path in files}
    syntax = Syntax(sorted(paths))
    design = Design(sorted(paths), syntax)

    # Elaborate the modules that no top reaches as tops of their own
    if design.unreached:
        design = Design(sorted(paths), syntax, design.tops + design.unreached)
    if design.unreached:
        sys.exit(f"modules not elaborated: {' '.join(design.unreached)}")
    found = {path: set() for path in files}
    for where, number in design.flagged() | (set() if logic_only else design.checks):
        if os.path.relpath(where) in paths:
            found[paths[os.path.relpath(where)]].add(number)
    return found


def rhs_split(line):
    """Return (prefix, rhs): operators are applied only right of the assignment"""
    match = re.search(r"(<=|(?<![=!<>])=(?!=))", line)
    if match and not re.match(r"^\s*(if|else if|case)\b", line):
        return line[:match.end()], line[match.end():]
    return "", line


def mutate(line):
    code = line.split("//", 1)[0]
    comment = line[len(code):]
    prefix, rhs = rhs_split(code)
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, rhs):
            new_rhs = re.sub(pattern, replacement, rhs, count=1)
            return name, prefix + new_rhs + comment
    return None, None


def changed_lines(files, since):
    """Line numbers of each file added or changed after the revision since"""
    changed = {}
    for path in files:
        diff = subprocess.run(["git", "diff", "-U0", since, "--", path],
                              capture_output=True, text=True, check=True).stdout
        numbers = set()
        for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
            start, length = int(match.group(1)), int(match.group(2) or "1")
            numbers.update(range(start, start + length))
        changed[path] = numbers
    return changed


def candidates(files, only=None):
    control, data = [], []
    checks = checker_lines(files)
    for path in files:
        with open(path) as handle:
            for number, text in enumerate(handle, start=1):
                stripped = text.split("//", 1)[0].strip()
                if not stripped or SKIP.match(stripped) or "$error" in stripped:
                    continue
                if number in checks[path]:
                    continue
                if only is not None and number not in only[path]:
                    continue
                name, _ = mutate(text.rstrip("\n"))
                if name is None:
                    continue
                entry = f"{path}:{number}"
                (control if CONTROL_WORDS.search(stripped) else data).append(entry)
    return control, data


def shuf(entries, count, seed):
    if count <= 0 or not entries:
        return []
    source = f"/tmp/cpn_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(entries) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit")
    parser.add_argument("--files", nargs="+", required=True)
    parser.add_argument("--count", type=int)
    parser.add_argument("--test")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--since", help="draw only lines changed after this git revision")
    parser.add_argument("--list-checker-lines", action="store_true",
                        help="print the lines of logic that only checks read, and draw nothing")
    args = parser.parse_args()

    # List the lines of logic that only checks read
    if args.list_checker_lines:
        found = checker_lines(args.files, logic_only=True)
        for path in sorted(args.files):
            with open(path) as handle:
                text = handle.read().split("\n")
            for number in sorted(found[path]):
                print(f"{path}:{number}: {text[number - 1].strip()}")
        return 0
    if not (args.unit and args.count and args.test):
        parser.error("--unit, --count and --test are needed to draw")

    # Keep the columns of the table, which may have more than a drawn row fills
    rows = []
    fields = ["id", "unit", "kind", "operator", "file", "line", "old", "new", "test", "waiver",
              "case", "removed"]
    if os.path.exists(args.table):
        with open(args.table) as handle:
            reader = csv.DictReader(handle)
            rows = list(reader)
            fields = reader.fieldnames or fields
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])

    only = changed_lines(args.files, args.since) if args.since else None
    control, data = candidates(sorted(args.files), only)
    control = [c for c in control if tuple(c.rsplit(":", 1)) not in taken]
    data = [d for d in data if tuple(d.rsplit(":", 1)) not in taken]
    half = (args.count + 1) // 2
    picked = [(e, "control") for e in shuf(control, half, args.seed)]
    picked += [(e, "data") for e in shuf(data, args.count - len(picked), args.seed + 1)]

    new_rows = []
    for entry, kind in picked:
        path, number = entry.rsplit(":", 1)
        with open(path) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        operator, new = mutate(text)
        new_rows.append({
            "id": f"M{next_id:02d}", "unit": args.unit, "kind": kind, "operator": operator,
            "file": path, "line": number, "old": text.strip(), "new": new.strip(),
            "test": args.test, "waiver": "", "case": "", "removed": ""})
        next_id += 1
        print(f"drew {new_rows[-1]['id']} {kind} {path}:{number} {operator}")

    write_header = not os.path.exists(args.table)
    with open(args.table, "a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, extrasaction="ignore",
                                lineterminator="\n")
        if write_header:
            writer.writeheader()
        writer.writerows(new_rows)
    return 0


if __name__ == "__main__":
    sys.exit(main())
