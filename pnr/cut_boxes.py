#!/usr/bin/env python3
"""Take the sub-modules laid out on their own out of a unit's netlist.

Every net between the rest of the unit and a sub-module becomes a port of the
rest, named after the first sub-module pin that it reaches. The rest is
written for layout. With --join, the routed rest gets its sub-modules back in
one module under the unit's name, its cut ports turned into wires, so that
every instance keeps the name that it has in the RTL for the equivalence
check.
"""

import argparse
import pathlib
import re
import sys

TOKEN = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d+'[bhdo][0-9a-fA-FxXzZ_]+|\d+|\S")
DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\s+(\[(\d+):(\d+)\]\s+)?(\\\S+|\S+)\s*$")


class CutError(Exception):
    pass


def statements(text):
    """Split a module body into statements, with escaped names kept whole."""
    result = []
    current = []
    for token in TOKEN.findall(text):
        if token == ";":
            result.append(current)
            current = []
        else:
            current.append(token)
    if current:
        result.append(current)
    return result


def module_text(text, name):
    match = re.search(rf"^module\s+{re.escape(name)}\s*\(", text, re.MULTILINE)
    if match is None:
        raise CutError(f"no module {name}")
    end = text.find("\nendmodule", match.start())
    if end < 0:
        raise CutError(f"module {name} has no end")
    return text[match.start():end]


def box_ports(boxes_text):
    """Pin directions and widths of every black box."""
    ports = {}
    for match in re.finditer(r"^module\s+(\S+)\s*\((.*?)\);(.*?)^endmodule", boxes_text,
                             re.MULTILINE | re.DOTALL):
        pins = {}
        for line in match.group(3).splitlines():
            declaration = DECLARATION.match(line.rstrip(";"))
            if declaration is None or declaration.group(1) == "wire":
                continue
            width = 1
            if declaration.group(2):
                width = abs(int(declaration.group(3)) - int(declaration.group(4))) + 1
            pins[declaration.group(5)] = (declaration.group(1), width)
        ports[match.group(1)] = pins
    return ports


def expression_bits(tokens, position):
    """Bits of one connection, highest first, and the position after it."""
    token = tokens[position]
    if token == "{":
        bits = []
        position += 1
        while tokens[position] != "}":
            if tokens[position] == ",":
                position += 1
                continue
            part, position = expression_bits(tokens, position)
            bits.extend(part)
        return bits, position + 1
    if "'" in token:
        size, value = token.split("'")
        base, digits = value[0], value[1:].replace("_", "")
        if base != "b":
            raise CutError(f"constant {token} is not binary")
        return [f"1'b{digit}" for digit in digits.rjust(int(size), "0")], position + 1
    if position + 1 < len(tokens) and tokens[position + 1] == "[":
        if tokens[position + 3] != "]":
            raise CutError(f"part select {' '.join(tokens[position:position + 6])} not understood")
        return [f"{token}[{tokens[position + 2]}]"], position + 4
    return [token], position + 1


def instance(tokens, pins):
    """Module, name, parameter text and the bits of each pin of one instance."""
    module = tokens[0]
    position = 1
    parameters = ""
    if tokens[position] == "#":
        depth = 0
        start = position
        while True:
            if tokens[position] == "(":
                depth += 1
            elif tokens[position] == ")":
                depth -= 1
                if depth == 0:
                    break
            position += 1
        parameters = " ".join(tokens[start:position + 1])
        position += 1
    name = tokens[position]
    position += 2
    connections = {}
    while tokens[position] != ")":
        if tokens[position] == ",":
            position += 1
            continue
        if tokens[position] != "." or tokens[position + 2] != "(":
            raise CutError(f"{name}: connection not understood near {tokens[position:position + 4]}")
        pin = tokens[position + 1]
        if tokens[position + 3] == ")":
            bits, position = [], position + 3
        else:
            bits, position = expression_bits(tokens, position + 3)
        if tokens[position] != ")":
            raise CutError(f"{name}.{pin}: connection not understood")
        position += 1
        if pin not in pins:
            raise CutError(f"{name}: {module} has no pin {pin}")
        direction, width = pins[pin]
        if bits and len(bits) != width:
            raise CutError(f"{name}.{pin}: {len(bits)} bits on a pin of {width}")
        connections[pin] = bits
    return module, name, parameters, connections


def plain(name):
    return re.sub(r"_+", "_", re.sub(r"[^A-Za-z0-9]", "_", name.lstrip("\\"))).strip("_")


def spaced(name):
    # an escaped name ends at white space, so one must follow it
    return name + " " if name.startswith("\\") else name


def write_connection(bits):
    if len(bits) == 1:
        return spaced(bits[0])
    return "{ " + ", ".join(spaced(bit) for bit in bits) + " }"


def join(args):
    """Put the sub-modules back into the routed rest, whose cut ports become wires."""
    labels = {}
    for line in (args.cut / "ports.txt").read_text().splitlines():
        direction, label, net = line.split()
        labels[label] = direction
    text = args.netlist.read_text()
    match = re.search(rf"^module\s+{re.escape(args.top)}\s*\((.*?)\);", text, re.MULTILINE | re.DOTALL)
    if match is None:
        raise CutError(f"{args.netlist} has no module {args.top}")
    ports = [port.strip() for port in match.group(1).split(",")]
    missing = set(labels) - set(ports)
    if missing:
        raise CutError(f"{args.netlist} lacks {len(missing)} cut ports, such as {sorted(missing)[0]}")
    kept = [port for port in ports if port not in labels]
    body = text[match.end():]
    end = body.find("\nendmodule")
    if end < 0:
        raise CutError(f"{args.netlist}: module {args.top} has no end")
    declared = re.compile(r"^(\s*)(input|output)(\s+)(\S+)\s*;\s*$")
    lines = []
    turned = 0
    for line in body[:end].split("\n"):
        found = declared.match(line)
        if found and found.group(4) in labels:
            line = f"{found.group(1)}wire {found.group(4)};"
            turned += 1
        lines.append(line)
    if turned != len(labels):
        raise CutError(f"{args.netlist}: {turned} of {len(labels)} cut ports declared as plain ports")
    joined = [f"module {args.top}({', '.join(kept)});"] + lines
    joined.append((args.cut / "instances.v").read_text().rstrip("\n"))
    joined.append("endmodule")
    args.out.write_text(text[:match.start()] + "\n".join(joined) + body[end + len("\nendmodule"):])
    print(f"join: {len(labels)} cut ports of {args.top} joined to its sub-modules")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--join", action="store_true",
                        help="join a routed rest (--netlist) and the sub-modules of --cut into --out")
    parser.add_argument("--cut", type=pathlib.Path, help="the folder of the cut, with --join")
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", type=pathlib.Path, required=True)
    parser.add_argument("--boxes", type=pathlib.Path, help="ports of the black boxes")
    parser.add_argument("--modules", nargs="+", help="the sub-modules to take out")
    parser.add_argument("--buffer", help="cell and pins, as CELL A Y, for a port fed by a box")
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    if args.join:
        if args.cut is None:
            raise CutError("--join needs --cut")
        return join(args)
    if args.boxes is None or not args.modules or args.buffer is None:
        raise CutError("a cut needs --boxes, --modules and --buffer")

    buffer_cell, buffer_in, buffer_out = args.buffer.split()
    text = args.netlist.read_text()
    box_pins = box_ports(args.boxes.read_text())
    for module in args.modules:
        if module not in box_pins:
            raise CutError(f"{args.boxes} has no module {module}")
    box_pins = {module: box_pins[module] for module in args.modules}
    body = module_text(text, args.top)
    header_end = body.index(";")
    header = body[:header_end + 1]
    all_statements = statements(body[header_end + 1:])

    ports = {}
    kept = []
    boxes = []
    for tokens in all_statements:
        if not tokens:
            continue
        if tokens[0] in ("input", "output", "inout"):
            ports[tokens[-1]] = tokens[0]
            kept.append(tokens)
        elif tokens[0] in box_pins:
            boxes.append(instance(tokens, box_pins[tokens[0]]))
        else:
            kept.append(tokens)
    if not boxes:
        raise CutError(f"{args.top} has no instance of {', '.join(sorted(box_pins))}")

    def port_net(bit):
        return bit.split("[")[0] in ports

    # how often each net appears in the rest
    uses = {}
    for tokens in kept:
        if tokens[0] in ("input", "output", "inout", "wire"):
            continue
        for token in tokens:
            uses[token] = uses.get(token, 0) + 1

    # new ports of the rest, one a net, named after the first pin it reaches
    new_port = {}
    direction_of = {}
    buffered = []
    for module, name, parameters, connections in boxes:
        for pin, bits in connections.items():
            direction, width = box_pins[module][pin]
            for index, bit in enumerate(reversed(bits)):
                if "'" in bit or bit in new_port:
                    continue
                label = f"box_{plain(name)}_{pin}" + (f"_{index}" if width > 1 else "")
                if direction == "output":
                    if port_net(bit):
                        if ports[bit.split("[")[0]] != "output":
                            raise CutError(f"{name}.{pin} drives input port {bit}")
                        buffered.append((label, bit))
                        new_port[bit] = label
                        direction_of[label] = "input"
                    elif uses.get(bit):
                        new_port[bit] = label
                        direction_of[label] = "input"
                elif direction == "input":
                    if not port_net(bit):
                        new_port[bit] = label
                        direction_of[label] = "output"
                else:
                    raise CutError(f"{name}.{pin} is {direction}")

    # a net that reaches only boxes never enters the rest
    box_driven = set()
    for module, name, parameters, connections in boxes:
        for pin, bits in connections.items():
            if box_pins[module][pin][0] == "output":
                box_driven.update(bits)
    for bit, label in list(new_port.items()):
        if direction_of[label] == "output" and bit in box_driven:
            if uses.get(bit):
                direction_of[label] = "input"
            else:
                del new_port[bit]
                del direction_of[label]

    # the rest: nets renamed to their ports, the boxes gone
    renamed = {bit: label for bit, label in new_port.items() if not port_net(bit)}
    dropped_wires = set(renamed)
    out_lines = []
    port_list = re.search(r"\((.*)\)", header, re.DOTALL).group(1).strip()
    new_labels = sorted(direction_of)
    out_lines.append(f"module {args.top}({port_list}, {', '.join(new_labels)});")
    for label in new_labels:
        out_lines.append(f"  {direction_of[label]} {label};")
    for tokens in kept:
        if tokens[0] == "wire" and tokens[-1] in dropped_wires:
            continue
        words = [renamed.get(token, token) for token in tokens]
        out_lines.append("  " + " ".join(words[:-1] + [spaced(words[-1])]) + ";")
    for number, (label, port) in enumerate(buffered):
        out_lines.append(f"  {buffer_cell} box_feed_{number} ( .{buffer_in}({label}), .{buffer_out}({port}) );")
    out_lines.append("endmodule")

    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / f"{args.top}.v").write_text("\n".join(out_lines) + "\n")

    # the sub-modules as the joined netlist takes them back, with nets between
    # two of them named apart from the nets of the rest
    box_wires = {}
    for module, name, parameters, connections in boxes:
        for bits in connections.values():
            for bit in bits:
                if "'" not in bit and not port_net(bit) and bit not in renamed:
                    box_wires[bit] = f"box_net_{plain(bit)}"
    # The reference writes its black boxes without parameters, and the check
    # refuses an instance that has them, so they are left off here too.
    joined = [f"  wire {wire};" for wire in sorted(box_wires.values())]
    for module, name, parameters, connections in boxes:
        pins = ", ".join(
            f".{pin}({write_connection([renamed.get(bit, box_wires.get(bit, bit)) for bit in bits])})"
            for pin, bits in connections.items() if bits)
        joined.append(f"  {module} {name} ( {pins} );")
    (args.out / "instances.v").write_text("\n".join(joined) + "\n")

    with open(args.out / "ports.txt", "w") as listing:
        for bit, label in sorted(new_port.items(), key=lambda item: item[1]):
            listing.write(f"{direction_of[label]} {label} {bit}\n")
    inputs = sum(1 for label in new_labels if direction_of[label] == "input")
    print(f"cut: {len(boxes)} sub-modules out of {args.top}, {inputs} inputs and "
          f"{len(new_labels) - inputs} outputs added, {len(buffered)} output ports buffered")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CutError as error:
        print(f"cut: FAIL: {error}")
        sys.exit(1)
