#!/usr/bin/env bash
# Applies each mutant of the named units to a copy of the tree and runs the unit's tests there.
set -u
build=${BUILD:-build}
table=dv/mutants/mutants.tsv
units=" $* "
mkdir -p "$build/mutants"
report="$build/mutants/report.txt"
: >"$report"

run_row() {
  local id=$1 unit=$2 location=$3 old=$4 new=$5 test=$6
  local copy="$MUTANT_BUILD/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 tar -cf - | tar -xf - -C "$copy"
  if ! python3 dv/mutants/apply.py "$copy/${location%:*}" "${location##*:}" "$old" "$new"; then
    echo "$id $unit LINE-GONE"
    return
  fi
  if ! make -C "$copy" BUILD=build MUTANT_QUICK=1 "build-$test" >"$copy/build.log" 2>&1; then
    echo "$id $unit BUILD-ERROR"
  elif TESTS_BUILT_ONLY=1 make -C "$copy" BUILD=build MUTANT_QUICK=1 JOBS=2 "$test" >"$copy/test.log" 2>&1; then
    echo "$id $unit SURVIVED"
  else
    echo "$id $unit KILLED"
  fi
  rm -rf "$copy/build"
}
export -f run_row
export MUTANT_BUILD=$build/mutants

grep -v -e '^#' -e '^id' "$table" | while IFS=$'\t' read -r id unit location class old new test; do
  case "$units" in *" $unit "*) printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$location" "$old" "$new" "$test" ;; esac
done | xargs -0 -n 6 -P "${MUTANT_JOBS:-4}" bash -c 'run_row "$@"' _ | tee "$report"

killed=$(grep -c KILLED "$report")
survived=$(grep -c SURVIVED "$report")
errors=$(grep -c -e BUILD-ERROR -e LINE-GONE "$report")
echo "mutants: $killed killed, $survived survived, $errors not run"
[ "$survived" -eq 0 ] && [ "$errors" -eq 0 ] && [ "$killed" -gt 0 ]
