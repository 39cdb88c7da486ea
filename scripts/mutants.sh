#!/usr/bin/env bash
# One-line RTL faults: draw rows into dv/mutants.tsv, or run every row against its test
#   scripts/mutants.sh draw N FILE_GLOB...
#   scripts/mutants.sh run [build-folder [jobs [seed]]]
set -euo pipefail
# shellcheck source=scripts/jobs.sh
source "$(dirname "$0")/jobs.sh"
table=${MUTANT_TABLE:-dv/mutants.tsv}

# Fault for one line, tried in this fixed order from a start picked by the row number.
# Prints the mutated line, or nothing when no operator applies.
pick_fault() {
  python3 - "$1" "$2" << 'PY'
import re, sys
text, start = sys.argv[1], int(sys.argv[2])
def swap_ternary(s):
    m = re.search(r'\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*;', s)
    return s[:m.start()] + '? ' + m.group(2) + ' : ' + m.group(1) + ';' + s[m.end():] if m else s
def bump_constant(s):
    m = re.search(r"(?<![\w'$])(\d+)(?![\w'])", s)
    return s[:m.start()] + str(int(m.group(1)) + 1) + s[m.end():] if m else s
def flip_bit_literal(s):
    m = re.search(r"1'b([01])", s)
    return s[:m.start()] + "1'b" + str(1 - int(m.group(1))) + s[m.end():] if m else s
def shift_index(s):
    m = re.search(r'\[(\d+)\]', s)
    if not m:
        return s
    value = int(m.group(1))
    return s[:m.start()] + '[' + str(value - 1 if value else 1) + ']' + s[m.end():]
operators = [
    lambda s: s.replace('==', '!=', 1),
    lambda s: s.replace('!=', '==', 1),
    lambda s: s.replace('&&', '||', 1),
    lambda s: s.replace('||', '&&', 1),
    lambda s: re.sub(r'(?<=[\w)\]] )<(?=\s)', '<=', s, 1),
    lambda s: re.sub(r'~(?=[\w(])', '', s, 1),
    lambda s: re.sub(r'!(?=[\w(])', '', s, 1),
    swap_ternary,
    flip_bit_literal,
    bump_constant,
    shift_index,
    lambda s: re.sub(r'(?<=\s)\+(?=\s)', '-', s, 1),
    lambda s: re.sub(r'(?<=\s)&(?=\s)', '|', s, 1),
]
for step in range(len(operators)):
    mutated = operators[(start + step) % len(operators)](text)
    if mutated != text:
        print(mutated)
        break
PY
}

# Lines worth mutating, as file<TAB>line<TAB>kind<TAB>text. Assertions, macro wrappers,
# generate conditions, declarations and instances are left out. Conditions and state updates count as control logic.
candidates() {
  awk -v OFS='\t' '
    FNR == 1 { skip = 0 }
    /`ifn?def SYNTHESIS/ { skip = 1 }
    skip && /`(else|endif)/ { skip = 0; next }
    skip || /begin : / { next }
    {
      text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]*\/\/.*$/, "", text)
      if (text ~ /^(if|else if) \(/ || text ~ /^assign / || text ~ /^[A-Za-z_][][A-Za-z_0-9.]* *(<=|=) .*;$/) {
        control = (text ~ /(^if|^else if|\?|==|!=|&&|\|\||_q <=)/)
        print FILENAME, FNR, (control ? "control" : "data"), text
      }
    }
  ' "$@"
}

draw() {
  local count=$1
  shift
  local files=()
  for pattern in "$@"; do
    for file in $pattern; do
      [ -f "$file" ] || { echo "mutants: no file $file"; exit 1; }
      files+=("$file")
    done
  done
  if [ ! -f "$table" ]; then
    {
      echo "# Deliberate one-line RTL bugs (mutants). The named test must catch each one."
      echo "# scripts/mutants.sh run applies every row to a copy of the repository, never to the tree."
      printf 'id\tfile\tline\told\tnew\ttest\n'
    } > "$table"
  fi

  # Draw without repeating a line already in the table
  local pool
  pool=$(mktemp)
  candidates "${files[@]}" | while IFS=$'\t' read -r file line kind text; do
    grep -q "^[^#]*	$file	$line	" "$table" || printf '%s\t%s\t%s\t%s\n' "$file" "$line" "$kind" "$text"
  done > "$pool"
  local half=$(((count + 1) / 2))
  local next
  next=$(awk -F'\t' '/^M[0-9]+\t/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")
  for kind in control data; do
    local wanted=$half
    [ "$kind" = data ] && wanted=$((count - half))
    grep -P "\t$kind\t" "$pool" | shuf --random-source=<(yes cluj-dfr-mutants) > "$pool.drawn" || true
    while [ "$wanted" -gt 0 ] && IFS=$'\t' read -r file line _ text; do
      local mutated module test
      mutated=$(pick_fault "$text" "$next")
      [ -n "$mutated" ] || continue
      module=$(basename "$file" .sv)
      test=$(grep -rlw --include="*.sv" "$module" dv | sort | head -n 1 | xargs -r dirname | xargs -r basename || true)
      printf 'M%03d\t%s\t%s\t%s\t%s\t%s\n' "$next" "$file" "$line" "$text" "$mutated" "${test:--}" >> "$table"
      echo "added M$(printf '%03d' "$next") $file:$line ($kind)"
      next=$((next + 1))
      wanted=$((wanted - 1))
    done < "$pool.drawn"
  done
  rm -f "$pool" "$pool.drawn"
}

# One mutant in its own copy of the tree, built and run with every line of its test
run_one() {
  local out=$1 id=$2 seed=$3 file line old new test TIMEFORMAT='%R %U %S'
  IFS=$'\t' read -r _ file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  local copy=$out/trees/$id result
  rm -rf "$copy" "$out/runs/$id"
  cp -r "$out/tree" "$copy"
  if ! OLD="$old" NEW="$new" LINE="$line" perl -i -ne '
      if ($. == $ENV{LINE}) {
        my ($indent, $body) = /^(\s*)(.*?)\s*$/;
        (my $code = $body) =~ s/\s*\/\/.*$//;
        $code eq $ENV{OLD} or exit 3;
        $_ = $indent . $ENV{NEW} . "\n";
      }
      print;' "$copy/$file"; then
    result="line-gone"
  else
    # A build error or a wall-clock time-out is never a kill. Only a failing run,
    # which includes the testbench's cycle watchdog, kills the mutant. A listed run that
    # fails with its shortfall alone is no kill here, and report() decides it against the baseline.
    { time (cd "$copy" && MUTANT_RUNS=1 scripts/run_tests.sh "$out/runs/$id" 1 "$seed" "$test" > "$out/$id.log" 2>&1) || true; } 2> "$out/times/$id"
    if grep -q '(build' "$out/$id.log"; then
      result="no-build"
    elif grep -q 'wall-clock timeout' "$out/$id.log"; then
      result="timeout"
    elif grep -q '^FAIL' "$out/$id.log"; then
      result="killed"
    elif grep -Eq '^(PASS|XFAIL)' "$out/$id.log"; then
      result="survived"
    else
      result="no-run"
    fi
  fi
  rm -rf "$copy" "$out/runs/$id"
  printf '%s\t%s\t%s:%s\t%s\n' "$result" "$id" "$file" "$line" "$test" > "$out/results/$id"
}

# The unchanged tree against one test
run_base() {
  local out=$1 test=$2 seed=$3 TIMEFORMAT='%R %U %S'
  { time (cd "$out/tree" && scripts/run_tests.sh "$out/base/$test" 1 "$seed" "$test" > "$out/base/$test.log" 2>&1) || true; } 2> "$out/times/base-$test"
}

# Fresh copy of the tree for the mutants. Build folders stay out of it, or every
# mutant would copy them again.
prepare() {
  local out=$1 root
  root=$(pwd)
  rm -rf "$out/tree" "$out/trees" "$out/runs" "$out/base" "$out/results" "$out/times"
  mkdir -p "$out/tree" "$out/trees" "$out/base" "$out/results" "$out/times"
  tar -C "$root" --exclude='./build*' --exclude=./.git --exclude="./$(dirname "${out#"$root"/}")" -cf - . \
    | tar -C "$out/tree" -xf -
}

# Writes the mutant jobs as a makefile. Each test first runs on the unchanged tree, and
# its mutants follow once that build is done, so the shared compiler cache holds the
# unchanged objects and a mutant recompiles only the C++ files its line changes. A test
# that make test runs in the same make (test_out and the tests after it) is not run again.
# Its mutants wait for make test's build and take its results as their baseline.
plan() {
  local out=$1 seed=$2 test_out=${3:-}
  shift 3
  local tested=" $* " rows tests test dir key makefile=$out/mutants.mk
  declare -A cost after
  rows=$(awk -F'\t' '/^M[0-9]+\t/ { print $1 "\t" $6 }' "$table")
  tests=$(cut -f2 <<< "$rows" | sort -u)
  : > "$out/base.txt"
  for test in $tests; do
    dir=$(dirname "$(find dv -path "*/$test/test.f" | head -n 1)")
    cost[$test]=0
    [ -f "$dir/test.f" ] && cost[$test]=$(list_bytes "$dir/test.f")
    if [ -n "$test_out" ] && [[ $tested == *" $test "* ]] && [ -f "$dir/test.f" ]; then
      key=$(sha1sum < "$dir/test.f" | cut -c1-12)
      after[$test]=$test_out/builds/$key/stamp
      printf '%s\t%s\n' "$test" "$test_out/summary.txt" >> "$out/base.txt"
    else
      after[$test]=base-$test
      printf '%s\t%s\n' "$test" "$out/base/$test/summary.txt" >> "$out/base.txt"
    fi
  done
  {
    printf '.PHONY: all\nall: '
    for test in $tests; do
      [ "${after[$test]}" = "base-$test" ] || continue
      echo "${cost[$test]} base-$test"
    done | sort -rn | cut -d' ' -f2 | tr '\n' ' '
    while IFS=$'\t' read -r id test; do echo "${cost[$test]} $id"; done <<< "$rows" \
      | sort -k1,1rn -k2,2 | cut -d' ' -f2 | tr '\n' ' '
    echo
    for test in $tests; do
      [ "${after[$test]}" = "base-$test" ] || continue
      printf '.PHONY: base-%s\nbase-%s:\n\t+@scripts/mutants.sh --base %s %s %s\n' "$test" "$test" "$out" "$test" "$seed"
    done
    while IFS=$'\t' read -r id test; do
      printf '.PHONY: %s\n%s: %s\n\t+@scripts/mutants.sh --one %s %s %s\n' "$id" "$id" "${after[$test]}" "$out" "$id" "$seed"
    done <<< "$rows"
  } > "$makefile"
}

# True when a listed run that passes on the unchanged tree showed its shortfall under the mutant
listed_pass_lost() {
  local summary=$1 log=$2 run
  while read -r run; do
    grep -qxF "PASS $run (listed in dv/expected_fail.txt)" "$summary" && return 0
  done < <(sed -n 's/^XFAIL \(.*\) (its listed shortfall only, see .*)$/\1/p' "$log")
  return 1
}

# Results of every row. A mutant counts only if its test ran on the unchanged tree with every
# run passing or failing with its listed shortfall alone, or a kill would mean nothing.
report() {
  local out=$1 id test summary result
  declare -A base
  while IFS=$'\t' read -r test summary; do base[$test]=$summary; done < "$out/base.txt"
  while IFS=$'\t' read -r id test; do
    summary=${base[$test]:-}
    if ! grep -Eq "^(PASS|XFAIL) $test( |$)" "$summary" 2> /dev/null || grep -Eq "^FAIL $test( |$)" "$summary"; then
      printf 'baseline-fail\t%s\t-\t%s\n' "$id" "$test"
    elif ! result=$(cat "$out/results/$id" 2> /dev/null); then
      printf 'no-run\t%s\t-\t%s\n' "$id" "$test"
    elif [[ $result == survived* ]] && listed_pass_lost "$summary" "$out/$id.log"; then
      echo "killed${result#survived}"
    else
      echo "$result"
    fi
  done < <(awk -F'\t' '/^M[0-9]+\t/ { print $1 "\t" $6 }' "$table") > "$out/results.txt"

  # Survivors already in the known-issues list are reported but do not fail the run
  local known=dv/mutant_survivors.txt listed=0
  if [ -f "$known" ]; then
    while read -r id _; do
      [[ $id =~ ^M[0-9]+$ ]] || continue
      if grep -q "^survived	$id	" "$out/results.txt"; then
        sed -i "s/^survived	$id	/survived-listed	$id	/" "$out/results.txt"
        listed=$((listed + 1))
      fi
    done < "$known"
  fi
  [ "$listed" -gt 0 ] && echo "$listed survivors are listed in $known"
  sort -k2 "$out/results.txt"

  local killed survived broken other
  killed=$(grep -c '^killed' "$out/results.txt" || true)
  survived=$(grep -c '^survived	' "$out/results.txt" || true)
  broken=$(grep -c '^no-build' "$out/results.txt" || true)
  other=$(grep -Evc '^(killed|survived|survived-listed|no-build)	' "$out/results.txt" || true)
  echo "$killed killed, $survived survived, $broken no-build, $other not run"
  [ "$survived" -eq 0 ] && [ "$broken" -eq 0 ] && [ "$other" -eq 0 ] && [ "$killed" -gt 0 ]
}

run() {
  local out=${1:-build/mutants} jobs=${2:-$(nproc)} seed=${3:-1}
  [ -f "$table" ] || { echo "mutants: no $table"; exit 1; }
  mkdir -p "$out"
  out=$(cd "$out" && pwd)
  prepare "$out"
  plan "$out" "$seed" ""
  run_jobs "$out/mutants.mk" "$jobs"
  report "$out"
}

case ${1:-} in
  --one)
    shift
    run_one "$@"
    ;;
  --base)
    shift
    run_base "$@"
    ;;
  draw)
    shift
    [ $# -ge 2 ] || { echo "usage: mutants.sh draw N FILE_GLOB..."; exit 1; }
    draw "$@"
    ;;
  run)
    shift
    run "$@"
    ;;
  plan)
    shift
    [ -f "$table" ] || { echo "mutants: no $table"; exit 1; }
    out=$(mkdir -p "$1" && cd "$1" && pwd)
    shift
    prepare "$out"
    plan "$out" "$@"
    ;;
  report)
    shift
    report "$@"
    ;;
  *)
    run "$@"
    ;;
esac
