#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the shipped RTL, measured in Verilator."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

TOP_F = "rtl/rsp_top.f"
CHK_F = "rtl/rsp_chk.f"
TB_F = "dv/tb/tb.f"
DISPATCH = "dv/tb/tests/rsp_tests.svh"
TEST_LIST = "dv/coverage/cov_tests.txt"
EXCLUSIONS = "dv/coverage/exclusions.txt"
COVER_WAIVERS = "dv/coverage/cover_waivers.txt"
KNOWN_LIST = "dv/tests/known_issues.txt"
TARGET = 90.0
COVER_FLAGS = ["--coverage-line", "--coverage-user"]
CONFIG = "dv/coverage/coverage.vlt"
# Verilator inlines every task into its caller, which made one function of every test of
# tb_top. The top-level testbench is built with each task and function as its own C++
# function instead. IMPURE only warns that the scheduler does not look into such a function,
# and the testbench tasks run in timed processes, which it handles.
TOP_FLAGS = ["-fno-inline-funcs", "-Wno-IMPURE"]
# The evaluation code is built at -O1, which the long top-level runs need. The rest of the
# large generated C++ runs once and is built at -O0, which compiles several times faster.
CXX_FAST = os.environ.get("COV_CXX_FAST", "-O1")
CXX_SLOW = os.environ.get("COV_CXX_SLOW", "-O0")

# Cover points of the test plan, by covergroup
COVER_POINTS = {
    "cg_pair_mode": "Every mode of each pair",
    "cg_quadbox_role": "Each role of the four ring ports in QuadBox mode",
    "cg_commit_phase": "Commits in each phase of reception and transmission",
    "cg_dup_state": "Each duplicate-table state met by a copy",
    "cg_dup_hit": "New and live keys for each request kind",
    "cg_queue_full": "Full queues of each class",
    "cg_ptp_type": "Each PTP message type on each port kind",
    "cg_corner_fwd": "Corner cases seen by forwarding",
    "cg_corner_top": "Corner cases seen at the ports",
}


def read_rows(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if text:
            rows.append((number, text))
    return rows


def shipped_files(root):
    files = set()
    for _, text in read_rows(root / TOP_F):
        if text.startswith(("+", "-")):
            sys.exit(f"run_coverage: {TOP_F} holds an option this script does not read: {text}")
        files.add(text)
    return files


def verilator_base():
    flags = os.environ.get("VERILATOR_FLAGS", "--timing --assert -Wno-fatal").split()
    return ["verilator", "--binary", *flags, "-Wno-lint", "-Wno-style", "--timescale",
            "1ns/1ps", *COVER_FLAGS, "-MAKEFLAGS", f"OPT_FAST={CXX_FAST}",
            "-MAKEFLAGS", f"OPT_SLOW={CXX_SLOW}", CONFIG]


def cycle_budgets(root):
    """Core-cycle budget of each top-level test, from its dispatch table."""
    text = (root / DISPATCH).read_text()
    return {name: int(value.replace("_", "")) for name, value in re.findall(
        r'"(\w+)": rsp_tb_env::budget = ([\d_]+);', text)}


def build(job, root, log_dir):
    name, argv, folder = job
    log = log_dir / f"build_{name}.log"
    start = time.time()
    proc = subprocess.run(argv, cwd=root, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True)
    log.write_text(proc.stdout)
    binary = folder / ("Vtb_top" if name.startswith("top") else "Vtb")
    ok = proc.returncode == 0 and binary.exists()
    return name, ok, time.time() - start, log


def run(job, root, timeout):
    name, argv, kind, log, data = job
    start = time.time()
    if data.exists():
        data.unlink()
    try:
        proc = subprocess.run(argv, cwd=root, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True, timeout=timeout)
        output, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as err:
        output = err.stdout.decode(errors="replace") if isinstance(err.stdout, bytes) else (
            err.stdout or "")
        output += f"\nrun_coverage: wall-clock limit of {timeout} s reached\n"
        code = -1
    log.write_text(output)
    if kind == "unit":
        summaries = run_tests.UNIT_SUMMARY.findall(output)
        passed = (code == 0 and bool(summaries) and int(summaries[-1][1]) == 0
                  and int(summaries[-1][0]) > 0)
    else:
        test = name.split("@", 1)[0]
        passed = (code == 0 and f"TEST {test} PASSED" in output
                  and f"TEST {test} FAILED" not in output and "%Error" not in output)
    if not passed and data.exists():
        data.unlink()
    if passed and not data.exists():
        output += "\nrun_coverage: no coverage file written\n"
        log.write_text(output)
        passed = False
    return name, passed, time.time() - start, log


def span_lines(span):
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        if first.isdigit() and (not last or last.isdigit()):
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_database(path, shipped, problems):
    """Line and branch points of the shipped RTL, and covergroup bins, from a coverage file.

    Points of every instance and parameter set of one source line are summed. A source line
    counts as hit when any statement block that spans it ran.
    """
    lines = {}
    branches = {}
    bins = {}
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if number == 1 and text.startswith("# SystemC::Coverage"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            problems.append(f"{path.name}:{number}: unparsed line")
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            key, _, value = item.partition("\x02")
            if key:
                fields[key] = value
        count = int(match.group(2))
        kind = fields.get("t", "")
        if fields.get("page", "").startswith("v_covergroup/"):
            name = fields.get("h", "")
            bins[name] = bins.get(name, 0) + count
            continue
        name = fields.get("f", "")
        if name not in shipped:
            continue
        if kind not in ("line", "branch") or not fields.get("l", "").isdigit():
            problems.append(f"{path.name}:{number}: unparsed point of {name}")
            continue
        line = int(fields["l"])
        if kind == "line":
            table = lines.setdefault(name, {})
            for covered in span_lines(fields.get("S", "")) or {line}:
                table[covered] = table.get(covered, 0) + count
        else:
            key = (line, fields.get("n", ""), fields.get("o", ""))
            table = branches.setdefault(name, {})
            table[key] = table.get(key, 0) + count
    for name in branches:
        lines.setdefault(name, {})
    for name in lines:
        branches.setdefault(name, {})
    return lines, branches, bins


def read_exclusions(root, lines, branches, problems):
    excluded = {}
    path = root / EXCLUSIONS
    if not path.exists():
        problems.append(f"{EXCLUSIONS} is missing")
        return excluded
    for number, text in read_rows(path):
        match = re.fullmatch(r"(\S+):(\d+)\s+(\S.*)", text)
        if not match:
            problems.append(f"{EXCLUSIONS}:{number}: needs FILE:LINE and a reason: {text}")
            continue
        name, line, _ = match.group(1), int(match.group(2)), match.group(3)
        if name not in lines:
            problems.append(f"{EXCLUSIONS}:{number}: {name} is not shipped RTL with coverage")
            continue
        has_branch = any(key[0] == line for key in branches[name])
        if line not in lines[name] and not has_branch:
            problems.append(f"{EXCLUSIONS}:{number}: {name}:{line} has no coverage point")
            continue
        excluded.setdefault(name, set()).add(line)
    return excluded


def bin_table(root):
    """(covergroup, sampled value) -> 'group.point.bin', from the collectors' source."""
    table = {}
    for path in sorted((root / "dv" / "tb").glob("rsp_cov_*.sv")):
        group = point = None
        for text in path.read_text().splitlines():
            match = re.match(r"\s*covergroup\s+(\w+)", text)
            if match:
                group = match.group(1)
            match = re.match(r"\s*(\w+):\s*coverpoint\b", text)
            if match:
                point = match.group(1)
            match = re.match(r"\s*bins\s+(\w+)\s*=\s*\{(\d+)\};", text)
            if match and group and point:
                table[(group, int(match.group(2)))] = f"{group}.{point}.{match.group(1)}"
    return table


def simulator_bins(root, logs):
    """Covergroup bins from the COVER tallies that the collectors print in the simulator."""
    table = bin_table(root)
    bins = {name: 0 for name in table.values()}
    for log in logs:
        for text in log.read_text(errors="replace").splitlines():
            match = re.match(r"COVER (\w+) (\d+) (\d+)$", text.strip())
            if not match:
                continue
            key = (match.group(1), int(match.group(2)))
            if key in table:
                bins[table[key]] += int(match.group(3))
    return bins


def cover_point_report(root, bins, problems):
    report = ["Cover points"]
    unlisted = []
    waivers = {}
    waiver_path = root / COVER_WAIVERS
    if not waiver_path.exists():
        problems.append(f"{COVER_WAIVERS} is missing")
    else:
        for number, text in read_rows(waiver_path):
            match = re.fullmatch(r"(\S+)\s+(\S.*)", text)
            if not match:
                problems.append(f"{COVER_WAIVERS}:{number}: needs a bin and a reason: {text}")
                continue
            waivers[match.group(1)] = match.group(2)
    for group, title in COVER_POINTS.items():
        names = sorted(name for name in bins if name.split(".", 1)[0] == group)
        if not names:
            problems.append(f"covergroup {group} is not in the coverage data")
            continue
        hit = sum(bins[name] > 0 for name in names)
        report.append(f"  {title} ({group}): {hit} of {len(names)} bins hit")
        for name in names:
            if bins[name] > 0:
                state = f"hit {bins[name]}"
                if name in waivers:
                    state += " (listed as not reached)"
            elif name in waivers:
                state = f"listed: {waivers[name]}"
            else:
                state = "NOT HIT"
                unlisted.append(name)
            report.append(f"    {name.split('.', 2)[-1]:28} {state}")
    for name in waivers:
        if name not in bins:
            problems.append(f"{COVER_WAIVERS}: {name} is no bin of the coverage data")
    return report, unlisted


def simulator_cover_points(root, rows, args, problems, start):
    tops = [row for row in rows if not row[0].startswith("unit_")]
    labels = [f"{row[0]}@{row[1] if len(row) > 1 else '1'}" for row in tops]
    if not args.report_only:
        proc = subprocess.run([sys.executable, "dv/run_tests.py", "--jobs", str(args.jobs),
                               "--only", *sorted({row[0] for row in tops})], cwd=root)
        if proc.returncode != 0:
            problems.append("a test failed in the simulator")
    build = root / os.environ.get("BUILD", "build")
    logs = []
    for label in labels:
        log = build / "tests" / f"{label}.log"
        if log.exists():
            logs.append(log)
        else:
            problems.append(f"{label}: no log")
    bins = simulator_bins(root, logs)
    report = [f"Cover points in the simulator from {args.list}, {len(logs)} of its "
              f"{len(labels)} top-level runs"]
    cover_lines, unlisted = cover_point_report(root, bins, problems)
    report += cover_lines
    report.append(f"Wall time {time.time() - start:.0f} s")
    text = "\n".join(report)
    (build / "coverage").mkdir(parents=True, exist_ok=True)
    (build / "coverage" / "cover_points.txt").write_text(text + "\n")
    print(text)
    verdict = 0
    for problem in problems:
        print(f"run_coverage: {problem}")
        verdict = 1
    for name in unlisted:
        print(f"run_coverage: cover point not hit and not listed: {name}")
        verdict = 1
    print("cover points " + ("PASSED" if verdict == 0 else "FAILED"))
    return verdict


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=TEST_LIST)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int,
                        default=int(os.environ.get("NPROC", os.cpu_count() or 2)))
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data of the last run")
    parser.add_argument("--no-build", action="store_true",
                        help="run the binaries of the last build")
    parser.add_argument("--simulator", action="store_true",
                        help="cover points only, from the top-level rows run in the simulator")
    parser.add_argument("--only", nargs="+", metavar="NAME",
                        help="run these rows of the list and keep the other data")
    args = parser.parse_args()

    root = ROOT
    build_dir = root / os.environ.get("BUILD", "build") / "coverage"
    data_dir = build_dir / "data"
    log_dir = build_dir / "logs"
    for folder in (data_dir, log_dir):
        folder.mkdir(parents=True, exist_ok=True)
    list_path = root / args.list
    if not list_path.exists():
        sys.exit(f"run_coverage: {args.list} is missing")
    rows = [text.split() for _, text in read_rows(list_path)]
    if not rows:
        sys.exit(f"run_coverage: {args.list} names no test; an empty run is a failure")
    known = {row[0] for row in run_tests.read_list(root, KNOWN_LIST)}
    problems = []
    start = time.time()

    if args.simulator:
        return simulator_cover_points(root, rows, args, problems, start)

    # BUILDS
    builds = {}
    runs = []
    for row in rows:
        name = row[0]
        if name.startswith("unit_"):
            unit = name[len("unit_"):]
            tb_f = root / "dv" / "unit" / unit / "tb.f"
            if not tb_f.exists():
                sys.exit(f"run_coverage: no unit testbench {unit}")
            folder = build_dir / name
            builds[name] = (name, verilator_base() + [
                "-j", "1", "-Mdir", os.path.relpath(folder, root),
                "-f", str(tb_f.relative_to(root)), "--top-module", "tb"], folder)
            runs.append((name, [str(folder / "Vtb")], "unit", name))
            continue
        seed = row[1] if len(row) > 1 else "1"
        params = sorted(word for word in row[2:] if "=" in word and not word.startswith("+"))
        plusargs = [word for word in row[2:] if word.startswith("+")]
        key = "top" + "".join("_" + word.replace("=", "").lower() for word in params)
        folder = build_dir / key
        builds[key] = (key, verilator_base() + TOP_FLAGS + [
            "-j", str(args.jobs), *[f"-G{word}" for word in params],
            "-Mdir", os.path.relpath(folder, root),
            "-f", TOP_F, "-f", CHK_F, "-f", TB_F, "--top-module", "tb_top"], folder)
        label = f"{name}@{seed}"
        runs.append((label, [str(folder / "Vtb_top"), f"+test={name}", f"+seed={seed}",
                             *plusargs, f"+rundir={build_dir / 'runs' / label}",
                             "+verilator+error+limit+1000", f"+verilator+seed+{seed}"],
                      "top", key))

    if args.only:
        wanted = set(args.only)
        runs = [run for run in runs if run[0] in wanted or run[0].split("@", 1)[0] in wanted]
        builds = {key: job for key, job in builds.items() if key in {run[3] for run in runs}}
        if not runs:
            sys.exit("run_coverage: --only names no row of the list")

    failed = []

    def report(state, name, elapsed, log):
        print(f"{state:5} {name:40} {elapsed:7.1f} s  {log.relative_to(root)}", flush=True)

    def verdict(label, ok):
        if ok:
            return "PASS"
        if label.split("@", 1)[0] in known or label in known:
            return "KNOWN"
        failed.append(label)
        return "FAIL"

    if not args.report_only:
        run_jobs = {}
        for label, argv, kind, key in runs:
            data = data_dir / f"{label}.dat"
            argv = argv + [f"+verilator+coverage+file+{data}"]
            run_jobs.setdefault(key, []).append((label, argv, kind, log_dir / f"{label}.log",
                                                 data))
        if not args.only:
            for old in data_dir.glob("*.dat"):
                old.unlink()

        # BUILDS AND RUNS
        # The top-level builds go first, one at a time on every core. Their tests and the unit
        # testbenches, each built on one core and then run, then share the cores.
        tops = [key for key in builds if key.startswith("top")]
        units = [key for key in builds if not key.startswith("top")]
        if not args.no_build:
            for key in tops:
                name, ok, elapsed, log = build(builds[key], root, log_dir)
                report("BUILT" if ok else "FAIL", name, elapsed, log)
                if not ok:
                    failed.append(f"build {name}")
            if failed:
                print("run_coverage: a top-level build failed; nothing was run")
                return 1

        def unit_job(key):
            results = []
            if not args.no_build:
                name, ok, elapsed, log = build(builds[key], root, log_dir)
                results.append(("build", name, ok, elapsed, log))
                if not ok:
                    return results
            for job in run_jobs[key]:
                results.append(("run",) + run(job, root, args.timeout))
            return results

        def top_job(job):
            return [("run",) + run(job, root, args.timeout)]

        # Longest first, so that no long test ends the run alone. A top-level test is taken to
        # run about 5,000 core cycles a second, and a unit testbench to take 200 s to build and run.
        budgets = cycle_budgets(root)
        work = [(budgets.get(job[0].split("@", 1)[0], 0) / 5000, top_job, job)
                for key in tops for job in run_jobs[key]]
        work += [(200, unit_job, key) for key in units]
        work.sort(key=lambda item: -item[0])
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(function, item) for _, function, item in work]
            for future in concurrent.futures.as_completed(futures):
                for step, name, ok, elapsed, log in future.result():
                    if step == "build":
                        report("BUILT" if ok else "FAIL", name, elapsed, log)
                        if not ok:
                            failed.append(f"build {name}")
                    else:
                        report(verdict(name, ok), name, elapsed, log)

    # MERGE
    every_run = [row[0] if row[0].startswith("unit_") else
                 f"{row[0]}@{row[1] if len(row) > 1 else '1'}" for row in rows]
    data_files = [data_dir / f"{label}.dat" for label in every_run
                  if (data_dir / f"{label}.dat").exists()]
    if not data_files:
        print("run_coverage: no coverage data")
        return 1
    for label in every_run:
        if not (data_dir / f"{label}.dat").exists():
            problems.append(f"{label}: no coverage data")
    merged = build_dir / "merged.dat"
    info = build_dir / "merged.info"
    # The lcov file is for browsing only; the figures come from the database itself
    for argv in (["verilator_coverage", "--write", str(merged), *map(str, data_files)],
                 ["verilator_coverage", "--write-info", str(info), str(merged)]):
        proc = subprocess.run(argv, cwd=root, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True)
        if proc.returncode != 0:
            print(proc.stdout)
            print(f"run_coverage: {argv[0]} {argv[1]} failed")
            return 1

    # LINES AND BRANCHES
    shipped = shipped_files(root)
    lines, branches, bins = read_database(merged, shipped, problems)
    missing = sorted(name for name in shipped if name not in lines)
    # A file of only declarations, assignments and instances carries no point
    for name in missing:
        if re.search(r"\balways(_ff|_comb|_latch)?\b|\binitial\b", (root / name).read_text()):
            problems.append(f"{name}: shipped, but no coverage data")
    excluded = read_exclusions(root, lines, branches, problems)

    units = {}
    for name in sorted(lines):
        unit = Path(name).parent.name
        skip = excluded.get(name, set())
        tally = units.setdefault(unit, [0, 0, 0, 0, 0])
        for line, count in lines[name].items():
            if line in skip:
                tally[4] += 1
                continue
            tally[1] += 1
            tally[0] += count > 0
        for (line, _, _), count in branches[name].items():
            if line in skip:
                continue
            tally[3] += 1
            tally[2] += count > 0

    # Every line and arm not hit, for reading beside the source
    missed = []
    for name in sorted(lines):
        skip = excluded.get(name, set())
        for line in sorted(lines[name]):
            if line not in skip and lines[name][line] == 0:
                missed.append(f"{name}:{line} line")
        for (line, column, arm), count in sorted(branches[name].items()):
            if line not in skip and count == 0:
                missed.append(f"{name}:{line} branch {arm} (column {column})")
    (build_dir / "missed.txt").write_text("\n".join(missed) + "\n")

    report = []
    report.append(f"Coverage of the shipped RTL ({TOP_F}) from {args.list}, "
                  f"{len(data_files)} of its {len(every_run)} runs")
    report.append("Bound checkers and testbench code are not counted.")
    report.append(f"{'unit':12} {'lines':>16} {'%':>6} {'branches':>16} {'%':>6} {'excluded':>8}")
    total = [0, 0, 0, 0, 0]
    for unit, tally in sorted(units.items()):
        total = [a + b for a, b in zip(total, tally)]
        report.append(f"{unit:12} {tally[0]:>7} of {tally[1]:>5} "
                      f"{percent(tally[0], tally[1]):6.1f} "
                      f"{tally[2]:>7} of {tally[3]:>5} {percent(tally[2], tally[3]):6.1f} "
                      f"{tally[4]:>8}")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    report.append(f"{'total':12} {total[0]:>7} of {total[1]:>5} {line_pct:6.1f} "
                  f"{total[2]:>7} of {total[3]:>5} {branch_pct:6.1f} {total[4]:>8}")

    # COVER POINTS
    report.append("")
    cover_lines, unlisted = cover_point_report(root, bins, problems)
    report += cover_lines

    report.append("")
    report.append(f"Wall time {time.time() - start:.0f} s")
    text = "\n".join(report)
    (build_dir / "report.txt").write_text(text + "\n")
    print(text)

    verdict = 0
    for problem in problems:
        print(f"run_coverage: {problem}")
        verdict = 1
    for name in failed:
        print(f"run_coverage: failed: {name}")
        verdict = 1
    if line_pct < TARGET or branch_pct < TARGET:
        print(f"run_coverage: below the {TARGET:.0f} % target")
        verdict = 1
    for name in unlisted:
        print(f"run_coverage: cover point not hit and not listed: {name}")
        verdict = 1
    print("coverage " + ("PASSED" if verdict == 0 else "FAILED"))
    return verdict


if __name__ == "__main__":
    sys.exit(main())
