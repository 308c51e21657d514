#!/usr/bin/env bash
# Applies each mutant of the named units to a copy of the tree and runs the unit's tests there.
set -u
build=${BUILD:-build}
table=dv/mutants/mutants.tsv
units="$*"
root=$(pwd)
mkdir -p "$build/mutants"
report="$build/mutants/report.txt"
: >"$report"

tail -n +2 "$table" | while IFS=$'\t' read -r id unit location class old new test; do
  case " $units " in *" $unit "*) ;; *) continue ;; esac
  copy="$build/mutants/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 tar -cf - | tar -xf - -C "$copy"
  file=${location%:*}
  line=${location##*:}
  if ! python3 dv/mutants/apply.py "$copy/$file" "$line" "$old" "$new"; then
    echo "$id $unit LINE-GONE" | tee -a "$report"
    continue
  fi
  if ! make -C "$copy" BUILD=build "build-$test" >"$copy/build.log" 2>&1; then
    echo "$id $unit BUILD-ERROR" | tee -a "$report"
    continue
  fi
  if make -C "$copy" BUILD=build "$test" >"$copy/test.log" 2>&1; then
    echo "$id $unit SURVIVED" | tee -a "$report"
  else
    echo "$id $unit KILLED" | tee -a "$report"
  fi
  rm -rf "$copy/build/obj" 2>/dev/null
done

killed=$(grep -c KILLED "$report")
survived=$(grep -c SURVIVED "$report")
errors=$(grep -c -e BUILD-ERROR -e LINE-GONE "$report")
echo "mutants: $killed killed, $survived survived, $errors not run"
[ "$survived" -eq 0 ] && [ "$errors" -eq 0 ]
