#!/usr/bin/env python3
# Reset synchronizer flip-flops stored as the RTL stores them

"""Copy a netlist with its reset synchronizers storing the RTL value"""

import argparse
import re
import sys

FLOP_CELL = "DFFASRHQNx1_ASAP7_75t_R"
INVERTER_CELL = "INVx1_ASAP7_75t_R"

INSTANCE = re.compile(
    r"^(\s*)" + re.escape(FLOP_CELL) + r"\s+(\\\S+|\w+)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\(([^()]*)\)")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--match", required=True,
                        help="regular expression on the instance name")
    parser.add_argument("--stages", help="copy of the stages of synthesis, whose ladder.txt "
                        "is changed to tell the new polarity of these flip-flops")
    args = parser.parse_args()

    with open(args.netlist) as handle:
        text = handle.read()
    match = re.compile(args.match)
    flipped = []
    extra = []

    # Rewrite each matching flip-flop in place
    def rewrite(found):
        indent, name, body = found.group(1), found.group(2), found.group(3)
        bare = name[1:] if name.startswith("\\") else name
        if not match.search(bare):
            return found.group(0)
        pins = dict(PIN.findall(body))
        if set(pins) != {"QN", "CLK", "D", "RESETN", "SETN"}:
            sys.exit(f"eq_flip_sync: {bare}: unexpected pins {sorted(pins)}")
        index = len(flipped)
        d_net = f"eq_flip_d_{index}"
        q_net = f"eq_flip_qn_{index}"
        flipped.append(bare)
        # Keep each net's text as written, since an escaped name ends at its space
        extra.append((d_net, q_net, pins["D"], pins["QN"], index))
        return (f"{indent}{FLOP_CELL} {name}  (\n"
                f"{indent}  .QN({q_net}),\n"
                f"{indent}  .CLK({pins['CLK']}),\n"
                f"{indent}  .D({d_net}),\n"
                f"{indent}  .RESETN({pins['SETN']}),\n"
                f"{indent}  .SETN({pins['RESETN']})\n"
                f"{indent});")

    text = INSTANCE.sub(rewrite, text)
    if not flipped:
        sys.exit(f"eq_flip_sync: no {FLOP_CELL} matches '{args.match}' in {args.netlist}")

    # Declare the nets after the module header, and add the inverters at its end
    if len(re.findall(r"^\s*module\s", text, re.M)) != 1 or text.count("endmodule") != 1:
        sys.exit("eq_flip_sync: the netlist must hold exactly one module")
    wires = []
    cells = []
    for d_net, q_net, d_old, qn_old, index in extra:
        wires.append(f"  wire {d_net};\n  wire {q_net};\n")
        cells.append(f"  {INVERTER_CELL} eq_flip_d_inv_{index} (\n    .A({d_old}),\n    .Y({d_net})\n  );\n")
        cells.append(f"  {INVERTER_CELL} eq_flip_qn_inv_{index} (\n    .A({q_net}),\n    .Y({qn_old})\n  );\n")
    header_end = text.index(";", re.search(r"^\s*module\s", text, re.M).start()) + 1
    text = text[:header_end] + "\n" + "".join(wires) + text[header_end:]
    head, tail = text.rsplit("endmodule", 1)
    text = head + "".join(cells) + "endmodule" + tail

    with open(args.output, "w") as handle:
        handle.write(text)
    for name in flipped:
        print(f"eq_flip_sync: {name} stores the RTL value")
    print(f"eq_flip_sync: {len(flipped)} flip-flops, wrote {args.output}")

    # Turn the polarity of these flip-flops in the ladder, whose columns are
    # source, fate, instance, pin, polarity and detail
    if args.stages:
        ladder = f"{args.stages}/ladder.txt"
        with open(ladder) as handle:
            rows = handle.read().split("\n")
        names = set(flipped)
        turned = 0
        for number, row in enumerate(rows):
            fields = row.split("\t")
            if row.startswith("#") or len(fields) < 6 or fields[2] not in names:
                continue
            fields[4] = {"same": "inverted", "inverted": "same"}.get(fields[4], fields[4])
            rows[number] = "\t".join(fields)
            turned += 1
        with open(ladder, "w") as handle:
            handle.write("\n".join(rows))
        print(f"eq_flip_sync: {turned} of {len(flipped)} flip-flops turned in {ladder}")


if __name__ == "__main__":
    main()
