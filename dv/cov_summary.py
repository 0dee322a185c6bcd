#!/usr/bin/env python3
# =============================================================================
# cov_summary.py : merged line, branch and cover point figures
# =============================================================================
import pathlib
import re
import subprocess
import sys

from summary import known_issues

TARGET = 90.0
HERE = pathlib.Path(__file__).parent
ROOT = HERE.parent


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


def point_exclusions():
    """Cover point bins left out of the target, each with its reason."""
    excluded = {}
    for line in (HERE / "cov_point_exclusions.txt").read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"coverage: cover point exclusion {name} has no reason")
            excluded[name] = reason.strip()
    return excluded


def read_bins(path, bins):
    """Adds the covergroup bin counts of one coverage file to bins.

    A bin is named group.coverpoint.bin, as the covergroup declares it, so the
    instance path of the testbench does not enter the name.
    """
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, _, count = line[3:].rpartition("' ")
        fields = dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)
        if fields.get("t") != "covergroup":
            continue
        name = ".".join(fields["h"].split(".")[-3:])
        bins[name] = bins.get(name, 0) + int(count)


def read_info(path):
    """Line and branch points per source file of an lcov file. A file can
    stand in several records, one for each testbench build that compiled it
    with other settings, so the counts of a point are summed over them."""
    files = {}
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("SF:"):
            current = files.setdefault(line[3:], {"lines": {}, "branches": {}})
        elif line.startswith("DA:") and current is not None:
            number, count = line[3:].split(",")[:2]
            lines = current["lines"]
            lines[int(number)] = lines.get(int(number), 0) + int(count)
        elif line.startswith("BRDA:") and current is not None:
            fields = line[5:].split(",")
            key = (int(fields[0]), fields[1], fields[2])
            branches = current["branches"]
            branches[key] = branches.get(key, 0) + (0 if fields[3] == "-" else int(fields[3]))
        elif line == "end_of_record":
            current = None
    return files


def function_excluded(path, function):
    """True when FUNCTION in the source at PATH holds a coverage_off region."""
    source = ROOT / path
    if not source.exists():
        return False
    found = re.search(r"\bfunction\b[^;]*?\b" + re.escape(function) + r"\s*\((.*?)\bendfunction\b",
                      source.read_text(), re.S)
    return bool(found) and "coverage_off" in found.group(1)


def stale_exclusions(excluded, files):
    """Exclusions that match no file, unit or coverage_off function of the data."""
    units = {unit_of(path) for path in files}
    stale = []
    for entry in excluded:
        path, _, function = entry.partition(":")
        if function:
            matched = path in files and function_excluded(path, function)
        elif "/" in path:
            matched = path in files
        else:
            matched = path in units
        if not matched:
            stale.append(entry)
    return sorted(stale)


def percent(hit, total, noun):
    return f"{hit:>6}/{total:<6} {100.0 * hit / total:5.1f} %" if total else f"{'no ' + noun:<21}"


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

    report = ["unit       lines                  branches"]
    for unit, hit_lines, lines, hit_branches, branches in rows:
        report.append(f"{unit:<10} {percent(hit_lines, lines, 'lines')}"
                      f"  {percent(hit_branches, branches, 'branches')}")
    for path, reason in sorted(excluded.items()):
        report.append(f"excluded {path}: {reason}")

    # cover points of the top-level testbench, summed over every run
    bins = {}
    for dat in data:
        read_bins(pathlib.Path(dat), bins)
    point_excluded = point_exclusions()
    points = {}
    for name, count in bins.items():
        points.setdefault(name.rsplit(".", 1)[0], []).append((name.rsplit(".", 1)[1], count))
    missed = []
    report.append("")
    report.append("cover point                         bins hit  missed bins")
    for point in sorted(points):
        entries = sorted(points[point])
        hit = sum(1 for _, count in entries if count > 0)
        notes = []
        for bin_name, count in entries:
            full = f"{point}.{bin_name}"
            if count == 0 and full in point_excluded:
                notes.append(f"{bin_name} (excluded)")
            elif count == 0:
                notes.append(f"{bin_name} (MISSED)")
                missed.append(full)
        report.append(f"{point:<35} {hit:>3}/{len(entries):<4}  {', '.join(notes)}")
    for name, reason in sorted(point_excluded.items()):
        report.append(f"excluded {name}: {reason}")
    (root / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))

    line_all = f"{100.0 * sums[0] / sums[1]:.1f} %" if sums[1] else "none"
    branch_all = f"{100.0 * sums[2] / sums[3]:.1f} %" if sums[3] else "none"
    below = [row[0] for row in rows
             if (row[2] and 100.0 * row[1] / row[2] < TARGET)
             or (row[4] and 100.0 * row[3] / row[4] < TARGET)]
    total_bins = len(bins)
    hit_bins = sum(1 for count in bins.values() if count > 0)
    print(f"coverage: lines {line_all}, branches {branch_all}, target {TARGET:.0f} %"
          f" in every unit")
    print(f"coverage: cover point bins {hit_bins} of {total_bins} hit,"
          f" {len([n for n in bins if bins[n] == 0 and n in point_excluded])} excluded")

    failed = False
    if not bins:
        print("coverage: FAILED, no cover point in the coverage data")
        failed = True
    stale = stale_exclusions(excluded, files)
    if stale:
        print("coverage: FAILED, exclusions that match nothing: " + ", ".join(stale))
        failed = True
    unknown = sorted(name for name in point_excluded if name not in bins)
    if unknown:
        print("coverage: FAILED, exclusions name no bin: " + ", ".join(unknown))
        failed = True
    if missed:
        print("coverage: FAILED, cover point bins with no hit: " + ", ".join(missed))
        failed = True
    if below:
        reason = known_issues(HERE / "known_issues.txt").get("coverage", {}).get("target")
        if reason is None:
            print("coverage: FAILED, below target in " + ", ".join(below))
            failed = True
        else:
            print(f"known issue: coverage target, below it in {', '.join(below)}: {reason}")
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
