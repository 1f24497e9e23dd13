#!/usr/bin/env bash
# Slow-corner synthesis and its figures: [SYNTH_BUILD=trk_product] tools/synth.sh [TOP [FILE_LIST ..]]
set -euo pipefail
cd "$(dirname "$0")/.."

build=${SYNTH_BUILD:-product}
top=${1:-mrj_top}
lists=("${@:2}")
out=${SYNTH_OUT:-build/synth/$top}
mkdir -p "$out"
[[ -f rtl/$build.f ]] || { echo "synth: no build list rtl/$build.f" >&2; exit 1; }
if [[ ${#lists[@]} -eq 0 ]]; then
  lists=("rtl/$build.f")
else
  grep '^+define+' "rtl/$build.f" > "$out/defines.f"
  lists=("$out/defines.f" "${lists[@]}")
fi

fail() {
  echo "synth: $*" >&2
  exit 1
}

# Libraries: the slow corner, and every macro that the RAM wrappers can instantiate
ref="${PDK_ROOT:?PDK_ROOT is not set}/ihp-sg13g2/libs.ref"
tech_lef="$ref/sg13g2_stdcell/lef/sg13g2_tech.lef"
libs=("$ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib")
lefs=("$ref/sg13g2_stdcell/lef/sg13g2_stdcell.lef")
mapfile -t macros < <(grep -ho 'RM_IHPSG13_[0-9A-Za-z_]*' rtl/common/mrj_ram_sp*.sv | sort -u)
[[ ${#macros[@]} -gt 0 ]] || fail "no SRAM macro named in the RAM wrappers"
for macro in "${macros[@]}"; do
  libs+=("$ref/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib")
  lefs+=("$ref/sg13g2_sram/lef/${macro}.lef")
done
for file in "$tech_lef" "${libs[@]}" "${lefs[@]}"; do
  [[ -f $file ]] || fail "missing $file"
done

# File lists, read as the simulator reads them
sources=()
incdirs=()
defines=(MRJ_IHP_MACROS)
read_list() {
  local line word
  while IFS= read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    read -r -a word <<< "$line"
    [[ ${#word[@]} -gt 0 ]] || continue
    case ${word[0]} in
      -f) read_list "${word[1]}" ;;
      +incdir+*) incdirs+=("${word[0]#+incdir+}") ;;
      +define+*) defines+=("${word[0]#+define+}") ;;
      *.sv | *.v) sources+=("${word[0]}") ;;
      *) fail "$1: cannot read '$line'" ;;
    esac
  done < "$1"
}
for list in "${lists[@]}"; do
  read_list "$list"
done
for source in "${sources[@]}"; do
  [[ -f $source ]] || fail "missing source $source"
done
branches=$(printf '%s\n' "${defines[@]}" | sed -n 's/^MRJ_BRANCHES=//p' | tail -n 1)
if [[ $top == mrj_top && -z $branches ]]; then
  fail "MRJ_BRANCHES is not defined"
fi

# The branch, the array and the shift line stay modules, so their flip-flops can be
# counted. Synthesis times a design with kept modules as a whole before repair, far
# below its own estimate of the layout, so a second run without them gives the slack.
keep=()
for module in mrj_corr_branch mrj_corr_array mrj_codegen_line; do
  if grep -qE "^module $module\b" "${sources[@]}"; then
    keep+=("$module")
  fi
done

write_script() {
  local folder=$1
  shift
  echo "set_thread_count $(nproc)"
  for lib in "${libs[@]}"; do
    echo "read_liberty $lib"
  done
  echo "read_lef -tech $tech_lef"
  for lef in "${lefs[@]}"; do
    echo "read_lef $lef"
  done
  printf 'read_rtl -top %s' "$top"
  printf ' -define %s' "${defines[@]}"
  printf ' -include %s' "${incdirs[@]}"
  printf ' \\\n  %s' "${sources[@]}"
  printf '\n'
  echo "set_design_rules -same_polarity"
  if [[ $# -gt 0 ]]; then
    echo "set_keep_hierarchy $*"
  fi
  echo "read_sdc syn/mrj.sdc"
  echo "synthesize"
  echo "write_netlist $folder/netlist.v"
  echo "report_cell_usage > $folder/stat.txt"
  echo "report_results"
  echo "report_estimate -path_count 4"
  echo "report_checks -path_count ${SYNTH_PATHS:-500} -format end"
  echo "report_checks"
}

# SYNTH_NETLIST_ONLY=1 makes the flat netlist alone and reads no figures
runs=(flat)
pids=()
if [[ ${#keep[@]} -gt 0 && ${SYNTH_NETLIST_ONLY:-0} != 1 ]]; then
  runs+=(kept)
fi
for run in "${runs[@]}"; do
  mkdir -p "$out/$run"
  rm -f "$out/$run/netlist.v" "$out/$run/stat.txt" "$out/$run/synth.log"
  if [[ $run == kept ]]; then
    write_script "$out/$run" "${keep[@]}" > "$out/$run/synth.tcl"
  else
    write_script "$out/$run" > "$out/$run/synth.tcl"
  fi
  gatesyn "$out/$run/synth.tcl" > "$out/$run/synth.log" 2>&1 &
  pids+=($!)
done
for index in "${!runs[@]}"; do
  run=${runs[index]}
  if ! wait "${pids[index]}"; then
    kill "${pids[@]}" 2> /dev/null || true
    tail -n 30 "$out/$run/synth.log" >&2
    fail "synthesis failed, see $out/$run/synth.log"
  fi
  echo "synthesis $run:"
  grep -E '^(ERROR|Warning|Note):' "$out/$run/synth.log" | cut -c1-300
done

if [[ ${SYNTH_NETLIST_ONLY:-0} == 1 ]]; then
  echo "synth: netlist in $out/flat/netlist.v, figures not read"
  exit 0
fi

report=(--top "$top" --timing "$out/flat" --counts "$out/${runs[-1]}")
if [[ -n $branches ]]; then
  report+=(--branches "$branches")
fi
for lib in "${libs[@]}"; do
  report+=(--lib "$lib")
done
python3 tools/synth_report.py "${report[@]}"
