#!/usr/bin/env python3
# Parts of a unit's netlist for layout

import argparse
import re
import sys
from pathlib import Path

MODULE_START = re.compile(r"^module\s+(\S+?)\s*\(", re.M)
INSTANCE_START = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$")
DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[A-Za-z_][\w$]*)\s*;")
CONNECTION = re.compile(r"\.(\\\S+|[A-Za-z_][\w$]*)\s*\(([^()]*)\)")
ASSIGN = re.compile(r"^\s*assign\s+(.+?)\s*=\s*(.+?)\s*;")
BIT_SELECT = re.compile(r"^(\\\S+|[A-Za-z_][\w$]*)\s*\[(\d+)(?::(\d+))?\]$")
CONSTANT = re.compile(r"^(\d+)'([bhdo])([0-9a-fA-FxXzZ_]+)$")


def split_modules(text):
    modules = {}
    starts = list(MODULE_START.finditer(text))
    for match in starts:
        end = text.index("endmodule", match.start()) + len("endmodule")
        modules[match.group(1)] = text[match.start():end]
    return modules


def instances(body):
    # Yield (type, name, text of connections) for each instance
    lines = body.splitlines()
    index = 0
    while index < len(lines):
        match = INSTANCE_START.match(lines[index])
        if match and match.group(1) not in ("module", "input", "output", "wire", "assign"):
            start = index
            while not lines[index].rstrip().endswith(");"):
                index += 1
            yield match.group(1), match.group(2), start, index, "\n".join(lines[start + 1:index + 1])
        index += 1


def declarations(body):
    nets = {}
    for line in body.splitlines():
        match = DECLARATION.match(line)
        if match:
            kind, msb, lsb, name = match.groups()
            nets[name] = (kind, None if msb is None else (int(msb), int(lsb)))
    return nets


def bits(expression, nets):
    expression = expression.strip()
    if not expression:
        return []
    if expression.startswith("{"):
        inner = expression[1:expression.rindex("}")]
        result = []
        for item in split_top(inner):
            result.extend(bits(item, nets))
        return result
    match = CONSTANT.match(expression.replace(" ", ""))
    if match:
        return [None] * int(match.group(1))
    match = BIT_SELECT.match(expression)
    if match:
        name, high, low = match.group(1), int(match.group(2)), match.group(3)
        if low is None:
            return [f"{name}[{high}]"]
        low = int(low)
        step = -1 if high >= low else 1
        return [f"{name}[{bit}]" for bit in range(high, low + step, step)]
    declared = nets.get(expression)
    if declared and declared[1]:
        high, low = declared[1]
        step = -1 if high >= low else 1
        return [f"{expression}[{bit}]" for bit in range(high, low + step, step)]
    return [expression]


def split_top(text):
    items, depth, current = [], 0, ""
    for character in text:
        if character == "{":
            depth += 1
        elif character == "}":
            depth -= 1
        if character == "," and depth == 0:
            items.append(current)
            current = ""
        else:
            current += character
    items.append(current)
    return items


def used_modules(name, modules, seen):
    if name in seen or name not in modules:
        return
    seen.append(name)
    for kind, _, _, _, _ in instances(modules[name]):
        used_modules(kind, modules, seen)


def clean_name(name):
    return name.replace("$", "_v")


def write_netlist(path, top, modules, rename):
    order = []
    used_modules(top, modules, order)
    with open(path, "w") as output:
        for name in reversed(order):
            text = modules[name]
            if name == top and rename != top:
                text = text.replace(f"module {top}(", f"module {rename}(", 1)
            output.write(text + "\n\n")


def port_directions(body):
    return {name: (kind, width) for name, (kind, width) in declarations(body).items() if kind != "wire"}


def main():
    parser = argparse.ArgumentParser(description="Write each part of a netlist and the rest with the parts' pins as ports")
    parser.add_argument("netlist", type=Path)
    parser.add_argument("top")
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("parts", nargs="+", help="instance:module")
    args = parser.parse_args()

    text = args.netlist.read_text()
    modules = split_modules(text)
    top_body = modules[args.top]
    nets = declarations(top_body)
    wanted = {part.split(":")[0] for part in args.parts}
    args.out_dir.mkdir(parents=True, exist_ok=True)

    # Write each part alone
    table = []
    removed = []
    part_pins = {}
    for kind, name, start, end, connections in instances(top_body):
        if name not in wanted:
            continue
        rename = clean_name(kind)
        write_netlist(args.out_dir / f"{name}.v", kind, modules, rename)
        table.append((name, rename))
        removed.append((start, end))
        directions = port_directions(modules[kind])
        for match in CONNECTION.finditer(connections):
            pin, expression = match.groups()
            if pin not in directions:
                sys.exit(f"parts: {name} has no pin {pin}")
            direction, width = directions[pin]
            pin_bits = bits(expression, nets)
            for offset, net in enumerate(pin_bits):
                if net is None:
                    continue
                pin_bit = pin if width is None else f"{pin}_{width[0] - offset}"
                entry = part_pins.setdefault(net, {"driven": None, "read": []})
                if direction == "output":
                    entry["driven"] = f"{name}_{pin_bit}"
                else:
                    entry["read"].append(f"{name}_{pin_bit}")
        print(f"parts: {name} is {kind}, written as {rename}")
    missing = wanted - {name for name, _ in table}
    if missing:
        sys.exit(f"parts: no instance {' '.join(sorted(missing))} in {args.top}")

    # Find the nets that the rest drives or reads
    lines = top_body.splitlines()
    kept_lines = [line for index, line in enumerate(lines) if not any(start <= index <= end for start, end in removed)]
    rest_body = "\n".join(kept_lines)
    rest_nets = set()
    for kind, name, _, _, connections in instances(rest_body):
        for match in CONNECTION.finditer(connections):
            rest_nets.update(net for net in bits(match.group(2), nets) if net)
    for line in kept_lines:
        match = ASSIGN.match(line)
        if match:
            for side in match.groups():
                rest_nets.update(net for net in bits(side, nets) if net)
    port_bits = set()
    input_bits = set()
    for name, (kind, width) in nets.items():
        if kind == "wire":
            continue
        names = bits(name, nets)
        port_bits.update(names)
        if kind == "input":
            input_bits.update(names)

    # Give each pin that the rest reads or drives a port of its own
    new_ports = []
    assigns = []
    for net, entry in sorted(part_pins.items()):
        if entry["driven"]:
            if net in rest_nets or (net in port_bits and net not in input_bits):
                new_ports.append(("input", entry["driven"]))
                assigns.append(f"  assign {net} = {entry['driven']};")
        elif net not in input_bits:
            new_ports.append(("output", entry["read"][0]))
            assigns.append(f"  assign {entry['read'][0]} = {net};")

    header_end = rest_body.index(");")
    port_list = "".join(f",\n    {name}" for _, name in new_ports)
    declarations_text = "".join(f"\n  {kind} {name};" for kind, name in new_ports)
    rest_body = rest_body[:header_end] + port_list + ");" + declarations_text + rest_body[header_end + 2:]
    rest_body = rest_body.replace("\nendmodule", "\n" + "\n".join(assigns) + "\nendmodule")
    modules[args.top] = rest_body
    write_netlist(args.out_dir / "rest.v", args.top, modules, args.top)
    table.append(("rest", args.top))
    print(f"parts: the rest of {args.top} has {len(new_ports)} more ports")

    with open(args.out_dir / "parts.tsv", "w") as output:
        for name, module in table:
            output.write(f"{name}\t{module}\n")


if __name__ == "__main__":
    main()
