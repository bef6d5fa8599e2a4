#!/usr/bin/env python3
"""Paths across the ports of one module kept in place in the synthesized design."""

import argparse
import collections
import glob
import gzip
import json
import os
import re
import sys

PORT_DECL = re.compile(r"\n\s*(input|output)\s*(\[(\d+):(\d+)\])?\s*([^;]+);")
CELL = re.compile(r"\n\s*(\w+)\s+(\\\S+|\S+)\s*\((.*?)\);", re.S)
PIN = re.compile(r"\.(\w+)\(((?:\{[^}]*\})|[^()]*)\)")
ASSIGN = re.compile(r"\n\s*assign\s+(.+?)\s*=\s*(.+?);")
TIMED = re.compile(r"Endpoint (\S+), slack (\S+), from (\S+)")


def read_cells(paths):
    """Output pins of each library cell, and the sequential cells."""
    outputs = {}
    sequential = set()
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as library:
            text = library.read()
        starts = [match for match in re.finditer(r"\n\s*cell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", text)]
        for index, match in enumerate(starts):
            stop = starts[index + 1].start() if index + 1 < len(starts) else len(text)
            body = text[match.end():stop]
            outputs[match.group(1)] = set(re.findall(
                r"pin\s*\(\s*\"?(\w+)\"?\s*\)\s*\{[^{}]*?direction\s*:\s*\"?output", body))
            if re.search(r"\b(ff|latch)\s*\(", body):
                sequential.add(match.group(1))
    return outputs, sequential


def module_text(netlist, name):
    match = re.search(r"\nmodule " + re.escape(name) + r"\((.*?)\nendmodule", netlist, re.S)
    if not match:
        sys.exit(f"no module {name} in the netlist")
    return match.group(1)


def port_bits(text):
    """Direction of every port bit, and each port's bits, most significant first."""
    direction = {}
    bits = collections.OrderedDict()
    for decl in PORT_DECL.finditer(text):
        for name in (word.strip() for word in decl.group(5).split(",")):
            if decl.group(2):
                high, low = int(decl.group(3)), int(decl.group(4))
                step = -1 if high >= low else 1
                bits[name] = [f"{name}[{index}]" for index in range(high, low + step, step)]
            else:
                bits[name] = [name]
            for bit in bits[name]:
                direction[bit] = decl.group(1)
    return direction, bits


def gate_depths(text, direction, outputs, sequential):
    """Gates between each port bit and the registers or ports it meets.

    Buffers and inverters are not counted, because a register of the
    library gives its inverted output and synthesis keeps each register's
    polarity with an inverter behind it."""
    cells = []
    for match in CELL.finditer(text):
        kind, name, connections = match.groups()
        if kind in ("input", "output", "wire", "assign", "module"):
            continue
        pins = {pin: net.replace(" ", "") for pin, net in PIN.findall(connections)}
        cells.append((kind, name, pins))
    unknown = sorted({kind for kind, _, _ in cells if kind not in outputs})
    if unknown:
        sys.exit(f"cells not in the libraries: {' '.join(unknown)}")

    driver = {}
    loads = collections.defaultdict(list)
    for index, (kind, _, pins) in enumerate(cells):
        for pin, net in pins.items():
            if pin in outputs[kind]:
                driver[net] = index
            else:
                loads[net].append(index)
    for target, source in ASSIGN.findall(text):
        target, source = target.replace(" ", ""), source.replace(" ", "")
        loads[source].append(("net", target))
        driver.setdefault(target, ("net", source))

    def counted(kind):
        return not kind.startswith(("BUF", "HB", "INV"))

    def forward(start):
        deepest = collections.defaultdict(int)
        stack = [(start, 0)]
        seen = set()
        while stack:
            net, depth = stack.pop()
            if (net, depth) in seen:
                continue
            seen.add((net, depth))
            if direction.get(net) == "output":
                deepest["port " + net] = max(deepest["port " + net], depth)
                continue
            for load in loads.get(net, []):
                if isinstance(load, tuple):
                    stack.append((load[1], depth))
                    continue
                kind, name, pins = cells[load]
                if kind in sequential:
                    deepest[name] = max(deepest[name], depth)
                    continue
                for pin in outputs[kind] & pins.keys():
                    stack.append((pins[pin], depth + counted(kind)))
        return deepest

    def backward(start):
        deepest = collections.defaultdict(int)
        stack = [(start, 0)]
        seen = set()
        while stack:
            net, depth = stack.pop()
            if (net, depth) in seen:
                continue
            seen.add((net, depth))
            if direction.get(net) == "input":
                deepest["port " + net] = max(deepest["port " + net], depth)
                continue
            source = driver.get(net)
            if source is None:
                continue
            if isinstance(source, tuple):
                stack.append((source[1], depth))
                continue
            kind, name, pins = cells[source]
            if kind in sequential:
                deepest[name] = max(deepest[name], depth)
                continue
            for pin, next_net in pins.items():
                if pin not in outputs[kind]:
                    stack.append((next_net, depth + counted(kind)))
        return deepest

    return {bit: (forward(bit) if way == "input" else backward(bit))
            for bit, way in direction.items()}


def instance_nets(netlist, module, bits):
    """The nets of the top level on each port of the one instance of the module."""
    found = re.findall(r"\n\s*" + re.escape(module) + r"\s+(\S+)\s*\((.*?)\);", netlist, re.S)
    if len(found) != 1:
        sys.exit(f"{len(found)} instances of {module}, expected one")
    instance, connections = found[0]
    nets = {}
    for port, connection in PIN.findall(connections):
        connection = connection.strip()
        words = ([word.strip() for word in connection.strip("{}").split(",")]
                 if connection.startswith("{") else [connection])
        if len(words) != len(bits[port]):
            sys.exit(f"{instance}.{port}: {len(words)} nets for {len(bits[port])} bits")
        nets[port] = [word for word in words if "'" not in word]
    return instance, nets


def prepare(args):
    with open(args.netlist) as netlist_file:
        netlist = netlist_file.read()
    outputs, sequential = read_cells(args.lib)
    text = module_text(netlist, args.module)
    direction, bits = port_bits(text)
    depths = gate_depths(text, direction, outputs, sequential)
    instance, nets = instance_nets(netlist, args.module, bits)

    ports = collections.OrderedDict()
    for port, port_bit_list in bits.items():
        if port in args.skip:
            continue
        deepest = max((max(depths[bit].values(), default=0) for bit in port_bit_list), default=0)
        over = sum(1 for bit in port_bit_list if max(depths[bit].values(), default=0) > 1)
        ports[port] = dict(direction=direction[port_bit_list[0]], bits=len(port_bit_list),
                           gates=deepest, bits_over_one=over, nets=nets.get(port, []))
    with open(os.path.join(args.out, "edge_ports.json"), "w") as record:
        json.dump(dict(module=args.module, instance=instance, ports=ports), record, indent=1)

    with open(os.path.join(args.out, "edge_time.tcl"), "w") as script:
        script.write("lassign $argv netlist sdc\n")
        script.write("read_liberty {*}[lrange $argv 2 end]\n")
        script.write("read_verilog $netlist\n")
        script.write(f"link_design -as_written {args.top}\n")
        script.write("read_sdc $sdc\n")
        # A net at a port also holds the wires on the other side, so an input
        # is timed into the module's registers, and an output from them. An
        # output's own endpoints inside are fewer than the module's registers,
        # so a path count above that keeps its worst endpoints outside.
        script.write(f"set inside [get_cells {{{instance}.*}}]\n")
        script.write(f"set inside_data [get_pins {{{instance}.*/D}}]\n")
        for port, record in ports.items():
            if not record["nets"]:
                continue
            through = " ".join(record["nets"])
            ends = "-to $inside_data" if record["direction"] == "input" else "-from $inside"
            script.write(f'puts "=== {port}"\n')
            script.write(f"report_checks -through [get_nets {{{through}}}] {ends} "
                         f"-group_path_count {args.paths} -format end -digits 1\n")

        # A path that enters by an input and leaves by an output neither
        # starts nor ends in the module.
        for way in ("input", "output"):
            script.write(f"set {way}_nets {{{' '.join(net for record in ports.values() if record['direction'] == way for net in record['nets'])}}}\n")
        script.write('puts "=== across"\n')
        script.write(f"report_checks -through [get_nets $input_nets] -through [get_nets $output_nets] "
                     f"-group_path_count {args.paths} -format end -digits 1\n")


def summarize(args):
    with open(os.path.join(args.out, "edge_ports.json")) as record:
        edge = json.load(record)
    # A net at an output that nothing outside reads is not in the netlist as
    # linked, and the timing script names it without a path.
    script_port = {}
    port = None
    with open(os.path.join(args.out, "edge_time.tcl")) as script:
        for number, line in enumerate(script, 1):
            if line.startswith('puts "=== '):
                port = line[10:].strip().rstrip('"')
            script_port[number] = port
    unlinked = collections.Counter()

    timed = collections.defaultdict(list)
    port = None
    with open(args.log) as log:
        for line in log:
            missing = re.search(r"edge_time\.tcl:(\d+): get_nets: nothing is named", line)
            if missing:
                unlinked[script_port.get(int(missing.group(1)))] += 1
                continue
            if line.startswith("=== "):
                port = line[4:].strip()
                continue
            match = TIMED.match(line)
            if port and match:
                timed[port].append((float(match.group(2)), match.group(3), match.group(1)))

    # Only paths with their other end outside the module cross its edge.
    inside = edge["instance"] + "."
    print(f"Ports of {edge['module']} ({edge['instance']}): gates between the port and the "
          "registers it meets, leaving out buffers and inverters, and the paths through it "
          "from outside (inputs) or to outside (outputs)")
    print(f"{'port':20} {'dir':6} {'bits':>5} {'unread':>6} {'gates':>5} {'over 1':>6} "
          f"{'paths':>6} {'below 0':>7} {'worst':>8}  worst path")
    for name, port in edge["ports"].items():
        outer = 1 if port["direction"] == "input" else 2
        paths = sorted(path for path in timed.get(name, []) if not path[outer].startswith(inside))
        worst = paths[0] if paths else None
        print(f"{name:20} {port['direction']:6} {port['bits']:5} {unlinked[name]:6} {port['gates']:5} "
              f"{port['bits_over_one']:6} {len(paths):6} {sum(1 for path in paths if path[0] < 0):7} "
              + (f"{worst[0]:8.1f}  {worst[1]} -> {worst[2]}" if worst else f"{'none':>8}"))
    across = sorted(path for path in timed.get("across", [])
                    if not path[1].startswith(inside) and not path[2].startswith(inside))
    print(f"From an input to an output: {len(across)} paths, "
          f"{sum(1 for path in across if path[0] < 0)} below 0")
    for slack, start, end in across[:10]:
        print(f"  {slack:8.1f}  {start} -> {end}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--module")
    parser.add_argument("--top")
    parser.add_argument("--netlist")
    parser.add_argument("--skip", nargs="*", default=[])
    parser.add_argument("--paths", type=int, default=8000)
    parser.add_argument("--log", help="log of the timing script, to summarize")
    parser.add_argument("--lib", action="append", default=[], help="a cell library, once a file")
    args = parser.parse_args()
    if args.log:
        summarize(args)
    else:
        prepare(args)


if __name__ == "__main__":
    main()
