#!/usr/bin/env bash
# compile and run one test: sim.sh BUILD_DIR TOP FILE_LIST SEED [PLUSARGS...]
set -euo pipefail
build_dir=$1
top=$2
file_list=$3
seed=$4
shift 4

# +random_start=N starts every flop of the design from a random two-state value
options=()
for argument in "$@"; do
  case "$argument" in
    +random_start=*) options+=(--two-state="random:${argument#+random_start=}" --two-state-module pcs_mbist) ;;
  esac
done

cd "$build_dir"
exec poppy sim -f "$file_list" --top "$top" --seed "$seed" "${options[@]}" "$@"
