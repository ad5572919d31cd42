#!/usr/bin/env python3
"""Splits the area of a flat synthesized netlist by cell type and by register array."""
import argparse
import gzip
import re
import sys
from collections import Counter, defaultdict


def read_liberty(paths):
    area = {}
    outputs = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as handle:
            text = handle.read()
        starts = [m for m in re.finditer(r"\n\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", text)]
        for index, match in enumerate(starts):
            end = starts[index + 1].start() if index + 1 < len(starts) else len(text)
            body = text[match.end():end]
            found = re.search(r"\barea\s*:\s*([\d.]+)", body)
            if not found:
                continue
            area[match.group(1)] = float(found.group(1))
            pins = re.findall(r"pin\s*\(\s*\"?(\w+)\"?\s*\)\s*\{[^{}]*?direction\s*:\s*\"?(\w+)", body)
            outputs[match.group(1)] = {pin for pin, way in pins if way == "output"}
    return area, outputs


def array_name(instance):
    match = re.match(r"\\?([A-Za-z_]\w*)", instance)
    return match.group(1) if match else instance


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("liberty", nargs="+")
    args = parser.parse_args()
    area, outputs = read_liberty(args.liberty)

    with open(args.netlist) as handle:
        text = handle.read()
    modules = re.findall(r"\bmodule\s+\S+\s*\(.*?\);(.*?)\bendmodule", text, re.S)
    if len(modules) != 1:
        sys.exit("area_by_construct: expected one flat module, found %d" % len(modules))
    body = modules[0]

    ports = set()
    for names in re.findall(r"\boutput\s+(?:\[[^\]]*\])?\s*([^;]+);", body):
        ports.update(name.strip() for name in names.split(","))
    alias = {}
    for left, right in re.findall(r"^\s*assign\s+(.*?)\s*=\s*(.*?)\s*;", body, re.M):
        alias[left.replace(" ", "")] = right.replace(" ", "")

    def root(net):
        while net in alias:
            net = alias[net]
        return net

    # cells and the nets on their pins
    cells = []
    for match in re.finditer(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", body, re.S | re.M):
        kind = match.group(1)
        if kind in ("input", "output", "wire", "assign"):
            continue
        if kind not in area:
            sys.exit("area_by_construct: cell %s is in none of the Liberty files" % kind)
        pins = {pin: root(net.replace(" ", "")) for pin, net in
                re.findall(r"\.(\w+)\s*\(\s*(.*?)\s*\)\s*(?:,|$)", match.group(3), re.S)}
        cells.append((kind, match.group(2), pins))

    driver = {}
    for index, (kind, _, pins) in enumerate(cells):
        for pin in outputs[kind]:
            if pin in pins:
                driver[pins[pin]] = index
    flop = [kind.startswith("DFF") for kind, _, _ in cells]
    fanin = [[driver[net] for pin, net in pins.items()
              if pin not in outputs[kind] and pin != "CLK" and net in driver]
             for kind, _, pins in cells]

    # register arrays in the fan-in of every logic cell
    sources = [None] * len(cells)
    for start in range(len(cells)):
        stack = [start]
        while stack:
            cell = stack[-1]
            if flop[cell] or sources[cell] is not None:
                stack.pop()
                continue
            pending = [d for d in fanin[cell] if not flop[d] and sources[d] is None]
            if pending:
                stack.extend(pending)
                continue
            found = set()
            for d in fanin[cell]:
                found |= {array_name(cells[d][1])} if flop[d] else sources[d]
            sources[cell] = frozenset(found)
            stack.pop()

    # register arrays and output ports in the fan-out of every logic cell
    sinks = defaultdict(set)
    cones = defaultdict(list)
    for index in range(len(cells)):
        if flop[index]:
            cones[array_name(cells[index][1])] += [d for d in fanin[index] if not flop[d]]
    for net, index in driver.items():
        if array_name(net) in ports:
            cones["output"].append(index)
    for left in alias:
        if array_name(left) in ports and root(left) in driver:
            cones["output"].append(driver[root(left)])
    for sink, starts in cones.items():
        stack = list(starts)
        while stack:
            cell = stack.pop()
            if flop[cell] or sink in sinks[cell]:
                continue
            sinks[cell].add(sink)
            stack.extend(d for d in fanin[cell] if not flop[d])

    by_kind = Counter()
    count_kind = Counter()
    by_part = Counter()
    count_part = Counter()
    for index, (kind, name, _) in enumerate(cells):
        if flop[index]:
            part = "storage " + array_name(name)
        elif "output" in sinks[index]:
            found = sorted(sources[index])
            part = "read from " + (found[0] if len(found) == 1 else "ports only" if not found else
                                   "several arrays")
        elif len(sinks[index]) == 1:
            part = "write " + next(iter(sinks[index]))
        else:
            part = "write shared " + "+".join(sorted(sinks[index]))
        by_kind[kind] += area[kind]
        count_kind[kind] += 1
        by_part[part] += area[kind]
        count_part[part] += 1

    total = sum(by_kind.values())
    print("%d cells, %.1f um2" % (len(cells), total))
    print("\n%-32s %9s %10s %7s" % ("cell type", "cells", "um2", "share"))
    for kind, value in by_kind.most_common():
        print("%-32s %9d %10.1f %6.1f%%" % (kind, count_kind[kind], value, 100 * value / total))
    print("\n%-32s %9s %10s %7s" % ("part", "cells", "um2", "share"))
    for part, value in by_part.most_common():
        print("%-32s %9d %10.1f %6.1f%%" % (part, count_part[part], value, 100 * value / total))


if __name__ == "__main__":
    main()
