#!/usr/bin/env python3
# =============================================================================
# job_times.py : wall and CPU seconds of the jobs of a make run
# =============================================================================
import collections
import re
import sys

# kind of a job by its target, first match wins
KINDS = [
    ("coverage build", re.compile(r"/cov/bin/")),
    ("coverage run", re.compile(r"/cov/run/")),
    ("planted fault", re.compile(r"/mutants/")),
    ("proof", re.compile(r"/formal/")),
    ("preparation", re.compile(r"/test/[^/]+/prepared$")),
    ("test", re.compile(r"/test/")),
]


def kind_of(target):
    for name, pattern in KINDS:
        if pattern.search(target):
            return name
    return "other"


def main():
    if len(sys.argv) not in (2, 3):
        sys.exit("usage: job_times.py LOG [COUNT]")
    count = int(sys.argv[2]) if len(sys.argv) == 3 else 25
    wall = collections.Counter()
    cpu = collections.Counter()
    with open(sys.argv[1]) as log:
        for number, line in enumerate(log, start=1):
            fields = line.split()
            if len(fields) != 4:
                sys.exit(f"job_times: line {number} unparsed: {line.strip()}")
            wall[fields[3]] += float(fields[0])
            cpu[fields[3]] += float(fields[1]) + float(fields[2])
    if not cpu:
        sys.exit("job_times: no job in the log")

    jobs = collections.Counter()
    seconds = collections.Counter()
    for target, value in cpu.items():
        jobs[kind_of(target)] += 1
        seconds[kind_of(target)] += value
    print("kind               jobs   CPU (s)")
    for kind, value in seconds.most_common():
        print(f"{kind:<16} {jobs[kind]:>6} {value:>9.0f}")
    print(f"{'all':<16} {sum(jobs.values()):>6} {sum(seconds.values()):>9.0f}")
    print()
    print(f"longest {count} jobs   wall (s)  CPU (s)")
    for target, value in cpu.most_common(count):
        print(f"  {target:<48} {wall[target]:>8.0f} {value:>8.0f}")


if __name__ == "__main__":
    main()
