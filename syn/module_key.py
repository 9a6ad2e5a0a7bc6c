#!/usr/bin/env python3
"""Print the cache key of one kept module: its elaborated contents, the scripts and the settings."""

import hashlib
import os
import sys
from pathlib import Path

SETTINGS = ("RTM_STD_LIBS", "RTM_DFF_LIB", "RTM_MACRO_LIBS", "RTM_DONT_USE", "RTM_PERIOD",
            "RTM_ABC_SCRIPT", "RTM_ABC_DRIVER", "RTM_ABC_LOAD", "RTM_TIEHI", "RTM_TIELO")


def main():
    if len(sys.argv) < 3:
        print("usage: module_key.py KEYS MODULE [SCRIPT...]")
        return 2
    keys = dict(line.split() for line in Path(sys.argv[1]).read_text().splitlines() if line.strip())
    module = sys.argv[2]
    if module not in keys:
        print(f"module_key: {module} has no key in {sys.argv[1]}", file=sys.stderr)
        return 1

    digest = hashlib.sha256(keys[module].encode())
    for name in SETTINGS:
        digest.update(f"{name}={os.environ.get(name, '')}\n".encode())
    abc_script = os.environ.get("RTM_ABC_SCRIPT", "")
    for path in sys.argv[3:] + ([abc_script] if abc_script else []):
        digest.update(Path(path).read_bytes())
    print(f"{module}-{digest.hexdigest()[:32]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
