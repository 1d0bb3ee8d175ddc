#!/usr/bin/env bash
# elaboration check of one build: elab.sh LOG TOP [NAME=VALUE...] -- FILE_LIST...
# fails on a latch, a combinational loop, an undriven or multiply driven net, or any error
set -euo pipefail
log=$1
top=$2
shift 2

params=()
while [ "$#" -gt 0 ] && [ "$1" != "--" ]; do
  params+=(-G "$1")
  shift
done
[ "$#" -gt 0 ] && shift

lists=()
for list in "$@"; do
  lists+=(-f "$list")
done

status=0
gatesyn lint --top "$top" "${params[@]}" --rules chip --no-latches \
  --blackbox fakeregfile_64x64 "${lists[@]}" >"$log" 2>&1 || status=$?

findings=$(grep -c '^ERROR' "$log" || true)
warnings=$(grep -c '^Warning' "$log" || true)
grep -E '^(ERROR|Warning)' "$log" || true
if [ "$status" -ne 0 ] || [ "$findings" -ne 0 ] || [ "$warnings" -ne 0 ]; then
  echo "elab $top ${params[*]}: failed (exit $status, $findings errors, $warnings warnings), see $log"
  exit 1
fi
echo "elab $top ${params[*]}: clean ($warnings warnings), see $log"
