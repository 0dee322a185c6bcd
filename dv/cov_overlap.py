#!/usr/bin/env python3
# =============================================================================
# cov_overlap.py : coverage that a run adds to the union of the others
# =============================================================================
import argparse
import pathlib
import subprocess
import sys
import tempfile

from cov_summary import exclusions, read_bins, read_info, unit_of


def merged_points(data, scratch, name):
    """Hit sets of lines and branches per unit and the unit sums of a merge."""
    info = scratch / f"{name}.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info)] + [str(d) for d in data],
                   check=True, stdout=subprocess.DEVNULL)
    excluded = exclusions()
    hits = set()
    sums = {}
    for path, points in read_info(info).items():
        unit = unit_of(path)
        if unit is None or path in excluded or unit in excluded:
            continue
        total = sums.setdefault(unit, [0, 0, 0, 0])
        for number, count in points["lines"].items():
            total[1] += 1
            if count > 0:
                total[0] += 1
                hits.add((path, "line", number))
        for key, count in points["branches"].items():
            total[3] += 1
            if count > 0:
                total[2] += 1
                hits.add((path, "branch") + key)
    return hits, sums


def hit_bins(data):
    bins = {}
    for dat in data:
        read_bins(dat, bins)
    return {name for name, count in bins.items() if count > 0}, len(bins)


def compare(label, base, other):
    """Prints the unit sums both ways and gives the points that differ."""
    base_hits, base_sums = base["points"]
    other_hits, other_sums = other["points"]
    print(f"{label}")
    print(f"  {'unit':<10} {'lines with':>14} {'without':>14} {'branches with':>15} {'without':>14}")
    for unit in sorted(set(base_sums) | set(other_sums)):
        with_run = base_sums.get(unit, [0, 0, 0, 0])
        without = other_sums.get(unit, [0, 0, 0, 0])
        mark = "" if with_run == without else "  differs"
        print(f"  {unit:<10} {with_run[0]:>7}/{with_run[1]:<6} {without[0]:>7}/{without[1]:<6}"
              f" {with_run[2]:>8}/{with_run[3]:<6} {without[2]:>7}/{without[3]:<6}{mark}")
    print(f"  cover bins hit: {len(base['bins'][0])} of {base['bins'][1]} with,"
          f" {len(other['bins'][0])} of {other['bins'][1]} without")
    lost = sorted(base_hits - other_hits)
    lost_bins = sorted(base["bins"][0] - other["bins"][0])
    same = not lost and not lost_bins and base_sums == other_sums and base["bins"] == other["bins"]
    for point in lost[:20]:
        print(f"  only with it: {' '.join(str(part) for part in point)}")
    for name in lost_bins:
        print(f"  only with it: bin {name}")
    print(f"  {'adds nothing' if same else 'adds coverage'}")
    return same


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("root")
    parser.add_argument("--runs", nargs="+", required=True)
    parser.add_argument("--candidates", nargs="+", required=True)
    args = parser.parse_args()
    root = pathlib.Path(args.root)

    # every run must have passed, or the union is not that of coverage
    data = {}
    missing = []
    for name in dict.fromkeys(args.runs + args.candidates):
        result = root / "run" / name / "result"
        dat = root / "run" / name / "coverage.dat"
        verdict = result.read_text().split() if result.exists() else []
        if not verdict or verdict[0] != "PASS" or not dat.exists():
            missing.append(name)
        else:
            data[name] = dat
    if missing:
        more = f" and {len(missing) - 10} more" if len(missing) > 10 else ""
        sys.exit(f"coverage overlap: no passing run of {', '.join(missing[:10])}{more}")

    with tempfile.TemporaryDirectory() as folder:
        scratch = pathlib.Path(folder)

        def summary(names, label):
            chosen = [data[name] for name in names]
            return {"points": merged_points(chosen, scratch, label), "bins": hit_bins(chosen)}

        every = summary(list(data), "all")
        spare = []
        for candidate in args.candidates:
            others = [name for name in data if name != candidate]
            if compare(f"without {candidate}", every, summary(others, candidate)):
                spare.append(candidate)

        # runs left out together must add nothing together either
        if len(spare) > 1:
            others = [name for name in data if name not in spare]
            if not compare("without " + " ".join(spare), every, summary(others, "spare")):
                print("coverage overlap: the runs that add nothing alone add coverage together")
                return 1
    print("coverage overlap: adds nothing: " + (" ".join(spare) if spare else "none"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
