#!/usr/bin/env python3

import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
MODELS = ROOT / "dv" / "model"
TIME_LIMIT = 300

# Each model runs as written and must pass. Each variant drops one rule of the
# design by changing a constant and must fail, which shows the check can fail.
RUNS = [
    ("dup_msg", {}, True),
    ("dup_msg", {"STRICT_ONCE": "true"}, False),
    ("dup_msg", {"UNDO_MARKS_ERR": "false"}, False),
    ("dup_pipe", {}, True),
    ("dup_pipe", {"INDEX_STALL": "false"}, False),
    ("dup_pipe", {"SCRUB_YIELDS": "false"}, False),
]


def build(name, changes, folder, threads):
    text = (MODELS / f"{name}.m").read_text()
    for constant, value in changes.items():
        text, count = re.subn(rf"^(\s*{constant}:\s*)\S+;", rf"\g<1>{value};", text,
                              flags=re.M)
        if count != 1:
            sys.exit(f"run_models: constant {constant} not found in {name}.m")
    tag = "_".join([name] + [f"{key.lower()}_{value}" for key, value in changes.items()])
    source = folder / f"{tag}.m"
    source.write_text(text)
    subprocess.run(["rumur", "--deadlock-detection", "stuck", "--threads", str(threads),
                    str(source), "-o", str(folder / f"{tag}.c")], check=True)
    subprocess.run(["cc", "-O2", "-mcx16", "-o", str(folder / tag), str(folder / f"{tag}.c"),
                    "-lpthread"], check=True)
    return tag


def main():
    if shutil.which("rumur") is None:
        sys.exit("run_models: rumur is not installed (Debian package rumur)")
    # The checker would otherwise start a thread per hardware thread of the machine.
    threads = max(1, int(os.environ.get("NPROC", "1")))
    folder = ROOT / os.environ.get("BUILD", "build") / "model"
    folder.mkdir(parents=True, exist_ok=True)
    failures = 0
    print(f"{'run':48} {'states':>12} {'seconds':>8}  result  ({threads} threads)")
    for name, changes, should_pass in RUNS:
        tag = build(name, changes, folder, threads)
        start = time.time()
        try:
            proc = subprocess.run([str(folder / tag)], stdout=subprocess.PIPE,
                                  stderr=subprocess.STDOUT, text=True, timeout=TIME_LIMIT)
            output = proc.stdout
            passed = proc.returncode == 0 and "No error found" in output
            timed_out = False
        except subprocess.TimeoutExpired:
            output = ""
            passed = False
            timed_out = True
        elapsed = time.time() - start
        (folder / f"{tag}.log").write_text(output)
        states = re.findall(r"(\d+) states, \d+ rules fired", output)
        found = re.search(r"(?:Assertion failed: .*?: |invariant \")(.+?)\"?(?: failed)?$",
                          output, re.M)
        if timed_out:
            result = f"FAIL: over {TIME_LIMIT} s"
        elif should_pass:
            result = "pass" if passed else "FAIL: " + (found.group(1) if found else "no verdict")
        else:
            # A variant must fail on a property, not on a crash of the checker.
            result = (f"fails as it should: {found.group(1)}" if found and not passed
                      else "FAIL: " + ("no error found" if passed else "no property failed"))
        if not result.startswith(("pass", "fails as it should")):
            failures += 1
        print(f"{tag:48} {states[-1] if states else '-':>12} {elapsed:8.1f}  {result}",
              flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
