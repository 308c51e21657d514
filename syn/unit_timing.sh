#!/usr/bin/env bash
# Synthesizes each unit of syn/units.txt with the OpenROAD flow and times it at the slow and fast corners.
set -u
root=$(pwd)
work=${BUILD:-build}/flow
mkdir -p "$work"
work=$(cd "$work" && pwd)
libs=$FLOW_HOME/platforms/asap7/lib/NLDM
macro_lib=$libs/fakeregfile_128x64.lib
summary=$work/timing.txt
ulimit -v 12582912
printf "%-20s %-7s %-6s %8s %10s %10s %10s\n" unit variant size cells area_um2 setup_ps hold_ps >"$summary"

grep -v "^#" syn/units.txt | grep -E "${UNITS:-.}" | while read -r top variant label params; do
  name=${top}_${variant}_${label}
  (cd "$work" && DESIGN_NAME=$top SYN_VARIANT=$variant SYN_LANES=$label SYN_PARAMS="$params" \
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" synth >"$work/$name.log" 2>&1)
  base=$work/results/asap7/$name/base
  if [ ! -f "$base/1_2_yosys.v" ]; then
    printf "%-20s %-7s %-6s synthesis failed, see %s\n" "$top" "$variant" "$label" "$name.log" >>"$summary"
    continue
  fi
  stat=$work/reports/asap7/$name/base/synth_stat.txt
  cells=$(awk '/cells$/ {print $1; exit}' "$stat")
  area=$(awk -F: '/Chip area/ {gsub(/ /, "", $2); print $2; exit}' "$stat")
  for corner in SS FF; do
    STA_LIBS="$(ls $libs/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_${corner}_nldm_2*.lib* $libs/asap7sc7p5t_SEQ_RVT_${corner}_nldm_2*.lib | sort -u) $macro_lib" \
      STA_NETLIST=$base/1_2_yosys.v STA_TOP=$top STA_SDC=$root/syn/constraint.sdc \
      sta -exit syn/sta.tcl >"$work/$name.sta_$corner.log" 2>&1
  done
  setup=$(awk '/^setup_wns/ {print $2}' "$work/$name.sta_SS.log")
  hold=$(awk '/^hold_wns/ {print $2}' "$work/$name.sta_FF.log")
  printf "%-20s %-7s %-6s %8s %10s %10s %10s\n" "$top" "$variant" "$label" "$cells" "$area" "${setup:-missing}" "${hold:-missing}" >>"$summary"
  grep -h "^violation" "$work/$name.sta_SS.log" "$work/$name.sta_FF.log" >>"$summary"
done
cat "$summary"
! grep -q -e failed -e missing -e ' -[0-9]' "$summary"
