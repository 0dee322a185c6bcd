#!/usr/bin/env python3
# =============================================================================
# summary_waivers.py : verdicts of the test summary on listed checks
# =============================================================================
import pathlib
import shutil
import subprocess
import sys
import tempfile

HERE = pathlib.Path(__file__).parent

KNOWN = """\
# test, waived check and reason
listed twin distance to the float twin
listed spare second waived check
coverage target units below target
"""

# label, result per test (None for no result file), exit status, lines expected
SCENARIOS = [
    ("listed check alone is waived",
     {"listed": "FAIL check twin"}, 0,
     ["known issue: listed twin: distance to the float twin",
      "known issue passes: listed spare, take it off the list of known issues",
      "1 listed known issues failed as listed", "tests: 0 passed, 0 failed"]),
    ("two listed checks are waived",
     {"listed": "FAIL check twin spare"}, 0,
     ["known issue: listed twin: distance to the float twin",
      "known issue: listed spare: second waived check", "tests: 0 passed, 0 failed"]),
    ("another check of a listed test fails",
     {"listed": "FAIL check nmse"}, 1, ["tests: 0 passed, 1 failed"]),
    ("a listed and an unlisted check fail",
     {"listed": "FAIL check twin nmse"}, 1, ["tests: 0 passed, 1 failed"]),
    ("simulation of a listed test fails",
     {"listed": "FAIL sim"}, 1, ["tests: 0 passed, 1 failed"]),
    ("preparation of a listed test fails",
     {"listed": "FAIL prep"}, 1, ["tests: 0 passed, 1 failed"]),
    ("unnamed check of a listed test fails",
     {"listed": "FAIL check"}, 1, ["tests: 0 passed, 1 failed"]),
    ("listed test has no result",
     {"listed": None}, 1, ["tests: 0 passed, 1 failed"]),
    ("listed test has an empty result",
     {"listed": ""}, 1, ["tests: 0 passed, 1 failed"]),
    ("unlisted test fails the listed check name",
     {"listed": "PASS", "other": "FAIL check twin"}, 1, ["tests: 1 passed, 1 failed"]),
    ("listed checks pass",
     {"listed": "PASS"}, 0,
     ["known issue passes: listed twin, take it off the list of known issues",
      "known issue passes: listed spare, take it off the list of known issues",
      "0 listed known issues failed as listed", "tests: 1 passed, 0 failed"]),
    ("entry of a test not in the run",
     {"other": "PASS"}, 1, ["FAILED: known issue listed is no test of this run"]),
]


def run(summary, folder, label, results, status, lines):
    """Runs a copy of SUMMARY beside the list above on the given results."""
    case = folder / label.replace(" ", "_")
    (case / "results").mkdir(parents=True)
    shutil.copy(summary, case / "summary.py")
    (case / "known_issues.txt").write_text(KNOWN)
    for name, text in results.items():
        (case / "results" / name).mkdir()
        if text is not None:
            (case / "results" / name / "result").write_text(text + "\n")

    done = subprocess.run([sys.executable, str(case / "summary.py"), str(case / "results")]
                          + sorted(results), capture_output=True, text=True)
    printed = done.stdout.splitlines()
    missing = [line for line in lines if line not in printed]
    ok = done.returncode == status and not missing
    print("  %s %s: exit %d (expected %d)" % ("pass" if ok else "FAIL", label, done.returncode, status))
    if not ok:
        for line in missing:
            print("    missing line: %s" % line)
        for line in (done.stdout + done.stderr).splitlines():
            print("    | %s" % line)
    return ok


def main():
    summary = pathlib.Path(sys.argv[1]) if len(sys.argv) > 1 else HERE / "summary.py"
    with tempfile.TemporaryDirectory() as scratch:
        verdicts = [run(summary, pathlib.Path(scratch), *scenario) for scenario in SCENARIOS]
    failed = verdicts.count(False)
    print("summary waivers: %s" % ("PASS" if not failed else "FAIL %d of %d" % (failed, len(verdicts))))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
