#!/usr/bin/env bash
# Equivalence proofs of the mutants that survive their tests
#   formal/run.sh build-folder [mutant ...]
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

out=${1:?usage: formal/run.sh build-folder [mutant ...]}
shift
table=dv/mutants.tsv

# Each proof set-up also runs once with a mutant of the same unit that its test kills. That
# run must end in a counterexample, which shows the miter can see a difference at all.
proofs=(M014 M023 M028)
[ $# -eq 0 ] || proofs=("$@")
declare -A control=([M014]=M012 [M023]=M022 [M028]=M029)

for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla python3 perl; do
  command -v "$tool" > /dev/null || { echo "FAIL formal (missing tool: $tool)"; exit 1; }
done
[ -f "$table" ] || { echo "FAIL formal (no $table)"; exit 1; }
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Gold is the tree as it is. Gate is a copy with one row of the table applied by the same
# substitution as scripts/mutants.sh, so a row that no longer matches its line fails here.
prepare() {
  local setup=$1 mutant=$2 dir=$3 file line old new
  IFS=$'\t' read -r _ file line old new _ < <(awk -F'\t' -v id="$mutant" '$1 == id' "$table")
  [ -n "${file:-}" ] || { echo "no row $mutant in $table"; return 1; }
  rm -rf "$dir"
  mkdir -p "$dir/gold" "$dir/gate"
  cp -r rtl "$dir/gold/"
  cp -r rtl "$dir/gate/"
  cp formal/cj_formal_cfg_pkg.sv dv/common/cj_test_cfg_pkg.sv "$dir/gold/"
  cp formal/cj_formal_cfg_pkg.sv dv/common/cj_test_cfg_pkg.sv "$dir/gate/"
  OLD="$old" NEW="$new" LINE="$line" perl -i -ne '
      if ($. == $ENV{LINE}) {
        my ($indent, $body) = /^(\s*)(.*?)\s*$/;
        (my $code = $body) =~ s/\s*\/\/.*$//;
        $code eq $ENV{OLD} or exit 3;
        $_ = $indent . $ENV{NEW} . "\n";
      }
      print;' "$dir/gate/$file" || { echo "$mutant: line $line of $file does not match the table"; return 1; }
  if cmp -s "$dir/gold/$file" "$dir/gate/$file"; then
    echo "$mutant: the substitution changed nothing"
    return 1
  fi

  cp "formal/$setup.ys" "formal/$setup.sby" "$dir/"
  (cd "$dir" && yosys -q -l prep.log -s "$setup.ys" > /dev/null)
  if [ -f "formal/$setup.vh" ]; then
    cp "formal/$setup.vh" "$dir/helper.vh"
    python3 formal/harness.py "$dir/design.json" rst_ni "$dir/harness.sv" "$dir/interface.txt" clk_i
  fi
}

# Prints the sby status of one run: PASS, FAIL, UNKNOWN, TIMEOUT or ERROR
prove() {
  local setup=$1 mutant=$2 dir=$3
  if ! prepare "$setup" "$mutant" "$dir" > "$dir.log" 2>&1; then
    echo SETUP
    return
  fi
  (cd "$dir" && sby -f "$setup.sby" >> "$dir.log" 2>&1) || true
  awk '{ print $1 }' "$dir/$setup/status" 2> /dev/null || echo ERROR
}

failed=0
for id in "${proofs[@]}"; do
  [ -n "${control[$id]:-}" ] || { echo "FAIL formal $id (no proof set-up)"; failed=1; continue; }
  start=$(date +%s)
  status=$(prove "$id" "$id" "$out/$id")
  seconds=$(($(date +%s) - start))
  if [ "$status" = PASS ]; then
    echo "PASS formal $id (proved equivalent, $seconds s)"
  else
    echo "FAIL formal $id ($status, $seconds s, see $out/$id.log)"
    failed=1
  fi

  start=$(date +%s)
  status=$(prove "$id" "${control[$id]}" "$out/$id-${control[$id]}")
  seconds=$(($(date +%s) - start))
  if [ "$status" = FAIL ]; then
    echo "PASS formal $id set-up finds ${control[$id]} different ($seconds s)"
  else
    echo "FAIL formal $id set-up on ${control[$id]} ($status instead of a counterexample, $seconds s)"
    failed=1
  fi
done
exit "$failed"
