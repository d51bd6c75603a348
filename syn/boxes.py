#!/usr/bin/env python3
"""Open the black boxes of a unit's netlist into ports, or close them again.

boxes.py open TOP NETLIST OUT BOX..          box pins on the unit's own nets become ports
boxes.py close TOP NETLIST ROUTED OUT BOX..  those ports of the routed netlist become the
                                             boxes' nets again, with the boxes placed back
"""

import re
import sys
from pathlib import Path

RTL_DIR = Path(__file__).resolve().parent.parent / "rtl"
NET = re.compile(r"(?<![\w\\$])(_\d+_)(?!\w)")


def directions(module):
    text = (RTL_DIR / f"{module}.v").read_text()
    found = {}
    for kind, name in re.findall(r"^\s*(input|output)\s+wire\b[^;,]*?(\w+)\s*,?\s*(?://.*)?$", text, re.M):
        found[name] = kind
    if not found:
        sys.exit(f"boxes.py: no ports found for {module}")
    return found


def header(text, top):
    match = re.search(r"^module\s+" + re.escape(top) + r"\s*\((.*?)\);", text, re.M | re.S)
    if not match:
        sys.exit(f"boxes.py: no module {top}")
    return match


def instances(text, boxes):
    pattern = re.compile(
        r"^  (" + "|".join(map(re.escape, boxes)) + r")\s*(#\(.*?\))?\s*(\\\S+ |\w+)\s*\((.*?)\n  \);\n",
        re.M | re.S)
    return list(pattern.finditer(text))


def connections(body):
    for pin, expr in re.findall(r"\.(\w+)\((.*?)\)(?=,\n|\n|$)", body, re.S):
        expr = expr.strip()
        bits = [b.strip() for b in expr.strip("{} ").split(",")] if expr.startswith("{") else [expr]
        yield pin, bits


def plan(text, top, boxes):
    """Ports for the unit's nets that meet a box pin: input if a box drives the net."""
    ports = {}
    for found in instances(text, boxes):
        module, _, name, body = found.groups()
        kinds = directions(module)
        label = re.sub(r"\W+", "_", name.strip().lstrip("\\")).strip("_")
        for pin, bits in connections(body):
            if pin not in kinds:
                sys.exit(f"boxes.py: {module} has no port {pin}")
            for index, bit in enumerate(bits):
                if not NET.fullmatch(bit):
                    continue
                width = len(bits)
                port = f"{label}__{pin}" + (f"_{width - 1 - index}" if width > 1 else "")
                entry = ports.setdefault(bit, {"name": port, "driven": False})
                if kinds[pin] == "output":
                    if entry["driven"]:
                        sys.exit(f"boxes.py: {bit} has two box drivers")
                    entry.update(name=port, driven=True)

    # a net that joins boxes alone stays a wire of the parent, not a port of the unit
    rest = text
    for found in reversed(instances(text, boxes)):
        rest = rest[:found.start()] + rest[found.end():]
    used = set(NET.findall(re.sub(r"^  wire _\d+_;\n", "", rest, flags=re.M)))
    for net, entry in ports.items():
        entry["port"] = net in used
    return ports


def open_boxes(top, netlist, out, boxes):
    text = Path(netlist).read_text()
    ports = plan(text, top, boxes)
    for found in reversed(instances(text, boxes)):
        text = text[:found.start()] + text[found.end():]
    for net in ports:
        text = re.sub(r"^  wire " + re.escape(net) + r";\n", "", text, flags=re.M)
    ports = {net: entry for net, entry in ports.items() if entry["port"]}
    rename = {net: entry["name"] for net, entry in ports.items()}
    text = NET.sub(lambda m: rename.get(m.group(1), m.group(1)), text)
    match = header(text, top)
    names = ", ".join(entry["name"] for entry in ports.values())
    declarations = "".join(
        f"  {'input' if entry['driven'] else 'output'} {entry['name']};\n" for entry in ports.values())
    end = text.index("\n", match.end()) + 1
    text = (text[:match.start(1)] + match.group(1) + (", " + names if names else "") + text[match.end(1):end]
            + declarations + text[end:])
    Path(out).write_text(text)


def close_boxes(top, netlist, routed, out, boxes):
    original = Path(netlist).read_text()
    ports = plan(original, top, boxes)
    rename = {net: entry["name"] for net, entry in ports.items()}
    names = {entry["name"] for entry in ports.values() if entry["port"]}
    wires = "".join(f"  wire {entry['name']};\n" for entry in ports.values() if not entry["port"])
    # the boxes go back without their parameters, which the reference's boxes lack too
    placed = wires + "".join(
        NET.sub(lambda m: rename.get(m.group(1), m.group(1)),
                f"  {found.group(1)} {found.group(3)}({found.group(4)}\n  );\n")
        for found in instances(original, boxes))

    text = Path(routed).read_text()
    match = header(text, top)
    kept = [p.strip() for p in match.group(1).split(",") if p.strip().lstrip("\\").split()[0] not in names]
    missing = names - {p.strip().lstrip("\\").split()[0] for p in match.group(1).split(",") if p.strip()}
    if missing:
        sys.exit(f"boxes.py: the routed netlist lacks {len(missing)} box ports, such as {sorted(missing)[0]}")
    text = text[:match.start(1)] + ",\n    ".join(kept) + text[match.end(1):]
    count = 0
    for name in names:
        text, done = re.subn(r"^(\s*)(input|output)(\s+)\\?" + re.escape(name) + r"\s*;",
                             r"\1wire\3" + name + ";", text, count=1, flags=re.M)
        count += done
    if count != len(names):
        sys.exit(f"boxes.py: {len(names) - count} box ports have no declaration in the routed netlist")
    end = text.rindex("endmodule")
    Path(out).write_text(text[:end] + placed + text[end:])


def main():
    if len(sys.argv) >= 6 and sys.argv[1] == "open":
        open_boxes(sys.argv[2], sys.argv[3], sys.argv[4], sys.argv[5:])
    elif len(sys.argv) >= 7 and sys.argv[1] == "close":
        close_boxes(sys.argv[2], sys.argv[3], sys.argv[4], sys.argv[5], sys.argv[6:])
    else:
        sys.exit(__doc__)


if __name__ == "__main__":
    main()
