#!/usr/bin/env bash
# Lays out each unit of syn/pnr_units.txt with the OpenROAD flow, one at a time, and tabulates the routed results.
set -u
root=$(pwd)
work=${BUILD:-build}/pnr
mkdir -p "$work"
work=$(cd "$work" && pwd)

# The flow's steps must run one after the other, so the job slots of a calling make are
# not passed on
unset MAKEFLAGS MFLAGS MAKELEVEL

# A unit that has been routed before only has its report read again, unless PNR_FORCE is
# set. PNR_THREADS bounds the threads of every OpenROAD step.
grep -v "^#" syn/pnr_units.txt | grep -E "${UNITS:-.}" | while read -r top variant label params; do
  name=${top}_${variant}_${label}
  echo "== $name"
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" NUM_CORES="${PNR_THREADS:-3}")
  export DESIGN_NAME=$top SYN_VARIANT=$variant SYN_LANES=$label SYN_PARAMS="$params"

  # LAYOUT
  if [ -n "${PNR_FORCE:-}" ]; then
    rm -rf "$work"/{results,logs,reports,objects}/asap7/"$name"
  fi
  if [ -f "$work/results/asap7/$name/base/6_final.odb" ]; then
    echo "routed before"
  elif ! (cd "$work" && /usr/bin/time -f "elapsed_s %e peak_kb %M" -o "$work/$name.time" \
    "${flow[@]}" </dev/null >"$work/$name.log" 2>&1); then
    echo "layout failed, see $name.log"
    continue
  fi

  # REPORT
  (cd "$work" && "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_report.tcl" \
    RUN_LOG_NAME_STEM=pnr_report </dev/null >/dev/null 2>&1) || echo "report failed for $name"
done

syn/pnr_table.sh "$work"
