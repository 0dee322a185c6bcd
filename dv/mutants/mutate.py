#!/usr/bin/env python3
# =============================================================================
# mutate.py : draw, apply and run one-line RTL mutants
# =============================================================================
"""Planted RTL faults for measuring the tests.

draw FILES... --count N --seed S   draws lines with shuf and appends rows
locate [IDS...]                    finds each row's line in the current tree
run [IDS...] LOG PATTERNS          applies each row to a copy and runs its test, and
                                   runs the eqy proof of a surviving equivalent row
one ID FILE LOG PATTERNS           runs one row as run does and writes its verdict to FILE;
                                   --prepared DIR takes the test's inputs from DIR
report DIR [--baseline DIR]        sums the verdicts that one wrote into DIR for every row

LOG PATTERNS are --build-error REGEX and --run-failure REGEX, the lines of the
simulator's log that mark a compile error and a failure at run time.
"""
import argparse
import concurrent.futures
import csv
import hashlib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WALL_LIMIT = 900
PROOF_LIMIT = 3600
PROOF = re.compile(r"formal/mutants/\S+\.eqy")
SEARCH_WINDOW = 300
MAX_WAIVERS = 2
FIELDS = ["id", "file", "line", "kind", "old", "new", "test", "waiver"]
BASELINE = ROOT / "build" / "test"
TRACEBACK = "Traceback (most recent call last)"

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"(?<=\w|\)|\]) \+ ", " - "),
    (r"(?<=\w|\)|\]) - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"~", ""),
    (r"\bif \(!", "if ("),
    (r"\+ 1\b", "+ 2"),
    (r"- 1\b", "- 2"),
]

# A line is datapath when it computes on multi-bit values, control otherwise
# (conditions, flags, states, one-bit constants).
DATAPATH = re.compile(r"(\w|\)|\])\s*(\+|-|\*|<<|>>>?)\s*[\w(']")
ONE_BIT = re.compile(r"1'b[01]|\bif\s*\(|\bcase\b|state")


def is_control(text):
    return bool(ONE_BIT.search(text)) or not DATAPATH.search(text)


SKIP = re.compile(r"^\s*(//|assert|assume|cover|\$|`|import|module|endmodule|"
                  r"input|output|localparam|parameter|typedef|function|end)")


NOTE = ("# Deliberate test bugs. Each row is applied to a copy of the tree under\n"
        "# build/mutants and run against its test. None is ever part of the product.\n")


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def mutate_line(text):
    for pattern, replacement in OPERATORS:
        new, count = re.subn(pattern, replacement, text, count=1)
        if count and new != text:
            return new
    return None


def line_filters(items):
    filters = {}
    for item in items:
        name, pattern = item.split("=", 1)
        filters.setdefault(name, []).append(re.compile(pattern))
    return filters


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    taken_text = {(row["file"], row["old"]) for row in rows}
    only = line_filters(args.only)
    exclude = line_filters(args.exclude)
    candidates = []
    for name in args.files:
        lines = (ROOT / name).read_text().splitlines()
        for number, text in enumerate(lines, start=1):
            if SKIP.match(text) or not text.strip():
                continue
            if (name, str(number)) in taken or (name, text.strip()) in taken_text:
                continue
            if name in only and not any(p.search(text) for p in only[name]):
                continue
            if any(p.search(text) for p in exclude.get(name, [])):
                continue
            if mutate_line(text) is None:
                continue
            candidates.append(f"{name}:{number}")
    seed_file = ROOT / "build" / "mutant-seed"
    seed_file.parent.mkdir(exist_ok=True)
    # A repeated seed string is a periodic source, from which shuf draws
    # neighbouring lines, so the source is a hash chain of the seed instead.
    seed_file.write_bytes(b"".join(
        hashlib.sha256(f"{args.seed}:{block}".encode()).digest() for block in range(4096)))
    shuffled = subprocess.run(
        ["shuf", f"--random-source={seed_file}"],
        input="\n".join(candidates), capture_output=True, text=True, check=True,
    ).stdout.split()

    control, datapath = [], []
    for item in shuffled:
        name, number = item.rsplit(":", 1)
        text = (ROOT / name).read_text().splitlines()[int(number) - 1]
        bucket = control if is_control(text) else datapath
        bucket.append((name, number, text))
    half = args.control if args.control is not None else args.count // 2
    picked = control[:half] + datapath[: args.count - half]
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for name, number, text in picked:
        rows.append({
            "id": f"M{next_id:02d}",
            "file": name,
            "line": number,
            "kind": "control" if is_control(text) else "datapath",
            "old": text.strip(),
            "new": mutate_line(text).strip(),
            "test": args.test.get(name, args.test.get(name.split("/")[1], "")),
            "waiver": "",
        })
        next_id += 1
    write_table(rows)


class LineError(Exception):
    pass


def drawn_copies(row):
    """Line indices of the row's text in its file as committed with the row."""
    # the test and waiver columns can change later, so the row is found by the rest
    entry = "\t".join(row[field] for field in FIELDS[:6])
    git = ["git", "-C", str(ROOT)]
    found = subprocess.run(git + ["log", "-n", "1", "--format=%H", "-S", entry, "--",
                                  str(TABLE.relative_to(ROOT))],
                           capture_output=True, text=True)
    commit = found.stdout.strip()
    if found.returncode != 0 or not commit:
        return None
    shown = subprocess.run(git + ["show", f"{commit}:{row['file']}"],
                           capture_output=True, text=True)
    if shown.returncode != 0:
        return None
    return [index for index, text in enumerate(shown.stdout.splitlines())
            if text.strip() == row["old"]]


def locate(row, lines):
    """Index of the row's line: its text, near the recorded number."""
    recorded = int(row["line"]) - 1
    copies = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    near = [index for index in copies if abs(index - recorded) <= SEARCH_WINDOW]
    if not near:
        raise LineError("LINE_GONE")
    if len(copies) == 1:
        return copies[0]

    # A repeated line is told by its rank among the copies in the file as the
    # row was committed, and only while the number of copies is unchanged.
    drawn = drawn_copies(row)
    if drawn is None or recorded not in drawn or len(drawn) != len(copies):
        raise LineError("AMBIGUOUS")
    return copies[drawn.index(recorded)]


def locate_all(args):
    failures = 0
    for row in read_table():
        if args.ids and row["id"] not in args.ids:
            continue
        lines = (ROOT / row["file"]).read_text().splitlines()
        try:
            found = locate(row, lines) + 1
            shift = found - int(row["line"])
            print(f"{row['id']} {row['file']}:{found} ({shift:+d})")
        except LineError as error:
            failures += 1
            print(f"{row['id']} {row['file']}:{row['line']} {error}")
    return 1 if failures else 0


def test_verdict(folder, patterns):
    """Verdict of the test that ran in FOLDER, from its result and logs.

    Only a failed check, a failed assertion or the testbench's cycle watchdog
    kills a row. A preparation failure, a compile error in the simulator, a
    crash of a post-check and a failure that the log does not show are no
    kill, and the row fails as not run.
    """
    result = folder / "result"
    words = result.read_text().split() if result.exists() else []
    if words == ["PASS"]:
        return "SURVIVED"
    if words == ["FAIL", "prep"]:
        return "PREP_FAILED"
    if words[:2] == ["FAIL", "check"]:
        logs = [folder / name for name in ("check.log", "post.log") if (folder / name).exists()]
        if not logs or any(TRACEBACK in log.read_text(errors="replace") for log in logs):
            return "CHECK_ERROR"
        return "KILLED"
    if words == ["FAIL", "sim"]:
        log = folder / "sim.log"
        lines = log.read_text(errors="replace").splitlines() if log.exists() else []
        if any(patterns.build_error.search(line) for line in lines):
            return "SIM_BUILD_ERROR"
        if any(patterns.run_failure.search(line) for line in lines):
            return "KILLED"
        return "NO_FAILURE_IN_LOG"
    return "NOT_RUN"


def link_or_copy(source, target):
    """Hard link, or a copy where the two lie on different file systems."""
    try:
        os.link(source, target)
    except OSError:
        shutil.copy2(source, target)


def take_prepared(row, prepared, copy):
    """Links the inputs that the row's test prepared on the unmutated tree
    into the copy, and gives the make options that keep them there. Without
    such inputs the test prepares its own in the copy. The marker is copied,
    because make in the copy may rewrite it."""
    if prepared is None:
        return []
    source = pathlib.Path(prepared) / row["test"]
    marker = source / "prepared"
    names = marker.read_text().split() if marker.exists() else []
    if not names or names[0] != "PASS":
        return []
    relative = pathlib.Path("build") / "test" / row["test"]
    folder = copy / relative
    folder.mkdir(parents=True, exist_ok=True)
    for name in names[1:]:
        if (source / name).is_dir():
            shutil.copytree(source / name, folder / name, copy_function=link_or_copy)
        else:
            link_or_copy(source / name, folder / name)
    shutil.copy2(marker, folder / "prepared")
    return ["-o", str(relative / "prepared")]


def run_one(row, patterns, prepared=None):
    copy = ROOT / "build" / "mutants" / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    try:
        index = locate(row, lines)
    except LineError as error:
        return str(error)
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    built = subprocess.run(
        ["slang", "-q", "--top", "tdpd_top", "-f", "rtl/tdpd.f", "-f", "rtl/sva/tdpd_sva.f"],
        cwd=copy, capture_output=True, text=True)
    if built.returncode != 0:
        return "NO_BUILD"
    # A wall-clock limit ends a hung run, which is never counted as a kill.
    # The test's make runs alone, because the flags of a calling make would
    # carry its variables, such as BUILD, into the copy.
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    folder = pathlib.Path("build") / "test" / row["test"]
    keep = take_prepared(row, prepared, copy)
    test = subprocess.Popen(["make", "-s", "BUILD=build"] + keep + [str(folder / "result")],
                            cwd=copy, env=environment,
                            stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                            start_new_session=True)
    try:
        test.wait(timeout=WALL_LIMIT)
    except subprocess.TimeoutExpired:
        os.killpg(test.pid, signal.SIGKILL)
        test.wait()
        return "TIMEOUT"
    finally:
        shutil.rmtree(copy / "build" / "sim-cache", ignore_errors=True)
    verdict = test_verdict(copy / folder, patterns)
    if verdict == "SURVIVED" and row["waiver"].startswith("equivalent"):
        return prove(row)
    return verdict


def prove(row):
    """Runs the equivalence proof that the row's waiver names, on the fresh copy."""
    found = PROOF.search(row["waiver"])
    if not found or not (ROOT / found.group(0)).exists():
        return "NO_PROOF"
    work = ROOT / "build" / "mutants" / f"{row['id']}-eqy"
    proof = subprocess.Popen(["eqy", "-f", "-d", str(work.relative_to(ROOT)), found.group(0)],
                             cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                             start_new_session=True)
    try:
        code = proof.wait(timeout=PROOF_LIMIT)
    except subprocess.TimeoutExpired:
        os.killpg(proof.pid, signal.SIGKILL)
        proof.wait()
        return "PROOF_TIMEOUT"
    return "EQUIVALENT" if code == 0 else "NOT_PROVED"


def unmutated(row, baseline):
    """The row's test as it ran on the unmutated tree: PASS, FAIL or NOT_RUN."""
    result = pathlib.Path(baseline) / row["test"] / "result"
    if not result.exists():
        return "NOT_RUN"
    return "PASS" if result.read_text().split() == ["PASS"] else "FAIL"


def report(rows, verdicts, baseline):
    """A verdict counts only where the row's test passes on the unmutated tree."""
    failures = 0
    counted = []
    for row, verdict in zip(rows, verdicts):
        note = ""
        plain = unmutated(row, baseline)
        if plain == "FAIL":
            note = " (not counted, the test fails on the unmutated tree)"
        elif plain == "NOT_RUN":
            note = " (not counted, the test did not run on the unmutated tree)"
        elif verdict == "SURVIVED" and row["waiver"].startswith("waived"):
            note = f" ({row['waiver']})"
        if plain != "PASS" or (verdict not in ("KILLED", "EQUIVALENT") and not note):
            failures += 1
        counted.append(verdict if plain == "PASS" else "UNMUTATED_" + plain)
        print(f"{row['id']} {row['test']} {verdict}{note}")
    verdicts = counted
    killed = verdicts.count("KILLED")
    equivalent = verdicts.count("EQUIVALENT")
    excused = sum(v == "SURVIVED" and r["waiver"].startswith("waived")
                  for r, v in zip(rows, verdicts))
    print(f"mutants: {killed} killed, {equivalent} proved equivalent, "
          f"{excused} waived, {failures} failed")
    waivers = sum(row["waiver"].startswith("waived") for row in read_table())
    if waivers > MAX_WAIVERS:
        print(f"mutants: {waivers} rows waived, at most {MAX_WAIVERS} allowed")
        failures += 1
    return 1 if failures or not rows else 0


def log_patterns(args):
    return argparse.Namespace(build_error=re.compile(args.build_error),
                              run_failure=re.compile(args.run_failure))


def run(args):
    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    patterns = log_patterns(args)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(lambda row: run_one(row, patterns), rows))
    return report(rows, verdicts, args.baseline)


def run_single(args):
    rows = [row for row in read_table() if row["id"] == args.id]
    if len(rows) != 1:
        sys.exit(f"mutants: no single row {args.id}")
    verdict = run_one(rows[0], log_patterns(args), args.prepared)
    pathlib.Path(args.verdict).write_text(verdict + "\n")
    print(f"mutant {args.id}: {verdict}")
    return 0


def report_folder(args):
    """A row without a verdict file in the folder was not run, which fails."""
    rows = read_table()
    verdicts = []
    for row in rows:
        path = pathlib.Path(args.folder) / f"{row['id']}.verdict"
        words = path.read_text().split() if path.exists() else []
        verdicts.append(words[0] if words else "NOT_RUN")
    return report(rows, verdicts, args.baseline)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("files", nargs="+")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--control", type=int)
    draw_parser.add_argument("--test", action="append", default=[],
                             help="FOLDER=TEST or FILE=TEST, the file taking precedence")
    draw_parser.add_argument("--only", action="append", default=[],
                             help="FILE=REGEX, draw only the lines of FILE that match")
    draw_parser.add_argument("--exclude", action="append", default=[],
                             help="FILE=REGEX, never draw the lines of FILE that match")
    locate_parser = sub.add_parser("locate")
    locate_parser.add_argument("ids", nargs="*")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--baseline", default=str(BASELINE),
                            help="results of the tests on the unmutated tree")
    one_parser = sub.add_parser("one")
    one_parser.add_argument("id")
    one_parser.add_argument("verdict")
    one_parser.add_argument("--prepared",
                            help="folder of the tests on the unmutated tree, whose prepared inputs the row takes")
    for command in (run_parser, one_parser):
        command.add_argument("--build-error", required=True,
                             help="REGEX of a compile error line in the simulator's log")
        command.add_argument("--run-failure", required=True,
                             help="REGEX of a failed check, assertion or watchdog line")
    report_parser = sub.add_parser("report")
    report_parser.add_argument("folder")
    report_parser.add_argument("--baseline", default=str(BASELINE),
                               help="results of the tests on the unmutated tree")
    args = parser.parse_args()
    if args.command == "locate":
        return locate_all(args)
    if args.command == "one":
        return run_single(args)
    if args.command == "report":
        return report_folder(args)
    if args.command == "draw":
        args.test = dict(item.split("=", 1) for item in args.test)
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
