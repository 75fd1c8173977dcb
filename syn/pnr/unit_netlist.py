#!/usr/bin/env python3
"""Copy a netlist without the named modules, so that they become black boxes."""
import argparse
import re
import sys
from pathlib import Path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("output", type=Path)
    parser.add_argument("--boxes", required=True, nargs="+", help="modules to leave out")
    args = parser.parse_args()

    text = args.netlist.read_text()
    kept = []
    found = set()
    position = 0
    for module in re.finditer(r"^module\s+(\w+)\b.*?^endmodule\s*$", text, re.M | re.S):
        name = module.group(1)
        if name in args.boxes:
            found.add(name)
            kept.append(text[position:module.start()])
            position = module.end()
    kept.append(text[position:])

    # A box missing from the netlist means that synthesis did not keep that module apart.
    missing = set(args.boxes) - found
    if missing:
        print(f"modules missing from {args.netlist}: {' '.join(sorted(missing))}", file=sys.stderr)
        return 1
    args.output.write_text("".join(kept))
    return 0


if __name__ == "__main__":
    sys.exit(main())
