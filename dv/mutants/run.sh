#!/usr/bin/env bash
# Applies each mutant of the named units to a copy of the tree, builds the benches of the unit's tests there and runs them.
set -u
build=${BUILD:-build}
table=dv/mutants/mutants.tsv
units=" $* "
rows=" ${MUTANT_ROWS:-} "  # optional: only these rows of the named units
mkdir -p "$build/mutants"
report="$build/mutants/report.txt"
: >"$report"

# Tests of a unit come from unit_tests.txt; a unit not named there runs every test of the
# group that the table's test column names.
unit_tests() {
  local unit=$1 target=$2 tests
  tests=$(awk -v unit="$unit" '$1 == unit {$1 = ""; print}' dv/mutants/unit_tests.txt)
  if [ -z "${tests// /}" ]; then
    tests=$(awk -v group="${target#test-}" '$1 == group {print $2}' dv/tests.list)
  fi
  echo $tests
}

run_row() {
  local id=$1 unit=$2 location=$3 old=$4 new=$5 target=$6
  local copy="$MUTANT_BUILD/$id" tests binary result verdict test row_cpu
  tests=$(unit_tests "$unit" "$target")
  if grep -q "^$id " "$PROVED_LIST"; then
    echo "$id $unit PROVED (equivalent, see $PROVED_LIST)"
    return
  fi
  if grep -q "^$id " "$WAIVED_LIST"; then
    echo "$id $unit WAIVED (see $WAIVED_LIST)"
    return
  fi
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 tar -cf - | tar -xf - -C "$copy"
  if ! python3 dv/mutants/apply.py "$copy/${location%:*}" "$location" "$old" "$new"; then
    echo "$id $unit NOT-RUN (line gone)"
    return
  fi
  if [ -z "${tests// /}" ]; then
    echo "$id $unit NOT-RUN (no tests)"
    return
  fi

  # TESTS, in order, until one fails
  # A bench is built when the first test that needs it comes up, so a mutant that an early
  # test kills never builds the benches of the later ones.
  verdict=SURVIVED
  for test in $tests; do
    binary=$(awk -v name="$test" '$2 == name {print $3}' dv/tests.list)
    if [ -z "$binary" ]; then
      verdict="NOT-RUN (no test $test)"
      break
    fi
    # The copy builds with the flags of the main build and shares its compiler cache, so that
    # only the files that the mutant changes compile again
    if ! make -C "$copy" BUILD=build "build/$binary" >>"$copy/build.log" 2>&1; then
      verdict="NOT-RUN (build error, see $copy/build.log)"
      break
    fi
    result=$(cd "$copy" && BUILD=build JOBS=1 dv/run_tests.sh "$test" | grep -E '^(PASS|FAIL) ')
    case "$result" in
      PASS*) ;;
      *time-out* | *"missing binary"* | "") verdict="NOT-RUN (no result from $test)" ;;
      FAIL*)
        verdict="KILLED by $test"
        break
        ;;
    esac
  done
  cpu_seconds
  echo "$id $unit $verdict, $row_cpu CPU s"
  rm -rf "$copy/build"
}

# CPU time of this row's builds and tests into row_cpu, from the shell's child times. The
# times builtin must run in this shell, because in a pipe or a substitution it sees a fresh one.
cpu_seconds() {
  local file="$MUTANT_BUILD/times.$BASHPID"
  times >"$file"
  row_cpu=$(awk 'NR == 2 {
    total = 0
    for (field = 1; field <= 2; field++) {
      split($field, part, /[ms]/)
      total += part[1] * 60 + part[2]
    }
    printf "%.0f", total
  }' "$file")
  rm -f "$file"
}

export -f run_row unit_tests cpu_seconds
CCACHE_DIR=${CCACHE_DIR:-$(cd "$build" && pwd)/ccache}
export CCACHE_DIR
export MUTANT_BUILD=$build/mutants PROVED_LIST=dv/formal/equivalent_mutants.list
export WAIVED_LIST=dv/mutants/waived.list

grep -v -e '^#' -e '^id' "$table" | while IFS=$'\t' read -r id unit location class old new test; do
  case "$rows" in "  " | *" $id "*) ;; *) continue ;; esac
  case "$units" in *" $unit "*) printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$location" "$old" "$new" "$test" ;; esac
done | xargs -0 -n 6 -P "${MUTANT_JOBS:-2}" bash -c 'run_row "$@"' _ | tee "$report"

killed=$(grep -c KILLED "$report")
survived=$(grep -c SURVIVED "$report")
not_run=$(grep -c NOT-RUN "$report")
proved=$(grep -c PROVED "$report")
waived=$(grep -c WAIVED "$report")
echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $survived survived, $not_run not run"
[ "$survived" -eq 0 ] && [ "$not_run" -eq 0 ] && [ $((killed + proved)) -gt 0 ]
