#!/usr/bin/env python3
# Layout report of the OpenROAD flow runs

import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")
FINISH_METRICS = {
    "cells": "finish__design__instance__count__stdcell",
    "macros": "finish__design__instance__count__macros",
    "core_area": "finish__design__core__area",
    "utilization": "finish__design__instance__utilization",
}
ROUTE_DRC_METRIC = "detailedroute__route__drc_errors"
CORNER_LINE = re.compile(
    r"corner (\S+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$"
)
ELAPSED_LINE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path.name} is missing")
    return path.read_text(errors="replace")


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path.name} is not valid JSON ({error})") from None


def metric(metrics, key, source):
    if key not in metrics:
        raise ReportError(f"{source} has no {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{source} has {key} = {value!r}, not a number")
    return value


def number(text, what):
    try:
        return float(text)
    except ValueError:
        raise ReportError(f"cannot parse {what} '{text}'") from None


def corner_timing(reports):
    # Read the summary lines that syn/pnr_corners.tcl writes first
    text = read_text(reports / "6_corners.rpt")
    lines = text.splitlines()
    timing = {}
    unrouted = None
    for line in lines:
        if line.startswith("corner "):
            match = CORNER_LINE.match(line.strip())
            if not match:
                raise ReportError(f"6_corners.rpt: cannot parse '{line.strip()}'")
            corner = match.group(1)
            values = [number(value, f"{corner} slack") for value in match.groups()[1:]]
            if any(abs(value) > 1e6 for value in values):
                raise ReportError(f"6_corners.rpt: {corner} has no constrained path")
            timing[corner] = dict(zip(("setup_ws", "setup_tns", "hold_ws", "hold_tns"), values))
        elif line.startswith("unrouted_nets "):
            unrouted = int(number(line.split()[1], "unrouted net count"))
    for corner in CORNERS:
        if corner not in timing:
            raise ReportError(f"6_corners.rpt has no line for corner {corner}")
    if unrouted is None:
        raise ReportError("6_corners.rpt has no unrouted net count")
    return timing, unrouted


def drc_count(reports, logs):
    # Count the violations in the router's report and check them against its metric
    text = read_text(reports / "5_route_drc.rpt")
    listed = sum(1 for line in text.splitlines() if line.startswith("violation type:"))
    counted = metric(read_metrics(logs / "5_2_route.json"), ROUTE_DRC_METRIC, "5_2_route.json")
    if int(counted) != listed:
        raise ReportError(f"5_route_drc.rpt lists {listed} violations, the router counted {int(counted)}")
    return listed


def flow_time(logs):
    # Add up the elapsed time of every step and keep the largest memory
    seconds = 0.0
    peak_kb = 0
    steps = 0
    for log in sorted(logs.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            if "Elapsed time:" not in line:
                continue
            match = ELAPSED_LINE.search(line)
            if not match:
                raise ReportError(f"{log.name}: cannot parse '{line.strip()}'")
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
            steps += 1
    if steps == 0:
        raise ReportError("no step log reports its elapsed time")
    return seconds, peak_kb


def report_run(work, run):
    logs = work / "logs" / PLATFORM / run / VARIANT
    reports = work / "reports" / PLATFORM / run / VARIANT
    if not logs.is_dir():
        raise ReportError("the run has no log folder")
    finish = read_metrics(logs / "6_report.json")
    figures = {name: metric(finish, key, "6_report.json") for name, key in FINISH_METRICS.items()}
    timing, unrouted = corner_timing(reports)
    drc = drc_count(reports, logs)
    seconds, peak_kb = flow_time(logs)

    print(f"  cells {int(figures['cells'])}, macros {int(figures['macros'])}, "
          f"core area {figures['core_area']:.1f} um2, utilization {100 * figures['utilization']:.1f} %")
    print("  corner  setup WS   setup TNS  hold WS    hold TNS  (ps)")
    for corner in CORNERS:
        values = timing[corner]
        print(f"  {corner:6}  {values['setup_ws']:9.2f} {values['setup_tns']:10.2f} "
              f"{values['hold_ws']:9.2f} {values['hold_tns']:10.2f}")
    print(f"  router DRC violations {drc}, unrouted nets {unrouted}")
    hours, rest = divmod(int(seconds), 3600)
    print(f"  flow time {hours}:{rest // 60:02d}:{rest % 60:02d}, peak memory {peak_kb / 1048576:.1f} GB")

    faults = []
    for corner in CORNERS:
        if timing[corner]["setup_ws"] < 0:
            faults.append(f"{corner} setup")
        if timing[corner]["hold_ws"] < 0:
            faults.append(f"{corner} hold")
    if drc:
        faults.append("router DRC")
    if unrouted:
        faults.append("unrouted nets")
    line = (f"cells {int(figures['cells'])}, macros {int(figures['macros'])}, "
            f"util {100 * figures['utilization']:.1f} %, "
            + ", ".join(f"{corner} setup {timing[corner]['setup_ws']:.1f}/{timing[corner]['setup_tns']:.1f} "
                        f"hold {timing[corner]['hold_ws']:.1f}/{timing[corner]['hold_tns']:.1f}"
                        for corner in CORNERS)
            + f", DRC {drc}, unrouted {unrouted}, flow {hours}:{rest // 60:02d}:{rest % 60:02d}")
    return faults, line


def find_runs(works, run):
    # Take every work folder that holds a log folder of the run
    return [work for work in works if (work / "logs" / PLATFORM / run / VARIANT).is_dir()]


def main():
    args = sys.argv[1:]
    if "--" in args:
        split = args.index("--")
        works, runs = args[:split], args[split + 1:]
    else:
        works, runs = args[:1], args[1:]
    if not works or not runs:
        print("usage: pnr_report.py <flow work folder> <run>...")
        print("       pnr_report.py <flow work folder>... -- <run>...")
        return 2
    works = [Path(work) for work in works]
    passed = failed = 0
    rows = []
    for run in runs:
        found = find_runs(works, run)
        if not found:
            print(f"pnr-report: {run}")
            print(f"  FAILED, the run has no log folder in {' or '.join(str(work) for work in works)}")
            rows.append((run, "-", "FAILED, not laid out"))
            failed += 1
            continue
        for work in found:
            print(f"pnr-report: {run}" + (f" in {work}" if len(works) > 1 else ""))
            try:
                faults, line = report_run(work, run)
            except ReportError as error:
                print(f"  FAILED, {error}")
                rows.append((run, str(work), f"FAILED, {error}"))
                failed += 1
                continue
            if faults:
                verdict = f"FAILED, {', '.join(faults)}"
                failed += 1
            else:
                verdict = "passed"
                passed += 1
            print(f"  {verdict}")
            rows.append((run, str(work), f"{line}, {verdict}"))

    # Repeat one line per run for the overview
    print("pnr-report: summary")
    for run, work, text in rows:
        where = f" in {work}" if len(works) > 1 and work != "-" else ""
        print(f"  {run}{where}: {text}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
