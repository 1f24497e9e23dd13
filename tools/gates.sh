#!/usr/bin/env bash
# Gate-level simulation of the synthesized netlist with Poppy
set -euo pipefail
cd "$(dirname "$0")/.."

out=${GATES_OUT:-build/gates}
list=${GATES_LIST:-rtl/product.f}
netlist=${GATES_NETLIST:-}
case_dir=${GATES_CASE:-dv/tests/cases/top_gps_detect}
seed=${GATES_SEED:-1}

fail() {
  echo "gates: $*" >&2
  exit 1
}

# Tools and cell models
for tool in poppy timeout; do
  command -v "$tool" > /dev/null || fail "$tool is not on the PATH"
done
cells="${PDK_ROOT:?PDK_ROOT is not set}/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog"
for file in "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v" "$list" "$case_dir/script.txt" \
  dv/gates/gates.f dv/gates/tb_gates_reset.sv dv/tb/tb_top.sv; do
  [[ -f $file ]] || fail "missing $file"
done

mkdir -p "$out"
rm -f "$out"/*.log
total_start=$(date +%s)

# Synthesis of the build, flat, unless a netlist is given
if [[ -z $netlist ]]; then
  command -v gatesyn > /dev/null || fail "gatesyn is not on the PATH"
  [[ $list == rtl/product.f ]] || fail "synthesis here takes rtl/product.f only; give GATES_NETLIST for $list"
  start=$(date +%s)
  SYNTH_OUT="$out/synth" SYNTH_NETLIST_ONLY=1 bash tools/synth.sh > "$out/synth.log" 2>&1 \
    || { tail -n 20 "$out/synth.log" >&2; fail "synthesis failed, see $out/synth.log"; }
  netlist="$out/synth/flat/netlist.v"
  echo "gates: synthesis of $list, $(($(date +%s) - start)) s"
fi
[[ -s $netlist ]] || fail "missing netlist $netlist"
grep -q '^module mrj_top\b' "$netlist" || fail "no module mrj_top in $netlist"

# The build's defines, for the package that the testbenches import
grep '^+define+' "$list" > "$out/defines.f" || fail "no defines in $list"

# Cell models without their timing, as the netlist carries no delays
sim=(poppy sim -f "$out/defines.f" -f dv/gates/gates.f -v "$cells/sg13g2_udp.v" -v "$cells/sg13g2_stdcell.v"
  "$netlist" -nospecify --timescale 1ns/1ps --seed "$seed")

run_test() {
  local name=$1 limit=$2
  shift 2
  local log="$out/$name.log" start rc=0
  start=$(date +%s)
  echo "# ${sim[*]} $*" > "$log"
  timeout "$limit" "${sim[@]}" "$@" >> "$log" 2>&1 || rc=$?
  local seconds=$(($(date +%s) - start))
  if [[ $rc -eq 124 ]]; then
    fail "$name: time-out after $limit s, see $log"
  elif [[ $rc -ne 0 ]]; then
    tail -n 20 "$log" >&2
    fail "$name: exit code $rc, see $log"
  elif grep -q 'TEST FAILED' "$log" || ! grep -qx 'TEST PASSED' "$log"; then
    tail -n 20 "$log" >&2
    fail "$name: no TEST PASSED line, see $log"
  fi
  echo "gates: $name passed, $seconds s"
}

# Reset from unknown state, then one top-level case against the model's results
run_test reset 600 dv/gates/tb_gates_reset.sv --top tb_gates_reset
run_test "$(basename "$case_dir")" 3600 dv/tb/tb_top.sv --top tb_top "+case=$case_dir"
grep -h '^simulated cycles' "$out/$(basename "$case_dir").log"

echo "gates: all passed in $(($(date +%s) - total_start)) s, netlist $netlist"
