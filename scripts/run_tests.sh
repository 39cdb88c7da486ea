#!/usr/bin/env bash
# Builds and runs the named tests; prints one line per run and a closing count
#   scripts/run_tests.sh OUT JOBS SEED TEST...
set -u
# shellcheck source=scripts/jobs.sh
source "$(dirname "$0")/jobs.sh"

# Verilate and compile one configuration. The C++ make is a sub-make of the
# scheduler, so its compiles share the scheduler's job slots.
build_config() {
  local dir=$1 list=$2 TIMEFORMAT='%R %U %S'
  rm -rf "$dir/obj" "$dir/built"
  mkdir -p "$dir"

  # Hierarchical builds take several GB, so checkouts that share a machine can queue
  # them on one lock file. The lock is held until the build's last process exits.
  if [ -n "${BUILD_LOCK:-}" ] && grep -q -- '--hierarchical' "$list"; then
    exec 9> "$BUILD_LOCK"
    flock 9
  fi
  { time verilate_and_compile "$dir" "$list" > "$dir/build.log" 2>&1; } 2> "$dir/time" && mv "$dir/time" "$dir/built"
}

# C++ at -O0 by default: the flattened 512-flit ports compile in about a minute instead of twenty.
# The slow half gets a define of its own so that its precompiled header has a different cache key
# from the fast one. With equal keys the two compiles race, the cache keeps one header for both,
# and the next build of the configuration then misses on every file of the other half.
# Every build carries line and branch coverage and the cover points of dv/common/cj_cover.sv,
# so the runs of make test are also the runs that make coverage merges.
verilate_and_compile() {
  local dir=$1 list=$2 makeflags coverage="--coverage-line --coverage-user --no-coverage-toggle"
  local cover="dv/common/cj_cover.vlt dv/common/cj_cover.sv"
  makeflags=$(sed -n 's/^-MAKEFLAGS[[:space:]]\+//p' "$list")
  if uncovered "$(basename "$(dirname "$list")")"; then
    coverage=""
    cover=""
  fi
  # shellcheck disable=SC2086
  verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -O2 --top-module tb \
      --output-split 4000 --output-split-cfuncs 4000 --output-groups 0 $coverage \
      -f "$list" $cover --Mdir "$dir/obj" -o sim \
    && make -C "$dir/obj" -f Vtb.mk OBJCACHE="$(command -v ccache || true)" \
      OPT_FAST="${CXX_OPT:--O0}" OPT_SLOW="${CXX_OPT:--O0} -DCJ_SLOW_HALF" $makeflags
}

# True for a test that dv/coverage_exclusions.txt builds without coverage
uncovered() {
  grep -Eq "^test[[:space:]]+$1[[:space:]]" dv/coverage_exclusions.txt 2> /dev/null
}

# One line of run.args against its configuration's binary
run_test() {
  local out=$1 dir=$2 name=$3 index=$4 seed=$5
  local work=$out/$name line log shortfall status=0 TIMEFORMAT='%R %U %S'
  mkdir -p "$work"
  line=$(run_lines "$name" | sed -n "$((index + 1))p")
  log=$work/run$index.log

  # A broken build is reported once, by the first run
  if [ ! -f "$dir/built" ]; then
    [ "$index" -eq 0 ] && echo "FAIL $name (build, see $dir/build.log)" | tee "$work/result$index"
    return
  fi

  # A mutant stops at its first kill
  if [ -n "${MUTANT_RUNS:-}" ] && [ -f "$out/killed" ]; then
    echo "SKIP $name $line (an earlier run failed)" | tee "$work/result$index"
    return
  fi

  # The run's process ID is kept while it runs, so that a mutant's first failing run can stop
  # the others. The wall-clock limit only guards against a stuck process, because the cycle
  # watchdogs catch a hang, and the longest group run takes about 20 minutes under a full CI load.
  # shellcheck disable=SC2086
  {
    time {
      timeout 2400 "$dir/obj/sim" +verilator+rand+reset+2 +verilator+seed+$((seed + index)) \
        +verilator+coverage+file+"$work/coverage$index.dat" $line > "$log" 2>&1 &
      echo $! > "$work/pid$index"
      wait $!
    }
  } 2> "$work/time$index" || status=$?
  rm -f "$work/pid$index"
  shortfall=$(shortfall_of "$name $line")
  if [ "$status" -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -Eq '%Error|%Fatal|Assertion failed' "$log"; then
    echo "PASS $name $line${shortfall:+ (listed in dv/expected_fail.txt)}"
  elif [ "$status" -eq 124 ]; then
    echo "FAIL $name $line (wall-clock timeout, see $log)"
  elif [ -n "${MUTANT_RUNS:-}" ] && [ "$status" -eq 143 ] && [ -f "$out/killed" ]; then
    echo "SKIP $name $line (stopped, an earlier run failed)"
  elif [ -n "$shortfall" ] && shortfall_only "$log" "$status" "$shortfall"; then
    echo "XFAIL $name $line (its listed shortfall only, see $log)"
  else
    if [ -n "${MUTANT_RUNS:-}" ]; then
      touch "$out/killed"
      cat "$work"/pid* 2> /dev/null | xargs -r kill 2> /dev/null
    fi
    echo "FAIL $name $line${shortfall:+ (listed, but not with its shortfall alone)} (see $log)"
  fi | tee "$work/result$index"
}

# Shortfall pattern of a run in dv/expected_fail.txt, whose lines are "test plusargs<TAB>pattern"
shortfall_of() {
  local run pattern
  [ -f dv/expected_fail.txt ] || return 0
  while IFS=$'\t' read -r run pattern; do
    case "$run" in '' | \#*) continue ;; esac
    if [ "$run" = "$1" ]; then
      echo "$pattern"
      return
    fi
  done < dv/expected_fail.txt
}

# True when a failed run shows its listed shortfall and nothing else. It must end normally with
# "TEST FAILED: N errors" and print exactly N error lines, every one matching the pattern. A watchdog,
# an assertion, a crash or more errors than the testbench prints all break one of these.
shortfall_only() {
  local log=$1 status=$2 pattern=$3 errors printed matched
  [ "$status" -eq 0 ] || return 1
  ! grep -Eq '%Error|%Fatal|Assertion failed' "$log" || return 1
  errors=$(sed -n 's/^TEST FAILED: \([0-9]\+\) errors$/\1/p' "$log")
  [[ $errors =~ ^[1-9][0-9]*$ ]] || return 1
  printed=$(grep -c '^ERROR \[' "$log")
  matched=$(grep -Ec "^ERROR \[[^]]*\] ($pattern)" "$log")
  [ "$printed" -eq "$errors" ] && [ "$matched" -eq "$errors" ]
}

# True when a run ("test plusargs") starts with a line of a list such as dv/long_runs.txt
listed() {
  local entry
  [ -f "$1" ] || return 1
  while read -r entry; do
    case "$entry" in '' | \#*) continue ;; esac
    [[ "$2" == "$entry"* ]] && return 0
  done < "$1"
  return 1
}

test_dir() {
  dirname "$(find dv -path "*/$1/test.f" | head -n 1)"
}

# Plusargs of every run, one line each; a test without run.args runs once with none
run_lines() {
  local dir; dir=$(test_dir "$1")
  if [ -f "$dir/run.args" ]; then
    grep -v '^\s*#' "$dir/run.args" | grep -v '^\s*$'
  else
    echo ""
  fi
}

# Run indices of a test, the runs of dv/long_runs.txt first, so that the longest runs
# are not left to the end of a long build's queue. Seeds still follow run.args order.
run_indices() {
  local line index=0 first=() rest=()
  while IFS= read -r line; do
    if listed dv/long_runs.txt "$1 $line"; then
      first+=("$index")
    else
      rest+=("$index")
    fi
    index=$((index + 1))
  done < <(run_lines "$1")
  printf '%s\n' "${first[@]}" "${rest[@]}" | grep .
}

case ${1:-} in
  --build)
    shift
    build_config "$@"
    exit 0
    ;;
  --run)
    shift
    run_test "$@"
    exit 0
    ;;
esac

out=$1; jobs=$2; seed=$3; shift 3
mkdir -p "$out"
out=$(cd "$out" && pwd)
mutants=${MUTANTS:-}
unset MUTANTS
rm -f "$out"/*/result* "$out"/*/time* "$out"/*/coverage*.dat "$out/summary.txt"

# Tests with equal test.f files share one build, named after the list's hash
declare -A config_of cost_of
for name in "$@"; do
  dir=$(test_dir "$name")
  if [ "$dir" = . ]; then
    echo "FAIL $name (no dv/**/$name/test.f)"
    mkdir -p "$out/$name" && echo "FAIL $name (no test.f)" > "$out/$name/result0"
    continue
  fi
  key=$(sha1sum < "$dir/test.f" | cut -c1-12)
  config_of[$name]=$key
  [ -n "${cost_of[$key]:-}" ] || cost_of[$key]="$(list_bytes "$dir/test.f") $dir/test.f"
done

# Largest builds first, then the runs of the largest builds, so the long group build and
# its runs start at once and the small runs fill the slots around them
order=$(for index in $(seq 1 $#); do
  name=${!index}
  [ -n "${config_of[$name]:-}" ] || continue
  cost=${cost_of[${config_of[$name]}]}
  echo "${cost%% *} $index $name"
done | sort -k1,1rn -k2,2n | cut -d' ' -f3)
makefile=$out/tests.mk
{
  echo ".PHONY: all"
  printf 'all:'
  for key in "${!cost_of[@]}"; do
    echo "${cost_of[$key]%% *} $key"
  done | sort -rn | while read -r _ key; do printf ' %s' "$out/builds/$key/stamp"; done
  for name in $order; do
    run_indices "$name" | while read -r index; do printf ' run-%s-%d' "$name" "$index"; done
  done
  echo
  for key in "${!cost_of[@]}"; do
    printf '%s:\n\t+@scripts/run_tests.sh --build %s %s\n\ttouch $@\n' \
      "$out/builds/$key/stamp" "$out/builds/$key" "${cost_of[$key]#* }"
  done
  for name in $order; do
    count=$(run_lines "$name" | wc -l)
    for ((index = 0; index < count; index++)); do
      printf '.PHONY: run-%s-%d\nrun-%s-%d: %s\n\t@scripts/run_tests.sh --run %s %s %s %d %s\n' \
        "$name" "$index" "$name" "$index" "$out/builds/${config_of[$name]}/stamp" \
        "$out" "$out/builds/${config_of[$name]}" "$name" "$index" "$seed"
    done
  done

  # The mutants join this make after every test run, and take these builds and results
  # as their baseline
  if [ -n "$mutants" ]; then
    scripts/mutants.sh plan "$mutants" "$seed" "$out" $order >&2 || { echo "FAIL mutants (no plan)" >&2; exit 1; }
    echo "include $(cd "$mutants" && pwd)/mutants.mk"
  fi
} > "$makefile"
rm -f "$out"/builds/*/stamp

run_jobs "$makefile" "$jobs"

# Results in test and run order. A run that left no result counts as a failure.
for name in "$@"; do
  if [ -z "${config_of[$name]:-}" ] || [ ! -f "$out/builds/${config_of[$name]}/built" ]; then
    cat "$out/$name/result0" 2> /dev/null || echo "FAIL $name (no result)"
    continue
  fi
  mapfile -t lines < <(run_lines "$name")
  [ ${#lines[@]} -gt 0 ] || echo "FAIL $name (no runs in run.args)"
  for index in "${!lines[@]}"; do
    cat "$out/$name/result$index" 2> /dev/null || echo "FAIL $name ${lines[$index]} (no result)"
  done
done > "$out/summary.txt"

# A line of the list without its pattern would never match, so it fails here instead
if [ -f dv/expected_fail.txt ]; then
  grep -Ev '^(#|$)' dv/expected_fail.txt | grep -Pv '^[^\t]+\t[^\t]+$' \
    | sed 's/^/FAIL dv\/expected_fail.txt (no shortfall pattern): /' | tee -a "$out/summary.txt"
fi
passed=$(grep -c '^PASS' "$out/summary.txt")
failed=$(grep -c '^FAIL' "$out/summary.txt")
expected_fail=$(grep -c '^XFAIL' "$out/summary.txt")
listed_passed=$(grep -c '^PASS .*(listed in dv/expected_fail.txt)$' "$out/summary.txt")
[ "$expected_fail" -gt 0 ] && echo "$expected_fail runs failed with only the shortfall listed in dv/expected_fail.txt"
[ "$listed_passed" -gt 0 ] && echo "$listed_passed runs listed in dv/expected_fail.txt passed"
echo "$passed passed, $failed failed"
status=0
[ "$passed" -gt 0 ] && [ "$failed" -eq 0 ] || status=1
if [ -n "$mutants" ]; then
  scripts/mutants.sh report "$mutants" || status=1
fi
exit "$status"
