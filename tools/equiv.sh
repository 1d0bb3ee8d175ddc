#!/usr/bin/env bash
# equivalence of a mutated copy with the design, from reset:
#   equiv.sh BUILD_DIR GOLD_ROOT GATE_ROOT TOP [NAME=VALUE...] [BOX_MODULE...] -- FILE_LIST...
# a BOX_MODULE is kept as a black box on both sides and compared at its pins
# exit 0 proved equal, 1 proved different, any other value no answer or no run
# equiv.sh --libs prints the library files that it reads, relative to FLOW_HOME
set -uo pipefail

libs=(
  platforms/asap7/lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  platforms/asap7/lib/NLDM/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
)
if [ "${1:-}" = --libs ]; then
  printf '%s\n' "${libs[@]}"
  exit 0
fi

build=$(realpath -m "$1")/equiv
gold_root=$2
gate_root=$3
top=$4
shift 4

names=()
params=()
boxes=(--boxes-by-parameters --blackbox fakeregfile_64x64)
while [ "$#" -gt 0 ] && [ "$1" != "--" ]; do
  names+=("$1")
  case "$1" in
    *=*) params+=(-G "$1") ;;
    *) boxes+=(--blackbox "$1") ;;
  esac
  shift
done
[ "$#" -gt 0 ] && shift
lists=()
for list in "$@"; do
  lists+=(-f "$list")
done

log=$build/equiv.log
finish() {
  local verdict
  case "$1" in
    0) verdict=proved ;;
    1) verdict=different ;;
    2) verdict=undecided ;;
    *) verdict="not run (exit $1)" ;;
  esac
  echo "equiv $top${names[*]:+ ${names[*]}}: $verdict, see $log"
  exit "$1"
}

rm -rf "$build"
mkdir -p "$build/in"
: >"$log"
[ "${#lists[@]}" -gt 0 ] || { echo "no file list" >>"$log"; finish 3; }
[ -n "${FLOW_HOME:-}" ] || { echo "FLOW_HOME is not set" >>"$log"; finish 3; }
lib_args=()
for lib in "${libs[@]}"; do
  [ -f "$FLOW_HOME/$lib" ] || { echo "no library $lib in FLOW_HOME ($FLOW_HOME)" >>"$log"; finish 3; }
  lib_args+=(--lib "$FLOW_HOME/$lib")
done

# references of both sides, each read from its own root
for side in gold gate; do
  root=${side}_root
  echo "# reference of $side" >>"$log"
  (cd "${!root}" && gatesyn ref --top "$top" "${params[@]}" "${boxes[@]}" \
    --findings "$build/$side.findings" -o "$build/in/$side.v" "${lists[@]}") >>"$log" 2>&1 || finish 3
done

# a changed file must hold a module that the scope builds and does not box, or the proof says
# nothing of the mutant
changed=()
for list in "$@"; do
  for file in $(sed -e 's://.*::' -e '/^[[:space:]]*-/d' "$gate_root/$list"); do
    cmp -s "$gold_root/$file" "$gate_root/$file" || changed+=("$file")
  done
done
in_scope=0
for file in "${changed[@]}"; do
  for module in $(sed -nE 's/^[[:space:]]*module[[:space:]]+([A-Za-z0-9_]+).*/\1/p' "$gate_root/$file"); do
    grep -qx "module $module" "$build/gate.findings" && ! grep -qx "box $module" "$build/gate.findings" && in_scope=1
  done
done
echo "changed: ${changed[*]:-none}" >>"$log"
[ "$in_scope" -eq 1 ] || { echo "no changed module is built in this scope" >>"$log"; finish 3; }

# eqcheck reads no word cells in the second design, so the mutated copy is also taken down to
# generic gates, which the first job proves against its own reference; --block keeps registers
# that are constant from reset, whose folding eqcheck reported as a difference at box pins, and
# the library only satisfies the mapper and leaves no cell in the dump
echo "# generic gates of gate" >>"$log"
(cd "$gate_root" && gatesyn --top "$top" "${params[@]}" "${boxes[@]}" \
  "${lib_args[@]}" --block --same-polarity --threads 1 --stop-after blast --dump "blast=$build/in/net.gates.v" \
  "${lists[@]}") >>"$log" 2>&1 || finish 3
[ -s "$build/in/net.gates.v" ] || { echo "no generic gates written" >>"$log"; finish 3; }

# both designs leave a reset of the two cycles that the interface asks for, from any power-up,
# with every input free afterwards; black boxes are compared at their pins
prove() {
  cat >"$build/job_$1.yaml" <<EOF
input_paths:
  - ['in/$1.v', 'in/$1.v.boxes']
  - ['in/net.gates.v', 'in/$1.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
mode: reset
reset: {rst_ni: 0}
reset_cycles: 2
clock: ['clk_i']
golden_x: free
coarse_cells: true
fine_cells: both
threads: 1
budget_wall_s: ${EQUIV_BUDGET_S:-900}
report_json: 'report_$1.json'
log_file: 'eq_$1.log'
EOF
  echo "# eqcheck, $1 against the generic gates of gate" >>"$log"
  local status=0
  (cd "$build" && eqcheck --config "job_$1.yaml") >"$build/run_$1.log" 2>&1 || status=$?
  grep -E "Verdict|ERROR" "$build/run_$1.log" >>"$log" || tail -5 "$build/run_$1.log" >>"$log"
  return "$status"
}

# the dump must first be proved to be the mutated copy; a difference there is no verdict on the mutant
status=0
prove gate || status=$?
if [ "$status" -ne 0 ]; then
  echo "the generic gates were not proved to be the mutated copy" >>"$log"
  finish $((status == 1 ? 3 : status))
fi
status=0
prove gold || status=$?
finish "$status"
