#!/usr/bin/env bash
# Builds and runs the named tests; prints one line per run and a closing count.
set -u
out=$1; jobs=$2; seed=$3; shift 3
mkdir -p "$out"

run_one() {
  local name=$1 out=$2 seed=$3
  local dir; dir=$(dirname "$(find dv -path "*/$name/test.f" | head -n 1)")
  local work=$out/$name
  mkdir -p "$work"
  # C++ at -O0 by default: the flattened 512-flit ports compile in about a minute instead of twenty
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -O2 --top-module tb -j "${BUILD_JOBS:-4}" \
      -MAKEFLAGS "OPT_FAST=${CXX_OPT:--O0} OPT_SLOW=${CXX_OPT:--O0}" \
      -f "$dir/test.f" --Mdir "$work/obj" -o sim > "$work/build.log" 2>&1; then
    echo "FAIL $name (build, see $work/build.log)"
    return
  fi
  local args=("")
  [ -f "$dir/run.args" ] && mapfile -t args < <(grep -v '^\s*#' "$dir/run.args" | grep -v '^\s*$')
  local index=0
  for line in "${args[@]}"; do
    local log=$work/run$index.log
    # shellcheck disable=SC2086
    local status=0
    timeout 1200 "$work/obj/sim" +verilator+rand+reset+2 +verilator+seed+$((seed + index)) $line > "$log" 2>&1 || status=$?
    if [ "$status" -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -Eq '%Error|%Fatal|Assertion failed' "$log"; then
      echo "PASS $name $line"
    elif [ "$status" -eq 124 ]; then
      echo "FAIL $name $line (wall-clock timeout, see $log)"
    else
      echo "FAIL $name $line (see $log)"
    fi
    index=$((index + 1))
  done
}
export -f run_one

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one {} '"$out $seed" | tee "$out/summary.txt"
passed=$(grep -c '^PASS' "$out/summary.txt")
failed=$(grep -c '^FAIL' "$out/summary.txt")
expected_fail=0
if [ -f dv/expected_fail.txt ]; then
  while read -r line; do
    [ -z "$line" ] && continue
    case "$line" in \#*) continue ;; esac
    if grep -q "^FAIL $line" "$out/summary.txt"; then expected_fail=$((expected_fail + 1)); fi
  done < dv/expected_fail.txt
fi
[ "$expected_fail" -gt 0 ] && echo "$expected_fail runs failed as listed in dv/expected_fail.txt"
echo "$passed passed, $((failed - expected_fail)) failed"
[ "$passed" -gt 0 ] && [ "$((failed - expected_fail))" -eq 0 ]
