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
EXCLUSIONS = "dv/coverage/exclusions.txt"
COVER_WAIVERS = "dv/coverage/cover_waivers.txt"
TARGET = 90.0
CONFIG = "dv/coverage/coverage.vlt"

# Verilator inlines every task into its caller, which made one function of every test of
# tb_top. Each task and function is built as its own C++ function instead. IMPURE only warns
# that the scheduler does not look into such a function, and the testbench tasks run in timed
# processes, which it handles.
TOP_FLAGS = ["-fno-inline-funcs", "-Wno-IMPURE"]

# The evaluation code at -O1, which the long top-level runs need, and the rest of the large
# generated C++ at -O0, which compiles several times faster
CXX_FAST = os.environ.get("COV_CXX_FAST", "-O1")
CXX_SLOW = os.environ.get("COV_CXX_SLOW", "-O0")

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


def label(row):
    return row[0] if row[0].startswith("unit_") else f"{row[0]}@{row[1] if len(row) > 1 else '1'}"


def verilator(folder, root):
    flags = os.environ.get("VERILATOR_FLAGS", "--timing --assert -Wno-fatal").split()
    return ["verilator", "--binary", *flags, "-Wno-lint", "-Wno-style", "--timescale", "1ns/1ps",
            "--coverage-line", "--coverage-user", "-MAKEFLAGS", f"OPT_FAST={CXX_FAST}",
            "-MAKEFLAGS", f"OPT_SLOW={CXX_SLOW}", CONFIG, "-Mdir", os.path.relpath(folder, root)]


def run_logged(argv, root, log, timeout=None):
    try:
        proc = subprocess.run(argv, cwd=root, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout)
        output, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as err:
        output = err.stdout.decode(errors="replace") if isinstance(err.stdout, bytes) else (
            err.stdout or "")
        output += f"\nrun_coverage: wall-clock limit of {timeout} s reached\n"
        code = -1
    log.write_text(output)
    return code, output


# BUILDS AND RUNS
def plan_jobs(root, rows, build_dir, jobs):
    """Builds by key, and runs as (label, argv, kind, build key)."""
    builds = {}
    runs = []
    for row in rows:
        name = row[0]
        if name.startswith("unit_"):
            tb_f = Path("dv/unit") / name[len("unit_"):] / "tb.f"
            if not (root / tb_f).exists():
                sys.exit(f"run_coverage: no unit testbench {tb_f.parent}")
            folder = build_dir / name
            builds[name] = (verilator(folder, root) + ["-j", "1", "-f", str(tb_f),
                                                       "--top-module", "tb"], folder / "Vtb")
            runs.append((name, [str(folder / "Vtb")], "unit", name))
            continue
        seed = row[1] if len(row) > 1 else "1"
        params = sorted(word for word in row[2:] if "=" in word and not word.startswith("+"))
        plusargs = [word for word in row[2:] if word.startswith("+")]
        key = "top" + "".join("_" + word.replace("=", "").lower() for word in params)
        folder = build_dir / key
        builds[key] = (verilator(folder, root) + TOP_FLAGS + [
            "-j", str(jobs), *[f"-G{word}" for word in params],
            "-f", TOP_F, "-f", CHK_F, "-f", TB_F, "--top-module", "tb_top"], folder / "Vtb_top")
        runs.append((label(row), [str(folder / "Vtb_top"), f"+test={name}", f"+seed={seed}",
                                  *plusargs, f"+rundir={build_dir / 'runs' / label(row)}",
                                  "+verilator+error+limit+1000", f"+verilator+seed+{seed}"],
                     "top", key))
    return builds, runs


def build(key, builds, root, log_dir):
    start = time.time()
    log = log_dir / f"build_{key}.log"
    code, _ = run_logged(builds[key][0], root, log)
    return code == 0 and builds[key][1].exists(), time.time() - start, log


def run(job, root, data, log, timeout):
    name, argv, kind, _ = job
    start = time.time()
    data.unlink(missing_ok=True)
    code, output = run_logged(argv + [f"+verilator+coverage+file+{data}"], root, log, timeout)
    # Both kinds run in Verilator here, so an error report fails a top-level test as well.
    verdict_kind = "vunit" if kind == "unit" else "top"
    ok = run_tests.passed(run_tests.Job(name, argv, verdict_kind), code, output)
    ok = ok and "%Error" not in output
    if not ok:
        data.unlink(missing_ok=True)
    elif not data.exists():
        log.write_text(output + "\nrun_coverage: no coverage file written\n")
        ok = False
    return ok, time.time() - start, log


def build_and_run(root, builds, runs, build_dir, args, known):
    log_dir = build_dir / "logs"
    data_dir = build_dir / "data"
    for folder in (log_dir, data_dir):
        folder.mkdir(parents=True, exist_ok=True)
    for old in data_dir.glob("*.dat"):
        old.unlink()
    failed = []

    def report(state, name, elapsed, log):
        print(f"{state:5} {name:40} {elapsed:7.1f} s  {log.relative_to(root)}", flush=True)

    # The top-level builds go first, one at a time on every core.
    tops = [key for key in builds if key.startswith("top")]
    for key in tops:
        ok, elapsed, log = build(key, builds, root, log_dir)
        report("BUILT" if ok else "FAIL", key, elapsed, log)
        if not ok:
            print("run_coverage: a top-level build failed; nothing was run")
            return [f"build {key}"]

    # Then the top-level tests and the unit testbenches, each built on one core, share the cores,
    # longest first. A top-level test is taken to run about 5,000 core cycles a second, and a
    # unit testbench to take 200 s to build and run.
    def unit_job(key):
        ok, elapsed, log = build(key, builds, root, log_dir)
        results = [("build", key, ok, elapsed, log)]
        for job in runs:
            if ok and job[3] == key:
                results.append(("run", job[0]) + run(job, root, data_dir / f"{job[0]}.dat",
                                                     log_dir / f"{job[0]}.log", args.timeout))
        return results

    def top_job(job):
        return [("run", job[0]) + run(job, root, data_dir / f"{job[0]}.dat",
                                      log_dir / f"{job[0]}.log", args.timeout)]

    budgets = {name: int(value.replace("_", "")) for name, value in re.findall(
        r'"(\w+)": rsp_tb_env::budget = ([\d_]+);', (root / DISPATCH).read_text())}
    work = [(budgets.get(job[0].split("@", 1)[0], 0) / 5000, top_job, job)
            for job in runs if job[2] == "top"]
    work += [(200, unit_job, key) for key in builds if not key.startswith("top")]
    work.sort(key=lambda item: -item[0])
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(function, item) for _, function, item in work]
        for future in concurrent.futures.as_completed(futures):
            for step, name, ok, elapsed, log in future.result():
                if step == "build":
                    report("BUILT" if ok else "FAIL", name, elapsed, log)
                    if not ok:
                        failed.append(f"build {name}")
                elif ok:
                    report("PASS", name, elapsed, log)
                elif name.split("@", 1)[0] in known or name in known:
                    report("KNOWN", name, elapsed, log)
                else:
                    report("FAIL", name, elapsed, log)
                    failed.append(name)
    return failed


# DATABASE
def span_lines(span):
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        if first.isdigit() and (not last or last.isdigit()):
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_database(path, shipped, problems):
    """Line and branch points of the shipped RTL, and covergroup bins, from a coverage file.
    Points of every instance and parameter set of one source line are summed, and a source line
    counts as hit when any statement block that spans it ran."""
    lines, branches, bins = {}, {}, {}
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if number == 1 and text.startswith("# SystemC::Coverage"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            problems.append(f"{path.name}:{number}: unparsed line")
            continue
        fields = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01"))
        count = int(match.group(2))
        if fields.get("page", "").startswith("v_covergroup/"):
            bins[fields.get("h", "")] = bins.get(fields.get("h", ""), 0) + count
            continue
        name = fields.get("f", "")
        if name not in shipped:
            continue
        kind = fields.get("t", "")
        if kind not in ("line", "branch") or not fields.get("l", "").isdigit():
            problems.append(f"{path.name}:{number}: unparsed point of {name}")
            continue
        line = int(fields["l"])
        lines.setdefault(name, {})
        branches.setdefault(name, {})
        if kind == "line":
            for covered in span_lines(fields.get("S", "")) or {line}:
                lines[name][covered] = lines[name].get(covered, 0) + count
        else:
            key = (line, fields.get("n", ""), fields.get("o", ""))
            branches[name][key] = branches[name].get(key, 0) + count
    return lines, branches, bins


def read_exclusions(root, lines, branches, problems):
    excluded = {}
    path = root / EXCLUSIONS
    if not path.exists():
        problems.append(f"{EXCLUSIONS} is missing")
        return excluded
    for row in run_tests.read_list(root, EXCLUSIONS):
        match = re.fullmatch(r"(\S+):(\d+)", row[0])
        if not match or len(row) < 2:
            problems.append(f"{EXCLUSIONS}: needs FILE:LINE and a reason: {' '.join(row)}")
            continue
        name, line = match.group(1), int(match.group(2))
        if name not in lines:
            problems.append(f"{EXCLUSIONS}: {name} is not shipped RTL with coverage")
        elif line not in lines[name] and not any(key[0] == line for key in branches[name]):
            problems.append(f"{EXCLUSIONS}: {name}:{line} has no coverage point")
        else:
            excluded.setdefault(name, set()).add(line)
    return excluded


# COVER POINTS
def simulator_bins(root, logs):
    """Covergroup bins from the COVER tallies that the collectors print in the simulator,
    named by the bin values in the collectors' source."""
    table = {}
    for path in sorted((root / "dv" / "tb").glob("rsp_cov_*.sv")):
        group = point = None
        for text in path.read_text().splitlines():
            match = re.match(r"\s*covergroup\s+(\w+)", text)
            group = match.group(1) if match else group
            match = re.match(r"\s*(\w+):\s*coverpoint\b", text)
            point = match.group(1) if match else point
            match = re.match(r"\s*bins\s+(\w+)\s*=\s*\{(\d+)\};", text)
            if match and group and point:
                table[(group, int(match.group(2)))] = f"{group}.{point}.{match.group(1)}"
    bins = {name: 0 for name in table.values()}
    for log in logs:
        for match in re.finditer(r"^COVER (\w+) (\d+) (\d+)$", log.read_text(errors="replace"),
                                 re.M):
            key = (match.group(1), int(match.group(2)))
            if key in table:
                bins[table[key]] += int(match.group(3))
    return bins


def cover_point_report(root, bins, problems):
    report = ["Cover points"]
    unlisted = []
    waivers = {}
    if not (root / COVER_WAIVERS).exists():
        problems.append(f"{COVER_WAIVERS} is missing")
    for row in run_tests.read_list(root, COVER_WAIVERS):
        if len(row) < 2:
            problems.append(f"{COVER_WAIVERS}: needs a bin and a reason: {row[0]}")
        waivers[row[0]] = " ".join(row[1:])
    for group, title in COVER_POINTS.items():
        names = sorted(name for name in bins if name.split(".", 1)[0] == group)
        if not names:
            problems.append(f"covergroup {group} is not in the coverage data")
            continue
        report.append(f"  {title} ({group}): {sum(bins[name] > 0 for name in names)} of "
                      f"{len(names)} bins hit")
        for name in names:
            if bins[name] > 0:
                state = f"hit {bins[name]}" + (" (listed as not reached)" if name in waivers else "")
            elif name in waivers:
                state = f"listed: {waivers[name]}"
            else:
                state = "NOT HIT"
                unlisted.append(name)
            report.append(f"    {name.split('.', 2)[-1]:28} {state}")
    problems += [f"{COVER_WAIVERS}: {name} is no bin of the coverage data"
                 for name in waivers if name not in bins]
    return report, unlisted


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def line_branch_report(root, merged, args, every_run, data_files, problems):
    shipped = {row[0] for row in run_tests.read_list(root, TOP_F)}
    if any(name.startswith(("+", "-")) for name in shipped):
        sys.exit(f"run_coverage: {TOP_F} holds an option this script does not read")
    lines, branches, bins = read_database(merged, shipped, problems)

    # A file of only declarations, assignments and instances carries no point.
    for name in sorted(shipped - set(lines)):
        if re.search(r"\balways(_ff|_comb|_latch)?\b|\binitial\b", (root / name).read_text()):
            problems.append(f"{name}: shipped, but no coverage data")
    excluded = read_exclusions(root, lines, branches, problems)

    units = {}
    missed = []
    for name in sorted(lines):
        skip = excluded.get(name, set())
        tally = units.setdefault(Path(name).parent.name, [0, 0, 0, 0, 0])
        for line, count in sorted(lines[name].items()):
            if line in skip:
                tally[4] += 1
                continue
            tally[0] += count > 0
            tally[1] += 1
            if not count:
                missed.append(f"{name}:{line} line")
        for (line, column, arm), count in sorted(branches[name].items()):
            if line in skip:
                continue
            tally[2] += count > 0
            tally[3] += 1
            if not count:
                missed.append(f"{name}:{line} branch {arm} (column {column})")
    (merged.parent / "missed.txt").write_text("\n".join(missed) + "\n")

    report = [f"Coverage of the shipped RTL ({TOP_F}) from {args.list}, "
              f"{len(data_files)} of its {len(every_run)} runs",
              "Bound checkers and testbench code are not counted.",
              f"{'unit':12} {'lines':>16} {'%':>6} {'branches':>16} {'%':>6} {'excluded':>8}"]
    total = [0, 0, 0, 0, 0]
    for unit, tally in sorted(units.items()) + [("total", None)]:
        if tally is None:
            tally = total
        else:
            total = [a + b for a, b in zip(total, tally)]
        report.append(f"{unit:12} {tally[0]:>7} of {tally[1]:>5} {percent(tally[0], tally[1]):6.1f} "
                      f"{tally[2]:>7} of {tally[3]:>5} {percent(tally[2], tally[3]):6.1f} "
                      f"{tally[4]:>8}")
    return report, bins, percent(total[0], total[1]), percent(total[2], total[3])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int,
                        default=int(os.environ.get("NPROC") or os.cpu_count() or 2))
    parser.add_argument("--simulator", action="store_true",
                        help="cover points only, from the top-level rows run in the simulator")
    args = parser.parse_args()

    root = ROOT
    build_dir = root / os.environ.get("BUILD", "build") / "coverage"
    build_dir.mkdir(parents=True, exist_ok=True)
    if not (root / args.list).exists():
        sys.exit(f"run_coverage: {args.list} is missing")
    rows = run_tests.read_list(root, args.list)
    if not rows:
        sys.exit(f"run_coverage: {args.list} names no test; an empty run is a failure")
    known = {row[0] for row in run_tests.read_list(root, run_tests.KNOWN_LIST)}
    problems = []
    start = time.time()

    if args.simulator:
        # The rows run as a top-level list of the test runner, plusargs and all.
        if any(row[0].startswith("unit_") for row in rows):
            sys.exit(f"run_coverage: {args.list} holds unit testbenches, which print no tallies")
        proc = subprocess.run([sys.executable, "dv/run_tests.py", "--jobs", str(args.jobs),
                               "--top", "--list", args.list], cwd=root)
        if proc.returncode != 0:
            problems.append("a test failed in the simulator")
        logs = [build_dir.parent / "tests" / f"{label(row)}.log" for row in rows]
        problems += [f"{log.stem}: no log" for log in logs if not log.exists()]
        logs = [log for log in logs if log.exists()]
        report = [f"Cover points in the simulator from {args.list}, {len(logs)} of its "
                  f"{len(rows)} top-level runs"]
        cover_lines, unlisted = cover_point_report(root, simulator_bins(root, logs), problems)
        report += cover_lines
        text_name = "cover_points.txt"
        below = False
        failed = []
    else:
        builds, runs = plan_jobs(root, rows, build_dir, args.jobs)
        failed = build_and_run(root, builds, runs, build_dir, args, known)

        # MERGE
        every_run = [label(row) for row in rows]
        data_files = [build_dir / "data" / f"{name}.dat" for name in every_run]
        problems += [f"{path.stem}: no coverage data" for path in data_files if not path.exists()]
        data_files = [path for path in data_files if path.exists()]
        if not data_files:
            print("run_coverage: no coverage data")
            return 1
        merged = build_dir / "merged.dat"
        code, output = run_logged(["verilator_coverage", "--write", str(merged),
                                   *map(str, data_files)], root, build_dir / "logs" / "merge.log")
        if code != 0:
            print(output)
            print("run_coverage: verilator_coverage --write failed")
            return 1
        report, bins, line_pct, branch_pct = line_branch_report(root, merged, args, every_run,
                                                                data_files, problems)
        cover_lines, unlisted = cover_point_report(root, bins, problems)
        report += [""] + cover_lines
        text_name = "report.txt"
        below = line_pct < TARGET or branch_pct < TARGET

    # VERDICT
    report.append(f"Wall time {time.time() - start:.0f} s")
    text = "\n".join(report)
    (build_dir / text_name).write_text(text + "\n")
    print(text)
    messages = problems + [f"failed: {name}" for name in failed]
    if below:
        messages.append(f"below the {TARGET:.0f} % target")
    messages += [f"cover point not hit and not listed: {name}" for name in unlisted]
    for message in messages:
        print(f"run_coverage: {message}")
    what = "cover points" if args.simulator else "coverage"
    print(f"{what} " + ("FAILED" if messages else "PASSED"))
    return 1 if messages else 0


if __name__ == "__main__":
    sys.exit(main())
