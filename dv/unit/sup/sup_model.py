#!/usr/bin/env python3
# =============================================================================
# sup_model.py : supervisor NMSE arithmetic model and test vectors
# =============================================================================
"""Bit-exact model of the supervisor NMSE in dB with 8 fraction bits, and of
the verdict on a set and the references it is judged against.

Written from the Supervisor section of the specification. Run as a script to
write a vector file for the NMSE unit testbench, or with --check to replay the
verdict trace of the supervisor testbench.
"""

import argparse
import math
import random
from pathlib import Path

NMSE_MAX = 0x7FFF
NMSE_MIN = -0x8000
DB_PER_OCTAVE = 197283


def table(i: int) -> int:
    return math.floor(65536 * math.log2(1 + i / 256) + 0.5)


def log2_fixed(e: int) -> int:
    """log2 of a positive 48-bit sum with 16 fraction bits."""
    p = e.bit_length() - 1
    m = (e << (47 - p)) & ((1 << 48) - 1)
    i = (m >> 39) & 0xFF
    f = (m >> 31) & 0xFF
    t0 = table(i)
    slope = table(i + 1) - t0
    return (p << 16) + t0 + ((f * slope) >> 8)


def nmse(err: int, ref: int) -> int:
    if ref == 0:
        return NMSE_MAX
    if err == 0:
        return NMSE_MIN
    d = log2_fixed(err) - log2_fixed(ref)
    db = (d * DB_PER_OCTAVE + (1 << 23)) >> 24
    return max(NMSE_MIN, min(NMSE_MAX, db))


# -----------------------------------------------------------------------------
# Verdict and references
# -----------------------------------------------------------------------------
def signed16(value: int) -> int:
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


class References:
    """N_best, N_level, the pending baseline and the recheck flag."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.best_known = False
        self.best = NMSE_MAX
        self.level = NMSE_MAX
        self.baseline = True
        self.kept = False
        self.recheck = False

    def cold_start(self):
        self.best_known = False
        self.best = NMSE_MAX
        self.level = NMSE_MAX
        self.baseline = True
        self.kept = False

    def start(self):
        if not self.best_known:
            self.baseline = True
            self.kept = False

    def apply(self):
        self.baseline = True
        self.kept = False

    def swap(self):
        # a firmware swap puts a verified set on air, so no set is held
        self.best_known = False
        self.best = NMSE_MAX
        self.level = NMSE_MAX
        self.recheck = False

    def rollback(self):
        self.baseline = True
        self.kept = self.best_known
        self.recheck = False

    def take_baseline(self, n: int, margin: int):
        self.baseline = False
        if not self.kept or n > self.best + margin:
            self.best = n
            self.level = n
        self.best_known = True

    def verdict(self, n: int, margin: int, recheck_margin: int, accept_level: int,
                apply_pending: bool) -> str:
        """Outcome of a verifying capture: accept, hold or reject."""
        accept = (not self.best_known or n <= accept_level
                  or n <= min(self.level + margin, self.best + 2 * margin))
        if accept:
            self.level = self.level + ((n - self.level) >> 2) if self.best_known else n
            self.best = min(self.best, n)
            self.best_known = True
            self.recheck = False
            return "accept"
        if (recheck_margin != 0 and n <= self.level + recheck_margin and not self.recheck
                and not apply_pending):
            self.recheck = True
            return "hold"
        return "reject"


def check_trace(path: Path) -> int:
    """Replay a verdict trace and count the lines where the design differs."""
    refs = References()
    errors = 0
    verdicts = {"accept": 0, "hold": 0, "reject": 0}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        kind, args = fields[0], fields[1:]
        if kind == "reset":
            refs.reset()
        elif kind == "cold":
            refs.cold_start()
        elif kind == "start":
            refs.start()
        elif kind == "apply":
            refs.apply()
        elif kind == "swap":
            refs.swap()
        elif kind == "rollback":
            refs.rollback()
        elif kind == "baseline":
            err, ref, margin = int(args[0], 16), int(args[1], 16), int(args[2], 16)
            refs.take_baseline(nmse(err, ref), margin)
        elif kind == "verify":
            err, ref = int(args[0], 16), int(args[1], 16)
            margin, recheck_margin = int(args[2], 16), int(args[3], 16)
            accept_level = signed16(int(args[4], 16))
            apply_pending = args[5] == "1"
            got, best, level = args[6], signed16(int(args[7], 16)), signed16(int(args[8], 16))
            n = nmse(err, ref)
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
    if sum(verdicts.values()) == 0 or verdicts["hold"] == 0:
        print("trace holds no verdict of every kind")
        errors += 1
    return errors


def energies_for(db: float, ref: int) -> int:
    """err such that 10 log10(err / ref) is close to db."""
    return max(1, round(ref * 10 ** (db / 10)))


def vectors(count: int, seed: int):
    rng = random.Random(seed)
    fixed = [
        (0, 0), (0, 1), (1, 0), (1, 1), (1, (1 << 48) - 1), ((1 << 48) - 1, 1),
        ((1 << 48) - 1, (1 << 48) - 1), (1 << 47, 1 << 20), (3, 2), (255, 256),
    ]
    for err, ref in fixed:
        yield err, ref
    for _ in range(count):
        kind = rng.randrange(3)
        if kind == 0:
            err = rng.randrange(1 << rng.randrange(1, 49))
            ref = rng.randrange(1 << rng.randrange(1, 49))
        else:
            ref = rng.randrange(1 << 30, 1 << 46)
            err = min((1 << 48) - 1, energies_for(rng.uniform(-60, 10), ref))
        yield err, ref


def main() -> None:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path)
    parser.add_argument("--check", type=Path, help="verdict trace of the supervisor testbench")
    parser.add_argument("--count", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.check:
        errors = check_trace(args.check)
        print(f"{errors} errors")
        raise SystemExit(1 if errors else 0)
    if not args.out:
        parser.error("--out or --check is required")
    worst = 0.0
    lines = []
    for err, ref in vectors(args.count, args.seed):
        n = nmse(err, ref)
        lines.append(f"{err:012x} {ref:012x} {n & 0xFFFF:04x}")
        if err and ref and NMSE_MIN < n < NMSE_MAX:
            worst = max(worst, abs(n / 256 - 10 * math.log10(err / ref)))
    args.out.write_text("\n".join(lines) + "\n")
    print(f"{len(lines)} vectors, worst error against float {worst:.5f} dB")


if __name__ == "__main__":
    main()
