#!/usr/bin/env python3
"""Clock and reset trees of a flat ASAP7 netlist."""

import argparse
import collections
import re
import sys

CLOCK_PINS = ("CLK", "clk")
ASYNC_PINS = ("RESETN", "SETN")
OUTPUT_PINS = ("Y", "Q", "QN", "CON", "SN", "H", "L")

INSTANCE = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_]\w*)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\(\s*([^()]*?)\s*\)")
ASSIGN = re.compile(r"^\s*assign\s+(\\\S+|[\w\[\]]+)\s*=\s*(\\\S+|[\w\[\]']+)\s*;", re.M)
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "endmodule"}


def read_netlist(path):
    text = open(path).read()
    cells = []
    drivers = {}
    for match in INSTANCE.finditer(text):
        kind, name, body = match.groups()
        if kind in KEYWORDS:
            continue
        pins = dict(PIN.findall(body))
        cells.append((kind, name, pins))
        for pin in OUTPUT_PINS:
            if pin in pins:
                drivers[pins[pin]] = (kind, name, pins)
    aliases = {left.strip(): right.strip() for left, right in ASSIGN.findall(text)}
    return cells, drivers, aliases


def trace(net, drivers, aliases):
    """Follows a net back through assigns, buffers and inverters; returns the source and the
    inversions."""
    inversions = 0
    for _ in range(10000):
        if net in aliases:
            net = aliases[net]
            continue
        cell = drivers.get(net)
        if cell is None:
            return net, inversions
        kind, _, pins = cell
        if kind.startswith(("BUF", "HB")) and "A" in pins:
            net = pins["A"]
        elif kind.startswith(("INV", "CKINV")) and "A" in pins:
            net = pins["A"]
            inversions += 1
        else:
            return cell, inversions
    return net, inversions


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--reset", default="rst_n")
    args = parser.parse_args()

    cells, drivers, aliases = read_netlist(args.netlist)
    faults = []
    counts = collections.Counter()

    # Clock pins. The clock tree may build a stage from a pair of inverters, so an even number
    # of inversions is a buffer.
    for kind, name, pins in cells:
        for pin in CLOCK_PINS:
            if pin in pins:
                source, inversions = trace(pins[pin], drivers, aliases)
                if source == args.clock and inversions % 2 == 0:
                    counts["clock"] += 1
                else:
                    faults.append(f"{name} ({kind}) {pin}: not from {args.clock} through buffers")

    # Synchronizer registers, cleared straight from the reset input. A set or reset pin may come
    # from these, from rst_n or from a tie cell only, so that no logic can pulse it.
    synchronizers = set()
    for kind, name, pins in cells:
        for pin in ASYNC_PINS:
            if pin in pins:
                source, inversions = trace(pins[pin], drivers, aliases)
                if source == args.reset and inversions == 0:
                    synchronizers.add(name)

    # Asynchronous set and reset pins
    for kind, name, pins in cells:
        for pin in ASYNC_PINS:
            if pin not in pins:
                continue
            source, inversions = trace(pins[pin], drivers, aliases)
            if isinstance(source, tuple):
                source_kind, source_name, _ = source
                if source_kind.startswith("TIEHI") and inversions % 2 == 0:
                    counts["tied off"] += 1
                    continue
                if source_name in synchronizers:
                    counts["from the synchronizer"] += 1
                    continue
                faults.append(f"{name} ({kind}) {pin}: driven by {source_name} ({source_kind})")
            elif source == args.reset and inversions == 0:
                counts["from the reset input"] += 1
            elif source == "1'b1" and inversions == 0:
                counts["tied off"] += 1
            else:
                faults.append(f"{name} ({kind}) {pin}: driven by {source}")

    if not cells or counts["clock"] == 0 or not synchronizers:
        faults.append("no clocked cell or no synchronizer found; is this a flat ASAP7 netlist?")

    print(f"{len(cells)} cells, {counts['clock']} clock pins, {len(synchronizers)} synchronizer registers")
    for label in ("from the reset input", "from the synchronizer", "tied off"):
        print(f"async pins {label}: {counts[label]}")
    for fault in faults[:50]:
        print(f"FAULT {fault}")
    if faults:
        print(f"{len(faults)} faults")
        return 1
    print("clock and reset trees: clean")
    return 0


if __name__ == "__main__":
    sys.exit(main())
