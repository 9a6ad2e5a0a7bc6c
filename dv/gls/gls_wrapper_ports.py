#!/usr/bin/env python3
"""Port names of a library wrapper"""

import re
import sys

PORT = re.compile(r"^(\s*,?\s*)(input|output) logic (\[[^\]]*\])?\s*__SYM__(\w+)\s*$")


def main():
    path = sys.argv[1]
    with open(path) as file:
        lines = file.read().split("\n")

    # Rename the ports in the module header. Verilator renames a port that is a
    # C++ word (abort becomes __SYM__abort), and the DPI calls must keep that name
    # because the C++ compiler rejects the other.
    renamed = []
    header_end = None
    for index, line in enumerate(lines):
        if line.strip() == ");":
            header_end = index
            break
        match = PORT.match(line)
        if match:
            lead, direction, width, name = match.groups()
            width = width or ""
            lines[index] = f"{lead}{direction} logic {width} {name}"
            renamed.append((direction, width, name))
    if header_end is None:
        sys.exit(f"gls: no module header in {path}")

    # Connect the renamed signals that the DPI calls use
    body = []
    for direction, width, name in renamed:
        body.append(f"    logic {width} __SYM__{name};")
        if direction == "input":
            body.append(f"    assign __SYM__{name} = {name};")
        else:
            body.append(f"    assign {name} = __SYM__{name};")
    lines[header_end + 1:header_end + 1] = body

    with open(path, "w") as file:
        file.write("\n".join(lines))
    for direction, width, name in renamed:
        print(f"gls: {path} port {name} restored")


if __name__ == "__main__":
    main()
