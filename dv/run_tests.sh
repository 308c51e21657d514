#!/usr/bin/env bash
# Runs the tests of dv/tests.list whose group or name is given, in parallel, and prints the totals.
set -u
build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
list=dv/tests.list
wanted=" $* "
mkdir -p "$build/logs"

run_one() {
  local name=$1 binary=$2
  shift 2
  local log="$BUILD_DIR/logs/$name.log"
  set -- "${@//@BUILD@/$BUILD_DIR}"
  if [ ! -x "$BUILD_DIR/$binary" ]; then
    echo "FAIL $name (missing binary $binary)"
    return
  fi
  timeout -k 10 "$TEST_TIMEOUT" "$BUILD_DIR/$binary" "$@" >"$log" 2>&1
  local status=$?
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo "FAIL $name (time-out after $TEST_TIMEOUT s, see $log)"
  elif [ "$status" -eq 0 ] && grep -q "PASSED" "$log" && ! grep -q "FAILED" "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (see $log)"
  fi
}
export -f run_one
export BUILD_DIR=$build TEST_TIMEOUT=${TEST_TIMEOUT:-1200}

# SELECTION
# Tests of the largest binaries start first, so the long 160-lane runs do not trail at the end.
grep -v -e '^\s*#' -e '^\s*$' "$list" | while read -r group name binary args; do
  case "$wanted" in
    *" all "* | *" $group "* | *" $name "*)
      size=$(stat -c %s "$build/$binary" 2>/dev/null || echo 0)
      echo "$size $name $binary $args"
      ;;
  esac
done | sed 's/ *$//' | awk '!seen[$0]++' | sort -s -k1,1nr | cut -d' ' -f2- \
  | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee "$build/logs/summary.txt"

# TOTALS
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
