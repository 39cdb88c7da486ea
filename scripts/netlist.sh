#!/usr/bin/env bash
# Synthesizes the eight-port node and runs its gate-level test in Icarus Verilog
set -euo pipefail
out=${1:?usage: netlist.sh build-folder}
export TMPDIR=/tmp
TIMEFORMAT='%R %U %S'

fail() {
  echo "FAIL netlist ($1)"
  exit 1
}

for tool in yosys iverilog vvp python3 timeout; do
  command -v $tool > /dev/null || fail "$tool not found"
done
cells=${FLOW_HOME:?netlist: FLOW_HOME not set}/platforms/asap7/verilog/stdcell
compgen -G "$cells/*RVT*.v" > /dev/null && [ -f "$cells/empty.v" ] || fail "no ASAP7 cell models in $cells"
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -f "$out"/*.time "$out/sim.log" "$out/compile.log" "$out/tb.vvp"

# Synthesis
{ time syn/netlist.sh "$out/synth" netlist_node dv/netlist/netlist.f > "$out/synth.log" 2>&1; } \
  2> "$out/synth.time" || { tail -20 "$out/synth.log"; fail "synthesis, see $out/synth.log"; }
netlist=$out/synth/netlist_node.v
[ -s "$netlist" ] || fail "no netlist $netlist"
grep '^netlist:' "$out/synth.log"

# Gate-level simulation
# The cell models' timing checks are left out (-gno-specify), because every delay in them is zero. The
# macro models get the 218 ps clock to read data of their Liberty arcs.
{ time iverilog -g2012 -gno-specify -o "$out/tb.vvp" -s tb -DCJ_MACRO_READ_DELAY=0.218 \
    dv/netlist/netlist_pkg.sv dv/netlist/netlist_master.sv dv/netlist/netlist_memory.sv dv/netlist/tb.sv \
    "$netlist" "$cells"/*RVT*.v "$cells/empty.v" dv/common/macros/fakeram7_256x256.sv \
    dv/common/macros/fakeram7_64x256.sv dv/common/macros/fakeregfile_64x64.sv \
    dv/common/macros/fakeregfile_128x64.sv > "$out/compile.log" 2>&1; } 2> "$out/compile.time" \
  || { tail -20 "$out/compile.log"; fail "iverilog, see $out/compile.log"; }
! grep -Eq 'Port .* expects|[Ee]rror' "$out/compile.log" || fail "port width or compile error, see $out/compile.log"

status=0
{ time timeout "${NETLIST_TIMEOUT:-3600}" vvp -n "$out/tb.vvp" > "$out/sim.log" 2>&1; } 2> "$out/sim.time" \
  || status=$?
grep -v '^VCD' "$out/sim.log" | tail -n 30
[ "$status" -ne 124 ] || fail "time-out after ${NETLIST_TIMEOUT:-3600} s"
[ "$status" -eq 0 ] || fail "vvp exit $status"
if ! grep -q '^TEST PASSED' "$out/sim.log" || grep -q 'ERROR' "$out/sim.log"; then
  fail "see $out/sim.log"
fi
echo "PASS netlist (synthesis $(cut -d' ' -f1 "$out/synth.time") s, compile $(cut -d' ' -f1 \
  "$out/compile.time") s, simulation $(cut -d' ' -f1 "$out/sim.time") s)"
