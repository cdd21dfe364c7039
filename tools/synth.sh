#!/usr/bin/env bash
# Synthesis of rsp_top, or of one unit given with its parameters, at the slow corner of ASAP7 with the RAM macros.
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
build="${BUILD:-build}"
case "$build" in
  /*) ;;
  *) build="$root/$build" ;;
esac
top="${1:-rsp_top}"
shift || true
out="$build/synth"
if [[ "$top" != rsp_top ]]; then
  out="$build/synth/$top"
fi
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
mkdir -p "$out"

cd "$root"
gatesyn tools/synth.tcl "$out" "$top" "$@" 2>&1 | tee "$out/synth.log"
python3 tools/synth_paths.py "$out/violators.txt" > "$out/violator_groups.txt"
grep -E "FLOW-04[0-9]|SDC-0|ERROR" "$out/synth.log" || true
