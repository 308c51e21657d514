#!/usr/bin/env bash
# Tries to prove rows of dv/mutants/mutants.tsv equivalent to the design with eqy, per variant.
# Run from the repository root: dv/formal/mutant_eqy.sh M13 M15
set -u
work=build/formal/mutant
table=dv/mutants/mutants.tsv
status=0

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

  for variant in VARIANT_LR VARIANT_SR; do
    rm -rf "$work"
    mkdir -p "$work"
    cp "$file" "$work/gate.sv"
    if ! python3 dv/mutants/apply.py "$work/gate.sv" "$location" "$old" "$new"; then
      echo "$id $variant LINE-GONE"
      status=1
      continue
    fi
    for side in gold gate; do
      source_file=$file
      [ "$side" = gate ] && source_file=$work/gate.sv
      printf '%s\n' rtl/pkg/stg_pkg.sv rtl/if/stg_blk_if.sv rtl/if/stg_set_if.sv "$source_file" \
        "--top $module" "-G VARIANT=$variant" >"$work/$side.f"
    done
    log=build/formal/${id}_$variant.log
    if eqy -f -d "$work/eqy" dv/formal/mutant.eqy >"$log" 2>&1; then
      echo "$id $variant EQUIVALENT"
    else
      echo "$id $variant NOT-PROVED (see $log)"
      status=1
    fi
  done
done
exit $status
