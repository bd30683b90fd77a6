#!/usr/bin/env bash
# Applies each row of the mutant table and of the test-bug table to its own copy of the tree
# and runs the row's test. The copy takes every object of SHARED_BUILD whose inputs it leaves
# unchanged, so that its build compiles only what the mutation touched.
# MUTANT_ROWS, a regular expression, runs only the rows whose id it matches. A run without a
# test bug fails its closing check.
# Usage: dv/mutants/run_mutants.sh WORK_DIR SHARED_BUILD
set -uo pipefail
work=$(mkdir -p "$1" && cd "$1" && pwd)
shared=$(cd "$2" && pwd)
root=$(cd "$(dirname "$0")/../.." && pwd)
installed=$(verilator --getenv VERILATOR_ROOT)
table=$root/dv/mutants/mutants.tsv
test_bugs=$root/dv/mutants/test_bugs.tsv

# An object is taken when every file that its dependency list names is the same in both trees.
# Names in the list are relative to the object's folder for a Verilator makefile and to the
# tree's root for the testbench objects. Headers of Verilator and the system count as equal, and
# any other name outside the two trees stops the object from being taken.
take_objects() {
  local from=$1 to=$2 copy=$3 list target base other same stamp
  local -a taken=()
  [ -d "$from" ] || return 0
  mkdir -p "$to"
  base=$from
  [[ $from == */top/obj ]] && base=$root
  for list in "$from"/*.d; do
    [ -f "$list" ] || continue
    target=$(basename "$(sed -n '1s/:.*//p' "$list")")
    [[ $target == *.o || $target == *.gch ]] && [ -f "$from/$target" ] || continue
    same=1
    while read -r file; do
      case $file in
        "" | *:) continue ;;
        /*) ;;
        *) file=$base/$file ;;
      esac
      case $file in
        "$shared"/*) other=$copy/build/${file#"$shared"/} ;;
        "$root"/*) other=$copy/${file#"$root"/} ;;
        "$installed"/* | /usr/*) continue ;;
        *) same=0; break ;;
      esac
      cmp -s "$file" "$other" || { same=0; break; }
    done < <(tr ' \\' '\n\n' < "$list")
    if [ $same = 1 ]; then
      cp "$from/$target" "$to/$target"
      taken+=("$to/$target")
    fi
  done
  # One time stamp for all, later than the verilated sources, so that no taken object is older
  # than the taken precompiled header
  stamp=$(date '+%Y-%m-%d %H:%M:%S.%N')
  [ ${#taken[@]} -eq 0 ] || touch -d "$stamp" "${taken[@]}"
  echo "took ${#taken[@]} objects of $from"
}

# CPU time of one step of a row, user and system seconds of the step and its children
cpu() {
  local step=$1 TIMEFORMAT
  shift
  TIMEFORMAT="$step %U %S"
  { time "$@"; } 2>> "$dir/cpu.txt"
}

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 waiver=$7
  local dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  (cd "$root" && tar cf - Makefile rtl dv syn sw) | (cd "$dir" && tar xf -)

  # The row must name the current line of its text
  if ! [[ $line =~ ^[1-9][0-9]*$ ]] ||
    ! grep -qxF -- "$old" <(sed -n "${line}p" "$dir/$file" | sed -E 's/^[ \t]+//'); then
    if grep -qF -- "$old" "$dir/$file"; then
      echo "$id moved"
    else
      echo "$id gone"
    fi
    return
  fi
  local indent
  indent=$(sed -n "${line}p" "$dir/$file" | sed -E 's/^([ \t]*).*/\1/')
  NEW_LINE="$indent$new" awk -v at="$line" 'NR == at { print ENVIRON["NEW_LINE"]; next } { print }' \
    "$dir/$file" > "$dir/$file.mutant" && mv "$dir/$file.mutant" "$dir/$file"

  # The copy is verilated first. Each object of the shared build whose inputs are all the same
  # in the copy is then taken, so that make compiles only what the mutation changed.
  local base=${test%%+*}
  local target=build/unit/$base/sim run=$test full=$base jobs=1 verilated=build/unit/$base/verilated.ok
  local -a parts=("unit/$base")
  if [[ $test == top_* ]]; then
    target=build/top/sim
    run=top/$test
    full=top/$base
    jobs=2
    verilated=build/top/model/Vdhk_top.mk
    parts=(top/model top/obj)
  fi

  # Objects are taken only from a finished simulator, one linked after its model was verilated.
  # make ci starts the rows while the unit simulators are still being built, so a unit row
  # waits up to 20 minutes for its own and then builds everything itself.
  local donor=$shared/${parts[0]%/model}/sim waited=0
  until [ "$donor" -nt "$shared/${parts[0]}/${verilated##*/}" ] || [ $waited -ge 1200 ]; do
    sleep 10
    waited=$((waited + 10))
  done
  # make ci hands UNIT_AFTER down through MAKEFLAGS, and in the copy it would build the whole
  # top-level simulator before a unit model, so the row clears it. The row also clears
  # UNIT_SHARED_OK, because it takes the shared unit objects from the unit folder.
  if cpu verilate make -s -C "$dir" BUILD=build UNIT_AFTER= UNIT_SHARED_OK= "$verilated" > "$dir/build.log" 2>&1 &&
    [ "$donor" -nt "$shared/${parts[0]}/${verilated##*/}" ]; then
    for part in "${parts[@]}"; do
      cpu take take_objects "$shared/$part" "$dir/build/$part" "$dir" >> "$dir/build.log"
    done
  fi
  # A mutation that changes a model header leaves the precompiled header behind, and the whole
  # model compiles again. That compile runs at -O0, which takes much less CPU time than the -Os
  # of the main build, while the row's first run stops at its first failure. A model that took
  # the precompiled header keeps -Os, because gcc uses that header only at the level it was
  # built with.
  local -a flags=()
  compgen -G "$dir/build/${parts[0]}/*__pch.h.fast.gch" > /dev/null || flags=(OPT_FAST=-O0)
  if ! cpu compile make -s -j $jobs -C "$dir" BUILD=build UNIT_AFTER= UNIT_SHARED_OK= "${flags[@]}" "$target" >> "$dir/build.log" 2>&1; then
    echo "$id no-build"
    return
  fi

  # The first run stops at the first failure, and a row that names cases runs only those. When
  # that run leaves the row alive without having run the whole test, the whole test runs again
  # without the stop, so that only a whole run can report a survivor.
  local log=$dir/build/logs/${run//\//_}.log
  if (cd "$dir" && DHK_STOP_AT_FAILURE=1 cpu run dv/run_tests.sh build "$run") > "$dir/run.log" 2>&1; then
    if [ "$run" != "$full" ] || grep -q '^stopped at the first failure' "$log"; then
      if (cd "$dir" && cpu full_run dv/run_tests.sh build "$full") > "$dir/full_run.log" 2>&1; then
        echo "$id survived"
      else
        echo "$id killed"
        return
      fi
    else
      echo "$id survived"
    fi
  else
    echo "$id killed"
    return
  fi

  # A survivor that names an eqy proof counts only if that proof passes in this run
  if [[ $waiver == eqy:* ]]; then
    cpu equiv "$root/dv/mutants/equiv/prove.sh" "$id" "$root/${waiver#eqy: }" "$dir/equiv" < /dev/null > "$dir/equiv.log" 2>&1
    echo $? > "$dir/equiv.status"
  fi
}
export -f run_one take_objects cpu
export work root shared installed

[ -f "$table" ] || { echo "no mutant table"; exit 1; }
[ -f "$test_bugs" ] || { echo "no test-bug table"; exit 1; }
rows() {
  grep -v '^#' "$1" | awk -F '\t' -v pick="${MUTANT_ROWS:-}" 'NF >= 7 && $1 ~ pick' |
    while IFS=$'\t' read -r id file line class old new test waiver; do
      printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "$waiver"
    done
}
# The test bugs build the top-level model and run a top-level test, the longest rows, so they
# start first.
results=$work/results.txt
bug_results=$work/test_bugs.txt
: > "$results"
: > "$bug_results"
{ rows "$test_bugs"; rows "$table"; } | xargs -0 -r -n 7 -P "${MUTANT_JOBS:-$(nproc)}" bash -c 'run_one "$@"' _ |
  sort > "$work/outcomes.txt"
awk -v bugs="$bug_results" -v rows="$results" 'NR == FNR { bug[$1] = 1; next } { print > ($1 in bug ? bugs : rows) }' \
  <(grep -v '^#' "$test_bugs" | cut -f 1) "$work/outcomes.txt"

killed=0
survived=0
waived=0
broken=0
while read -r id outcome; do
  waiver=$(awk -F '\t' -v id="$id" '$1 == id { print $8 }' "$table")
  case $outcome in
    killed) killed=$((killed + 1)) ;;
    survived)
      if [[ $waiver == eqy:* ]]; then
        if [ "$(cat "$work/$id/equiv.status" 2> /dev/null)" = 0 ]; then
          echo "$id proved equivalent: ${waiver#eqy: }"
        else
          survived=$((survived + 1))
          echo "$id survived, equivalence not proved: $(tail -1 "$work/$id/equiv.log")"
        fi
      elif [ -n "$waiver" ] && [ "$waiver" != "-" ]; then
        waived=$((waived + 1))
        echo "$id survived, waived: $waiver"
      else
        survived=$((survived + 1))
        echo "$id survived"
      fi
      ;;
    moved)
      broken=$((broken + 1))
      echo "$id moved (its text is not on the line the row names, point the row at it)"
      ;;
    *)
      broken=$((broken + 1))
      echo "$id $outcome (the table needs this row removed)"
      ;;
  esac
done < "$results"

# A deliberate test bug must fail its test, and none may be waived
caught=0
missed=0
while read -r id outcome; do
  if [ "$outcome" = killed ]; then
    caught=$((caught + 1))
    echo "$id test bug caught"
  else
    missed=$((missed + 1))
    echo "$id test bug $outcome"
  fi
done < "$bug_results"

# CPU seconds of every row and step, and their sums per step
for id in $(cut -d ' ' -f 1 "$work/outcomes.txt"); do
  sed "s/^/$id /" "$work/$id/cpu.txt" 2> /dev/null
done > "$work/cpu.txt"
awk '{ step[$2] += $3 + $4; all += $3 + $4 } END {
    printf "CPU seconds:"
    split("verilate take compile run full_run equiv", order)
    for (i = 1; i <= 6; ++i) printf " %s %.0f,", order[i], step[order[i]]
    printf " total %.0f\n", all
  }' "$work/cpu.txt"

total=$(wc -l < "$results")
bugs=$(wc -l < "$bug_results")
echo "mutants: $total run, $killed killed, $survived survived, $waived waived, $broken unusable"
echo "test bugs: $bugs run, $caught caught, $missed missed"
[ "$total" -gt 0 ] && [ "$survived" -eq 0 ] && [ "$broken" -eq 0 ] && [ "$waived" -le 2 ] &&
  [ "$bugs" -gt 0 ] && [ "$missed" -eq 0 ]
