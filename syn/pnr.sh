#!/usr/bin/env bash
# Lays out the units of syn/pnr_units.txt with the OpenROAD flow, several at a time, and tabulates the routed results.
set -u
root=$(pwd)
work=${BUILD:-build}/pnr
mkdir -p "$work"
work=$(cd "$work" && pwd)

# The flow's steps must run one after the other, so the job slots of a calling make are
# not passed on
unset MAKEFLAGS MFLAGS MAKELEVEL

# A unit that has been routed before only has its report read again, unless PNR_FORCE is
# set. PNR_THREADS bounds the threads of every OpenROAD step. UNITS selects lines of the
# list by pattern. Every unit has its own folders, so two runs with disjoint UNITS can
# share the build folder.
threads=${PNR_THREADS:-3}
jobs=${PNR_JOBS:-$(($(nproc) / threads))}
[ "$jobs" -ge 1 ] || jobs=1
# Units start while the peak memory of the list, summed over the running units, stays
# within PNR_MEM_GB (nine tenths of the machine unless given)
memory=${PNR_MEM_GB:-$(awk '/^MemTotal/ {printf "%d", $2 * 0.9 / 1048576}' /proc/meminfo)}

# Tree laid out, marked modified when its RTL or layout scripts differ from the commit
tree=$(git rev-parse --short HEAD)
[ -n "$(git status --porcelain -- rtl syn dv/formal)" ] && tree="$tree modified"

lay_out() {
  local top=$1 variant=$2 label=$3 params=$4
  local name=${top}_${variant}_${label}
  local flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" NUM_CORES="$threads")
  export DESIGN_NAME=$top SYN_VARIANT=$variant SYN_LANES=$label SYN_PARAMS="$params"

  # SYNTHESIS
  # A unit is laid out from scratch unless it was routed before
  if [ -f "$work/results/asap7/$name/base/6_final.odb" ] && [ -z "${PNR_FORCE:-}" ]; then
    echo "$name: routed before"
  else
    rm -rf "$work"/{results,logs,reports,objects}/asap7/"$name" "$work/$name".*
    echo "$tree" >"$work/$name.tree"

    # The flow's slang frontend keeps the hierarchy and then fails on some interface ports
    # (the set view of the trim and decode units), so every unit is elaborated flat first,
    # by the script of make synth, and the flow reads that netlist
    local elaborated=$work/$name.elab.v
    SYN_TOP=$top SYN_PARAMS="$params" SYN_KEEP="" SYN_OUT=$elaborated \
      SYN_FILES="$(sed 's,^rtl/common/stg_ram_1r1w.sv,syn/stg_ram_1r1w.sv,' "rtl/stg_pam4rx_$variant.f" | tr '\n' ' ') $(echo syn/units/*.sv) dv/formal/stg_slicer_flat.sv dv/formal/stg_decode_flat.sv" \
      SYN_MACRO_LIBS="$FLOW_HOME/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib $(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_INVBUF_RVT_TT_nldm_*.lib*)" \
      /usr/bin/time -f "elapsed_s %e peak_kb %M" -o "$work/$name.elab.time" \
      yosys -c syn/synth_elab.tcl </dev/null >"$work/$name.log" 2>&1
    export SYN_ELABORATED=$elaborated SYN_KEEP_MODULES=""
    (cd "$work" && /usr/bin/time -f "elapsed_s %e peak_kb %M" -o "$work/$name.synth.time" \
      "${flow[@]}" synth </dev/null >>"$work/$name.log" 2>&1)
    local netlist=$work/results/asap7/$name/base/1_2_yosys.v
    local stat=$work/reports/asap7/$name/base/synth_stat.txt
    if [ ! -f "$netlist" ]; then
      echo "$name: synthesis failed, see $name.log"
      return
    fi

    # DIE
    # The pins sit two tracks apart on M4 and M5, about 0.1 um of perimeter each. A unit whose
    # port bits need more perimeter than its cells at 40 percent utilization give gets a
    # square die with 0.12 um per port bit.
    local pins area die
    pins=$(awk -v top="$top" '$1 == "module" && $2 ~ "^" top "\\(" {inside = 1}
      inside && $1 ~ /^(input|output)$/ {
        width = 1
        if (match($0, /\[[0-9]+:[0-9]+\]/)) {
          split(substr($0, RSTART + 1, RLENGTH - 2), range, ":")
          width = range[1] - range[2] + 1
        }
        total += width
      }
      inside && $1 == "endmodule" {exit}
      END {print total + 0}' "$netlist")
    area=$(awk '/Chip area for (top )?module/ {value = $NF} END {print value + 0}' "$stat")
    die=$(awk -v pins="$pins" -v area="$area" 'BEGIN {
      margin = 2
      by_pins = pins * 0.12 / 4
      by_cells = sqrt(area / 0.40)
      if (by_pins > by_cells) printf "%.0f", by_pins + 2 * margin
    }')
    if [ -n "$die" ]; then
      export PNR_DIE_AREA="0 0 $die $die" PNR_CORE_AREA="2 2 $((die - 2)) $((die - 2))"
    else
      unset PNR_DIE_AREA PNR_CORE_AREA
    fi
    echo "$pins port bits, $area um2 of cells, die ${die:-from utilization}" >"$work/$name.die"

    # LAYOUT
    if ! (cd "$work" && /usr/bin/time -f "elapsed_s %e peak_kb %M" -o "$work/$name.time" \
      "${flow[@]}" </dev/null >>"$work/$name.log" 2>&1); then
      echo "$name: layout failed, see $name.log"
      return
    fi
    echo "$name: routed"
  fi

  # REPORT
  (cd "$work" && "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_report.tcl" \
    RUN_LOG_NAME_STEM=pnr_report </dev/null >/dev/null 2>&1) || echo "$name: report failed"
}

# SCHEDULE
# The first waiting unit that fits the free job slots and memory starts, in list order
mapfile -t waiting < <(grep -v "^#" syn/pnr_units.txt | grep -E "${UNITS:-.}")
declare -A running=()
used=0
while [ ${#waiting[@]} -gt 0 ] || [ ${#running[@]} -gt 0 ]; do
  started=0
  for index in "${!waiting[@]}"; do
    read -r top variant label gigabytes params <<<"${waiting[$index]}"
    if [ ${#running[@]} -lt "$jobs" ] && { [ ${#running[@]} -eq 0 ] || [ $((used + gigabytes)) -le "$memory" ]; }; then
      lay_out "$top" "$variant" "$label" "$params" &
      running[$!]=$gigabytes
      used=$((used + gigabytes))
      unset "waiting[$index]"
      started=1
    fi
  done
  if [ $started -eq 0 ] && [ ${#running[@]} -gt 0 ]; then
    wait -n
    for pid in "${!running[@]}"; do
      if ! kill -0 "$pid" 2>/dev/null; then
        used=$((used - running[$pid]))
        unset "running[$pid]"
      fi
    done
  fi
done

# PNR_TABLE_FOLDERS names the build folders of other runs whose units complete the table
# shellcheck disable=SC2086
syn/pnr_table.sh "$work" ${PNR_TABLE_FOLDERS:-}
