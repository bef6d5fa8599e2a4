#!/usr/bin/env python3
"""Cut the sub-unit instances out of a parent's gate netlist, and put them back."""

import argparse
import gzip
import json
import re
import sys

SIMPLE_NAME = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*\Z")
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "assign",
            "reg", "tri", "supply0", "supply1", "wand", "wor", "parameter", "localparam"}
CLOCK_AND_RESET = ("i_clk", "i_rst_n")


class NetlistError(Exception):
    pass


# TOKENS
TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<line_comment>//[^\n]*)
  | (?P<block_comment>/\*.*?\*/)
  | (?P<attribute>\(\*.*?\*\))
  | (?P<escaped>\\\S+)
  | (?P<number>[0-9]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|[0-9][0-9_]*)
  | (?P<name>[A-Za-z_][A-Za-z0-9_$]*)
  | (?P<symbol>[()\[\]{},;:.#=])
""", re.VERBOSE | re.DOTALL)


class Token:
    __slots__ = ("kind", "text", "start", "end")

    def __init__(self, kind, text, start, end):
        self.kind, self.text, self.start, self.end = kind, text, start, end


def tokenize(text, path):
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            line = text.count("\n", 0, position) + 1
            raise NetlistError(f"{path}:{line}: cannot read '{text[position:position + 40]}'")
        kind = match.lastgroup
        if kind == "escaped":
            tokens.append(Token("name", match.group()[1:], match.start(), match.end()))
        elif kind in ("name", "number", "symbol"):
            tokens.append(Token(kind, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


# PARSER
class Parser:
    def __init__(self, text, path):
        self.text = text
        self.path = path
        self.tokens = tokenize(text, path)
        self.index = 0

    def where(self):
        token = self.peek()
        position = token.start if token else len(self.text)
        return f"{self.path}:{self.text.count(chr(10), 0, position) + 1}"

    def fail(self, message):
        raise NetlistError(f"{self.where()}: {message}")

    def peek(self, ahead=0):
        index = self.index + ahead
        return self.tokens[index] if index < len(self.tokens) else None

    def take(self, text=None, kind=None):
        token = self.peek()
        if token is None:
            self.fail("unexpected end of file")
        if text is not None and token.text != text:
            self.fail(f"expected '{text}', found '{token.text}'")
        if kind is not None and token.kind != kind:
            self.fail(f"expected a {kind}, found '{token.text}'")
        self.index += 1
        return token

    def at(self, text):
        token = self.peek()
        if token is None or token.text != text:
            return False
        return token.kind != "name" or text in KEYWORDS

    def number(self):
        return int(self.take(kind="number").text)

    def modules(self):
        modules = []
        while self.peek() is not None:
            modules.append(self.module())
        return modules

    def module(self):
        start = self.take("module").start
        name = self.take(kind="name").text
        if self.at("#"):
            self.fail("module parameters are not expected in a netlist")
        ports = []
        self.take("(")
        if not self.at(")"):
            while True:
                token = self.take(kind="name")
                if token.text in KEYWORDS:
                    self.fail("ports declared in the header are not expected")
                ports.append(token.text)
                if self.at(")"):
                    break
                self.take(",")
        self.take(")")
        header_end = self.take(";").end
        module = Module(name, ports, start, header_end)
        while not self.at("endmodule"):
            token = self.peek()
            if token is None:
                self.fail(f"module {name} has no endmodule")
            if token.kind == "name" and token.text in ("input", "output", "wire"):
                module.add_declaration(self.declaration())
            elif token.kind == "name" and token.text == "assign":
                module.assigns.append(self.assign())
            elif token.kind == "name" and token.text not in KEYWORDS:
                module.instances.append(self.instance())
            else:
                self.fail(f"cannot read '{token.text}' here")
        end = self.take("endmodule")
        module.end_start, module.end = end.start, end.end
        return module

    def range(self):
        if not self.at("["):
            return None
        self.take("[")
        msb = self.number()
        self.take(":")
        lsb = self.number()
        self.take("]")
        return (msb, lsb)

    def declaration(self):
        first = self.take()
        kind = first.text
        if kind in ("input", "output") and self.peek().kind == "name" and self.peek().text == "wire":
            self.take()
        if self.peek().kind == "name" and self.peek().text in ("signed", "reg"):
            self.fail(f"'{self.peek().text}' is not expected in a netlist")
        bits = self.range()
        names = [self.take(kind="name").text]
        while self.at(","):
            self.take(",")
            names.append(self.take(kind="name").text)
        end = self.take(";").end
        return Declaration(kind, bits, names, first.start, end)

    def assign(self):
        first = self.take("assign")
        left = self.expression()
        self.take("=")
        right = self.expression()
        end = self.take(";").end
        return Assign(left, right, first.start, end)

    def instance(self):
        first = self.take(kind="name")
        parameters = None
        if self.at("#"):
            self.take("#")
            open_token = self.take("(")
            depth = 1
            while depth:
                token = self.take()
                if token.text == "(" and token.kind == "symbol":
                    depth += 1
                elif token.text == ")" and token.kind == "symbol":
                    depth -= 1
            parameters = self.text[open_token.start:token.end]
        name = self.take(kind="name").text
        self.take("(")
        connections = []
        if not self.at(")"):
            while True:
                if not self.at("."):
                    self.fail(f"instance {name}: connections by position are not read")
                self.take(".")
                pin = self.take(kind="name").text
                self.take("(")
                expression = None if self.at(")") else self.expression()
                self.take(")")
                if any(pin == named for named, _ in connections):
                    self.fail(f"instance {name}: pin {pin} named twice")
                connections.append((pin, expression))
                if self.at(")"):
                    break
                self.take(",")
        self.take(")")
        end = self.take(";").end
        return Instance(first.text, parameters, name, connections, first.start, end)

    def expression(self):
        if self.at("{"):
            self.take("{")
            parts = [self.expression()]
            if self.at("{"):
                self.fail("replication is not read")
            while self.at(","):
                self.take(",")
                parts.append(self.expression())
            self.take("}")
            return ("concat", parts)
        token = self.take()
        if token.kind == "number":
            return ("const", constant_bits(token.text, self.where()))
        if token.kind != "name" or token.text in KEYWORDS:
            self.fail(f"cannot read '{token.text}' in an expression")
        if self.at("["):
            self.take("[")
            msb = self.number()
            if self.at(":"):
                self.take(":")
                lsb = self.number()
                self.take("]")
                return ("range", token.text, msb, lsb)
            self.take("]")
            return ("bit", token.text, msb)
        return ("net", token.text)


def constant_bits(text, where):
    match = re.fullmatch(r"([0-9]*)\s*'[sS]?([bBoOdDhH])\s*([0-9a-fA-FxXzZ_?]+)", text)
    if not match:
        raise NetlistError(f"{where}: an unsized number '{text}' is not read as a value")
    width = int(match.group(1)) if match.group(1) else 32
    base = match.group(2).lower()
    digits = match.group(3).replace("_", "").lower()
    if base == "d":
        if not digits.isdigit():
            raise NetlistError(f"{where}: cannot read '{text}'")
        bits = bin(int(digits))[2:]
    else:
        step = {"b": 1, "o": 3, "h": 4}[base]
        bits = ""
        for digit in digits:
            if digit in "xz?":
                bits += (digit if digit != "?" else "z") * step
            else:
                bits += bin(int(digit, 16 if base == "h" else 8 if base == "o" else 2))[2:].zfill(step)
    fill = bits[0] if bits and bits[0] in "xz" else "0"
    bits = bits[-width:].rjust(width, fill)
    return list(bits)


class Declaration:
    def __init__(self, kind, bits, names, start, end):
        self.kind, self.bits, self.names, self.start, self.end = kind, bits, names, start, end


class Assign:
    def __init__(self, left, right, start, end):
        self.left, self.right, self.start, self.end = left, right, start, end


class Instance:
    def __init__(self, cell, parameters, name, connections, start, end):
        self.cell, self.parameters, self.name = cell, parameters, name
        self.connections, self.start, self.end = connections, start, end


class Module:
    def __init__(self, name, ports, start, header_end):
        self.name, self.ports, self.start, self.header_end = name, ports, start, header_end
        self.declarations = []
        self.nets = {}
        self.directions = {}
        self.assigns = []
        self.instances = []

    def add_declaration(self, declaration):
        self.declarations.append(declaration)
        for name in declaration.names:
            if declaration.kind == "wire":
                if name in self.nets and name not in self.directions:
                    raise NetlistError(f"module {self.name}: wire {name} declared twice")
                self.nets.setdefault(name, declaration.bits)
            else:
                if name in self.directions:
                    raise NetlistError(f"module {self.name}: port {name} declared twice")
                self.directions[name] = declaration.kind
                self.nets[name] = declaration.bits

    def check_ports(self):
        for port in self.ports:
            if port not in self.directions:
                raise NetlistError(f"module {self.name}: port {port} has no direction")
        extra = set(self.directions) - set(self.ports)
        if extra:
            raise NetlistError(f"module {self.name}: {sorted(extra)[0]} declared as a port but not listed")

    def indexes(self, name):
        if name not in self.nets:
            raise NetlistError(f"module {self.name}: {name} is not declared")
        bits = self.nets[name]
        if bits is None:
            return [None]
        msb, lsb = bits
        step = -1 if msb >= lsb else 1
        return list(range(msb, lsb + step, step))

    def expand(self, expression):
        """Bits of an expression, most significant first: (name, index) or '0', '1', 'x', 'z'."""
        kind = expression[0]
        if kind == "const":
            return list(expression[1])
        if kind == "concat":
            return [bit for part in expression[1] for bit in self.expand(part)]
        name = expression[1]
        if kind == "net":
            return [(name, index) for index in self.indexes(name)]
        declared = self.indexes(name)
        if kind == "bit":
            if expression[2] not in declared:
                raise NetlistError(f"module {self.name}: {name}[{expression[2]}] is out of range")
            return [(name, expression[2])]
        msb, lsb = expression[2], expression[3]
        step = -1 if msb >= lsb else 1
        selected = list(range(msb, lsb + step, step))
        for index in selected:
            if index not in declared:
                raise NetlistError(f"module {self.name}: {name}[{index}] is out of range")
        return [(name, index) for index in selected]


def read_modules(path):
    with open(path) as source:
        text = source.read()
    parser = Parser(text, path)
    modules = parser.modules()
    for module in modules:
        module.check_ports()
    return text, modules


# LIBRARY PINS
def read_liberty_directions(paths):
    """Pin directions of every cell and its bus pins, from Liberty files (plain or gzip)."""
    directions = {}
    buses = set()
    cell_pattern = re.compile(r'^\s*cell\s*\(\s*"?([^")\s]+)"?\s*\)')
    pin_pattern = re.compile(r'^\s*(pin|bus)\s*\(\s*"?([^")\s]+)"?\s*\)')
    direction_pattern = re.compile(r'^\s*direction\s*:\s*"?(\w+)"?')
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = pin = None
        with opener(path, "rt") as library:
            for line in library:
                match = cell_pattern.match(line)
                if match:
                    cell, pin = match.group(1), None
                    directions.setdefault(cell, {})
                    continue
                match = pin_pattern.match(line)
                if match and cell is not None:
                    pin = match.group(2)
                    if match.group(1) == "bus":
                        buses.add((cell, pin))
                    continue
                match = direction_pattern.match(line)
                if match and cell is not None and pin is not None:
                    directions[cell].setdefault(pin, match.group(1))
                    pin = None
    if not directions:
        raise NetlistError("no cells found in the Liberty files")
    return directions, buses


def read_box_ports(path):
    """Port directions and widths of each black box, from a Verilog file of port declarations."""
    _, modules = read_modules(path)
    boxes = {}
    for module in modules:
        boxes[module.name] = {port: (module.directions[port], len(module.indexes(port)))
                              for port in module.ports}
    return boxes


# NAMES
def plain(name):
    return re.sub(r"_+", "_", re.sub(r"[^A-Za-z0-9_]", "_", name)).strip("_")


def written(name):
    return name if SIMPLE_NAME.match(name) and name not in KEYWORDS else f"\\{name} "


def bit_text(bit):
    if isinstance(bit, str):
        return f"1'b{bit}"
    name, index = bit
    return written(name) if index is None else f"{written(name)}[{index}]"


def bits_text(bits):
    if len(bits) == 1:
        return bit_text(bits[0])
    return "{ " + ", ".join(bit_text(bit) for bit in bits) + " }"


def range_text(bits):
    return "" if bits is None else f"[{bits[0]}:{bits[1]}] "


def box_pin_text(instance, pin, index, width):
    return f"{instance}.{pin}" if width == 1 else f"{instance}.{pin}[{index}]"


# CUT
def box_type(cell, box_names):
    if cell in box_names:
        return cell
    base = cell.rsplit("__", 1)[0] if "__" in cell else None
    return base if base in box_names else None


def cut(args):
    _, modules = read_modules(args.netlist)
    top = [module for module in modules if module.name == args.top]
    if len(top) != 1:
        raise NetlistError(f"{args.netlist}: module {args.top} found {len(top)} times")
    module = top[0]
    if len(modules) != 1:
        others = ", ".join(m.name for m in modules if m.name != args.top)
        raise NetlistError(f"{args.netlist}: modules other than {args.top} ({others})")
    if module.assigns:
        raise NetlistError(f"{args.netlist}: assign statements are not expected from synthesis")

    library, buses = read_liberty_directions(args.lib)
    box_ports = read_box_ports(args.boxes)
    box_names = set(args.box)
    buffer_cell, buffer_in, buffer_out = args.buffer
    if library.get(buffer_cell, {}).get(buffer_in) != "input" or \
            library.get(buffer_cell, {}).get(buffer_out) != "output":
        raise NetlistError(f"buffer {buffer_cell} with pins {buffer_in} and {buffer_out} not in the libraries")

    # Connections of every pin, bit by bit
    drivers = {}
    glue_pins = {}
    box_readers = {}
    glue = []
    boxes = []
    for instance in module.instances:
        base = box_type(instance.cell, box_names)
        if base is not None:
            if instance.cell not in box_ports:
                raise NetlistError(f"box {instance.cell} ({instance.name}) has no ports in {args.boxes}")
            if instance.parameters:
                raise NetlistError(f"box {instance.name} has parameters, which the reference names apart")
            ports = box_ports[instance.cell]
            pins = []
            for pin, expression in instance.connections:
                if pin not in ports:
                    raise NetlistError(f"{instance.name}: {instance.cell} has no pin {pin}")
                direction, width = ports[pin]
                bits = [] if expression is None else module.expand(expression)
                if bits and len(bits) != width:
                    raise NetlistError(f"{instance.name}.{pin}: {len(bits)} bits on a pin of {width}")
                if direction == "inout":
                    raise NetlistError(f"{instance.name}.{pin}: inout box pins are not cut")
                # A constant on a box pin would come back in the join with
                # no tie cell in any layout, so synthesis must give it a cell.
                if any(isinstance(bit, str) for bit in bits):
                    raise NetlistError(f"{instance.name}.{pin}: a constant on a box pin is not cut")
                pins.append((pin, direction, width, bits))
                for position, bit in enumerate(bits):
                    index = width - 1 - position
                    place = (instance.name, pin, index, width)
                    if direction == "output":
                        drivers.setdefault(bit, []).append(("box", place))
                    else:
                        box_readers.setdefault(bit, []).append(place)
            boxes.append((instance, pins))
            continue
        if instance.cell not in library:
            raise NetlistError(f"{instance.name}: cell {instance.cell} is neither a library cell nor a box")
        if instance.parameters:
            raise NetlistError(f"{instance.name}: a library cell with parameters")
        for pin, expression in instance.connections:
            direction = library[instance.cell].get(pin)
            if direction is None:
                raise NetlistError(f"{instance.name}: {instance.cell} has no pin {pin}")
            if direction not in ("input", "output"):
                raise NetlistError(f"{instance.name}.{pin}: {direction} pins are not cut")
            if expression is None:
                continue
            bits = module.expand(expression)
            if len(bits) != 1 and (instance.cell, pin) not in buses:
                raise NetlistError(f"{instance.name}.{pin}: {len(bits)} bits on a pin of one")
            for bit in bits:
                if isinstance(bit, str):
                    continue
                glue_pins.setdefault(bit, set()).add(direction)
                if direction == "output":
                    drivers.setdefault(bit, []).append(("glue", instance.name))
        glue.append(instance)
    found = {box_type(instance.cell, box_names) for instance, _ in boxes}
    if found != box_names:
        missing = ", ".join(sorted(box_names - found))
        raise NetlistError(f"{args.netlist}: no instance of {missing}")

    for port in module.ports:
        if module.directions[port] == "input":
            for index in module.indexes(port):
                drivers.setdefault((port, index), []).append(("port", port))
    for bit, sources in drivers.items():
        if len(sources) > 1:
            raise NetlistError(f"{bit_text(bit)} has {len(sources)} drivers")

    used_names = set(module.nets) | {instance.name for instance in module.instances}
    new_names = set()

    def fresh(name):
        if name in used_names or name in new_names:
            raise NetlistError(f"the new name {name} is already taken")
        new_names.add(name)
        return name

    # Parent ports the glue keeps
    # A port that the glue uses in part gives the glue one port for each bit
    # it uses, so the block does not carry pins that only boxes read.
    kept = set(port for port in CLOCK_AND_RESET if port in module.directions)
    rename = {}
    split_ports = {}
    for port in module.ports:
        indexes = module.indexes(port)
        glue_bits = [index for index in indexes if (port, index) in glue_pins]
        if len(glue_bits) == len(indexes):
            kept.add(port)
        elif glue_bits and port not in kept:
            for index in glue_bits:
                name = fresh(plain(f"{port}_{index}"))
                split_ports[name] = (module.directions[port], (port, index))
                rename[(port, index)] = (name, None)

    # Box pins, net by net
    # A parent port stays the net of its box pins. Only a box output that
    # leaves as a parent output and that the glue reads enters the glue as
    # well, and drives the output through a buffer.
    cut_ports = {}
    wires = []
    buffers = []
    box_refs = {}
    buffered = {}

    for instance, pins in boxes:
        for pin, direction, width, bits in pins:
            for position, bit in enumerate(bits):
                if bit in box_refs:
                    continue
                source = drivers.get(bit, [None])[0]
                read_by_glue = "input" in glue_pins.get(bit, set())
                if source is None and read_by_glue:
                    raise NetlistError(f"{bit_text(bit)} is undriven and read by both glue and boxes")

                if bit[0] in module.directions:
                    box_refs[bit] = bit
                    if read_by_glue and source[0] == "box":
                        name = fresh(plain(box_pin_text(*source[1])))
                        cut_ports[name] = ("input", [source[1]])
                        buffers.append((name, bit))
                        buffered[bit] = (name, None)
                elif source is None:
                    name = fresh(plain(box_pin_text(instance.name, pin, width - 1 - position, width)))
                    wires.append(name)
                    box_refs[bit] = (name, None)
                elif source[0] == "box":
                    name = fresh(plain(box_pin_text(*source[1])))
                    if read_by_glue:
                        cut_ports[name] = ("input", [source[1]])
                        rename[bit] = (name, None)
                    else:
                        wires.append(name)
                    box_refs[bit] = (name, None)
                else:
                    readers = box_readers[bit]
                    name = fresh(plain(box_pin_text(*readers[0])))
                    cut_ports[name] = ("output", readers)
                    rename[bit] = (name, None)
                    box_refs[bit] = (name, None)

    # Box instances in the names of the glue block
    box_records = []
    for instance, pins in boxes:
        pin_records = []
        for pin, direction, width, bits in pins:
            references = []
            for bit in bits:
                if direction == "output" and bit in buffered:
                    reference = buffered[bit]
                else:
                    reference = box_refs[bit]
                references.append([reference[0], reference[1]])
            pin_records.append({"pin": pin, "direction": direction, "bits": references})
        box_records.append({"cell": instance.cell, "name": instance.name, "pins": pin_records})

    # The glue netlist
    glue_ports = [port for port in module.ports if port in kept]
    new_ports = list(split_ports) + list(cut_ports)
    lines = [f"module {written(module.name)}(" + ", ".join(written(p) for p in glue_ports + new_ports) + ");"]
    for port in glue_ports:
        lines.append(f"  {module.directions[port]} {range_text(module.nets[port])}{written(port)};")
    for name, (direction, _) in split_ports.items():
        lines.append(f"  {direction} {written(name)};")
    for name, (direction, _) in cut_ports.items():
        lines.append(f"  {direction} {written(name)};")

    body = []
    used = set()
    for instance in glue:
        connections = []
        for pin, expression in instance.connections:
            if expression is None:
                connections.append(f".{pin}()")
                continue
            bits = [rename.get(bit, bit) if not isinstance(bit, str) else bit
                    for bit in module.expand(expression)]
            used.update(bit[0] for bit in bits if not isinstance(bit, str))
            connections.append(f".{pin}({bits_text(bits)})")
        body.append(f"  {written(instance.cell)} {written(instance.name)} (" + ", ".join(connections) + ");")
    for number, (source, target) in enumerate(buffers, 1):
        name = fresh(f"glue_port_buffer_{number}")
        used.add(target[0])
        body.append(f"  {buffer_cell} {name} (.{buffer_in}({written(source)}), "
                    f".{buffer_out}({bit_text(rename.get(target, target))}));")

    for declaration in module.declarations:
        if declaration.kind != "wire":
            continue
        names = [name for name in declaration.names if name in used and name not in module.directions]
        if names:
            lines.append(f"  wire {range_text(declaration.bits)}" + ", ".join(written(n) for n in names) + ";")
    lines += body
    lines.append("endmodule")
    with open(args.out, "w") as netlist:
        netlist.write("\n".join(lines) + "\n")

    cells = len(glue) + len(buffers)
    record = {
        "module": module.name,
        "ports": [{"name": port, "direction": module.directions[port], "bits": module.nets[port]}
                  for port in module.ports],
        "kept_ports": glue_ports,
        "split_ports": [{"name": name, "direction": direction, "bit": [bit[0], bit[1]]}
                        for name, (direction, bit) in split_ports.items()],
        "cut_ports": [{"name": name, "direction": direction,
                       "box_pins": [box_pin_text(*place) for place in places]}
                      for name, (direction, places) in cut_ports.items()],
        "wires": wires,
        "buffers": len(buffers),
        "cells": cells,
        "boxes": box_records,
    }
    with open(args.record, "w") as record_file:
        json.dump(record, record_file, indent=1)
    with open(args.map, "w") as map_file:
        map_file.write("# port direction box_pins\n")
        for name, (direction, places) in cut_ports.items():
            map_file.write(f"{name} {direction} {' '.join(box_pin_text(*place) for place in places)}\n")
    dropped = len(module.ports) - len(glue_ports)
    with open(args.summary, "w") as summary:
        summary.write(f"cells {cells}\n")
        summary.write(f"glue_cells {len(glue)}\n")
        summary.write(f"port_buffers {len(buffers)}\n")
        summary.write(f"boxes {len(boxes)}\n")
        summary.write(f"parent_ports_kept {len(glue_ports)}\n")
        summary.write(f"parent_ports_split {len(set(bit[0] for _, bit in split_ports.values()))}\n")
        summary.write(f"parent_bits_split {len(split_ports)}\n")
        summary.write(f"parent_ports_wiring {dropped - len(set(bit[0] for _, bit in split_ports.values()))}\n")
        summary.write(f"cut_inputs {sum(1 for d, _ in cut_ports.values() if d == 'input')}\n")
        summary.write(f"cut_outputs {sum(1 for d, _ in cut_ports.values() if d == 'output')}\n")
        summary.write(f"box_wires {len(wires)}\n")
    print(f"{module.name}: {cells} cells ({len(buffers)} port buffers), {len(boxes)} boxes, "
          f"{len(glue_ports)} of {len(module.ports)} parent ports kept, {len(split_ports)} bits of others, "
          f"{len(cut_ports)} cut ports, "
          f"{len(wires)} wires between boxes")


# JOIN
def join(args):
    with open(args.record) as record_file:
        record = json.load(record_file)
    text, modules = read_modules(args.netlist)
    top = [module for module in modules if module.name == record["module"]]
    if len(top) != 1:
        raise NetlistError(f"{args.netlist}: module {record['module']} found {len(top)} times")
    module = top[0]

    cut_names = {port["name"]: port["direction"] for port in record["cut_ports"] + record["split_ports"]}
    expected = set(record["kept_ports"]) | set(cut_names)
    if set(module.ports) != expected:
        missing = sorted(expected - set(module.ports))
        extra = sorted(set(module.ports) - expected)
        raise NetlistError(f"{args.netlist}: ports differ from the cut (missing {missing[:5]}, extra {extra[:5]})")
    for name, direction in cut_names.items():
        if module.directions[name] != direction or module.nets[name] is not None:
            raise NetlistError(f"{args.netlist}: cut port {name} is not a single {direction}")
    parent = {port["name"]: port for port in record["ports"]}
    for name in record["kept_ports"]:
        bits = parent[name]["bits"]
        if module.directions[name] != parent[name]["direction"] or \
                (module.nets[name] != (tuple(bits) if bits else None)):
            raise NetlistError(f"{args.netlist}: port {name} differs from the parent's")
    taken = set(module.nets) | {instance.name for instance in module.instances}
    for name in record["wires"]:
        if name in taken:
            raise NetlistError(f"{args.netlist}: the wire {name} between boxes is already taken")
    for box in record["boxes"]:
        if box["name"] in taken:
            raise NetlistError(f"{args.netlist}: the box instance {box['name']} is already taken")

    # Header with the parent's ports, cut ports as wires
    header = f"module {written(module.name)}(" + ", ".join(written(p["name"]) for p in record["ports"]) + ");"
    added = [header]
    kept = set(record["kept_ports"])
    for port in record["ports"]:
        if port["name"] not in kept:
            bits = tuple(port["bits"]) if port["bits"] else None
            added.append(f"  {port['direction']} {range_text(bits)}{written(port['name'])};")
    for name in record["wires"]:
        added.append(f"  wire {written(name)};")

    edits = [(module.start, module.header_end, "\n".join(added))]
    for declaration in module.declarations:
        if declaration.kind == "wire":
            continue
        names = [name for name in declaration.names if name in cut_names]
        if not names:
            continue
        if len(names) != len(declaration.names):
            raise NetlistError(f"{args.netlist}: a declaration mixes cut and parent ports")
        edits.append((declaration.start, declaration.end, f"wire {', '.join(written(n) for n in names)};"))

    # Boxes and the parent's bits of split ports, before endmodule
    lines = []
    for port in record["split_ports"]:
        bit = bit_text((port["bit"][0], port["bit"][1]))
        if port["direction"] == "input":
            lines.append(f"  assign {written(port['name'])} = {bit};")
        else:
            lines.append(f"  assign {bit} = {written(port['name'])};")
    for box in record["boxes"]:
        connections = []
        for pin in box["pins"]:
            bits = [(bit[0], bit[1]) for bit in pin["bits"]]
            connections.append(f".{pin['pin']}({bits_text(bits)})" if bits else f".{pin['pin']}()")
        lines.append(f"  {written(box['cell'])} {written(box['name'])} (\n    " +
                     ",\n    ".join(connections) + "\n  );")
    edits.append((module.end_start, module.end_start, "\n".join(lines) + "\n"))

    edits.sort(key=lambda edit: edit[0])
    pieces = []
    position = 0
    for start, end, replacement in edits:
        pieces.append(text[position:start])
        pieces.append(replacement)
        position = end
    pieces.append(text[position:])
    with open(args.out, "w") as netlist:
        netlist.write("".join(pieces))
    print(f"{module.name}: {len(record['boxes'])} boxes put back, {len(cut_names)} cut ports made wires")


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    cut_command = commands.add_parser("cut")
    cut_command.add_argument("--netlist", required=True)
    cut_command.add_argument("--top", required=True)
    cut_command.add_argument("--boxes", required=True, help="Verilog ports of the boxes")
    cut_command.add_argument("--box", nargs="+", required=True, help="modules cut out")
    cut_command.add_argument("--lib", nargs="+", required=True)
    cut_command.add_argument("--buffer", nargs=3, required=True, metavar=("CELL", "IN", "OUT"))
    cut_command.add_argument("--out", required=True)
    cut_command.add_argument("--record", required=True)
    cut_command.add_argument("--map", required=True)
    cut_command.add_argument("--summary", required=True)

    join_command = commands.add_parser("join")
    join_command.add_argument("--netlist", required=True)
    join_command.add_argument("--record", required=True)
    join_command.add_argument("--out", required=True)

    args = parser.parse_args()
    try:
        cut(args) if args.command == "cut" else join(args)
    except (NetlistError, OSError) as error:
        sys.exit(f"glue_cut: {error}")


if __name__ == "__main__":
    main()
