#!/usr/bin/env bash
# compile check of one testbench without a run: sim_check.sh BUILD_DIR TOP FILE_LIST
set -euo pipefail
build_dir=$1
top=$2
file_list=$3

cd "$build_dir"
exec poppy sim -f "$file_list" --top "$top" --lint-only
