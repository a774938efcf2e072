#!/usr/bin/env python3
# ============================================================================
# equiv.py
# Equivalence of one netlist against its RTL
# ============================================================================
"""Prove one netlist equal to its RTL with eqcheck.

With --pnr-run the routed netlist of a layout run is proved against a
reference written from the run's own flow variables. Without --netlist the
RTL is synthesized here with --stages, so that the proof has the stage hints
of the same run, and with --netlist the given file is proved. eqcheck
refuses links and inputs in its working folder, so every input is a copy one
folder below it. Only exit 0 of eqcheck passes.
"""

import argparse
import filecmp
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

# Settings that the layout runs add to the flow's synthesis
PNR_SYNTH_TCL = "tools/pnr_synth.tcl"

# Findings of the reference that make an x of the RTL matter to the proof
X_KINDS = {"x", "z", "undriven", "full_case", "parallel_case", "latch", "stop"}


def libraries(macro_libs):
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        sys.exit("equiv: FLOW_HOME is not set")
    lib_dir = os.path.join(flow_home, "platforms", "asap7", "lib", "NLDM")
    libs = [os.path.join(lib_dir, name) for name in LIB_NAMES + macro_libs]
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


def flow_shell(vars_file, work, inputs, options, command):
    """Run a command of gatesyn's flow mode with the variables of a routed run."""
    settings = [
        "set +u",
        f"source '{vars_file}'",
        f"export RESULTS_DIR='{work}/flow' REPORTS_DIR='{work}/flow'",
        f"export NUM_CORES={options.threads} PNR_TOOL=laypnr",
    ]
    if os.path.isfile(options.pnr_synth_tcl):
        settings.append(f"export SYNTH_GATESYN_TCL='{os.path.abspath(options.pnr_synth_tcl)}'")
    return ["bash", "-c", "; ".join(settings + [command])]


def read_vars(vars_file):
    values = {}
    pattern = re.compile(r'^export (\w+)="(.*)"$')
    with open(vars_file) as handle:
        for line in handle:
            match = pattern.match(line.rstrip("\n"))
            if match:
                values[match.group(1)] = match.group(2)
    return values


def routed_run(options, inputs, work):
    """Netlist, stage hints and reference of one routed run.

    The synthesis of the run is repeated with the same variables and a stage
    folder. gatesyn gives the same netlist for the same inputs, so the stages
    guide the proof of the routed netlist; the repeat is compared with the
    run's own synthesis and the result is reported.
    """
    run_dir = os.path.join(options.pnr_dir, options.pnr_run)
    vars_file = os.path.join(run_dir, "objects", "asap7", options.pnr_run, "base", "vars.sh")
    if not os.path.isfile(vars_file):
        return None, f"no variables of the run ({vars_file})"
    values = read_vars(vars_file)
    top = values.get("DESIGN_NAME")
    if not top:
        return None, "DESIGN_NAME missing from the run's variables"
    options.top = top
    netlist = os.path.join(run_dir, "final", f"{top}.v")
    original = os.path.join(run_dir, "results", "asap7", options.pnr_run, "base", "1_2_yosys.v")
    if os.path.isfile(netlist):
        options.kind = "routed"
    elif options.allow_synth and os.path.isfile(original):
        netlist = original
        options.kind = "synthesized, not routed"
    else:
        return None, f"no routed netlist ({netlist})"
    shutil.copyfile(netlist, os.path.join(inputs, "net.v"))
    os.makedirs(os.path.join(work, "flow"), exist_ok=True)

    stages = os.path.join(inputs, "st")
    command = flow_shell(vars_file, work, inputs, options,
                         f"export SYNTH_GATESYN_STAGES='{stages}'; "
                         f"gatesyn --orfs -o '{work}/flow/synth.v'")
    code = run(command, os.path.join(work, "synth.log"))
    if code != 0:
        return None, f"repeat of the run's synthesis failed (exit {code})"
    same = os.path.isfile(original) and filecmp.cmp(original, f"{work}/flow/synth.v", shallow=False)
    options.hint_note = "hints of an identical synthesis" if same else \
        "hints of a synthesis that differs from the run's"

    command = flow_shell(vars_file, work, inputs, options,
                         f"gatesyn --orfs -ref '{inputs}/ref.v'")
    code = run(command, os.path.join(work, "ref.log"))
    if code != 0 or not os.path.isfile(os.path.join(inputs, "ref.v")):
        return None, f"reference of the run failed (exit {code})"
    findings = []
    found = os.path.join(inputs, "ref.v.found")
    if os.path.isfile(found):
        shutil.move(found, os.path.join(work, "findings.txt"))
        findings = read_findings(os.path.join(work, "findings.txt"))
    for name in ("WC_LIB_FILES", "LIB_FILES"):
        if values.get(name):
            flow_home = os.environ.get("FLOW_HOME", "")
            options.run_libs = [path.replace("${FLOW_HOME}", flow_home)
                                for path in values[name].split()]
            break
    return findings, ""


def read_findings(path):
    findings = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words and words[0] in X_KINDS:
                findings.append(line.strip())
    return findings


def reference(options, libs, inputs, work):
    command = ["gatesyn", "ref", "--top", options.top] + lib_args(libs)
    command += ["-o", os.path.join(inputs, "ref.v"),
                "--findings", os.path.join(work, "findings.txt")]
    command += source_args(options)
    code = run(command, os.path.join(work, "ref.log"))
    if code != 0 or not os.path.isfile(os.path.join(inputs, "ref.v")):
        sys.exit(f"equiv {options.name}: reference failed (exit {code}), see {work}/ref.log")
    return read_findings(os.path.join(work, "findings.txt"))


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
    parser.add_argument("--top")
    parser.add_argument("--netlist-top", help="top module of the netlist, if named otherwise")
    parser.add_argument("--filelist")
    parser.add_argument("--pnr-run", help="prove the routed netlist of this layout run")
    parser.add_argument("--pnr-dir", help="folder of the layout runs")
    parser.add_argument("--pnr-synth-tcl", default=PNR_SYNTH_TCL,
                        help="settings that the layout runs add to the flow's synthesis")
    parser.add_argument("--allow-synth", action="store_true",
                        help="prove the run's synthesized netlist where it was not routed")
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the top")
    parser.add_argument("--blackbox", action="append", default=[])
    parser.add_argument("--netlist", help="netlist to prove; synthesized here if not given")
    parser.add_argument("--hints", help="stage folder of the netlist's synthesis")
    parser.add_argument("--macro-lib", action="append", default=[],
                        help=f"macro library of the platform ({MACRO_LIB} if not given)")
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
    if not options.pnr_run and not (options.top and options.filelist):
        parser.error("give --top and --filelist, or --pnr-run and --pnr-dir")
    options.hint_note = ""
    options.run_libs = None

    libs = libraries(options.macro_lib or [MACRO_LIB])
    work = os.path.realpath(options.work)
    inputs = os.path.join(work, "in")
    if os.path.isdir(work):
        shutil.rmtree(work)
    os.makedirs(inputs)

    start = time.monotonic()
    if options.pnr_run:
        findings, problem = routed_run(options, inputs, work)
        if findings is None:
            print(f"equiv {options.name}: FAILED, {problem}")
            with open(options.results, "a") as handle:
                handle.write("\t".join([options.name, options.kind, options.top or "?", "0",
                                        "FAILED (not run)", "not run", "0", problem]) + "\n")
            return 1
        libs = options.run_libs or libs
    elif options.netlist:
        copy_netlist(options, inputs)
        findings = reference(options, libs, inputs, work)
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

    if options.hint_note:
        print(f"  {options.hint_note}")
    row = [options.name, options.kind, options.top, str(cells), result, verdict,
           f"{wall:.0f}", (why or options.hint_note).replace("\t", " ")]
    with open(options.results, "a") as handle:
        handle.write("\t".join(row) + "\n")
    return 0 if code == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
