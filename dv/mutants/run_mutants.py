#!/usr/bin/env python3
"""Apply each enabled mutant to a copy of the tree and run its catching test or proof."""

import argparse
import concurrent.futures
import os
import resource
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ENABLED = ROOT / "dv" / "mutants" / "enabled.txt"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
NEW_TESTS = ROOT / "dv" / "mutants" / "new_tests.txt"
PROVER = ROOT / "dv" / "mutants" / "equiv" / "prove_equiv.py"
TOP_LIST = ROOT / "dv" / "tests" / "cases" / "top_tests.txt"
MAX_WAIVERS = 2
COPIED = ["rtl", "dv", "sw"]
PASSED = ("killed", "proved equivalent")

# Start order when no earlier run has left its times: proofs, then top-level
# tests by switch count, then unit tests.
GUESS_PROOF_S = 900
GUESS_NODE_S = 120
GUESS_UNIT_S = 60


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


def read_new_tests(rows):
    """Rows that run against a later test in place of the drawn one: ID TEST REASON."""
    if not NEW_TESTS.exists():
        return {}
    ids = {row["id"] for row in rows}
    listed = set(node_counts())
    tests = {}
    for number, line in enumerate(NEW_TESTS.read_text().splitlines(), 1):
        words = line.split(None, 2)
        if not words or words[0].startswith("#"):
            continue
        where = f"{NEW_TESTS.name}:{number}"
        if len(words) < 3:
            sys.exit(f"run_mutants: {where}: a row id, a test and a reason are needed")
        row_id, test = words[0], words[1]
        if row_id not in ids:
            sys.exit(f"run_mutants: {where}: row {row_id} is not in the table")
        if row_id in tests:
            sys.exit(f"run_mutants: {where}: row {row_id} is listed twice")
        if test not in listed:
            sys.exit(f"run_mutants: {where}: {test} is not a top-level test")
        tests[row_id] = test
    return tests


def build_folder(given):
    path = Path(given or os.environ.get("BUILD") or "build")
    return path if path.is_absolute() else (ROOT / path).resolve()


def sim_command(build):
    """The simulator command that make gives a tree whose build folder is `build`."""
    proc = subprocess.run(
        ["make", "-s", "--no-print-directory", "-C", str(ROOT), f"BUILD={build}",
         "--eval", "mutants-sim-run: ; @echo $(SIM_RUN)", "mutants-sim-run"],
        capture_output=True, text=True)
    command = proc.stdout.strip()
    if proc.returncode != 0 or not command:
        sys.exit(f"run_mutants: make gives no simulator command: {proc.stderr.strip()}")
    return command


# DURATIONS
def times_file(build):
    return build / "mutants" / "times.tsv"


def read_times(build):
    times = {}
    path = times_file(build)
    if path.exists():
        for line in path.read_text().splitlines():
            key, _, value = line.partition("\t")
            try:
                times[key] = float(value)
            except ValueError:
                pass
    return times


def write_times(build, times):
    path = times_file(build)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("".join(f"{key}\t{value:.0f}\n" for key, value in sorted(times.items())))


def node_counts():
    counts = {}
    if TOP_LIST.exists():
        for line in TOP_LIST.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words:
                nodes = [int(word.split("=", 1)[1]) for word in words[2:]
                         if word.startswith("NUM_NODES=")]
                counts.setdefault(words[0], nodes[0] if nodes else 1)
    return counts


def expected_time(row, proved, times, nodes):
    if row["id"] in times:
        return times[row["id"]]
    if row["id"] in proved:
        return GUESS_PROOF_S
    if row["run_test"] in nodes:
        return GUESS_NODE_S * nodes[row["run_test"]]
    return GUESS_UNIT_S


# MUTANT COPY
def make_copy(row, build):
    copy = build / "mutants" / f"m{row['id']}"
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for name in COPIED:
        shutil.copytree(ROOT / name, copy / name, ignore=shutil.ignore_patterns("__pycache__"))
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
        ["slang", "--quiet", "-f", "rtl/rsp_top.f", "-f", "rtl/rsp_chk.f", "--top", "rsp_top"],
        cwd=copy, capture_output=True, text=True)
    return proc.returncode == 0


def last_line(text):
    lines = text.strip().splitlines()
    return lines[-1] if lines else "no output"


# ROW RUNS
def prove_row(row, build, timeout):
    try:
        proc = subprocess.run(
            [sys.executable, str(PROVER), row["id"], "--build", str(build), "--jobs", "1"],
            capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return f"not proved equivalent: no answer within {timeout} s"
    if proc.returncode == 0:
        return "proved equivalent"
    return f"not proved equivalent: {last_line(proc.stdout + proc.stderr)}"


def test_row(row, test, build, timeout):
    copy, problem = make_copy(row, build)
    if problem:
        return problem
    if not builds(copy):
        return "does not build"
    copy_build = copy / "build"
    env = dict(os.environ, BUILD=str(copy_build), NPROC="1", SIM_RUN=sim_command(copy_build))
    try:
        proc = subprocess.run(
            [sys.executable, "dv/run_tests.py", "--root", str(copy), "--only",
             test, "--timeout", str(timeout), "--jobs", "1"],
            cwd=copy, env=env, capture_output=True, text=True, timeout=timeout + 60)
    except subprocess.TimeoutExpired:
        return "survived (wall-clock limit, no kill)"
    finally:
        # Keep the test logs only; a copy's simulator cache takes about 300 MB
        for path in copy_build.glob("*"):
            if path.is_dir() and path.name != "tests":
                shutil.rmtree(path, ignore_errors=True)
    output = proc.stdout + proc.stderr
    logs = "".join(path.read_text() for path in (copy_build / "tests").glob("*.log"))
    if "wall-clock limit" in logs:
        return "survived (wall-clock limit, no kill)"
    if proc.returncode == 1 and "0 passed, 1 failed" in output:
        return "killed"
    if proc.returncode == 0 and "1 passed, 0 failed" in output:
        return "survived"
    return f"error running the test: {last_line(output)}"


def cpu_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def run_row(row, build, proved, args):
    """Runs in a worker process of its own, so that the CPU time of its children is the row's."""
    start = time.time()
    cpu = cpu_seconds()
    if row["id"] in proved:
        outcome = prove_row(row, build, args.proof_timeout)
    else:
        outcome = test_row(row, row["run_test"], build, args.timeout)
    return row, outcome, time.time() - start, cpu_seconds() - cpu


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--all", action="store_true", help="ignore the enabled list")
    parser.add_argument("--only", nargs="+", metavar="ROW",
                        help="row numbers or units to run, enabled or not")
    parser.add_argument("--build", help="build folder (default BUILD, else build)")
    parser.add_argument("--jobs", type=int,
                        default=int(os.environ.get("NPROC") or os.cpu_count() or 2))
    parser.add_argument("--timeout", type=int, default=600, help="limit of one test run in s")
    parser.add_argument("--proof-timeout", type=int, default=7200,
                        help="limit of one equivalence proof in s")
    args = parser.parse_args()

    build = build_folder(args.build)
    rows = read_rows()
    new_tests = read_new_tests(rows)
    for row in rows:
        row["run_test"] = new_tests.get(row["id"], row["test"])
    enabled = read_names(ENABLED)
    waivers = read_names(WAIVERS)
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"run_mutants: {len(waivers)} waivers, at most {MAX_WAIVERS}")

    if args.only:
        wanted = set(args.only)
        selected = [row for row in rows if row["id"] in wanted or row["unit"] in wanted]
        unknown = wanted - {row["id"] for row in selected} - {row["unit"] for row in selected}
        if unknown:
            sys.exit(f"run_mutants: no such row or unit: {' '.join(sorted(unknown))}")
    else:
        selected = [row for row in rows if args.all or row["unit"] in enabled]
    skipped = sorted({row["unit"] for row in rows} - set(enabled))
    if not selected:
        sys.exit("run_mutants: no mutant selected; an empty run is a failure")

    proc = subprocess.run([sys.executable, str(PROVER), "--list"], capture_output=True, text=True)
    if proc.returncode != 0:
        sys.exit(f"run_mutants: cannot list the equivalence proofs: {proc.stderr.strip()}")
    proved = set(proc.stdout.split())

    # Longest first, so that no long row starts last and ends the run alone
    times = read_times(build)
    nodes = node_counts()
    selected.sort(key=lambda row: expected_time(row, proved, times, nodes), reverse=True)

    bad = []
    killed = 0
    start = time.time()
    total_cpu = 0.0
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_row, row, build, proved, args) for row in selected]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, elapsed, cpu = future.result()
            total_cpu += cpu
            waived = row["id"] in waivers and outcome not in PASSED
            test = row["test"]
            if row["run_test"] != test:
                test = f"{row['run_test']} (drawn {test})"
            print(f"m{row['id']:>3} {row['unit']:14} {row['file']}:{row['line']} "
                  f"{row['operator']:16} {test:20} {elapsed:6.0f} s {cpu:6.0f} s cpu  {outcome}"
                  + (f" (waived: {waivers[row['id']]})" if waived else ""),
                  flush=True)
            times[row["id"]] = elapsed
            if outcome in PASSED:
                killed += 1
            elif not waived:
                bad.append(row["id"])
    write_times(build, times)

    if skipped and not args.all and not args.only:
        print("not run, units not in enabled.txt: " + " ".join(skipped))
    print(f"mutants: {killed} killed or proved equivalent of {len(selected)} run "
          f"in {time.time() - start:.0f} s with {args.jobs} jobs, {total_cpu:.0f} CPU seconds")
    print(f"{killed} passed, {len(bad)} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
