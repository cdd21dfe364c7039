#!/usr/bin/env python3
"""Run the tests in the simulator named by SIM_RUN, or the unit tests in Verilator."""

import argparse
import os
import queue
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TOP_F = "rtl/rsp_top.f"
CHK_F = "rtl/rsp_chk.f"
TB_F = "dv/tb/tb.f"
TOP_LIST = "dv/tests/cases/top_tests.txt"
MEASURE_LIST = "dv/tests/cases/top_measure.txt"
RECONFIG_LIST = "dv/tests/cases/reconfig_seeds.txt"
KNOWN_LIST = "dv/tests/known_issues.txt"
DURATIONS = "dv/tests/test_durations.txt"
MEASURES = {
    "latency": ("latency_",),
    "tc": ("tc_accuracy",),
    "oc": ("oc_accuracy",),
    "failover": ("oc_failover",),
    "reconfig": ("reconfig_run",),
}
UNIT_SUMMARY = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed", re.M)
RUNNING = set()


@dataclass
class Job:
    name: str
    argv: list
    kind: str  # unit, vunit, top or step
    slots: int = 1
    build: list = field(default_factory=list)

    def log(self, build):
        folder = {"step": "ci", "vunit": "verilator/unit"}.get(self.kind, "tests")
        return build / folder / f"{self.name}.log"


def read_list(root, name):
    path = root / name
    if not path.exists():
        return []
    rows = [line.split("#", 1)[0].split() for line in path.read_text().splitlines()]
    return [row for row in rows if row]


def read_durations(root):
    seconds = {}
    for row in read_list(root, DURATIONS):
        if len(row) != 2:
            sys.exit(f"run_tests: {DURATIONS}: cannot read '{' '.join(row)}'")
        seconds[row[0]] = float(row[1])
    return seconds


# JOBS
def required(name):
    """A command or option list that make exports, split into words."""
    words = shlex.split(os.environ.get(name, ""))
    if not words:
        sys.exit(f"run_tests: {name} is not set; run through make")
    return words


def unit_jobs(root, sim):
    return [Job(f"unit_{tb.parent.name}", sim + ["-f", str(tb.relative_to(root)), "--top", "tb"],
                "unit") for tb in sorted((root / "dv" / "unit").glob("*/tb.f"))]


def verilator_unit_jobs(root, build, seed):
    flags = required("VERILATOR_FLAGS")
    plusargs = [f"+verilator+seed+{seed}"] if seed is not None else []
    jobs = []
    for tb in sorted((root / "dv" / "unit").glob("*/tb.f")):
        folder = build / "verilator" / "unit" / tb.parent.name
        command = ["verilator", "--binary", *flags, "-Wno-lint", "-Wno-style",
                   "--timescale", "1ns/1ps", "-j", "1", "-Mdir", str(folder),
                   "-f", str(tb.relative_to(root)), "--top-module", "tb"]
        jobs.append(Job(f"unit_{tb.parent.name}", [str(folder / "Vtb"), *plusargs], "vunit",
                        build=command))
    return jobs


def top_jobs(sim, rows):
    build = os.environ.get("BUILD", "build")
    sim_seed = required("SIM_SEED")
    jobs = []
    for row in rows:
        test, seed = row[0], (row[1] if len(row) > 1 else "1")
        params = [f"-G{word}" for word in row[2:] if "=" in word and not word.startswith("+")]
        plusargs = [word for word in row[2:] if word.startswith("+")]
        argv = sim + ["-f", TOP_F, "-f", CHK_F, "-f", TB_F, "--top", "tb_top", *params,
                      f"+test={test}", f"+seed={seed}", *sim_seed, seed, *plusargs,
                      f"+rundir={build}/runs/{test}@{seed}"]
        jobs.append(Job(f"{test}@{seed}", argv, "top"))
    return jobs


# RUNNING
def passed(job, code, output):
    if code != 0:
        return False
    if job.kind == "step":
        return True
    if job.kind == "top":
        test = job.name.split("@", 1)[0]
        return f"TEST {test} PASSED" in output and f"TEST {test} FAILED" not in output
    summaries = UNIT_SUMMARY.findall(output)
    if job.kind == "vunit" and "%Error" in output:
        return False
    return bool(summaries) and int(summaries[-1][0]) > 0 and int(summaries[-1][1]) == 0


def run(job, root, build, timeout):
    output = ""
    if job.build:
        made = subprocess.run(job.build, cwd=root, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True)
        output = made.stdout
        if made.returncode != 0:
            return False, output + "\nrun_tests: the build failed\n", 0.0

    # Every job runs in a process group of its own, which is ended whole at the time limit. The
    # job is reaped here rather than by Popen, to read its processor time.
    proc = subprocess.Popen(job.argv, cwd=root, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, start_new_session=True)
    RUNNING.add(proc)
    text = []
    reader = threading.Thread(target=lambda: text.append(proc.stdout.read()), daemon=True)
    reader.start()
    deadline = time.time() + timeout
    late = False
    try:
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            if time.time() > deadline:
                stop(proc)
                _, status, usage = os.wait4(proc.pid, 0)
                late = True
                break
            time.sleep(0.5)
    finally:
        RUNNING.discard(proc)
    proc.returncode = -1 if late else os.waitstatus_to_exitcode(status)
    reader.join()
    output += "".join(text)
    if late:
        output += f"\nrun_tests: wall-clock limit of {timeout} s reached\n"
    return passed(job, proc.returncode, output), output, usage.ru_utime + usage.ru_stime


def stop(proc):
    try:
        os.killpg(proc.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def start_all(jobs, count, root, build, limits, results):
    """Start the jobs in their order, each once it has all its slots."""
    free = [count]
    changed = threading.Condition()

    def work(job):
        log = job.log(build)
        log.parent.mkdir(parents=True, exist_ok=True)
        start = time.time()
        try:
            ok, output, cpu = run(job, root, build, limits[job.kind == "step"])
            started = True
        except Exception as err:  # noqa: BLE001
            ok, output, cpu = False, f"run_tests: {job.name} did not run: {err}\n", 0.0
            started = False
        log.write_text(output)
        results.put((job, ok, started, time.time() - start, cpu, output, log))
        with changed:
            free[0] += job.slots
            changed.notify_all()

    for job in jobs:
        with changed:
            changed.wait_for(lambda: free[0] >= job.slots)
            free[0] -= job.slots
        threading.Thread(target=work, args=(job,), daemon=True).start()


# MEASURE reconfig_load pair0 min=A mean=B max=C ... link min=D mean=E max=F ... redbox_us=G ...
# A bare word names the min, mean and max after it.
def parse_load(line):
    load = {}
    prefix = ""
    for word in line.split()[2:]:
        key, _, value = word.partition("=")
        if not value:
            prefix = key + " "
        else:
            load[(prefix if key in ("min", "mean", "max") else "") + key] = float(value)
    return load


# Lowest and highest over the runs, times summed, and means weighted by each run's time with
# traffic. An interlink's share over its RedBox time is weighted by that time instead.
def load_summary(loads):
    def weight(key):
        return key.replace("redbox", "redbox_us", 1) if key.startswith("redbox") else "time_us"

    words = [f"runs={len(loads)}"]
    group = ""
    for key in loads[0]:
        if not all(key in load for load in loads):
            continue
        head, _, key_word = key.rpartition(" ")
        if head and head != group:
            words.append(head)
        group = head
        tail = key_word.rpartition("_")[2]
        values = [load[key] for load in loads]
        if tail == "min":
            value = min(values)
        elif tail == "max":
            value = max(values)
        elif key == "time_us" or key.startswith("redbox_us"):
            value = sum(values)
        else:
            total = sum(load[weight(key)] for load in loads)
            value = (sum(load[key] * load[weight(key)] for load in loads) / total
                     if total > 0 else 0.0)
        decimals = 1 if key == "time_us" or key.startswith("redbox_us") else 3
        words.append(f"{key_word}={value:.{decimals}f}")
    return " ".join(words)


def select(args, root, build):
    if args.verilator:
        if not (args.unit or args.only):
            sys.exit("run_tests: only unit tests run in Verilator here; use make test-verilator "
                     "for the top")
        jobs = verilator_unit_jobs(root, build, args.seed)
    else:
        sim = required("SIM_RUN")
        tops = read_list(root, args.list)
        measured = read_list(root, MEASURE_LIST) + read_list(root, RECONFIG_LIST)
        if args.measure:
            tops = [row for row in measured if row[0].startswith(MEASURES[args.measure])]
        elif args.only:
            tops += measured
        elif args.unit:
            tops = []
        jobs = ([] if args.top or args.measure else unit_jobs(root, sim)) + top_jobs(sim, tops)
    if args.only:
        wanted = set(args.only)
        jobs = [job for job in jobs if {job.name, job.name.split("@", 1)[0]} & wanted]
        missing = wanted - {name for job in jobs for name in (job.name, job.name.split("@")[0])}
        if missing:
            sys.exit(f"run_tests: no such test: {' '.join(sorted(missing))}")
    if not jobs:
        sys.exit("run_tests: no test selected; an empty run is a failure")
    for slots, name, command in args.step:
        if not slots.isdigit() or int(slots) < 1:
            sys.exit(f"run_tests: --step {name}: slots must be a positive number, not {slots}")
        jobs.append(Job(name, shlex.split(command), "step", min(int(slots), args.jobs)))
    return jobs


def main():
    parser = argparse.ArgumentParser()
    group = parser.add_mutually_exclusive_group(required=True)
    group.add_argument("--all", action="store_true")
    group.add_argument("--unit", action="store_true")
    group.add_argument("--top", action="store_true")
    group.add_argument("--measure", choices=sorted(MEASURES))
    group.add_argument("--only", nargs="+", metavar="NAME")
    parser.add_argument("--list", default=TOP_LIST, help="top-level test list")
    parser.add_argument("--root", default=str(ROOT))
    parser.add_argument("--verilator", action="store_true",
                        help="build and run the unit tests in Verilator instead")
    parser.add_argument("--seed", type=int, help="Verilator's seed")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--step-timeout", type=int, default=5400)
    parser.add_argument("--jobs", type=int,
                        default=int(os.environ.get("NPROC") or os.cpu_count() or 2))
    parser.add_argument("--step", nargs=3, action="append", default=[],
                        metavar=("SLOTS", "NAME", "COMMAND"),
                        help="a command run beside the tests, which keeps SLOTS jobs busy")
    args = parser.parse_args()
    args.jobs = max(1, args.jobs)
    if args.seed is not None and not args.verilator:
        sys.exit("run_tests: --seed is Verilator's; the simulator's seeds are in the test lists")

    root = Path(args.root).resolve()
    build = root / os.environ.get("BUILD", "build")
    known = {row[0] for row in read_list(root, KNOWN_LIST)}
    jobs = select(args, root, build)

    # Longest first by the table, and a job missing from it before all others
    durations = {} if args.verilator else read_durations(root)
    jobs.sort(key=lambda job: (job.name not in durations, durations.get(job.name, 0.0)),
              reverse=True)
    unknown = [job.name for job in jobs if job.name not in durations]
    print(f"run_tests: {len(jobs)} jobs on {args.jobs} slots, longest first by {DURATIONS}"
          + (f"; not in it, so started first: {' '.join(unknown)}" if unknown else ""), flush=True)

    start = time.time()
    results = queue.Queue()
    limits = {False: args.timeout, True: args.step_timeout}
    threading.Thread(target=start_all, daemon=True,
                     args=(jobs, args.jobs, root, build, limits, results)).start()

    failed, known_failed, not_run, slower, loads = [], [], [], [], []
    totals = {}
    count = 0
    try:
        for _ in jobs:
            job, ok, started, elapsed, cpu, output, log = results.get()
            expected = durations.get(job.name)
            if expected is not None and expected >= 60 and elapsed > 1.5 * expected:
                slower.append(f"{job.name} ({elapsed:.0f} s, listed {expected:.0f} s)")
            if not started:
                not_run.append(job.name)
            if ok:
                count += 1
                state = "PASS"
            elif job.kind != "step" and {job.name, job.name.split("@", 1)[0]} & known:
                known_failed.append(job.name)
                state = "KNOWN"
            else:
                failed.append(job.name)
                state = "FAIL"
            print(f"{state:5} {job.name:40} {elapsed:7.1f} s {cpu:7.1f} cpu-s  "
                  f"{log.relative_to(root)}", flush=True)
            if job.kind == "step":
                print(output.rstrip("\n"), flush=True)
                continue
            for line in output.splitlines():
                if line.startswith(("WORST", "MEASURE", "run_tests:")):
                    print(f"      {line}")
                if line.startswith("MEASURE reconfig "):
                    totals["runs"] = totals.get("runs", 0) + 1
                    for word in line.split()[2:]:
                        key, _, value = word.partition("=")
                        if value.isdigit():
                            totals[key] = totals.get(key, 0) + int(value)
                if line.startswith("MEASURE reconfig_load "):
                    loads.append(parse_load(line))
    except KeyboardInterrupt:
        for proc in list(RUNNING):
            stop(proc)
        print("run_tests: interrupted", flush=True)
        os._exit(130)

    # SUMMARY
    if totals:
        summary = " ".join(f"{key}={value}" for key, value in totals.items())
        print(f"TOTAL reconfig {summary} wall_s={time.time() - start:.0f}")
    if loads:
        print(f"TOTAL reconfig_load {load_summary(loads)}")
    for name in known_failed:
        print(f"known issue, still failing: {name}")
    if slower:
        print(f"run_tests: half again as long as {DURATIONS} lists: {', '.join(slower)}")
    print(f"run_tests: {time.time() - start:.0f} s of wall time on {args.jobs} slots")
    print(f"{count} passed, {len(failed)} failed")

    # Exit code 2 tells the mutant runner that a test never ran, so that it is not taken
    # for a test that ran and caught its mutant.
    if not_run:
        print(f"run_tests: could not be run: {' '.join(sorted(not_run))}")
        return 2
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
