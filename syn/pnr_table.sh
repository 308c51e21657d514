#!/usr/bin/env bash
# Tabulates every unit of syn/pnr_units.txt from the flow's reports in the given folders, and fails while one is missing.
set -u
folders=("${@:-build/pnr}")
work=${folders[0]}
mkdir -p "$work"
status=0
rows=$work/layout.txt
table=$work/layout.rst

printf "%-30s %8s %5s %10s %5s %9s %9s %9s %9s %5s %8s %8s %7s %7s\n" unit cells macro area_um2 util \
  setup_WC setup_BC hold_WC hold_BC drc routed unrouted min peak_GB >"$rows"
{
  echo ".. csv-table:: Layout per unit (\`\`make pnr\`\`, tabulated by \`\`syn/pnr_table.sh\`\`)"
  echo "   :header: \"unit\", \"cells\", \"area (µm²), utilization\", \"setup slack WC, BC (ps)\", \"hold slack WC, BC (ps)\", \"DRC, routed, unrouted nets\", \"wall time, peak memory\", \"tree\""
  echo
} >"$table"

# One field of the report, or "missing" when its line is absent or does not parse
field() {
  local file=$1 pattern=$2 column=$3
  local value
  value=$(awk -v column="$column" "/$pattern/ {value = \$column} END {print value}" "$file" 2>/dev/null)
  if [[ $value =~ ^-?[0-9]+(\.[0-9]+)?%?$ ]]; then
    echo "${value%\%}"
  else
    echo missing
  fi
}

# A unit is read from the first folder that holds its report. A unit found in none keeps its
# row in the table, marked not routed.
while read -r top variant label _; do
  name=${top}_${variant}_${label}
  unit_work=
  for folder in "${folders[@]}"; do
    if [ -f "$folder/logs/asap7/$name/base/pnr_report.log" ] && [ -f "$folder/logs/asap7/$name/base/5_2_route.log" ]; then
      unit_work=$folder
      break
    fi
  done
  if [ -z "$unit_work" ]; then
    printf "%-30s not routed or not reported\n" "$name" >>"$rows"
    echo "   \"$top ($variant, $label)\", \"not routed\", \"\", \"\", \"\", \"\", \"\", \"\"" >>"$table"
    status=1
    continue
  fi
  report=$unit_work/logs/asap7/$name/base/pnr_report.log
  route_log=$unit_work/logs/asap7/$name/base/5_2_route.log

  cells=$(field "$report" "^cells " 2)
  macros=$(field "$report" "^macros " 2)
  area=$(field "$report" "^Design area " 3)
  util=$(field "$report" "^Design area " 5)
  setup_wc=$(field "$report" "^setup WC " 3)
  setup_bc=$(field "$report" "^setup BC " 3)
  hold_wc=$(field "$report" "^hold WC " 3)
  hold_bc=$(field "$report" "^hold BC " 3)
  drc=$(sed -n 's/.*Number of violations = \([0-9]*\)\.$/\1/p' "$route_log" | tail -1)
  drc=${drc:-missing}
  routed=$(field "$report" "^routed_nets " 2)
  unrouted=$(field "$report" "^unrouted_nets " 2)
  # Wall time of elaboration, synthesis and layout together, and the peak of the three
  minutes=missing
  gigabytes=missing
  steps=("$unit_work/$name.elab.time" "$unit_work/$name.synth.time" "$unit_work/$name.time")
  if [ -f "${steps[0]}" ] && [ -f "${steps[1]}" ] && [ -f "${steps[2]}" ]; then
    minutes=$(awk '/^elapsed_s / {seconds += $2; n++} END {if (n == 3) printf "%.0f", seconds / 60; else print "missing"}' \
      "${steps[@]}")
    gigabytes=$(awk '/^elapsed_s / {if ($4 > peak) peak = $4; n++} END {if (n == 3) printf "%.1f", peak / 1048576; else print "missing"}' \
      "${steps[@]}")
  fi
  values="$cells $macros $area $util $setup_wc $setup_bc $hold_wc $hold_bc $drc $routed $unrouted $minutes $gigabytes"
  printf "%-30s %8s %5s %10s %5s %9s %9s %9s %9s %5s %8s %8s %7s %7s\n" "$name" $values >>"$rows"

  # A missing figure, slack without extracted parasitics, a negative slack, a DRC violation
  # or an unrouted net fails the unit
  verdict=pass
  if [[ " $values " == *" missing "* ]]; then
    verdict=missing
  elif ! grep -q "^parasitics extracted" "$report"; then
    verdict="no extracted parasitics"
  elif [[ " $setup_wc $setup_bc $hold_wc $hold_bc " == *" -"* ]] || [ "$drc" != 0 ] || [ "$unrouted" != 0 ]; then
    verdict=fail
  fi
  if [ $verdict != pass ]; then
    echo "$name: $verdict" >>"$rows"
    status=1
  fi
  tree=$(cat "$unit_work/$name.tree" 2>/dev/null || echo missing)
  time="$minutes min, $gigabytes GB"
  [ "$minutes" = missing ] && time=missing
  echo "   \"$top ($variant, $label)\", \"$cells$([ "$macros" != 0 ] && echo " and $macros macro")\", \"$area, $util %\", \"$setup_wc, $setup_bc\", \"$hold_wc, $hold_bc\", \"$drc, $routed, $unrouted\", \"$time\", \"$tree\"" >>"$table"
done < <(grep -v "^#" syn/pnr_units.txt)

cat "$rows"
exit $status
