#!/usr/bin/env python3
# ============================================================================
# pnr_report.py
# Figures of every place and route run
# ============================================================================
"""Read the reports of each layout run and print one table row per run.

Exits 1 when a report, a section or a figure is missing, when a net is left
unrouted, when the router leaves a DRC violation, or when a slack at either
corner is negative.
"""

import argparse
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def load_json(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return json.loads(path.read_text())


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no figure {key}")
    return metrics[key]


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    nets = None
    slack = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "nets" and len(words) == 5:
            nets = (int(words[1]), int(words[4]))
        elif words[0] == "slack" and len(words) == 4:
            if words[3] == "none":
                raise ReportError(f"{path}: no timed path for {words[1]} at {words[2]}")
            slack[(words[1], words[2])] = float(words[3])
        else:
            raise ReportError(f"{path}: unparsed line '{line}'")
    if nets is None:
        raise ReportError(f"{path}: no routed net count")
    for corner in CORNERS:
        for check in CHECKS:
            if (check, corner) not in slack:
                raise ReportError(f"{path}: no {check} slack at {corner}")
    return nets, slack


def read_synth_cells(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    match = re.search(r"^\s*(\d+)\s+[\d.]+\s+cells\s*$", path.read_text(), re.MULTILINE)
    if not match:
        raise ReportError(f"{path}: no cell count")
    return int(match.group(1))


def run_row(build, run):
    base = build / "pnr" / run
    logs = base / "logs" / "asap7" / run / "base"
    reports = base / "reports" / "asap7" / run / "base"

    final_json = logs / "6_report.json"
    route_json = logs / "5_2_route.json"
    final = load_json(final_json)
    route = load_json(route_json)
    nets, slack = read_signoff(reports / "6_signoff.rpt")

    count = metric(final, "finish__design__instance__count", final_json)
    fill = metric(final, "finish__design__instance__count__class:fill_cell", final_json)
    row = {
        "run": run,
        "synth_cells": read_synth_cells(reports / "synth_stat.txt"),
        "cells": count - fill,
        "macros": metric(final, "finish__design__instance__count__macros", final_json),
        "area": metric(final, "finish__design__instance__area", final_json),
        "die": metric(final, "finish__design__die__area", final_json),
        "nets_routed": nets[0],
        "nets": nets[1],
        "drc": metric(route, "detailedroute__route__drc_errors", route_json),
        "slack": slack,
    }
    faults = []
    if nets[0] != nets[1]:
        faults.append(f"{nets[1] - nets[0]} nets not routed")
    if row["drc"] != 0:
        faults.append(f"{row['drc']} DRC violations")
    for (check, corner), value in sorted(slack.items()):
        if value < 0:
            faults.append(f"{check} slack {value:.1f} ps at {corner}")
    row["faults"] = faults
    return row


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default="build", type=pathlib.Path)
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    header = ("run", "cells (synth)", "cells (placed)", "macros", "area um2", "die um2",
              "nets routed", "DRC", "setup WC", "hold WC", "setup BC", "hold BC")
    print(" | ".join(header))
    failed = False
    for run in args.runs:
        try:
            row = run_row(args.build, run)
        except (ReportError, ValueError) as error:
            print(f"{run} | FAIL {error}")
            failed = True
            continue
        slack = row["slack"]
        cells = [run, str(row["synth_cells"]), str(row["cells"]), str(row["macros"]),
                 f"{row['area']:.0f}", f"{row['die']:.0f}",
                 f"{row['nets_routed']} of {row['nets']}", str(row["drc"]),
                 f"{slack[('setup', 'WC')]:.1f}", f"{slack[('hold', 'WC')]:.1f}",
                 f"{slack[('setup', 'BC')]:.1f}", f"{slack[('hold', 'BC')]:.1f}"]
        print(" | ".join(cells))
        if row["faults"]:
            print(f"{run} | FAIL " + ", ".join(row["faults"]))
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
