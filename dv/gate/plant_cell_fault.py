#!/usr/bin/env python3
# =============================================================================
# plant_cell_fault.py : swap one AND cell for an OR in a netlist copy
# =============================================================================

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser(description="Plant one cell fault in a copy of a netlist.")
    parser.add_argument("source")
    parser.add_argument("target")
    parser.add_argument("--index", type=int, default=100, help="which AND2 instance, counted from 0")
    args = parser.parse_args()

    with open(args.source) as handle:
        text = handle.read()
    sites = [match.start() for match in re.finditer(r"\bAND2x2_ASAP7_75t_R\b", text)]
    if len(sites) <= args.index:
        print("only %d AND2 cells, none at index %d" % (len(sites), args.index), file=sys.stderr)
        return 1
    site = sites[args.index]
    text = text[:site] + "OR2x2_ASAP7_75t_R " + text[site + len("AND2x2_ASAP7_75t_R"):]
    with open(args.target, "w") as handle:
        handle.write(text)
    name = text[site:].split("\n", 1)[0]
    print("planted: %s" % name.strip())
    return 0


if __name__ == "__main__":
    sys.exit(main())
