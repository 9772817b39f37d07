#!/usr/bin/env python3
"""Port budgets of the scan, WSP and functional nets of the tops and core wrappers"""

import argparse
import fnmatch
import re
import sys

# Connections of a core wrapper to its host (interface specification,
# Core wrapper, Integration): top port, wrapper terminal
INTEGRATION = {
    "wsi": "wsi",
    "wso": "wso",
    "wrstn": "wrstn",
    "select_wir": "select_wir",
    "shift_wr": "shift_wr",
    "capture_wr": "capture_wr",
    "update_wr": "update_wr",
    "scan_in": "wp_si",
    "scan_shift": "wp_shift",
    "scan_capture": "wp_capture",
    "scan_ce": "wp_ce",
    "scan_out": "wp_so",
}

# Combinational paths through the wrapper from a host-side terminal to a
# core terminal, from a core terminal to a host-side terminal, and from a
# host-side terminal back to the host
THROUGH = {
    "wp_si": ["core_si"],
    "wp_shift": ["core_shift"],
    "wp_capture": ["core_capture"],
    "wp_ce": ["core_ce"],
    "core_so": ["wp_so"],
    "select_wir": ["wso"],
}

# Wrapper ports that face the core or the functional interconnect, not the host
CORE_SIDE_PREFIXES = ("core_", "func_")

# Functional path from a register of core A through its wrapper, the chip's
# wires and the wrapper of core B into a register of core B
FUNCTIONAL_OUT = ("core_out", "func_out")
FUNCTIONAL_IN = ("func_in", "core_in")

# Wires of the chip on every net between a top's port and a wrapper terminal,
# and between the functional terminals of two wrappers: the most they may
# take, and the least, which hold may count on
WIRES = {"max": 300.0, "min": 0.0}

# Commands that set nothing a port budget depends on
IGNORED_COMMANDS = {
    "set_load",
    "set_driving_cell",
    "set_max_transition",
    "set_max_capacitance",
    "set_max_fanout",
}

PORT_RE = re.compile(
    r"^\s*(input|output|inout)\b.*?\b([A-Za-z_]\w*)\s*((?:\[[^\]]*\]\s*)*),?\s*$"
)


class SdcError(Exception):
    pass


class PortSet:
    def __init__(self, names):
        self.names = frozenset(names)


class ClockSet:
    def __init__(self, names):
        self.names = frozenset(names)


def balanced(text, start):
    """Return the index after the parenthesis that closes the one at start."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    return -1


def read_ports(path, module):
    """Return the ports of an ANSI module header as name: direction."""
    with open(path) as source:
        text = re.sub(r"//[^\n]*", "", source.read())
    match = re.search(r"\bmodule\s+" + module + r"\b", text)
    if match is None:
        raise SdcError(f"{path}: no module {module}")

    # Skip the parameter list, then take the port list
    start = text.find("(", match.end())
    if start > 0 and text[match.end():start].rstrip().endswith("#"):
        start = text.find("(", balanced(text, start))
    end = balanced(text, start) if start > 0 else -1
    if end < 0:
        raise SdcError(f"{path}: no port list of module {module}")
    ports = {}
    for line in text[start + 1:end - 1].splitlines():
        port = PORT_RE.match(line)
        if port:
            ports[port.group(2)] = port.group(1)
    if not ports:
        raise SdcError(f"{path}: module {module} has no ports")
    return ports


def split_words(text, where):
    """Split one Tcl command into words, keeping braces and brackets whole."""
    words = []
    index = 0
    while index < len(text):
        if text[index].isspace():
            index += 1
            continue
        start = index
        depth = 0
        while index < len(text):
            char = text[index]
            if char in "{[":
                depth += 1
            elif char in "}]":
                depth -= 1
                if depth < 0:
                    raise SdcError(f"{where}: unbalanced '{char}'")
            elif char.isspace() and depth == 0:
                break
            index += 1
        if depth != 0:
            raise SdcError(f"{where}: unbalanced braces or brackets")
        words.append(text[start:index])
    return words


def commands(path):
    """Yield (line number, text) of each command of a Tcl file."""
    with open(path) as source:
        lines = source.read().split("\n")
    pending = ""
    first = 0
    for number, line in enumerate(lines, 1):
        if not pending:
            first = number
            if line.strip().startswith("#") or not line.strip():
                continue
        if line.endswith("\\"):
            pending += line[:-1] + " "
            continue
        pending += line
        if pending.count("{") != pending.count("}") or pending.count("[") != pending.count("]"):
            pending += " "
            continue
        for part in pending.split(";"):
            if part.strip():
                yield first, part.strip()
        pending = ""
    if pending.strip():
        raise SdcError(f"{path}:{first}: command does not end")


class Sdc:
    """The constraints of one SDC that bear on port budgets."""

    def __init__(self, path, ports):
        self.path = path
        self.ports = ports
        self.variables = {}
        self.clocks = {}
        self.setup_uncertainty = {}
        self.hold_uncertainty = {}
        self.delays = {}
        self.false_paths = {}
        self.where = path
        for number, text in commands(path):
            self.where = f"{path}:{number}"
            self.run(split_words(text, self.where))

    def fail(self, message):
        raise SdcError(f"{self.where}: {message}")

    def value(self, word):
        if word.startswith("{") and word.endswith("}"):
            return word[1:-1]
        if word.startswith("[") and word.endswith("]"):
            return self.run(split_words(word[1:-1], self.where))
        if word.startswith("$"):
            name = word[1:]
            if name not in self.variables:
                self.fail(f"unknown variable {word}")
            return self.variables[name]
        if any(char in word for char in "{}[]$\"\\"):
            self.fail(f"cannot read the word {word}")
        return word

    def number(self, word):
        text = self.value(word)
        try:
            return float(text)
        except (TypeError, ValueError):
            self.fail(f"expected a number, got {word}")

    def port_set(self, word):
        item = self.value(word)
        if isinstance(item, PortSet):
            return item
        self.fail(f"expected ports, got {word}")

    def clock_names(self, word):
        item = self.value(word)
        if isinstance(item, ClockSet):
            return item.names
        if isinstance(item, str) and item in self.clocks:
            return frozenset([item])
        self.fail(f"expected clocks, got {word}")

    def options(self, words, flags, valued):
        """Split words into options and plain arguments."""
        found = {}
        plain = []
        index = 0
        while index < len(words):
            word = words[index]
            if word.startswith("-") and not re.match(r"^-[0-9.]", word):
                if word in flags:
                    found[word] = True
                elif word in valued:
                    if index + 1 >= len(words):
                        self.fail(f"{word} has no value")
                    found[word] = words[index + 1]
                    index += 1
                else:
                    self.fail(f"unknown option {word}")
            else:
                plain.append(word)
            index += 1
        return found, plain

    def run(self, words):
        if not words:
            self.fail("empty command")
        name, arguments = words[0], words[1:]
        handler = getattr(self, "command_" + name, None)
        if handler is not None:
            return handler(arguments)
        if name in IGNORED_COMMANDS:
            return None
        self.fail(f"cannot read the command {name}")

    def command_set(self, arguments):
        if len(arguments) != 2 or not re.match(r"^\w+$", arguments[0]):
            self.fail("set takes a name and a value")
        self.variables[arguments[0]] = self.value(arguments[1])
        return self.variables[arguments[0]]

    def command_get_ports(self, arguments):
        _, plain = self.options(arguments, set(), set())
        if len(plain) != 1:
            self.fail("get_ports takes one list of patterns")
        names = set()
        for pattern in self.value(plain[0]).split():
            matched = [port for port in self.ports if fnmatch.fnmatchcase(port, pattern)]
            if not matched:
                self.fail(f"the pattern {pattern} matches no port")
            names.update(matched)
        return PortSet(names)

    def command_get_clocks(self, arguments):
        if len(arguments) != 1:
            self.fail("get_clocks takes one list of names")
        names = self.value(arguments[0]).split()
        for clock in names:
            if clock not in self.clocks:
                self.fail(f"unknown clock {clock}")
        return ClockSet(names)

    def command_all_inputs(self, arguments):
        found, plain = self.options(arguments, {"-no_clocks"}, set())
        if plain:
            self.fail("all_inputs takes no argument")
        clock_ports = set(self.clock_ports.values()) if "-no_clocks" in found else set()
        return PortSet(p for p, d in self.ports.items() if d == "input" and p not in clock_ports)

    def command_all_outputs(self, arguments):
        if arguments:
            self.fail("all_outputs takes no argument")
        return PortSet(p for p, d in self.ports.items() if d == "output")

    def command_current_design(self, arguments):
        if arguments:
            self.fail("current_design takes no argument here")
        return "design"

    @property
    def clock_ports(self):
        return {clock: port for clock, (period, port) in self.clocks.items() if port}

    def command_create_clock(self, arguments):
        found, plain = self.options(arguments, set(), {"-name", "-period", "-waveform"})
        if "-name" not in found or "-period" not in found or "-waveform" in found:
            self.fail("create_clock needs -name and -period, and no waveform")
        port = None
        if plain:
            ports = self.port_set(plain[0]).names
            if len(plain) != 1 or len(ports) != 1:
                self.fail("a clock has one source port")
            port = next(iter(ports))
        self.clocks[found["-name"]] = (self.number(found["-period"]), port)

    def command_set_clock_uncertainty(self, arguments):
        found, plain = self.options(arguments, {"-setup", "-hold"}, set())
        if len(plain) != 2:
            self.fail("set_clock_uncertainty takes a value and clocks")
        amount = self.number(plain[0])
        for clock in self.clock_names(plain[1]):
            if "-hold" not in found or "-setup" in found:
                self.setup_uncertainty[clock] = amount
            if "-setup" not in found or "-hold" in found:
                self.hold_uncertainty[clock] = amount

    def set_delay(self, kind, arguments):
        found, plain = self.options(arguments, {"-max", "-min"}, {"-clock"})
        if "-clock" not in found or len(plain) != 2:
            self.fail(f"{kind} delay needs -clock, a value and ports")
        clock = found["-clock"]
        if clock not in self.clocks:
            self.fail(f"unknown clock {clock}")
        amount = self.number(plain[0])
        bounds = [bound for bound in ("max", "min") if "-" + bound in found] or ["max", "min"]
        for port in self.port_set(plain[1]).names:
            if self.ports[port] != ("input" if kind == "input" else "output"):
                self.fail(f"{kind} delay on the {self.ports[port]} {port}")
            for bound in bounds:
                self.delays[(port, bound)] = (clock, amount)

    def command_set_input_delay(self, arguments):
        self.set_delay("input", arguments)

    def command_set_output_delay(self, arguments):
        self.set_delay("output", arguments)

    def exception_ports(self, found):
        ports = set()
        for key in ("-from", "-to", "-through"):
            if key in found:
                item = self.value(found[key])
                if isinstance(item, PortSet):
                    ports.update(item.names)
                elif not isinstance(item, ClockSet):
                    self.fail(f"{key} names neither ports nor clocks")
        return ports

    def command_set_false_path(self, arguments):
        found, plain = self.options(arguments, {"-setup", "-hold"}, {"-from", "-to", "-through"})
        if plain:
            self.fail("set_false_path takes options only")
        bounds = {"max"} if "-setup" in found else {"min"} if "-hold" in found else {"max", "min"}
        for port in self.exception_ports(found):
            for bound in bounds:
                self.false_paths[(port, bound)] = "set_false_path"

    def path_delay(self, arguments):
        found, plain = self.options(arguments, {"-ignore_clock_latency"}, {"-from", "-to", "-through"})
        if len(plain) != 1:
            self.fail("a path delay takes one value")
        self.number(plain[0])
        for port in self.exception_ports(found):
            for bound in ("max", "min"):
                self.false_paths[(port, bound)] = "a path delay exception"

    def command_set_max_delay(self, arguments):
        self.path_delay(arguments)

    def command_set_min_delay(self, arguments):
        self.path_delay(arguments)

    def budget(self, port, bound):
        """Return the delay of a port with its clock period and uncertainties."""
        if (port, bound) in self.false_paths:
            raise SdcError(f"{self.path}: the {bound}imum delay of {port} is not timed, "
                           f"because of {self.false_paths[(port, bound)]}")
        if (port, bound) not in self.delays:
            kind = "input" if self.ports[port] == "input" else "output"
            raise SdcError(f"{self.path}: {port} has no {bound}imum {kind} delay")
        clock, amount = self.delays[(port, bound)]
        period = self.clocks[clock][0]
        return amount, period, self.setup_uncertainty.get(clock, 0.0), self.hold_uncertainty.get(clock, 0.0)


def ps(value):
    return f"{value:,.0f} ps"


def add_up(name, route, parts, cycle):
    """Add up the budgets of one path and return its problems."""
    total = sum(amount for _, amount in parts)
    spelled = " + ".join(f"{label} {ps(amount)}" for label, amount in parts)
    if total > cycle:
        return [f"{route}: {spelled} = {ps(total)}, over the {ps(cycle)} of one cycle by {ps(total - cycle)}"]
    print(f"  {name}: {route}: {spelled} = {ps(total)}, {ps(cycle - total)} spare")
    return []


def compare_hold(name, route, driver, receiver, earliest, assumed):
    """Compare the earliest change at the receiver with the one it assumes, across the wires."""
    arrival = earliest + WIRES["min"]
    if arrival < assumed:
        return [f"{route}: the {driver} may change the net {ps(earliest)} after the edge, and with the wires "
                f"{ps(arrival)}, the {receiver} assumes no change before {ps(assumed)}, a hold gap of "
                f"{ps(assumed - arrival)}"]
    print(f"  {name}: {route}: changes no earlier than {ps(earliest)}, {ps(arrival)} with the wires, "
          f"{ps(assumed)} assumed")
    return []


def check_functional(wrapper):
    """Add up the functional path between two wrappers of the same SDC; return (cases, failures)."""
    name = "wrapper"
    failures = 0
    results = {}
    try:
        for terminal in FUNCTIONAL_OUT + FUNCTIONAL_IN:
            if terminal not in wrapper.ports:
                raise SdcError(f"{wrapper.path}: the wrapper has no terminal {terminal}")
        budgets = {(terminal, bound): wrapper.budget(terminal, bound)
                   for terminal in FUNCTIONAL_OUT + FUNCTIONAL_IN for bound in ("max", "min")}
        periods = {budget[1] for budget in budgets.values()}
        if len(periods) != 1:
            raise SdcError(f"{wrapper.path}: the functional terminals are timed at different periods")
    except SdcError as error:
        for bound in ("max", "min"):
            print(f"FAIL sdc_budget.{name}.func.{bound}: {error}")
        return 2, 2
    period = periods.pop()
    setup = max(budget[2] for budget in budgets.values())
    cycle = period - setup
    core_out, func_out = FUNCTIONAL_OUT
    func_in, core_in = FUNCTIONAL_IN

    # Split the cycle into core A, wrapper A, wires, wrapper B and core B
    core_a = budgets[(core_out, "max")][0]
    wrapper_a_out = cycle - budgets[(func_out, "max")][0]
    through_a = wrapper_a_out - core_a
    wrapper_b_in = cycle - budgets[(func_in, "max")][0]
    core_b = budgets[(core_in, "max")][0]
    through_b = wrapper_b_in - core_b
    wires = ("wires", WIRES["max"])
    paths = [
        (f"core A register -> {core_out} -> {func_out} -> {func_in} -> {core_in} -> core B register",
         [("core A", core_a), ("wrapper A", through_a), wires, ("wrapper B", through_b), ("core B", core_b)]),
        (f"wrapper A register -> {func_out} -> {func_in} -> {core_in} -> core B register",
         [("wrapper A", wrapper_a_out), wires, ("wrapper B", through_b), ("core B", core_b)]),
        (f"core A register -> {core_out} -> {func_out} -> {func_in} -> wrapper B register",
         [("core A", core_a), ("wrapper A", through_a), wires, ("wrapper B", wrapper_b_in)]),
        (f"wrapper A register -> {func_out} -> {func_in} -> wrapper B register",
         [("wrapper A", wrapper_a_out), wires, ("wrapper B", wrapper_b_in)]),
    ]
    problems = []
    for route, parts in paths:
        problems.extend(add_up(name, route, parts, cycle))
    results["max"] = problems

    # Compare the earliest change of func_out with the one that func_in of the next wrapper assumes
    hold, func_out_min = budgets[(func_out, "min")][3], budgets[(func_out, "min")][0]
    earliest = hold - func_out_min
    assumed = budgets[(func_in, "min")][0]
    results["min"] = compare_hold(name, f"wrapper A {func_out} -> wrapper B {func_in}", "driving wrapper",
                                  "receiving wrapper", earliest, assumed)
    for bound in ("max", "min"):
        label = f"sdc_budget.{name}.func.{bound}"
        if results[bound]:
            failures += 1
            for problem in results[bound]:
                print(f"FAIL {label}: {problem}")
        else:
            print(f"PASS {label}")
    return 2, failures


class Checker:
    def __init__(self, name, top, wrapper):
        self.name = name
        self.top = top
        self.wrapper = wrapper
        self.failures = 0
        self.cases = 0

    def case(self, port, check, problems):
        self.cases += 1
        label = f"sdc_budget.{self.name}.{port}.{check}"
        if problems:
            self.failures += 1
            for problem in problems:
                print(f"FAIL {label}: {problem}")
        else:
            print(f"PASS {label}")

    def check_port(self, port, terminal):
        """Add up every chip path through one top port and its wrapper terminal."""
        top, wrapper = self.top, self.wrapper
        try:
            top_max, period, top_setup, top_hold = top.budget(port, "max")
            top_min = top.budget(port, "min")[0]
            wrapper_max, wrapper_period, wrapper_setup, wrapper_hold = wrapper.budget(terminal, "max")
            wrapper_min = wrapper.budget(terminal, "min")[0]
            if period != wrapper_period:
                raise SdcError(f"{port} is timed at {ps(period)} and {terminal} at {ps(wrapper_period)}")
        except SdcError as error:
            self.case(port, "max", [str(error)])
            self.case(port, "min", [str(error)])
            return
        cycle = period - max(top_setup, wrapper_setup)
        host = period - top_setup - top_max
        wrapper_side = period - wrapper_setup - wrapper_max

        # Add up each path through the port and the terminal
        setup_problems = []
        try:
            paths = self.paths(port, terminal, period - top_setup, host, wrapper_side)
        except SdcError as error:
            paths = []
            setup_problems.append(str(error))
        for route, parts in paths:
            setup_problems.extend(add_up(self.name, route, parts, cycle))
        self.case(port, "max", setup_problems)

        # Compare the earliest change that the driving side guarantees with the one the receiving side assumes
        if top.ports[port] == "output":
            earliest, assumed = top_hold - top_min, wrapper_min
            route, driver, receiver = f"{port} -> {terminal}", "top", "wrapper"
        else:
            earliest, assumed = wrapper_hold - wrapper_min, top_min
            route, driver, receiver = f"{terminal} -> {port}", "wrapper", "top"
        self.case(port, "min", compare_hold(self.name, route, driver, receiver, earliest, assumed))

    def paths(self, port, terminal, top_cycle, host, wrapper_side):
        """Return each chip path through the port as a route and its budgets."""
        paths = []
        wires = ("wires", WIRES["max"])
        if self.top.ports[port] == "output":
            paths.append((f"host register -> {port} -> {terminal} -> wrapper register",
                          [("host", host), wires, ("wrapper", wrapper_side)]))
            for target in THROUGH.get(terminal, []):
                target_delay = self.wrapper_delay(target, "max")
                through = wrapper_side - target_delay
                if target.startswith("core_"):
                    paths.append((f"host register -> {port} -> {terminal} -> {target} -> core register",
                                  [("host", host), wires, ("wrapper", through), ("core", target_delay)]))
                else:
                    back_port = self.top_port_of(target)
                    back = top_cycle - self.top.budget(back_port, "max")[0]
                    paths.append((f"host register -> {port} -> {terminal} -> {target} -> {back_port} -> host register",
                                  [("host", host), wires, ("wrapper", through), wires, ("host", back)]))
        else:
            paths.append((f"wrapper register -> {terminal} -> {port} -> host register",
                          [("wrapper", wrapper_side), wires, ("host", host)]))
            for source, targets in THROUGH.items():
                if terminal in targets and source.startswith("core_"):
                    source_delay = self.wrapper_delay(source, "max")
                    through = wrapper_side - source_delay
                    paths.append((f"core register -> {source} -> {terminal} -> {port} -> host register",
                                  [("core", source_delay), ("wrapper", through), wires, ("host", host)]))
        return paths

    def wrapper_delay(self, terminal, bound):
        return self.wrapper.budget(terminal, bound)[0]

    def top_port_of(self, terminal):
        for port, wrapper_terminal in INTEGRATION.items():
            if wrapper_terminal == terminal:
                return port
        raise SdcError(f"no top port for the wrapper terminal {terminal}")

    def run(self):
        matching = []
        problems = []

        # Match every scan and WSP port of the top to a wrapper terminal
        host_side = {port for port in self.wrapper.ports
                     if port != "clk" and not port.startswith(CORE_SIDE_PREFIXES)}
        for terminal in sorted(host_side):
            if terminal not in INTEGRATION.values():
                problems.append(f"the wrapper terminal {terminal} has no top port")
        for port in sorted(self.top.ports):
            if port.startswith("scan_") or port in host_side or port in INTEGRATION:
                if port not in INTEGRATION:
                    problems.append(f"the top port {port} has no wrapper terminal")
                    continue
                matching.append(port)
        for port, terminal in INTEGRATION.items():
            if port not in self.top.ports:
                problems.append(f"the top has no port {port}")
            elif terminal not in self.wrapper.ports:
                problems.append(f"the wrapper has no terminal {terminal}")
            elif self.top.ports[port] == self.wrapper.ports[terminal]:
                problems.append(f"{port} and {terminal} are both {self.top.ports[port]}s")
        if problems:
            self.case("ports", "match", problems)
            return
        self.case("ports", "match", [])
        for port in matching:
            self.check_port(port, INTEGRATION[port])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--wrapper", nargs=3, metavar=("SDC", "RTL", "MODULE"), required=True)
    parser.add_argument("--top", nargs=4, action="append", metavar=("NAME", "SDC", "RTL", "MODULE"), required=True)
    args = parser.parse_args()

    failures = 0
    cases = 0
    try:
        wrapper_sdc, wrapper_rtl, wrapper_module = args.wrapper
        print(f"Reading {wrapper_sdc}")
        wrapper = Sdc(wrapper_sdc, read_ports(wrapper_rtl, wrapper_module))
        print("Adding up the functional path from core A through two wrappers into core B")
        cases, failures = check_functional(wrapper)
        for name, sdc, rtl, module in args.top:
            print(f"Reading {sdc}")
            checker = Checker(name, Sdc(sdc, read_ports(rtl, module)), wrapper)
            print(f"Adding up the paths of {name} through the wrapper")
            checker.run()
            failures += checker.failures
            cases += checker.cases
    except (SdcError, OSError) as error:
        print(f"FAIL sdc_budget.read: {error}")
        return 1
    print(f"Port budgets: {cases - failures} of {cases} checks pass")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
