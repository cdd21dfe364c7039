#!/usr/bin/env python3
"""Write the table of expected test durations from the output of make test, and plan a run."""

import argparse
import heapq
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = "dv/tests/test_durations.txt"
RESULT = re.compile(r"^(?:PASS|FAIL|KNOWN)\s+(\S+)\s+([0-9.]+) s\b(?:\s+([0-9.]+) cpu-s\b)?")


def read_log(path, cpu):
    seconds = {}
    for line in Path(path).read_text(errors="replace").splitlines():
        match = RESULT.match(line)
        if match and (match.group(3) or not cpu):
            seconds[match.group(1)] = float(match.group(3 if cpu else 2))
    return seconds


def read_table(path):
    seconds = {}
    for line in Path(path).read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) == 2:
            seconds[words[0]] = float(words[1])
        elif words:
            sys.exit(f"make_durations: {path}: cannot read '{line}'")
    return seconds


def write_table(path, seconds, sources, note, updated):
    lines = [
        "# Expected wall time of each test in seconds, written by dv/tests/make_durations.py",
        f"# from the output of make test: {note}.",
        f"# Built from {sources} run log(s), taking the longest time seen for each test"
        + (f", and the table before for the other {updated} jobs." if updated else "."),
        "# The test runner starts the longest tests first, and any test missing here first of all.",
    ]
    for name in sorted(seconds, key=lambda key: (-seconds[key], key)):
        lines.append(f"{name} {seconds[name]:.0f}")
    Path(path).write_text("\n".join(lines) + "\n")


def plan(listed, seconds, slots, workers):
    """The runner's schedule on a number of job slots: in the order of the table, longest
    first, with a job missing from it first of all, each job started in turn once it has its
    slots. A step's time can differ from the table's, so both are given."""
    order = sorted(seconds, key=lambda key: (key in listed, -listed.get(key, 0.0)))
    running = []
    free = workers
    now = 0.0
    starts = []
    for name in order:
        need = min(slots.get(name, 1), workers)
        while free < need:
            end, count = heapq.heappop(running)
            now = max(now, end)
            free += count
        starts.append((now, name))
        heapq.heappush(running, (now + seconds[name], need))
        free -= need
    end = max(finish for finish, _ in running)
    busy = sum(seconds[name] * min(slots.get(name, 1), workers) for name in seconds)
    return end, workers * end - busy, starts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("logs", nargs="*", help="output of make test or make ci")
    parser.add_argument("--note", help="how the logged run was made, for the table's header")
    parser.add_argument("--out", default=str(ROOT / TABLE))
    parser.add_argument("--update", action="store_true",
                        help="keep the figures of the table for the jobs that the logs do not time")
    parser.add_argument("--cpu", action="store_true",
                        help="take each job's processor time rather than its wall time, for a "
                        "run on a machine loaded past its cores")
    parser.add_argument("--plan", type=int, metavar="SLOTS",
                        help="print the runner's schedule of the table on SLOTS job slots")
    parser.add_argument("--only", nargs="+", metavar="NAME",
                        help="take these tests only from the logs, or plan these only")
    parser.add_argument("--step", nargs=3, action="append", default=[],
                        metavar=("NAME", "SLOTS", "SECONDS"),
                        help="with --plan, a step of the runner, its slots and its expected "
                        "time; a step missing from the table starts first, as in the runner")
    args = parser.parse_args()

    if args.logs:
        if not args.note:
            sys.exit("make_durations: give --note, saying how the logged run was made")
        seconds = {}
        for log in args.logs:
            found = read_log(log, args.cpu)
            if not found:
                sys.exit(f"make_durations: {log}: no test results")
            for name, value in found.items():
                if args.only and name.split("@", 1)[0] not in args.only:
                    continue
                seconds[name] = max(value, seconds.get(name, 0.0))
        kept = {}
        if args.update:
            kept = {name: value for name, value in read_table(args.out).items()
                    if name not in seconds}
        write_table(args.out, {**kept, **seconds}, len(args.logs), args.note, len(kept))
        print(f"make_durations: {len(seconds)} jobs from the logs and {len(kept)} kept, "
              f"written to {args.out}")

    if args.plan:
        listed = read_table(args.out)
        if args.only:
            listed = {name: value for name, value in listed.items()
                      if name in args.only or name.split("@", 1)[0] in args.only}
        seconds = dict(listed)
        slots = {}
        for name, count, value in args.step:
            slots[name] = int(count)
            seconds[name] = float(value)
        end, idle, starts = plan(listed, seconds, slots, args.plan)
        print(f"{len(seconds)} jobs, {end:.0f} s on {args.plan} slots, "
              f"{idle:.0f} slot-seconds idle")
        for start, name in [item for item in starts if item[1] in slots] + starts[-3:]:
            print(f"  {name} starts at {start:.0f} s, {seconds[name]:.0f} s long")
    elif not args.logs:
        parser.error("give a run log, --plan or both")
    return 0


if __name__ == "__main__":
    sys.exit(main())
