#!/usr/bin/env python3
"""Line, branch and cover-point figures of the RTL from Verilator coverage data."""

import argparse
import collections
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '(.*)' (\d+)$")
ENTRY = re.compile(r"^(\S+):(\d+)(?:\s+(\w+))?\s*(?:#\s*(.*))?$")
BIN_ENTRY = re.compile(r"^bin\s+(\S+)\s*(?:#\s*(.*))?$")


class CoverageError(Exception):
    pass


def fields_of(text, where):
    """Key and value pairs of one record, written as \\1key\\2value."""
    fields = {}
    for part in text.split("\x01"):
        if not part:
            continue
        if "\x02" not in part:
            raise CoverageError("%s: field without a value: %r" % (where, part))
        key, value = part.split("\x02", 1)
        fields[key] = value
    return fields


def read_records(path):
    records = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0].strip() != HEADER:
        raise CoverageError("%s: not a Verilator coverage file (no %r line)" % (path, HEADER))
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        match = RECORD.match(line)
        if not match:
            raise CoverageError("%s:%d: cannot parse %r" % (path, number, line[:120]))
        records.append((fields_of(match.group(1), "%s:%d" % (path, number)), int(match.group(2))))
    return records


def rtl_path(name):
    """The path below the repository root, or None outside rtl/ and for checkers."""
    if os.path.isabs(name):
        name = os.path.relpath(name, ROOT)
    name = os.path.normpath(name)
    if not name.startswith("rtl" + os.sep) or name.endswith("_sva.sv"):
        return None
    return name


def unit_of(path):
    parts = path.split(os.sep)
    return parts[1] if len(parts) > 2 else "top"


def read_exclusions(path):
    """Entries file:line [kind] and bin name, each with its reason on its own or the previous line."""
    entries = []
    bin_entries = []
    errors = []
    previous_comment = None
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            line = raw.strip()
            if not line:
                previous_comment = None
                continue
            if line.startswith("#"):
                text = line.lstrip("#").strip()
                previous_comment = text if previous_comment is None else previous_comment + " " + text
                continue
            match = BIN_ENTRY.match(line)
            if match:
                reason = (match.group(2) or "").strip() or previous_comment
                if not reason:
                    errors.append("%s:%d: bin without a reason" % (path, number))
                bin_entries.append({"name": match.group(1), "reason": reason,
                                    "where": "%s:%d" % (path, number)})
                previous_comment = None
                continue
            match = ENTRY.match(line)
            if not match:
                errors.append("%s:%d: cannot parse %r" % (path, number, line))
                previous_comment = None
                continue
            reason = (match.group(4) or "").strip() or previous_comment
            if not reason:
                errors.append("%s:%d: exclusion without a reason" % (path, number))
            entries.append({"file": os.path.normpath(match.group(1)), "line": int(match.group(2)),
                            "kind": match.group(3), "reason": reason, "where": "%s:%d" % (path, number),
                            "points": 0})
            previous_comment = None
    return entries, bin_entries, errors


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", nargs="+", help="coverage data of every run")
    parser.add_argument("--merged", required=True, help="merged data file to write")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--unhit", help="file that receives the list of points not hit")
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--tool", default="verilator_coverage")
    args = parser.parse_args()

    problems = []

    # Check every input before merging
    print("coverage: reading %d data files" % len(args.data), flush=True)
    for path in args.data:
        if not os.path.isfile(path):
            problems.append("%s: missing, its run wrote no coverage data" % path)
        elif os.path.getsize(path) == 0:
            problems.append("%s: empty" % path)
        else:
            with open(path, encoding="utf-8", errors="replace") as handle:
                if handle.readline().strip() != HEADER:
                    problems.append("%s: not a Verilator coverage file" % path)
    if problems:
        for problem in problems:
            print("coverage: ERROR %s" % problem)
        print("coverage: 0 passed, 1 failed")
        return 1

    # Merge with the standard tool, then read the result
    os.makedirs(os.path.dirname(os.path.abspath(args.merged)), exist_ok=True)
    result = subprocess.run([args.tool, "--write", args.merged] + args.data,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        print(result.stdout)
        print("coverage: ERROR %s exited with %d" % (args.tool, result.returncode))
        print("coverage: 0 passed, 1 failed")
        return 1
    try:
        records = read_records(args.merged)
        entries, bin_entries, errors = read_exclusions(args.exclusions)
    except (CoverageError, OSError) as error:
        print("coverage: ERROR %s" % error)
        print("coverage: 0 passed, 1 failed")
        return 1
    problems.extend(errors)

    # Sum each code point over instances and builds, and each bin over builds
    points = collections.Counter()
    bins = collections.Counter()
    other = collections.Counter()
    for fields, count in records:
        kind = fields.get("t")
        if kind in ("line", "branch"):
            path = rtl_path(fields.get("f", ""))
            if path is None:
                continue
            try:
                key = (path, int(fields["l"]), int(fields.get("n", "0")), kind, fields.get("o", ""))
            except (KeyError, ValueError):
                problems.append("record without a line number: %r" % fields)
                continue
            points[key] += count
        elif kind == "covergroup":
            group = fields.get("page", "").split("/", 1)[-1]
            bins[(group, fields.get("h", ""))] += count
        else:
            other[kind] += 1
    if not points:
        problems.append("no line or branch point of rtl/ in the data")
    if not bins:
        problems.append("no cover-point bin in the data")
    for kind, count in sorted(other.items(), key=lambda item: str(item[0])):
        print("coverage: %d records of type %s not counted" % (count, kind))

    # Apply the exclusions; each must match a point that no run reached
    excluded = set()
    for entry in entries:
        for key, count in points.items():
            if key[0] == entry["file"] and key[1] == entry["line"] and \
                    (entry["kind"] is None or entry["kind"] == key[4]):
                entry["points"] += 1
                excluded.add(key)
                if count > 0:
                    problems.append("%s: excluded point %s:%d %s was hit %d times" % (
                        entry["where"], key[0], key[1], key[4], count))
        if entry["points"] == 0:
            problems.append("%s: exclusion %s:%d%s matches no point" % (
                entry["where"], entry["file"], entry["line"],
                " " + entry["kind"] if entry["kind"] else ""))

    # Figures per unit and for the whole RTL
    totals = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    unhit = []
    for key, count in sorted(points.items()):
        unit = unit_of(key[0])
        if key in excluded:
            totals[unit]["excluded"] += 1
            continue
        for name in (unit, "whole RTL"):
            totals[name][key[3]][1] += 1
            if count > 0:
                totals[name][key[3]][0] += 1
        if count == 0:
            unhit.append(key)

    print("coverage: %-10s %22s %22s %9s" % ("unit", "line points", "branch points", "excluded"))
    for name in sorted(n for n in totals if n != "whole RTL") + ["whole RTL"]:
        figures = totals[name]
        line_hit, line_total = figures["line"]
        branch_hit, branch_total = figures["branch"]
        excluded_count = sum(totals[n]["excluded"] for n in totals) if name == "whole RTL" \
            else figures["excluded"]
        print("coverage: %-10s %6.1f %% (%5d / %5d) %6.1f %% (%5d / %5d) %9d" % (
            name, percent(line_hit, line_total), line_hit, line_total,
            percent(branch_hit, branch_total), branch_hit, branch_total, excluded_count))

    # Points not hit, as file:line.column and the kind of point
    listing = ["%s:%d.%d %s %s" % key for key in unhit]
    print("coverage: %d points not hit" % len(listing))
    for text in listing:
        print("coverage:   not hit %s" % text)
    if args.unhit:
        with open(args.unhit, "w") as handle:
            handle.write("".join(text + "\n" for text in listing))

    # Cover points of the test plan, without the bins that left it
    left = {}
    for entry in bin_entries:
        matched = [key for key in bins if key[1] == entry["name"]]
        if not matched:
            problems.append("%s: bin %s is not in the data" % (entry["where"], entry["name"]))
        for key in matched:
            left[key] = entry
            if bins[key] > 0:
                problems.append("%s: bin %s left the plan but was hit %d times" % (
                    entry["where"], entry["name"], bins[key]))
    for key, entry in sorted(left.items()):
        print("coverage: bin %s left the plan: %s" % (key[1], entry["reason"]))
    bins = collections.Counter({key: count for key, count in bins.items() if key not in left})
    bins_hit = sum(1 for count in bins.values() if count > 0)
    print("coverage: cover points %d of %d bins hit" % (bins_hit, len(bins)))
    for (group, name), count in sorted(bins.items()):
        if count == 0:
            print("coverage:   bin not hit %s %s" % (group, name))
            problems.append("cover bin %s %s not hit" % (group, name))

    whole = totals["whole RTL"]
    line_figure = percent(*whole["line"])
    branch_figure = percent(*whole["branch"])
    if line_figure < args.threshold:
        problems.append("line coverage %.1f %% below %.0f %%" % (line_figure, args.threshold))
    if branch_figure < args.threshold:
        problems.append("branch coverage %.1f %% below %.0f %%" % (branch_figure, args.threshold))

    for problem in problems:
        print("coverage: FAIL %s" % problem)
    print("coverage: lines %.1f %%, branches %.1f %%, cover bins %d of %d, %d exclusions, %d bins left the plan" % (
        line_figure, branch_figure, bins_hit, len(bins), len(entries), len(left)))
    print("coverage: %d passed, %d failed" % (0 if problems else 1, 1 if problems else 0))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
