#!/usr/bin/env python3
"""Reset and clock domain crossing check of an elaborated netlist

Reads a flattened Yosys JSON netlist and finds every flip-flop that loads
from a flip-flop of another clock, or from one that a reset can clear
asynchronously while leaving the loading flip-flop alone. Such a load can
catch a value that changes inside its setup and hold window. Two loads are
allowed: the first stage of a synchronizer, and the read of an asynchronous
FIFO's storage, whose Gray pointers and reset handshake guard the slot read.
Prints one line per offending pair of registers, then 'PASS name' or
'FAIL name'.
"""

import argparse
import json
import os
import sys

BITWISE = {"$not", "$pos", "$buf", "$and", "$or", "$xor", "$xnor", "$bwmux"}
FLOP_ASYNC_PINS = ("ARST", "ALOAD", "AD", "SET", "CLR")
FLOP_DATA_PINS = ("D", "EN", "SRST")


def source_module(cell):
    """Module of a cell, from its source file (one module per file)"""
    src = cell.get("attributes", {}).get("src", "")
    first = src.split("|")[0]
    return os.path.splitext(os.path.basename(first.split(":")[0]))[0]


def cell_label(name):
    """Readable register name from a flattened cell name"""
    label = name.replace("$flatten", "").replace("\\", "").replace("$driver$", "")
    return label.lstrip("$.").replace(".$", ".")


class Netlist:
    def __init__(self, module):
        self.cells = module["cells"]
        self.ports = module["ports"]
        self.driver = {}
        self.port_of = {}
        for name, port in self.ports.items():
            for index, bit in enumerate(port["bits"]):
                if port["direction"] == "input" and isinstance(bit, int):
                    self.port_of[bit] = name
        for name, cell in self.cells.items():
            directions = cell.get("port_directions", {})
            for pin, bits in cell["connections"].items():
                if directions.get(pin) == "output":
                    for index, bit in enumerate(bits):
                        if isinstance(bit, int):
                            self.driver[bit] = (name, pin, index)

    def is_flop(self, name):
        kind = self.cells[name]["type"]
        return kind.startswith("$") and ("dff" in kind or "dlatch" in kind)

    def is_memory(self, name):
        return self.cells[name]["type"].startswith("$mem")

    def comb_inputs(self, name, pin, index):
        """Input bits on which one output bit of a logic cell depends"""
        cell = self.cells[name]
        kind = cell["type"]
        conn = cell["connections"]
        directions = cell.get("port_directions", {})
        if kind in BITWISE or kind == "$mux":
            bits = []
            for data in ("A", "B"):
                if data in conn:
                    word = conn[data]
                    bits += [word[index]] if index < len(word) else word
            for select in ("S",):
                bits += conn.get(select, [])
            return bits
        if kind == "$pmux":
            width = len(conn["A"])
            bits = [conn["A"][index]] + conn["B"][index::width] + conn["S"]
            return bits
        return [bit for pin_name, word in conn.items() if directions.get(pin_name) == "input"
                for bit in word]

    def clock_of(self, name):
        cell = self.cells[name]
        pin = "CLK" if "CLK" in cell["connections"] else "WR_CLK"
        bit = cell["connections"][pin][0]
        return self.port_of.get(bit, f"net {bit}")


class Checker:
    def __init__(self, netlist, sync_modules, storage_modules, port_clocks, outputs):
        self.outputs = outputs
        self.net = netlist
        self.sync_modules = sync_modules
        self.storage_modules = storage_modules
        self.port_clocks = port_clocks
        self.reset_memo = {}

    def cone(self, bits):
        """Registers, memories and input ports that reach the given bits
        through logic alone"""
        registers, ports = set(), set()
        seen = set()
        stack = [bit for bit in bits if isinstance(bit, int)]
        while stack:
            bit = stack.pop()
            if bit in seen:
                continue
            seen.add(bit)
            if bit in self.net.port_of:
                ports.add(self.net.port_of[bit])
                continue
            if bit not in self.net.driver:
                continue
            name, pin, index = self.net.driver[bit]
            if self.net.is_flop(name):
                registers.add(name)
                continue
            if self.net.is_memory(name):
                registers.add(name)
                conn = self.net.cells[name]["connections"]
                stack += [b for b in conn.get("RD_ADDR", []) if isinstance(b, int)]
                continue
            stack += [b for b in self.net.comb_inputs(name, pin, index) if isinstance(b, int)]
        return registers, ports

    def async_bits(self, name):
        conn = self.net.cells[name]["connections"]
        return [bit for pin in FLOP_ASYNC_PINS for bit in conn.get(pin, [])]

    def data_bits(self, name):
        conn = self.net.cells[name]["connections"]
        if self.net.is_memory(name):
            return [bit for pin in ("WR_EN", "WR_ADDR", "WR_DATA") for bit in conn.get(pin, [])]
        return [bit for pin in FLOP_DATA_PINS for bit in conn.get(pin, [])]

    def resets(self, name, trail=()):
        """Reset inputs that can change a register without its clock, and
        the registers of other clocks that drive its asynchronous pins"""
        if name in self.reset_memo:
            return self.reset_memo[name]
        if name in trail or self.net.is_memory(name):
            return frozenset(), frozenset()
        registers, ports = self.cone(self.async_bits(name))
        found = set(ports)
        foreign = set()
        clock = self.net.clock_of(name)
        for register in registers:
            inner, inner_foreign = self.resets(register, trail + (name,))
            found |= inner
            foreign |= inner_foreign
            if self.net.clock_of(register) != clock:
                foreign.add(register)
        result = (frozenset(found), frozenset(foreign))
        self.reset_memo[name] = result
        return result

    def run(self):
        findings = []
        targets = [name for name in self.net.cells
                   if self.net.is_flop(name) or self.net.is_memory(name)]
        reset_ports = set()
        for name in targets:
            reset_ports |= self.resets(name)[0]
        print(f"check_rdc: {len(targets)} registers and memories, reset inputs "
              f"{', '.join(sorted(reset_ports)) or 'none'}")

        for name in sorted(targets):
            module = source_module(self.net.cells[name])
            synchronizer = module in self.sync_modules
            clock = self.net.clock_of(name)
            own_resets, foreign = self.resets(name)
            for register in sorted(foreign):
                findings.append(f"reset from another clock: {cell_label(name)} ({clock}) is "
                                f"cleared by {cell_label(register)} "
                                f"({self.net.clock_of(register)})")
            if synchronizer:
                continue
            registers, ports = self.cone(self.data_bits(name))
            crossing = {}
            for port in sorted(ports):
                if port in reset_ports:
                    findings.append(f"reset used as data: {cell_label(name)} ({clock}) "
                                    f"loads from {port}")
                elif port not in self.port_clocks:
                    findings.append(f"input of unknown clock: {cell_label(name)} loads from {port}")
                elif self.port_clocks[port] != clock:
                    findings.append(f"clock crossing: {cell_label(name)} ({clock}) loads from "
                                    f"{port} ({self.port_clocks[port]})")
            for register in sorted(registers):
                source_clock = self.net.clock_of(register)
                storage = (self.net.is_memory(register)
                           and source_module(self.net.cells[register]) in self.storage_modules)
                if storage:
                    continue
                if source_clock != clock:
                    findings.append(f"clock crossing: {cell_label(name)} ({clock}) loads from "
                                    f"{cell_label(register)} ({source_clock})")
                    continue
                extra = self.resets(register)[0] - own_resets
                if extra and not (self.net.is_memory(name)
                                  and module in self.storage_modules):
                    crossing.setdefault(", ".join(sorted(extra)), []).append(cell_label(register))
            for extra, sources in sorted(crossing.items()):
                findings.append(
                    f"reset crossing: {cell_label(name)} ({clock}, reset by "
                    f"{', '.join(sorted(own_resets)) or 'none'}) loads from registers that "
                    f"{extra} clears asynchronously: {', '.join(sources)}")

        # Outputs load into the registers of their stated clock and reset
        for port, (clock, resets) in sorted(self.outputs.items()):
            registers, ports = self.cone(self.net.ports[port]["bits"])
            for register in sorted(registers):
                source_clock = self.net.clock_of(register)
                if source_clock != clock:
                    findings.append(f"clock crossing: output {port} ({clock}) comes from "
                                    f"{cell_label(register)} ({source_clock})")
                    continue
                extra = self.resets(register)[0] - resets
                if extra:
                    findings.append(f"reset crossing: output {port} ({clock}, reset by "
                                    f"{', '.join(sorted(resets))}) comes from "
                                    f"{cell_label(register)}, which "
                                    f"{', '.join(sorted(extra))} clears asynchronously")
            for source in sorted(ports - set(self.port_clocks)):
                findings.append(f"input of unknown clock: output {port} comes from {source}")
        return findings


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--json", required=True, help="flattened Yosys JSON netlist")
    parser.add_argument("--top", required=True)
    parser.add_argument("--name", required=True, help="case name of the PASS or FAIL line")
    parser.add_argument("--sync", nargs="*", default=[], help="synchronizer modules")
    parser.add_argument("--storage", nargs="*", default=[],
                        help="modules whose memories are asynchronous FIFO storage")
    parser.add_argument("--port-clock", nargs="*", default=[],
                        help="data inputs as PORT=CLOCK")
    parser.add_argument("--output", nargs="*", default=[],
                        help="outputs as PORT=CLOCK:RESET, loaded by registers of that reset")
    args = parser.parse_args()

    with open(args.json) as handle:
        module = json.load(handle)["modules"][args.top]
    port_clocks = dict(item.split("=", 1) for item in args.port_clock)
    outputs = {}
    for item in args.output:
        port, domain = item.split("=", 1)
        clock, _, resets = domain.partition(":")
        outputs[port] = (clock, frozenset(filter(None, resets.split(","))))
    checker = Checker(Netlist(module), set(args.sync), set(args.storage), port_clocks, outputs)
    findings = checker.run()
    for line in findings:
        print(f"  {line}")
    print(f"check_rdc: {len(findings)} crossings found")
    print(f"{'FAIL' if findings else 'PASS'} {args.name}")
    sys.exit(1 if findings else 0)


if __name__ == "__main__":
    main()
