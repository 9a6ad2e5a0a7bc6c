#!/usr/bin/env python3
"""Merge the modules that slang elaborates once per instance into one module per parameter set."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

MODULE_RE = re.compile(r"^((?:attribute [^\n]*\n)*)module (\S+)\n(.*?)^end\n", re.M | re.S)
CELL_RE = re.compile(r"^(\s*cell )(\S+)( \S+)$", re.M)
NUMBER_RE = re.compile(r"(\$(?:[A-Za-z_][\w.:]*\$)?)([0-9]+)")


def base_name(name):
    # Strip the escape and the instance path that slang appends
    return name.lstrip("\\").split("$", 1)[0]


def canonical(body, names):
    # Point the cells at merged modules and number generated names in order
    body = CELL_RE.sub(lambda m: m.group(1) + names.get(m.group(2), m.group(2)) + m.group(3), body)
    numbers = {}
    return NUMBER_RE.sub(lambda m: renumber(m, numbers), body)


def renumber(match, numbers):
    # Number each kind of generated name on its own, as they come from different counters
    prefix, number = match.groups()
    kind = numbers.setdefault(prefix, {})
    return prefix + kind.setdefault(number, f"n{len(kind)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("source")
    parser.add_argument("target")
    parser.add_argument("--top", required=True)
    parser.add_argument("--keep", default="", help="modules whose hierarchy is kept")
    parser.add_argument("--list", required=True, help="file that receives the kept module names")
    args = parser.parse_args()
    keep = set(args.keep.split())

    text = Path(args.source).read_text()
    modules = {}
    order = []
    for match in MODULE_RE.finditer(text):
        attributes, name, body = match.groups()
        modules[name] = (attributes, body)
        order.append(name)
    print(f"merge: read {len(modules)} modules from {args.source}")

    # Find the children of each module
    children = {}
    for name, (_, body) in modules.items():
        children[name] = {m.group(2) for m in CELL_RE.finditer(body) if m.group(2) in modules}

    # Visit the children first
    visited = []
    state = {}

    def visit(name):
        stack = [(name, iter(sorted(children[name])))]
        state[name] = 1
        while stack:
            current, pending = stack[-1]
            child = next((c for c in pending if c not in state), None)
            if child is None:
                stack.pop()
                visited.append(current)
                continue
            state[child] = 1
            stack.append((child, iter(sorted(children[child]))))

    for name in order:
        if name not in state:
            visit(name)

    # Merge modules of one source module with equal contents
    names = {}
    variants = defaultdict(list)
    for name in visited:
        attributes, body = modules[name]
        if "blackbox" in attributes or name.lstrip("\\") == args.top:
            continue
        base = base_name(name)
        key = canonical(body, names)
        for representative, other in variants[base]:
            if other == key:
                names[name] = representative
                break
        else:
            variants[base].append((name, key))
            names[name] = name

    # Name each kept variant after its source module
    final = {}
    kept = []
    for base, entries in variants.items():
        for index, (name, _) in enumerate(entries):
            new_name = base if len(entries) == 1 else f"{base}_{index}"
            final[name] = "\\" + new_name
            if base in keep:
                kept.append(new_name)
    for name, representative in names.items():
        names[name] = final[representative]

    out = []
    for name in order:
        if name in names and names[name] != final.get(name):
            continue
        attributes, body = modules[name]
        body = CELL_RE.sub(lambda m: m.group(1) + names.get(m.group(2), m.group(2)) + m.group(3), body)
        out.append(f"{attributes}module {names.get(name, name)}\n{body}end\n")
    Path(args.target).write_text("".join(out))

    merged = sum(1 for n in names if names[n] != final.get(n))
    print(f"merge: {merged} modules merged into another, {len(out)} modules written")
    for base, entries in sorted(variants.items()):
        if base in keep:
            print(f"merge: kept {base} in {len(entries)} variant(s)")
    Path(args.list).write_text("\n".join([args.top] + sorted(kept)) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
