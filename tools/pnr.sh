#!/usr/bin/env bash
# layout build: pnr.sh STEP OUT_DIR, with the PNR_ variables of tools/pnr.mk
#   synth  gatesyn on the layout size, with its stages for the equivalence check
#   flow   laypnr under the OpenROAD flow scripts, from that netlist
#   eq     eqcheck of the routed netlist against the RTL
# each step writes a plain summary that the report reader takes
set -euo pipefail
step=$1
out=$(realpath -m "$2")
root=$(pwd)

: "${PNR_TOP:?}" "${PNR_PARAMS?}" "${PNR_LISTS:?}" "${PNR_SDC:?}" "${PNR_CONFIG:?}" "${PNR_CORES:?}"
: "${PNR_SLOW_LIBS:?}" "${PNR_LEFS:?}" "${PNR_DONT_USE:?}" "${PNR_BLACKBOX:?}"
: "${PNR_ROUTE_ARGS:?}" "${FLOW_HOME:?FLOW_HOME is not set}"

flow_dir=$out/flow
results=$flow_dir/results/asap7/$PNR_TOP/base
reports=$flow_dir/reports/asap7/$PNR_TOP/base
logs=$flow_dir/logs/asap7/$PNR_TOP/base

source_args=()
for list in $PNR_LISTS; do
  source_args+=(-f "$list")
done
param_args=()
for param in $PNR_PARAMS; do
  param_args+=(-G "$param")
done
blackbox_args=()
for box in $PNR_BLACKBOX; do
  blackbox_args+=(--blackbox "$box")
done

run_synth() {
  local dir=$out/syn
  rm -rf "$dir"
  mkdir -p "$dir"
  local args=(--top "$PNR_TOP" "${param_args[@]}" --threads "$PNR_CORES")
  for lib in $PNR_SLOW_LIBS; do args+=(--lib "$lib"); done
  for lef in $PNR_LEFS; do args+=(--lef "$lef"); done
  for pattern in $PNR_DONT_USE; do args+=(--dont-use "$pattern"); done
  # registers keep their polarity and loops are refused, so that the routed netlist can be proved
  args+=(--sdc "$PNR_SDC" --same-polarity --no-loops --reset rst_ni "${blackbox_args[@]}")
  args+=(--stages "$dir/stages" --stat "$dir/cells.txt" -o "$dir/netlist.v")
  local start status=0
  start=$(date +%s)
  gatesyn "${args[@]}" "${source_args[@]}" >"$dir/synth.log" 2>&1 || status=$?
  if [ "$status" -ne 0 ]; then
    grep -E '^ERROR' "$dir/synth.log" || tail -20 "$dir/synth.log"
    echo "pnr synth: FAILED (exit $status), see $dir/synth.log"
    exit 1
  fi
  local result cells registers area estimate
  result=$(grep -E '^Note: \[FLOW-040\]' "$dir/synth.log" || true)
  cells=$(sed -nE 's/.*\] ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+);.*/\1/p' <<<"$result")
  registers=$(sed -nE 's/.*\] ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+);.*/\2/p' <<<"$result")
  area=$(sed -nE 's/.*\] ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+);.*/\3/p' <<<"$result")
  estimate=$(sed -nE 's/.* is met with ([0-9.]+) ps to spare.*/\1/p; s/.* is missed by ([0-9.]+) ps.*/-\1/p' <<<"$result")
  for figure in cells registers area estimate; do
    [[ "${!figure}" =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || { echo "pnr synth: no $figure in $dir/synth.log"; exit 1; }
  done
  {
    echo "cells $cells"
    echo "registers $registers"
    echo "area $area"
    echo "setup_slack_estimate $estimate"
    echo "run_time_s $(($(date +%s) - start))"
  } >"$dir/summary.txt"
  echo "pnr synth: $cells cells ($registers registers), area $area um2, setup slack $estimate ps by the estimate"
}

run_flow() {
  local netlist=$out/syn/netlist.v
  [ -f "$netlist" ] || { echo "pnr flow: no netlist, run the synthesis step first"; exit 1; }
  rm -rf "$flow_dir"
  mkdir -p "$flow_dir"
  local start status=0
  start=$(date +%s)
  (
    cd "$flow_dir"
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/$PNR_CONFIG" FLOW_HOME="$FLOW_HOME" \
      OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$PNR_CORES" SYNTH_NETLIST_FILES="$netlist" \
      DETAILED_ROUTE_ARGS="$PNR_ROUTE_ARGS"
  ) >"$out/flow.log" 2>&1 || status=$?
  if [ "$status" -ne 0 ]; then
    grep -E '^\[ERROR|^Error|violations are left' "$out/flow.log" | tail -10 || tail -10 "$out/flow.log"
    echo "pnr flow: FAILED (exit $status), see $out/flow.log"
    exit 1
  fi

  # the layout's own report hook writes the figures of the routed design
  [ -s "$reports/6_figures.txt" ] || { echo "pnr flow: no figures of the routed design"; exit 1; }
  echo "pnr flow: routed in $(($(date +%s) - start)) s, see $out/flow.log"
}

run_eq() {
  local netlist=$results/6_final.v
  [ -f "$netlist" ] || { echo "pnr eq: no routed netlist, run the flow step first"; exit 1; }
  [ -d "$out/syn/stages" ] || { echo "pnr eq: no synthesis stages, run the synthesis step first"; exit 1; }
  local dir=$out/eq
  rm -rf "$dir"
  mkdir -p "$dir/in/lib"

  # eqcheck refuses inputs in its working folder and paths through links, so every input is a copy one folder
  # down; the macros come from their library on both sides, as the synthesis stages need them there too
  gatesyn ref --top "$PNR_TOP" "${param_args[@]}" "${blackbox_args[@]}" -o "$dir/in/ref.v" \
    "${source_args[@]}" >"$dir/ref.log" 2>&1 || { tail -20 "$dir/ref.log"; echo "pnr eq: the reference was not written"; exit 1; }
  cp "$netlist" "$dir/in/net.v"
  cp -r "$out/syn/stages" "$dir/in/stages"
  local libs=()
  for lib in $PNR_SLOW_LIBS; do
    local name
    name=$(basename "$lib" .gz)
    zcat -f "$lib" >"$dir/in/lib/$name"
    libs+=("'in/lib/$name'")
  done
  local lib_list
  lib_list=$(IFS=,; echo "${libs[*]}")
  cat >"$dir/job.yaml" <<EOF
input_paths:
  - ['in/ref.v']
  - ['in/net.v']
verilog_design1_top: '$PNR_TOP'
verilog_design2_top: '$PNR_TOP'
liberty_files: [${lib_list//,/, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
threads: $PNR_CORES
budget_wall_s: $PNR_EQ_BUDGET_S
report_json: 'report.json'
log_file: 'eq.log'
EOF
  # the reset, where the target names one
  if [ -n "${PNR_EQ_RESET:-}" ]; then
    local reset_map=()
    for bit in $PNR_EQ_RESET; do
      reset_map+=("${bit%%=*}: ${bit#*=}")
    done
    echo "reset: {$(IFS=,; echo "${reset_map[*]}" | sed 's/,/, /g')}" >>"$dir/job.yaml"
    echo "reset_cycles: ${PNR_EQ_RESET_CYCLES:?a reset needs its cycles}" >>"$dir/job.yaml"
  fi
  local start status=0
  start=$(date +%s)
  (cd "$dir" && eqcheck --config job.yaml) >"$dir/run.log" 2>&1 || status=$?
  local verdict
  case "$status" in
    0) verdict=proved ;;
    1) verdict=different ;;
    2) verdict=undecided ;;
    *) verdict="not_run_exit_$status" ;;
  esac
  {
    echo "equivalence $verdict"
    echo "run_time_s $(($(date +%s) - start))"
  } >"$dir/verdict.txt"

  # what a pass stands on, as the checker lists it, the keys that weaken it among them
  if [ "$status" -eq 0 ]; then
    python3 -c 'import json, sys; print("\n".join(json.load(open(sys.argv[1]))["assumes"]))' \
      "$dir/report.json" >"$dir/assumes.txt" || { echo "pnr eq: no assumptions in $dir/report.json"; exit 1; }
  fi
  grep -E 'Verdict:' "$dir/run.log" | tail -1 || true
  echo "pnr eq: routed netlist against the RTL: $verdict (exit $status), see $dir/run.log"
  if [ -s "$dir/assumes.txt" ]; then
    echo "pnr eq: the pass stands on:"
    sed 's/^/  /' "$dir/assumes.txt"
  fi
  [ "$status" -eq 0 ]
}

case "$step" in
  synth) run_synth ;;
  flow) run_flow ;;
  eq) run_eq ;;
  *)
    echo "pnr.sh: unknown step $step"
    exit 1
    ;;
esac
