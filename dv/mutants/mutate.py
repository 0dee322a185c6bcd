#!/usr/bin/env python3
# =============================================================================
# mutate.py : draw, apply and run one-line RTL mutants
# =============================================================================
"""Planted RTL faults for measuring the tests.

draw FILES... --count N --seed S   draws lines with shuf and appends rows
run [IDS...]                       applies each row to a copy and runs its test
"""
import argparse
import concurrent.futures
import csv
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
MAX_WAIVERS = 2
FIELDS = ["id", "file", "line", "kind", "old", "new", "test", "waiver"]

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


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = []
    for name in args.files:
        lines = (ROOT / name).read_text().splitlines()
        for number, text in enumerate(lines, start=1):
            if SKIP.match(text) or not text.strip():
                continue
            if (name, str(number)) in taken or mutate_line(text) is None:
                continue
            candidates.append(f"{name}:{number}")
    seed_file = ROOT / "build" / "mutant-seed"
    seed_file.parent.mkdir(exist_ok=True)
    seed_file.write_bytes((str(args.seed) * 4096).encode())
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
            "test": args.test.get(name.split("/")[1], ""),
            "waiver": "",
        })
        next_id += 1
    write_table(rows)


def run_one(row):
    copy = ROOT / "build" / "mutants" / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "LINE_GONE"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    built = subprocess.run(
        ["slang", "-q", "--top", "tdpd_top", "-f", "rtl/tdpd.f", "-f", "rtl/sva/tdpd_sva.f"],
        cwd=copy, capture_output=True, text=True)
    if built.returncode != 0:
        return "NO_BUILD"
    # a wall-clock limit ends a hung run, which is never counted as a kill
    test = subprocess.Popen(["make", "-s", f"check-{row['test']}"], cwd=copy,
                            stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                            start_new_session=True)
    try:
        code = test.wait(timeout=WALL_LIMIT)
    except subprocess.TimeoutExpired:
        os.killpg(test.pid, signal.SIGKILL)
        test.wait()
        return "TIMEOUT"
    return "KILLED" if code != 0 else "SURVIVED"


def run(args):
    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count()) as pool:
        verdicts = list(pool.map(run_one, rows))
    waived = {row["id"] for row in rows if row.get("waiver")}
    failures = 0
    for row, verdict in zip(rows, verdicts):
        note = ""
        if verdict == "SURVIVED" and row["id"] in waived:
            note = f" ({row['waiver']})"
        elif verdict != "KILLED":
            failures += 1
        print(f"{row['id']} {row['test']} {verdict}{note}")
    killed = verdicts.count("KILLED")
    equivalent = sum(v == "SURVIVED" and r["waiver"].startswith("equivalent")
                     for r, v in zip(rows, verdicts))
    excused = sum(v == "SURVIVED" and r["id"] in waived for r, v in zip(rows, verdicts))
    print(f"mutants: {killed} killed, {equivalent} proved equivalent, "
          f"{excused - equivalent} waived, {failures} failed")
    waivers = sum(row["waiver"].startswith("waived") for row in read_table())
    if waivers > MAX_WAIVERS:
        print(f"mutants: {waivers} rows waived, at most {MAX_WAIVERS} allowed")
        failures += 1
    return 1 if failures or not rows else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("files", nargs="+")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--control", type=int)
    draw_parser.add_argument("--test", action="append", default=[])
    run_parser = sub.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        args.test = dict(item.split("=", 1) for item in args.test)
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
