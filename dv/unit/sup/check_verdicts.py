#!/usr/bin/env python3
# =============================================================================
# check_verdicts.py : supervisor verdict trace against the reference model
# =============================================================================
"""Replay the verdict trace of the supervisor testbench. Exits 1 on a
verdict or reference that differs, an unknown record, or a trace without
an accepted, a held and a rejected set."""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "dv" / "model"))
from tdpd_model import supervisor  # noqa: E402


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def check_trace(path):
    """Count the lines of the trace where the design differs from the model."""
    refs = supervisor.References()
    errors = 0
    verdicts = {"accept": 0, "hold": 0, "reject": 0}
    events = {"reset": refs.reset, "cold": refs.cold_start, "start": refs.start,
              "apply": refs.apply, "swap": refs.swap, "rollback": refs.rollback}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        kind, args = fields[0], fields[1:]
        if kind in events:
            events[kind]()
        elif kind == "baseline":
            err, ref, margin = int(args[0], 16), int(args[1], 16), int(args[2], 16)
            refs.take_baseline(supervisor.nmse_word(err, ref), margin)
        elif kind == "verify":
            err, ref = int(args[0], 16), int(args[1], 16)
            margin, recheck_margin = int(args[2], 16), int(args[3], 16)
            accept_level = signed16(int(args[4], 16))
            apply_pending = args[5] == "1"
            got, best, level = args[6], signed16(int(args[7], 16)), signed16(int(args[8], 16))
            n = supervisor.nmse_word(err, ref)
            if (best, level) != (refs.best, refs.level):
                print(f"line {number}: references best {best} level {level}, "
                      f"expected {refs.best} {refs.level}")
                errors += 1
            want = refs.verdict(n, margin, recheck_margin, accept_level, apply_pending)
            verdicts[want] += 1
            if got != want:
                print(f"line {number}: NMSE {n}: verdict {got}, expected {want}")
                errors += 1
        else:
            print(f"line {number}: unknown record {line!r}")
            errors += 1
    print("verdicts: %(accept)d accepted, %(hold)d held, %(reject)d rejected" % verdicts)
    if not all(verdicts.values()):
        print("the trace lacks a verdict of some kind")
        errors += 1
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("trace", type=Path)
    args = parser.parse_args()
    errors = check_trace(args.trace)
    print(f"{errors} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
