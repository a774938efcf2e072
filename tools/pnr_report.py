#!/usr/bin/env python3
# ============================================================================
# pnr_report.py
# Figures of every place and route run
# ============================================================================
"""Read the reports of each layout run and print one table row per run.

Exits 1 when a report, a section or a figure is missing, when a net is left
unrouted, when the router leaves a DRC violation, when a slack at either
corner is negative, or when a port of the routed netlist lacks its minimum or
its maximum delay in the routed SDC.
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


# ============================================================================
# Port delays
# ============================================================================

DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([\w$]+)\s*;")
PORT_DELAY = re.compile(r"^set_(input|output)_delay\s.*\s-(min|max)\s.*\[get_ports \{([^}]*)\}\]")
CLOCK_PORT = re.compile(r"^create_clock\s.*\[get_ports \{([^}]*)\}\]")


def read_ports(path):
    """Bits of every port of the first module of a netlist, by direction."""
    if not path.is_file():
        raise ReportError(f"missing netlist {path}")
    ports = {"input": set(), "output": set(), "inout": set()}
    with path.open() as handle:
        for line in handle:
            if line.lstrip().startswith("endmodule"):
                break
            match = DECLARATION.match(line)
            if not match:
                continue
            direction, high, low, name = match.groups()
            if high is None:
                ports[direction].add(name)
                continue
            high, low = int(high), int(low)
            for bit in range(min(high, low), max(high, low) + 1):
                ports[direction].add(f"{name}[{bit}]")
    if not ports["input"] and not ports["output"]:
        raise ReportError(f"{path}: no port declarations")
    return ports


def check_port_delays(netlist, sdc):
    """Count the ports that have both a minimum and a maximum delay."""
    ports = read_ports(netlist)
    if not sdc.is_file():
        raise ReportError(f"missing constraints {sdc}")
    delays = {}
    clocks = set()
    for line in sdc.read_text().splitlines():
        match = CLOCK_PORT.match(line)
        if match:
            clocks.update(match.group(1).split())
            continue
        match = PORT_DELAY.match(line)
        if match:
            direction, bound, names = match.groups()
            for name in names.split():
                delays.setdefault((direction, name), set()).add(bound)
    if ports["inout"]:
        raise ReportError(f"{netlist}: inout ports are not checked")
    wanted = [("input", name) for name in ports["input"] - clocks]
    wanted += [("output", name) for name in ports["output"]]
    missing = sorted(f"{direction} {name}" for direction, name in wanted
                     if delays.get((direction, name)) != {"min", "max"})
    return len(wanted) - len(missing), len(wanted), missing


def run_row(build, run):
    base = build / "pnr" / run
    logs = base / "logs" / "asap7" / run / "base"
    reports = base / "reports" / "asap7" / run / "base"

    final_json = logs / "6_report.json"
    route_json = logs / "5_2_route.json"
    final = load_json(final_json)
    route = load_json(route_json)
    nets, slack = read_signoff(reports / "6_signoff.rpt")

    design = None
    vars_file = base / "objects" / "asap7" / run / "base" / "vars.sh"
    if vars_file.is_file():
        match = re.search(r'^export DESIGN_NAME="(.*)"$', vars_file.read_text(), re.MULTILINE)
        design = match.group(1) if match else None
    if not design:
        raise ReportError(f"no DESIGN_NAME in {vars_file}")
    timed, ports, untimed = check_port_delays(base / "final" / f"{design}.v",
                                              base / "final" / f"{design}.sdc")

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
        "ports_timed": timed,
        "ports": ports,
    }
    faults = []
    if nets[0] != nets[1]:
        faults.append(f"{nets[1] - nets[0]} nets not routed")
    if row["drc"] != 0:
        faults.append(f"{row['drc']} DRC violations")
    if untimed:
        faults.append(f"{len(untimed)} ports without both delays, first {untimed[0]}")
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
              "nets routed", "DRC", "ports timed", "setup WC", "hold WC", "setup BC",
              "hold BC")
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
                 f"{row['ports_timed']} of {row['ports']}",
                 f"{slack[('setup', 'WC')]:.1f}", f"{slack[('hold', 'WC')]:.1f}",
                 f"{slack[('setup', 'BC')]:.1f}", f"{slack[('hold', 'BC')]:.1f}"]
        print(" | ".join(cells))
        if row["faults"]:
            print(f"{run} | FAIL " + ", ".join(row["faults"]))
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
