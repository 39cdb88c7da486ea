#!/usr/bin/env bash
# Generates, compiles and runs every Murphi model under model/
set -euo pipefail
out=${1:-build/model}
mkdir -p "$out"
command -v rumur > /dev/null || { echo "FAIL rumur not found"; exit 1; }

status=0
for model in model/*.m; do
  name=$(basename "$model" .m)
  if ! rumur --threads 2 --deadlock-detection stuck --output "$out/$name.c" "$model" > "$out/$name.gen.log" 2>&1 \
      || ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1; then
    echo "FAIL $name (build, see $out)"
    status=1
    continue
  fi
  start=$(date +%s)
  if timeout 300 "$out/$name" > "$out/$name.log" 2>&1 && grep -q 'No error found' "$out/$name.log"; then
    states=$(grep -Eo '[0-9]+ states' "$out/$name.log" | tail -n 1)
    echo "PASS $name ($states, $(( $(date +%s) - start )) s)"
  else
    echo "FAIL $name (see $out/$name.log)"
    status=1
  fi
done
exit $status
