#!/usr/bin/env python3
"""Summarize the synthesis and timing reports of each synthesized top."""

import json
import re
import sys
from collections import Counter
from pathlib import Path

MACRO_PREFIXES = ("fakeram", "fakeregfile")
FLOP_PREFIXES = ("DFF", "DHL", "DLL", "SDF")
PATH_LIMIT = 20
BOUNDARY_DEPTH = 8


def strip_flop(name):
    # Drop the cell type that Yosys appends to a register name
    return re.sub(r"\$_[A-Z0-9_]+_$", "", name)


def load_stat(path):
    # Skip the messages Yosys logs while it reads the compressed libraries
    text = path.read_text()
    start = text.find("\n{")
    return json.loads(text[start + 1 :] if start >= 0 else text)


def expand(modules, name, memo):
    """Count the cells of a module with those of its submodules, and its area."""
    if name in memo:
        return memo[name]
    module = modules[name]
    cells = Counter()
    # The JSON area of a module already holds that of its submodules, unlike
    # the text report, so it is taken as it is
    area = module.get("area", 0.0)
    for cell_type, count in module.get("num_cells_by_type", {}).items():
        key = "\\" + cell_type
        if key in modules:
            sub_cells, _ = expand(modules, key, memo)
            for sub_type, sub_count in sub_cells.items():
                cells[sub_type] += count * sub_count
        else:
            cells[cell_type] += count
    memo[name] = (cells, area)
    return memo[name]


def cell_figures(cells, area):
    macros = {k: v for k, v in cells.items() if k.startswith(MACRO_PREFIXES)}
    flops = sum(v for k, v in cells.items() if k.startswith(FLOP_PREFIXES))
    total = sum(cells.values())
    return {
        "cells": total,
        "std_cells": total - sum(macros.values()),
        "flops": flops,
        "macros": macros,
        "area": area,
    }


def read_stat(path, top):
    stat = load_stat(path)
    modules = stat["modules"]
    memo = {}
    key = "\\" + top
    if key not in modules:
        raise ValueError(f"{path} has no module {top}")
    return cell_figures(*expand(modules, key, memo)), modules, memo


def read_timing(path):
    values = {}
    for line in path.read_text().splitlines():
        key, value = line.split()
        values[key] = float(value)
    for key in ("worst_setup_slack_ps", "total_negative_slack_ps", "worst_hold_slack_ps"):
        if key not in values:
            raise ValueError(f"{path} has no {key}")
    return values


def read_paths(path):
    """Parse an OpenSTA path report into start, end, group, slack and depth."""
    paths = []
    for block in path.read_text().split("Startpoint: ")[1:]:
        start_line, rest = block.split("\n", 1)
        start = start_line.split(" (")[0]
        end_match = re.search(r"^Endpoint: (\S+)", rest, re.M)
        group_match = re.search(r"^Path Group: (\S+)", rest, re.M)
        slack_match = re.search(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)", rest, re.M)
        if not (end_match and group_match and slack_match):
            raise ValueError(f"{path}: cannot parse the path from {start}")
        end = end_match.group(1)
        arrival = rest.split("data arrival time")[0]
        instances = []
        for pin in re.findall(r"\s(\S+)/\S+ \(([A-Za-z0-9_]+)\)\s*$", arrival, re.M):
            if pin[0] not in instances:
                instances.append(pin[0])
        # Logic depth counts the cells between the launch and the capture
        inner = [i for i in instances if i not in (start, end, end.rsplit("/", 1)[0])]
        paths.append(
            {
                "group": group_match.group(1),
                "start": strip_flop(start),
                "end": strip_flop(end),
                "slack": float(slack_match.group(1)),
                "depth": len(inner),
            }
        )
    return paths


def read_instances(path):
    """Read the instances of kept modules in the top, one 'instance module' a line."""
    if not path.exists():
        return []
    return [tuple(line.split()) for line in path.read_text().splitlines() if line.strip()]


def read_boundaries(path):
    """Parse the worst path through each unit input bus, written by sta.tcl."""
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        try:
            if len(fields) == 4 and fields[2] == "unconstrained":
                rows.append({"instance": fields[0], "bus": fields[1], "slack": None, "loads": int(fields[3])})
                continue
            if len(fields) != 8:
                raise ValueError
            instance, bus, slack, start, end, launch, capture, start_instance = fields
            rows.append(
                {
                    "instance": instance,
                    "bus": bus,
                    "slack": float(slack),
                    "start": strip_flop(start),
                    "end": strip_flop(end),
                    "launch": int(launch),
                    "capture": int(capture),
                    "start_instance": start_instance,
                }
            )
        except ValueError:
            raise ValueError(f"{path}:{number}: cannot parse '{line}'") from None
    if not rows:
        raise ValueError(f"{path} holds no bus")
    return rows


def deep_side(row):
    sides = [side for side in ("launch", "capture") if row[side] > BOUNDARY_DEPTH]
    return " and ".join(sides)


def boundary_table(unit, top, rows):
    """Tabulate the worst path through each unit input bus, worst slack first."""
    table = [
        f"Unit boundaries of {top} ({unit}), worst setup path through each input bus of a unit",
        f"A side deeper than {BOUNDARY_DEPTH} cells is flagged in the last column.",
        "",
        "| Unit | Bus | Slack (ps) | Start point | End point | Launch cells | Capture cells | Start unit "
        f"| Deeper than {BOUNDARY_DEPTH} |",
        "|---|---|---|---|---|---|---|---|---|",
    ]
    timed = sorted((r for r in rows if r["slack"] is not None), key=lambda r: r["slack"])
    for r in timed:
        table.append(
            f"| {r['instance']} | {r['bus']} | {r['slack']:.1f} | {r['start']} | {r['end']} | "
            f"{r['launch']} | {r['capture']} | {r['start_instance']} | {deep_side(r)} |"
        )
    for r in rows:
        if r["slack"] is None:
            reason = "no load in the unit" if r["loads"] == 0 else f"{r['loads']} loads"
            table.append(f"| {r['instance']} | {r['bus']} | unconstrained | {reason} | | | | | |")
    table.append("")
    return table


def unit_table(unit, top, instances, modules, memo, stat, timing, paths, hold_paths):
    """Tabulate the cells and the worst slack of each kept instance of the top."""

    def worst(group_paths, group):
        slacks = [p["slack"] for p in group_paths if p["group"] == group]
        return f"{min(slacks):.1f}" if slacks else "none"

    def macro_text(macros):
        return ", ".join(f"{v} {k}" for k, v in sorted(macros.items())) or "none"

    table = [
        f"Cells and worst slack of each unit of {top} ({unit})",
        "",
        "| Unit | Module | Standard cells | Flops | Macros | Area (um2) | Worst setup slack (ps) "
        "| Worst hold slack (ps) |",
        "|---|---|---|---|---|---|---|---|",
    ]
    groups = {}
    unit_area = 0.0
    for instance, module in instances:
        groups.setdefault(module, []).append(instance)
    for module, names in groups.items():
        figures = cell_figures(*expand(modules, "\\" + module, memo))
        count = len(names)
        label = names[0] if count == 1 else f"{count} instances"
        group = module.removeprefix("rtm_")
        unit_area += count * figures["area"]
        table.append(
            f"| {label} | {module} | {count * figures['std_cells']:,} | {count * figures['flops']:,} | "
            f"{macro_text({k: count * v for k, v in figures['macros'].items()})} | "
            f"{count * figures['area']:,.1f} | {worst(paths, group)} | {worst(hold_paths, group)} |"
        )
    own = modules["\\" + top]
    own_cells = Counter(
        {k: v for k, v in own.get("num_cells_by_type", {}).items() if "\\" + k not in modules}
    )
    own_figures = cell_figures(own_cells, own.get("area", 0.0))
    table.append(
        f"| glue and ports | {top} | {own_figures['std_cells']:,} | {own_figures['flops']:,} | "
        f"{macro_text(own_figures['macros'])} | {stat['area'] - unit_area:,.1f} | "
        f"{worst(paths, 'top')} / outputs {worst(paths, 'outputs')} | "
        f"{worst(hold_paths, 'top')} / outputs {worst(hold_paths, 'outputs')} |"
    )
    table.append(
        f"| total | {top} | {stat['std_cells']:,} | {stat['flops']:,} | {macro_text(stat['macros'])} | "
        f"{stat['area']:,.1f} | {timing['worst_setup_slack_ps']:.1f} | {timing['worst_hold_slack_ps']:.1f} |"
    )
    table.append("")
    return table


def main():
    if len(sys.argv) < 3:
        print("usage: summary.py SYNTH_DIR UNIT...")
        return 2
    synth_dir = Path(sys.argv[1])
    units = sys.argv[2:]
    passed = failed = 0
    lines = []
    tables = []
    all_paths = []

    for unit in units:
        unit_dir = synth_dir / unit
        print(f"summary: reading {unit_dir}")
        try:
            if not (unit_dir / "files.f").exists():
                raise FileNotFoundError(f"rtl/{unit}/files.f is missing, not synthesized")
            for name in ("settings.txt", "check.txt", "stat.json", "timing.txt", "setup_paths.txt"):
                if not (unit_dir / name).exists():
                    raise FileNotFoundError(f"{unit_dir / name} is missing, see the logs there")
            problems = re.search(r"Found and reported (\d+) problems", (unit_dir / "check.txt").read_text())
            if not problems:
                raise ValueError(f"{unit_dir / 'check.txt'} has no result line")
            if int(problems.group(1)) > 0:
                raise ValueError(f"the netlist check found {problems.group(1)} problems, see check.txt")
            settings = (unit_dir / "settings.txt").read_text().splitlines()
            top = settings[0].split()[1]
            stat, modules, memo = read_stat(unit_dir / "stat.json", top)
            instances = read_instances(unit_dir / "instances.txt")
            timing = read_timing(unit_dir / "timing.txt")
            paths = read_paths(unit_dir / "setup_paths.txt")
            if not paths:
                raise ValueError(f"{unit_dir / 'setup_paths.txt'} holds no path")
            hold_paths = read_paths(unit_dir / "hold_paths.txt") if instances else []
            boundaries = []
            if instances:
                boundary_path = unit_dir / "boundary_paths.txt"
                if not boundary_path.exists():
                    raise FileNotFoundError(f"{boundary_path} is missing, see sta.log there")
                boundaries = read_boundaries(boundary_path)
        except (OSError, ValueError, KeyError) as err:
            print(f"summary: {unit} FAILED: {err}")
            lines.append(f"{unit:6s} FAILED: {err}")
            failed += 1
            continue

        paths.sort(key=lambda p: p["slack"])
        worst = paths[0]
        reg = [p for p in paths if p["group"] == "reg_to_reg"]
        macros = ", ".join(f"{k} x{v}" for k, v in sorted(stat["macros"].items())) or "none"
        wns = timing["worst_setup_slack_ps"]
        met = wns >= 0.0
        verdict = "met" if met else "VIOLATED"
        lines.append(
            f"{unit:6s} cells {stat['std_cells']:>8d}  flops {stat['flops']:>7d}  "
            f"macros {sum(stat['macros'].values()):>5d}  area {stat['area']:>11.1f} um2  "
            f"setup {wns:>8.1f} ps ({verdict})  hold {timing['worst_hold_slack_ps']:>7.1f} ps"
        )
        lines.append("       " + ", ".join(settings[1:]))
        lines.append(f"       macros: {macros}")
        lines.append(
            f"       worst: {worst['start']} -> {worst['end']} "
            f"({worst['group']}, depth {worst['depth']}, {worst['slack']:.1f} ps)"
        )
        if reg:
            lines.append(
                f"       worst register path: {reg[0]['start']} -> {reg[0]['end']} "
                f"(depth {reg[0]['depth']}, {reg[0]['slack']:.1f} ps)"
            )
        if instances:
            tables.extend(unit_table(unit, top, instances, modules, memo, stat, timing, paths, hold_paths))
            tables.extend(boundary_table(unit, top, boundaries))
            timed = [r for r in boundaries if r["slack"] is not None]
            lines.append(
                f"       unit boundaries: {len(timed)} input buses timed, "
                f"{len(boundaries) - len(timed)} unconstrained, "
                f"{sum(1 for r in timed if deep_side(r))} deeper than {BOUNDARY_DEPTH} cells on one side"
            )
            lines.append("       worst path of each group:")
            for group in sorted({p["group"] for p in paths}):
                p = min((q for q in paths if q["group"] == group), key=lambda q: q["slack"])
                lines.append(
                    f"       {group:10s} {p['slack']:>8.1f} ps, depth {p['depth']:>3d}: "
                    f"{p['start']} -> {p['end']}"
                )
        for p in paths:
            all_paths.append((unit, p))
        if met:
            passed += 1
        else:
            failed += 1

    report = ["Synthesis summary (slow corner, 1667 ps clock)", ""] + lines + [""]
    report.append("Worst setup paths per unit")
    report.append(f"{'unit':6s} {'group':10s} {'slack_ps':>9s} {'depth':>5s}  startpoint -> endpoint")
    for unit in units:
        unit_paths = sorted((p for u, p in all_paths if u == unit), key=lambda p: p["slack"])
        for p in unit_paths[:PATH_LIMIT]:
            report.append(
                f"{unit:6s} {p['group']:10s} {p['slack']:>9.1f} {p['depth']:>5d}  "
                f"{p['start']} -> {p['end']}"
            )
    report.append("")
    report.extend(tables)
    report.append(f"{passed} passed, {failed} failed")
    out = synth_dir / ("summary-" + "-".join(units) + ".txt" if len(units) < 4 else "summary.txt")
    out.write_text("\n".join(report) + "\n")
    print("\n".join(lines))
    print(f"summary: written to {out}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
