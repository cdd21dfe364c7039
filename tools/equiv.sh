#!/usr/bin/env bash
# Equivalence of a netlist of rsp_top, or of one unit, with its RTL, guided by the stages of synthesis.
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
build="${BUILD:-build}"
case "$build" in
  /*) ;;
  *) build="$root/$build" ;;
esac
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"

top="${3:-rsp_top}"
netlist="${1:-$build/pnr/$top/results/asap7/$top/base/6_final.v}"
name="${2:-routed}"
shift $(( $# < 3 ? $# : 3 ))
stages="$build/synth/stages"
work="$build/equiv/$name"
if [[ "$top" != rsp_top ]]; then
  stages="$build/synth/$top/stages"
  work="$build/equiv/$top/$name"
fi
inputs="$work/in"
lib_dir="$FLOW_HOME/platforms/asap7/lib/NLDM"

for path in "$netlist" "$stages"; do
  if [[ ! -e "$path" ]]; then
    echo "equiv: $path missing" >&2
    exit 1
  fi
done
rm -rf "$work"
mkdir -p "$inputs/libs"

# LIBRARIES
# The checker reads no packed Liberty, so the slow corner is unpacked beside the job.
libs=()
for group in AO INVBUF OA SIMPLE SEQ; do
  source_lib="$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | sort | head -n 1)"
  target="$inputs/libs/$(basename "${source_lib%.gz}")"
  if [[ "$source_lib" == *.gz ]]; then
    gzip -dc "$source_lib" > "$target"
  else
    cp "$source_lib" "$target"
  fi
  libs+=("$target")
done
for macro in fakeram7_2048x39 fakeram_256x64 fakeregfile_128x64; do
  cp "$lib_dir/$macro.lib" "$inputs/libs/"
  libs+=("$inputs/libs/$macro.lib")
done

# REFERENCE
mapfile -t sources < <(cd "$root" && grep -hv -e '^\s*$' -e '^\s*#' -e '^\s*//' rtl/rsp_top.f rtl/rsp_macros.f)
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
parameter_args=()
for parameter in "$@"; do
  parameter_args+=(-G "$parameter")
done
(cd "$root" && gatesyn ref --top "$top" -D RSP_MACROS "${parameter_args[@]}" "${lib_args[@]}" \
  --findings "$inputs/findings.txt" -o "$inputs/ref.v" "${sources[@]}") 2>&1 | tee "$work/ref.log"

cp "$netlist" "$inputs/net.v"
cp -r "$stages" "$inputs/stages"

# JOB
# Where the reference holds an unknown that the RTL leaves open, the netlist may take any value there.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$inputs/findings.txt"; then
  golden_x=dont_care
fi
lib_list="$(printf "'in/libs/%s', " $(cd "$inputs/libs" && ls))"
clock_list="'clk'"
if [[ "$top" == rsp_top ]]; then
  for port in 0 1 2 3 4 5; do
    clock_list+=", 'gmii_rx_clk[$port]', 'gmii_tx_clk[$port]'"
  done
  clock_list+=", 'xgmii_rx_clk', 'xgmii_tx_clk'"
else
  for clock in gmii_rx_clk gmii_tx_clk xgmii_rx_clk xgmii_tx_clk; do
    if grep -Eq "^\s*input ${clock};" "$inputs/net.v"; then
      clock_list+=", '${clock}'"
    fi
  done
fi

# Synthesis sets registers that no reset sets to constants, so a design of one clock
# is compared after the reset of the specification. With several clocks the reset
# cycles cannot be counted on one clock, so the check runs in mode replace: after four
# rounds of every clock, each power-up of the netlist must act as some power-up of the
# RTL. The rounds themselves are not compared, and the pulse guard is off.
mode_lines="mode: reset
reset: {rst_n: 0}
reset_cycles: 4"
if [[ "$clock_list" == *,* ]]; then
  mode_lines="mode: replace
settle_on: each_clock
settle_ticks: 4
control_rule: off"
fi
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
$mode_lines
golden_x: $golden_x
coarse_cells: true
clock: [$clock_list]
hints: ['in/stages']
threads: ${NPROC:-2}
budget_wall_s: ${EQUIV_BUDGET:-3600}
budget_rss_gb: ${EQUIV_MEMORY_GB:-8}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$work"
eqcheck --config job.yaml
