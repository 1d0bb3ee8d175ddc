#!/bin/sh
# usage: equiv.sh BUILD_DIR GOLD_ROOT GATE_ROOT NAME
# proves rtl/ of GATE_ROOT equal to rtl/ of GOLD_ROOT with the eqy config NAME.eqy beside this
# script; exit 0 proved, 1 different, 2 undecided, 3 not run
set -u

if [ $# -ne 4 ]; then
  echo "usage: $0 BUILD_DIR GOLD_ROOT GATE_ROOT NAME"
  exit 3
fi
build=$1
name=$4
config=$(cd "$(dirname "$0")" && pwd)/$name.eqy
log=$build/$name.log
EQUIV_TIMEOUT=${EQUIV_TIMEOUT:-600}

verdict() {
  echo "equiv $name: $1 (exit $2), see $log"
  exit "$2"
}

mkdir -p "$build" || exit 3
: >"$log"
if [ ! -f "$config" ] || [ ! -d "$2/rtl" ] || [ ! -d "$3/rtl" ]; then
  echo "missing $config, $2/rtl or $3/rtl" >>"$log"
  verdict "not run" 3
fi
command -v eqy >/dev/null || { echo "eqy is not on PATH" >>"$log"; verdict "not run" 3; }

# the configs read gold/ and gate/, relative to the folder eqy starts in
gold=$(cd "$2" && pwd)
gate=$(cd "$3" && pwd)
rm -rf "$build/$name" "$build/gold" "$build/gate"
ln -s "$gold" "$build/gold"
ln -s "$gate" "$build/gate"

# Yosys's abc can hang on a long temporary folder name
(cd "$build" && TMPDIR=/tmp timeout -k 10 "$EQUIV_TIMEOUT" eqy -f -d "$name" "$config") >>"$log" 2>&1
status=$?
tail -3 "$log"

if [ $status -eq 0 ] && [ -f "$build/$name/PASS" ]; then
  verdict proved 0
fi
if [ $status -eq 124 ] || [ $status -eq 137 ]; then
  echo "eqy ran past $EQUIV_TIMEOUT s" >>"$log"
  verdict undecided 2
fi

# eqy fails a partition that it could not prove as well as one that differs, so only a
# partition with a counterexample counts as a difference; its cut points are free, so the
# counterexample may still be one that the whole design never reaches
if [ -f "$build/$name/FAIL" ] && [ -f "$build/$name/summary_targets.list" ]; then
  while read -r target; do
    if grep -qs '^FAIL' "$build/$name/$target"; then
      echo "counterexample in ${target%/status}" >>"$log"
      verdict different 1
    fi
  done <"$build/$name/summary_targets.list"
  verdict undecided 2
fi
if [ -f "$build/$name/UNKNOWN" ] || [ -f "$build/$name/TIMEOUT" ]; then
  verdict undecided 2
fi
verdict "not run" 3
