#!/usr/bin/env python3
# =============================================================================
# glue_ports.py : top-level glue without its units, for layout
# =============================================================================

"""Cut the units out of the synthesized top-level glue.

Every unit instance of the glue netlist is removed, and every net that joins
a removed pin to the glue's own cells becomes a port of the glue: an input
where a unit drives it, an output where the glue drives a unit. Nets that only
join units to each other or to the top's ports are no part of the glue and are
left out, as are the top's ports that no glue cell uses. A second netlist
joins the cut glue and the unit instances again as the top, for the proof of
the routed glue against the RTL.
"""

import argparse
import re
import sys
from pathlib import Path

TOKEN = re.compile(r"\\\S+|[A-Za-z_][\w$]*|\d+'[bBhHdDoO][0-9a-fA-FxXzZ_]+|\d+|[()\[\]{}:;,.#=]")
LEF_MACRO = re.compile(r"^MACRO\s+(\S+)")
LEF_PIN = re.compile(r"^\s*PIN\s+(\S+)")
LEF_DIRECTION = re.compile(r"^\s*DIRECTION\s+(INPUT|OUTPUT|INOUT)\b")


class NetlistError(Exception):
    pass


# =============================================================================
# Parsing
# =============================================================================

def pin_directions(lef_paths):
    """{cell: {pin: direction}} from the LEF macros."""
    cells = {}
    for path in lef_paths:
        macro = pin = None
        for line in Path(path).read_text().splitlines():
            found = LEF_MACRO.match(line)
            if found:
                macro, pin = found[1], None
                cells[macro] = {}
                continue
            found = LEF_PIN.match(line)
            if found and macro:
                pin = found[1]
                continue
            found = LEF_DIRECTION.match(line)
            if found and macro and pin:
                cells[macro][pin] = found[1].lower()
    return cells


def tokens(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    position = 0
    found = []
    for match in TOKEN.finditer(text):
        gap = text[position:match.start()]
        if gap.strip():
            raise NetlistError(f"text not understood: {gap.strip()[:60]}")
        found.append(match[0])
        position = match.end()
    if text[position:].strip():
        raise NetlistError(f"text not understood: {text[position:].strip()[:60]}")
    return found


class Module:
    def __init__(self, name):
        self.name = name
        self.order = []
        self.ports = {}
        self.wires = {}
        self.instances = []


class Reader:
    def __init__(self, items):
        self.items = items
        self.index = 0

    def peek(self):
        return self.items[self.index] if self.index < len(self.items) else None

    def take(self, expected=None):
        item = self.peek()
        if item is None:
            raise NetlistError("netlist ends early")
        if expected is not None and item != expected:
            raise NetlistError(f"expected {expected!r}, found {item!r}")
        self.index += 1
        return item

    def range(self):
        if self.peek() != "[":
            return None
        self.take("[")
        high = int(self.take())
        self.take(":")
        low = int(self.take())
        self.take("]")
        return (high, low)

    def element(self):
        """One bit, a part or a constant of a connection."""
        item = self.take()
        if re.match(r"\d+'", item):
            return ("constant", item)
        if self.peek() != "[":
            return ("net", item)
        self.take("[")
        high = int(self.take())
        if self.peek() == ":":
            self.take(":")
            low = int(self.take())
            self.take("]")
            return ("part", item, high, low)
        self.take("]")
        return ("bit", item, high)

    def expression(self):
        if self.peek() != "{":
            return [self.element()]
        self.take("{")
        parts = [self.element()]
        while self.peek() == ",":
            self.take(",")
            parts.append(self.element())
        self.take("}")
        return parts


def parse_module(text, top):
    reader = Reader(tokens(text))
    while reader.peek() is not None:
        if reader.take() != "module":
            continue
        name = reader.take()
        if name != top:
            continue
        module = Module(name)
        reader.take("(")
        while reader.peek() != ")":
            item = reader.take()
            if item != ",":
                module.order.append(item)
        reader.take(")")
        reader.take(";")
        while True:
            word = reader.take()
            if word == "endmodule":
                return module
            if word in ("input", "output", "inout", "wire"):
                if reader.peek() == "wire":
                    reader.take()
                bits = reader.range()
                names = [reader.take()]
                while reader.peek() == ",":
                    reader.take(",")
                    names.append(reader.take())
                reader.take(";")
                for net in names:
                    if word == "wire":
                        module.wires[net] = bits
                    else:
                        module.ports[net] = (word, bits)
                continue
            if word == "assign":
                raise NetlistError("assign statements are not handled")
            cell = word
            if reader.peek() == "#":
                raise NetlistError(f"parameters on instance of {cell} are not handled")
            instance = reader.take()
            reader.take("(")
            pins = []
            while reader.peek() != ")":
                reader.take(".")
                pin = reader.take()
                reader.take("(")
                expression = reader.expression() if reader.peek() != ")" else []
                reader.take(")")
                pins.append((pin, expression))
                if reader.peek() == ",":
                    reader.take(",")
            reader.take(")")
            reader.take(";")
            module.instances.append((cell, instance, pins))
    raise NetlistError(f"module {top} not found")


# =============================================================================
# Bits and names
# =============================================================================

def constant_bits(text):
    """1'b0, 1'b1 or 1'bx for every bit of a constant, most significant first."""
    width, value = text.split("'")
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[value[0].lower()]
    digits = value[1:].replace("_", "")
    if re.search(r"[xXzZ]", digits):
        return ["1'bx"] * int(width)
    number = int(digits, base)
    return [f"1'b{(number >> index) & 1}" for index in range(int(width) - 1, -1, -1)]


def expand(module, expression):
    """Bits of a connection, most significant first: (net, index) for a net,
    with index None for a scalar, or the text of a constant bit."""
    bits = []
    for element in expression:
        if element[0] == "constant":
            bits.extend(constant_bits(element[1]))
            continue
        net = element[1]
        if net in module.ports:
            declared = module.ports[net][1]
        elif net in module.wires:
            declared = module.wires[net]
        else:
            raise NetlistError(f"net {net} is not declared")
        if element[0] == "bit":
            bits.append((net, element[2]))
            continue
        if element[0] == "part":
            high, low = element[2], element[3]
        elif declared is None:
            bits.append((net, None))
            continue
        else:
            high, low = declared
        step = -1 if high >= low else 1
        bits.extend((net, index) for index in range(high, low + step, step))
    return bits


def plain(name):
    """A simple identifier from an instance and pin name."""
    return re.sub(r"\W", "_", name.lstrip("\\")).strip("_")


def declare(name):
    return name + " " if name.startswith("\\") else name


def bit_text(bit, renamed):
    if isinstance(bit, str):
        return bit
    if bit in renamed:
        return renamed[bit]
    net, index = bit
    return declare(net) if index is None else f"{declare(net)}[{index}]"


def bits_text(bits, renamed):
    parts = [bit_text(bit, renamed) for bit in bits]
    return parts[0] if len(parts) == 1 else "{ " + ", ".join(parts) + " }"


def port_bits(module, net):
    return expand(module, [("net", net)])


# =============================================================================
# Cut
# =============================================================================

def cut(module, boxes, directions):
    """The glue's ports and the renamed nets. Every bit that a unit pin and a
    glue cell share becomes a port named after the unit pin."""
    drivers = set()
    readers = set()
    box_pins = []
    for cell, instance, pins in module.instances:
        for pin, expression in pins:
            bits = [bit for bit in expand(module, expression)]
            if cell in boxes:
                box_pins.append((instance, pin, bits))
                continue
            if cell not in directions or pin not in directions[cell]:
                raise NetlistError(f"pin {pin} of cell {cell} has no direction in the LEF")
            role = directions[cell][pin]
            if role == "inout":
                raise NetlistError(f"inout pin {pin} of cell {cell} is not handled")
            for bit in bits:
                if not isinstance(bit, str):
                    (drivers if role == "output" else readers).add(bit)
    if not box_pins:
        raise NetlistError("no unit instance found")

    top_inputs = set()
    top_outputs = set()
    for net, (direction, _) in module.ports.items():
        if direction == "inout":
            raise NetlistError(f"inout port {net} is not handled")
        (top_inputs if direction == "input" else top_outputs).update(port_bits(module, net))

    # Unit pins by the port names of the RTL, which end in _i or _ni for an
    # input and _o or _no for an output. The checks below catch a pin whose
    # name is wrong for its net.
    driven_by_box = {}
    read_by_box = {}
    for instance, pin, bits in box_pins:
        if re.search(r"_n?o$", pin):
            role = "output"
        elif re.search(r"_n?i$", pin):
            role = "input"
        else:
            raise NetlistError(f"pin {instance}.{pin} is named neither as an input nor as an output")
        for index, bit in enumerate(bits):
            if isinstance(bit, str):
                if role == "output":
                    raise NetlistError(f"output {instance}.{pin} is tied to a constant")
                continue
            name = plain(f"{instance}_{pin}") + ("" if len(bits) == 1 else f"_{len(bits) - 1 - index}")
            if role == "input":
                read_by_box.setdefault(bit, name)
            elif bit in driven_by_box:
                raise NetlistError(f"net {bit_text(bit, {})} driven by two unit pins")
            else:
                driven_by_box[bit] = name
    for bit in read_by_box:
        if bit not in drivers and bit not in top_inputs and bit not in driven_by_box:
            raise NetlistError(f"net {bit_text(bit, {})} read by a unit has no driver")
        if bit in top_inputs and bit in driven_by_box:
            raise NetlistError(f"net {bit_text(bit, {})} driven by a unit and a top input")

    # New ports
    renamed = {}
    new_inputs = []
    new_outputs = []
    for bit, name in driven_by_box.items():
        if bit in drivers:
            raise NetlistError(f"net {bit_text(bit, {})} driven by a unit and a glue cell")
        if bit in readers:
            renamed[bit] = name
            new_inputs.append(name)
    for bit, name in read_by_box.items():
        if bit in drivers and bit not in top_outputs:
            renamed[bit] = name
            new_outputs.append(name)

    # The top's ports that glue cells use, each of them whole
    kept_ports = []
    for net in module.order:
        bits = port_bits(module, net)
        direction = module.ports[net][0]
        if direction == "input" and any(bit in readers for bit in bits):
            kept_ports.append(net)
        elif direction == "output" and any(bit in drivers for bit in bits):
            undriven = [bit for bit in bits if bit not in drivers]
            if undriven:
                raise NetlistError(f"output {net} is driven in part by units, "
                                   f"{bit_text(undriven[0], {})} among them")
            kept_ports.append(net)

    taken = set(module.ports) | set(module.wires)
    names = new_inputs + new_outputs
    for name in names:
        if name in taken:
            raise NetlistError(f"port name {name} is already a net of the glue")
    if len(set(names)) != len(names):
        raise NetlistError("two new ports have one name")
    return renamed, sorted(new_inputs), sorted(new_outputs), kept_ports


def range_text(bits):
    return "" if bits is None else f"[{bits[0]}:{bits[1]}] "


def write_glue(module, boxes, name, renamed, new_inputs, new_outputs, kept_ports):
    cells = []
    referenced = set()
    for cell, instance, pins in module.instances:
        if cell in boxes:
            continue
        connections = []
        for pin, expression in pins:
            bits = expand(module, expression)
            referenced.update(bit[0] for bit in bits if not isinstance(bit, str) and bit not in renamed)
            connections.append(f"    .{pin}({bits_text(bits, renamed)})")
        cells.append(f"  {cell} {declare(instance)} (\n" + ",\n".join(connections) + "\n  );")

    lines = [f"module {name} (", "  " + ",\n  ".join(map(declare, kept_ports + new_inputs + new_outputs)),
             ");"]
    for net in kept_ports:
        direction, bits = module.ports[net]
        lines.append(f"  {direction} {range_text(bits)}{declare(net)};")
    lines += [f"  input {port};" for port in new_inputs]
    lines += [f"  output {port};" for port in new_outputs]
    # A top port that the glue does not keep stays a net of it
    for net in sorted(referenced - set(kept_ports)):
        bits = module.wires[net] if net in module.wires else module.ports[net][1]
        lines.append(f"  wire {range_text(bits)}{declare(net)};")
    lines += cells
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def write_joined(module, boxes, name, renamed, new_inputs, new_outputs, kept_ports):
    lines = [f"module {module.name} (", "  " + ",\n  ".join(map(declare, module.order)), ");"]
    for net, (direction, bits) in module.ports.items():
        lines.append(f"  {direction} {range_text(bits)}{declare(net)};")
    for net, bits in module.wires.items():
        lines.append(f"  wire {range_text(bits)}{declare(net)};")
    by_port = {port: bit for bit, port in renamed.items()}
    connections = [f"    .{declare(net)}({declare(net)})" for net in kept_ports]
    connections += [f"    .{port}({bit_text(by_port[port], {})})" for port in new_inputs + new_outputs]
    lines.append(f"  {name} u_glue (\n" + ",\n".join(connections) + "\n  );")
    for cell, instance, pins in module.instances:
        if cell not in boxes:
            continue
        connections = [f"    .{pin}({bits_text(expand(module, expression), {})})"
                       for pin, expression in pins]
        lines.append(f"  {cell} {declare(instance)} (\n" + ",\n".join(connections) + "\n  );")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--netlist", required=True, help="synthesized glue with the units as boxes")
    parser.add_argument("--top", default="primrose_pka")
    parser.add_argument("--name", default="pri_glue", help="module name of the cut glue")
    parser.add_argument("--box", action="append", required=True, help="module of a unit")
    parser.add_argument("--lef", action="append", required=True, help="cell LEF with pin directions")
    parser.add_argument("--glue", required=True, type=Path, help="cut glue written here")
    parser.add_argument("--joined", required=True, type=Path, help="top of glue and units written here")
    args = parser.parse_args()

    try:
        module = parse_module(Path(args.netlist).read_text(), args.top)
        boxes = set(args.box)
        renamed, new_inputs, new_outputs, kept_ports = cut(module, boxes, pin_directions(args.lef))
        args.glue.write_text(write_glue(module, boxes, args.name, renamed, new_inputs, new_outputs,
                                        kept_ports))
        args.joined.write_text(write_joined(module, boxes, args.name, renamed, new_inputs, new_outputs,
                                            kept_ports))
    except (NetlistError, ValueError) as error:
        print(f"FAIL glue_ports: {error}")
        return 1
    units = sorted({instance for cell, instance, _ in module.instances if cell in boxes})
    print(f"glue_ports: {len(units)} units cut out ({', '.join(units)}), "
          f"{sum(1 for item in module.instances if item[0] not in boxes)} cells kept, {len(kept_ports)} top ports kept, "
          f"{len(new_inputs)} inputs and {len(new_outputs)} outputs added")
    return 0


if __name__ == "__main__":
    sys.exit(main())
