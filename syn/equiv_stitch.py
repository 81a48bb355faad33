#!/usr/bin/env python3
# Rest of a unit laid out in parts, with its parts as boxes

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


def literal_value(text):
    # Value of a Verilog literal such as 32'sh00000011 or 3'b110
    match = re.match(r"^(\d+)'(s?)([bhdo])([0-9a-fA-F_]+)$", text)
    if not match:
        return int(text)
    size = int(match.group(1))
    value = int(match.group(4).replace("_", ""), {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3)])

    # Take a signed value with its top bit set as negative
    if match.group(2) and value >> (size - 1) & 1:
        value -= 1 << size
    return value


def box_instances(reference, top, names):
    # Box and parameter values of each named instance in the reference's top
    boxes_text = Path(str(reference) + ".boxes").read_text()
    sizes = {name: [] for name in re.findall(r"^module\s+(\S+?)\s*\(", boxes_text, re.M)}
    for match in re.finditer(r"^// (\S+): \S+ #\((.*)\)$", boxes_text, re.M):
        sizes[match.group(1)] = [f"{name}={literal_value(value)}"
                                 for name, value in re.findall(r"\.(\w+)\(([^()]*)\)", match.group(2))]
    body = split_modules(reference.read_text())[top]
    found = {}
    for kind, name, _, _, _ in instances(body):
        if name in names:
            if kind not in sizes:
                sys.exit(f"stitch: the reference holds {name} as {kind}, which is no box")
            found[name] = (kind, sizes[kind])
    missing = names - set(found)
    if missing:
        sys.exit(f"stitch: no box for {' '.join(sorted(missing))} in the reference")
    return found


def rest_with_boxes(text, module, top, unit_ports, part_pins, part_types, drivers, readers, input_bits):
    # The rest as the unit, with its pin ports made wires and the boxes
    # instantiated in its own top, so that every register keeps its name
    modules = split_modules(text)
    if module not in modules:
        sys.exit(f"stitch: no module {module} in the rest")
    body = modules[module]
    rest_ports = module_header(body, module)
    pin_ports = set(rest_ports) - set(unit_ports)
    expected = set(drivers.values()) | {entries[0] for entries in readers.values()}
    strange = pin_ports - expected
    if strange:
        sys.exit(f"stitch: the rest has ports {' '.join(sorted(strange)[:5])}, which are no pins of a part")

    # Keep the unit's ports in the header, and declare the pins as wires
    header_end = body.index(");")
    kept = [port for port in rest_ports if port not in pin_ports]
    lines = [f"module {top}({', '.join(kept)});"]
    declared_wires = set(re.findall(r"^\s*wire\s+(\S+?)\s*;", body, re.M))
    for line in body[header_end + 2:].splitlines():
        match = re.match(r"^\s*(input|output)\s+(\S+?)\s*;\s*$", line)
        if match and match.group(2) in pin_ports:
            if match.group(2) not in declared_wires:
                lines.append(f"  wire {match.group(2)};")
            continue
        lines.append(line)
    if lines[-1].strip() != "endmodule":
        sys.exit(f"stitch: {module} does not end where expected")
    lines.pop()

    # Connect each box: outputs to the rest's pin wire or a new wire, inputs to
    # a top input, a constant, another box's output or the rest's pin wire
    def output_signal(pin_name):
        return pin_name if pin_name in pin_ports else f"__{pin_name}"

    wires = set()
    for name, pins in part_pins.items():
        by_pin = {}
        for pin, offset, direction, pin_bit, net in pins:
            if direction == "output":
                signal = output_signal(f"{name}_{pin_bit}")
                if signal not in pin_ports:
                    wires.add(signal)
            elif net is None:
                signal = "1'bx"
            elif net.startswith("1'b") or net in input_bits:
                signal = net
            elif net in drivers:
                signal = output_signal(drivers[net])
            else:
                signal = readers[net][0]
                if signal not in pin_ports:
                    sys.exit(f"stitch: the rest has no port {signal} for {name}.{pin}")
            by_pin.setdefault(pin, []).append(signal)
        connections = ",\n".join(f"    .{pin}({{ {', '.join(signals)} }})" for pin, signals in by_pin.items())
        lines.append(f"  {part_types[name]} {name} (\n{connections}\n  );")
    lines[1:1] = [f"  wire {wire};" for wire in sorted(wires)]
    lines.append("endmodule")
    modules[module] = "\n".join(lines)
    print(f"stitch: {top} as the rest with {len(part_pins)} boxes, {len(pin_ports)} pins and {len(wires)} more wires")
    return "\n\n".join(modules.values()) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Write the rest of a unit laid out in parts as the unit, with "
                                     "the reference's boxes in place of the parts")
    parser.add_argument("netlist", type=Path, help="the unit's synthesized netlist")
    parser.add_argument("top")
    parser.add_argument("parts_table", type=Path, help="parts.tsv of the cut")
    parser.add_argument("boxes", type=Path, help="a reference of the unit whose top holds the parts as boxes")
    parser.add_argument("--rest", type=Path, help="the netlist of the rest, synthesized or routed")
    parser.add_argument("--output", type=Path, help="where the rest with the boxes goes")
    parser.add_argument("--table", type=Path, help="where each part's box, module and sizes are listed")
    args = parser.parse_args()
    if (args.rest is None) != (args.output is None):
        sys.exit("stitch: give --rest and --output together")

    # Read the cut
    pieces = {}
    for line in args.parts_table.read_text().splitlines():
        if line.strip():
            name, module = line.split("\t")
            pieces[name] = module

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

    # Find each part's box, and list it with the part's sizes
    boxes = box_instances(args.boxes, args.top, set(part_pins))
    part_types = {name: boxes[name][0] for name in part_pins}
    if args.table:
        with open(args.table, "w") as table:
            for name in part_pins:
                box, sizes = boxes[name]
                table.write(f"{name}\t{box}\t{pieces[name]}\t{' '.join(sizes)}\n")
        print(f"stitch: {len(part_pins)} parts of {args.top} listed with their boxes in {args.table}")

    # Write the rest with the boxes
    if args.rest:
        args.output.write_text(rest_with_boxes(args.rest.read_text(), pieces["rest"], args.top, ports, part_pins,
                                               part_types, drivers, readers, input_bits))


if __name__ == "__main__":
    main()
