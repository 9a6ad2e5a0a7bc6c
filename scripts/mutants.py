#!/usr/bin/env python3
"""Draw one-line RTL mutants into the table and run them against their tests."""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CONTROL_UNITS = ["csr", "seq", "dma"]
DATAPATH_UNITS = ["pyr", "warp", "grad", "iter", "prop", "post", "spad"]
FIELDS = ["id", "unit", "file", "line", "old", "new", "operator", "target", "waiver"]
RANDOM_SOURCE = "dv/mutants/random_source.bin"
MAX_WAIVERS = 2

# Lines that only declare or connect
SKIP_LINE = re.compile(
    r"^\s*($|//|/\*|\*|`|\.|\)|\(|input\b|output\b|inout\b|wire\b|reg\b|logic\b|integer\b|"
    r"genvar\b|localparam\b|parameter\b|module\b|endmodule\b|function\b|endfunction\b|task\b|"
    r"endtask\b|generate\b|endgenerate\b|begin\b|end\b|endcase\b|else\s*(begin)?\s*$|default\s*:\s*;|"
    r"case\b|casez\b|always\b|initial\b|assert\b|cover\b|property\b|bind\b)"
)
CONTROL_WORDS = re.compile(
    r"state|_cnt|count|valid|ready|busy|done|fire|full|empty|ptr|head|tail|credit|pending|"
    r"outstanding|halt|abort|err|start|last"
)


def strip_comment(text):
    return text.split("//", 1)[0]


def bump_literal(match):
    width, value = int(match.group(1)), int(match.group(2))
    return "%d'd%d" % (width, (value + 1) % (1 << width))


def swap_ternary(text):
    code = strip_comment(text)
    if code.count("?") != 1 or code.count(":") != 1 or "[" in code.split("?", 1)[1]:
        return None
    match = re.search(r"\?\s*([^:;]+?)\s*:\s*([^;]+?)\s*;", code)
    if not match:
        return None
    swapped = "? %s : %s;" % (match.group(2), match.group(1))
    return text[: match.start()] + swapped + text[match.end():]


def invert_condition(text):
    match = re.search(r"\bif\s*\((.*)\)\s*(begin)?\s*$", strip_comment(text))
    if not match:
        return None
    return text[: match.start(1)] + "!(" + match.group(1) + ")" + text[match.end(1):]


def regex_operator(pattern, replacement):
    """Replace the first match outside a comment."""
    def apply(text):
        match = re.search(pattern, strip_comment(text))
        if not match:
            return None
        new = replacement(match) if callable(replacement) else replacement
        return text[: match.start()] + new + text[match.end():]
    return apply


# Fixed operator list, in priority order
OPERATORS = [
    ("eq_to_ne", regex_operator(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne_to_eq", regex_operator(r"!=(?!=)", "==")),
    ("lt_to_le", regex_operator(r"(?<=[\w\)\]] )<(?![<=])", "<=")),
    ("gt_to_ge", regex_operator(r"(?<=[\w\)\]] )>(?![>=])", ">=")),
    ("ge_to_gt", regex_operator(r"(?<=[\w\)\]] )>=", ">")),
    ("and_to_or", regex_operator(r"&&", "||")),
    ("or_to_and", regex_operator(r"\|\|", "&&")),
    ("bitand_to_bitor", regex_operator(r"(?<=[\w\)\]] )&(?![&=])", "|")),
    ("bitor_to_bitand", regex_operator(r"(?<=[\w\)\]] )\|(?![|=])", "&")),
    ("plus_to_minus", regex_operator(r"(?<=[\w\)\]] )\+(?![:+=])", "-")),
    ("minus_to_plus", regex_operator(r"(?<=[\w\)\]] )-(?![:\-=])", "+")),
    ("constant_plus_one", regex_operator(r"\b(\d+)'d(\d+)\b", bump_literal)),
    ("drop_reset", regex_operator(r"!rst_n\b", "1'b0")),
    ("invert_condition", invert_condition),
    ("swap_ternary", swap_ternary),
]


def mutations(text):
    """Every operator that changes this line, with the new text."""
    found = []
    for name, apply in OPERATORS:
        new = apply(text)
        if new is not None and new != text:
            found.append((name, new))
    return found


def unit_files(unit):
    folder = os.path.join(ROOT, "rtl", unit)
    if not os.path.isdir(folder):
        return []
    names = sorted(n for n in os.listdir(folder) if n.endswith(".v"))
    return [os.path.join("rtl", unit, n) for n in names]


def candidates(units):
    """Mutable lines of the units as (unit, file, line number, text)."""
    found = []
    for unit in units:
        for path in unit_files(unit):
            with open(os.path.join(ROOT, path)) as handle:
                for number, text in enumerate(handle.read().split("\n"), start=1):
                    if SKIP_LINE.match(text) or not strip_comment(text).strip():
                        continue
                    if mutations(text):
                        found.append((unit, path, number, text))
    return found


def unit_targets():
    targets = set()
    for unit in os.listdir(os.path.join(ROOT, "dv", "unit")) if os.path.isdir(
            os.path.join(ROOT, "dv", "unit")) else []:
        fragment = os.path.join(ROOT, "dv", "unit", unit, "unit.mk")
        if os.path.exists(fragment):
            with open(fragment) as handle:
                targets.update(re.findall(r"^(test-[\w-]+)\s*:", handle.read(), re.M))
    return targets


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle))


def write_table(path, rows):
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({key: row.get(key, "") for key in FIELDS})


def ensure_random_source(path):
    if os.path.exists(path):
        return
    # Expand a fixed seed so the file can be rebuilt bit for bit
    stream = bytearray()
    counter = 0
    while len(stream) < 65536:
        stream += hashlib.sha256(b"rtm mutants %d" % counter).digest()
        counter += 1
    with open(path, "wb") as handle:
        handle.write(stream)
    print("mutants: wrote random source %s" % os.path.relpath(path, ROOT))


def shuf_pick(keys, count, source):
    if count <= 0 or not keys:
        return []
    if shutil.which("shuf") is None:
        sys.exit("mutants: ERROR shuf not found")
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                            input="\n".join(keys) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.split("\n") if line]


def draw(args):
    table = os.path.join(ROOT, args.table)
    source = os.path.join(ROOT, args.random_source)
    rows = read_table(table)
    count = args.count if args.count is not None else (30 if not rows else 0)
    if count <= 0:
        sys.exit("mutants: the table has rows; give --count to add more")
    ensure_random_source(source)

    missing = [u for u in CONTROL_UNITS + DATAPATH_UNITS[:-1] if not unit_files(u)]
    if missing:
        sys.exit("mutants: ERROR no RTL yet for units: %s" % " ".join(missing))

    # Split the pool into control and datapath lines
    taken = {(r["file"], int(r["line"])) for r in rows}
    control, datapath = {}, {}
    for unit, path, number, text in candidates(CONTROL_UNITS + DATAPATH_UNITS):
        if (path, number) in taken:
            continue
        key = "%s:%d" % (path, number)
        pool = control if unit in CONTROL_UNITS or CONTROL_WORDS.search(text) else datapath
        pool[key] = (unit, path, number, text)
    print("mutants: %d control and %d datapath candidate lines" % (len(control), len(datapath)))

    picked = shuf_pick(sorted(control), count // 2, source)
    picked += shuf_pick(sorted(datapath), count - count // 2, source)
    targets = unit_targets()
    next_id = 1 + max([int(r["id"][1:]) for r in rows] or [0])
    for key in picked:
        unit, path, number, text = control.get(key) or datapath[key]
        options = mutations(text)
        choice = int(hashlib.sha256(key.encode()).hexdigest(), 16) % len(options)
        operator, new = options[choice]
        target = "test-%s" % unit if "test-%s" % unit in targets else "test-top"
        rows.append({"id": "M%02d" % next_id, "unit": unit, "file": path, "line": number,
                     "old": text, "new": new, "operator": operator, "target": target,
                     "waiver": ""})
        print("mutants: M%02d %s:%d %s -> %s" % (next_id, path, number, operator, target))
        next_id += 1
    write_table(table, rows)
    print("mutants: %d rows in %s" % (len(rows), args.table))
    return 0


def copy_tree(dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    shutil.copytree(ROOT, dest, symlinks=True,
                    ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))


KILL_PATTERNS = [re.compile(r"\b\d+ passed, [1-9]\d* failed"), re.compile(r"Assertion failed")]


def run_target(tree, target, timeout, log_path, make_args=()):
    start = time.time()
    try:
        result = subprocess.run(["make", "--no-print-directory", "-C", tree, target, "BUILD=build"] +
                                list(make_args),
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                timeout=timeout)
        output, code, timed_out = result.stdout, result.returncode, False
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout.decode() if isinstance(expired.stdout, bytes) else (expired.stdout or "")
        code, timed_out = None, True
    with open(log_path, "w") as handle:
        handle.write(output)
    return code, timed_out, output, time.time() - start


def classify(code, timed_out, output):
    if timed_out:
        return "timeout"
    if code == 0:
        return "survived"
    if any(p.search(output) for p in KILL_PATTERNS):
        return "killed"
    return "error"


def run_one(row, build, timeout, make_args):
    tree = os.path.join(build, row["id"])
    copy_tree(tree)
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        return row, "line_gone", 0.0
    lines[number - 1] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    code, timed_out, output, seconds = run_target(tree, row["target"], timeout,
                                                  os.path.join(build, row["id"] + ".log"), make_args)
    return row, classify(code, timed_out, output), seconds


def run(args):
    rows = read_table(os.path.join(ROOT, args.table))
    if not rows:
        print("mutants: ERROR the table %s has no rows" % args.table)
        print("0 passed, 1 failed")
        return 1
    if args.units:
        rows = [r for r in rows if r["unit"] in args.units]
        if not rows:
            print("mutants: ERROR no rows for units %s" % " ".join(args.units))
            print("0 passed, 1 failed")
            return 1
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids]
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    failed = 0
    passed = 0

    # Every target must pass on the unmutated tree first
    baseline = os.path.join(build, "baseline")
    copy_tree(baseline)
    # Run the baselines side by side, each in its own build folder
    def run_baseline(target):
        print("mutants: baseline %s" % target, flush=True)
        return target, run_target(baseline, target, args.timeout,
                                  os.path.join(build, "baseline-%s.log" % target),
                                  list(args.make_args) + ["BUILD=build/" + target])

    targets = sorted({r["target"] for r in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for target, (code, timed_out, output, seconds) in pool.map(run_baseline, targets):
            if code != 0 or timed_out:
                print("mutants: baseline %s FAILED, its mutants cannot be judged" % target)
                failed += 1
                rows = [r for r in rows if r["target"] != target]
            else:
                print("mutants: baseline %s passed in %.0f s" % (target, seconds), flush=True)

    # Apply each mutant to its own copy
    waivers = 0
    known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, build, args.timeout, args.make_args) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, result, seconds = future.result()
            note = ""
            if result == "killed":
                passed += 1
            elif result == "survived" and row.get("waiver"):
                waivers += 1
                passed += 1
                note = " (waived: %s)" % row["waiver"]
            elif result == "survived" and row["id"] in args.known:
                known += 1
                note = " (known survivor, listed in the README known issues)"
            else:
                failed += 1
            print("mutants: %s %s %s:%s %s %s in %.0f s%s" % (
                row["id"], row["unit"], row["file"], row["line"], row["target"], result, seconds,
                note), flush=True)
    if waivers > MAX_WAIVERS:
        print("mutants: ERROR %d waived survivors, at most %d allowed" % (waivers, MAX_WAIVERS))
        failed += 1
    print("mutants: %d known survivors" % known)
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


def list_candidates(args):
    pool = candidates(args.units or CONTROL_UNITS + DATAPATH_UNITS)
    for unit, path, number, text in pool:
        for name, new in mutations(text):
            print("%s:%d %s | %s | %s" % (path, number, name, text.strip(), new.strip()))
    print("mutants: %d candidate lines" % len(pool))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="add drawn rows to the table")
    draw_parser.add_argument("--table", default="dv/mutants/table.csv")
    draw_parser.add_argument("--random-source", default=RANDOM_SOURCE)
    draw_parser.add_argument("--count", type=int)

    run_parser = commands.add_parser("run", help="apply every row to a copy and run its test")
    run_parser.add_argument("--table", default="dv/mutants/table.csv")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--timeout", type=int, default=1800)
    run_parser.add_argument("--jobs", type=int, default=1)
    run_parser.add_argument("--units", nargs="*")
    run_parser.add_argument("--ids", nargs="*", help="run only these rows")
    run_parser.add_argument("--make-args", nargs="*", default=[], help="extra make arguments")
    run_parser.add_argument("--known", nargs="*", default=[],
                            help="survivors listed as known issues, reported without failing")

    list_parser = commands.add_parser("list", help="print the candidate lines and faults")
    list_parser.add_argument("--units", nargs="*")

    args = parser.parse_args()
    handlers = {"draw": draw, "run": run, "list": list_candidates}
    return handlers[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
