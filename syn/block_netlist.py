#!/usr/bin/env python3
"""Fit the boxed units of the block's top netlist to the units' own netlists,
without parameters. A pin that is no port of the same width, or a port left
unconnected, fails the run."""

import argparse
import re
import sys
from pathlib import Path

NAME = r"(?:\\\S+ |[A-Za-z_][\w$]*)"
DECLARATION = re.compile(rf"^\s*(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s*)?({NAME})\s*;")
MODULE = re.compile(rf"^\s*module\s+({NAME})")
PREFIX = "rb_"
INSTANCE = re.compile(rf"^(\s*)({NAME})\s+(#\((?:[^()]|\([^()]*\))*\)\s*)?({NAME})\s*\(\s*$")
PIN = re.compile(rf"^\s*\.({NAME})\s*\((.*)\)\s*,?\s*$")


class Mismatch(Exception):
    pass


def plain(name):
    return name[1:-1] if name.startswith("\\") else name


def unit_ports(path):
    """Module name and port widths of a unit netlist, read up to its first wire."""
    module = None
    ports = {}
    with open(path) as netlist:
        for line in netlist:
            if module is None:
                found = MODULE.match(line)
                if found:
                    module = plain(found.group(1))
                continue
            found = DECLARATION.match(line)
            if not found:
                continue
            kind, high, low, name = found.groups()
            if kind == "wire":
                break
            ports[plain(name)] = abs(int(high) - int(low)) + 1 if high else 1
    if module is None or not ports:
        raise Mismatch(f"{path}: no module with ports")
    return module, ports


def connection_width(text, widths):
    text = text.strip()
    if text.startswith("{"):
        return len([bit for bit in text.strip("{} ").split(",") if bit.strip()])
    return widths.get(plain(text + " " if text.startswith("\\") else text), 1)


def fit(lines, units):
    """Lines of the top netlist with the unit instances fitted, and the instances found."""
    widths = {}
    for line in lines:
        found = DECLARATION.match(line)
        if found and found.group(2):
            widths[plain(found.group(4))] = abs(int(found.group(2)) - int(found.group(3))) + 1

    output = []
    instances = []
    index = 0
    while index < len(lines):
        line = lines[index]
        found = INSTANCE.match(line)
        if found and found.group(2).startswith(PREFIX) and plain(found.group(2)) not in units:
            raise Mismatch(f"no netlist given for {plain(found.group(2))}")
        if not found or plain(found.group(2)) not in units:
            output.append(line)
            index += 1
            continue
        indent, module, _, instance = found.groups()
        module, instance = plain(module), plain(instance)
        output.append(f"{indent}{module} {found.group(4)} (\n")
        ports = units[module]
        seen = set()
        index += 1
        while not lines[index].strip().startswith(");"):
            pin = PIN.match(lines[index])
            if not pin:
                raise Mismatch(f"{instance}: line not understood: {lines[index].strip()[:80]}")
            name = plain(pin.group(1))
            if name not in ports:
                raise Mismatch(f"{instance}: pin {name} is no port of {module}")
            width = connection_width(pin.group(2), widths)
            if width != ports[name]:
                raise Mismatch(f"{instance}: pin {name} has {width} bits, {module} has {ports[name]}")
            seen.add(name)
            output.append(lines[index])
            index += 1
        missing = sorted(set(ports) - seen)
        if missing:
            raise Mismatch(f"{instance}: ports of {module} not connected: {', '.join(missing[:8])}")
        instances.append((instance, module))
        output.append(lines[index])
        index += 1
    return output, instances


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("top", type=Path, help="top netlist with the units as boxes")
    parser.add_argument("output", type=Path)
    parser.add_argument("units", nargs="+", type=Path, help="netlist of each unit")
    arguments = parser.parse_args()

    try:
        units = dict(unit_ports(path) for path in arguments.units)
        lines = arguments.top.read_text().splitlines(keepends=True)
        output, instances = fit(lines, units)
        unused = sorted(set(units) - {module for _, module in instances})
        if unused:
            raise Mismatch(f"no instance of {', '.join(unused)} in {arguments.top}")
    except (Mismatch, OSError) as problem:
        print(f"block netlist: {problem}")
        return 1

    arguments.output.write_text("".join(output))
    for instance, module in instances:
        print(f"block netlist: {instance} ({module}) matches its netlist")
    return 0


if __name__ == "__main__":
    sys.exit(main())
