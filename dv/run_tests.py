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
# Measurement runs of each make target, by test name prefix
MEASURES = {
    "latency": ("latency_",),
    "tc": ("tc_accuracy",),
    "oc": ("oc_accuracy",),
    "failover": ("oc_failover",),
    "reconfig": ("reconfig_run",),
}
RUNNING = {}
NOT_RUN = set()
VERILATOR_BUILDS = {}  # build command of each unit test run in Verilator
UNIT_SUMMARY = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed", re.M)


def read_list(root, name):
    rows = []
    path = root / name
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split())
    return rows


def known_issues(root):
    return {row[0] for row in read_list(root, KNOWN_LIST)}


def sim_command():
    command = os.environ.get("SIM_RUN")
    if not command:
        sys.exit("run_tests: SIM_RUN is not set; run through make")
    return shlex.split(command)


def log_path(build, name, kind):
    # Verilator's logs stay beside its builds, apart from the simulator's
    folder = {"step": "ci", "vunit": "verilator/unit"}.get(kind, "tests")
    return build / folder / f"{name}.log"


def run(job, root, build, timeout):
    name, argv, kind, _ = job
    log = log_path(build, name, kind)
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.time()

    build_output = ""
    if kind == "vunit":
        made = subprocess.run(VERILATOR_BUILDS[name], cwd=root, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True)
        build_output = made.stdout
        if made.returncode != 0:
            log.write_text(build_output + "\nrun_tests: the build failed\n")
            return name, False, time.time() - start, build_output, log

    # A step starts processes of its own, so it runs in its own process group, and the
    # whole group is ended at its time limit.
    step = kind == "step"
    proc = subprocess.Popen(argv, cwd=root, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, start_new_session=step)
    RUNNING[proc] = step
    try:
        output, _ = proc.communicate(timeout=timeout)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        stop(proc, step)
        output, _ = proc.communicate()
        output += f"\nrun_tests: wall-clock limit of {timeout} s reached\n"
        code = -1
    finally:
        RUNNING.pop(proc, None)
    log.write_text(build_output + output)
    elapsed = time.time() - start
    if kind == "step":
        passed = code == 0
    elif kind in ("unit", "vunit"):
        summaries = UNIT_SUMMARY.findall(output)
        passed = (code == 0 and bool(summaries)
                  and int(summaries[-1][1]) == 0 and int(summaries[-1][0]) > 0)
        if kind == "vunit" and "%Error" in output:
            passed = False
    else:
        test = name.split("@", 1)[0]
        passed = (code == 0 and f"TEST {test} PASSED" in output
                  and f"TEST {test} FAILED" not in output)
    return name, passed, elapsed, output, log


def stop(proc, group):
    try:
        if group:
            os.killpg(proc.pid, signal.SIGKILL)
        else:
            proc.kill()
    except ProcessLookupError:
        pass


def unit_jobs(root, sim):
    jobs = []
    for tb_f in sorted((root / "dv" / "unit").glob("*/tb.f")):
        unit = tb_f.parent.name
        argv = sim + ["-f", str(tb_f.relative_to(root)), "--top", "tb"]
        jobs.append((f"unit_{unit}", argv, "unit", 1))
    return jobs


def verilator_unit_jobs(root, build, seed):
    """Each unit testbench built by Verilator with the project's flags, then run."""
    flags = shlex.split(os.environ.get("VERILATOR_FLAGS", ""))
    if not flags:
        sys.exit("run_tests: VERILATOR_FLAGS is not set; run through make")
    plusargs = [f"+verilator+seed+{seed}"] if seed is not None else []
    jobs = []
    for tb_f in sorted((root / "dv" / "unit").glob("*/tb.f")):
        unit = tb_f.parent.name
        folder = build / "verilator" / "unit" / unit
        VERILATOR_BUILDS[f"unit_{unit}"] = [
            "verilator", "--binary", *flags, "-Wno-lint", "-Wno-style", "--timescale", "1ns/1ps",
            "-j", "1", "-Mdir", str(folder), "-f", str(tb_f.relative_to(root)),
            "--top-module", "tb"]
        jobs.append((f"unit_{unit}", [str(folder / "Vtb"), *plusargs], "vunit", 1))
    return jobs


def top_jobs(root, sim, rows):
    build = os.environ.get("BUILD", "build")
    jobs = []
    for row in rows:
        test, seed = row[0], (row[1] if len(row) > 1 else "1")
        params = [f"-G{word}" for word in row[2:] if "=" in word and not word.startswith("+")]
        plusargs = [word for word in row[2:] if word.startswith("+")]
        argv = sim + ["-f", TOP_F, "-f", CHK_F, "-f", TB_F, "--top", "tb_top",
                      *params, f"+test={test}", f"+seed={seed}", "--seed", seed, *plusargs,
                      f"+rundir={build}/runs/{test}@{seed}"]
        jobs.append((f"{test}@{seed}", argv, "top", 1))
    return jobs


def job_weight(job):
    _, argv, kind, slots = job
    if kind == "step":
        return 2 * slots
    if kind in ("unit", "vunit"):
        return 1
    nodes = [int(word.split("=", 1)[1]) for word in argv
             if word.startswith("-GNUM_NODES=")]
    return 2 * (nodes[0] if nodes else 1)


def read_durations(root):
    seconds = {}
    path = root / DURATIONS
    if not path.exists():
        return seconds
    for line in path.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) != 2:
            sys.exit(f"run_tests: {DURATIONS}: cannot read '{line}'")
        seconds[words[0]] = float(words[1])
    return seconds


def longest_first(jobs, durations):
    """Order the jobs by their expected wall time. A job missing from the table is taken as
    longer than every listed one, so that a new test can never be the one that starts last."""
    def key(job):
        seconds = durations.get(job[0])
        return (seconds is None, seconds or 0.0, job_weight(job))
    return sorted(jobs, key=key, reverse=True)


def step_jobs(steps, jobs_limit):
    jobs = []
    for slots, name, command in steps:
        if not slots.isdigit() or int(slots) < 1:
            sys.exit(f"run_tests: --step {name}: slots must be a positive number, not {slots}")
        jobs.append((name, shlex.split(command), "step", min(int(slots), jobs_limit)))
    return jobs


class Slots:
    """Job slots of the run. A job takes as many as it keeps busy, in the order given."""

    def __init__(self, count):
        self.free = count
        self.changed = threading.Condition()

    def take(self, count):
        with self.changed:
            self.changed.wait_for(lambda: self.free >= count)
            self.free -= count

    def give(self, count):
        with self.changed:
            self.free += count
            self.changed.notify_all()


def start_all(jobs, slots, root, build, limits, results):
    """Start the jobs in order, each when its slots are free, and queue every result."""
    def work(job):
        try:
            results.put(run(job, root, build, limits[job[2] == "step"]))
        except Exception as err:  # noqa: BLE001
            # A job that could not be run is a failed job, never a missing one.
            log = log_path(build, job[0], job[2])
            NOT_RUN.add(job[0])
            message = f"run_tests: {job[0]} did not run: {err}\n"
            log.parent.mkdir(parents=True, exist_ok=True)
            log.write_text(message)
            results.put((job[0], False, 0.0, message, log))
        finally:
            slots.give(job[3])

    for job in jobs:
        slots.take(job[3])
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


def main():
    parser = argparse.ArgumentParser()
    group = parser.add_mutually_exclusive_group(required=True)
    group.add_argument("--all", action="store_true")
    group.add_argument("--unit", action="store_true")
    group.add_argument("--top", action="store_true")
    group.add_argument("--measure", choices=sorted(MEASURES))
    group.add_argument("--only", nargs="+", metavar="NAME")
    parser.add_argument("--root", default=str(ROOT))
    parser.add_argument("--verilator", action="store_true",
                        help="build and run the unit tests in Verilator instead")
    parser.add_argument("--seed", type=int,
                        help="Verilator's seed for random initial values and $urandom")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int,
                        default=int(os.environ.get("NPROC", os.cpu_count() or 2)))
    parser.add_argument("--step", nargs=3, action="append", default=[],
                        metavar=("SLOTS", "NAME", "COMMAND"),
                        help="a command run beside the tests, which keeps SLOTS jobs busy")
    parser.add_argument("--step-timeout", type=int, default=5400)
    args = parser.parse_args()

    root = Path(args.root).resolve()
    build = root / os.environ.get("BUILD", "build")
    sim = sim_command()
    known = known_issues(root)
    args.jobs = max(1, args.jobs)
    if args.seed is not None and not args.verilator:
        sys.exit("run_tests: --seed is Verilator's; the simulator's tests take their seeds from "
                 "the test lists")
    if args.verilator and (args.all or args.top or args.measure or args.step):
        sys.exit("run_tests: only unit tests run in Verilator here; use make test-verilator "
                 "for the top")

    jobs = []
    if args.unit and args.verilator:
        jobs += verilator_unit_jobs(root, build, args.seed)
    elif args.all or args.unit:
        jobs += unit_jobs(root, sim)
    if args.all or args.top:
        jobs += top_jobs(root, sim, read_list(root, TOP_LIST))
    if args.measure:
        rows = [row for row in read_list(root, MEASURE_LIST) + read_list(root, RECONFIG_LIST)
                if row[0].startswith(MEASURES[args.measure])]
        jobs += top_jobs(root, sim, rows)
    if args.only:
        wanted = set(args.only)
        if args.verilator:
            everything = verilator_unit_jobs(root, build, args.seed)
        else:
            everything = unit_jobs(root, sim) + top_jobs(
                root, sim, read_list(root, TOP_LIST) + read_list(root, MEASURE_LIST)
                + read_list(root, RECONFIG_LIST))
        jobs = [job for job in everything
                if job[0] in wanted or job[0].split("@", 1)[0] in wanted]
        missing = wanted - {job[0] for job in jobs} - {
            job[0].split("@", 1)[0] for job in jobs}
        if missing:
            sys.exit(f"run_tests: no such test: {' '.join(sorted(missing))}")
    if not jobs:
        sys.exit("run_tests: no test selected; an empty run is a failure")
    jobs += step_jobs(args.step, args.jobs)

    # The simulator's durations say nothing of Verilator's builds.
    durations = {} if args.verilator else read_durations(root)
    jobs = longest_first(jobs, durations)
    unknown = [job[0] for job in jobs if job[0] not in durations]
    slots_text = f"{args.jobs} slot" + ("s" if args.jobs > 1 else "")
    if args.verilator:
        print(f"run_tests: {len(jobs)} Verilator builds and runs on {slots_text}", flush=True)
    else:
        print(f"run_tests: {len(jobs)} jobs on {slots_text}, longest first by {DURATIONS}"
              + (f"; not in it, so started first: {' '.join(unknown)}" if unknown else ""),
              flush=True)

    failed = []
    passed = 0
    known_failed = []
    totals = {}
    loads = []
    start = time.time()
    results = queue.Queue()
    limits = {False: args.timeout, True: args.step_timeout}
    threading.Thread(target=start_all, daemon=True,
                     args=(jobs, Slots(args.jobs), root, build, limits, results)).start()
    steps = {job[0] for job in jobs if job[2] == "step"}
    slower = []
    try:
        for _ in jobs:
            name, ok, elapsed, output, log = results.get()
            base = name.split("@", 1)[0]
            step = name in steps
            expected = durations.get(name)
            if expected is not None and expected >= 60 and elapsed > 1.5 * expected:
                slower.append(f"{name} ({elapsed:.0f} s, listed {expected:.0f} s)")
            if ok:
                passed += 1
                state = "PASS"
            elif not step and (base in known or name in known):
                known_failed.append(name)
                state = "KNOWN"
            else:
                failed.append(name)
                state = "FAIL"
            print(f"{state:5} {name:40} {elapsed:7.1f} s  {log.relative_to(root)}", flush=True)
            if step:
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
        for proc, group in list(RUNNING.items()):
            stop(proc, group)
        print("run_tests: interrupted", flush=True)
        os._exit(130)

    if totals:
        summary = " ".join(f"{key}={value}" for key, value in totals.items())
        print(f"TOTAL reconfig {summary} wall_s={time.time() - start:.0f}")
    if loads:
        print(f"TOTAL reconfig_load {load_summary(loads)}")

    for name in known_failed:
        print(f"known issue, still failing: {name}")
    if slower:
        print(f"run_tests: half again as long as {DURATIONS} lists: {', '.join(slower)}")
    print(f"run_tests: {time.time() - start:.0f} s of wall time on {slots_text}")
    print(f"{passed} passed, {len(failed)} failed")

    # A job that could not be started ends the run with its own code, so that no caller takes
    # it for a test that ran and failed.
    if NOT_RUN:
        print(f"run_tests: could not be run: {' '.join(sorted(NOT_RUN))}")
        return 2
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
