#!/usr/bin/env bash
# Gate-level checks of the synthesized tops

set -euo pipefail

build=${1:-build_syn}
tops=("${@:2}")
[ ${#tops[@]} -gt 0 ] || tops=(qph_gmii_top qph_axis_top)
root=$(cd "$(dirname "$0")/.." && pwd)

# Check each top in a run of its own, so that a failure of one leaves the
# others checked
if [ ${#tops[@]} -gt 1 ]; then
  failed=()
  for top in "${tops[@]}"; do
    "$0" "$build" "$top" || failed+=("$top")
  done
  if [ ${#failed[@]} -gt 0 ]; then
    echo "gates: FAILED ${failed[*]}"
    exit 1
  fi
  echo "gates: PASS ${tops[*]}"
  exit 0
fi

# Pick the reset testbench and the top-level testbench of the top
top=${tops[0]}
case $top in
  qph_gmii_top)
    bench=tb_gate_reset_gmii
    tb=top
    ;;
  qph_axis_top)
    bench=tb_gate_reset_axis
    tb=top_axis
    ;;
  *)
    echo "gates: no gate-level testbench for $top"
    exit 1
    ;;
esac
mkdir -p "$build/$top/gates"
work=$(cd "$build/$top" && pwd)
out=$work/gates
export TMPDIR=/tmp

# Take the Verilator flags of the Makefile, which passes them in QPH_VFLAGS
[ -n "${QPH_VFLAGS:-}" ] || { echo "gates: QPH_VFLAGS not set, run make gates"; exit 1; }
eval "vflags=($QPH_VFLAGS)"

fail() {
  echo "gates: $top FAILED $*"
  exit 1
}

# Run one step under a cap on the address space of each of its processes, so
# that a step short of memory fails on its own instead of starving the machine.
# The command goes to the head of the step's log.
mem_kb=${QPH_GATE_MEM_KB:-6300000}
exec 3>&1
run() {
  local status=0 start=$SECONDS
  (
    ulimit -v "$mem_kb"
    echo "+ $*"
    exec /usr/bin/time -f '%M' -o "$out/step.time" nice -n 10 "$@"
  ) || status=$?
  echo "gates:   $(basename "$1") took $((SECONDS - start)) s, largest process" \
    "$(($(tail -1 "$out/step.time") / 1024)) MB, exit $status" >&3
  return $status
}

# Check the tools
for tool in yosys iverilog vvp verilator /usr/bin/time; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not point to the OpenROAD flow"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
ls "$cells"/asap7sc7p5t_*_RVT_*.v > /dev/null || fail "no ASAP7 cell models in $cells"
echo "gates: every step runs under a limit of $((mem_kb / 1024)) MB of address space a process (QPH_GATE_MEM_KB)"

# Synthesize at the shortened size, with the PHY identifier (0x5150A001) of
# instance A of the top-level testbench
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$top"
  WORK_HOME="$work" FLOW_VARIANT=gates NUM_CORES=2 "VERILOG_TOP_PARAMS=CW_PER_SB 1 PHY_ID 1364238337")
netlist=$work/results/asap7/$top/gates/1_2_yosys.v
# Synthesis of the top takes most of an hour on a busy machine, so a netlist
# newer than every source and flow file is used again
newer=$(find "$root/rtl" "$root/syn/config.mk" "$root/syn/constraints.sdc" -newer "$netlist" \
  2> /dev/null | head -1 || true)
if [ -s "$netlist" ] && [ -z "$newer" ]; then
  echo "gates: $top, netlist is up to date, $netlist"
else
  echo "gates: $top, synthesis with CW_PER_SB = 1, log in $out/flow.log"
  "${flow[@]}" clean_synth > "$out/flow.log" 2>&1
  run "${flow[@]}" synth >> "$out/flow.log" 2>&1 || { tail -30 "$out/flow.log"; fail "in synthesis"; }
fi
[ -s "$netlist" ] || fail "no netlist at $netlist"
echo "gates: $top netlist of $(grep -c '_ASAP7_75t_R ' "$netlist") standard cells"

# Reset from unknown state in Icarus
echo "gates: $top, reset from X in Icarus, log in $out/reset.log"
run iverilog -g2012 -DSYNTHESIS -I "$root/rtl/common" -s "$bench" -o "$out/reset.vvp" \
  "$root/dv/gate/$bench.sv" "$netlist" "$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v" \
  "$root"/rtl/macro/*.sv > "$out/reset_build.log" 2>&1 \
  || { tail -30 "$out/reset_build.log"; fail "to build the Icarus model"; }
run vvp -n "$out/reset.vvp" > "$out/reset.log" 2>&1 || true
grep '^gate:' "$out/reset.log" || true
grep -q '^gate: PASS' "$out/reset.log" \
  || fail "a control output is unknown after reset or the run did not finish"
echo "gates: $top PASS reset from X"

# Top-level case with the netlist as instance A, in Verilator
case_name=${QPH_GATE_CASE:-b2b_short}
libs=$("${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
[ -n "$libs" ] || fail "no libraries from the flow"
cell_libs=$(printf '%s\n' $libs | grep -v '/fake' | tr '\n' ' ')
macro_libs=$(printf '%s\n' $libs | grep '/fake' | tr '\n' ' ')

# Turn the cells into logic from their Liberty functions. The ASAP7 functions
# are sums of minterms (47 gates for AOI222xp33), so abc reduces each
# combinational cell on its own and SAT proves it equal to its function. The
# sequential cells are kept as read, less the unused inverted state.
echo "gates: cells to logic from their Liberty functions, log in $out/cells.log"
read_cells="read_liberty -ignore_miss_func $cell_libs; opt_clean -purge"
run yosys -q -l "$out/cells.log" -p "$read_cells; write_verilog -noattr $out/cells_liberty.v" \
  > /dev/null 2>&1 || { tail -20 "$out/cells.log"; fail "to read the cell libraries"; }
comb=$(awk '/^module / { name = $2; sub(/\(.*/, "", name); seq = 0 } /always/ { seq = 1 }
  /^endmodule/ { if (!seq) print name }' "$out/cells_liberty.v")
[ -n "$comb" ] || fail "to find the combinational cells"
run yosys -q -l "$out/cells.log" -p "$read_cells; \
  abc -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX $(echo $comb); opt_clean -purge; \
  write_verilog -noattr $out/cells.v" > /dev/null 2>&1 || { tail -20 "$out/cells.log"; fail "to reduce the cells"; }

echo "gates: $(echo $comb | wc -w) reduced cells against their Liberty functions, log in $out/cells_check.log"
{
  echo "read_verilog $out/cells.v"
  echo "design -save reduced"
  echo "design -reset"
  echo "read_verilog $out/cells_liberty.v"
  echo "design -save liberty"
  for cell in $comb; do
    echo "design -load reduced"
    echo "design -copy-from liberty -as gold $cell"
    echo "miter -equiv -flatten -make_assert gold $cell miter"
    echo "sat -verify -prove-asserts miter"
  done
} > "$out/cells_check.ys"
run yosys -q -l "$out/cells_check.log" "$out/cells_check.ys" > /dev/null 2>&1 \
  || { tail -20 "$out/cells_check.log"; fail "a reduced cell differs from its function"; }
proved=$(grep -c 'SUCCESS!' "$out/cells_check.log" || true)
[ "$proved" -eq "$(echo $comb | wc -w)" ] || fail "only $proved cells proved"

# Flatten and drop the wires that only rename a net, which are most of a
# flattened netlist and most of the memory of its Verilator model
logic=$out/${top}_netlist.v
echo "gates: flattened netlist with the cells as logic, log in $out/convert.log"
run yosys -q -l "$out/convert.log" -p "read_verilog $out/cells.v; proc; read_liberty -lib $macro_libs; \
  read_verilog $netlist; hierarchy -top $top; flatten; opt_clean -purge; \
  rename $top ${top}_netlist; stat; write_verilog -noattr $logic" > /dev/null 2>&1 \
  || { tail -20 "$out/convert.log"; fail "to convert the netlist"; }

# Verilate and compile in two steps, so that Verilator has released its
# memory before the compiler starts
verilate=()
make_args=()
next=
for flag in "${vflags[@]}"; do
  case $next in
    jobs) make_args+=(-j "$flag") ;;
    make) make_args+=("$flag") ;;
  esac
  [ -z "$next" ] || { next=; continue; }
  case $flag in
    --binary) verilate+=(--cc --exe --main) ;;
    --build-jobs) next=jobs ;;
    -MAKEFLAGS) next=make ;;
    *) verilate+=("$flag") ;;
  esac
done

echo "gates: Verilator model of dv/tb/$tb with the netlist, log in $out/tb/build.log"
rm -rf "$out/tb"
mkdir -p "$out/tb"
cd "$root"
run verilator "${verilate[@]}" \
  -f "dv/tb/$tb/files.f" "$logic" +define+QPH_GATE_A --top-module tb_top \
  "-DQPH_TB_BUILD_DIR=\"$out/tb\"" -Mdir "$out/tb" -o Vtb > "$out/tb/build.log" 2>&1 \
  || { tail -30 "$out/tb/build.log"; fail "to verilate the model"; }
run make -C "$out/tb" -f Vtb_top.mk "${make_args[@]}" >> "$out/tb/build.log" 2>&1 \
  || { tail -30 "$out/tb/build.log"; fail "to compile the model"; }
[ -x "$out/tb/Vtb" ] || fail "no model at $out/tb/Vtb"

# Run the case with its plusargs from the case list, without its time limit
args=$(awk -v name="$case_name" '$1 == name { $1 = ""; print }' "dv/tb/$tb/cases.txt" | tr ' ' '\n' \
  | grep -v '^timeout=' | tr '\n' ' ')
[ -n "$args" ] || fail "no case $case_name in dv/tb/$tb/cases.txt"
echo "gates: $tb/$case_name with instance A from the netlist, log in $out/tb/$case_name.log"
run "$out/tb/Vtb" +verilator+seed+1 +verilator+rand+reset+2 $args > "$out/tb/$case_name.log" 2>&1 || true
if grep -q '^%Error\|^%Fatal\|TEST FAILED' "$out/tb/$case_name.log" \
  || ! grep -q 'TEST PASSED' "$out/tb/$case_name.log"; then
  tail -20 "$out/tb/$case_name.log"
  fail "$tb/$case_name"
fi
echo "gates: $top PASS $tb/$case_name"
