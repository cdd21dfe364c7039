#!/usr/bin/env python3
"""Fail unless a finished layout meets the sign-off rules."""

import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
TOP_CLOCKS = (["clk"] + [f"gmii_{side}_clk_{port}" for side in ("rx", "tx") for port in range(6)]
              + ["xgmii_rx_clk", "xgmii_tx_clk"])
UNIT_CLOCKS = ("clk", "gmii_rx_clk", "gmii_tx_clk", "xgmii_rx_clk", "xgmii_tx_clk")
SECTIONS = ("slack", "cells", "wiring", "end")


def read_signoff(path, faults):
    sections = []
    slack = {}
    counts = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "section" and len(fields) == 2:
            sections.append(fields[1])
        elif fields[0] == "slack" and len(fields) == 6:
            slack[(fields[1], fields[2])] = (float(fields[3]), fields[4], fields[5])
        elif fields[0] in ("cells", "macros") and len(fields) == 3:
            counts[fields[0]] = (int(fields[1]), float(fields[2]))
        elif fields[0] in ("core", "die", "utilization", "unrouted") and len(fields) == 2:
            counts[fields[0]] = float(fields[1])
        else:
            faults.append(f"{path.name}:{number}: unparsed line: {line}")
    for section in SECTIONS:
        if section not in sections:
            faults.append(f"{path.name}: section {section} missing")
    return slack, counts


def clock_period(clock):
    if clock == "clk":
        return 2500.0
    return 6400.0 if clock.startswith("xgmii_") else 8000.0


def expected_clocks(design, netlist, faults):
    if design == "rsp_top":
        return TOP_CLOCKS
    if not netlist.exists():
        faults.append(f"{netlist.name} missing")
        return ["clk"]
    inputs = set(re.findall(r"^\s*input\s+(\w+)\s*;", netlist.read_text(), re.MULTILINE))
    return [clock for clock in UNIT_CLOCKS if clock in inputs]


def check_slack(slack, clocks, faults):
    for corner in CORNERS:
        for clock in clocks:
            period = clock_period(clock)
            if (corner, clock) not in slack:
                faults.append(f"{corner} {clock}: no slack reported")
                continue
            given, setup, hold = slack[(corner, clock)]
            if abs(given - period) > 0.5:
                faults.append(f"{corner} {clock}: period {given} ps, the specification's is {period} ps")
            for kind, value in (("setup", setup), ("hold", hold)):
                if value == "none":
                    faults.append(f"{corner} {clock}: no {kind} path timed")
                elif float(value) < 0.0:
                    faults.append(f"{corner} {clock}: {kind} slack {value} ps")


def check_drc(reports, logs, faults):
    drc = reports / "5_route_drc.rpt"
    if not drc.exists():
        faults.append(f"{drc.name} missing")
    else:
        markers = len(re.findall(r"^violation type", drc.read_text(), re.MULTILINE))
        if markers:
            faults.append(f"{drc.name}: {markers} router DRC violations")
    route_log = logs / "5_2_route.log"
    if not route_log.exists():
        faults.append(f"{route_log.name} missing")
        return None
    counts = re.findall(r"Number of violations = (\d+)", route_log.read_text())
    if not counts:
        faults.append(f"{route_log.name}: no violation count")
        return None
    if int(counts[-1]) != 0:
        faults.append(f"{route_log.name}: {counts[-1]} violations after the last router pass")
    return int(counts[-1])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=pathlib.Path, help="WORK_HOME of the flow run")
    parser.add_argument("--design", default="rsp_top")
    args = parser.parse_args()

    reports = args.work / "reports" / "asap7" / args.design / "base"
    logs = args.work / "logs" / "asap7" / args.design / "base"
    faults = []

    signoff = reports / "6_signoff.rpt"
    if not signoff.exists():
        print(f"FAIL {args.design}: {signoff.name} missing")
        return 1
    slack, counts = read_signoff(signoff, faults)
    netlist = args.work / "results" / "asap7" / args.design / "base" / "6_final.v"
    check_slack(slack, expected_clocks(args.design, netlist, faults), faults)
    violations = check_drc(reports, logs, faults)
    if counts.get("unrouted", 1) != 0:
        faults.append(f"{counts.get('unrouted', 'no')} unrouted nets")

    for (corner, clock), (period, setup, hold) in sorted(slack.items()):
        print(f"{args.design} {corner:2} {clock:14} period {period:7.0f} setup {setup:>8} hold {hold:>8}")
    for key in ("cells", "macros"):
        if key in counts:
            print(f"{args.design} {key} {counts[key][0]} area {counts[key][1]:.1f} um2")
    for key in ("core", "die", "utilization", "unrouted"):
        if key in counts:
            print(f"{args.design} {key} {counts[key]}")
    print(f"{args.design} router DRC violations {violations}")

    for fault in faults:
        print(f"FAIL {args.design}: {fault}")
    print("PASS" if not faults else "FAIL", args.design)
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
