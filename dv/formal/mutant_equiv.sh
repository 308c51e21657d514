#!/usr/bin/env bash
# Proves rows of dv/mutants/mutants.tsv sequentially equivalent with the Yosys equiv passes.
# Run from the repository root: dv/formal/mutant_equiv.sh M17 M24 M27
set -u
base=build/formal/equiv
table=dv/mutants/mutants.tsv
status=0

# Sources of each unit besides its own file, read behind its flat wrapper at 16 lanes
unit_sources() {
  local interfaces="rtl/pkg/stg_pkg.sv rtl/if/stg_blk_if.sv rtl/if/stg_set_if.sv rtl/if/stg_dec_if.sv"
  case $1 in
    stg_slicer) echo "$interfaces rtl/slicer/stg_slicer_lane.sv rtl/slicer/stg_slicer_prefix.sv rtl/slicer/stg_slicer_refs.sv" ;;
    stg_decode) echo "$interfaces" ;;
    stg_mlse) echo "$interfaces $(ls rtl/mlse/*.sv | grep -v '/stg_mlse\.sv$' | tr '\n' ' ')" ;;
    stg_ffe_window) echo "$interfaces" ;;
    stg_hist) echo "rtl/pkg/stg_pkg.sv rtl/common/stg_ram_1r1w.sv" ;;
  esac
}

# Signals left unmatched: the mutated register; every stage of the window shifter, whose
# entries past the buffer differ but reach the window only with a main cursor of NT or more;
# the histogram RAM read port and what it feeds, whose data is taken only with a read valid
# or an update that read it
unmatched_names() {
  local module=$1 old=$2 register step
  case $module in
    stg_ffe_window)
      for step in 0 1 2 3 4 5; do echo "u_dut.g_shift[$step].shifted"; done
      ;;
    stg_hist)
      printf '%s\n' read_data u_dut.ram_rd_en u_dut.ram_rd_data u_dut.rd_data u_dut.u_ram.rd_en \
        u_dut.u_ram.rd_data u_dut.base
      ;;
    *)
      register=${old%%<=*}
      echo "u_dut.${register// /}"
      ;;
  esac
}

unit_variants() {
  case $1 in
    stg_decode | stg_ffe_window) echo "VARIANT_LR VARIANT_SR" ;;
    *) echo "-" ;;
  esac
}

for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "$id NO-ROW"
    status=1
    continue
  fi
  IFS=$'\t' read -r _ _ location _ old new _ <<<"$row"
  file=${location%:*}
  module=$(basename "$file" .sv)
  wrapper=dv/formal/${module}_flat.sv
  if [ ! -f "$wrapper" ] || [ -z "$(unit_sources "$module")" ]; then
    echo "$id NO-WRAPPER for $module"
    status=1
    continue
  fi

  for variant in $(unit_variants "$module"); do
    work=$base/$id
    rm -rf "$work"
    mkdir -p "$work"
    cp "$file" "$work/gate.sv"
    if ! python3 dv/mutants/apply.py "$work/gate.sv" "$location" "$old" "$new"; then
      echo "$id LINE-GONE"
      status=1
      continue 2
    fi
    for side in gold gate; do
      source_file=$file
      [ "$side" = gate ] && source_file=$work/gate.sv
      {
        printf '%s\n' $(unit_sources "$module") "$source_file" "$wrapper" "--top ${module}_flat"
        [ "$variant" != - ] && echo "-G VARIANT=$variant"
        # A mutant may read past the end of a vector, which slang rejects unless told
        echo "-Wno-index-oob"
      } >"$work/$side.f"
    done
    unmatched_names "$module" "$old" >"$work/unmatched.txt"
    cat >"$work/equiv.ys" <<SCRIPT
read_slang -f $work/gold.f
prep -top ${module}_flat
memory -nomap
memory_map
opt_clean
rename ${module}_flat gold
design -stash gold
read_slang -f $work/gate.f
prep -top ${module}_flat
memory -nomap
memory_map
opt_clean
rename ${module}_flat gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist $work/unmatched.txt gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -undef -seq 2
equiv_induct -undef -seq 4
equiv_status -assert
SCRIPT
    name=$id${variant#VARIANT}; name=${name%-}
    log=build/formal/${name}_equiv.log
    if yosys -q -l "$log" "$work/equiv.ys" >/dev/null 2>&1; then
      echo "$name EQUIVALENT ($(grep -o 'Found [0-9]* \$equiv cells' "$log" | tail -1 | tr -dc 0-9) signals matched)"
    else
      echo "$name NOT-PROVED (see $log)"
      status=1
    fi
  done
done
exit $status
