#!/usr/bin/env python3
"""Apply each enabled mutant to a copy of the tree and run its catching test."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ENABLED = ROOT / "dv" / "mutants" / "enabled.txt"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
PROVER = ROOT / "dv" / "mutants" / "equiv" / "prove_equiv.py"
MAX_WAIVERS = 2
COPIED = ["rtl", "dv", "sw"]


def read_rows():
    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line]


def read_names(path):
    if not path.exists():
        return {}
    names = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            key, _, reason = line.partition(" ")
            names[key] = reason.strip()
    return names


def make_copy(row, build):
    copy = build / "mutants" / f"m{row['id']}"
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for name in COPIED:
        shutil.copytree(ROOT / name, copy / name)
    target = copy / row["file"]
    text = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(text) or text[index].strip() != row["old"]:
        return copy, "line gone"
    indent = text[index][:len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + row["new"] + "\n"
    target.write_text("".join(text))
    return copy, None


def builds(copy):
    proc = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-f", "rtl/rsp_top.f",
         "-f", "rtl/rsp_chk.f", "--top-module", "rsp_top"],
        cwd=copy, capture_output=True, text=True)
    return proc.returncode == 0


def proved_rows():
    proc = subprocess.run([sys.executable, str(PROVER), "--list"], capture_output=True, text=True)
    if proc.returncode != 0:
        sys.exit(f"run_mutants: cannot list the equivalence proofs: {proc.stderr.strip()}")
    return set(proc.stdout.split())


def prove_row(row, build):
    proc = subprocess.run([sys.executable, str(PROVER), row["id"], "--build", str(build)],
                          capture_output=True, text=True)
    if proc.returncode == 0:
        return row, "proved equivalent"
    return row, f"not proved equivalent: {(proc.stdout + proc.stderr).strip().splitlines()[-1:]}"


def run_row(row, build, timeout):
    copy, problem = make_copy(row, build)
    if problem:
        return row, problem
    if not builds(copy):
        return row, "does not build"
    env = dict(os.environ, BUILD="build", NPROC="1")
    try:
        proc = subprocess.run(
            [sys.executable, "dv/run_tests.py", "--root", str(copy), "--only",
             row["test"], "--timeout", str(timeout), "--jobs", "1"],
            cwd=copy, env=env, capture_output=True, text=True, timeout=timeout + 60)
    except subprocess.TimeoutExpired:
        return row, "survived (wall-clock limit, no kill)"
    output = proc.stdout + proc.stderr
    if "wall-clock limit" in "".join(
            path.read_text() for path in (copy / "build" / "tests").glob("*.log")):
        return row, "survived (wall-clock limit, no kill)"
    if proc.returncode == 1 and "0 passed, 1 failed" in output:
        return row, "killed"
    if proc.returncode == 0:
        return row, "survived"
    return row, f"error running the test: {output.strip().splitlines()[-1:]}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--all", action="store_true", help="ignore the enabled list")
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    build = ROOT / os.environ.get("BUILD", "build")
    rows = read_rows()
    enabled = read_names(ENABLED)
    waivers = read_names(WAIVERS)
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"run_mutants: {len(waivers)} waivers, at most {MAX_WAIVERS}")
    selected = [row for row in rows if args.all or row["unit"] in enabled]
    skipped = sorted({row["unit"] for row in rows} - set(enabled))
    if not selected:
        sys.exit("run_mutants: no mutant enabled; an empty run is a failure")

    proved = proved_rows()
    jobs = int(os.environ.get("NPROC", os.cpu_count() or 2))
    bad = []
    killed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(prove_row, row, build) if row["id"] in proved
                   else pool.submit(run_row, row, build, args.timeout) for row in selected]
        for future in concurrent.futures.as_completed(futures):
            row, outcome = future.result()
            waived = row["id"] in waivers
            print(f"m{row['id']:>3} {row['unit']:10} {row['file']}:{row['line']} "
                  f"{row['operator']:16} {row['test']:20} {outcome}"
                  + (f" (waived: {waivers[row['id']]})" if waived and outcome not in ("killed", "proved equivalent") else ""),
                  flush=True)
            if outcome in ("killed", "proved equivalent"):
                killed += 1
            elif not waived:
                bad.append(row["id"])
    if skipped and not args.all:
        print("not run, unit tests not yet passing: " + " ".join(skipped))
    print(f"mutants: {killed} killed or proved equivalent of {len(selected)} run")
    print(f"{killed} passed, {len(bad)} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
