#!/usr/bin/env bash
# the synthesized netlist in Poppy: gate.sh TEST OUT_DIR, with GATE_NETLIST and GATE_CELL_MODELS
#   smoke  the top-level smoke test, the netlist in place of the RTL
#   reset  from unknown state, every control output known after the shortest reset
# the kit's cell models run without their timing, from X
set -euo pipefail
test=$1
out=$(realpath -m "$2")
root=$(pwd)
: "${GATE_NETLIST:?}" "${GATE_CELL_MODELS:?}"
[ -f "$GATE_NETLIST" ] || { echo "gate $test: no netlist at $GATE_NETLIST"; exit 1; }

rm -rf "$out"
mkdir -p "$out"

# the netlist's top takes another name, so that a shell with the RTL's parameters can stand in its place
sed -E 's/^module pcs_mbist\(/module pcs_mbist_netlist(/' "$GATE_NETLIST" >"$out/netlist.v"
grep -q '^module pcs_mbist_netlist(' "$out/netlist.v" || { echo "gate $test: no top module pcs_mbist in the netlist"; exit 1; }

design=(
  "$root/rtl/pcs_pkg.sv"
  "$root/dv/unit/sram_tiling/fakeregfile_64x64_model.sv"
  "$root/syn/layout/pcs_mbist_gate.sv"
  "$out/netlist.v"
)
for model in $GATE_CELL_MODELS; do
  design+=("$model")
done

case "$test" in
  smoke)
    # the testbench of the top-level tests without its memory probe, which binds to the RTL's memory cell
    # the peak detector's memory wrappers are a deliverable of their own, outside the netlist
    top=tb_top
    plusargs=(+test=smoke +watchdog=100000)
    {
      printf '%s\n' "${design[@]}"
      echo "$root/rtl/common/pcs_ram_1r1w.sv"
      echo "$root/rtl/pcs_mem_wrapper.sv"
      echo "-y $root/dv/tb"
      sed -e 's://.*$::' -e '/^[[:space:]]*$/d' -e '/^-f /d' -e '/^-y /d' -e '/tb_sram_probe\.sv$/d' \
        -e "s:^:$root/:" dv/tb/tb.f
    } >"$out/files.f"
    ;;
  reset)
    top=tb_gate_reset
    plusargs=()
    {
      printf '%s\n' "${design[@]}"
      echo "$root/syn/layout/tb_gate_reset.sv"
    } >"$out/files.f"
    ;;
  *)
    echo "gate.sh: unknown test $test"
    exit 1
    ;;
esac

start=$(date +%s)
status=0
(cd "$out" && poppy sim -f files.f --top "$top" --seed 1 -nospecify "${plusargs[@]}") >"$out/sim.log" 2>&1 || status=$?
elapsed=$(($(date +%s) - start))
if [ "$status" -eq 0 ] && grep -q "^PASS " "$out/sim.log"; then
  echo "gate $test: passed in $elapsed s, see $out/sim.log"
  exit 0
fi
grep -E 'Error|error|FAIL' "$out/sim.log" | head -20 || tail -20 "$out/sim.log"
echo "gate $test: FAILED (exit $status) in $elapsed s, see $out/sim.log"
exit 1
