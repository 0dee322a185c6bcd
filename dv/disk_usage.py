#!/usr/bin/env python3
# =============================================================================
# disk_usage.py : disk space of the build folder by kind of job
# =============================================================================
import argparse
import os
import pathlib
import sys
import time

# kind of a file by its folder under the build folder, first match wins
KINDS = [
    ("tests", "test"),
    ("coverage builds", "cov/bin"),
    ("coverage runs", "cov/run"),
    ("planted faults", "mutants"),
    ("proofs", "formal"),
    ("simulator cache", "sim-cache"),
]
OTHER = "other"


def walk(folder, seen):
    """Bytes on disk under folder. A file with several hard links counts
    once, in the first folder that holds it."""
    total = 0
    stack = [folder]
    while stack:
        current = stack.pop()
        try:
            entries = list(os.scandir(current))
        except OSError:
            continue
        for entry in entries:
            try:
                info = entry.stat(follow_symlinks=False)
            except OSError:
                continue
            if entry.is_dir(follow_symlinks=False):
                stack.append(entry.path)
            key = (info.st_dev, info.st_ino)
            if key not in seen:
                seen.add(key)
                total += info.st_blocks * 512
    return total


def measure(build):
    seen = set()
    sizes = {}
    for name, path in KINDS:
        sizes[name] = walk(build / path, seen)
    sizes[OTHER] = walk(build, seen)
    return sizes


def sample(args):
    build = pathlib.Path(args.build)
    with open(args.log, "a") as log:
        while True:
            sizes = measure(build)
            log.write(f"{int(time.time())} " + " ".join(str(sizes[name]) for name, _ in KINDS)
                      + f" {sizes[OTHER]}\n")
            log.flush()
            if args.once:
                return 0
            time.sleep(args.every)


def gigabytes(value):
    return f"{value / 1e9:8.2f}"


def report(args):
    names = [name for name, _ in KINDS] + [OTHER]
    rows = []
    with open(args.log) as log:
        for number, line in enumerate(log, start=1):
            fields = line.split()
            if len(fields) != len(names) + 1 or not all(field.isdigit() for field in fields):
                sys.exit(f"disk: line {number} of {args.log} unparsed: {line.strip()}")
            rows.append((int(fields[0]), [int(field) for field in fields[1:]]))
    if not rows:
        sys.exit(f"disk: no sample in {args.log}")

    totals = [sum(values) for _, values in rows]
    peak = max(range(len(rows)), key=lambda index: totals[index])
    start = rows[0][0]
    print(f"disk of the build folder in GB, {len(rows)} samples")
    print(f"{'kind':<16} {'peak':>8} {'at peak':>8} {'at end':>8}")
    for column, name in enumerate(names):
        print(f"{name:<16} {gigabytes(max(values[column] for _, values in rows))}"
              f" {gigabytes(rows[peak][1][column])} {gigabytes(rows[-1][1][column])}")
    print(f"{'all':<16} {gigabytes(totals[peak])} {gigabytes(totals[peak])} {gigabytes(totals[-1])}")
    print(f"peak {rows[peak][0] - start} s after the first sample")
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    sample_parser = sub.add_parser("sample")
    sample_parser.add_argument("build")
    sample_parser.add_argument("log")
    sample_parser.add_argument("--every", type=float, default=60.0)
    sample_parser.add_argument("--once", action="store_true")
    report_parser = sub.add_parser("report")
    report_parser.add_argument("log")
    args = parser.parse_args()
    return sample(args) if args.command == "sample" else report(args)


if __name__ == "__main__":
    sys.exit(main())
