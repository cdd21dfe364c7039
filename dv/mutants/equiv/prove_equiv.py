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
        "rtl/common/rsp_ram_1r1w.sv",
        "rtl/bufmgr/rsp_bufmgr_fifo.sv",
        "rtl/bufmgr/rsp_bufmgr_frame_fifo.sv",
        "rtl/bufmgr/rsp_bufmgr_rd.sv",
        "dv/mutants/equiv/eq_bufmgr_rd.sv",
    ]),
    "56": ("rsp_classifier_ptp", [
        "rtl/common/rsp_pkg.sv",
        "rtl/classifier/rsp_classifier_ptp.sv",
    ]),
    "42": ("eq_tagger", [
        "rtl/common/rsp_pkg.sv",
        "rtl/common/rsp_stream_if.sv",
        "rtl/common/rsp_sync_fifo.sv",
        "rtl/tagger/rsp_tagger.sv",
        "dv/mutants/equiv/eq_tagger.sv",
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
    # The VLAN LSDU size differs after a frame whose tag or trailer is removed. The
    # frame plan, the tag bounds and the output word count stay inside the partition
    # of the output lanes, so that the proof sees that no tag or trailer byte is sent
    # while the size differs.
    "42": [f"u_tagger.{name}" for name in (
        "plan_lsdu_vlan", "lsdu_vlan", "lsdu", "tag_byte", "trailer_byte",
        "out_pick", "pad_pick", "plan_pad_end", "plan_out_len", "insert_tag",
        "head_at_tag", "head_end", "pad_end", "out_len", "head_pos_plain",
        "head_pos_vlan", "tag_end_plain", "tag_end_vlan", "head_pos", "tag_end",
        "out_idx")],
}

SAT = "[strategy sat]\nuse sat\ndepth 2\n\n"
SBY = "[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n"
PDR = "[partition *]\nmerge *\n\n[strategy pdr]\nuse sby\nengine abc pdr\n"

# Rows whose partitions are merged net by net, so that the bits of one vector are
# proved together. The proxy table has 3,186 partitions of one bit otherwise, and
# the counter block 1,160. Each matched net is merged with itself (\0 is the whole
# name that * matched), so no first run is needed to list the nets.
BY_NET = {"42", "44", "58"}
BY_NET_MERGE = "\n[partition *]\nmerge * \\0\n"

# Rows whose flops all start at zero in both designs. The tagger's frame plan has no
# reset, and the same start state keeps the unmatched plan registers alike until
# the first frame loads them.
ZERO_START = {"42"}

# The classifier parser has no state, so one merged partition is proved at once.
# The sequential units keep the partitions cut at their matched registers. Each
# partition first tries induction in one Yosys process (sat), which proves nearly
# all of them in a fraction of the time that an sby run takes, and falls back to
# sby. The reader is proved from reset in one merged partition, where PDR finds the
# invariant over its registers that induction at a fixed depth lacks. The tagger's
# output lanes need PDR as well, without X modelling since its flops start at zero.
STRATEGY = {
    "42": SAT + "[strategy pdr]\nuse sby\nxprop off\nengine abc pdr\n",
    "44": SAT + SBY,
    "50": PDR,
    "56": "[partition *]\nmerge *\n\n[strategy sat]\nuse sat\ndepth 2\n",
    "58": SAT + SBY,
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


def design_script(top, files, zero_start):
    names = " ".join(str(f) for f in files)
    script = f"read_slang --top {top} {names}\nprep -top {top}\nmemory_map\nopt -fast\nopt_clean\n"
    return script + ("setundef -zero -init\n" if zero_start else "")


def match_section(row_id):
    nets = UNMATCHED.get(row_id, [])
    if not nets:
        return ""
    lines = [f"{side}-nomatch {net}" for net in nets for side in ("gold", "gate")]
    return "[match *]\n" + "\n".join(lines) + "\n\n"


def run_eqy(config, run, jobs):
    command = ["eqy", "-f", "-j", str(jobs), "-d", str(run), str(config)]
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
    zero_start = args.row in ZERO_START
    text = ("[gold]\n" + design_script(top, gold_files, zero_start) + "\n"
            "[gate]\n" + design_script(top, gate_files, zero_start) + "\n"
            + match_section(args.row) + STRATEGY[args.row]
            + (BY_NET_MERGE if args.row in BY_NET else ""))
    config.write_text(text)

    proc = run_eqy(config, run, args.jobs)
    output = proc.stdout + proc.stderr
    (folder / "eqy.log").write_text(output)
    if proc.returncode != 0 or "Successfully proved designs equivalent" not in output:
        tail = "\n".join(output.splitlines()[-20:])
        print(f"{tail}\nrow {args.row}: not proved equivalent (eqy exit code {proc.returncode})")
        return 1
    print(f"row {args.row}: {row['unit']} {row['file']}:{row['line']} proved equivalent")
    return 0


if __name__ == "__main__":
    sys.exit(main())
