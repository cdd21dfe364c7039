#!/usr/bin/env bash
# Layout of synthesis's netlist by laypnr under the stock OpenROAD flow.
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
build="${BUILD:-build}"
case "$build" in
  /*) ;;
  *) build="$root/$build" ;;
esac
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"

top="${LAYOUT_TOP:-rsp_top}"
netlist="${LAYOUT_NETLIST:-$build/synth/rsp_top_net.v}"
work="$build/pnr/$top"
target="${LAYOUT_TARGET:-finish}"

if [[ ! -f "$netlist" ]]; then
  echo "pnr: no netlist at $netlist, run make synth first" >&2
  exit 1
fi
netlist="$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")"
mkdir -p "$work"

# The layout's post-route script sources this hold repair first.
export ROUTE_REPAIR_TCL="$root/tools/layout_hold_eco.tcl"

make -C "$FLOW_HOME" \
  DESIGN_CONFIG="$root/syn/layout.mk" \
  DESIGN_NAME="$top" \
  WORK_HOME="$work" \
  SYNTH_NETLIST_FILES="$netlist" \
  OPENROAD_EXE="$(command -v laypnr)" \
  NUM_CORES="${NUM_CORES:-4}" \
  "$target" 2>&1 | tee "$work/flow.log"
