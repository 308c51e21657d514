#!/usr/bin/env bash
# Runs the tests of dv/tests.list (or of TEST_LIST) whose group or name is given, in parallel, and
# prints the totals.
#   dv/run_tests.sh SELECTION...            run the selection, then the totals
#   dv/run_tests.sh --one NAME              run one test and keep its result line
#   dv/run_tests.sh --summary SELECTION...  totals from the kept result lines
# A selection word is a group, a test name or "all".
set -u
build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
list=${TEST_LIST:-dv/tests.list}
mkdir -p "$build/logs" "$build/results" "$build/coverage" "$build/times"

# Lines "name binary arguments" of the selected tests, largest binary first
select_tests() {
  local wanted=" $* "
  grep -v -e '^\s*#' -e '^\s*$' "$list" | while read -r group name binary args; do
    case "$wanted" in
      *" all "* | *" $group "* | *" $name "*)
        size=$(stat -c %s "$build/$binary" 2>/dev/null || echo 0)
        echo "$size $name $binary $args"
        ;;
    esac
  done | sed 's/ *$//' | awk '!seen[$0]++' | sort -s -k1,1nr | cut -d' ' -f2-
}

# The result line of a test is also kept in the results folder for the totals
run_one() {
  local name=$1 binary=$2
  shift 2
  local log="$BUILD_DIR/logs/$name.log" result status
  set -- "${@//@BUILD@/$BUILD_DIR}"
  rm -f "$BUILD_DIR/results/$name" "$BUILD_DIR/coverage/$name.dat"
  if [ ! -x "$BUILD_DIR/$binary" ]; then
    result="FAIL $name (missing binary $binary)"
  else
    /usr/bin/time -f '%e %U %S' -o "$BUILD_DIR/times/$name.run" timeout -k 10 "$TEST_TIMEOUT" \
      "$BUILD_DIR/$binary" "$@" "+verilator+coverage+file+$BUILD_DIR/coverage/$name.dat" >"$log" 2>&1
    status=$?
    if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
      result="FAIL $name (time-out after $TEST_TIMEOUT s, see $log)"
    elif [ "$status" -eq 0 ] && grep -q "PASSED" "$log" && ! grep -q "FAILED" "$log"; then
      result="PASS $name"
    else
      result="FAIL $name (see $log)"
    fi
  fi
  echo "$result" >"$BUILD_DIR/results/$name"
  echo "$result"
}
export -f run_one
export BUILD_DIR=$build TEST_TIMEOUT=${TEST_TIMEOUT:-1200}

# A selected test without a kept result counts as failed
summary() {
  local name passed failed known=0
  select_tests "$@" | while read -r name _; do
    if [ -s "$build/results/$name" ]; then
      cat "$build/results/$name"
    else
      echo "FAIL $name (no result)"
    fi
  done >"$build/logs/summary.txt"
  passed=$(grep -c '^PASS' "$build/logs/summary.txt")
  failed=$(grep -c '^FAIL' "$build/logs/summary.txt")
  if [ -f dv/known_failures.list ]; then
    while read -r name _; do
      case "$name" in '#'* | '') continue ;; esac
      if grep -q "^FAIL $name " "$build/logs/summary.txt"; then
        known=$((known + 1))
      fi
    done <dv/known_failures.list
  fi
  echo "$passed passed, $failed failed"
  [ "$failed" -le "$known" ] && [ "$passed" -gt 0 ]
}

case "${1:-}" in
  --one)
    line=$(select_tests "$2" | awk -v name="$2" '$1 == name')
    if [ -z "$line" ]; then
      echo "FAIL $2 (not in $list)" | tee "$build/results/$2"
      exit 0
    fi
    # shellcheck disable=SC2086
    run_one $line
    ;;
  --summary)
    shift
    summary "$@"
    status=$?
    sed -n 's/^FAIL /failed: /p' "$build/logs/summary.txt"
    exit $status
    ;;
  *)
    select_tests "$@" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _
    summary "$@"
    ;;
esac
