#!/usr/bin/env python3
"""Merge the modules that slang elaborates once per instance into one module per parameter set."""

import argparse
import hashlib
import re
import sys
from collections import defaultdict
from pathlib import Path

MODULE_RE = re.compile(r"^((?:attribute [^\n]*\n)*)module (\S+)\n(.*?)^end\n", re.M | re.S)
CELL_RE = re.compile(r"^(\s*cell )(\S+)( \S+)$", re.M)
PORT_RE = re.compile(r"^(\s*wire .*\b(?:input|output|inout)) [0-9]+ ", re.M)
SOURCE_RE = re.compile(r"([\w./-]+\.s?vh?):[0-9]")
NUMBER_RE = re.compile(r"(\$(?:[A-Za-z_][\w.:]*\$)?)([0-9]+)")


def digest_file(path):
    path = Path(path)
    return hashlib.sha256(path.read_bytes()).hexdigest() if path.is_file() else "missing"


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
    parser.add_argument("--keys", required=True, help="file that receives a content key of each kept module")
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

    # Key each module by its sources and its contents, in an order-free form, as the
    # order of generated cells changes with the rest of the design
    headers = sorted(Path("rtl").rglob("*.vh")) if Path("rtl").is_dir() else []
    header_text = "".join(f"{path}:{digest_file(path)}\n" for path in headers)
    keys = {}
    sources = {}
    for name in visited:
        attributes, body = modules[name]
        files = set(SOURCE_RE.findall(attributes + body))
        for child in children[name]:
            files |= sources[child]
        sources[name] = files
        text = CELL_RE.sub(lambda m: m.group(1) + keys.get(m.group(2), m.group(2)) + m.group(3), body)
        text = PORT_RE.sub(r"\1 ", NUMBER_RE.sub(r"\1#", text))
        digest = hashlib.sha256("\n".join(sorted(text.splitlines())).encode())
        digest.update(header_text.encode())
        for path in sorted(files):
            digest.update(f"{path}:{digest_file(path)}\n".encode())
        keys[name] = digest.hexdigest()[:32]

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
    top_key = keys["\\" + args.top]
    key_lines = [f"{args.top} {top_key}"]
    for name, new_name in final.items():
        plain = new_name.lstrip("\\")
        if plain in kept:
            key_lines.append(f"{plain} {keys[name]}")
    Path(args.keys).write_text("\n".join(sorted(key_lines)) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
