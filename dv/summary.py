#!/usr/bin/env python3
# =============================================================================
# summary.py : test results against the known-issues list
# =============================================================================
import pathlib
import sys

# entries of the list that the coverage summary reads, not tests
OTHER_SUMMARIES = {"coverage"}


def known_issues(path):
    known = {}
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: summary.py RESULT_DIR TEST...")
    root = pathlib.Path(sys.argv[1])
    expected = sorted(set(sys.argv[2:]))
    known = known_issues(pathlib.Path(__file__).with_name("known_issues.txt"))

    # A test without a result file never ran, which fails like a failed test.
    passed, failed, known_failed, missing = [], [], [], []
    for name in expected:
        result = root / name / "result"
        if not result.exists():
            missing.append(name)
            continue
        if result.read_text().split() == ["PASS"]:
            passed.append(name)
        elif name in known:
            known_failed.append(name)
        else:
            failed.append(name)

    for name in known_failed:
        print(f"known issue: {name}: {known[name]}")
    for name in passed:
        if name in known:
            print(f"known issue passes: {name}, take it off the list of known issues")
    for name in failed:
        print(f"FAILED: {name} (see {root / name})")
    for name in missing:
        print(f"FAILED: {name} has no result, so it did not run")
    unknown = sorted(name for name in known if name not in expected and name not in OTHER_SUMMARIES)
    for name in unknown:
        print(f"FAILED: known issue {name} is no test of this run")

    print(f"{len(known_failed)} listed known issues failed as listed")
    print(f"tests: {len(passed)} passed, {len(failed) + len(missing)} failed")
    if failed or missing or unknown:
        sys.exit(1)


if __name__ == "__main__":
    main()
