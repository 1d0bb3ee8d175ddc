#!/usr/bin/env bash
# compile and run one test under Verilator: verilator_run.sh BUILD_DIR TOP FILE_LIST SEED [PLUSARGS...]
# tests of one top and file list share one build, next to their own folders
set -euo pipefail
build_dir=$1
top=$2
file_list=$3
seed=$4
shift 4

jobs=$(nproc)
build_jobs=$((jobs > 4 ? jobs / 2 : 2))

# testbench style warnings are not lint findings, the lint target covers the design
# V3Gate alone takes minutes on the top-level testbench, so it is turned off there, and -O1
# compiles the testbench's large processes faster than the default -Os and runs as fast
options=(
  --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique
  --output-split 20000 --output-split-cfuncs 5000
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
)
[ "$top" = tb_top ] && options+=(-fno-gate)

key=$(printf '%s\n' "$top" "${options[*]}" | cat - "$file_list" | md5sum | cut -c1-12)
shared="$(dirname "$build_dir")/builds/${top}_${key}"
mkdir -p "$shared"

# the first test compiles, the others wait on the lock and find the build up to date
exec 9>"$shared/lock"
flock 9
cmp -s "$file_list" "$shared/files.f" || cp "$file_list" "$shared/files.f"
if ! verilator "${options[@]}" --build-jobs "$build_jobs" \
  --top-module "$top" -f "$shared/files.f" -Mdir "$shared/obj" -o sim >"$build_dir/build.log" 2>&1; then
  cat "$build_dir/build.log"
  echo "Error: compile of $top failed"
  exit 1
fi
exec 9>&-

cd "$build_dir"
exec "$shared/obj/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 "$@"
