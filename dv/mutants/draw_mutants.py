#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and add them to the mutant table.

Lines are drawn once per unit from its RTL (checkers excluded), half from
control lines and half from data lines, and each line gets the first
operator of a fixed list, rotated by its row number, that changes it.
Rows already in the table are kept; later draws only add rows.
"""

import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SEED = "raspite-hsr-mutants-1"
HEADER = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

# Share of the faults per unit, and the test that should catch them. The first thirty
# rows cover the units of the first draw, and units added later get rows of their own.
SHARES = {
    "mac": (3, "unit_mac"),
    "timebase": (2, "ts_accuracy"),
    "classifier": (3, "host_ring_host"),
    "tagger": (2, "unit_tagger"),
    "tc": (2, "tc_sync_check"),
    "bufmgr": (4, "unit_bufq"),
    "queue": (3, "unit_bufq"),
    "dupdisc": (4, "unit_dupdisc"),
    "fwd": (4, "host_ring_host"),
    "csr": (2, "unit_csr"),
    "host": (1, "unit_host"),
    "servo": (2, "unit_servo"),
    "bmc": (2, "unit_bmc"),
    "ptpgen": (1, "unit_ptpgen"),
    "stepconv": (2, "unit_stepconv"),
    "pdelay": (2, "unit_pdelay"),
    "supgen": (1, "unit_supgen"),
}

# Parts of a unit that its first draw left without a row, drawn from their own files.
PARTS = {
    "proxy": (2, "unit_proxy", ["rtl/fwd/rsp_fwd_proxy.sv", "rtl/csr/rsp_csr_proxy.sv"]),
    "commit": (2, "unit_csr", ["rtl/csr/rsp_csr_commit.sv"]),
    "host_tx": (2, "unit_host", ["rtl/host/rsp_host_tx.sv"]),
    "bufmgr_rd": (2, "unit_bufq", ["rtl/bufmgr/rsp_bufmgr_rd.sv"]),
    "mac_tx": (1, "unit_mac", ["rtl/mac/rsp_mac_tx.sv"]),
    "fwd_rules": (1, "unit_fwd", ["rtl/fwd/rsp_fwd_rules.sv"]),
    "fwd_park": (1, "unit_fwd_park", ["rtl/fwd/rsp_fwd_park.sv"]),
    "fwd_enq": (1, "unit_fwd", ["rtl/fwd/rsp_fwd_enq.sv"]),
    "queue_credit": (1, "unit_credit", ["rtl/queue/rsp_queue_credit.sv"]),
    "classifier_ptp": (1, "unit_classifier", ["rtl/classifier/rsp_classifier_ptp.sv"]),
    "pdelay_calc": (1, "unit_pdelay", ["rtl/pdelay/rsp_pdelay_calc.sv"]),
    "csr_counters": (1, "unit_csr", ["rtl/csr/rsp_csr_counters.sv"]),
    "servo_sample": (1, "unit_servo", ["rtl/servo/rsp_servo_sample.sv"]),
    "timebase_pulse": (1, "time_set_slew", ["rtl/timebase/rsp_timebase_pulse.sv"]),
    "common": (2, "host_ring_host", [
        "rtl/common/rsp_sync_fifo.sv", "rtl/common/rsp_async_fifo.sv",
        "rtl/common/rsp_event_counter.sv", "rtl/common/rsp_sync_toggle.sv",
        "rtl/common/rsp_sync_level.sv", "rtl/common/rsp_ram_1r1w.sv", "rtl/common/rsp_ram_sp.sv"]),
    "top": (1, "host_ring_host", ["rtl/top/rsp_top.sv", "rtl/top/rsp_ptp_fork.sv"]),
    "xmac": (6, "unit_xmac", [
        "rtl/xmac/rsp_xmac.sv", "rtl/xmac/rsp_xmac_rx.sv", "rtl/xmac/rsp_xmac_tx.sv",
        "rtl/xmac/rsp_xmac_crc.sv", "rtl/xmac/rsp_xmac_fault.sv"]),
    "xg_csr": (1, "unit_csr", ["rtl/csr/rsp_csr_xg.sv"]),
    "attach_mux": (1, "xg_attach", ["rtl/top/rsp_attach_mux.sv"]),
}

# Parts drawn only from the lines that changed since a release, with an optional word that
# every drawn line must hold: (share, test, files, release, word).
CHANGED = {
    "bufmgr_rows": (4, "unit_bufq", [
        "rtl/bufmgr/rsp_bufmgr.sv", "rtl/bufmgr/rsp_bufmgr_arb.sv", "rtl/bufmgr/rsp_bufmgr_ram.sv",
        "rtl/bufmgr/rsp_bufmgr_rd.sv", "rtl/bufmgr/rsp_bufmgr_wr.sv"], "v1.0", None),
    "quota": (2, "unit_bufq", [
        "rtl/bufmgr/rsp_bufmgr.sv", "rtl/bufmgr/rsp_bufmgr_acct.sv", "rtl/bufmgr/rsp_bufmgr_wr.sv"],
        "v1.0", "quota"),
    "quota_csr": (1, "unit_csr", ["rtl/csr/rsp_csr_apb.sv"], "v1.0", "quota"),
}

OPERATORS = [
    ("eq-to-ne", r" == ", " != "),
    ("ne-to-eq", r" != ", " == "),
    ("and-to-or", r" && ", " || "),
    ("or-to-and", r" \|\| ", " && "),
    ("lt-to-le", r" < ", " <= "),
    ("gt-to-ge", r" > ", " >= "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r" \+ ", " - "),
    ("minus-to-plus", r" - ", " + "),
    ("bitand-to-bitor", r" & ", " | "),
    ("bitor-to-bitand", r" \| ", " & "),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~", ""),
    ("negate-if", r"if \((.*)\) begin", r"if (!(\1)) begin"),
]

CONTROL = re.compile(
    r"\b(if|case|state|valid|ready|done|busy|enable|stall|grant|full|empty|"
    r"pending|sof|eof|flush|reset|rst_n|init|commit|credit|start|last)\b")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|localparam|parameter|typedef|"
                  r"input|output|logic\s|`|bind|assert|assume|cover|property)")


def random_source(path):
    stream = b""
    counter = 0
    while len(stream) < 1 << 16:
        stream += hashlib.sha256(f"{SEED}:{counter}".encode()).digest()
        counter += 1
    path.write_bytes(stream)


def changed_lines(rel, release):
    """Line numbers of rel that differ from the release, by git's diff hunks."""
    diff = subprocess.run(["git", "diff", "-U0", release, "--", rel], cwd=ROOT, text=True,
                          capture_output=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(start, start + count))
    return numbers


def candidates(unit, files=None, release=None, word=None):
    lines = []
    sources = [ROOT / name for name in files] if files else sorted(
        (ROOT / "rtl" / unit).glob("*.sv"))
    for source in sources:
        if source.name.endswith("_chk.sv"):
            continue
        rel = source.relative_to(ROOT)
        keep = changed_lines(str(rel), release) if release else None
        for number, text in enumerate(source.read_text().splitlines(), 1):
            if SKIP.match(text) or not text.strip():
                continue
            if keep is not None and number not in keep:
                continue
            if word and word not in text:
                continue
            if any(re.search(pattern, text) for _, pattern, _ in OPERATORS):
                kind = "control" if CONTROL.search(text) else "data"
                lines.append((str(rel), number, kind, text))
    return lines


def shuf(items, count, source):
    if not items or count <= 0:
        return []
    keys = "\n".join(str(index) for index in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input=keys, text=True, capture_output=True, check=True)
    return [items[int(key)] for key in out.stdout.split()]


def mutate(text, row_id):
    for shift in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(row_id + shift) % len(OPERATORS)]
        new, count = re.subn(pattern, replacement, text, count=1)
        if count and new != text:
            return name, new
    return None, None


def main():
    existing = []
    if TABLE.exists():
        existing = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line]
    drawn_units = {row[1] for row in existing}
    next_id = 1 + max((int(row[0]) for row in existing), default=0)

    source = ROOT / "build" / "mutants" / "random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    random_source(source)

    rows = list(existing)
    draws = [(unit, share, test, None, None, None) for unit, (share, test) in SHARES.items()]
    draws += [(unit, share, test, files, None, None)
              for unit, (share, test, files) in PARTS.items()]
    draws += [(unit, *spec) for unit, spec in CHANGED.items()]
    for unit, share, test, files, release, word in draws:
        if unit in drawn_units:
            continue
        pool = candidates(unit, files, release, word)
        if not pool:
            print(f"draw_mutants: no RTL for {unit} yet, not drawn")
            continue
        control = [line for line in pool if line[2] == "control"]
        data = [line for line in pool if line[2] == "data"]
        # An odd share takes its extra control line on every other row, to keep the halves even
        want_control = (share + next_id % 2) // 2
        picked = shuf(control, want_control, source)
        picked += shuf(data, share - len(picked), source)
        if len(picked) < share:
            rest = [line for line in pool if line not in picked]
            picked += shuf(rest, share - len(picked), source)
        for rel, number, kind, text in picked:
            operator, new = mutate(text, next_id)
            rows.append([str(next_id), unit, rel, str(number), kind, operator,
                         text.strip(), new.strip(), test])
            next_id += 1

    with TABLE.open("w") as table:
        table.write("\t".join(HEADER) + "\n")
        for row in rows:
            table.write("\t".join(row) + "\n")
    print(f"draw_mutants: {len(rows)} rows in {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    sys.exit(main())
