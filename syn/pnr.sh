#!/usr/bin/env bash
# Layout of one top through the OpenROAD flow

set -euo pipefail

top=${1:?usage: pnr.sh TOP [BUILD] [TOP_PARAMS]}
build=${2:-build_syn}
params=${3:-}
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build/$top"
work=$(cd "$build/$top" && pwd)
export TMPDIR=/tmp

# Check the tools
for tool in yosys openroad python3; do
  command -v "$tool" > /dev/null || { echo "pnr: $tool not found"; exit 1; }
done
[ -f "${FLOW_HOME:-}/Makefile" ] || { echo "pnr: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }

# Keep a reduced-size run apart from the full-size one
variant=pnr
if [ -n "$params" ]; then
  variant=pnr_$(echo "$params" | tr -cs 'A-Za-z0-9' '_' | sed 's/_$//')
fi
out=$work/$variant
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$top"
  WORK_HOME="$work" FLOW_VARIANT="$variant" NUM_CORES=2)
[ -z "$params" ] || flow+=(VERILOG_TOP_PARAMS="$params")
mkdir -p "$out"

# Start from scratch, because the flow reuses any result it finds
echo "pnr: $top${params:+ ($params)}, OpenROAD flow, log in $out/flow.log"
"${flow[@]}" clean_all > "$out/flow.log" 2>&1

# Run the flow to the final layout
if ! "${flow[@]}" finish >> "$out/flow.log" 2>&1; then
  tail -30 "$out/flow.log"
  echo "pnr: $top FAILED in the flow"
  exit 1
fi

# Check routing and timing at both corners
echo "pnr: $top, routed timing at WC and BC, log in $out/check.log"
rm -f "$out/summary.txt" "$out/timing.rpt"
if ! QPH_SYN="$root/syn" QPH_OUT="$out" "${flow[@]}" RUN_SCRIPT="$root/syn/pnr_check.tcl" \
  RUN_LOG_NAME_STEM=qph_check run > "$out/check.log" 2>&1; then
  tail -30 "$out/check.log"
  echo "pnr: $top FAILED in the check"
  exit 1
fi

echo "pnr: path reports in $out/timing.rpt"
python3 "$root/syn/summary.py" pnr "$out/summary.txt"
