#!/usr/bin/env bash
# Runs the built tests in parallel, each on its fixed seed, and prints the closing count.
# With --coverage, the coverage report of the runs comes just ahead of that count.
# --run-only runs the tests and prints nothing, and --report-only reports on earlier runs.
# A top-level test named with plusargs (top/NAME+ARG) runs with them, as one part of NAME.
# Usage: dv/run_tests.sh [--coverage PERCENT] [--run-only | --report-only] BUILD_DIR TEST...
set -u
coverage_min=
mode=all
while [ $# -gt 0 ]; do
  case $1 in
    --coverage) coverage_min=$2; shift 2 ;;
    --run-only | --report-only) mode=${1#--}; shift ;;
    *) break ;;
  esac
done
build=$(cd "$1" && pwd)
shift
root=$(cd "$(dirname "$0")/.." && pwd)
seeds=$root/dv/tests/cases/seeds.txt
known=$root/dv/known_issues.txt
mkdir -p "$build/logs"

run_one() {
  local test=$1 log=$build/logs/${1//\//_}.log
  local base=${1%%+*} seed
  local -a cmd
  case $test in
    model/*) cmd=("$build/$test") ;;
    *)
      seed=$(awk -v t="${base#top/}" '$1 == t { print $2 }' "$seeds")
      if [ -z "$seed" ]; then
        echo "no seed for ${base#top/} in dv/tests/cases/seeds.txt" > "$log"
        echo 1 > "$log.status"
        return
      fi
      case $test in
        top/*) cmd=("$build/top/sim" "+test=${base#top/}") ;;
        *) cmd=("$build/unit/$test/sim") ;;
      esac
      cmd+=("+verilator+seed+$seed" "+verilator+rand+reset+2")
      [ "$base" = "$test" ] || cmd+=("+${test#*+}")
      ;;
  esac
  # Counts of an earlier run must not stand in for a run that writes none
  export DHK_COVERAGE_FILE=${log%.log}.dat
  rm -f "$DHK_COVERAGE_FILE"
  # The limit leaves room for the random job mixes, which share the cores with the mutant
  # builds in make ci
  local TIMEFORMAT='%U %S'
  { time (cd "$root" && timeout 3600 "${cmd[@]}" > "$log" 2>&1); } 2> "$log.cpu"
  echo $? > "$log.status"
}
export -f run_one
export build root seeds

# A log of an earlier run must not stand in for a run that did not happen
if [ $mode != report-only ]; then
  for test in "$@"; do
    rm -f "$build/logs/${test//\//_}.log" "$build/logs/${test//\//_}.log.status" "$build/logs/${test//\//_}.log.cpu"
  done
  printf '%s\n' "$@" | xargs -P "${TEST_JOBS:-$(nproc)}" -I{} bash -c 'run_one "$@"' _ {}
fi
[ $mode != run-only ] || exit 0

passed=0
failed=0
unexpected=0
listed() { awk -v t="$1" '$1 == t { found = 1 } END { exit !found }' "$known"; }

for test in "$@"; do
  log=$build/logs/${test//\//_}.log
  status=$(cat "$log.status" 2> /dev/null || echo missing)
  verdict=$(tail -n 1 "$log" 2> /dev/null)
  name=${test%%+*}
  name=${name##*/}
  case_lines=$(grep -E "^(PASS|FAIL) $name:[^ ]+$" "$log" 2> /dev/null)

  # A test split into cases is judged case by case. It must still reach its closing line.
  if [ -n "$case_lines" ]; then
    case_failed=0
    while read -r result name; do
      if [ "$result" = PASS ]; then
        passed=$((passed + 1))
        if listed "$name"; then
          echo "PASS $name (listed in dv/known_issues.txt, remove its line)"
        else
          echo "PASS $name"
        fi
      else
        failed=$((failed + 1))
        case_failed=$((case_failed + 1))
        if listed "$name"; then
          echo "FAIL $name (known issue, see dv/known_issues.txt)"
        else
          echo "FAIL $name (log $log)"
          unexpected=$((unexpected + 1))
        fi
      fi
    done <<< "$case_lines"
    if [ "$verdict" != PASS ] && [ "$verdict" != FAIL ] || { [ "$verdict" = FAIL ] && [ $case_failed -eq 0 ]; } ||
      { [ "$verdict" = PASS ] && [ "$status" != 0 ]; }; then
      echo "FAIL $name (exit $status without a closing verdict that matches its cases, log $log)"
      tail -n 15 "$log" | sed 's/^/    /'
      failed=$((failed + 1))
      unexpected=$((unexpected + 1))
    fi
    continue
  fi

  # A part of a test must run cases
  if [ "$status" = 0 ] && [ "$verdict" = PASS ] && [ "${test%%+*}" = "$test" ]; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name (exit $status, log $log)"
    tail -n 15 "$log" | sed 's/^/    /'
    failed=$((failed + 1))
    unexpected=$((unexpected + 1))
  fi
done

# CPU TIME
# User and system seconds of the runs, so that the cost of the stage can be read on a shared
# machine
cpu_sum() {
  local test
  for test in "$@"; do
    cat "$build/logs/${test//\//_}.log.cpu" 2> /dev/null
  done | awk '{ sum += $1 + $2 } END { printf "%.0f", sum }'
}
top_runs=()
unit_runs=()
for test in "$@"; do
  if [[ $test == top/* ]]; then top_runs+=("$test"); else unit_runs+=("$test"); fi
done
echo "CPU seconds: top-level runs $(cpu_sum "${top_runs[@]}"), unit and model runs $(cpu_sum "${unit_runs[@]}")"

# COVERAGE
# The model tests contain no RTL and write no counts.
coverage_failed=0
if [ -n "$coverage_min" ]; then
  rtl_tests=()
  for test in "$@"; do
    [[ $test == model/* ]] || rtl_tests+=("$test")
  done
  "$root/dv/coverage/report.sh" "$build" "$coverage_min" "${rtl_tests[@]}" || coverage_failed=1
fi

echo "$passed passed, $failed failed"
[ $unexpected -eq 0 ] && [ $((passed + failed)) -gt 0 ] && [ $coverage_failed -eq 0 ]
