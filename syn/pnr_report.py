#!/usr/bin/env python3
"""Sign-off figures of every laid-out unit.

pnr_report.py PNR_DIR SYNTH_DIR UNIT..

Fails on a missing report or section, a figure that does not parse, a negative slack, a
router DRC violation, an unrouted net, an equivalence result other than a proof, or a
top that holds cells of its own.
"""

import json
import re
import sys
from pathlib import Path

import boxes

CORNERS = ("WC", "BC")
PORT_CORNER = "WC"
PORT_PATHS = ("input_register", "register_output", "input_output")
problems = []
port_times = {}


def fail(unit, text):
    problems.append(f"{unit}: {text}")


def read(unit, path):
    if not path.is_file():
        fail(unit, f"missing {path}")
        return None
    return path.read_text()


def number(unit, what, text):
    try:
        return float(text)
    except (TypeError, ValueError):
        fail(unit, f"{what} does not parse: {text!r}")
        return None


def metric(unit, metrics, key):
    if metrics is None:
        return None
    if key not in metrics:
        fail(unit, f"metric {key} missing")
        return None
    return number(unit, key, metrics[key])


def signoff(unit, text):
    figures = {}
    if text is None:
        return figures
    for corner in CORNERS:
        for check in ("setup", "hold"):
            match = re.search(rf"^corner {corner} {check}\n(?:.*\n)*?worst slack (\S+)", text, re.M)
            if not match:
                fail(unit, f"no {check} slack at corner {corner}")
                continue
            figures[(corner, check)] = number(unit, f"{check} slack at {corner}", match.group(1))
    period = re.search(r"^clock period (\S+)$", text, re.M)
    budget = re.search(r"^budget input (\S+) output (\S+)$", text, re.M)
    if not period or not budget:
        fail(unit, "no clock period or port budget in the sign-off report")
    else:
        figures["period"] = number(unit, "clock period", period.group(1))
        figures["input delay"] = number(unit, "input delay", budget.group(1))
        figures["output delay"] = number(unit, "output delay", budget.group(2))
    for kind in PORT_PATHS:
        match = re.search(rf"^ports {PORT_CORNER} {kind}\n(?:Group +Slack\n-+\n\S+ +(\S+)|(No paths found\.))",
                          text, re.M)
        if not match:
            fail(unit, f"no {kind} paths at corner {PORT_CORNER}")
        elif match.group(1) is not None:
            figures[kind] = number(unit, f"{kind} slack", match.group(1))
    for key in ("nets", "routed nets"):
        match = re.search(rf"^{key} (\S+)$", text, re.M)
        if not match:
            fail(unit, f"no line '{key}' in the sign-off report")
            continue
        figures[key] = number(unit, key, match.group(1))
    return figures


def unit_row(base, unit):
    folder = base / unit
    logs = folder / "logs" / "asap7" / f"gcr_{unit}" / "base"
    finish = read(unit, logs / "6_report.json")
    route = read(unit, logs / "5_2_route.json")
    finish = json.loads(finish) if finish else None
    route = json.loads(route) if route else None
    cells = metric(unit, finish, "finish__design__instance__count__stdcell")
    macros = metric(unit, finish, "finish__design__instance__count__macros")
    area = metric(unit, finish, "finish__design__instance__area")
    drc = metric(unit, route, "detailedroute__route__drc_errors")
    figures = signoff(unit, read(unit, folder / "reports" / "asap7" / f"gcr_{unit}" / "base" / "6_signoff.rpt"))
    equivalence = read(unit, folder / "equiv.result")
    equivalence = equivalence.strip() if equivalence else "missing"

    for (corner, check), slack in ((k, v) for k, v in figures.items() if isinstance(k, tuple)):
        if slack is not None and slack < 0:
            fail(unit, f"{check} slack {slack:+.1f} ps at corner {corner}")
    if drc is not None and drc > 0:
        fail(unit, f"{drc:.0f} router DRC violations")
    nets, routed = figures.get("nets"), figures.get("routed nets")
    if nets is not None and routed is not None and routed < nets:
        fail(unit, f"{nets - routed:.0f} of {nets:.0f} nets unrouted")
    if equivalence != "proved":
        fail(unit, f"equivalence {equivalence}")

    def show(value, form):
        return "-" if value is None else format(value, form)

    # time that each kind of port path uses of the period at the slow corner: the budget
    # left to it less its slack
    times = {}
    if None not in (figures.get("period"), figures.get("input delay"), figures.get("output delay")):
        spare = {"input_register": figures["period"] - figures["input delay"],
                 "register_output": figures["period"] - figures["output delay"],
                 "input_output": figures["period"] - figures["input delay"] - figures["output delay"]}
        for kind in PORT_PATHS:
            if figures.get(kind) is not None:
                times[kind] = spare[kind] - figures[kind]
    port_times[unit] = (times, figures.get("period"))

    slacks = [show(figures.get((corner, check)), "+.1f") for corner in CORNERS for check in ("setup", "hold")]
    return [unit, show(cells, ".0f"), show(macros, ".0f"), show(area, ".1f"), *slacks, show(drc, ".0f"),
            f"{show(routed, '.0f')}/{show(nets, '.0f')}", equivalence]


def top_row(path):
    text = read("top", path)
    if text is None:
        return
    figures = {}
    for key in ("area", "registers"):
        match = re.search(rf"^{key} (\S+)$", text, re.M)
        figures[key] = number("top", key, match.group(1) if match else None)
    if figures["area"] is not None and figures["area"] > 0:
        fail("top", f"cells of its own, area {figures['area']}")
    if figures["registers"] is not None and figures["registers"] > 0:
        fail("top", f"{figures['registers']:.0f} registers of its own")
    print(f"top with every child a black box: area {figures['area']}, registers {figures['registers']}")


def joined(synth):
    """Pairs of units (driver, reader) that share a net, from the netlists of the top and
    of the L2 with their children as black boxes. A pair through the L2's ports counts
    for the L2's own logic and every child of it."""
    def pairs(netlist, top):
        text = netlist.read_text()
        modules = sorted(set(re.findall(r"^  (gcr_\w+)\s", text, re.M)))
        drivers, readers = {}, {}
        for found in boxes.instances(text, modules):
            module, _, _, body = found.groups()
            kinds = boxes.directions(module)
            for pin, bits in boxes.connections(body):
                for bit in bits:
                    side = drivers if kinds[pin] == "output" else readers
                    side.setdefault(re.sub(r"\s", "", bit), set()).add(module[4:])
        return {(a, b) for net, units in drivers.items() for a in units for b in readers.get(net, ())}

    inner = pairs(synth / "unit-l2tlb" / "gcr_l2tlb.v", "gcr_l2tlb")
    l2 = {"l2tlb"} | {unit for pair in inner for unit in pair}
    found = set(inner) | {(a, "l2tlb") for a in l2 - {"l2tlb"}} | {("l2tlb", b) for b in l2 - {"l2tlb"}}
    for a, b in pairs(synth / "unit-top" / "gcr_top.v", "gcr_top"):
        found |= {(x, y) for x in (l2 if a == "l2tlb" else {a}) for y in (l2 if b == "l2tlb" else {b})}
    return found


def crossings(synth):
    """Port path times at the slow corner, and the worst pairing of one unit's output
    time with the input time of a unit that it drives."""
    print(f"port path times at corner {PORT_CORNER}, ps (input to register, register to output, input to output):")
    for unit, (times, _) in port_times.items():
        print(f"  {unit:8s} " + "  ".join(
            f"{times[kind]:7.1f}" if kind in times else "      -" for kind in PORT_PATHS))
    periods = {p for _, p in port_times.values() if p is not None}
    if len(periods) != 1:
        return
    period = periods.pop()
    sums = []
    for a, b in sorted(joined(synth)):
        out_time = port_times.get(a, ({}, None))[0].get("register_output")
        in_time = port_times.get(b, ({}, None))[0].get("input_register")
        if out_time is not None and in_time is not None:
            sums.append((out_time + in_time, a, b, out_time, in_time))
    for total, a, b, out_time, in_time in sorted(sums, reverse=True)[:3]:
        print(f"pairing {a} output {out_time:.1f} + {b} input {in_time:.1f} = {total:.1f} of {period:.1f}")


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__)
    base, units = Path(sys.argv[1]), sys.argv[3:]
    head = ["unit", "cells", "macros", "area um2"] + [f"{check} {corner} ps" for corner in CORNERS
                                            for check in ("setup", "hold")] + ["DRC", "routed", "equivalence"]
    rows = [head] + [unit_row(base, unit) for unit in units]
    widths = [max(len(row[i]) for row in rows) for i in range(len(head))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    synth = Path(sys.argv[2])
    top_row(synth / "unit-top" / "report.txt")
    crossings(synth)
    for problem in problems:
        print(f"FAIL {problem}")
    print("layout sign-off " + ("failed" if problems else "passed"))
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
