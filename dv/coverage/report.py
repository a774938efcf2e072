#!/usr/bin/env python3
# ============================================================================
# report.py
# Line, branch and functional coverage from Verilator data
# ============================================================================
"""Read Verilator coverage files, apply the exclusions and print the figures.

Each --set names a configuration and the coverage files of its runs. Line and
branch figures are given per set and for all sets together, over the RTL files
only. Functional coverage is read from the covergroup points of the data
files, because Verilator's get_coverage() returns 0.

The script fails on a missing or empty file, a line it cannot parse, an
exclusion that does not match exactly one source line, an expected source file
without a line point, and a combined figure below the limit.
"""

import argparse
import collections
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]

POINT = re.compile(r"^C '(.*)' (\d+)$")

# Verilator marks the taken arm of an if that has an else-if with "elsif"
# and every case item with "case"; both are decision outcomes.
BRANCH_LINE_KINDS = ("case", "elsif")


def fail(text):
    print(f"coverage: ERROR {text}")
    sys.exit(1)


def parse_key(text):
    fields = {}
    for item in text.split("\x01")[1:]:
        if "\x02" not in item:
            raise ValueError(item)
        key, value = item.split("\x02", 1)
        fields[key] = value
    return fields


def read_points(path):
    if not path.is_file():
        fail(f"coverage file {path} is missing")
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(line)
            if not match:
                fail(f"{path}:{number}: cannot parse '{line[:80]}'")
            try:
                fields = parse_key(match.group(1))
            except ValueError:
                fail(f"{path}:{number}: cannot parse a field of '{line[:80]}'")
            for key in ("f", "l", "t"):
                if key not in fields:
                    fail(f"{path}:{number}: point has no '{key}' field")
            points.append((fields, int(match.group(2))))
    if not points:
        fail(f"coverage file {path} holds no point")
    return points


def span_lines(fields):
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


# ============================================================================
# Exclusions
# ============================================================================

def matches(lines, parts):
    """First line numbers where each part occurs on consecutive lines."""
    found = []
    for start in range(len(lines) - len(parts) + 1):
        if all(part in lines[start + i] for i, part in enumerate(parts)):
            found.append(start + 1)
    return found


def read_exclusions(path):
    """Rows of file, line text, reason. The text must match one line.

    Text that is not unique on its own may name the lines that follow it,
    separated by a literal backslash-n.
    """
    excluded = collections.defaultdict(set)
    rows = 0
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            parts = line.split("\t")
            if len(parts) != 3 or not all(p.strip() for p in parts):
                fail(f"{path}:{number}: expected file, line text and reason separated by tabs")
            name, text, _reason = (p.strip() for p in parts)
            source = ROOT / name
            if not source.is_file():
                fail(f"{path}:{number}: {name} does not exist")
            hits = matches(source.read_text().splitlines(), text.split("\\n"))
            if len(hits) != 1:
                fail(f"{path}:{number}: '{text}' matches {len(hits)} lines of {name}, not one")
            excluded[name].add(hits[0])
            rows += 1
    return excluded, rows


# ============================================================================
# Figures
# ============================================================================

class Tally:
    def __init__(self):
        self.lines = collections.defaultdict(int)
        self.branches = collections.defaultdict(int)
        self.bins = collections.defaultdict(int)

    def add(self, points, prefix, excluded):
        for fields, count in points:
            name = fields["f"]
            if fields["t"] == "covergroup":
                self.bins[fields.get("h", name + ":" + fields["l"])] += count
                continue
            if not name.startswith(prefix):
                continue
            line = int(fields["l"])
            if line in excluded.get(name, ()):
                continue
            for covered in span_lines(fields):
                if covered not in excluded.get(name, ()):
                    key = (name, covered)
                    self.lines[key] = max(self.lines[key], count)
            if fields["t"] == "branch" or fields.get("o") in BRANCH_LINE_KINDS:
                key = (name, line, fields.get("n", ""), fields.get("o", ""))
                self.branches[key] += count

    def merge(self, other):
        for key, count in other.lines.items():
            self.lines[key] = max(self.lines[key], count)
        for key, count in other.branches.items():
            self.branches[key] += count
        for key, count in other.bins.items():
            self.bins[key] += count


def percent(table):
    hit = sum(1 for count in table.values() if count > 0)
    return hit, len(table), (100.0 * hit / len(table)) if table else 0.0


def per_file(tally):
    rows = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (name, _line), count in tally.lines.items():
        rows[name][0] += count > 0
        rows[name][1] += 1
    for (name, *_rest), count in tally.branches.items():
        rows[name][2] += count > 0
        rows[name][3] += 1
    return rows


def write_misses(tally, path):
    with open(path, "w", encoding="utf-8") as handle:
        for name, line in sorted(k for k, c in tally.lines.items() if c == 0):
            handle.write(f"line    {name}:{line}\n")
        for name, line, column, kind in sorted(k for k, c in tally.branches.items() if c == 0):
            handle.write(f"branch  {name}:{line}:{column} {kind}\n")
        for name in sorted(k for k, c in tally.bins.items() if c == 0):
            handle.write(f"bin     {name}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--set", nargs="+", action="append", required=True,
                        metavar=("NAME", "FILE"), help="configuration name and its coverage files")
    parser.add_argument("--exclude", required=True, type=pathlib.Path)
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--misses", type=pathlib.Path)
    parser.add_argument("--title", help="block named in the first line of the report")
    parser.add_argument("--expect", nargs="+", default=[], metavar="FILE",
                        help="source files that must carry line points")
    args = parser.parse_args()

    if args.title:
        print(f"coverage of the {args.title}")
    excluded, rows = read_exclusions(args.exclude)
    total = Tally()
    print(f"coverage: {rows} excluded lines, each with its reason in {args.exclude}")
    print(f"{'configuration':<24} {'lines':>18} {'branches':>18} {'bins':>14}")
    for name, *files in args.set:
        if not files:
            fail(f"set {name} has no coverage file")
        tally = Tally()
        for path in files:
            tally.add(read_points(pathlib.Path(path)), args.prefix, excluded)
        if not tally.lines or not tally.branches:
            fail(f"set {name} holds no line or branch point of {args.prefix}")
        line_hit, line_all, line_pct = percent(tally.lines)
        branch_hit, branch_all, branch_pct = percent(tally.branches)
        bin_hit, bin_all, _ = percent(tally.bins)
        print(f"{name:<24} {line_hit:>6}/{line_all:<6}{line_pct:5.1f}% "
              f"{branch_hit:>6}/{branch_all:<6}{branch_pct:5.1f}% {bin_hit:>6}/{bin_all:<6}")
        total.merge(tally)

    print()
    print(f"{'file':<32} {'lines':>16} {'branches':>16}")
    files = per_file(total)
    for name, (lh, la, bh, ba) in sorted(files.items()):
        bpct = f"{100.0 * bh / ba:5.1f}%" if ba else "    -"
        print(f"{name:<32} {lh:>5}/{la:<5}{100.0 * lh / la:5.1f}% {bh:>5}/{ba:<5}{bpct}")

    line_hit, line_all, line_pct = percent(total.lines)
    branch_hit, branch_all, branch_pct = percent(total.branches)
    bin_hit, bin_all, bin_pct = percent(total.bins)
    print()
    print(f"functional coverage: {bin_hit} of {bin_all} bins hit ({bin_pct:.1f}%)")
    print(f"line coverage: {line_hit} of {line_all} lines ({line_pct:.1f}%), limit {args.limit:.0f}%")
    print(f"branch coverage: {branch_hit} of {branch_all} branches ({branch_pct:.1f}%), limit {args.limit:.0f}%")
    if args.misses:
        write_misses(total, args.misses)
        print(f"coverage: lines, branches and bins never hit are listed in {args.misses}")
    if not total.bins:
        fail("no covergroup point in the coverage data")
    for name in args.expect:
        if name not in files:
            fail(f"{name} has no line point in the coverage data")
    if line_pct < args.limit or branch_pct < args.limit:
        print("coverage: FAIL, below the limit")
        sys.exit(1)
    print("coverage: PASS")


if __name__ == "__main__":
    main()
