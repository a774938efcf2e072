# ============================================================================
# efficiency.py
# SIMD efficiency table from program test logs
# ============================================================================

import re
import sys

NAME = re.compile(r"simt-(?:small-)?prog-(?P<program>\w+?)-p(?P<policy>\d)-l(?P<limit>\d+)\.log$")
COUNTER = re.compile(r"^counter (GROUPS|ACTIVE|ROTATIONS|EARLY) (\d+)\s*$")
POLICIES = {"0": "min PC", "1": "round robin"}


def read_log(path):
    counters = {}
    with open(path) as log:
        for line in log:
            match = COUNTER.match(line)
            if match:
                counters[match.group(1)] = int(match.group(2))
    missing = {"GROUPS", "ACTIVE", "ROTATIONS", "EARLY"} - counters.keys()
    if missing:
        sys.exit(f"{path}: no counter line for {', '.join(sorted(missing))}")
    if counters["GROUPS"] == 0:
        sys.exit(f"{path}: no group was issued")
    return counters


def main(paths):
    if not paths:
        sys.exit("no logs given")
    print(f"{'Program':<20}{'Policy':<13}{'Limit':>6}{'Groups':>9}{'Active':>10}"
          f"{'Efficiency':>12}{'Rotations':>11}{'Early':>8}")
    for path in paths:
        match = NAME.search(path)
        if not match:
            sys.exit(f"{path}: not a program test log")
        counters = read_log(path)
        efficiency = counters["ACTIVE"] / counters["GROUPS"]
        print(f"{match['program']:<20}{POLICIES[match['policy']]:<13}{match['limit']:>6}"
              f"{counters['GROUPS']:>9}{counters['ACTIVE']:>10}{efficiency:>12.2f}"
              f"{counters['ROTATIONS']:>11}{counters['EARLY']:>8}")


if __name__ == "__main__":
    main(sys.argv[1:])
