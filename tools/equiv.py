#!/usr/bin/env python3
# ============================================================================
# equiv.py
# Equivalence of one netlist against its RTL
# ============================================================================
"""Prove one netlist equal to its RTL with eqcheck.

Without --netlist the RTL is first synthesized by gatesyn with --stages, so
that the proof has the stage hints of the same run. With --netlist (a routed
netlist) the file is copied in, with the stages of its synthesis if given.
eqcheck refuses links and inputs in its working folder, so every input is a
copy one folder below it. Only exit 0 of eqcheck passes.
"""

import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import time

# ============================================================================
# Libraries
# ============================================================================

LIB_NAMES = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
]
MACRO_LIB = "fakeram7_256x32.lib"
DONT_USE = ["*x1p*_ASAP7*", "*xp*_ASAP7*", "SDF*", "ICG*"]

# Findings of the reference that make an x of the RTL matter to the proof
X_KINDS = {"x", "z", "undriven", "full_case", "parallel_case", "latch", "stop"}


def libraries():
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        sys.exit("equiv: FLOW_HOME is not set")
    lib_dir = os.path.join(flow_home, "platforms", "asap7", "lib", "NLDM")
    libs = [os.path.join(lib_dir, name) for name in LIB_NAMES + [MACRO_LIB]]
    for path in libs:
        if not os.path.isfile(path):
            sys.exit(f"equiv: missing library {path}")
    return libs


def run(command, log, cwd=None, timeout=None):
    with open(log, "w") as handle:
        handle.write("# " + " ".join(command) + "\n")
        handle.flush()
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd,
                                timeout=timeout)
    return result.returncode


def lib_args(libs):
    args = []
    for path in libs:
        args += ["--lib", path]
    return args


def source_args(options):
    args = ["-f", os.path.abspath(options.filelist)]
    for name in options.define:
        args += ["-D", name]
    for value in options.param:
        args += ["-G", value]
    for module in options.blackbox:
        args += ["--blackbox", module]
    return args


# ============================================================================
# Steps
# ============================================================================

def synthesize(options, libs, inputs, work):
    command = ["gatesyn", "--top", options.top] + lib_args(libs)
    for pattern in DONT_USE:
        command += ["--dont-use", pattern]
    command += ["--sdc", os.path.abspath(options.sdc), "--same-polarity",
                "--threads", str(options.threads),
                "--stages", os.path.join(inputs, "st"),
                "-o", os.path.join(inputs, "net.v")]
    command += source_args(options)
    code = run(command, os.path.join(work, "synth.log"))
    if code != 0 or not os.path.isfile(os.path.join(inputs, "net.v")):
        sys.exit(f"equiv {options.name}: synthesis failed (exit {code}), see {work}/synth.log")


def copy_netlist(options, inputs):
    if not os.path.isfile(options.netlist):
        sys.exit(f"equiv {options.name}: netlist {options.netlist} is missing")
    shutil.copyfile(options.netlist, os.path.join(inputs, "net.v"))
    if options.hints:
        if not os.path.isdir(options.hints):
            sys.exit(f"equiv {options.name}: stage folder {options.hints} is missing")
        shutil.copytree(options.hints, os.path.join(inputs, "st"))


def reference(options, libs, inputs, work):
    command = ["gatesyn", "ref", "--top", options.top] + lib_args(libs)
    command += ["-o", os.path.join(inputs, "ref.v"),
                "--findings", os.path.join(work, "findings.txt")]
    command += source_args(options)
    code = run(command, os.path.join(work, "ref.log"))
    if code != 0 or not os.path.isfile(os.path.join(inputs, "ref.v")):
        sys.exit(f"equiv {options.name}: reference failed (exit {code}), see {work}/ref.log")
    findings = []
    with open(os.path.join(work, "findings.txt")) as handle:
        for line in handle:
            words = line.split()
            if words and words[0] in X_KINDS:
                findings.append(line.strip())
    return findings


def quote(values):
    return "[" + ", ".join(f"'{value}'" for value in values) + "]"


def write_job(options, libs, inputs, work):
    boxes = "in/ref.v.boxes"
    lines = [
        "input_paths:",
        f"  - ['in/ref.v', '{boxes}']",
        f"  - ['in/net.v', '{boxes}']",
        f"verilog_design1_top: '{options.top}'",
        f"verilog_design2_top: '{options.netlist_top or options.top}'",
        f"liberty_files: {quote(libs)}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: {quote(options.clock)}",
        f"budget_wall_s: {options.budget}",
        f"threads: {options.threads}",
        "report_json: report.json",
        "log_file: eqcheck.log",
    ]
    if os.path.isdir(os.path.join(inputs, "st")):
        lines.append("hints: ['in/st']")
    if options.ignore_cells:
        lines.append(f"ignored_cells: {quote(options.ignore_cells)}")
    for line in options.job_line:
        lines.append(line)
    with open(os.path.join(work, "job.yaml"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


def prove(options, work):
    report = os.path.join(work, "report.json")
    if os.path.exists(report):
        os.remove(report)
    start = time.monotonic()
    try:
        code = run(["eqcheck", "--config", "job.yaml"], os.path.join(work, "run.log"), cwd=work,
                   timeout=options.budget + 300)
    except subprocess.TimeoutExpired:
        code = -1
    wall = time.monotonic() - start
    verdict = "no report"
    why = ""
    counts = ""
    if os.path.isfile(report):
        with open(report) as handle:
            data = json.load(handle)
        verdict = data.get("verdict", "no verdict")
        why = data.get("why", "") or ""
        counted = data.get("counted", {})
        stores = counted.get("stores", ["?", "?"])
        counts = (f"{counted.get('outputs_compared', '?')} outputs, "
                  f"{counted.get('box_pins_compared', '?')} macro pins, "
                  f"registers {stores[0]} and {stores[1]}")
        # The report must agree with the exit code
        if data.get("exit_code") != code:
            verdict += f" (report says exit {data.get('exit_code')})"
            code = code if code != 0 else 5
    return code, verdict, why, counts, wall


def count_cells(path):
    cells = 0
    pattern = re.compile(r"^\s*[A-Za-z_][A-Za-z0-9_]*\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$\[\]\.]*)\s*\(")
    skip = {"module", "input", "output", "wire", "assign", "inout", "reg"}
    with open(path) as handle:
        for line in handle:
            match = pattern.match(line)
            if match and line.split()[0] not in skip:
                cells += 1
    return cells


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--name", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist-top", help="top module of the netlist, if named otherwise")
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the top")
    parser.add_argument("--blackbox", action="append", default=[])
    parser.add_argument("--netlist", help="netlist to prove; synthesized here if not given")
    parser.add_argument("--hints", help="stage folder of the netlist's synthesis")
    parser.add_argument("--sdc", default="syn/ttc_top.sdc")
    parser.add_argument("--clock", action="append", default=[])
    parser.add_argument("--ignore-cells", action="append", default=[])
    parser.add_argument("--job-line", action="append", default=[], help="extra line of the job")
    parser.add_argument("--kind", default="synthesized", help="word for the results table")
    parser.add_argument("--work", required=True)
    parser.add_argument("--results", required=True, help="table that gets one row")
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--threads", type=int, default=2)
    options = parser.parse_args()
    if not options.clock:
        options.clock = ["clk_i"]

    libs = libraries()
    work = os.path.realpath(options.work)
    inputs = os.path.join(work, "in")
    if os.path.isdir(work):
        shutil.rmtree(work)
    os.makedirs(inputs)

    start = time.monotonic()
    if options.netlist:
        copy_netlist(options, inputs)
    else:
        synthesize(options, libs, inputs, work)
    findings = reference(options, libs, inputs, work)
    write_job(options, libs, inputs, work)
    code, verdict, why, counts, wall = prove(options, work)
    cells = count_cells(os.path.join(inputs, "net.v"))

    result = "proved" if code == 0 else f"FAILED (exit {code})"
    print(f"equiv {options.name}: {result}, {verdict}, {cells} cells, {counts}, "
          f"proof {wall:.0f} s, total {time.monotonic() - start:.0f} s")
    for line in findings:
        print(f"  reference finding: {line}")
    if code != 0:
        print(f"  {why}")
        print(f"  see {work}/run.log and {work}/eqcheck.log")

    row = [options.name, options.kind, options.top, str(cells), result, verdict,
           f"{wall:.0f}", why.replace("\t", " ")]
    with open(options.results, "a") as handle:
        handle.write("\t".join(row) + "\n")
    return 0 if code == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
