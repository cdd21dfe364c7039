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
    ("dupdisc", "first_copy", "bmc", 420),
    ("dupdisc", "host_once", "bmc", 420),
    ("dupdisc", "reach", "cover", 300),
    ("fwd", "originator", "bmc", 420),
    ("fwd", "once_per_port", "bmc", 420),
    ("fwd", "reach", "cover", 600),
    ("commit", "boundary", "prove", 300),
    ("commit", "whole_set", "prove", 300),
    ("commit", "frame_set", "prove", 300),
    ("commit", "commit_kept", "prove", 300),
    ("commit", "reach", "cover", 300),
    ("queue", "once", "bmc", 420),
    ("queue", "drained", "bmc", 420),
    ("queue", "reach", "cover", 300),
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

TOOLS = ["sby", "yosys", "yosys-smtbmc", "yosys-abc", "yices-smt2"]


def check_tools():
    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        sys.exit(f"run_formal: missing tools: {', '.join(missing)}")
    probe = subprocess.run(["yosys", "-q", "-p", "help read_slang"], stdout=subprocess.DEVNULL,
                           stderr=subprocess.DEVNULL)
    if probe.returncode != 0:
        sys.exit("run_formal: this yosys has no read_slang front end")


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
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    (tree / rtl_file).write_text(source.replace(old, new))
    return tree / "dv" / "formal" / unit / f"{unit}.sby"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("only", nargs="*", help="unit or unit:task to run")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("NPROC", "2")))
    parser.add_argument("--no-planted", action="store_true")
    parser.add_argument("--planted-only", action="store_true")
    args = parser.parse_args()

    check_tools()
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

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda job: job[0](job[1]), jobs))

    failures = 0
    print(f"{'proof':32} {'kind':20} {'status':8} {'seconds':>8}")
    for name, reach, status, seconds, ok, log in results:
        print(f"{name:32} {reach:20} {status:8} {seconds:8.0f}{'' if ok else '  FAILED ' + str(log)}")
        failures += not ok
    print(f"{len(results) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
