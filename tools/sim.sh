#!/usr/bin/env bash
# compile and run one test: sim.sh BUILD_DIR TOP FILE_LIST SEED [PLUSARGS...]
set -euo pipefail
build_dir=$1
top=$2
file_list=$3
seed=$4
shift 4

cd "$build_dir"
exec poppy sim -f "$file_list" --top "$top" --seed "$seed" "$@"
