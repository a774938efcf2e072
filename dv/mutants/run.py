#!/usr/bin/env python3
# ============================================================================
# run.py
# Runs the mutant table against the unit tests
# ============================================================================
"""Apply each row of mutants.tsv to a copy of the RTL and run the row's test.

The rows are deliberate test bugs. Each lives only in its own copy under the
build folder, never in rtl/. The simulation command comes from the make
fragment as a template with {filelist}, {top}, {seed} and {args} fields.
"""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"

# Test, file list, fixed seed and plusargs, longest run first
TESTS = {
    "tb_frontend": ("dv/frontend/frontend.f", 1, ""),
    "tb_arb":      ("dv/arb/arb.f",           1, ""),
    "tb_collect":  ("dv/collect/collect.f",   1, ""),
    "tb_wb":       ("dv/wb/wb.f",             1, ""),
    "tb_spipe":    ("dv/spipe/spipe.f",       1, "+vectors={vectors}"),
    "tb_csr":      ("dv/csr/csr.f",           1, ""),
    "tb_simt":     ("dv/simt/simt.f",         1, "+test=random +seed=1"),
    "tb_simt_apb": ("dv/simt/simt.f",         1, "+test=apb +seed=1"),
    "tb_simt_macros": ("dv/simt/simt_macros.f", 1, "+test=random +seed=1"),
    "tb_lsu":      ("dv/lsu/lsu.f",           1, "+test=mutant +seed=1"),
    "tb_rt":       ("dv/rt/rt.f",             1, "+test=case +inject=3 +seed=1 +cases=" + ",".join(
        "{rtcases}/" + name for name in ("errors", "error_order", "stack_limit", "step_limit",
                                         "root_kinds", "rr03_full", "long_leaf_full",
                                         "random_seed2", "closed_mesh"))),
    "tb_rt_resp":  ("dv/rt/rt.f",             1, "+test=resp_full +seed=1 +cases={rtcases}/errors"),
    "tb_rt_box_core": ("dv/rt/arith/box_core.f", 1, "+vectors={rtarith}/box.hex"),
    "tb_rt_tri_core": ("dv/rt/arith/tri_core.f", 1, "+vectors={rtarith}/tri.hex"),
    "tb_rt_rcp":      ("dv/rt/arith/rcp.f",      1, "+vectors={rtarith}/rcp.hex"),
}

# Tests that read the traversal unit's cases or arithmetic vectors
RT_TESTS = {"tb_rt": "rt_cases", "tb_rt_resp": "rt_cases", "tb_rt_box_core": "rt_arith",
            "tb_rt_tri_core": "rt_arith", "tb_rt_rcp": "rt_arith"}

# Tests that share a testbench with another plusarg or file list
TOPS = {"tb_simt_apb": "tb_simt", "tb_simt_macros": "tb_simt", "tb_rt_resp": "tb_rt"}

# A final block bound into the testbench prints this line once the design has
# been built and simulated, so a failing run without it never got to simulate.
PROBE_LINE = "mutant probe: simulation ran"
PROBE_TEXT = f"""module ttc_mutant_probe;
  final $display("{PROBE_LINE}");
endmodule

bind {{top}} ttc_mutant_probe u_mutant_probe ();
"""

FAILURE_WORDS = re.compile(r"error|fatal|mismatch|watchdog|fail|assert", re.IGNORECASE)


def sources_of(filelist):
    """Tokens of a file list, with the lists it includes by -f read in place."""
    tokens = (ROOT / filelist).read_text().split()
    sources = []
    while tokens:
        token = tokens.pop(0)
        if token == "-f" and tokens:
            sources += sources_of(tokens.pop(0))
        else:
            sources.append(token)
    return sources


def read_tsv(path):
    with path.open() as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                   delimiter="\t"))


# ============================================================================
# Copy, mutate and simulate
# ============================================================================

def prepare(directory, test, row):
    """Copy the RTL and the test's files, apply the row and return its line number."""
    filelist, _, _ = TESTS[test]
    shutil.rmtree(directory, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", directory / "rtl")
    sources = sources_of(filelist)
    for source in sources:
        if not source.startswith(("rtl/", "+")):
            (directory / source).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(ROOT / source, directory / source)
    (directory / "probe.sv").write_text(PROBE_TEXT.format(top=TOPS.get(test, test)))
    (directory / "files.f").write_text("\n".join(sources + ["probe.sv"]) + "\n")
    if row is None:
        return 0

    # A line that edits above have moved is followed to the nearest line that
    # holds its text; two at the same distance cannot be told apart.
    path = directory / row["file"]
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        found = sorted((abs(number - index), number) for number, text in enumerate(lines)
                       if text.strip() == row["old"])
        if not found:
            return "gone", "no line holds the old text"
        if len(found) > 1 and found[0][0] == found[1][0]:
            return "error", f"{len(found)} lines hold the old text at one distance"
        index = found[0][1]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return index + 1


def execute(command, cwd, log_path, timeout):
    """Run a command in its own process group, return its status or None on a timeout."""
    with log_path.open("w") as log:
        process = subprocess.Popen(command, shell=isinstance(command, str), cwd=cwd, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def simulate(directory, test, template, inputs, timeout):
    """Return (outcome, seconds, reason), outcome pass, fail, no build, timeout or error."""
    filelist, seed, args = TESTS[test]
    command = template.format(filelist="files.f", top=TOPS.get(test, test), seed=seed,
                              args=args.format(**inputs))
    start = time.monotonic()
    status = execute(command, directory, directory / "sim.log", timeout)
    seconds = time.monotonic() - start
    if status is None:
        return "timeout", seconds, f"no result after {timeout} s"
    text = (directory / "sim.log").read_text(errors="replace")
    ran = PROBE_LINE in text
    reason = next((line.strip() for line in text.splitlines()
                   if FAILURE_WORDS.search(line) and PROBE_LINE not in line), "")
    if ran and status == 0:
        return "pass", seconds, ""
    if ran and status == 1:
        return "fail", seconds, reason or "exit status 1"
    if not ran and status > 0:
        return "no build", seconds, reason or f"exit status {status}"
    return "error", seconds, f"exit status {status}, simulation ran: {ran}"


def prove(row, arguments):
    """Run the row's equivalence check against its mutated copy."""
    identifier = row["id"]
    config = arguments.build / f"{identifier}.eqy"
    template = (HERE / f"{identifier}.eqy").read_text()
    config.write_text(template.replace("{copy}", str(arguments.build / identifier)))
    workdir = arguments.build / f"eqy_{identifier}"
    start = time.monotonic()
    try:
        status = execute(["eqy", "-f", "-j", str(arguments.jobs), "-d", str(workdir), str(config)],
                         ROOT, arguments.build / f"eqy_{identifier}.log", arguments.timeout)
    except OSError as error:
        return "error", 0.0, f"equivalence check could not start: {error}"
    if status is None:
        return "survived", time.monotonic() - start, "equivalence check timed out"
    if status == 0 and (workdir / "PASS").is_file():
        return "equivalent", time.monotonic() - start, "eqy proved the designs equivalent"
    return "survived", time.monotonic() - start, f"equivalence check failed, see eqy_{identifier}.log"


def run_job(job, arguments):
    test, row = job
    name = row["id"] if row else f"base_{test}"
    directory = arguments.build / name
    line = prepare(directory, test, row)
    if isinstance(line, tuple):
        return job, (line[0], 0.0, line[1])
    inputs = {"vectors": arguments.vectors, "rtcases": arguments.rt_cases,
              "rtarith": arguments.rt_arith}
    outcome, seconds, reason = simulate(directory, test, arguments.sim, inputs, arguments.timeout)
    if row and line != int(row["line"]):
        reason = f"(now line {line}) {reason}"
    return job, (outcome, seconds, reason)


# ============================================================================
# Table run
# ============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="simulation command template")
    parser.add_argument("--units", default="", help="units to run, all when empty")
    parser.add_argument("--vectors", default="", help="vector file of tb_spipe")
    parser.add_argument("--rt-cases", default="", help="case folder of tb_rt")
    parser.add_argument("--rt-arith", default="", help="vector folder of the arithmetic tests")
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds a run")
    arguments = parser.parse_args()
    arguments.build = arguments.build.resolve()
    for name in ("vectors", "rt_cases", "rt_arith"):
        if getattr(arguments, name):
            setattr(arguments, name, str(pathlib.Path(getattr(arguments, name)).resolve()))

    rows = read_tsv(HERE / "mutants.tsv")
    waivers = {entry["id"]: entry["reason"].strip() for entry in read_tsv(HERE / "waivers.tsv")}
    problems = []
    if len(waivers) > 2:
        problems.append(f"{len(waivers)} waivers, at most two are allowed")
    for identifier, reason in waivers.items():
        if not reason:
            problems.append(f"waiver of {identifier} gives no reason")
        if identifier not in {row["id"] for row in rows}:
            problems.append(f"waiver of {identifier} names no row of the table")

    for row in rows:
        if row["test"] not in TESTS:
            problems.append(f"{row['id']} names test {row['test']}, which the runner does not know")
        elif row["file"] not in sources_of(TESTS[row["test"]][0]):
            problems.append(f"{row['id']} mutates {row['file']}, which {row['test']} does not read")
    units = arguments.units.split()
    unknown = set(units) - {row["unit"] for row in rows}
    if unknown:
        problems.append(f"no rows for units {' '.join(sorted(unknown))}")
    selected = [row for row in rows if not units or row["unit"] in units]
    tests = sorted({row["test"] for row in selected}, key=list(TESTS).index)
    if "tb_spipe" in tests and not pathlib.Path(arguments.vectors or "-").is_file():
        problems.append("tb_spipe rows need --vectors with an existing file")
    for test in tests:
        if test in RT_TESTS and not pathlib.Path(getattr(arguments, RT_TESTS[test]) or "-").is_dir():
            problems.append(f"{test} rows need --{RT_TESTS[test].replace('_', '-')} "
                            "with an existing folder")
    if not selected:
        problems.append("no rows selected")
    if problems:
        for problem in problems:
            print(f"mutants: {problem}")
        return 1

    # Unmutated baselines run alongside the rows, longest tests first. A row
    # that survives and has an equivalence check gets the check as well.
    jobs = [(test, None) for test in tests]
    jobs += sorted(((row["test"], row) for row in selected),
                   key=lambda job: list(TESTS).index(job[0]))
    results = {}
    proofs = {}
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        waiting = [pool.submit(run_job, job, arguments) for job in jobs]
        for future in concurrent.futures.as_completed(waiting):
            (test, row), outcome = future.result()
            results[row["id"] if row else test] = outcome
            if row and outcome[0] == "pass" and (HERE / f"{row['id']}.eqy").is_file():
                proofs[row["id"]] = pool.submit(prove, row, arguments)
        for identifier, future in proofs.items():
            results[identifier] = future.result()

    failed = False
    for test in tests:
        outcome, seconds, reason = results[test]
        print(f"baseline {test:<12} {outcome:<9} {seconds:6.1f} s  {reason}")
        failed |= outcome != "pass"

    verdicts = {"pass": "survived", "fail": "killed", "equivalent": "equivalent"}
    counts = {}
    with (arguments.build / "results.tsv").open("w") as handle:
        handle.write("id\tunit\tclass\ttest\tresult\tseconds\treason\n")
        for row in selected:
            outcome, seconds, reason = results[row["id"]]
            result = verdicts.get(outcome, outcome)
            if results[row["test"]][0] != "pass" and result in ("survived", "killed", "equivalent"):
                result, reason = "error", f"baseline of {row['test']} did not pass"
            if result == "survived" and row["id"] in waivers:
                result, reason = "waived", waivers[row["id"]]
            counts[result] = counts.get(result, 0) + 1
            failed |= result not in ("killed", "equivalent", "waived")
            print(f"{row['id']:<4} {row['unit']:<9} {row['class']:<8} {row['test']:<12} "
                  f"{result:<9} {seconds:6.1f} s  {reason[:100]}")
            handle.write(f"{row['id']}\t{row['unit']}\t{row['class']}\t{row['test']}\t"
                         f"{result}\t{seconds:.1f}\t{reason}\n")

    summary = ", ".join(f"{counts.get(name, 0)} {name}" for name in
                        ("killed", "equivalent", "survived", "waived", "no build", "gone",
                         "timeout", "error"))
    print(f"mutants: {len(selected)} rows, {summary}, {time.monotonic() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
