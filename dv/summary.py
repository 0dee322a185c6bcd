#!/usr/bin/env python3
# =============================================================================
# summary.py : test results against the known-issues list
# =============================================================================
import pathlib
import sys


def known_issues(path):
    known = {}
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def main():
    root = pathlib.Path(sys.argv[1])
    known = known_issues(pathlib.Path(__file__).with_name("known_issues.txt"))
    results = sorted(root.glob("*/result"))
    passed, failed, known_failed = [], [], []
    for result in results:
        name = result.parent.name
        verdict = result.read_text().split()
        ok = bool(verdict) and verdict[0] == "PASS"
        if ok:
            passed.append(name)
        elif name in known:
            known_failed.append(name)
        else:
            failed.append(name)

    for name in known_failed:
        print(f"known issue: {name}: {known[name]}")
    for name in failed:
        print(f"FAILED: {name} (see {root / name})")
    missing = [name for name in known if not (root / name / "result").exists()]
    for name in missing:
        print(f"known issue not run: {name}")

    print(f"{len(known_failed)} listed known issues failed as listed")
    print(f"tests: {len(passed)} passed, {len(failed)} failed")
    if not results or failed or missing:
        sys.exit(1)


if __name__ == "__main__":
    main()
