#!/usr/bin/env python3
# =============================================================================
# plant_cell_fault.py : swap one AND cell for an OR in a netlist copy
# =============================================================================

import argparse
import re
import sys

AND_CELL = "AND2x2_ASAP7_75t_R"
OR_CELL = "OR2x2_ASAP7_75t_R"


def output_ports(text):
    ports = set()
    for match in re.finditer(r"^\s*output\s+(?:\[[^\]]*\]\s*)?(\\\S+|\w+)\s*;", text, re.M):
        ports.add(match.group(1))
    return ports


def pick_site(text):
    """The first AND cell that drives an output port, else the first AND cell.

    A cell at a port shows its fault in the same cycle, so the check needs no
    deep sequence to find it.
    """
    ports = output_ports(text)
    first = None
    pattern = r"^\s*%s\s+(\S+)\s*\((.*?)\);" % AND_CELL
    for match in re.finditer(pattern, text, re.M | re.S):
        if first is None:
            first = match
        pin = re.search(r"\.Y\(\s*(\\\S+|\w+)", match.group(2))
        if pin and pin.group(1) in ports:
            return match
    return first


def main():
    parser = argparse.ArgumentParser(description="Plant one cell fault in a copy of a netlist.")
    parser.add_argument("source")
    parser.add_argument("target")
    args = parser.parse_args()

    with open(args.source) as handle:
        text = handle.read()
    site = pick_site(text)
    if site is None:
        print("no %s in %s" % (AND_CELL, args.source), file=sys.stderr)
        return 1
    start = text.index(AND_CELL, site.start())
    text = text[:start] + OR_CELL + text[start + len(AND_CELL):]
    with open(args.target, "w") as handle:
        handle.write(text)
    print("planted: %s %s" % (OR_CELL, site.group(1)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
