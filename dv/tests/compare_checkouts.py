#!/usr/bin/env python3
"""Run one top-level test from two fresh clones at paths of different length and compare its runs."""

import argparse
import os
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
SHORT = Path("s")
LONG = Path("a-clone-placed-much-deeper-so-that-every-path-of-the-run-is-longer") / "checkout"


def clone(commit, folder):
    folder.parent.mkdir(parents=True, exist_ok=True)
    subprocess.run(["git", "clone", "--quiet", "--no-checkout", str(ROOT), str(folder)], check=True)
    subprocess.run(["git", "-C", str(folder), "checkout", "--quiet", "--detach", commit],
                   check=True)


def first_difference(one, other):
    left = one.read_text(errors="replace").splitlines()
    right = other.read_text(errors="replace").splitlines()
    for number, (a, b) in enumerate(zip(left, right), start=1):
        if a != b:
            return f"line {number}:\n  {a}\n  {b}"
    if len(left) != len(right):
        return f"one file ends at line {min(len(left), len(right))}"
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", help="NAME@SEED, as a row of the test lists")
    parser.add_argument("--commit", default="HEAD")
    parser.add_argument("--keep", action="store_true", help="keep the clones")
    args = parser.parse_args()
    if "@" not in args.test:
        sys.exit("compare_checkouts: give the test as NAME@SEED")

    commit = subprocess.run(["git", "-C", str(ROOT), "rev-parse", args.commit], check=True,
                            stdout=subprocess.PIPE, text=True).stdout.strip()
    work = Path(tempfile.mkdtemp(prefix="rsp-twins-"))
    folders = [work / SHORT, work / LONG]
    for folder in folders:
        clone(commit, folder)

    # Both runs at once, each with its own build folder and an empty simulator cache
    env = dict(os.environ, BUILD="build")
    runs = []
    for folder in folders:
        log = open(folder / "run.log", "w")
        runs.append((subprocess.Popen(
            ["make", "--no-print-directory", "test-only", f"ONLY={args.test}", "NPROC=1"],
            cwd=folder, env=env, stdout=log, stderr=subprocess.STDOUT), log))
    for proc, log in runs:
        proc.wait()
        log.close()

    same = True
    run_dirs = [folder / "build" / "runs" / args.test for folder in folders]
    for folder, run_dir in zip(folders, run_dirs):
        text = (folder / "run.log").read_text(errors="replace")
        verdict = [line for line in text.splitlines() if line.startswith(("PASS", "FAIL"))]
        print(f"{len(str(folder))} characters: {verdict[0] if verdict else 'no verdict'}")
        if not (run_dir / "stimulus.log").exists():
            print(f"  no stimulus.log in {run_dir}")
            same = False
    if same:
        names = sorted({path.name for run_dir in run_dirs for path in run_dir.iterdir()
                        if path.name == "stimulus.log" or path.suffix == ".pcap"})
        for name in names:
            one, other = (run_dir / name for run_dir in run_dirs)
            if not (one.exists() and other.exists()):
                print(f"{name}: only in one run")
                same = False
                continue
            difference = first_difference(one, other) if name == "stimulus.log" else (
                None if one.read_bytes() == other.read_bytes() else "the bytes differ")
            if difference:
                print(f"{name}: {difference}")
                same = False
        lines = len((run_dirs[0] / "stimulus.log").read_text().splitlines())
        print(f"compared stimulus.log ({lines} lines) and {len(names) - 1} pcap files")

    print("identical" if same else "different")
    if same and not args.keep:
        shutil.rmtree(work)
    else:
        print(f"clones kept in {work}")
    return 0 if same else 1


if __name__ == "__main__":
    sys.exit(main())
