#!/usr/bin/env bash
# Synthesis and slow-corner timing of one top

set -euo pipefail

top=${1:?usage: synth.sh TOP [BUILD]}
build=${2:-build_syn}
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build/$top"
work=$(cd "$build/$top" && pwd)
out=$work/synth
export TMPDIR=/tmp

# Check the tools
for tool in yosys sta openroad python3; do
  command -v "$tool" > /dev/null || { echo "synth: $tool not found"; exit 1; }
done
[ -f "${FLOW_HOME:-}/Makefile" ] || { echo "synth: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$top"
  WORK_HOME="$work" FLOW_VARIANT=synth NUM_CORES=2)
results=$work/results/asap7/$top/synth

# Synthesize from scratch
echo "synth: $top, yosys through the flow, log in $out/flow.log"
mkdir -p "$out"
"${flow[@]}" clean_synth > "$out/flow.log" 2>&1
if ! "${flow[@]}" synth >> "$out/flow.log" 2>&1; then
  tail -30 "$out/flow.log"
  echo "synth: $top FAILED in the flow"
  exit 1
fi

# Time the netlist at the slow corner
libs=$("${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
[ -n "$libs" ] || { echo "synth: no slow-corner libraries from the flow"; exit 1; }
echo "synth: $top, OpenSTA at the slow corner, log in $out/sta.log"
rm -f "$out/summary.txt" "$out/timing.rpt"
if ! QPH_LIBS="$libs" QPH_TOP="$top" QPH_NETLIST="$results/1_2_yosys.v" QPH_SDC="$root/syn/constraints.sdc" \
  QPH_PATHS="$root/syn/paths.txt" QPH_OUT="$out" \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$out/sta.log" 2>&1; then
  tail -30 "$out/sta.log"
  echo "synth: $top FAILED in OpenSTA"
  exit 1
fi
if grep -q '^Error' "$out/sta.log"; then
  grep '^Error' "$out/sta.log"
  echo "synth: $top FAILED in OpenSTA"
  exit 1
fi

echo "synth: path reports in $out/timing.rpt"
python3 "$root/syn/summary.py" synth "$out/summary.txt"
