#!/usr/bin/env python3
"""Run the unit and top-level tests in the simulator named by SIM_RUN."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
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
# Measurement runs of each make target, by test name prefix
MEASURES = {
    "latency": ("latency_",),
    "tc": ("tc_accuracy",),
    "oc": ("oc_accuracy",),
    "failover": ("oc_failover",),
    "reconfig": ("reconfig_run",),
}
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


def run(job, root, build, timeout):
    name, argv, kind = job
    log = build / "tests" / f"{name}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.time()
    try:
        proc = subprocess.run(argv, cwd=root, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True,
                              timeout=timeout)
        output = proc.stdout
        code = proc.returncode
    except subprocess.TimeoutExpired as err:
        output = (err.stdout or b"").decode(errors="replace") if isinstance(
            err.stdout, bytes) else (err.stdout or "")
        output += f"\nrun_tests: wall-clock limit of {timeout} s reached\n"
        code = -1
    log.write_text(output)
    elapsed = time.time() - start
    if kind == "unit":
        summaries = UNIT_SUMMARY.findall(output)
        passed = (code == 0 and bool(summaries)
                  and int(summaries[-1][1]) == 0 and int(summaries[-1][0]) > 0)
    else:
        test = name.split("@", 1)[0]
        passed = (code == 0 and f"TEST {test} PASSED" in output
                  and f"TEST {test} FAILED" not in output)
    return name, passed, elapsed, output, log


def unit_jobs(root, sim):
    jobs = []
    for tb_f in sorted((root / "dv" / "unit").glob("*/tb.f")):
        unit = tb_f.parent.name
        argv = sim + ["-f", str(tb_f.relative_to(root)), "--top", "tb"]
        jobs.append((f"unit_{unit}", argv, "unit"))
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
        jobs.append((f"{test}@{seed}", argv, "top"))
    return jobs


def job_weight(job):
    _, argv, kind = job
    if kind == "unit":
        return 1
    nodes = [int(word.split("=", 1)[1]) for word in argv
             if word.startswith("-GNUM_NODES=")]
    return 2 * (nodes[0] if nodes else 1)


# MEASURE reconfig_load pair0 min=A mean=B max=C pair1 min=D mean=E max=F all_mean=G time_us=H ...
def parse_load(line):
    load = {}
    prefix = ""
    for word in line.split()[2:]:
        key, _, value = word.partition("=")
        if not value:
            prefix = key + "_"
        else:
            load[(prefix if key in ("min", "mean", "max") else "") + key] = float(value)
    return load


# Lowest and highest over the runs, means weighted by each run's time with traffic
def load_summary(loads):
    time_us = sum(load["time_us"] for load in loads)
    words = [f"runs={len(loads)}"]
    for pair in ("pair0", "pair1"):
        words.append(f"{pair} min={min(load[pair + '_min'] for load in loads):.3f}")
        mean = sum(load[pair + "_mean"] * load["time_us"] for load in loads) / time_us
        words.append(f"mean={mean:.3f}")
        words.append(f"max={max(load[pair + '_max'] for load in loads):.3f}")
    mean = sum(load["all_mean"] * load["time_us"] for load in loads) / time_us
    words.append(f"all_mean={mean:.3f} time_us={time_us:.1f}")
    for key in ("offered_pair0", "offered_pair1"):
        if all(key in load for load in loads):
            mean = sum(load[key] * load["time_us"] for load in loads) / time_us
            words.append(f"{key}={mean:.3f}")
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
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int,
                        default=int(os.environ.get("NPROC", os.cpu_count() or 2)))
    args = parser.parse_args()

    root = Path(args.root).resolve()
    build = root / os.environ.get("BUILD", "build")
    sim = sim_command()
    known = known_issues(root)

    jobs = []
    if args.all or args.unit:
        jobs += unit_jobs(root, sim)
    if args.all or args.top:
        jobs += top_jobs(root, sim, read_list(root, TOP_LIST))
    if args.measure:
        rows = [row for row in read_list(root, MEASURE_LIST) + read_list(root, RECONFIG_LIST)
                if row[0].startswith(MEASURES[args.measure])]
        jobs += top_jobs(root, sim, rows)
    if args.only:
        wanted = set(args.only)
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

    # Longest first, so that the multi-switch tests do not end the run alone
    jobs.sort(key=job_weight, reverse=True)

    failed = []
    passed = 0
    known_failed = []
    totals = {}
    loads = []
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, job, root, build, args.timeout) for job in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, ok, elapsed, output, log = future.result()
            base = name.split("@", 1)[0]
            if ok:
                passed += 1
                state = "PASS"
            elif base in known or name in known:
                known_failed.append(name)
                state = "KNOWN"
            else:
                failed.append(name)
                state = "FAIL"
            print(f"{state:5} {name:40} {elapsed:7.1f} s  {log.relative_to(root)}",
                  flush=True)
            for line in output.splitlines():
                if line.startswith("WORST") or line.startswith("MEASURE"):
                    print(f"      {line}")
                if line.startswith("MEASURE reconfig "):
                    totals["runs"] = totals.get("runs", 0) + 1
                    for word in line.split()[2:]:
                        key, _, value = word.partition("=")
                        if value.isdigit():
                            totals[key] = totals.get(key, 0) + int(value)
                if line.startswith("MEASURE reconfig_load "):
                    loads.append(parse_load(line))

    if totals:
        summary = " ".join(f"{key}={value}" for key, value in totals.items())
        print(f"TOTAL reconfig {summary} wall_s={time.time() - start:.0f}")
    if loads:
        print(f"TOTAL reconfig_load {load_summary(loads)}")

    for name in known_failed:
        print(f"known issue, still failing: {name}")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
