#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout results of each run and their verdict
# =============================================================================

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
PERIOD_PS = 2713.0

CORNER_LINES = [
    (re.compile(r"^clock period (?P<value>[-\d.]+)$"), "period"),
    (re.compile(r"^corner (?P<corner>\w+) (?P<key>setup|hold) (?P<value>[-\d.]+)$"), "slack"),
    (re.compile(r"^routed nets (?P<value>\d+)$"), "routed"),
    (re.compile(r"^unrouted nets (?P<value>\d+)$"), "unrouted"),
]

UNCERTAINTY_LINE = re.compile(
    r"^set_clock_uncertainty(?: -(?P<check>setup|hold))? (?P<value>[-\d.]+) "
    r"(?:clk|\{clk\}|\[get_clocks \{?clk\}?\])$")

PATH_TYPE_LINE = re.compile(r"^Path Type: (?P<delay>max|min)$")
PATH_CORNER_LINE = re.compile(r"^Corner: (?P<corner>\w+)$")
PATH_UNCERTAINTY_LINE = re.compile(r"^(?P<value>[-\d.]+) +[-\d.]+ +clock uncertainty$")

METRICS = {
    "cells": ("6_report.json", "finish__design__instance__count__stdcell"),
    "macros": ("6_report.json", "finish__design__instance__count__macros"),
    "area": ("6_report.json", "finish__design__instance__area"),
    "drc": ("5_2_route.json", "detailedroute__route__drc_errors"),
}


class ReportError(Exception):
    pass


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    result = {"corners": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        for pattern, key in CORNER_LINES:
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        value = match.group("value")
        if key == "slack":
            figures = result["corners"].setdefault(match.group("corner"), {})
            figures[match.group("key")] = float(value)
        elif key in ("routed", "unrouted"):
            result[key] = int(value)
        else:
            result[key] = float(value)
    for corner in CORNERS:
        figures = result["corners"].get(corner)
        if figures is None:
            raise ReportError(f"{path}: no section for corner {corner}")
        for key in ("setup", "hold"):
            if key not in figures:
                raise ReportError(f"{path}: corner {corner} has no {key} figure")
    for key in ("period", "routed", "unrouted"):
        if key not in result:
            raise ReportError(f"{path}: no {key} line")
    return result


def read_uncertainty(path):
    """Setup and hold uncertainty of clk in the final constraints."""
    if not path.is_file():
        raise ReportError(f"missing constraints {path}")
    uncertainty = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line.startswith("set_clock_uncertainty"):
            continue
        match = UNCERTAINTY_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        checks = [match.group("check")] if match.group("check") else ["setup", "hold"]
        for check in checks:
            uncertainty[check] = float(match.group("value"))
    return uncertainty


def read_path_uncertainty(path):
    """Uncertainty that the timer gave the worst path of each corner and check.

    The paths are printed with one decimal, so they are compared with the
    constraints to 0.05 ps.
    """
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    applied = {}
    delay = corner = None
    for line in path.read_text().splitlines():
        line = line.strip()
        match = PATH_TYPE_LINE.match(line)
        if match:
            delay = match.group("delay")
            corner = None
            continue
        match = PATH_CORNER_LINE.match(line)
        if match:
            corner = match.group("corner")
            continue
        match = PATH_UNCERTAINTY_LINE.match(line)
        if match:
            if delay is None or corner is None:
                raise ReportError(f"{path}: clock uncertainty outside a path: {line}")
            check = "setup" if delay == "max" else "hold"
            applied[(corner, check)] = abs(float(match.group("value")))
    return applied


def read_metric(logs, file_name, key):
    path = logs / file_name
    if not path.is_file():
        raise ReportError(f"missing metrics {path}")
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise ReportError(f"{path}: no metric {key}")
    return metrics[key]


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing router DRC report {path}")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type:"))


def read_run_time(logs):
    """Sum of the step times that the flow writes at the end of each log."""
    seconds = 0.0
    steps = 0
    for path in sorted(logs.glob("*.log")):
        for line in path.read_text(errors="replace").splitlines():
            if not line.startswith("Elapsed time:"):
                continue
            match = re.match(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec", line)
            if not match:
                raise ReportError(f"{path}: unparsed line: {line}")
            hours, minutes, secs = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            steps += 1
    if not steps:
        raise ReportError(f"{logs}: no step times in the logs")
    return round(seconds)


def read_run(folder):
    run = read_corners(folder / "reports" / "6_corners.rpt")
    for name, (file_name, key) in METRICS.items():
        run[name] = read_metric(folder / "logs", file_name, key)
    drc_listed = count_drc(folder / "reports" / "5_route_drc.rpt")
    if drc_listed != run["drc"]:
        raise ReportError(
            f"{folder}: router DRC count {run['drc']} differs from the {drc_listed} listed")
    run["seconds"] = read_run_time(folder / "logs")
    run["uncertainty"] = read_uncertainty(folder / "results" / "6_final.sdc")
    run["applied"] = read_path_uncertainty(folder / "reports" / "6_corner_paths.rpt")
    return run


def verdict(run):
    faults = []
    if run["period"] != PERIOD_PS:
        faults.append(f"clock period {run['period']:.1f} ps, not {PERIOD_PS:.1f} ps")
    for corner in CORNERS:
        figures = run["corners"][corner]
        if figures["setup"] < 0:
            faults.append(f"setup slack {figures['setup']:.1f} ps at {corner}")
        if figures["hold"] < 0:
            faults.append(f"hold slack {figures['hold']:.1f} ps at {corner}")
    for check in ("setup", "hold"):
        value = run["uncertainty"].get(check)
        if value is None:
            faults.append(f"no {check} clock uncertainty in the final constraints")
            continue
        if value <= 0:
            faults.append(f"{check} clock uncertainty {value:.1f} ps")
        for corner in CORNERS:
            applied = run["applied"].get((corner, check))
            if applied is None:
                faults.append(f"worst {check} path at {corner} carries no clock uncertainty")
            elif abs(applied - value) > 0.05:
                faults.append(f"worst {check} path at {corner} carries {applied:.1f} ps of "
                              f"clock uncertainty, not {value:.1f} ps")
    if run["unrouted"]:
        faults.append(f"{run['unrouted']} unrouted nets")
    if run["drc"]:
        faults.append(f"{run['drc']} router DRC violations")
    return faults


def main(folders):
    header = ("run", "cells", "macros", "area um2", "unc setup", "unc hold", "WC setup",
              "WC hold", "BC setup", "BC hold", "unrouted", "DRC", "time s")
    row = "{:<17} {:>8} {:>6} {:>10} {:>9} {:>9} {:>9} {:>9} {:>9} {:>9} {:>8} {:>5} {:>7}"
    print(row.format(*header))
    failed = []
    for folder in map(Path, folders):
        name = folder.name
        try:
            run = read_run(folder)
        except (ReportError, ValueError) as error:
            print(row.format(name, *["?"] * 12))
            failed.append(f"{name}: {error}")
            continue
        wc = run["corners"]["WC"]
        bc = run["corners"]["BC"]
        uncertainty = [run["uncertainty"].get(check) for check in ("setup", "hold")]
        uncertainty = ["none" if value is None else f"{value:.1f}" for value in uncertainty]
        print(row.format(name, run["cells"], run["macros"], f"{run['area']:.1f}",
                         *uncertainty, f"{wc['setup']:.1f}", f"{wc['hold']:.1f}",
                         f"{bc['setup']:.1f}", f"{bc['hold']:.1f}", run["unrouted"], run["drc"],
                         run["seconds"]))
        failed.extend(f"{name}: {fault}" for fault in verdict(run))
    print()
    print("slacks in ps at the clock period of the constraints, after extraction, with the")
    print("clock uncertainty (unc) of the final constraints held back")
    for line in failed:
        print(f"FAIL {line}")
    if not failed:
        print("pnr: every run routed without DRC violation, held back setup and hold uncertainty")
        print("     and meets setup and hold at WC and BC")
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) < 2:
        sys.exit("usage: pnr_report.py RUN_FOLDER...")
    sys.exit(main(sys.argv[1:]))
