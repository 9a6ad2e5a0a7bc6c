#!/usr/bin/env python3
"""Print a key of one module of a coarse netlist and of the mapping settings, for reusing its netlist."""

import hashlib
import os
import re
import sys
from pathlib import Path

NUMBER_RE = re.compile(r"(\$(?:[A-Za-z_][\w.:]*\$)?)([0-9]+)")
SETTINGS = ("RTM_STD_LIBS", "RTM_DFF_LIB", "RTM_MACRO_LIBS", "RTM_DONT_USE", "RTM_PERIOD",
            "RTM_ABC_SCRIPT", "RTM_ABC_DRIVER", "RTM_ABC_LOAD", "RTM_TIEHI", "RTM_TIELO")


def main():
    if len(sys.argv) < 3:
        print("usage: module_key.py COARSE_IL MODULE [SCRIPT...]")
        return 2
    text = Path(sys.argv[1]).read_text()
    module = sys.argv[2]
    match = re.search(rf"^module \\{re.escape(module)}\n(.*?)^end\n", text, re.M | re.S)
    if not match:
        print(f"module_key: {module} not found in {sys.argv[1]}", file=sys.stderr)
        return 1

    # Number the generated names in order, as the global counter shifts between runs
    numbers = {}

    def renumber(found):
        prefix, number = found.groups()
        kind = numbers.setdefault(prefix, {})
        return prefix + kind.setdefault(number, f"n{len(kind)}")

    body = NUMBER_RE.sub(renumber, match.group(1))
    digest = hashlib.sha256(body.encode())
    for name in SETTINGS:
        digest.update(f"{name}={os.environ.get(name, '')}\n".encode())
    abc_script = os.environ.get("RTM_ABC_SCRIPT", "")
    for path in sys.argv[3:] + ([abc_script] if abc_script else []):
        digest.update(Path(path).read_bytes())
    print(f"{module}-{digest.hexdigest()[:24]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
