#!/usr/bin/env bash
# Lists the flops of cj_dfr outside every clock gate and fails on unlisted ones that load every cycle
set -euo pipefail

out=${1:?usage: gatecheck.sh build-folder}
export TMPDIR=/tmp
TIMEFORMAT='%R %U %S'

fail() {
  echo "FAIL gatecheck ($1)"
  exit 1
}

command -v yosys > /dev/null || fail "yosys not found"
command -v python3 > /dev/null || fail "python3 not found"
[ -f rtl/cj_dfr.f ] || fail "no file list rtl/cj_dfr.f"

# The OpenROAD flow sits in /opt/orfs/flow on our machines when FLOW_HOME is not set
libs=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
macros=""
for macro in fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64; do
  [ -f "$libs/$macro.lib" ] || fail "no Liberty view $libs/$macro.lib"
  macros="$macros $libs/$macro.lib"
done
mkdir -p "$out"
rm -f "$out/cj_dfr.json" "$out/report.txt" "$out/time"

# Elaboration
# CJ_RAM_MACROS gives the RAM wrappers their macro variant, as in synthesis, and the macros come in
# as black boxes from their Liberty views. SYNTHESIS stays undefined, so the clock gate keeps its
# latch model, which the script recognizes by name. opt_clean must run before opt_dff: read_slang
# leaves an alias between a feedback mux and its flop, and opt_dff finds no enable through it.
{ time yosys -q -l "$out/yosys.log" -p "read_liberty -lib $macros; \
    read_slang --best-effort-hierarchy --unroll-limit=100000 -U SYNTHESIS -D CJ_RAM_MACROS --ignore-assertions \
      --ignore-timing -f rtl/cj_dfr.f --top cj_dfr; hierarchy -check -top cj_dfr; proc; \
    opt_clean; opt_dff; write_json $out/cj_dfr.json" > /dev/null 2>&1 || true; } 2> "$out/time"
grep -q 'Build succeeded: 0 errors, 0 warnings' "$out/yosys.log" || fail "slang did not build cleanly, see $out/yosys.log"
! grep -q '^ERROR' "$out/yosys.log" || fail "yosys error, see $out/yosys.log"
[ -s "$out/cj_dfr.json" ] || fail "no netlist written, see $out/yosys.log"

# Clock tracing
status=0
python3 scripts/gatecheck.py "$out/cj_dfr.json" > "$out/report.txt" || status=$?
cat "$out/report.txt"

for section in "Instances" "Flop bits by clock" "Flops on the root clock" "Problems"; do
  grep -q "^== $section\$" "$out/report.txt" || fail "report has no section $section"
done
if [ "$status" -ne 0 ] || [ "$(tail -n 1 "$out/report.txt")" != "PASS gatecheck" ]; then
  exit 1
fi
