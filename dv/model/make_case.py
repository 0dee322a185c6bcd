#!/usr/bin/env python3
# =============================================================================
# make_case.py : build one top-level case folder
# =============================================================================

import argparse
import os
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "tests"))

from cases import CASES  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description="Build a top-level case folder.")
    parser.add_argument("case", help="case name, 'list' or 'all'")
    parser.add_argument("outdir", nargs="?")
    parser.add_argument("--seed", type=int, default=None)
    args = parser.parse_args()

    if args.case == "list":
        for name, entry in CASES.items():
            print("%-28s %s" % (name, entry.description))
        return 0
    if args.case == "all":
        if args.outdir is None:
            parser.error("outdir is required")
        for name in CASES:
            build(name, CASES[name], os.path.join(args.outdir, name), args.seed)
        return 0
    if args.case not in CASES:
        print("unknown case %s" % args.case, file=sys.stderr)
        return 2
    if args.outdir is None:
        parser.error("outdir is required")

    build(args.case, CASES[args.case], args.outdir, args.seed)
    return 0


def build(name, entry, outdir, seed=None):
    seed = entry.seed if seed is None else seed
    start = time.time()
    case = entry.build(name, seed)
    case.finish()
    case.write_folder(outdir)
    print("CASE %s seed %d: %d lines, %d commands, %.1f s"
          % (name, seed, len(case.valid), len(case.commands), time.time() - start))
    for key, value in case.figures.items():
        print("  %s: %s" % (key, value))


if __name__ == "__main__":
    sys.exit(main())
