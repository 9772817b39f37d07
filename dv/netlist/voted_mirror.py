#!/usr/bin/env python3
"""Write the voted-register scopes of a netlist wrapper for the top-level testbench.

The testbench reads and upsets the copies of every voted register by their RTL
names (u_core...u_cfg.copy_a). A flat netlist has no such scopes, so this
script writes them into the wrapper: one variable per copy that follows the
state of its flip-flops, and a force of each flip-flop's output net to that
variable. An upset that the testbench forces onto a copy variable therefore
reaches the voter and every other load of the flip-flop, and the next clock
edge puts the flip-flop's own state back, as after a real upset.
"""

import argparse
import re
import sys
from collections import defaultdict

INSTANCE_RE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
PIN_RE = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
COPY_RE = re.compile(r"^(?P<path>.*?)\.copy_(?P<copy>[abc])(?:\[(?P<bit>\d+)\])?(?:\$.*)?$")
SCOPE_RE = re.compile(r"^(?P<name>[A-Za-z_]\w*)(?:\[(?P<index>\d+)\])?$")
COPIES = ("a", "b", "c")


def flops(netlist):
    """Yield (cell, instance, QN net) of every flip-flop instance named as a voted copy."""
    cell = name = None
    pins = {}
    with open(netlist, errors="replace") as text:
        for line in text:
            if cell is None:
                match = INSTANCE_RE.match(line)
                if match and match.group(1) not in ("module", "input", "output", "wire", "inout"):
                    cell, name, pins = match.group(1), match.group(2), {}
                continue
            match = PIN_RE.match(line)
            if match:
                pins[match.group(1)] = match.group(2).strip()
            elif line.strip().startswith(");"):
                plain = name.lstrip("\\")
                if COPY_RE.match(plain):
                    yield cell, name, plain, pins
                cell = None


def reference(name):
    """Return a hierarchical-reference form of a netlist name."""
    return name + " " if name.startswith("\\") else name


def scope_tree(paths):
    """Merge register paths into a tree of generate scopes, indexed scopes by count."""
    tree = {}
    for path in paths:
        node = tree
        for part in path.split("."):
            match = SCOPE_RE.match(part)
            if not match:
                raise ValueError(f"scope name {part!r} of {path} is not a plain or indexed name")
            key = match.group("name")
            index = match.group("index")
            entry = node.setdefault(key, {"count": None, "children": {}, "leaf": None})
            if index is not None:
                entry["count"] = max(entry["count"] or 0, int(index) + 1)
            node = entry["children"]
        node.setdefault("@leaf", True)
    return tree


def write_scopes(tree, widths_by_shape, out, depth, shape):
    pad = "  " * depth
    for key, entry in tree.items():
        if key == "@leaf":
            continue
        child_shape = shape + (key,)
        if entry["count"] is not None:
            out.append(f"{pad}for (genvar index_{depth} = 0; index_{depth} < {entry['count']}; "
                       f"index_{depth}++) begin : {key}")
        else:
            out.append(f"{pad}if (1) begin : {key}")
        if "@leaf" in entry["children"]:
            width = widths_by_shape[child_shape]
            out.append(f"{pad}  logic [{width - 1}:0] copy_a;")
            out.append(f"{pad}  logic [{width - 1}:0] copy_b;")
            out.append(f"{pad}  logic [{width - 1}:0] copy_c;")
            out.append(f"{pad}  logic disagree;")
            out.append(f"{pad}  assign disagree = copy_a != copy_b || copy_a != copy_c;")
        write_scopes(entry["children"], widths_by_shape, out, depth + 1, child_shape)
        out.append(f"{pad}end")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--gates", default="gates", help="instance name of the netlist")
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    # Find the flip-flops of every copy
    print(f"voted_mirror: reading {args.netlist}", flush=True)
    bits = defaultdict(dict)
    for cell, name, plain, pins in flops(args.netlist):
        match = COPY_RE.match(plain)
        if "QN" not in pins:
            print(f"voted_mirror: {name} ({cell}) has no QN output, which the mirror needs")
            return 1
        bit = int(match.group("bit") or 0)
        bits[match.group("path")][(match.group("copy"), bit)] = (name, pins["QN"])
    if not bits:
        print("voted_mirror: no voted register in the netlist")
        return 1

    # Check that the three copies of every register hold the same bits
    widths = {}
    for path, copies in sorted(bits.items()):
        sets = [sorted(bit for copy, bit in copies if copy == c) for c in COPIES]
        if not (sets[0] == sets[1] == sets[2]) or not sets[0]:
            print(f"voted_mirror: copies of {path} differ: {[len(s) for s in sets]} bits")
            return 1
        widths[path] = max(sets[0]) + 1

    # Widths by scope shape, the same for every index of an indexed scope
    widths_by_shape = {}
    for path, width in widths.items():
        shape = tuple(SCOPE_RE.match(part).group("name") for part in path.split("."))
        if widths_by_shape.setdefault(shape, width) != width:
            print(f"voted_mirror: {path} is {width} bits, others of its kind "
                  f"{widths_by_shape[shape]}")
            return 1

    # Write the scopes, then the mirror and the force of every bit
    out = [f"// Generated by dv/netlist/voted_mirror.py from {args.netlist}", ""]
    write_scopes(scope_tree(widths), widths_by_shape, out, 0, ())
    out.append("")
    nets = []
    states = []
    for path, copies in sorted(bits.items()):
        for (copy, bit), (name, net) in sorted(copies.items()):
            variable = f"{path}.copy_{copy}[{bit}]"
            state = f"{args.gates}.{reference(name)}.int_fwire_IQN"
            out.append(f"always @({state} or posedge {args.clock}) {variable} = ~{state};")
            out.append(f"initial force {args.gates}.{reference(net)} = ~{variable};")
            nets.append(f"{args.gates}.{reference(net)}")
            states.append(state)
    count = len(nets)

    # Count the cycles in which a forced output differs from its flip-flop, which
    # shows that the upsets of the testbench reach the netlist
    out.append("")
    out.append(f"wire [{count - 1}:0] voted_nets = {{")
    out.append(",\n".join(f"  {net}" for net in nets))
    out.append("};")
    out.append(f"wire [{count - 1}:0] voted_states = {{")
    out.append(",\n".join(f"  {state}" for state in states))
    out.append("};")
    out.append("longint unsigned voted_upset_cycles;")
    out.append(f"always @(negedge {args.clock}) begin")
    out.append("  #1;")
    out.append("  if (!$isunknown(voted_states) && voted_nets !== voted_states) voted_upset_cycles++;")
    out.append("end")
    out.append("final begin")
    out.append('  $display("voted copies: %0d cycles with an upset on a flip-flop output of the netlist",')
    out.append("           voted_upset_cycles);")
    out.append('  if ($test$plusargs("expect_upsets") && voted_upset_cycles == 0)')
    out.append('    $error("voted copies: no upset reached the netlist");')
    out.append("end")
    with open(args.output, "w") as text:
        text.write("\n".join(out) + "\n")
    print(f"voted_mirror: {len(bits)} voted registers, {count} copy bits, wrote {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
