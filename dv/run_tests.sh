#!/usr/bin/env bash
# Runs the tests of dv/tests.list whose group is named, in parallel, and prints the totals.
set -u
build=${BUILD:-build}
jobs=${JOBS:-4}
list=dv/tests.list
groups="$*"
mkdir -p "$build/logs"

run_one() {
  local name=$1 binary=$2
  shift 2
  local log="$BUILD_DIR/logs/$name.log"
  set -- "${@//@BUILD@/$BUILD_DIR}"
  if [ ! -x "$BUILD_DIR/$binary" ]; then
    # Mutant runs build a subset of the benches and run only those
    [ -n "${TESTS_BUILT_ONLY:-}" ] && return
    echo "FAIL $name (missing binary $binary)"
    return
  fi
  if timeout "${TEST_TIMEOUT:-1200}" "$BUILD_DIR/$binary" "$@" >"$log" 2>&1 && grep -q "PASSED" "$log" && ! grep -q "FAILED" "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (see $log)"
  fi
}
export -f run_one
export BUILD_DIR=$build TESTS_BUILT_ONLY

grep -v '^\s*#' "$list" | grep -v '^\s*$' | while read -r group name binary args; do
  for wanted in $groups; do
    if [ "$wanted" = "$group" ] || [ "$wanted" = all ]; then
      echo "$name $binary $args"
    fi
  done
done | sed 's/ *$//' | sort -u | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee "$build/logs/summary.txt"

passed=$(grep -c '^PASS' "$build/logs/summary.txt")
failed=$(grep -c '^FAIL' "$build/logs/summary.txt")
known=0
if [ -f dv/known_failures.list ]; then
  while read -r name _; do
    case "$name" in '#'*|'') continue ;; esac
    if grep -q "^FAIL $name " "$build/logs/summary.txt"; then
      known=$((known + 1))
    fi
  done < dv/known_failures.list
fi
echo "$passed passed, $failed failed"
if [ "$failed" -gt "$known" ]; then
  exit 1
fi
if [ "$passed" -eq 0 ]; then
  exit 1
fi
exit 0
