#!/usr/bin/env python3
# =============================================================================
# body_stitch.py : routed body joined again to its hard blocks
# =============================================================================
# body_stitch.py UNIT.v BODY.v BOXES.v OUT.v --hard MODULE...
#   UNIT.v   netlist of the unit from synthesis, with one instance of each
#            hard block
#   BODY.v   routed netlist of the body run of the same unit
#   BOXES.v  port declarations of the hard blocks
#   OUT.v    the routed body as module UNIT_body and a top module UNIT with
#            the ports of UNIT.v, which holds the body and the hard block
#            instances of UNIT.v, wired as in synthesis
#
# A unit output that a block drives stays a port of the body run, undriven
# there, so that bit of the body is joined to a spare wire.

import argparse
import re
import sys

PLAIN_NAME = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*$")
BIT_NAME = re.compile(r"^(?P<base>.+)\[(?P<index>\d+)\]$")
RANGE = re.compile(r"^\[(?P<msb>-?\d+):(?P<lsb>-?\d+)\]$")
HARD_PREFIX = "hard."


class StitchError(Exception):
    pass


def tokens(text):
    """Verilog tokens of a netlist, comments dropped."""
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    text = re.sub(r"\(\*.*?\*\)", " ", text, flags=re.S)
    pattern = re.compile(r"\\\S+|\[[^\]]*\]|[A-Za-z_][A-Za-z0-9_$]*|\d+'[bdhoBDHO][0-9a-fA-FxzXZ_]+|\d+|\S")
    for match in pattern.finditer(text):
        word = match.group(0)
        if word.startswith("["):
            word = "[" + re.sub(r"\s+", "", word[1:-1]) + "]"
        yield word


def statements(text):
    """Statements of a netlist as lists of tokens, split at semicolons."""
    current = []
    for word in tokens(text):
        if word == ";":
            yield current
            current = []
        elif word == "endmodule":
            if current:
                raise StitchError(f"statement without semicolon before endmodule: {' '.join(current)}")
            yield ["endmodule"]
        else:
            current.append(word)
    if current:
        raise StitchError(f"unterminated statement: {' '.join(current[:8])}")


def name_of(word):
    return word[1:] if word.startswith("\\") else word


def verilog_name(name):
    return name if PLAIN_NAME.match(name) else f"\\{name} "


def read_modules(path):
    """Ports, declarations and instances of each module of a netlist."""
    text = open(path).read()
    modules = {}
    module = None
    for words in statements(text):
        if not words:
            continue
        head = words[0]
        if head == "module":
            if module is not None:
                raise StitchError(f"{path}: module {module['name']} has no endmodule")
            module = {"name": name_of(words[1]), "ports": [], "decls": {}, "directions": {},
                      "instances": []}
            modules[module["name"]] = module
            module["ports"] = [name_of(w) for w in words[2:] if w not in "(),"]
        elif module is None:
            raise StitchError(f"{path}: statement outside a module: {' '.join(words[:8])}")
        elif head == "endmodule":
            module = None
        elif head in ("input", "output", "inout", "wire"):
            width = None
            rest = words[1:]
            if rest and rest[0].startswith("["):
                match = RANGE.match(rest[0])
                if not match:
                    raise StitchError(f"{path}: unparsed range {rest[0]}")
                width = (int(match.group("msb")), int(match.group("lsb")))
                rest = rest[1:]
            for word in rest:
                if word == ",":
                    continue
                name = name_of(word)
                module["decls"][name] = width
                if head != "wire":
                    module["directions"][name] = head
        elif head == "assign":
            module.setdefault("assigns", []).append(words)
        else:
            if len(words) < 3 or words[2] != "(":
                raise StitchError(f"{path}: unparsed statement: {' '.join(words[:8])}")
            module["instances"].append(words)
    if module is not None:
        raise StitchError(f"{path}: module {module['name']} has no endmodule")
    if not modules:
        raise StitchError(f"{path}: no module")
    return text, modules


def read_module(path):
    """The only module of a netlist."""
    text, modules = read_modules(path)
    if len(modules) != 1:
        raise StitchError(f"{path}: more than one module")
    return text, next(iter(modules.values()))


def connections_of(words):
    """Pin and expression tokens of each connection of an instance."""
    pins = {}
    position = 3
    while position < len(words) and words[position] != ")":
        if words[position] == ",":
            position += 1
            continue
        if words[position] != "." or words[position + 2] != "(":
            raise StitchError(f"instance {words[1]}: unparsed connection near {' '.join(words[position:position + 4])}")
        pin = name_of(words[position + 1])
        depth = 1
        end = position + 3
        while depth:
            if words[end] == "(":
                depth += 1
            elif words[end] == ")":
                depth -= 1
            end += 1
        pins[pin] = words[position + 3:end - 1]
        position = end
    return pins


def expression_bits(unit, words):
    """Net bits of a connection, as (name, index) with index None for a
    scalar net; constants give no bit."""
    result = []
    position = 0
    while position < len(words):
        word = words[position]
        position += 1
        if word in ("{", "}", ","):
            continue
        if re.match(r"\d+'", word):
            continue
        name = name_of(word)
        if name not in unit["decls"]:
            raise StitchError(f"connection to {name}, which the unit does not declare")
        width = unit["decls"][name]
        select = words[position] if position < len(words) and words[position].startswith("[") else None
        if select:
            position += 1
            match = RANGE.match(select)
            if match:
                result += [(name, bit) for bit in bits((int(match.group("msb")), int(match.group("lsb"))))]
            else:
                result.append((name, int(select[1:-1])))
        elif width is None:
            result.append((name, None))
        else:
            result += [(name, bit) for bit in bits(width)]
    return result


def instance_text(words):
    """An instance statement written back from its tokens."""
    out = []
    for word in words:
        if word.startswith("\\"):
            out.append(word + " ")
        else:
            out.append(word)
    line = ""
    for word in out:
        if word in ("(", ")", ",", "{", "}", ".") or line.endswith(("(", ".", "{")) or not line:
            line += word
        else:
            line += " " + word
    return "  " + line + ";\n"


def net_expression(unit, name):
    """Verilog expression in the unit netlist of a net named as the router
    names it (a bus bit as base[index])."""
    if name in unit["decls"] and unit["decls"][name] is None:
        return verilog_name(name)
    match = BIT_NAME.match(name)
    if match:
        base = match.group("base").replace("\\[", "[").replace("\\]", "]")
        index = int(match.group("index"))
        width = unit["decls"].get(base)
        if width is not None and min(width) <= index <= max(width):
            return f"{verilog_name(base)}[{index}]"
    plain = name.replace("\\[", "[").replace("\\]", "]")
    if plain != name and plain in unit["decls"] and unit["decls"][plain] is None:
        return verilog_name(plain)
    raise StitchError(f"net {name} of the body is not a net of the unit netlist")


def bits(width):
    msb, lsb = width
    step = -1 if msb >= lsb else 1
    return list(range(msb, lsb + step, step))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("body")
    parser.add_argument("boxes")
    parser.add_argument("out")
    parser.add_argument("--hard", nargs="+", required=True)
    args = parser.parse_args()

    try:
        _, unit = read_module(args.unit)
        body_text, body = read_module(args.body)
        _, boxes = read_modules(args.boxes)
    except (OSError, StitchError) as error:
        sys.exit(f"body_stitch: {error}")
    if unit.get("assigns"):
        sys.exit(f"body_stitch: {args.unit} holds assign statements, which are not handled")
    if body["name"] != unit["name"]:
        sys.exit(f"body_stitch: body module {body['name']} is not unit {unit['name']}")
    top = unit["name"]

    blocks = [words for words in unit["instances"] if name_of(words[0]) in args.hard]
    found = {name_of(words[0]) for words in blocks}
    missing = sorted(set(args.hard) - found)
    if missing:
        sys.exit(f"body_stitch: no instance of {', '.join(missing)} in {args.unit}")

    # Unit nets that the blocks drive
    block_driven = set()
    try:
        for words in blocks:
            box = boxes.get(name_of(words[0]))
            if box is None:
                raise StitchError(f"no box declaration of {name_of(words[0])} in {args.boxes}")
            for pin, expression in connections_of(words).items():
                if pin not in box["directions"]:
                    raise StitchError(f"box {box['name']} has no pin {pin}")
                if box["directions"][pin] == "output":
                    block_driven.update(expression_bits(unit, expression))
    except (IndexError, ValueError, StitchError) as error:
        sys.exit(f"body_stitch: {error}")

    # Body ports
    connections = []
    hard_ports = 0
    spares = []
    try:
        for port in body["ports"]:
            width = body["decls"].get(port, "missing")
            if width == "missing":
                raise StitchError(f"body port {port} has no declaration")
            if port.startswith(HARD_PREFIX):
                hard_ports += 1
                net = port[len(HARD_PREFIX):]
                if width is None:
                    expression = net_expression(unit, net)
                else:
                    parts = [net_expression(unit, f"{net}[{bit}]") for bit in bits(width)]
                    expression = "{" + ", ".join(parts) + "}"
            else:
                if port not in unit["directions"]:
                    raise StitchError(f"body port {port} is no port of the unit")
                if unit["decls"][port] != width:
                    raise StitchError(f"port {port} has another width in the body")
                if unit["directions"][port] != body["directions"][port]:
                    raise StitchError(f"port {port} has another direction in the body")
                port_bits = [(port, None)] if width is None else [(port, bit) for bit in bits(width)]
                driven = [bit in block_driven for bit in port_bits]
                if body["directions"][port] == "output" and any(driven):
                    parts = []
                    for (name, index), by_block in zip(port_bits, driven):
                        if by_block:
                            spares.append(f"spare.{name}" + ("" if index is None else f"[{index}]"))
                            parts.append(verilog_name(spares[-1]))
                        else:
                            parts.append(verilog_name(name) + ("" if index is None else f"[{index}]"))
                    expression = parts[0] if width is None else "{" + ", ".join(parts) + "}"
                else:
                    expression = verilog_name(port)
            connections.append(f"    .{verilog_name(port)}({expression})")
    except StitchError as error:
        sys.exit(f"body_stitch: {error}")
    if hard_ports == 0:
        sys.exit("body_stitch: the body has no port to a hard block")

    # Output
    header = re.search(r"module\s+(\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*)", body_text)
    body_module = body_text[:header.start()] + f"module {top}_body " + body_text[header.end():]
    with open(args.out, "w") as out:
        out.write(f"// generated by body_stitch.py from {args.unit} and {args.body}\n")
        out.write(body_module.rstrip() + "\n\n")
        out.write(f"module {top} (" + ",\n    ".join(verilog_name(p) for p in unit["ports"]) + ");\n")
        for name, width in unit["decls"].items():
            kind = unit["directions"].get(name, "wire")
            bus = "" if width is None else f"[{width[0]}:{width[1]}] "
            out.write(f"  {kind} {bus}{verilog_name(name)};\n")
        for name in spares:
            out.write(f"  wire {verilog_name(name)};\n")
        out.write(f"\n  {verilog_name(top + '_body')} body (\n" + ",\n".join(connections) + ");\n\n")
        for words in blocks:
            out.write(instance_text(words))
        out.write("endmodule\n")
    print(f"body_stitch: {len(connections)} body ports, {hard_ports} of them to hard blocks, "
          f"{len(blocks)} hard block instances, {len(spares)} body outputs that a block drives "
          f"left on spare wires")


if __name__ == "__main__":
    main()
