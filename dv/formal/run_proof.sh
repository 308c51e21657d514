#!/bin/sh
# Usage: run_proof.sh BUILD NAME SBY_FILE [TASK]
set -u
build=$1
name=$2
sby_file=$3
task=${4:-}
limit=${FORMAL_TIMEOUT:-1200}

mkdir -p "$build/formal"
log="$build/formal/$name.log"
rm -f "$build/formal/$name.status"
start=$(date +%s)
# shellcheck disable=SC2086
TMPDIR=/tmp timeout "$limit" sby -f -d "$build/formal/$name" "$sby_file" $task >"$log" 2>&1
code=$?
status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$log" | tail -n 1)
if [ "$code" -eq 124 ]; then
  status=TIMEOUT
elif [ -z "$status" ]; then
  status=ERROR
fi
seconds=$(($(date +%s) - start))
echo "$status $seconds" >"$build/formal/$name.status"
echo "formal $name: $status ($seconds s)"
