#!/usr/bin/env python3
# =============================================================================
# cov_summary.py : merged line and branch coverage per unit
# =============================================================================
import pathlib
import subprocess
import sys

from summary import known_issues

TARGET = 90.0
HERE = pathlib.Path(__file__).parent


def exclusions():
    """Files left out of the figures, each with its reason."""
    excluded = {}
    for line in (HERE / "cov_exclusions.txt").read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            path, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"coverage: exclusion {path} has no reason")
            excluded[path] = reason.strip()
    return excluded


def read_info(path):
    """Line and branch points per source file of an lcov file."""
    files = {}
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("SF:"):
            current = files.setdefault(line[3:], {"lines": {}, "branches": {}})
        elif line.startswith("DA:") and current is not None:
            number, count = line[3:].split(",")[:2]
            current["lines"][int(number)] = int(count)
        elif line.startswith("BRDA:") and current is not None:
            fields = line[5:].split(",")
            key = (int(fields[0]), fields[1], fields[2])
            current["branches"][key] = 0 if fields[3] == "-" else int(fields[3])
        elif line == "end_of_record":
            current = None
    return files


def unit_of(path):
    parts = pathlib.PurePath(path).parts
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else None


def main():
    root = pathlib.Path(sys.argv[1])
    runs = sys.argv[2:]

    failed = []
    data = []
    for name in runs:
        result = root / "run" / name / "result"
        dat = root / "run" / name / "coverage.dat"
        verdict = result.read_text().split() if result.exists() else []
        if not verdict or verdict[0] != "PASS" or not dat.exists():
            failed.append(name)
        else:
            data.append(str(dat))
    for name in failed:
        print(f"coverage: FAILED run {name} (see {root / 'run' / name})")
    if failed or not data:
        sys.exit(1)

    info = root / "merged.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info)] + data, check=True,
                   stdout=subprocess.DEVNULL)
    files = read_info(info)

    excluded = exclusions()
    units = {}
    for path, points in files.items():
        unit = unit_of(path)
        if unit is None or path in excluded or unit in excluded:
            continue
        total = units.setdefault(unit, [0, 0, 0, 0])
        total[0] += sum(1 for count in points["lines"].values() if count > 0)
        total[1] += len(points["lines"])
        total[2] += sum(1 for count in points["branches"].values() if count > 0)
        total[3] += len(points["branches"])
    if not units:
        sys.exit("coverage: no RTL file in the merged data")

    rows = []
    sums = [0, 0, 0, 0]
    for unit in sorted(units):
        hit_lines, lines, hit_branches, branches = units[unit]
        sums = [a + b for a, b in zip(sums, units[unit])]
        rows.append((unit, hit_lines, lines, hit_branches, branches))
    rows.append(("all", *sums))

    report = ["unit       lines            branches"]
    for unit, hit_lines, lines, hit_branches, branches in rows:
        line_pct = 100.0 * hit_lines / lines if lines else 100.0
        branch_pct = 100.0 * hit_branches / branches if branches else 100.0
        report.append(f"{unit:<10} {hit_lines:>6}/{lines:<6} {line_pct:5.1f} %"
                      f"  {hit_branches:>6}/{branches:<6} {branch_pct:5.1f} %")
    for path, reason in sorted(excluded.items()):
        report.append(f"excluded {path}: {reason}")
    (root / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))

    line_all = 100.0 * sums[0] / sums[1]
    branch_all = 100.0 * sums[2] / sums[3] if sums[3] else 100.0
    below = [row[0] for row in rows
             if (row[2] and 100.0 * row[1] / row[2] < TARGET)
             or (row[4] and 100.0 * row[3] / row[4] < TARGET)]
    print(f"coverage: lines {line_all:.1f} %, branches {branch_all:.1f} %, target {TARGET:.0f} %"
          f" in every unit")
    if below:
        reason = known_issues(HERE / "known_issues.txt").get("coverage")
        if reason is None:
            print("coverage: FAILED, below target in " + ", ".join(below))
            sys.exit(1)
        print(f"known issue: coverage below target in {', '.join(below)}: {reason}")


if __name__ == "__main__":
    main()
