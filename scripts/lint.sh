#!/usr/bin/env bash
# Lints every build of rtl/builds.txt with Verilator -Wall and slang, all at once
#   scripts/lint.sh OUT JOBS
set -u
# shellcheck source=scripts/jobs.sh
source "$(dirname "$0")/jobs.sh"

# One tool on one build; prints its result and any message but the Verilator report
lint_one() {
  local out=$1 tool=$2 list=$3 top=$4 status=0 TIMEFORMAT='%R %U %S'
  local log=$out/$top.$tool.log
  {
    time case $tool in
      verilator) verilator --lint-only -Wall --timing -f "$list" --top-module "$top" --Mdir "$out/$top.obj" > "$log" 2>&1 || status=$? ;;
      slang) slang --error-limit=50 -f "$list" --top "$top" -q > "$log" 2>&1 || status=$? ;;
    esac
  } 2> "$out/$top.$tool.time"
  rm -rf "$out/$top.obj"
  {
    if [ "$status" -eq 0 ]; then
      echo "PASS lint $tool $top"
    else
      echo "FAIL lint $tool $top ($list, see $log)"
    fi
    grep -v '^- V' "$log"
  } > "$out/$top.$tool.result"
  cat "$out/$top.$tool.result"
}

if [ "${1:-}" = --one ]; then
  shift
  lint_one "$@"
  exit 0
fi

out=${1:-build/lint}; jobs=${2:-$(nproc)}
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -f "$out"/*.result
mapfile -t builds < <(grep -Ev '^\s*(#|$)' rtl/builds.txt)
[ ${#builds[@]} -gt 0 ] || { echo "FAIL lint (rtl/builds.txt missing or empty)"; exit 1; }

# Largest file lists first, and the later of two builds on one list first, because
# builds.txt names the tops from the leaves up
ordered=$(for index in "${!builds[@]}"; do
  build=${builds[$index]}
  list=${build%%:*}
  size=0
  [ -f "$list" ] && size=$(list_bytes "$list")
  echo "$size $index $build"
done | sort -k1,1nr -k2,2nr | cut -d' ' -f3)

makefile=$out/lint.mk
{
  printf '.PHONY: all\nall:'
  for build in $ordered; do printf ' verilator-%s slang-%s' "${build##*:}" "${build##*:}"; done
  echo
  for build in $ordered; do
    for tool in verilator slang; do
      printf '.PHONY: %s-%s\n%s-%s:\n\t@scripts/lint.sh --one %s %s %s %s\n' \
        "$tool" "${build##*:}" "$tool" "${build##*:}" "$out" "$tool" "${build%%:*}" "${build##*:}"
    done
  done
} > "$makefile"
run_jobs "$makefile" "$jobs"

failed=$(cat "$out"/*.result 2> /dev/null | grep -c '^FAIL lint')
passed=$(cat "$out"/*.result 2> /dev/null | grep -c '^PASS lint')
echo "lint: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -eq $((2 * ${#builds[@]})) ]
