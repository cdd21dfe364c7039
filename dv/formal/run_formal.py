#!/usr/bin/env python3
"""Run the formal proofs of dv/formal with SymbiYosys and fail on any that is not proved."""

import argparse
import os
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
FORMAL = ROOT / "dv" / "formal"

# unit folder, task, what a pass means, time limit in seconds
PROOFS = [
    ("dupdisc", "first_copy", "prove", 900),
    ("dupdisc", "host_once", "bmc", 900),
    ("dupdisc", "reach", "cover", 600),
    ("fwd", "originator", "bmc", 1500),
    ("fwd", "once_per_port", "bmc", 1500),
    ("fwd", "reach", "cover", 900),
    ("commit", "boundary", "prove", 600),
    ("commit", "whole_set", "prove", 600),
    ("commit", "frame_set", "prove", 600),
    ("commit", "commit_kept", "prove", 600),
    ("commit", "reach", "cover", 600),
    ("queue", "once", "bmc", 900),
    ("queue", "drained", "bmc", 1800),
    ("queue", "reach", "cover", 900),
]

# Planted faults, each applied to a copy of one RTL file. The named task must fail on it,
# which shows that the proof can fail.
PLANTED = [
    ("dupdisc", "first_copy", "rtl/dupdisc/rsp_dupdisc.sv",
     "&& rd_entry[w].key == rd_req.key;", ";"),
    ("fwd", "originator", "rtl/fwd/rsp_fwd_rules.sv",
     "job.cand[other] = !frame.hdr_cut && frame.ring_fwd && other_up;",
     "job.cand[port] = !frame.hdr_cut && frame.ring_fwd && other_up;"),
    ("fwd", "once_per_port", "rtl/fwd/rsp_fwd_rules.sv",
     "job.cand[other] = !frame.hdr_cut && frame.ring_fwd && other_up;",
     "job.cand[other] = frame.ring_fwd && other_up;"),
    ("queue", "once", "rtl/queue/rsp_queue.sv",
     "pend_take[g]  <= 1'b1;\n          pres_valid[g] <= 1'b0;",
     "pend_take[g]  <= 1'b1;"),
    ("commit", "commit_kept", "rtl/csr/rsp_csr_commit.sv",
     "pend_user[p]  <= !pend_user[p] && commit_we && commit_mask[p];",
     "pend_user[p]  <= 1'b0;"),
    ("commit", "boundary", "rtl/csr/rsp_csr_commit.sv",
     "copy[p] = pending[p] && !busy[p] && !retiring[p] &&",
     "copy[p] = pending[p] && !retiring[p] &&"),
]

# Programs behind each engine of the [engines] sections; sby and yosys run every task.
BASE_TOOLS = ["sby", "yosys"]
ENGINE_TOOLS = {
    "smtbmc": ["yosys-smtbmc"],
    "abc": ["yosys-abc"],
    "btor": [],
}
SOLVER_TOOLS = {
    "yices": "yices-smt2",
    "bitwuzla": "bitwuzla",
    "boolector": "boolector",
    "z3": "z3",
    "btormc": "btormc",
    "pono": "pono",
}


def engine_tools(sby_file):
    """The programs named by the [engines] section of one proof script, by task or for all."""
    tools = set()
    section = None
    for line in sby_file.read_text().splitlines():
        line = line.strip()
        if line.startswith("[") and line.endswith("]"):
            section = line[1:-1]
            continue
        if section != "engines" or not line or line.startswith("#"):
            continue
        words = line.split(":", 1)[-1].split() if ":" in line.split()[0] else line.split()
        if words[0] not in ENGINE_TOOLS:
            sys.exit(f"run_formal: {sby_file.name} names an unknown engine {words[0]}")
        tools.update(ENGINE_TOOLS[words[0]])
        for word in words[1:]:
            if word in SOLVER_TOOLS:
                tools.add(SOLVER_TOOLS[word])
        if words[0] == "smtbmc" and not any(word in SOLVER_TOOLS for word in words[1:]):
            tools.add("yices-smt2")
    return tools


def check_tools():
    needed = set(BASE_TOOLS)
    for sby_file in sorted(FORMAL.glob("*/*.sby")):
        needed |= engine_tools(sby_file)
    missing = sorted(tool for tool in needed if shutil.which(tool) is None)
    if missing:
        sys.exit(f"run_formal: missing tools: {', '.join(missing)}")
    probe = subprocess.run(["yosys", "-q", "-p", "help read_slang"], stdout=subprocess.DEVNULL,
                           stderr=subprocess.DEVNULL)
    if probe.returncode != 0:
        sys.exit("run_formal: this yosys has no read_slang front end")
    return sorted(needed)


def descendants(pid):
    """Every process below pid, found through /proc, so engines in groups of their own stop too."""
    found = []
    todo = [pid]
    while todo:
        parent = todo.pop()
        for task_dir in Path(f"/proc/{parent}/task").glob("*"):
            try:
                children = (task_dir / "children").read_text().split()
            except OSError:
                continue
            for child in children:
                found.append(int(child))
                todo.append(int(child))
    return found


def stop(proc):
    for pid in descendants(proc.pid) + [proc.pid]:
        try:
            os.kill(pid, signal.SIGTERM)
        except ProcessLookupError:
            pass
    proc.wait()


def run_sby(sby_file, task, workdir, limit):
    if workdir.exists():
        shutil.rmtree(workdir)
    workdir.parent.mkdir(parents=True, exist_ok=True)
    start = time.time()
    log = workdir.parent / f"{workdir.name}.log"
    with open(log, "w") as out:
        proc = subprocess.Popen(["sby", "-f", "-d", str(workdir), sby_file.name, task],
                                cwd=sby_file.parent, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            proc.wait(timeout=limit)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            stop(proc)
            code = None
    seconds = time.time() - start
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "NONE"
    # An ABC engine's counterexample can fail to convert into a trace, and the task then ends
    # in ERROR although the engine found the property false.
    if status == "ERROR" and "returned FAIL" in log.read_text():
        status = "FAIL"
    if code is None:
        status = "TIMEOUT"
    return status, code, seconds, log


def depth_of(sby_file, task):
    depth = None
    for line in sby_file.read_text().splitlines():
        line = line.strip()
        if line.startswith(f"{task}: depth "):
            return int(line.split()[-1])
        if line.startswith("depth "):
            depth = int(line.split()[-1])
    return depth


def planted_copy(unit, rtl_file, old, new, folder):
    """Copy the unit's proof folder and the RTL it reads, with one line changed."""
    source = (ROOT / rtl_file).read_text()
    if source.count(old) != 1:
        sys.exit(f"run_formal: planted fault text not found once in {rtl_file}")
    tree = folder / "tree"
    if tree.exists():
        shutil.rmtree(tree)
    shutil.copytree(FORMAL / unit, tree / "dv" / "formal" / unit)
    shutil.copytree(FORMAL / "common", tree / "dv" / "formal" / "common")
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    (tree / rtl_file).write_text(source.replace(old, new))
    return tree / "dv" / "formal" / unit / f"{unit}.sby"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("only", nargs="*", help="unit or unit:task to run")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--no-planted", action="store_true")
    parser.add_argument("--planted-only", action="store_true")
    parser.add_argument("--check-tools", action="store_true", help="check the tools and stop")
    args = parser.parse_args()

    tools = check_tools()
    if args.check_tools:
        print(f"run_formal: found {' '.join(tools)}")
        return 0
    build = (ROOT / os.environ.get("BUILD", "build") / "formal").resolve()
    chosen = [p for p in PROOFS
              if not args.only or p[0] in args.only or f"{p[0]}:{p[1]}" in args.only]

    def proof(item):
        unit, task, kind, limit = item
        sby_file = FORMAL / unit / f"{unit}.sby"
        depth = depth_of(sby_file, task)
        status, code, seconds, log = run_sby(sby_file, task, build / f"{unit}_{task}", limit)
        ok = status == "PASS" and code == 0
        reach = {"prove": "induction", "bmc": f"bounded, depth {depth}",
                 "cover": f"cover, depth {depth}"}[kind]
        return (f"{unit}:{task}", reach, status, seconds, ok, log)

    def planted(item):
        unit, task, rtl_file, old, new = item
        folder = build / f"planted_{unit}_{task}"
        sby_file = planted_copy(unit, rtl_file, old, new, folder)
        limit = next(p[3] for p in PROOFS if p[0] == unit and p[1] == task)
        status, code, seconds, log = run_sby(sby_file, task, folder / "run", limit)
        ok = status == "FAIL"
        return (f"{unit}:{task} planted", "must fail", status, seconds, ok, log)

    jobs = [] if args.planted_only else [(proof, item) for item in chosen]
    if not args.no_planted:
        jobs += [(planted, item) for item in PLANTED
                 if not args.only or item[0] in args.only or f"{item[0]}:{item[1]}" in args.only]

    # Longest limits first, so that the slowest task does not start last.
    def limit_of(job):
        item = job[1]
        return next(p[3] for p in PROOFS if p[0] == item[0] and p[1] == item[1])

    start = time.time()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        order = sorted(range(len(jobs)), key=lambda index: limit_of(jobs[index]), reverse=True)
        futures = {index: pool.submit(jobs[index][0], jobs[index][1]) for index in order}
        results = [futures[index].result() for index in range(len(jobs))]

    failures = 0
    print(f"{'proof':32} {'kind':20} {'status':8} {'seconds':>8}")
    for name, reach, status, seconds, ok, log in results:
        print(f"{name:32} {reach:20} {status:8} {seconds:8.0f}{'' if ok else '  FAILED ' + str(log)}")
        failures += not ok
    print(f"{len(results) - failures} passed, {failures} failed, {time.time() - start:.0f} s "
          f"with {args.jobs} at once")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
