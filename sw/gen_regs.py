#!/usr/bin/env python3
# =============================================================================
# gen_regs.py : register map reader and header generator
# =============================================================================

import argparse
import csv
import os
import sys
from dataclasses import dataclass, field

HERE = os.path.dirname(os.path.abspath(__file__))
SOURCE = os.path.join(HERE, "tdpd_regs.csv")
HEADER = os.path.join(HERE, "tdpd_regs.h")
ACCESS = ("RO", "RW", "WO", "W1C", "RC", "RO/W1C", "RSVD")
SMALL_ARRAY = 8


@dataclass
class Row:
    line: int
    kind: str
    window: str
    register: str
    field: str
    symbol: str
    offset: str
    bits: str
    count: str
    stride: str
    access: str
    value: str
    range: str
    description: str


@dataclass
class Register:
    window: str
    name: str
    symbol: str
    offset: int
    hi: int
    lo: int
    count: int
    stride: int
    access: str
    reset: object
    low: object
    high: object
    description: str
    reset_hex: bool = True
    fields: list = field(default_factory=list)

    @property
    def mask(self):
        return ((1 << (self.hi + 1)) - 1) & ~((1 << self.lo) - 1)


@dataclass
class Field:
    register: Register
    name: str
    symbol: str
    hi: int
    lo: int
    access: str
    reset: object
    description: str

    @property
    def mask(self):
        return ((1 << (self.hi + 1)) - 1) & ~((1 << self.lo) - 1)


class MapError(Exception):
    pass


class RegisterMap:
    def __init__(self):
        self.windows = {}
        self.window_text = {}
        self.registers = []
        self.events = []
        self.values = []
        self.consts = []
        self.macros = []
        self.symbols = {}
        self.spelling = {}
        self.order = []

    def define(self, symbol, value, row):
        if symbol in self.symbols:
            raise MapError("line %d: symbol %s defined twice" % (row.line, symbol))
        self.symbols[symbol] = value

    def register(self, window, name):
        for reg in self.registers:
            if reg.window == window and reg.name == name:
                return reg
        return None

    def address(self, reg, index=0):
        return self.windows[reg.window] + reg.offset + reg.stride * index


# -----------------------------------------------------------------------------
# Names of a register and a field, as the header defines them
# -----------------------------------------------------------------------------
def register_names(reg):
    names = []
    if reg.count == 1:
        names.append((reg.symbol, reg.offset))
    else:
        if reg.count <= SMALL_ARRAY:
            names += [("%s%d" % (reg.symbol, index), reg.offset + reg.stride * index)
                      for index in range(reg.count)]
        names.append((reg.symbol + "_ENTRIES", reg.count))
    if reg.reset is not None:
        names.append((reg.symbol + "_RESET", reg.reset))
    if not reg.fields and (reg.hi, reg.lo) != (31, 0):
        names.append((reg.symbol + "_MASK", reg.mask))
    if reg.low is not None:
        names += [(reg.symbol + "_MIN", reg.low), (reg.symbol + "_MAX", reg.high)]
    return names


def field_names(item):
    if item.hi == item.lo:
        return [(item.symbol, 1 << item.lo)]
    return [(item.symbol + "_SHIFT", item.lo), (item.symbol + "_MASK", item.mask)]


# -----------------------------------------------------------------------------
# Reading
# -----------------------------------------------------------------------------
def number(text, row, what):
    try:
        return int(text, 0)
    except ValueError:
        raise MapError("line %d: %s %r is not a number" % (row.line, what, text)) from None


def bit_range(text, row):
    if not text:
        raise MapError("line %d: no bits" % row.line)
    parts = text.split(":")
    hi = number(parts[0], row, "bit")
    lo = number(parts[-1], row, "bit")
    if not 0 <= lo <= hi <= 31:
        raise MapError("line %d: bits %s out of order or past 31" % (row.line, text))
    return hi, lo


def read_rows(path):
    with open(path, newline="") as handle:
        lines = [(number, text) for number, text in enumerate(handle, 1)
                 if text.strip() and not text.lstrip().startswith("#")]
    reader = csv.reader([text for _, text in lines])
    header = next(reader)
    if header != list(Row.__dataclass_fields__)[1:]:
        raise MapError("unexpected columns %s" % header)
    rows = []
    for (line, _), cells in zip(lines[1:], reader):
        if len(cells) != len(header):
            raise MapError("line %d: %d cells, %d expected" % (line, len(cells), len(header)))
        rows.append(Row(line, *[cell.strip() for cell in cells]))
    return rows


def load(path=SOURCE):
    regmap = RegisterMap()
    for row in read_rows(path):
        if row.kind not in READERS:
            raise MapError("line %d: unknown kind %s" % (row.line, row.kind))
        READERS[row.kind](regmap, row)
    check(regmap)
    return regmap


def _window(regmap, row):
    base = number(row.offset, row, "base")
    if base & 0xFFFF or row.window in regmap.windows:
        raise MapError("line %d: bad or repeated window %s" % (row.line, row.window))
    regmap.windows[row.window] = base
    regmap.window_text[row.window] = row.description
    regmap.define(row.symbol or "WIN_" + row.window, base, row)


def _section(regmap, row):
    regmap.order.append(("section", row.description))


def _reg(regmap, row):
    if row.window not in regmap.windows:
        raise MapError("line %d: unknown window %s" % (row.line, row.window))
    if row.access not in ACCESS:
        raise MapError("line %d: unknown access %s" % (row.line, row.access))
    hi, lo = bit_range(row.bits, row)
    low = high = None
    if row.range:
        low, high = (number(part, row, "range") for part in row.range.split(".."))
    reg = Register(window=row.window, name=row.register, symbol=row.symbol or row.register,
                   offset=number(row.offset, row, "offset"), hi=hi, lo=lo,
                   count=number(row.count, row, "count") if row.count else 1,
                   stride=number(row.stride, row, "stride") if row.stride else 0,
                   access=row.access, reset=number(row.value, row, "reset") if row.value else None,
                   low=low, high=high, description=row.description,
                   reset_hex=row.value.lower().startswith("0x"))
    if reg.offset & 3 or reg.offset > 0xFFFF:
        raise MapError("line %d: offset %s not a word of the window" % (row.line, row.offset))
    if regmap.register(row.window, row.register):
        raise MapError("line %d: register %s repeated in %s" % (row.line, row.register, row.window))
    regmap.registers.append(reg)
    for name, value in register_names(reg):
        regmap.define(name, value, row)
    regmap.order.append(("reg", reg))


def _field(regmap, row):
    reg = regmap.register(row.window, row.register)
    if reg is None:
        raise MapError("line %d: field of unknown register %s" % (row.line, row.register))
    hi, lo = bit_range(row.bits, row)
    item = Field(register=reg, name=row.field, symbol=row.symbol or reg.symbol + "_" + row.field,
                 hi=hi, lo=lo, access=row.access or reg.access,
                 reset=number(row.value, row, "reset") if row.value else None,
                 description=row.description)
    if not reg.fields and reg.symbol + "_MASK" in regmap.symbols:
        del regmap.symbols[reg.symbol + "_MASK"]
    reg.fields.append(item)
    for name, value in field_names(item):
        regmap.define(name, value, row)


def _event(regmap, row):
    if row.window not in regmap.windows:
        raise MapError("line %d: unknown window %s" % (row.line, row.window))
    event = number(row.bits, row, "event")
    if not 0 <= event <= 7:
        raise MapError("line %d: event %d past 7" % (row.line, event))
    prefix = "EVENT_" if row.window == "GLOBAL" else "EVENT_%s_" % row.window
    symbol = row.symbol or prefix + row.field
    window = regmap.windows[row.window] >> 16
    regmap.define(symbol, event, row)
    regmap.events.append((symbol, window, event, row.field, row.description))
    regmap.order.append(("event", regmap.events[-1]))


def _value(regmap, row):
    if not row.symbol:
        raise MapError("line %d: a value needs a symbol" % row.line)
    regmap.define(row.symbol, number(row.value, row, "value"), row)
    regmap.values.append((row.symbol, number(row.value, row, "value"), row))


def spelled_hex(regmap, symbol):
    return regmap.spelling.get(symbol, "").lower().startswith("0x")


def _const(regmap, row):
    regmap.spelling[row.symbol] = row.value
    if row.value in regmap.symbols:
        value = row.value
        regmap.define(row.symbol, regmap.symbols[value], row)
    else:
        value = number(row.value, row, "value")
        regmap.define(row.symbol, value, row)
    regmap.consts.append((row.symbol, value, row.description))
    regmap.order.append(("const", regmap.consts[-1]))


def _macro(regmap, row):
    regmap.macros.append((row.symbol, row.value, row.description))
    regmap.order.append(("macro", regmap.macros[-1]))


READERS = {"section": _section, "window": _window, "reg": _reg, "field": _field, "event": _event,
           "value": _value, "const": _const, "macro": _macro}


# -----------------------------------------------------------------------------
# Consistency of the tables
# -----------------------------------------------------------------------------
def check(regmap):
    problems = []
    for window in regmap.windows:
        words = {}
        for reg in [r for r in regmap.registers if r.window == window]:
            for index in range(reg.count):
                offset = reg.offset + reg.stride * index
                if offset in words:
                    problems.append("%s: %s and %s share offset 0x%X"
                                    % (window, words[offset], reg.name, offset))
                words[offset] = reg.name
    for reg in regmap.registers:
        taken = 0
        for item in reg.fields:
            if item.mask & taken:
                problems.append("%s.%s overlaps another field" % (reg.name, item.name))
            if item.mask & ~reg.mask:
                problems.append("%s.%s lies outside bits %d:%d" % (reg.name, item.name, reg.hi, reg.lo))
            taken |= item.mask
        resets = [item for item in reg.fields if item.reset is not None]
        if reg.reset is not None and resets and len(resets) == len(reg.fields):
            composed = sum(item.reset << item.lo for item in resets)
            if composed != reg.reset:
                problems.append("%s: reset 0x%X, fields give 0x%X" % (reg.name, reg.reset, composed))
        if reg.reset is not None and reg.reset & ~reg.mask:
            problems.append("%s: reset 0x%X outside bits %d:%d" % (reg.name, reg.reset, reg.hi, reg.lo))
        if reg.low is not None and reg.reset is not None and not reg.low <= reg.reset <= reg.high:
            problems.append("%s: reset %d outside %d..%d" % (reg.name, reg.reset, reg.low, reg.high))
    for symbol, value, _ in regmap.consts:
        if isinstance(value, str) and value not in regmap.symbols:
            problems.append("%s names no symbol" % symbol)
    if problems:
        raise MapError("\n".join(problems))


# -----------------------------------------------------------------------------
# Header
# -----------------------------------------------------------------------------
NAME_COLUMN = 44
VALUE_COLUMN = 58


def define(name, value, comment=""):
    text = ("#define TDPD_%s" % name).ljust(NAME_COLUMN - 1) + " " + value
    if comment:
        text = text.ljust(VALUE_COLUMN - 1) + " /* %s */" % comment
    return text


def hex_value(value, digits=None):
    digits = digits or (5 if value > 0xFFFF else 4 if value > 0xFFF else 3)
    return "0x%0*Xu" % (digits, value)


def title(text):
    rule = " * " + "-" * 76
    return ["", "/* " + "-" * 76, " * " + text, rule[:-1] + "-", " */"]


def c_value(name, value, reg=None):
    # a range below zero is compared as a signed int, so neither bound is unsigned
    if name.endswith(("_MIN", "_MAX")) and reg is not None and reg.low < 0:
        return "(%d)" % value if value < 0 else "%d" % value
    if name.endswith(("_SHIFT", "_ENTRIES", "_MIN", "_MAX")):
        return "%du" % value
    if name.endswith("_RESET") and not reg.reset_hex:
        return "%du" % value
    if name.endswith(("_MASK", "_RESET")):
        return hex_value(value, 8 if value > 0xFFFF else None)
    return hex_value(value)


def register_lines(regmap, reg):
    lines = []
    if reg.count > 1:
        lines.append(define("%s(n)" % reg.symbol, "(%s + %du * (n))" % (hex_value(reg.offset), reg.stride),
                            reg.description))
    for name, value in register_names(reg):
        if name == reg.symbol:
            lines.append(define(name, hex_value(value), reg.description))
        elif name.endswith(("_RESET", "_MASK", "_ENTRIES", "_MIN", "_MAX")):
            lines.append(define(name, c_value(name, value, reg)))
        else:
            lines.append(define(name, hex_value(value)))
    for item in reg.fields:
        for name, value in field_names(item):
            text = "(1u << %d)" % item.lo if name == item.symbol else c_value(name, value)
            lines.append(define(name, text))
    for symbol, value, row in regmap.values:
        if row.window == reg.window and row.register == reg.name:
            lines.append(define(symbol, "%du" % value, row.description))
    return lines


def header(regmap, source_name, generator_name):
    out = [
        "/* " + "=" * 76,
        " * tdpd_regs.h : Tamarisk-DPD register offsets and fields",
        " * " + "=" * 76,
        " * Generated by %s from %s. Edit the source and run the" % (generator_name, source_name),
        " * generator again.",
        " */",
        "",
        "#ifndef TDPD_REGS_H",
        "#define TDPD_REGS_H",
    ]
    out += title("Window bases (byte offsets from the block base)")
    for window, base in regmap.windows.items():
        out.append(define("WIN_" + window, hex_value(base, 5), regmap.window_text[window]))

    previous = None
    for kind, item in regmap.order:
        if kind == "section":
            out += title(item)
        elif kind == "reg":
            out.append("")
            out += register_lines(regmap, item)
        elif kind == "event":
            symbol, window_index, event, _, description = item
            if previous != "event":
                out.append("")
                out.append("/* events of window %d, in IRQ_STATUS%d */" % (window_index, window_index // 4))
            out.append(define(symbol, "%du" % event, description))
        elif kind == "const":
            symbol, value, description = item
            if isinstance(value, str):
                text = "TDPD_" + value
            else:
                text = hex_value(value) if spelled_hex(regmap, symbol) else "%du" % value
            if previous not in ("const", "macro"):
                out.append("")
            out.append(define(symbol, text, description))
        elif kind == "macro":
            symbol, expression, description = item
            if previous not in ("const", "macro"):
                out.append("")
            out.append(define(symbol, expression, description))
        previous = kind
    out += ["", "#endif /* TDPD_REGS_H */", ""]
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description="Write the register header from the register map.")
    parser.add_argument("--source", default=SOURCE)
    parser.add_argument("--out", default=HEADER)
    parser.add_argument("--check", action="store_true", help="fail when the header is not up to date")
    args = parser.parse_args()
    try:
        regmap = load(args.source)
    except MapError as error:
        print("gen_regs: %s" % error, file=sys.stderr)
        return 1
    text = header(regmap, "sw/" + os.path.basename(args.source), "sw/" + os.path.basename(sys.argv[0]))
    if args.check:
        with open(args.out) as handle:
            if handle.read() != text:
                print("gen_regs: %s is not up to date" % args.out, file=sys.stderr)
                return 1
        return 0
    with open(args.out, "w") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
