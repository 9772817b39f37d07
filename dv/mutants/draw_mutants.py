#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table

Lines are drawn with shuf from a fixed random source, half from control
logic and half from the rest, and each drawn line gets the first operator of
OPERATORS that applies to its right-hand side. With --since, only lines added
or changed after that git revision are drawn, so a new feature's rows fall on
its own lines. Rows are only ever added. A drawn row leaves the case and
removed columns empty, so it runs its whole test.

Lines that only feed a check are never drawn, because their fault changes no
output of the design. They are the lines of assertion, cover and property
statements and of ifdef sections of checkers, and the lines that assign only
signals whose every read lies in such a statement or in another such line
(for example bookkeeping registers that only an assert property reads). With
--list-checker-lines the script prints the lines of logic of the given files
that it skips so, and draws nothing.
"""

import argparse
import csv
import os
import re
import subprocess
import sys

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

TOKEN = re.compile(
    r"\s+|(?P<word>`\w+|\$?[A-Za-z_][\w$]*|\d*'[sS]?[bBoOdDhH][\w?]+|'[01xXzZ]|"
    r"\d[\d_]*(?:\.\d+)?|\"(?:\\.|[^\"\\])*\"|<<<=|>>>=|<<=|>>=|===|!==|==\?|!=\?|\|->|\|=>|"
    r"<->|->|##|::|\+:|-:|\*\*|<<|>>|<=|>=|==|!=|&&|\|\||~&|~\||~\^|\^~|\+\+|--|\+=|-=|"
    r"\|=|&=|\^=|'\{|.)")

KEYWORDS = frozenset("""
always always_comb always_ff always_latch and assert assign assume automatic begin bit break
byte case casex casez checker const cover covergroup default disable do else end endcase
endchecker endfunction endgenerate endgroup endmodule endproperty endsequence endtask enum
final for foreach forever function generate genvar if iff import initial inout input inside
int integer localparam logic longint module negedge not or output package packed parameter
posedge priority property reg repeat restrict return sequence shortint signed static struct
task tri typedef union unique unique0 unsigned var void while wire
""".split())

ASSIGN_OPS = frozenset(("=", "<=", "+=", "-=", "|=", "&=", "^=", "<<=", ">>=", "<<<=", ">>>="))
DATA_TYPES = frozenset(("logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint",
                        "longint", "var", "tri", "signed", "unsigned", "localparam",
                        "parameter", "typedef", "genvar", "import", "const", "automatic",
                        "static", "enum", "struct", "union"))
ASSERT_WORDS = frozenset(("assert", "assume", "cover", "restrict"))
CHECK_BLOCKS = {"property": "endproperty", "sequence": "endsequence",
                "covergroup": "endgroup", "checker": "endchecker"}
OTHER_BLOCKS = {"function": "endfunction", "task": "endtask", "package": "endpackage"}
CHECK_TASKS = frozenset(("$error", "$fatal", "$warning", "$info", "$display", "$write"))
OPENERS = ("(", "[", "{", "'{")
CLOSERS = (")", "]", "}")


def tokenize(text):
    """Words of the text as (word, line, in a checker section), comments and directives dropped"""
    text = re.sub(r"/\*.*?\*/", lambda match: "\n" * match.group(0).count("\n"), text,
                  flags=re.DOTALL)
    tokens = []
    sections = []
    for number, line in enumerate(text.split("\n"), start=1):
        words = [m.group("word") for m in TOKEN.finditer(line.split("//", 1)[0])
                 if m.group("word")]
        index = 0
        while index < len(words):
            word = words[index]
            if word in ("`ifdef", "`ifndef") and index + 1 < len(words):
                name = words[index + 1]
                checker = bool(CHECKER_MACRO.search(name)) if word == "`ifdef" \
                    else name == "SYNTHESIS"
                sections.append(checker)
                index += 2
                continue
            if word == "`else" and sections:
                sections[-1] = False
            elif word == "`endif" and sections:
                sections.pop()
            elif word.startswith("`"):
                if word in ("`define", "`undef", "`include", "`timescale", "`elsif"):
                    break
            else:
                tokens.append((word, number, any(sections)))
            index += 1
    return tokens


class Module:
    """Who reads what in one module, to find the signals that only checks read"""

    def __init__(self, tokens):
        self.tokens = tokens
        self.reads = []
        self.line_targets = {}
        self.check_lines = set()
        self.targets = set()

    def word(self, index):
        return self.tokens[index][0] if 0 <= index < len(self.tokens) else ""

    def past(self, index):
        """Index past the bracket that opens at index"""
        depth = 0
        while index < len(self.tokens):
            if self.word(index) in OPENERS:
                depth += 1
            elif self.word(index) in CLOSERS:
                depth -= 1
                if depth <= 0:
                    return index + 1
            index += 1
        return index

    def find(self, index, stops):
        """Index of the next word of stops at bracket depth zero"""
        depth = 0
        while index < len(self.tokens):
            word = self.word(index)
            if depth == 0 and word in stops:
                return index
            if word in OPENERS:
                depth += 1
            elif word in CLOSERS:
                depth -= 1
            index += 1
        return index

    def names(self, start, end):
        return [self.word(index) for index in range(start, end)
                if re.match(r"[A-Za-z_]", self.word(index)) and self.word(index) not in KEYWORDS
                and self.word(index - 1) not in (".", "::") and self.word(index + 1) != "::"]

    def note(self, start, end, targets, context, reads=None):
        """Record the reads of tokens start to end and the lines they stand on"""
        for name in self.names(start, end) if reads is None else reads:
            self.reads.append((name, frozenset(targets), context))
        for index in range(start, end):
            line = self.tokens[index][1]
            if context == "check":
                self.check_lines.add(line)
            elif context == "logic":
                self.line_targets.setdefault(line, set()).update(targets)

    def assertion(self, index):
        """Index past an assertion statement with its action blocks"""
        start = index
        index = self.find(index, ("(", ";"))
        if self.word(index) == "(":
            index = self.past(index)
        if self.word(index) not in (";", "else", ""):
            index = self.statement(index, "check")[0]
        elif self.word(index) == ";":
            index += 1
        if self.word(index) == "else":
            index = self.statement(index + 1, "check")[0]
        self.note(start, index, (), "check")
        return index

    def simple(self, index, context):
        """Index past an assignment or call, and the signals it assigns"""
        end = self.find(index, (";",))
        operator = self.find(index, ASSIGN_OPS)
        if operator >= end:
            operator = self.find(index, ("++", "--"))
        word = self.word(index)
        if word.startswith("$") or operator >= end:
            kind = "check" if word in CHECK_TASKS or context == "check" else "sink"
            self.note(index, end, (), kind)
            return end + 1, set()
        targets = set()
        reads = []
        depth = 0
        for position in range(index, operator):
            text = self.word(position)
            if text == "[":
                depth += 1
            elif text == "]":
                depth -= 1
            elif self.names(position, position + 1):
                if depth:
                    reads.append(text)
                else:
                    targets.add(text)
        reads += self.names(operator + 1, end)
        self.targets |= targets
        self.note(index, end, targets, context, reads)
        return end + 1, targets

    def statement(self, index, context):
        """Parse one procedural statement; return the index past it and its targets"""
        if context == "logic" and index < len(self.tokens) and self.tokens[index][2]:
            context = "check"
        word = self.word(index)
        if word == "":
            return index, set()
        if word == ";":
            return index + 1, set()
        if word in ("unique", "unique0", "priority"):
            return self.statement(index + 1, context)
        if word == "begin":
            index += 3 if self.word(index + 1) == ":" else 1
            targets = set()
            while self.word(index) not in ("end", ""):
                index, found = self.statement(index, context)
                targets |= found
            index += 3 if self.word(index + 1) == ":" else 1
            return index, targets
        if word in ASSERT_WORDS:
            return self.assertion(index), set()
        if word == "if":
            head = self.past(index + 1)
            index_after, targets = self.statement(head, context)
            if self.word(index_after) == "else":
                index_after, found = self.statement(index_after + 1, context)
                targets |= found
            self.note(index, head, targets, context)
            return index_after, targets
        if word in ("case", "casez", "casex"):
            head = self.past(index + 1)
            position = head + (1 if self.word(head) == "inside" else 0)
            targets = set()
            while self.word(position) not in ("endcase", ""):
                label = position
                if self.word(position) == "default":
                    position += 2 if self.word(position + 1) == ":" else 1
                else:
                    position = self.find(position, (":",)) + 1
                position, found = self.statement(position, context)
                end = label + 1 if self.word(label) == "default" else self.find(label, (":",))
                self.note(label, end, found, context)
                targets |= found
            self.note(index, head, targets, context)
            return position + 1, targets
        if word in ("for", "foreach", "while", "repeat"):
            head = self.past(index + 1)
            index_after, targets = self.statement(head, context)
            self.note(index, head, targets, context)
            return index_after, targets
        if word == "forever":
            return self.statement(index + 1, context)
        if word in DATA_TYPES:
            end = self.find(index, (";",))
            self.note(index, end, (), "sink")
            return end + 1, set()
        return self.simple(index, context)

    def item(self, index, context):
        """Parse one module item; return the index past it"""
        if context == "logic" and index < len(self.tokens) and self.tokens[index][2]:
            context = "check"
        word = self.word(index)
        if word in (";", "generate", "endgenerate"):
            return index + 1
        if word == "begin":
            index += 3 if self.word(index + 1) == ":" else 1
            while self.word(index) not in ("end", "endmodule", ""):
                index = self.item(index, context)
            return index + (3 if self.word(index + 1) == ":" else 1)
        if word in ("for", "if"):
            head = self.past(index + 1)
            self.note(index, head, (), "sink")
            index = self.item(head, context)
            if word == "if" and self.word(index) == "else":
                index = self.item(index + 1, context)
            return index
        if word.startswith("always"):
            index += 1
            if self.word(index) == "@":
                index = self.past(index + 1) if self.word(index + 1) == "(" else index + 2
            return self.statement(index, context)[0]
        if word in ("initial", "final"):
            return self.statement(index + 1, "check" if context == "check" else "sink")[0]
        if word == "assign":
            return self.simple(index + 1, context)[0]
        if word in ASSERT_WORDS or (self.word(index + 1) == ":"
                                    and self.word(index + 2) in ASSERT_WORDS):
            return self.assertion(index if word in ASSERT_WORDS else index + 2)
        for blocks, kind in ((CHECK_BLOCKS, "check"), (OTHER_BLOCKS, "sink")):
            if word in blocks:
                end = index
                while self.word(end) not in (blocks[word], ""):
                    end += 1
                self.note(index, end + 1, (), kind)
                return end + 1
        end = self.find(index, (";",))
        if word not in DATA_TYPES and self.find(index, ("(",)) < end:
            self.note(index, end, (), "check" if context == "check" else "sink")
        else:
            equals = self.find(index, ("=",))
            if equals < end:
                self.note(equals + 1, end, (), "sink")
        return end + 1

    def parse(self):
        """Parse the module whose header starts the tokens; return its port names"""
        index = 2
        while self.word(index) == "import":
            index = self.find(index, (";",)) + 1
        if self.word(index) == "#":
            index = self.past(index + 1)
        ports = set()
        if self.word(index) == "(":
            end = self.past(index)
            ports = set(self.names(index, end))
            index = end
        index += 1
        while self.word(index) not in ("endmodule", ""):
            index = self.item(index, "logic")
        return ports

    def check_only(self):
        """Signals that only checks read, directly or through other such signals"""
        ports = self.parse()
        only = self.targets - ports
        changed = True
        while changed:
            changed = False
            for name, targets, context in self.reads:
                if name in only and context != "check" and (context == "sink"
                                                             or not targets <= only):
                    only.discard(name)
                    changed = True
        reached = {name for name, _, context in self.reads if context == "check"} & only
        changed = True
        while changed:
            changed = False
            for name, targets, context in self.reads:
                if name in only and name not in reached and targets & reached:
                    reached.add(name)
                    changed = True
        return reached

    def lines(self, logic_only):
        """Lines of check statements and of the logic whose signals only checks read"""
        signals = self.check_only()
        found = {line for line, targets in self.line_targets.items()
                 if targets and targets <= signals}
        return found if logic_only else found | self.check_lines


def checker_lines(path, logic_only=False):
    """Line numbers of the file that only feed an assertion, cover or checker"""
    with open(path) as handle:
        tokens = tokenize(handle.read())
    found = set()
    start = None
    for index, (word, _, _) in enumerate(tokens):
        if word == "module" and start is None:
            start = index
        elif word == "endmodule" and start is not None:
            found |= Module(tokens[start:index + 1]).lines(logic_only)
            start = None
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
    for path in files:
        in_assertion = False
        checks = checker_lines(path)
        with open(path) as handle:
            for number, text in enumerate(handle, start=1):
                stripped = text.split("//", 1)[0].strip()
                if re.match(r"^(assert|assume|cover|property|sequence)\b", stripped):
                    in_assertion = True
                if in_assertion:
                    if stripped.endswith(";") or stripped.startswith("endproperty"):
                        in_assertion = False
                    continue
                if not stripped or SKIP.match(stripped) or "$error" in stripped:
                    continue
                if number in checks:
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
        for path in sorted(args.files):
            with open(path) as handle:
                text = handle.read().split("\n")
            for number in sorted(checker_lines(path, logic_only=True)):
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
