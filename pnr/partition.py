#!/usr/bin/env python3
# =============================================================================
# partition.py : own logic of a unit, apart from its black boxes
# =============================================================================

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

STATEMENT = re.compile(r"\s*((?:\\\S+\s|[^;])*);", re.S)
INSTANCE = re.compile(r"^(\S+)\s+(\\\S+\s|\S+)\s*\((.*)\)$", re.S)
CONNECTION = re.compile(r"\.(\w+)\s*\(((?:[^()]|\([^()]*\))*)\)", re.S)
DECLARATION = re.compile(r"^(input|output|wire)\s*(\[(\d+):(\d+)\])?\s*(\S+)$")


def bits_of(expression):
    """Net bits of a connection, most significant first."""
    expression = expression.strip()
    if expression.startswith("{"):
        expression = expression[1:-1]
    return [bit.strip() for bit in expression.split(",") if bit.strip()]


def spaced(name):
    # An escaped name ends at white space
    return f"{name} " if name.startswith("\\") else name


def declaration(kind, name, width):
    bus = f" [{width[0]}:{width[1]}]" if width else ""
    return f"  {kind}{bus} {spaced(name)};"


def instance(master, name, pins):
    return f"  {master} {spaced(name)} (\n    " + ",\n    ".join(pins) + "\n  );"


def join_bits(bits):
    bits = [spaced(bit) for bit in bits]
    return bits[0] if len(bits) == 1 else "{ " + ", ".join(bits) + " }"


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------


def split_module(text, top):
    start = re.search(rf"^module {re.escape(top)}\s*\(", text, re.M)
    if not start:
        sys.exit(f"partition.py: no module {top}")
    end = text.index("endmodule", start.start())
    header_end = text.index(";", start.start()) + 1
    return text[: start.start()], text[header_end:end], text[end + len("endmodule") :]


def parse_body(body):
    ports, wires, instances = [], [], []
    for match in STATEMENT.finditer(body):
        statement = " ".join(match.group(1).split())
        if not statement:
            continue
        declaration = DECLARATION.match(statement)
        if declaration:
            kind, _, msb, lsb, name = declaration.groups()
            width = (int(msb), int(lsb)) if msb is not None else None
            (wires if kind == "wire" else ports).append((kind, name, width))
            continue
        instance = INSTANCE.match(statement)
        if not instance:
            sys.exit(f"partition.py: cannot read statement: {statement[:80]}")
        master, name, pins = instance.groups()
        connections = [(pin, bits_of(expression)) for pin, expression in CONNECTION.findall(pins)]
        instances.append((master, name.strip(), connections))
    return ports, wires, instances


def port_bits(name, width):
    if width is None:
        return [name]
    msb, lsb = width
    step = -1 if msb >= lsb else 1
    return [f"{name}[{index}]" for index in range(msb, lsb + step, step)]


def box_direction(pin):
    # Ports of the project end in _i or _ni (inputs) and _o (outputs)
    if pin.endswith("_o"):
        return "output"
    if pin.endswith("_i") or pin.endswith("_ni"):
        return "input"
    sys.exit(f"partition.py: direction of box pin {pin} unknown")


# -----------------------------------------------------------------------------
# Partition
# -----------------------------------------------------------------------------


def partition(text, top, core_name, box_masters):
    before, body, after = split_module(text, top)
    ports, wires, instances = parse_body(body)

    boxes = [inst for inst in instances if inst[0].split("__")[0] in box_masters]
    cells = [inst for inst in instances if inst not in boxes]
    if not boxes:
        sys.exit("partition.py: no black box found")

    top_direction = {}
    for kind, name, width in ports:
        for bit in port_bits(name, width):
            top_direction[bit] = kind

    # Nets that the own logic touches
    core_nets = set()
    for _, _, connections in cells:
        for _, bits in connections:
            core_nets.update(bits)

    # Box pins by net
    box_driven = {}
    box_loads = defaultdict(list)
    for _, name, connections in boxes:
        for pin, bits in connections:
            direction = box_direction(pin)
            width = len(bits)
            for position, net in enumerate(bits):
                key = (name, pin, width - 1 - position)
                if direction == "output":
                    box_driven[net] = key
                else:
                    box_loads[net].append(key)

    # New ports at the box pins, one net each
    new_ports = {}
    for net in sorted(core_nets):
        if net in box_driven:
            if top_direction.get(net) == "input":
                continue
            new_ports[net] = ("input", box_driven[net])
        elif net in box_loads:
            if net in top_direction:
                continue
            new_ports[net] = ("output", sorted(box_loads[net])[0])

    # Ports of the top that the own logic keeps
    kept = []
    for kind, name, width in ports:
        bits = port_bits(name, width)
        used = [bit for bit in bits if bit in core_nets and bit not in new_ports]
        if not used:
            continue
        if kind == "output" and any(bit in box_driven for bit in bits):
            sys.exit(f"partition.py: output {name} is driven by the own logic and a box")
        kept.append((kind, name, width))

    # Port names: a bus where the bits of one box pin run whole, else one
    # port per bit
    groups = defaultdict(dict)
    for net, (direction, (box, pin, index)) in new_ports.items():
        groups[(box.lstrip("\\"), pin, direction)][index] = net
    declarations, rename, wrapper_pins = [], {}, []
    for (box, pin, direction), nets in sorted(groups.items()):
        base = f"{box}_{pin}"
        indexes = sorted(nets)
        if indexes == list(range(len(indexes))) and len(indexes) > 1:
            declarations.append((direction, base, (indexes[-1], 0)))
            for index in indexes:
                rename[nets[index]] = f"{base}[{index}]"
            wrapper_pins.append((base, [nets[index] for index in reversed(indexes)]))
        else:
            for index in indexes:
                name = f"{base}_{index}" if len(indexes) > 1 or index else base
                declarations.append((direction, name, None))
                rename[nets[index]] = name
                wrapper_pins.append((name, [nets[index]]))

    # Own logic, ports first
    names = [name for _, name, _ in kept] + [name for _, name, _ in declarations]
    lines = [f"module {top}({', '.join(names)});"]
    for kind, name, width in kept + declarations:
        lines.append(declaration(kind, name, width))
    for _, name, width in wires:
        if name in rename:
            continue
        lines.append(declaration("wire", name, width))
    for master, name, connections in cells:
        pins = [f".{pin}({join_bits([rename.get(bit, bit) for bit in bits])})" for pin, bits in connections]
        lines.append(instance(master, name, pins))
    lines.append("endmodule")
    core = before + "\n".join(lines) + after

    # Wrapper for the equivalence check: the top with the own logic as one
    # instance beside the boxes
    lines = [f"module {top}({', '.join(name for _, name, _ in ports)});"]
    for kind, name, width in ports + wires:
        lines.append(declaration(kind, name, width))
    for master, name, connections in boxes:
        pins = [f".{pin}({join_bits(bits)})" for pin, bits in connections]
        lines.append(instance(master, name, pins))
    pins = [f".{name}({name})" for _, name, _ in kept]
    pins += [f".{name}({join_bits(bits)})" for name, bits in wrapper_pins]
    lines.append(f"  {core_name} u_core (\n    " + ",\n    ".join(pins) + "\n  );")
    lines.append("endmodule")
    wrapper = "\n".join(lines) + "\n"

    inputs = sum(1 for direction, _ in new_ports.values() if direction == "input")
    summary = (
        f"partition.py: {len(cells)} instances kept, {len(boxes)} boxes taken out, "
        f"{inputs} input and {len(new_ports) - inputs} output bits at their pins"
    )
    return core, wrapper, summary


# -----------------------------------------------------------------------------
# Join
# -----------------------------------------------------------------------------


# The checker pairs registers by name, and an instance of the own logic
# would prefix every name, so the boxes and the laid-out logic are joined in
# one flat module.
def join(wrapper_text, core_text, top, core_name):
    _, body, _ = split_module(wrapper_text, top)
    ports, wires, instances = parse_body(body)
    boxes = [inst for inst in instances if inst[0] != core_name]
    core_instance = [inst for inst in instances if inst[0] == core_name]
    if len(core_instance) != 1:
        sys.exit(f"partition.py: no single instance of {core_name} in the wrapper")
    widths = {name: width for _, name, width in ports + wires}

    def expand(bits):
        flat = []
        for bit in bits:
            flat.extend(port_bits(bit, widths[bit]) if widths.get(bit) else [bit])
        return flat

    _, core_body, _ = split_module(core_text, top)
    core_ports, core_wires, cells = parse_body(core_body)
    core_widths = {name: width for _, name, width in core_ports}
    outer = {}
    for pin, bits in core_instance[0][2]:
        if pin not in core_widths:
            sys.exit(f"partition.py: the laid-out logic has no port {pin}")
        inner = port_bits(pin, core_widths[pin])
        bits = expand(bits)
        if len(inner) != len(bits):
            sys.exit(f"partition.py: port {pin} has {len(inner)} bits, its connection {len(bits)}")
        outer.update(zip(inner, bits))

    def rename(bit):
        if bit in outer:
            return outer[bit]
        if bit[0].isdigit():
            return bit
        if bit.startswith("\\"):
            return "\\core_" + bit[1:]
        return "core_" + bit

    lines = [f"module {top}({', '.join(name for _, name, _ in ports)});"]
    for kind, name, width in ports + wires:
        lines.append(declaration(kind, name, width))
    for _, name, width in core_wires:
        if name in core_widths:
            continue
        lines.append(declaration("wire", rename(name), width))
    for master, name, connections in boxes:
        pins = [f".{pin}({join_bits(bits)})" for pin, bits in connections]
        lines.append(instance(master, name, pins))
    for master, name, connections in cells:
        pins = []
        for pin, bits in connections:
            mapped = [rename(bit) for bit in bits]
            pins.append(f".{pin}({join_bits(mapped) if mapped else ''})")
        lines.append(instance(master, name, pins))
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    split_command = commands.add_parser("split", help="own logic for the layout, and its wrapper")
    split_command.add_argument("netlist", type=Path, help="synthesized netlist with black boxes")
    split_command.add_argument("--top", required=True)
    split_command.add_argument("--boxes", required=True, nargs="+", help="modules left as black boxes")
    split_command.add_argument("--core", type=Path, required=True, help="netlist of the own logic")
    split_command.add_argument("--wrapper", type=Path, required=True, help="top around the own logic")

    join_command = commands.add_parser("join", help="flat top of the boxes and the laid-out logic")
    join_command.add_argument("netlist", type=Path, help="laid-out netlist of the own logic")
    join_command.add_argument("--top", required=True)
    join_command.add_argument("--wrapper", type=Path, required=True)
    join_command.add_argument("--output", type=Path, required=True)

    args = parser.parse_args()
    core_name = f"{args.top}_core"
    if args.command == "split":
        core, wrapper, summary = partition(args.netlist.read_text(), args.top, core_name, set(args.boxes))
        args.core.write_text(core)
        args.wrapper.write_text(wrapper)
        print(summary)
    else:
        text = join(args.wrapper.read_text(), args.netlist.read_text(), args.top, core_name)
        args.output.write_text(text)


if __name__ == "__main__":
    main()
