#!/usr/bin/env python3
"""Sign-off figures of every laid-out unit.

pnr_report.py PNR_DIR SYNTH_DIR UNIT..

Fails on a missing report or section, a figure that does not parse, a negative slack, a
router DRC violation, an unrouted net, an equivalence result other than a proof, a top
that holds cells of its own, or a chain of port paths from a register in one unit to a
register in another that takes longer than the period.
"""

import json
import re
import sys
from pathlib import Path

import boxes

CORNERS = ("WC", "BC")
PORT_CORNER = "WC"
PORT_PATHS = ("input", "output", "through")
SHOWN_CHAINS = 5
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
    section = re.search(rf"^port slack {PORT_CORNER}\n(.*?)^end of port slack$", text, re.M | re.S)
    if not section:
        fail(unit, f"no port slack at corner {PORT_CORNER}")
    else:
        figures["ports"] = {kind: {} for kind in PORT_PATHS}
        for line in section.group(1).splitlines():
            fields = line.split()
            if len(fields) == 3 and fields[0] in ("input", "output"):
                figures["ports"][fields[0]][fields[1]] = number(unit, line, fields[2])
            elif len(fields) == 4 and fields[0] == "through":
                figures["ports"]["through"][(fields[1], fields[2])] = number(unit, line, fields[3])
            else:
                fail(unit, f"unparsed port slack line {line!r}")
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

    # time that each port path uses of the period at the slow corner: the budget left to it
    # less its slack
    times = {kind: {} for kind in PORT_PATHS}
    needed = ("period", "input delay", "output delay", "ports")
    if None not in (figures.get(key) for key in needed):
        spare = {"input": figures["period"] - figures["input delay"],
                 "output": figures["period"] - figures["output delay"],
                 "through": figures["period"] - figures["input delay"] - figures["output delay"]}
        for kind in PORT_PATHS:
            times[kind] = {port: spare[kind] - slack for port, slack in figures["ports"][kind].items()
                           if slack is not None}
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


def unit_pins(synth):
    """Every unit port bit on each net, as (net, instance, unit, port, direction), from the
    netlists of the top and of the L2 with their children as black boxes. The L2's own
    logic is the unit l2tlb, whose ports are those of the L2 and the box pins that
    syn/boxes.py opened into ports."""
    pins = []

    def read(netlist, scope, net_of):
        text = netlist.read_text()
        modules = sorted(set(re.findall(r"^  (gcr_\w+)\s", text, re.M)))
        for found in boxes.instances(text, modules):
            module, _, name, body = found.groups()
            kinds = boxes.directions(module)
            for pin, bits in boxes.connections(body):
                for index, bit in enumerate(bits):
                    port = pin if len(bits) == 1 else f"{pin}[{len(bits) - 1 - index}]"
                    pins.append((net_of(re.sub(r"\s", "", bit)), scope + name.strip().lstrip("\\"),
                                 module[4:], port, kinds[pin]))
        return text, modules

    read(synth / "unit-top" / "gcr_top.v", "", lambda bit: bit)
    outside = {port: net for net, instance, _, port, _ in pins if instance == "u_l2tlb"}
    for port in list(outside):
        outside.setdefault(re.sub(r"\[0\]$", "", port), outside[port])
    text, modules = read(synth / "unit-l2tlb" / "gcr_l2tlb.v", "u_l2tlb/",
                         lambda bit: f"u_l2tlb/{bit}" if boxes.NET.fullmatch(bit) else outside.get(bit, bit))
    for net, entry in boxes.plan(text, "gcr_l2tlb", modules).items():
        if entry["port"]:
            pins.append((f"u_l2tlb/{net}", "u_l2tlb", "l2tlb", entry["name"], "input" if entry["driven"] else "output"))
    return [pin for pin in pins if "'" not in pin[0]]


def crossings(synth):
    """Port path times at the slow corner, and every chain of them from a register in one
    unit through the input-to-output paths of any others to a register in another."""
    print(f"port path times at corner {PORT_CORNER}, ps (input to register, register to output, input to output):")
    for unit, (times, _) in port_times.items():
        print(f"  {unit:8s} " + "  ".join(
            f"{max(times[kind].values()):7.1f}" if times[kind] else "      -" for kind in PORT_PATHS))
    periods = {p for _, p in port_times.values() if p is not None}
    if len(periods) != 1:
        fail("crossing", "no single clock period over the units")
        return
    period = periods.pop()

    pins = unit_pins(synth)
    drivers, nets = {}, {}
    for net, instance, unit, port, kind in pins:
        if kind == "output":
            drivers.setdefault(net, []).append((instance, unit, port))
        nets[(instance, port)] = net
    named = {(unit, port) for _, _, unit, port, _ in pins}
    for unit in sorted({unit for unit, _ in named} - set(port_times)):
        fail(unit, "on the nets of the top or the L2 netlists but not laid out")
    for unit, (times, _) in port_times.items():
        ports = set(times["input"]) | set(times["output"]) | {port for pair in times["through"] for port in pair}
        missing = sorted(port for port in ports if (unit, port) not in named)
        if missing:
            fail(unit, f"{len(missing)} timed ports on no net of the top or L2 netlists, such as {missing[0]}")
    into = {}
    for unit, (times, _) in port_times.items():
        for (source, sink), time in times["through"].items():
            into.setdefault((unit, sink), []).append((source, time))

    # latest time after the edge at which each net can change, with the chain that sets it,
    # over chains from a register in any unit or in one unit alone
    latest = {}

    def arrival(net, first, open_nets=()):
        if (net, first) in latest:
            return latest[(net, first)]
        if net in open_nets:
            fail("crossing", f"loop of input-to-output paths through net {net}")
            return None
        best = None
        for instance, unit, port in drivers.get(net, ()):
            times = port_times.get(unit, ({}, None))[0]
            if port in times.get("output", {}) and first in (None, unit):
                found = (times["output"][port], [f"{instance} ({unit}) register to {port} {times['output'][port]:.1f}"])
                best = max(best, found) if best else found
            for source, time in into.get((unit, port), ()):
                before = arrival(nets.get((instance, source)), first, open_nets + (net,))
                if before:
                    found = (before[0] + time, before[1] + [f"{instance} ({unit}) {source} to {port} {time:.1f}"])
                    best = max(best, found) if best else found
        latest[(net, first)] = best
        return best

    def longest(first):
        chains = []
        for net, instance, unit, port, kind in pins:
            time = port_times.get(unit, ({}, None))[0].get("input", {}).get(port)
            if kind == "input" and time is not None and arrival(net, first):
                total, steps = arrival(net, first)
                chains.append((total + time, steps + [f"{instance} ({unit}) {port} to register {time:.1f}"]))
        return sorted(chains, reverse=True)

    chains = longest(None)
    print(f"longest chain of port paths between units into each of {len(chains)} unit inputs at corner "
          f"{PORT_CORNER}, no wire and no clock skew between units counted, worst first:")
    for total, steps in chains[:SHOWN_CHAINS]:
        print(f"  {total:.1f} of {period:.1f} ps: " + ", ".join(steps))
    print("longest chain from a register of each unit:")
    for unit in port_times:
        for total, steps in longest(unit)[:1]:
            print(f"  {unit}: {total:.1f} of {period:.1f} ps: " + ", ".join(steps))
    over = [total for total, _ in chains if total > period]
    if over:
        fail("crossing", f"{len(over)} chains over the {period:.1f} ps period, the worst {over[0]:.1f} ps")
    if not chains:
        fail("crossing", "no chain of port paths found")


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
