#!/usr/bin/env python3
"""Read the reports of one layout and fail on any miss or on a report it cannot read.

Besides the verdict, it breaks the router's DRC violations down by rule and
layer, by the two shapes involved and by where they sit on the RAM macros,
and counts for each placed macro the signal pins whose centre is off the
routing tracks of their layer.
"""

import argparse
import collections
import os
import re
import sys

CORNERS = ("WC", "BC")
CORNER_FIELDS = ("setup_wns", "setup_tns", "setup_worst", "hold_wns", "hold_tns", "hold_worst")
COUNT_FIELDS = ("signal_nets", "unrouted_nets", "cells", "macros")
FIGURE_FIELDS = ("area", "core_area", "utilization")
NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"
DRC_ENTRY_RE = re.compile(r"^\s*violation type:\s*(\S.*)$")
DRC_SOURCES_RE = re.compile(r"^\s*srcs:\s*(.*)$")
DRC_BOX_RE = re.compile(
    rf"^\s*bbox\s*=\s*\(\s*({NUMBER}),\s*({NUMBER})\s*\)\s*-\s*\(\s*({NUMBER}),\s*({NUMBER})\s*\)"
    r"\s*on Layer\s+(\S+)\s*$")
DRC_DETAIL_RE = re.compile(r"^\s*(comment:|layer\s|on layer)", re.IGNORECASE)
POWER_NETS = ("VDD", "VSS")

# A violation is taken to belong to a macro within this distance (um)
MACRO_REACH = 2.0
# A violation this near a macro signal pin (um) involves that pin
PIN_REACH = 0.1
# Depth of the strip inside the pin edge that the macro's M4 power rectangles
# and obstruction leave free (um)
PIN_STRIP = 0.1


class ReportError(Exception):
    pass


def read_summary(path):
    """Parse the summary that the layout's final hook writes."""
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    corners = {}
    figures = {}
    with open(path) as text:
        for number, line in enumerate(text, 1):
            words = line.split()
            if not words:
                continue
            if words[0] == "corner" and len(words) == 2 + 2 * len(CORNER_FIELDS):
                fields = dict(zip(words[2::2], words[3::2]))
                if set(fields) != set(CORNER_FIELDS):
                    raise ReportError(f"{path}:{number}: unexpected fields {sorted(fields)}")
                for name, value in fields.items():
                    if not re.fullmatch(NUMBER, value):
                        raise ReportError(f"{path}:{number}: {name} is not a number: {value}")
                corners[words[1]] = {name: float(value) for name, value in fields.items()}
            elif len(words) == 2 and words[0] in COUNT_FIELDS and words[1].isdigit():
                figures[words[0]] = int(words[1])
            elif len(words) == 2 and words[0] in FIGURE_FIELDS and re.fullmatch(NUMBER, words[1]):
                figures[words[0]] = float(words[1])
            else:
                raise ReportError(f"{path}:{number}: cannot parse: {line.rstrip()}")
    for corner in CORNERS:
        if corner not in corners:
            raise ReportError(f"{path}: no section for corner {corner}")
    for name in COUNT_FIELDS + FIGURE_FIELDS:
        if name not in figures:
            raise ReportError(f"{path}: no line {name}")
    return corners, figures


def read_drc(path):
    """Read every violation of the router's final DRC report."""
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    violations = []
    with open(path) as text:
        for number, line in enumerate(text, 1):
            if not line.strip():
                continue
            entry = DRC_ENTRY_RE.match(line)
            sources = DRC_SOURCES_RE.match(line)
            box = DRC_BOX_RE.match(line)
            if entry:
                violations.append({"rule": entry.group(1).strip(), "sources": [], "box": None,
                                   "layer": None})
            elif sources and violations:
                violations[-1]["sources"] = sources.group(1).split()
            elif box and violations:
                violations[-1]["box"] = tuple(float(value) for value in box.groups()[:4])
                violations[-1]["layer"] = box.group(5)
            elif not DRC_DETAIL_RE.match(line):
                raise ReportError(f"{path}:{number}: cannot parse: {line.rstrip()}")
    for index, violation in enumerate(violations, 1):
        if violation["box"] is None:
            raise ReportError(f"{path}: violation {index} ({violation['rule']}) has no box")
    return violations


def read_layer_directions(path):
    """Preferred direction of every routing layer of the technology LEF."""
    directions = {}
    layer = None
    with open(path) as text:
        for line in text:
            words = line.split()
            if len(words) == 2 and words[0] == "LAYER":
                layer = words[1]
            elif len(words) >= 2 and words[0] == "DIRECTION" and layer:
                directions[layer] = words[1]
            elif len(words) == 2 and words[0] == "END" and words[1] == layer:
                layer = None
    if not directions:
        raise ReportError(f"{path}: no routing layer with a direction")
    return directions


def read_macro_lef(path):
    """Size, signal pins and power rectangles of one macro LEF."""
    size = None
    pins = {}
    power = []
    pin = None
    use = {}
    layer = None
    with open(path) as text:
        for line in text:
            words = line.replace(";", " ").split()
            if not words:
                continue
            if words[0] == "SIZE":
                size = (float(words[1]), float(words[3]))
            elif words[0] == "PIN":
                pin = words[1]
                pins[pin] = []
            elif words[0] == "USE" and pin:
                use[pin] = words[1]
            elif words[0] == "OBS":
                pin = None
                layer = None
            elif words[0] == "LAYER":
                layer = words[1]
            elif words[0] == "RECT" and pin:
                pins[pin].append((layer, tuple(float(value) for value in words[1:5])))
            elif words[0] == "END" and len(words) == 2 and words[1] == pin:
                pin = None
    if size is None:
        raise ReportError(f"{path}: no SIZE")
    signals = {}
    for name, shapes in pins.items():
        if use.get(name) in ("POWER", "GROUND"):
            power.extend(shapes)
        else:
            signals[name] = shapes
    if not signals:
        raise ReportError(f"{path}: no signal pin")
    return {"size": size, "pins": signals, "power": power}


def orient(point, size, orientation):
    """Place a point of a macro in the frame of its placed box (DEF orientation)."""
    x, y = point
    width, height = size
    table = {
        "N": (x, y), "S": (width - x, height - y),
        "FN": (width - x, y), "FS": (x, height - y),
        "W": (height - y, x), "E": (y, width - x),
        "FW": (y, x), "FE": (height - y, width - x),
    }
    if orientation not in table:
        raise ReportError(f"unknown orientation {orientation}")
    return table[orientation]


def unorient(point, size, orientation):
    """Inverse of orient: a point of the placed box in the macro's own frame."""
    x, y = point
    width, height = size
    table = {
        "N": (x, y), "S": (width - x, height - y),
        "FN": (width - x, y), "FS": (x, height - y),
        "W": (y, height - x), "E": (width - y, x),
        "FW": (y, x), "FE": (width - y, height - x),
    }
    if orientation not in table:
        raise ReportError(f"unknown orientation {orientation}")
    return table[orientation]


def place_rect(rect, origin, size, orientation):
    """Absolute rectangle of a macro rectangle."""
    corners = [orient((rect[0], rect[1]), size, orientation),
               orient((rect[2], rect[3]), size, orientation)]
    xs = [origin[0] + corner[0] for corner in corners]
    ys = [origin[1] + corner[1] for corner in corners]
    return (min(xs), min(ys), max(xs), max(ys))


def read_def(path, lef_dir, directions):
    """Tracks, macros and the nets on macro pins of the final DEF."""
    if not os.path.isfile(path):
        raise ReportError(f"missing layout {path}")
    units = None
    tracks = collections.defaultdict(list)
    macros = {}
    masters = {}
    pin_nets = {}
    section = None
    net = None
    with open(path) as text:
        for line in text:
            words = line.split()
            if not words:
                continue
            if words[0] == "UNITS" and section is None:
                units = float(words[3])
            elif words[0] == "TRACKS":
                # TRACKS X|Y start DO count STEP step LAYER layer..
                axis, start, count, step = words[1], int(words[2]), int(words[4]), int(words[6])
                for layer in words[8:]:
                    if layer == ";":
                        break
                    tracks[(layer, axis)].append((start, count, step))
            elif words[0] in ("COMPONENTS", "NETS") and section is None:
                section = words[0]
            elif words[0] == "END" and len(words) == 2 and words[1] == section:
                section = None
            elif section == "COMPONENTS" and words[0] == "-":
                master = words[2]
                if master not in masters:
                    lef = os.path.join(lef_dir, master + ".lef")
                    masters[master] = read_macro_lef(lef) if os.path.isfile(lef) else None
                if masters[master] is None:
                    continue
                match = re.search(r"\+\s+(?:FIXED|PLACED)\s+\(\s*(-?\d+)\s+(-?\d+)\s*\)\s+(\S+)", line)
                if not match:
                    raise ReportError(f"{path}: macro {words[1]} is not placed")
                macros[words[1]] = {"master": master, "origin": (int(match.group(1)), int(match.group(2))),
                                    "orient": match.group(3)}
            elif section == "NETS":
                # Connections run from the net's name to its first option
                if words[0] == "-":
                    net = words[1]
                    words = words[2:]
                if net is not None:
                    ends = [index for index, word in enumerate(words) if word in ("+", ";")]
                    connections = " ".join(words[:ends[0]] if ends else words)
                    for inst, pin in re.findall(r"\(\s*(\S+)\s+(\S+)\s*\)", connections):
                        if inst in macros:
                            pin_nets[(inst, pin)] = net
                    if ends:
                        net = None
    if units is None:
        raise ReportError(f"{path}: no UNITS")

    # Place every macro's pins and power rectangles in microns
    for name, macro in macros.items():
        lef = masters[macro["master"]]
        origin = (macro["origin"][0] / units, macro["origin"][1] / units)
        size = lef["size"]
        if macro["orient"] in ("W", "E", "FW", "FE"):
            placed_size = (size[1], size[0])
        else:
            placed_size = size
        macro["box"] = (origin[0], origin[1], origin[0] + placed_size[0], origin[1] + placed_size[1])
        macro["origin_um"] = origin
        macro["size"] = size
        macro["pins"] = {pin: [(layer, place_rect(rect, origin, size, macro["orient"])) for layer, rect in shapes]
                         for pin, shapes in lef["pins"].items()}
        macro["power"] = [(layer, place_rect(rect, origin, size, macro["orient"])) for layer, rect in lef["power"]]
        macro["pin_edge"] = pin_edge(lef)
        macro["tracks"] = off_track_count(macro, tracks, directions, units)
    return macros, pin_nets


def pin_edge(lef):
    """Side of the macro (in its own frame) that every signal pin touches."""
    width, height = lef["size"]
    sides = {"left": 0, "right": 0, "bottom": 0, "top": 0}
    for shapes in lef["pins"].values():
        for _, (x0, y0, x1, y1) in shapes:
            sides["left"] += x0 <= 1e-6
            sides["right"] += x1 >= width - 1e-6
            sides["bottom"] += y0 <= 1e-6
            sides["top"] += y1 >= height - 1e-6
    return max(sides, key=sides.get)


def placed_edge(edge, orientation):
    """Compass side of the placed box that an edge of the macro's own frame faces."""
    own = {"left": (-1, 0), "right": (1, 0), "bottom": (0, -1), "top": (0, 1)}[edge]
    x, y = own
    turned = {
        "N": (x, y), "S": (-x, -y), "FN": (-x, y), "FS": (x, -y),
        "W": (-y, x), "E": (y, -x), "FW": (y, x), "FE": (-y, -x),
    }[orientation]
    return {(-1, 0): "west", (1, 0): "east", (0, -1): "south", (0, 1): "north"}[turned]


def on_track(value, grids):
    """Whether a coordinate in DEF units lies on one of the track grids."""
    for start, count, step in grids:
        offset = value - start
        if offset % step == 0 and 0 <= offset // step < count:
            return True
    return False


def crosses_track(low, high, grids):
    """Whether a track of the grids lies within a span in DEF units."""
    for start, count, step in grids:
        first = max(0, -(-(low - start) // step))
        if first < count and start + first * step <= high:
            return True
    return False


def off_track_count(macro, tracks, directions, units):
    """Signal pins whose centre is off the preferred tracks of their layer, and
    pins that a track of the layer above crosses, where the router can drop a
    via onto the pin on a track."""
    layers = sorted(directions)
    off_preferred = 0
    crossed = 0
    pins = 0
    for shapes in macro["pins"].values():
        layer, (x0, y0, x1, y1) = shapes[0]
        if layer not in directions:
            continue
        pins += 1
        centre_x = round((x0 + x1) / 2 * units)
        centre_y = round((y0 + y1) / 2 * units)
        if directions[layer] == "HORIZONTAL":
            if not on_track(centre_y, tracks.get((layer, "Y"), [])):
                off_preferred += 1
        elif not on_track(centre_x, tracks.get((layer, "X"), [])):
            off_preferred += 1
        above = layer_above(layer, layers, directions)
        if above:
            if directions[above] == "VERTICAL":
                span = (round(x0 * units), round(x1 * units))
                grids = tracks.get((above, "X"), [])
            else:
                span = (round(y0 * units), round(y1 * units))
                grids = tracks.get((above, "Y"), [])
            if crosses_track(span[0], span[1], grids):
                crossed += 1
    return {"pins": pins, "off": off_preferred, "crossed": crossed}


def layer_above(layer, layers, directions):
    """Routing layer above, by the M<n> numbering of the platform."""
    match = re.fullmatch(r"([A-Za-z]+)(\d+)", layer)
    if not match:
        return None
    above = f"{match.group(1)}{int(match.group(2)) + 1}"
    return above if above in directions else None


def gap(box, other):
    """Distance between two rectangles, zero where they touch or overlap."""
    dx = max(other[0] - box[2], box[0] - other[2], 0.0)
    dy = max(other[1] - box[3], box[1] - other[3], 0.0)
    return (dx * dx + dy * dy) ** 0.5


def nearest_macro(box, macros):
    """The macro nearest a violation, within MACRO_REACH."""
    best = None
    for name, macro in macros.items():
        distance = gap(box, macro["box"])
        if distance <= MACRO_REACH and (best is None or distance < best[1]):
            best = (name, distance)
    return best[0] if best else None


def position(box, macro):
    """Where a violation sits on a macro, relative to its pin edge."""
    centre = ((box[0] + box[2]) / 2 - macro["origin_um"][0], (box[1] + box[3]) / 2 - macro["origin_um"][1])
    x, y = unorient(centre, macro["size"], macro["orient"])
    width, height = macro["size"]
    depth = {"left": x, "right": width - x, "bottom": y, "top": height - y}[macro["pin_edge"]]
    along = y if macro["pin_edge"] in ("left", "right") else x
    span = height if macro["pin_edge"] in ("left", "right") else width
    if depth < 0:
        where = "in front of the pin edge"
    elif depth <= PIN_STRIP:
        where = "pin strip inside the edge"
    elif 0 <= x <= width and 0 <= y <= height:
        where = "inside the macro"
    else:
        where = "beside another edge"
    if where != "beside another edge" and not -0.05 <= along <= span + 0.05:
        where = "beside another edge"
    return where


def shape_kind(source, box, layer, macros, pin_nets, near):
    """Kind of one source shape of a violation."""
    kind, _, name = source.partition(":")
    if kind == "inst":
        if name in macros:
            return "macro obstruction"
        return "cell"
    if kind == "net" and name in POWER_NETS:
        if near and layer.startswith("M") and gap(box, macros[near]["box"]) == 0.0 and any(
                power_layer == layer and gap(box, rect) <= 0.1 for power_layer, rect in macros[near]["power"]):
            return "macro power rectangle"
        return "power grid"
    if kind == "net":
        if near:
            for (inst, pin), net in pin_nets.items():
                if inst == near and net == name and any(
                        gap(box, rect) <= PIN_REACH for _, rect in macros[near]["pins"][pin]):
                    return "macro signal pin"
        return "via" if not layer.startswith("M") else "route"
    return kind or "unknown"


def breakdown(violations, macros, pin_nets):
    """Counts by rule and layer, by shape pair and by position."""
    by_rule = collections.Counter()
    by_pair = collections.Counter()
    by_place = collections.Counter()
    by_macro = collections.Counter()
    for violation in violations:
        box = violation["box"]
        layer = violation["layer"]
        near = nearest_macro(box, macros)
        kinds = sorted(shape_kind(source, box, layer, macros, pin_nets, near) for source in violation["sources"])
        if len(kinds) == 1:
            kinds.append("itself")
        if not kinds:
            kinds = ["unnamed", "unnamed"]
        by_rule[(violation["rule"], layer)] += 1
        by_pair[(layer, " to ".join(kinds))] += 1
        if near:
            macro = macros[near]
            by_place[(macro["master"], position(box, macro))] += 1
            by_macro[near] += 1
        else:
            by_place[("no macro", f"farther than {MACRO_REACH:g} um from every macro")] += 1
    return by_rule, by_pair, by_place, by_macro


def print_table(title, counter, limit=None):
    print(f"  {title}:")
    for key, count in counter.most_common(limit):
        label = ", ".join(key) if isinstance(key, tuple) else key
        print(f"    {count:6d}  {label}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", required=True)
    parser.add_argument("--reports", required=True, help="report folder of the flow")
    parser.add_argument("--def", dest="def_file", required=True, help="final DEF of the layout")
    parser.add_argument("--tech-lef", required=True, help="technology LEF, for the layer directions")
    parser.add_argument("--lef-dir", required=True, help="folder of the macro LEFs, one MASTER.lef each")
    parser.add_argument("--drc-only", action="store_true",
                        help="print the DRC breakdown and the pin tracks only, for a layout that did not finish")
    args = parser.parse_args()

    # Read the reports
    print(f"pnr_check: reading the reports of layout {args.name}", flush=True)
    try:
        violations = read_drc(os.path.join(args.reports, "5_route_drc.rpt"))
        directions = read_layer_directions(args.tech_lef)
        macros, pin_nets = read_def(args.def_file, args.lef_dir, directions)
        if not args.drc_only:
            corners, figures = read_summary(os.path.join(args.reports, "pnr_summary.txt"))
    except ReportError as error:
        print(f"FAIL {args.name}: {error}")
        return 1

    # Print the pins on and off the tracks, and the DRC breakdown
    for name in sorted(macros):
        macro = macros[name]
        tracks = macro["tracks"]
        print(f"{args.name}: macro {name} ({macro['master']}) at "
              f"{macro['origin_um'][0]:.3f} {macro['origin_um'][1]:.3f} {macro['orient']}, "
              f"pins facing {placed_edge(macro['pin_edge'], macro['orient'])}: {tracks['off']} of {tracks['pins']} pins off their "
              f"layer's tracks, {tracks['crossed']} crossed by a track of the layer above")
    off_pins = sum(macro["tracks"]["off"] for macro in macros.values())
    print(f"{args.name}: {len(macros)} macros, {off_pins} macro pins off their tracks")
    by_rule, by_pair, by_place, by_macro = breakdown(violations, macros, pin_nets)
    print(f"{args.name}: {len(violations)} DRC violations")
    if violations:
        print_table("by rule and layer", by_rule)
        print_table("by layer and the two shapes", by_pair)
        print_table("by place", by_place)
        print_table("macros with the most", by_macro, 10)
    if args.drc_only:
        return 1

    # Print the figures
    drc = len(violations)
    for corner in CORNERS:
        values = corners[corner]
        print(f"{args.name} {corner}: setup WNS {values['setup_wns']:.2f} ps, "
              f"TNS {values['setup_tns']:.2f} ps, worst {values['setup_worst']:.2f} ps; "
              f"hold WNS {values['hold_wns']:.2f} ps, TNS {values['hold_tns']:.2f} ps, "
              f"worst {values['hold_worst']:.2f} ps")
    print(f"{args.name}: {figures['cells']} cells ({figures['macros']} macros), "
          f"area {figures['area']:.1f} um2, core {figures['core_area']:.1f} um2, "
          f"utilization {figures['utilization']:.1f}%")
    print(f"{args.name}: {figures['signal_nets']} signal nets, {figures['unrouted_nets']} unrouted, "
          f"{drc} DRC violations")

    # Judge
    failures = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            worst = corners[corner][f"{check}_worst"]
            total = corners[corner][f"{check}_tns"]
            if worst < 0 or total < 0:
                failures.append(f"{check} slack {worst:.2f} ps (TNS {total:.2f} ps) at {corner}")
    if figures["unrouted_nets"]:
        failures.append(f"{figures['unrouted_nets']} unrouted nets")
    if figures["signal_nets"] == 0:
        failures.append("no signal net in the layout")
    if drc:
        failures.append(f"{drc} DRC violations")
    if figures["macros"] != len(macros):
        failures.append(f"{figures['macros']} macros in the summary but {len(macros)} with a LEF in the layout")
    for failure in failures:
        print(f"FAIL {args.name}: {failure}")
    if not failures:
        print(f"PASS {args.name}: routed, DRC clean, no negative slack at {' and '.join(CORNERS)}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
