#!/usr/bin/env bash
# CPU and wall time of the last lint, test, elab and mutants runs in a build folder
#   scripts/cpu_times.sh [build-folder [count]]
set -euo pipefail
build=${1:-build}
count=${2:-15}

# Build folders are named after the hash of their test.f
declare -A tests_of
while read -r list; do
  key=$(sha1sum < "$list" | cut -c1-12)
  tests_of[$key]="${tests_of[$key]:+${tests_of[$key]},}$(basename "$(dirname "$list")")"
done < <(find dv -name test.f | sort)

# One line per item: phase, wall, user, system, name
items() {
  local file name key index
  for file in "$build"/lint/*.time; do
    [ -f "$file" ] || continue
    echo "lint $(cat "$file") $(basename "$file" .time)"
  done
  for file in "$build"/tests/builds/*/built; do
    [ -f "$file" ] || continue
    key=$(basename "$(dirname "$file")")
    echo "build $(cat "$file") ${tests_of[$key]:-$key}"
  done
  for file in "$build"/tests/*/time*; do
    [ -f "$file" ] || continue
    name=$(basename "$(dirname "$file")")
    index=${file##*/time}
    echo "run $(cat "$file") $name#$index"
  done
  for file in "$build"/elab/*.time; do
    [ -f "$file" ] || continue
    echo "elab $(cat "$file") $(basename "$file" .time)"
  done
  for file in "$build"/mutants/times/*; do
    [ -f "$file" ] || continue
    echo "mutants $(cat "$file") $(basename "$file")"
  done
}

items > "$build/cpu_times.txt"
echo "phase      items   cpu min  longest wall s"
awk '{ cpu[$1] += $3 + $4; n[$1]++; if ($2 > wall[$1]) wall[$1] = $2; total += $3 + $4 }
  END {
    for (p in cpu) printf "%-9s %6d %9.1f %15.0f\n", p, n[p], cpu[p] / 60, wall[p]
    printf "%-9s %6s %9.1f\n", "total", "", total / 60
  }' "$build/cpu_times.txt"
echo
echo "largest items (cpu s, wall s)"
awk '{ printf "%8.0f %7.0f  %s %s\n", $3 + $4, $2, $1, $5 }' "$build/cpu_times.txt" | sort -rn | head -n "$count"
