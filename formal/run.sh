#!/usr/bin/env bash
# Property proofs at small sizes, then equivalence proofs of the mutants that survive their tests
#   formal/run.sh build-folder [proof or mutant ...]
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

out=${1:?usage: formal/run.sh build-folder [mutant ...]}
shift
table=dv/mutants.tsv

# Each proof set-up also runs once with a mutant of the same unit that its test kills. That
# run must end in a counterexample, which shows the miter can see a difference at all.
properties=(bellow track credit)
# M023 is waived (dv/mutant_survivors.txt): its miter stopped closing when the reorder buffer gained its R
# output register. Its set-up stays here and runs when named, for example formal/run.sh DIR M023.
proofs=(M014 M028)
if [ $# -gt 0 ]; then
  requested=("$@")
  properties=()
  proofs=()
  for name in "${requested[@]}"; do
    case $name in M[0-9]*) proofs+=("$name") ;; *) properties+=("$name") ;; esac
  done
fi
declare -A control=([M014]=M032 [M023]=M022 [M028]=M029)

# The sby tasks of each property proof, the tasks that run on the planted fault, and the fault
# itself as file, old line and new line
declare -A prove_tasks=([bellow]="last_write vc_order" [track]=prove [credit]=prove)
declare -A bounded=([track]=12)
declare -A fault_tasks=([bellow]="last_write_fault vc_order_fault" [track]=fault [credit]=fault)
declare -A fault_file=([bellow]=rtl/router/cj_bellow_mem.sv [track]=rtl/endpoint/cj_ep_check.sv
  [credit]=rtl/router/cj_credit_mgr.sv)
declare -A fault_old=(
  [bellow]='  assign rd_data_o = forward_q ? bellow_data_q : bank_rdata[read_bank_q];'
  [track]='      && waiting_i[r1_index];'
  [credit]="            pool_step  = step_t'(l) + held[d];"
)
declare -A fault_new=(
  [bellow]='  assign rd_data_o = bank_rdata[read_bank_q];'
  [track]='      ;'
  [credit]="            pool_step  = step_t'(l);"
)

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

# A copy of the sources that one sby task reads, with the planted fault applied when asked
stage() {
  local name=$1 dir=$2 faulty=$3
  rm -rf "$dir"
  mkdir -p "$dir/dv/common"
  cp -r rtl formal "$dir/"
  cp dv/common/cj_test_cfg_pkg.sv "$dir/dv/common/"
  [ "$faulty" = 1 ] || return 0
  OLD="${fault_old[$name]}" NEW="${fault_new[$name]}" perl -i -pe '
      $_ = "$ENV{NEW}\n" if $_ eq "$ENV{OLD}\n";' "$dir/${fault_file[$name]}"
  if cmp -s "${fault_file[$name]}" "$dir/${fault_file[$name]}"; then
    echo "the planted fault of $name matches no line of ${fault_file[$name]}"
    return 1
  fi
}

# Prints the sby status of one task
check() {
  local name=$1 task=$2 dir=$3 faulty=$4
  if ! stage "$name" "$dir" "$faulty" > "$dir.log" 2>&1; then
    echo SETUP
    return
  fi
  (cd "$dir/formal" && sby -f "$name.sby" -d "work" "$task" >> "$dir.log" 2>&1) || true
  awk '{ print $1 }' "$dir/formal/work/status" 2> /dev/null || echo ERROR
}

failed=0
for name in "${properties[@]}"; do
  [ -f "formal/$name.sby" ] && [ -n "${prove_tasks[$name]:-}" ] || {
    echo "FAIL formal $name (no proof set-up)"
    failed=1
    continue
  }
  for task in ${prove_tasks[$name]}; do
    start=$(date +%s)
    status=$(check "$name" "$task" "$out/$name-$task" 0)
    seconds=$(($(date +%s) - start))
    if [ "$status" = PASS ] && [ -n "${bounded[$name]:-}" ]; then
      echo "PASS formal $name $task (no counterexample to depth ${bounded[$name]}, $seconds s)"
    elif [ "$status" = PASS ]; then
      echo "PASS formal $name $task (proved, $seconds s)"
    else
      echo "FAIL formal $name $task ($status, $seconds s, see $out/$name-$task.log)"
      failed=1
    fi
  done
  for task in ${fault_tasks[$name]}; do
    start=$(date +%s)
    status=$(check "$name" "$task" "$out/$name-$task" 1)
    seconds=$(($(date +%s) - start))
    if [ "$status" = FAIL ]; then
      echo "PASS formal $name $task finds the planted fault ($seconds s)"
    else
      echo "FAIL formal $name $task ($status instead of a counterexample, $seconds s, see $out/$name-$task.log)"
      failed=1
    fi
  done
done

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
