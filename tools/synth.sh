#!/usr/bin/env bash
# synthesis and timing of one build: synth.sh OUT_DIR TOP [NAME=VALUE...] -- FILE_LIST...
# fails on an error, negative setup slack, an unmapped cell, a latch or a combinational loop
# the setup verdict is the layout estimate's; the slack with ideal clocks is before any buffering or sizing,
# so it fails the run only where SYNTH_IDEAL_MARGIN_PS is set (the full size), when below that margin
set -euo pipefail
out=$1
top=$2
shift 2

params=()
while [ "$#" -gt 0 ] && [ "$1" != "--" ]; do
  params+=("$1")
  shift
done
[ "$#" -gt 0 ] && shift

files=()
for list in "$@"; do
  while read -r file; do
    files+=("$file")
  done < <(sed -e 's://.*$::' -e 's:#.*$::' -e '/^[[:space:]]*$/d' "$list")
done

rm -rf "$out"
mkdir -p "$out"

export SYNTH_OUT=$out
export SYNTH_TOP=$top
export SYNTH_PARAMS="${params[*]}"
export SYNTH_FILES="${files[*]}"
: "${SYNTH_LIBS:?}" "${SYNTH_FAST_LIBS:?}" "${SYNTH_LEFS:?}" "${SYNTH_SDC:?}" "${SYNTH_DONT_USE?}"
: "${SYNTH_BLACKBOX?}" "${SYNTH_THREADS:?}"

name="$top${params[*]:+ ${params[*]}}"
start=$(date +%s)
status=0
failures=()

gatesyn tools/synth_run.tcl >"$out/synth.log" 2>&1 || status=$?
if [ "$status" -ne 0 ]; then
  grep -E '^ERROR' "$out/synth.log" || tail -20 "$out/synth.log"
  echo "synth $name: FAILED (synthesis exit $status), see $out/synth.log"
  exit 1
fi

# hold at the fast corner by OpenSTA, with ideal clocks; setup is not timed there, as the netlist leaves
# its high-fanout nets to layout
STA_LIBS=$SYNTH_FAST_LIBS STA_CORNER=fast STA_DELAY=min \
  sta -no_init -no_splash -exit tools/synth_sta.tcl >"$out/sta_min_fast.log" 2>&1 ||
  failures+=("hold timing at the fast corner did not run")
elapsed=$(($(date +%s) - start))

# result line of the synthesis
result=$(grep -E '^Note: \[FLOW-040\]' "$out/synth.log" || true)
cells=$(sed -nE 's/.*\] ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+);.*/\1/p' <<<"$result")
registers=$(sed -nE 's/.*\] ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+);.*/\2/p' <<<"$result")
area=$(sed -nE 's/.*\] ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+);.*/\3/p' <<<"$result")
estimate=$(sed -nE 's/.* is met with ([0-9.]+) ps to spare.*/\1/p; s/.* is missed by ([0-9.]+) ps.*/-\1/p' <<<"$result")
ideal=$(sed -nE 's/^worst slack (-?[0-9.]+)$/\1/p' "$out/results.txt" 2>/dev/null || true)
sta_hold=$(cat "$out/sta_min_fast.slack" 2>/dev/null || true)
macros=$(awk '$NF == "fakeregfile_64x64" { print $1 }' "$out/cells.txt" 2>/dev/null | head -1)
macro_area=$(awk '$NF == "fakeregfile_64x64" { print $2 }' "$out/cells.txt" 2>/dev/null | head -1)

for figure in cells registers area estimate ideal sta_hold; do
  [[ "${!figure}" =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || failures+=("no $figure in the reports")
done
below() { awk -v value="$1" -v limit="$2" 'BEGIN { exit !(value < limit) }'; }
if [[ "$estimate" =~ ^-?[0-9] ]] && below "$estimate" 0; then
  failures+=("setup missed by the layout estimate")
fi
margin=${SYNTH_IDEAL_MARGIN_PS:-}
if [ -n "$margin" ]; then
  [[ "$margin" =~ ^[0-9]+(\.[0-9]+)?$ ]] || failures+=("margin with ideal clocks is not a number: $margin")
  if [[ "$ideal" =~ ^-?[0-9] ]] && [[ "$margin" =~ ^[0-9] ]] && below "$ideal" "$margin"; then
    failures+=("setup slack with ideal clocks below the required $margin ps")
  fi
fi

# every instance must be a library cell, and none a latch
cell_types=$(awk '$0 ~ /^  [A-Za-z_][A-Za-z0-9_]* [^ ].* \($/ { print $1 }' "$out/netlist.v" | sort -u)
library_cells=$(for lib in $SYNTH_LIBS; do zcat -f "$lib"; done |
  sed -nE 's/^[[:space:]]*cell[[:space:]]*\([[:space:]]*"?([A-Za-z0-9_]+)"?[[:space:]]*\).*/\1/p' | sort -u)
latch_cells=$(for lib in $SYNTH_LIBS; do zcat -f "$lib"; done |
  awk '/^[[:space:]]*cell[[:space:]]*\(/ { cell = $0; gsub(/.*\([[:space:]]*"?|"?[[:space:]]*\).*/, "", cell) }
       /^[[:space:]]*latch[[:space:]]*\(/ { print cell }' | sort -u)
unmapped=$(comm -23 <(echo "$cell_types") <(echo "$library_cells") | tr '\n' ' ')
latches=$(comm -12 <(echo "$cell_types") <(echo "$latch_cells") | tr '\n' ' ')
[ -n "$cell_types" ] || failures+=("no cells found in the netlist")
[ -z "${unmapped// /}" ] || failures+=("unmapped cells: $unmapped")
[ -z "${latches// /}" ] || failures+=("latch cells: $latches")
if grep -qE '^Warning: \[SV-226\]' "$out/synth.log"; then
  failures+=("latches inferred (SV-226)")
fi

{
  echo "top $name"
  echo "cells $cells"
  echo "registers $registers"
  echo "macros ${macros:-0}"
  echo "area $area"
  echo "macro_area ${macro_area:-0}"
  echo "setup_slack_estimate $estimate"
  echo "setup_slack_ideal $ideal"
  echo "hold_slack_fast $sta_hold"
  echo "run_time_s $elapsed"
} >"$out/summary.txt"

echo "synth $name: $cells cells ($registers registers, ${macros:-0} macros), area $area um2" \
  "(macros ${macro_area:-0}), worst setup slack $estimate ps by the layout estimate" \
  "at the slow corner ($ideal ps with ideal clocks before repair);" \
  "hold $sta_hold ps at the fast corner with ideal clocks; $elapsed s"
if [ "${#failures[@]}" -ne 0 ]; then
  printf '  %s\n' "${failures[@]}"
  echo "synth $name: FAILED, see $out"
  exit 1
fi
echo "synth $name: passed, see $out"
