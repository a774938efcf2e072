#!/usr/bin/env python3
# ============================================================================
# path_faults.py
# Planted faults against the SIMT program path checks
# ============================================================================
"""Run the SIMT programs without the reference model on copies of the RTL
that each hold one deliberate test bug, and report which forms of path check
fail on each. The faults live only in their copies under the build folder.
"""

import argparse
import collections
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]

# ============================================================================
# Faults
# ============================================================================

# These are deliberate test bugs. Each is applied to its own copy, never to rtl/.
Fault = collections.namedtuple("Fault", "name file old new purpose")

FAULTS = [
    Fault("group_drop_thread", "rtl/ttc_simt_select.sv",
          "    has_group  = group != '0;",
          "    if (!$onehot(group)) group[NumThreads-1] = 1'b0;\n"
          "    has_group  = group != '0;",
          "The last thread is left out of every group of two or more and stays ready"),
    Fault("sync_release_early", "rtl/ttc_simt_update.sv",
          "sync_release[t] = sync_wait[t] && (missing == '0);",
          "sync_release[t] = sync_wait[t] && $onehot0(missing);",
          "The sync barrier releases while one thread of the sync mask is missing"),
    Fault("barrier_release_early", "rtl/ttc_simt_update.sv",
          "conv_release[b] = (waiting_at[b] != '0) && (missing == '0);",
          "conv_release[b] = (waiting_at[b] != '0) && $onehot0(missing);",
          "A convergence barrier releases while one member is missing"),
    Fault("rotation_skip", "rtl/ttc_simt_select.sv",
          "rotate_pick = first_after(candidates, pointer);",
          "rotate_pick = first_after(candidates, pointer + thread_t'(1));",
          "The rotation scan starts one thread late and skips the thread after the pointer"),
    Fault("done_while_waiting", "rtl/ttc_simt_select.sv",
          "all_exited = (stage5_q.ready | stage5_q.waiting) == '0;",
          "all_exited = stage5_q.ready == '0;",
          "A warp whose threads all wait ends with done instead of fault"),
    Fault("waiting_thread_lost", "rtl/ttc_simt_update.sv",
          "waiting_at[b][t] = waits && state.barrier == wait_t'(b);",
          "waiting_at[b][t] = waits && state.barrier == wait_t'(b) && t != NumThreads - 1;",
          "The last thread is left out of the convergence wait decode, so it is never "
          "released and the warp ends without it"),
    Fault("group_ignores_pc", "rtl/ttc_simt_select.sv",
          "&& stage5_q.threads.pc[t] == stage5_q.leader_pc;",
          "&& (stage5_q.threads.pc[t] == stage5_q.leader_pc || t == NumThreads - 1);",
          "The last thread joins every group while it is ready, whatever its PC, so in "
          "spin_lock it can join the lock holder's group and enter the critical section"),
]

# Path check forms of the executor, in the order of the report
FORMS = ["group", "sync", "done", "fault", "end", "path", "collapsed", "registers", "memory",
         "exclusion", "entries"]

# ============================================================================
# Log lines
# ============================================================================

START = re.compile(r"^test prog seed \d+")
PASS = re.compile(r"^PASS test=prog ")
FAIL = re.compile(r"FAIL test=prog ")
FORM = re.compile(r"^ERROR path check (\w+): warp (\d+) (\w+): (.*)$")
PROGRAM = re.compile(r"^ERROR program ")
ASSERTION = re.compile(r"\[ProcAssertFail\]")
SCOPE = re.compile(r"Scope: (\S+)")
BENCH = re.compile(r"^ERROR: \S+tb_simt\.sv:\d+: (?:\[\d+\] )?(.*)$")
FATAL = re.compile(r"^FATAL: \S+: (.*)$")
WATCHDOG = re.compile(r"^watchdog|^cycle limit \d+ reached")

# Testbench lines that only restate the executor's own errors or the end result
ECHOES = re.compile(r"^\d+ path check failures$|^FAIL test=prog ")


def sources_of(filelist):
    """Files of a list, with the lists it includes by -f read in place."""
    tokens = (ROOT / filelist).read_text().split()
    files = [filelist]
    while tokens:
        token = tokens.pop(0)
        if token == "-f" and tokens:
            files += sources_of(tokens.pop(0))
        elif not token.startswith("+"):
            files.append(token)
    return files


def prepare(directory, filelist, fault):
    """Copy the RTL and the testbench, apply the fault and return an error or None."""
    shutil.rmtree(directory, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", directory / "rtl")
    for source in sources_of(filelist):
        if not source.startswith("rtl/"):
            (directory / source).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(ROOT / source, directory / source)
    (directory / "logs").mkdir()
    if fault is None:
        return None
    path = directory / fault.file
    if not path.is_file():
        return f"{fault.file} is not in the copy"
    text = path.read_text()
    count = text.count(fault.old)
    if count != 1:
        return f"the old text occurs {count} times in {fault.file}"
    path.write_text(text.replace(fault.old, fault.new))
    return None


def execute(command, cwd, log_path, timeout):
    """Run a command in its own process group, return its status or None on a timeout."""
    with log_path.open("w") as log:
        process = subprocess.Popen(command, shell=True, cwd=cwd, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


# ============================================================================
# One run
# ============================================================================

# How a form failed in a warp: as its first error, later in a run that ended
# with done or fault, or only once the run had been cut short (the executor
# stops a warp at a response that it cannot run, and a hang never ends)
FIRST, LATER, CUT = 0, 1, 2

Result = collections.namedtuple("Result", "outcome levels hang watchdog others reason seconds")


def parse(text, status, seconds):
    """Outcome of one run (pass, fail, no build or no result) and what failed."""
    lines = text.splitlines()
    warps = collections.defaultdict(list)
    others = set()
    unknown = []
    watchdog = False
    fatal = False
    for number, line in enumerate(lines):
        match = FORM.match(line)
        if match:
            if match.group(1) not in FORMS:
                unknown.append(line)
            warps[match.group(2)].append(match.group(1))
            continue
        if PROGRAM.match(line):
            others.add("program check")
            continue
        if ASSERTION.search(line):
            scope = SCOPE.search(lines[number + 1]) if number + 1 < len(lines) else None
            others.add("assertion " + (scope.group(1).split(".")[-1] if scope else "unnamed"))
            continue
        match = FATAL.match(line)
        if match:
            fatal = True
            if WATCHDOG.search(match.group(1)):
                watchdog = True
            else:
                others.add("fatal: " + match.group(1))
            continue
        match = BENCH.match(line)
        if match and WATCHDOG.search(match.group(1)):
            watchdog = True
        elif match and not ECHOES.search(match.group(1)):
            others.add("testbench: " + re.sub(r"\d+", "N", match.group(1)))
        elif not match and line.startswith(("ERROR", "%Error")):
            others.add("unparsed: " + line)

    levels = {}
    for forms in warps.values():
        cut = "end" in forms
        for index, form in enumerate(forms):
            level = FIRST if index == 0 else CUT if cut else LATER
            levels[form] = min(levels.get(form, level), level)
    hang = any(forms[0] == "end" for forms in warps.values())

    started = any(START.match(line) for line in lines)
    passed = any(PASS.match(line) for line in lines)
    ended = passed or fatal or any(FAIL.search(line) for line in lines)
    outcome, reason = "fail", ""
    if unknown:
        outcome, reason = "no result", f"unknown form in: {unknown[0]}"
    elif not started:
        outcome, reason = "no build", f"exit status {status}"
    elif not ended:
        outcome, reason = "no result", f"no pass or fail line, exit status {status}"
    elif passed and status == 0 and not levels and not others:
        outcome = "pass"
    elif status == 0:
        outcome, reason = "no result", "errors in the log, but exit status 0"
    return Result(outcome, levels, hang, watchdog, others, reason, seconds)


def run_one(job, arguments):
    name, directory, run = job
    size, program, policy, limit = run.split("/")
    extra = arguments.small_args if size == "small" else ""
    args = (f"{extra} {arguments.args} +program={program} +policy={policy} +limit={limit} "
            f"+seed={arguments.seed} +no_model")
    command = arguments.sim.format(filelist=arguments.filelist, top="tb_simt",
                                   seed=arguments.seed, args=args)
    log_path = directory / "logs" / f"{size}-{program}-p{policy}-l{limit}.log"
    start = time.monotonic()
    status = execute(command, directory, log_path, arguments.timeout)
    seconds = time.monotonic() - start
    if status is None:
        return name, run, Result("timeout", {}, False, False, set(),
                                 f"no result after {arguments.timeout} s", seconds)
    return name, run, parse(log_path.read_text(errors="replace"), status, seconds)


# ============================================================================
# Report
# ============================================================================

def table(rows):
    """Rows as lines, each column as wide as its widest cell."""
    widths = [max(len(row[column]) for row in rows) + 2 for column in range(len(rows[0]) - 1)]
    return ["".join(cell.ljust(width) for cell, width in zip(row, widths)) + row[-1]
            for row in rows]


def report(faults, results, lines):
    """Add the tables to lines and return the unmet conditions."""
    problems = []
    caught = {form: ([], [], []) for form in FORMS}
    hangs = []

    lines.append("Faults. A form marked * was the first error of a warp, and one in parentheses")
    lines.append("failed only in runs that an earlier error or a hang had cut short.")
    rows = [("Fault", "Forms that failed", "Runs failed", "Other checks that failed")]
    notes = []
    for fault in faults:
        runs = results[fault.name]
        failed = {run: result for run, result in runs.items() if result.outcome == "fail"}
        levels = {}
        others = set()
        for result in failed.values():
            others |= result.others
            for form, level in result.levels.items():
                levels[form] = min(levels.get(form, level), level)
        for form, level in levels.items():
            caught[form][level].append(fault.name)
        marks = {FIRST: "{}*", LATER: "{}", CUT: "({})"}
        listed = " ".join(marks[levels[form]].format(form) for form in FORMS if form in levels)
        watchdog = sorted(run for run, result in failed.items() if result.watchdog)
        if watchdog:
            listed += " watchdog"
        rows.append((fault.name, listed or "-", f"{len(failed)} of {len(runs)}",
                     ", ".join(sorted(others)) or "-"))
        programs = collections.Counter(run.split("/")[1] for run in failed)
        where = ", ".join(f"{program} {count}" for program, count in sorted(programs.items()))
        notes.append(f"{fault.name}: {fault.purpose}. Failed: {where or 'none'}")
        for run, result in sorted(runs.items()):
            if result.outcome not in ("pass", "fail"):
                notes.append(f"{fault.name}: no catch in {run}, {result.outcome}, {result.reason}")
        stuck = sorted(run for run, result in failed.items() if result.hang)
        if watchdog or stuck:
            hangs.append((fault.name, watchdog, stuck))
        if not levels and not watchdog:
            problems.append(f"fault {fault.name} was caught by no form")

    lines += table(rows)
    lines.append("")
    lines.append("Purposes, programs whose runs failed, and runs that gave no result")
    lines += notes

    lines.append("")
    lines.append("Forms")
    rows = [("Form", "First error", "Later, run ended", "Only in a cut run")]
    for form in FORMS:
        rows.append((form, *(" ".join(names) or "-" for names in caught[form])))
        if not any(caught[form]):
            problems.append(f"form {form} caught no fault")
    lines += table(rows)

    lines.append("")
    lines.append("Hangs, found only because the run stopped making progress")
    for name, watchdog, stuck in hangs:
        if watchdog:
            lines.append(f"{name}: cycle watchdog in {' '.join(watchdog)}")
        if stuck:
            lines.append(f"{name}: a program never finished in {' '.join(stuck)}")
    if not hangs:
        lines.append("none")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="simulation command template")
    parser.add_argument("--filelist", required=True, help="file list of the testbench")
    parser.add_argument("--runs", required=True, help="size/program/policy/limit, space separated")
    parser.add_argument("--args", default="", help="plusargs of every program run")
    parser.add_argument("--small-args", default="", help="plusargs of the small size")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build" / "simt_path_faults")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock seconds a run")
    parser.add_argument("--faults", default="", help="names of the faults to run, all when empty")
    arguments = parser.parse_args()
    arguments.build = arguments.build.resolve()

    names = arguments.faults.split()
    unknown = set(names) - {fault.name for fault in FAULTS}
    if unknown:
        print(f"path faults: no fault named {' '.join(sorted(unknown))}")
        return 1
    faults = [fault for fault in FAULTS if not names or fault.name in names]
    runs = arguments.runs.split()
    if not runs:
        print("path faults: no runs given")
        return 1

    # Copies, the unmutated baseline first
    jobs = []
    problems = []
    for fault in [None] + faults:
        name = fault.name if fault else "baseline"
        directory = arguments.build / name
        error = prepare(directory, arguments.filelist, fault)
        if error:
            problems.append(f"fault {name} cannot be applied: {error}")
            continue
        jobs += [(name, directory, run) for run in runs]
    if problems:
        for problem in problems:
            print(f"path faults: {problem}")
        return 1

    results = collections.defaultdict(dict)
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        for future in concurrent.futures.as_completed(
                [pool.submit(run_one, job, arguments) for job in jobs]):
            name, run, result = future.result()
            results[name][run] = result
    elapsed = time.monotonic() - start

    longest = max((result.seconds, f"{name} {run}") for name in results
                  for run, result in results[name].items())
    lines = [f"{len(faults)} faults and a baseline, {len(runs)} runs each, "
             f"{len(jobs)} simulations in {elapsed:.0f} s with {arguments.jobs} jobs",
             f"Longest run {longest[0]:.0f} s ({longest[1]})", ""]
    baseline = [(run, result) for run, result in results["baseline"].items()
                if result.outcome != "pass"]
    for run, result in sorted(baseline):
        problems.append(f"baseline {run}: {result.outcome} {result.reason} "
                        f"{' '.join(sorted(result.levels))} {' '.join(sorted(result.others))}")
    if not baseline:
        lines.append(f"Baseline: all {len(runs)} runs pass")
        lines.append("")
    problems += report(faults, results, lines)

    lines.append("")
    lines += [f"FAIL {problem}" for problem in problems] or ["PASS every form caught a fault, "
                                                          "every fault was caught"]
    text = "\n".join(lines) + "\n"
    (arguments.build / "report.txt").write_text(text)
    print(text, end="")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
