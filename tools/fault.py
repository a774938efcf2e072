#!/usr/bin/env python3
# ============================================================================
# fault.py
# Deliberate test bug in a copy of a netlist
# ============================================================================
"""Write a copy of a netlist with one cell swapped for another of the same pins.

This is a deliberate test bug for the equivalence check and is only ever
applied to a copy in the build folder.
"""

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--from-cell", required=True)
    parser.add_argument("--to-cell", required=True)
    parser.add_argument("--index", type=int, default=0, help="which instance of the cell, from 0")
    options = parser.parse_args()

    pattern = re.compile(r"^(\s*)" + re.escape(options.from_cell) + r"(\s+)(\S+)(\s*\()")
    seen = 0
    changed = None
    lines = []
    with open(options.netlist) as handle:
        for line in handle:
            match = pattern.match(line)
            if match and changed is None:
                if seen == options.index:
                    line = pattern.sub(r"\g<1>" + options.to_cell + r"\g<2>\g<3>\g<4>", line, count=1)
                    changed = match.group(3)
                seen += 1
            lines.append(line)
    if changed is None:
        sys.exit(f"fault: only {seen} instances of {options.from_cell}")
    with open(options.out, "w") as handle:
        handle.writelines(lines)
    print(f"fault: {changed} is now {options.to_cell} (was {options.from_cell})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
