#!/usr/bin/env bash
# compile and run one test under Verilator: verilator_run.sh BUILD_DIR TOP FILE_LIST SEED [PLUSARGS...]
set -euo pipefail
build_dir=$1
top=$2
file_list=$3
seed=$4
shift 4

cd "$build_dir"
jobs=$(nproc)

# testbench style warnings are not lint findings, the lint target covers the design
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  --top-module "$top" -f "$file_list" -Mdir obj -o sim -j "$jobs" >build.log 2>&1; then
  cat build.log
  echo "Error: compile of $top failed"
  exit 1
fi

exec ./obj/sim +verilator+seed+"$seed" +verilator+rand+reset+2 "$@"
