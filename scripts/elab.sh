#!/usr/bin/env bash
# Elaborates the shipped builds in Yosys and fails on latches, logic loops and bad drivers
set -euo pipefail
# shellcheck source=scripts/jobs.sh
source "$(dirname "$0")/jobs.sh"

# One build; prints its result
elab_one() {
  local out=$1 list=$2 top=$3 TIMEFORMAT='%R %U %S'
  local log=$out/$top.log
  if [ ! -f "$list" ]; then
    echo "FAIL elab $top (no file list $list)" | tee "$out/$top.result"
    return
  fi

  # SYNTHESIS stays undefined, so memories elaborate as their flop models and the
  # clock gate as its latch model. Assertions and the clocking blocks that go with
  # them are skipped because read_slang cannot synthesize concurrent SVA. Hierarchy
  # is kept so the clock-gate latch can be told apart by its module name.
  { time yosys -q -l "$log" -p "read_slang --best-effort-hierarchy --unroll-limit=100000 -U SYNTHESIS --ignore-assertions --ignore-timing -f $list --top $top; \
      hierarchy -check -top $top; proc; write_rtlil $out/$top.il; \
      select -assert-none t:\$*latch* cj_clock_gate*/* %d; \
      flatten; opt_clean; check -assert" > /dev/null 2>&1 || true; } 2> "$out/$top.time"

  # Every step must have run, and neither slang nor the check may report anything
  if grep -q 'Build succeeded: 0 errors, 0 warnings' "$log" && grep -q 'Executing CHECK pass' "$log" \
      && grep -q 'Found and reported 0 problems' "$log" && ! grep -q '^ERROR' "$log"; then
    echo "PASS elab $top"
  else
    echo "FAIL elab $top (see $log)"
  fi | tee "$out/$top.result"
}

if [ "${1:-}" = --one ]; then
  shift
  elab_one "$@"
  exit 0
fi

out=${1:?usage: elab.sh build-folder [jobs]}
export TMPDIR=/tmp

command -v yosys > /dev/null || { echo "elab: yosys not found"; exit 1; }
[ -s rtl/builds.txt ] || { echo "elab: rtl/builds.txt missing or empty"; exit 1; }
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Common leaf cells are elaborated inside the larger builds, or alone while none exists
leaves=" cj_sram_sp cj_rf_1r1w cj_clock_gate cj_reset_sync cj_fifo cj_skid cj_rr_arb cj_age_arb "
mapfile -t all < <(grep -Ev '^\s*(#|$)' rtl/builds.txt)
builds=()
for build in "${all[@]}"; do
  [[ $leaves == *" ${build##*:} "* ]] || builds+=("$build")
done
[ ${#builds[@]} -gt 0 ] || builds=("${all[@]}")

# Timing slices
# make synth reads the slices only when they are timed, so we elaborate them here to catch a port or
# parameter of a unit that changed under them
[ -s syn/slices.f ] || { echo "elab: syn/slices.f missing or empty"; exit 1; }
mapfile -t slices < <(grep -Eo '^syn/cj_syn_[a-z0-9_]+\.sv' syn/slices.f)
[ ${#slices[@]} -gt 0 ] || { echo "elab: no timing slice in syn/slices.f"; exit 1; }
for slice in "${slices[@]}"; do
  builds+=("syn/slices.f:$(basename "$slice" .sv)")
done

# The top builds come last in builds.txt and take longest, so they start first
makefile=$out/elab.mk
{
  printf '.PHONY: all\nall:'
  for ((index = ${#builds[@]} - 1; index >= 0; index--)); do printf ' elab-%s' "${builds[$index]##*:}"; done
  echo
  for build in "${builds[@]}"; do
    printf '.PHONY: elab-%s\nelab-%s:\n\t@scripts/elab.sh --one %s %s %s\n' \
      "${build##*:}" "${build##*:}" "$out" "${build%%:*}" "${build##*:}"
  done
} > "$makefile"
rm -f "$out"/*.result
run_jobs "$makefile" "${2:-$(nproc)}"

passed=$(cat "$out"/*.result 2> /dev/null | grep -c '^PASS elab' || true)
[ "$passed" -eq ${#builds[@]} ]
