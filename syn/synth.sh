#!/usr/bin/env bash
# Synthesizes both variants at full size with the repeated units kept as modules and times them at the slow and fast corners.
set -u
root=$(pwd)
lanes=${LANES:-160}
work=${BUILD:-build}/synth
mkdir -p "$work"
work=$(cd "$work" && pwd)
libs=$FLOW_HOME/platforms/asap7/lib/NLDM
macro_lib=$FLOW_HOME/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
# The RAM wrapper instantiates buffer cells, which the elaboration reads as black boxes
buffer_lib=$(ls $libs/asap7sc7p5t_INVBUF_RVT_TT_nldm_*.lib*)
keep=$(grep -v "^#" syn/keep.txt | tr '\n' ' ')
status=0

# Every step runs under an address space limit (SYNTH_VMEM_KB, 16 GB unless given, which LR
# timing at 160 lanes needs); runtime and peak memory come from time
ulimit -v "${SYNTH_VMEM_KB:-16777216}"
measure() {
  local log=$1
  shift
  /usr/bin/time -f "elapsed_s %e peak_kb %M" -o "$log.time" "$@" >"$log" 2>&1
}

# SYNTH_STEPS repeats some of the steps on the results of an earlier run, for example the
# timing alone (sta) after it ran out of memory
steps=" ${SYNTH_STEPS:-elab synth sta} "

variants=${VARIANTS:-lr sr}
for variant in $variants; do
  top=stg_pam4rx_$variant
  name=${top}_${variant}_$lanes
  summary=$work/$name.txt
  base=$work/results/asap7/$name/base
  stat=$work/reports/asap7/$name/base/synth_stat.txt
  elaborated=$work/$name.elab.v
  echo "== $top, LANES = $lanes" >"$summary"

  # ELABORATION
  if [[ $steps == *" elab "* ]]; then
    SYN_TOP=$top SYN_PARAMS="LANES $lanes" SYN_KEEP="$keep" SYN_OUT=$elaborated \
      SYN_FILES="$(sed 's,^rtl/common/stg_ram_1r1w.sv,syn/stg_ram_1r1w.sv,' rtl/$top.f | tr '\n' ' ')" \
      SYN_MACRO_LIBS="$macro_lib $buffer_lib" measure "$work/$name.elab.log" yosys -c syn/synth_elab.tcl
  fi
  kept=$(sed -n 's/^kept //p' "$work/$name.elab.log" 2>/dev/null)
  if [ -z "$kept" ]; then
    echo "elaboration failed, see $name.elab.log" >>"$summary"
    status=1
    continue
  fi

  # SYNTHESIS
  if [[ $steps == *" synth "* ]]; then
    rm -rf "$base" "$work/reports/asap7/$name" "$work/logs/asap7/$name"
    (cd "$work" && DESIGN_NAME=$top SYN_VARIANT=$variant SYN_LANES=$lanes \
      SYN_ELABORATED=$elaborated SYN_KEEP_MODULES="$kept" \
      measure "$work/$name.synth.log" make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
      "results/asap7/$name/base/1_2_yosys.v")
  fi
  if [ ! -f "$base/1_2_yosys.v" ]; then
    echo "synthesis failed, see $name.synth.log" >>"$summary"
    status=1
    continue
  fi

  # TIMING
  if [[ $steps == *" sta "* ]]; then
    for corner in SS FF; do
      STA_LIBS="$(ls $libs/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_${corner}_nldm_2*.lib* $libs/asap7sc7p5t_SEQ_RVT_${corner}_nldm_2*.lib | sort -u) $macro_lib" \
        STA_NETLIST=$base/1_2_yosys.v STA_TOP=$top STA_SDC=$root/syn/constraint.sdc STA_PATHS=20 \
        measure "$work/$name.sta_$corner.log" sta -exit syn/sta.tcl
    done
  fi

  # REPORT
  {
    printf "%-28s %10s %10s %12s\n" module instances cells area_um2
    awk -f syn/stat_units.awk "$stat"
    for corner in SS FF; do
      awk -v corner=$corner '/^setup_wns/ {setup = $2} /^hold_wns/ {hold = $2}
        /^slew_violations/ {slew = $2} /^capacitance_violations/ {load = $2}
        END {
          printf "%s worst setup slack %s ps, worst hold slack %s ps\n", corner, setup == "" ? "missing" : setup, hold == "" ? "missing" : hold
          printf "%s slew violations %s, capacitance violations %s\n", corner, slew == "" ? "missing" : slew, load == "" ? "missing" : load
        }' "$work/$name.sta_$corner.log"
      grep "^violation" "$work/$name.sta_$corner.log" | sed "s/^/$corner /"
    done
    for step in elab synth sta_SS sta_FF; do
      printf "%-7s %s\n" "$step" "$(cat "$work/$name.$step.log.time" 2>/dev/null || echo missing)"
    done
  } >>"$summary"
done
for variant in $variants; do
  summary=$work/stg_pam4rx_${variant}_${variant}_$lanes.txt
  cat "$summary"
  if grep -q -e failed -e missing -e ' -[0-9]' -e 'slew violations [1-9]' -e 'capacitance violations [1-9]' "$summary"; then
    status=1
  fi
done
exit $status
