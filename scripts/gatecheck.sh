#!/usr/bin/env bash
# Lists the flops of cj_dfr outside every clock gate and fails on unlisted ones that load every cycle
set -euo pipefail

out=${1:?usage: gatecheck.sh build-folder [elab-folder]}
elab=${2:-}
export TMPDIR=/tmp
TIMEFORMAT='%R %U %S'

fail() {
  echo "FAIL gatecheck ($1)"
  exit 1
}

command -v yosys > /dev/null || fail "yosys not found"
command -v python3 > /dev/null || fail "python3 not found"
[ -f rtl/cj_dfr.f ] || fail "no file list rtl/cj_dfr.f"
mkdir -p "$out"
rm -f "$out/cj_dfr.json" "$out/report.txt" "$out/time"

# Netlist source
# make elab keeps cj_dfr as it stands after proc, with the same read_slang options as
# here. We take it when it is newer than every RTL file, which saves reading the RTL again.
read="read_slang --best-effort-hierarchy --unroll-limit=100000 -U SYNTHESIS --ignore-assertions --ignore-timing \
  -f rtl/cj_dfr.f --top cj_dfr; hierarchy -check -top cj_dfr; proc"
slang_log=$out/yosys.log
if [ -n "$elab" ] && [ -s "$elab/cj_dfr.il" ] && [ -z "$(find rtl -newer "$elab/cj_dfr.il" -print -quit)" ]; then
  read="read_rtlil $elab/cj_dfr.il"
  slang_log=$elab/cj_dfr.log
  echo "gatecheck: reading $elab/cj_dfr.il from make elab"
fi

# Elaboration
# SYNTHESIS stays undefined, so the RAM wrappers keep their flop models and their
# storage is checked too. opt_clean must run before opt_dff: read_slang leaves an
# alias between a feedback mux and its flop, and opt_dff finds no enable through it.
{ time yosys -q -l "$out/yosys.log" -p "$read; opt_clean; opt_dff; write_json $out/cj_dfr.json" > /dev/null 2>&1 \
    || true; } 2> "$out/time"
grep -q 'Build succeeded: 0 errors, 0 warnings' "$slang_log" || fail "slang did not build cleanly, see $slang_log"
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
