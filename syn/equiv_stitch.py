#!/usr/bin/env python3
# Routed netlist of a unit laid out in parts

import argparse
import re
import sys
from pathlib import Path

from layout_parts import CONNECTION, bits, declarations, instances, port_directions, split_modules

CONSTANT = re.compile(r"^(\d+)'([bhdo])([0-9a-fA-FxXzZ_]+)$")
DIGIT_BITS = {"b": 1, "o": 3, "h": 4}


def constant_bits(size, base, digits):
    # Bits of a sized constant, most significant first
    digits = digits.replace("_", "").lower()
    if base == "d":
        value = bin(int(digits))[2:]
    else:
        value = ""
        for digit in digits:
            if digit in "xz":
                value += digit * DIGIT_BITS[base]
            else:
                value += bin(int(digit, 16))[2:].zfill(DIGIT_BITS[base])
    value = value[-size:].rjust(size, "0")
    return [f"1'b{bit}" for bit in value]


def expression_bits(expression, nets):
    # Bits of a connection, most significant first, with constants kept
    expression = expression.strip()
    if expression.startswith("{"):
        inner = expression[1:expression.rindex("}")]
        result = []
        depth, current = 0, ""
        for character in inner + ",":
            if character == "{":
                depth += 1
            elif character == "}":
                depth -= 1
            if character == "," and depth == 0:
                result.extend(expression_bits(current, nets))
                current = ""
            else:
                current += character
        return result
    match = CONSTANT.match(expression.replace(" ", ""))
    if match:
        return constant_bits(int(match.group(1)), match.group(2), match.group(3))
    return bits(expression, nets)


def module_header(text, name):
    # The port names of a module, in order
    match = re.search(r"^module\s+" + re.escape(name) + r"\s*\((.*?)\);", text, re.M | re.S)
    if not match:
        sys.exit(f"stitch: no module {name}")
    return [port.strip() for port in match.group(1).split(",") if port.strip()]


def rename_module(text, old, new):
    renamed, count = re.subn(r"^module\s+" + re.escape(old) + r"\s*\(", f"module {new}(", text, count=1, flags=re.M)
    if count != 1:
        sys.exit(f"stitch: no module {old} to rename")
    return renamed


def main():
    parser = argparse.ArgumentParser(description="Join the routed netlists of a unit's parts and rest into the unit")
    parser.add_argument("netlist", type=Path, help="the unit's synthesized netlist")
    parser.add_argument("top")
    parser.add_argument("parts_table", type=Path, help="parts.tsv of the cut")
    parser.add_argument("routed", nargs="+", help="piece=routed netlist, for each part and the rest")
    parser.add_argument("--output", type=Path, required=True)
    args = parser.parse_args()

    # Read the cut and the routed pieces
    pieces = {}
    for line in args.parts_table.read_text().splitlines():
        if line.strip():
            name, module = line.split("\t")
            pieces[name] = module
    routed = dict(item.split("=", 1) for item in args.routed)
    if set(routed) != set(pieces):
        sys.exit(f"stitch: pieces {sorted(pieces)} but routed netlists of {sorted(routed)}")

    modules = split_modules(args.netlist.read_text())
    top_body = modules[args.top]
    nets = declarations(top_body)
    ports = {name: entry for name, entry in nets.items() if entry[0] != "wire"}
    input_bits = set()
    for name, (kind, _) in ports.items():
        if kind == "input":
            input_bits.update(bits(name, nets))

    # Find each part's pins, and the part that drives each net
    part_pins = {}
    drivers = {}
    readers = {}
    for kind, name, _, _, connections in instances(top_body):
        if name not in pieces:
            continue
        directions = port_directions(modules[kind])
        pins = []
        for match in CONNECTION.finditer(connections):
            pin, expression = match.groups()
            direction, width = directions[pin]
            pin_bits = expression_bits(expression, nets)
            for offset, net in enumerate(pin_bits):
                pin_bit = pin if width is None else f"{pin}_{width[0] - offset}"
                pins.append((pin, offset, direction, pin_bit, net))
                if net is None or net.startswith("1'b"):
                    continue
                if direction == "output":
                    drivers[net] = f"{name}_{pin_bit}"
                else:
                    readers.setdefault(net, []).append(f"{name}_{pin_bit}")
        part_pins[name] = pins
    missing = set(pieces) - {"rest"} - set(part_pins)
    if missing:
        sys.exit(f"stitch: no instance {' '.join(sorted(missing))} in {args.top}")

    # Rename each routed piece after its place
    output = []
    wires = set()
    for name, module in pieces.items():
        text = Path(routed[name]).read_text()
        output.append(rename_module(text, module, f"{module}__{name}"))

    # Connect each part's inputs to its driver: a top input, a constant, the
    # output of another part, or the rest's port for the net
    instance_lines = []
    for name, pins in part_pins.items():
        by_pin = {}
        for pin, offset, direction, pin_bit, net in pins:
            if direction == "output":
                signal = f"__{name}_{pin_bit}"
                wires.add(signal)
            elif net is None:
                signal = "1'bx"
            elif net.startswith("1'b") or net in input_bits:
                signal = net
            elif net in drivers:
                signal = f"__{drivers[net]}"
            else:
                signal = f"__rest_{readers[net][0]}"
                wires.add(signal)
            by_pin.setdefault(pin, []).append(signal)
        connections = ",\n".join(f"    .{pin}({{ {', '.join(signals)} }})" for pin, signals in by_pin.items())
        instance_lines.append(f"  {pieces[name]}__{name} {name} (\n{connections}\n  );")

    # Connect the rest: the unit's ports by name, and each pin port to its wire
    rest_module = pieces["rest"]
    rest_ports = module_header(Path(routed["rest"]).read_text(), rest_module)
    pin_ports = set(drivers.values()) | {entries[0] for entries in readers.values()}
    rest_connections = []
    for port in rest_ports:
        if port in ports:
            rest_connections.append(f"    .{port}({port})")
        elif port in pin_ports:
            signal = f"__{port}" if port in drivers.values() else f"__rest_{port}"
            wires.add(signal)
            rest_connections.append(f"    .{port}({signal})")
        else:
            sys.exit(f"stitch: the rest has port {port}, which is no pin of a part")
    instance_lines.append(f"  {rest_module}__rest u_rest (\n" + ",\n".join(rest_connections) + "\n  );")

    # Write the unit with its own ports
    header = module_header(modules[args.top], args.top)
    lines = [f"module {args.top}({', '.join(header)});"]
    for name in header:
        kind, width = ports[name]
        lines.append(f"  {kind} {'' if width is None else f'[{width[0]}:{width[1]}] '}{name};")
    lines.extend(f"  wire {wire};" for wire in sorted(wires))
    lines.extend(instance_lines)
    lines.append("endmodule")
    output.append("\n".join(lines))
    args.output.write_text("\n\n".join(output) + "\n")
    print(f"stitch: {args.top} from {len(part_pins)} parts and the rest, {len(wires)} wires between them")


if __name__ == "__main__":
    main()
