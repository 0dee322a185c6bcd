#!/usr/bin/env python3
# =============================================================================
# summary.py : test results against the known-issues list
# =============================================================================
import pathlib
import sys

# entries of the list that other summaries read, with the checks they know
OTHER_SUMMARIES = {"coverage": {"target"}}


def known_issues(path):
    """Waived checks with their reasons, as {test: {check: reason}}."""
    known = {}
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"{path}:{number}: a known issue needs a test, a check and a reason")
        test, check, reason = fields
        known.setdefault(test, {})[check] = reason
    return known


def failed_checks(words):
    """Names of the failed checks of a result, empty where it names none."""
    return set(words[2:]) if words[:2] == ["FAIL", "check"] else set()


def main():
    # --part sums some of the tests, so an entry of a test outside them is
    # no error
    arguments = sys.argv[1:]
    part = "--part" in arguments
    arguments = [word for word in arguments if word != "--part"]
    if len(arguments) < 2:
        sys.exit("usage: summary.py [--part] RESULT_DIR TEST...")
    root = pathlib.Path(arguments[0])
    expected = sorted(set(arguments[1:]))
    known = known_issues(pathlib.Path(__file__).with_name("known_issues.txt"))

    # A listed test fails as listed only where every failed check is named
    # and listed for it. A test without a result file never ran.
    passed, failed, known_failed, missing, notes = [], [], [], [], []
    for name in expected:
        result = root / name / "result"
        if not result.exists():
            missing.append(name)
            continue
        words = result.read_text().split()
        listed = known.get(name, {})
        names = failed_checks(words)
        if words == ["PASS"]:
            passed.append(name)
            notes += [(name, check) for check in sorted(listed)]
        elif names and names <= listed.keys():
            known_failed.append((name, sorted(names)))
            notes += [(name, check) for check in sorted(listed.keys() - names)]
        else:
            failed.append((name, " ".join(words)))

    for name, checks in known_failed:
        for check in checks:
            print(f"known issue: {name} {check}: {known[name][check]}")
    for name, check in notes:
        print(f"known issue passes: {name} {check}, take it off the list of known issues")
    for name, verdict in failed:
        print(f"FAILED: {name}, {verdict or 'empty result'} (see {root / name})")
    for name in missing:
        print(f"FAILED: {name} has no result, so it did not run")

    unknown = []
    for name, checks in sorted(known.items()):
        if name in OTHER_SUMMARIES:
            for check in sorted(checks.keys() - OTHER_SUMMARIES[name]):
                unknown.append(f"{name} {check} is no check of the {name} summary")
        elif name not in expected and not part:
            unknown.append(f"{name} is no test of this run")
    for entry in unknown:
        print(f"FAILED: known issue {entry}")

    print(f"{len(known_failed)} listed known issues failed as listed")
    print(f"tests: {len(passed)} passed, {len(failed) + len(missing)} failed")
    if failed or missing or unknown:
        sys.exit(1)


if __name__ == "__main__":
    main()
