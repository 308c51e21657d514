#!/bin/sh
# Usage: regs_cdc_cost.sh BUILD
# Prints the flip-flops of each handshake module, with those of its synchronizers apart.
set -eu
build=$1
work=$build/regs_cdc_cost
mkdir -p "$work"
common="rtl/pkg/stg_pkg.sv rtl/common/stg_hs_send.sv rtl/common/stg_hs_recv.sv"
common="$common rtl/common/stg_event_cdc_src.sv rtl/common/stg_event_cdc_dst.sv"

# The synchronizer as a black box, to count the other flip-flops alone
cat >"$work/stg_sync_2ff_box.sv" <<'BOX'
(* blackbox *)
module stg_sync_2ff #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);
endmodule
BOX

flops() {
  # Keep the state encoding of the RTL, so that the count is that of the source
  # shellcheck disable=SC2086
  yosys -q -l "$work/$1_$2.log" \
    -p "read_slang $3 $common --top $1; synth -top $1 -flatten -nofsm; tee -q -o $work/$1_$2.stat stat" >/dev/null
  awk '/\$_.*DFF.*_/ {count += $1} END {print count + 0}' "$work/$1_$2.stat"
}

printf '%-20s %6s %6s %6s\n' module sync other total
for module in stg_hs_send stg_hs_recv stg_event_cdc_dst stg_event_cdc_src; do
  total=$(flops "$module" full rtl/common/stg_sync_2ff.sv)
  other=$(flops "$module" box "$work/stg_sync_2ff_box.sv")
  printf '%-20s %6d %6d %6d\n' "$module" "$((total - other))" "$other" "$total"
done
