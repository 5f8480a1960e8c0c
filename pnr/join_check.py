#!/usr/bin/env python3
# =============================================================================
# join_check.py : ports of routed units against the top's glue
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^\s*module\s+(\\\S+|\w+)\s*\(", re.M)
PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", re.M)
NET_DECL = re.compile(r"^\s*(?:wire|input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", re.M)
CONSTANT = re.compile(r"^(\d+)'[bhdo][0-9a-fA-FxXzZ_]+$")
SELECT = re.compile(r"^(\\\S+\s|\w+)\s*\[(\d+)(?::(\d+))?\]$")


def module_text(text, name):
    for match in MODULE.finditer(text):
        if match[1] == name:
            end = text.find("endmodule", match.end())
            return text[match.start():end]
    return None


def ports_of(text):
    ports = {}
    for direction, high, low, name in PORT_DECL.findall(text):
        width = abs(int(high) - int(low)) + 1 if high else 1
        ports[name] = (direction, width)
    return ports


def split_top(expression):
    """Elements of a concatenation, or the expression itself."""
    expression = expression.strip()
    if not (expression.startswith("{") and expression.endswith("}")):
        return [expression]
    return [part.strip() for part in expression[1:-1].split(",") if part.strip()]


def width_of(element, nets):
    match = CONSTANT.match(element)
    if match:
        return int(match[1])
    match = SELECT.match(element)
    if match:
        if match[3] is None:
            return 1
        return abs(int(match[2]) - int(match[3])) + 1
    if element in nets:
        return nets[element]
    return None


def instances(text, module):
    """(instance, {port: expression}) of every instance of module."""
    found = []
    pattern = re.compile(r"^\s*" + re.escape(module) + r"\s+(\\\S+|\w+)\s*\(", re.M)
    for match in pattern.finditer(text):
        end = text.find(");", match.end())
        body = text[match.end():end]
        pins = {}
        for pin in re.finditer(r"\.(\w+)\s*\(((?:[^()]|\([^()]*\))*)\)", body):
            pins[pin[1]] = pin[2]
        found.append((match[1], pins))
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--glue", required=True, help="netlist of the top, holding the blocks as boxes")
    parser.add_argument("--top", default="primrose_pka")
    parser.add_argument("netlists", nargs="+", help="routed netlists, one module each")
    args = parser.parse_args()

    glue = Path(args.glue).read_text()
    top = module_text(glue, args.top)
    if top is None:
        print(f"FAIL join: module {args.top} not found in {args.glue}")
        return 1
    nets = {}
    for high, low, name in NET_DECL.findall(top):
        nets[name] = abs(int(high) - int(low)) + 1 if high else 1

    errors = []
    defined = {}
    for path in args.netlists:
        text = Path(path).read_text()
        names = MODULE.findall(text)
        if len(names) != 1:
            errors.append(f"{path}: {len(names)} modules, expected one")
            continue
        if names[0] in defined:
            errors.append(f"{names[0]} defined in {defined[names[0]][0]} and {path}")
            continue
        defined[names[0]] = (path, ports_of(text))

    # Every box of the glue and of a routed netlist has one routed netlist
    boxes = {}
    for name in defined:
        for instance, pins in instances(glue, name):
            boxes.setdefault(name, []).append(("glue", instance, pins, nets))
    for name, (path, _) in defined.items():
        text = Path(path).read_text()
        inner_nets = {}
        for high, low, net in NET_DECL.findall(text):
            inner_nets[net] = abs(int(high) - int(low)) + 1 if high else 1
        for other in defined:
            for instance, pins in instances(text, other):
                boxes.setdefault(other, []).append((name, instance, pins, inner_nets))

    for name, (path, ports) in sorted(defined.items()):
        uses = boxes.get(name, [])
        if not uses:
            errors.append(f"{name}: no instance in the glue or another routed netlist")
        for parent, instance, pins, parent_nets in uses:
            for pin in pins:
                if pin not in ports:
                    errors.append(f"{parent}/{instance}: pin {pin} is not a port of the routed {name}")
            for port, (direction, width) in sorted(ports.items()):
                if port not in pins or not pins[port].strip():
                    if direction == "input":
                        errors.append(f"{parent}/{instance}: input {port} not connected")
                    continue
                elements = split_top(pins[port])
                widths = [width_of(element, parent_nets) for element in elements]
                if None in widths:
                    unknown = elements[widths.index(None)]
                    errors.append(f"{parent}/{instance}.{port}: element not understood: {unknown}")
                    continue
                if sum(widths) != width:
                    errors.append(f"{parent}/{instance}.{port}: {sum(widths)} bits connected, "
                                  f"the routed {name} has {width}")
        print(f"{name}: {len(ports)} ports, {len(uses)} instance(s) "
              f"({', '.join(parent + '/' + instance for parent, instance, _, _ in uses)})")

    # The top holds routed blocks only, no cells of its own
    body = top[top.find(");") + 2:]
    for instance_module, instance in sorted(set(re.findall(r"^\s*(\\\S+|\w+)\s+(\\\S+|\w+)\s*\(", body, re.M))):
        if instance_module not in defined:
            errors.append(f"{args.top}/{instance}: {instance_module} has no routed netlist")

    for error in errors:
        print(f"  error: {error}")
    if errors:
        print(f"FAIL join: {len(errors)} errors")
        return 1
    print("PASS join")
    return 0


if __name__ == "__main__":
    sys.exit(main())
