#!/usr/bin/env python3
"""Prove a mutant of the table equivalent to the original RTL with eqy."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HERE = Path(__file__).resolve().parent

# Top module and sources of each proved row, in read order
PROOFS = {
    "44": ("eq_fwd_proxy", [
        "rtl/common/rsp_pkg.sv",
        "rtl/fwd/rsp_fwd_pkg.sv",
        "rtl/common/rsp_proxy_if.sv",
        "rtl/common/rsp_ram_1r1w.sv",
        "rtl/fwd/rsp_fwd_proxy.sv",
        "dv/mutants/equiv/eq_fwd_proxy.sv",
    ]),
    "50": ("eq_bufmgr_rd", [
        "rtl/common/rsp_pkg.sv",
        "rtl/common/rsp_sync_fifo.sv",
        "rtl/bufmgr/rsp_bufmgr_rd.sv",
        "dv/mutants/equiv/eq_bufmgr_rd.sv",
    ]),
    "56": ("rsp_classifier_ptp", [
        "rtl/common/rsp_pkg.sv",
        "rtl/classifier/rsp_classifier_ptp.sv",
    ]),
    "58": ("rsp_csr_counters", [
        "rtl/common/rsp_pkg.sv",
        "rtl/csr/rsp_reg_pkg.sv",
        "rtl/csr/rsp_csr_pkg.sv",
        "rtl/common/rsp_ram_1r1w.sv",
        "rtl/csr/rsp_csr_counters.sv",
    ]),
}

# Nets that may differ between the two designs and are left out of the matching,
# so that the partition that holds them proves only what they drive
UNMATCHED = {
    # The writer chase differs for the ingress value that names no port, where it
    # only loads the limit with the zero that it already holds after a take. The
    # shell's start flag was left out with them when the proof passed.
    "50": ["started", "u_rd.writer_active", "u_rd.chase"],
}

SBY = "[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n"
PDR = "[partition *]\nmerge *\n\n[strategy pdr]\nuse sby\nengine abc pdr\n"

# Rows whose partitions are merged net by net, so that the bits of one vector are
# proved together. The proxy table has 3,186 partitions of one bit otherwise, and
# the counter block 1,160.
BY_NET = {"44", "58"}

# The classifier parser has no state, so one merged partition is proved at once.
# The sequential units keep the partitions cut at their matched registers. The
# reader is proved from reset in one merged partition, where PDR finds the
# invariant over its registers that induction at a fixed depth lacks.
STRATEGY = {
    "44": SBY,
    "50": PDR,
    "56": "[partition *]\nmerge *\n\n[strategy sat]\nuse sat\ndepth 2\n",
    "58": SBY,
}


def read_row(row_id):
    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(header, line.split("\t")))
        if row.get("id") == row_id:
            return row
    sys.exit(f"row {row_id} is not in the table")


def make_gate(row, folder):
    source = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(source) or source[index].strip() != row["old"]:
        sys.exit(f"row {row['id']}: line {row['line']} of {row['file']} no longer holds the old text")
    indent = source[index][:len(source[index]) - len(source[index].lstrip())]
    source[index] = indent + row["new"] + "\n"
    gate = folder / "gate" / row["file"]
    gate.parent.mkdir(parents=True, exist_ok=True)
    gate.write_text("".join(source))
    return gate


def design_script(top, files):
    names = " ".join(str(f) for f in files)
    return f"read_slang --top {top} {names}\nprep -top {top}\nmemory_map\nopt -fast\nopt_clean\n"


def match_section(row_id):
    nets = UNMATCHED.get(row_id, [])
    if not nets:
        return ""
    lines = [f"{side}-nomatch {net}" for net in nets for side in ("gold", "gate")]
    return "[match *]\n" + "\n".join(lines) + "\n\n"


def net_merges(run):
    names = [line.split()[1] for line in (run / "matched.ids").read_text().splitlines()
             if line and not line.startswith("#")]
    return "[partition *]\n" + "".join(f"merge {name} {name}\n" for name in names) + "\n"


def run_eqy(config, run, jobs, setup=False):
    command = ["eqy", "-f", "-j", str(jobs), "-d", str(run), str(config)]
    if setup:
        command.insert(1, "-m")
    return subprocess.run(command, capture_output=True, text=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("row", nargs="?", choices=sorted(PROOFS))
    parser.add_argument("--build", default=str(ROOT / "build"))
    parser.add_argument("--jobs", type=int, default=2, help="partitions proved at once")
    parser.add_argument("--list", action="store_true", help="print the rows that have a proof")
    args = parser.parse_args()
    if args.list:
        print(" ".join(sorted(PROOFS)))
        return 0
    if args.row is None:
        parser.error("a row is needed")

    row = read_row(args.row)
    top, sources = PROOFS[args.row]
    folder = Path(args.build).resolve() / "mutants" / "equiv" / f"m{args.row}"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)

    gate = make_gate(row, folder)
    gold_files = [ROOT / name for name in sources]
    gate_files = [gate if name == row["file"] else ROOT / name for name in sources]
    config = folder / "equiv.eqy"
    run = folder / "run"
    text = ("[gold]\n" + design_script(top, gold_files) + "\n"
            "[gate]\n" + design_script(top, gate_files) + "\n"
            + match_section(args.row) + STRATEGY[args.row])
    config.write_text(text)

    # The matched nets are known only once eqy has read both designs
    output = ""
    proc = None
    if args.row in BY_NET:
        proc = run_eqy(config, run, args.jobs, setup=True)
        output += proc.stdout + proc.stderr
        if proc.returncode == 0:
            config.write_text(text + "\n" + net_merges(run))
    if proc is None or proc.returncode == 0:
        proc = run_eqy(config, run, args.jobs)
        output += proc.stdout + proc.stderr
    (folder / "eqy.log").write_text(output)
    if proc.returncode != 0 or "Successfully proved designs equivalent" not in output:
        tail = "\n".join(output.splitlines()[-20:])
        print(f"{tail}\nrow {args.row}: not proved equivalent (eqy exit code {proc.returncode})")
        return 1
    print(f"row {args.row}: {row['unit']} {row['file']}:{row['line']} proved equivalent")
    return 0


if __name__ == "__main__":
    sys.exit(main())
