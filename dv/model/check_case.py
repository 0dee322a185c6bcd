#!/usr/bin/env python3
# =============================================================================
# check_case.py : post-check a case dump against the model
# =============================================================================

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from tdpd_model import cfrcheck, checks, envcheck, learncheck, loopcheck, statcheck  # noqa: E402
from tdpd_model.case import load_regimes  # noqa: E402
from tdpd_model.stream import read_stream  # noqa: E402


def unnamed_failure(case, message):
    print("  %s" % message)
    print("CHECK %s FAIL" % case)
    return 1


def main():
    parser = argparse.ArgumentParser(description="Post-check a case dump.")
    parser.add_argument("case")
    parser.add_argument("outdir")
    args = parser.parse_args()

    meta, arrays, regimes, windows = load_regimes(args.outdir)
    if meta["name"] != args.case:
        return unnamed_failure(args.case, "folder holds case %s" % meta["name"])
    if not meta["checks"]:
        return unnamed_failure(args.case, "the case lists no check")
    dump_path = os.path.join(args.outdir, "dump.txt")
    if not os.path.exists(dump_path):
        return unnamed_failure(args.case, "no dump %s" % dump_path)

    # the closed-loop checks read their own windows of a long dump
    if not set(meta["checks"]) <= loopcheck.CHECKS | learncheck.CHECKS | statcheck.CHECKS | envcheck.CHECKS:
        dump = read_stream(dump_path)
        expect = read_stream(os.path.join(args.outdir, "expect.txt"))
    valid = arrays["valid"]
    data = arrays["data"]

    failed = []
    unknown = False
    for name in meta["checks"]:
        if name in loopcheck.CHECKS:
            ok, message = loopcheck.run(name, meta, arrays, args.outdir)
        elif name in learncheck.CHECKS:
            ok, message = learncheck.run(name, meta, arrays, args.outdir)
        elif name in statcheck.CHECKS:
            ok, message = statcheck.run(name, meta, arrays, regimes, args.outdir)
        elif name in envcheck.CHECKS:
            ok, message = envcheck.run(name, meta, arrays, args.outdir)
        elif name == "expect":
            ok, message = checks.check_expect(dump, expect)
        elif name == "windows":
            ok, message = checks.check_windows(dump, valid, data, regimes, windows, meta["context"])
        elif name == "switches":
            ok, message = checks.check_windows(dump, valid, data, regimes, windows, meta["context"],
                                               notes=("apply", "swap"))
        elif name == "groups":
            ok, message = checks.check_groups(dump, valid, data, regimes, windows, meta["context"])
        elif name in cfrcheck.CHECKS:
            ok, message = cfrcheck.run(name, meta, arrays, dump, args.outdir)
        elif name == "dbc":
            ok, message = checks.check_dbc(dump, valid, data, regimes[0])
        else:
            ok, message = False, "unknown check"
            unknown = True
        print("  %-8s %s %s" % (name, "pass" if ok else "FAIL", message))
        if not ok:
            failed.append(name)

    # The closing line names the failed checks, which the known-issues list
    # can waive. A check that the checker does not know is left unnamed, so
    # that no entry can waive it.
    if unknown:
        print("CHECK %s FAIL" % args.case)
    else:
        print("CHECK %s %s" % (args.case, " ".join(["FAIL"] + failed if failed else ["PASS"])))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
