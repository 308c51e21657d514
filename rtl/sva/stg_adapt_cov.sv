// Cover points of the adaptation engine: writes held at a bound and zeroed disabled taps.
module stg_adapt_cov
  import stg_pkg::*;
#(
    parameter int unsigned SUM_W = 32
) (
    input logic                    clk_dsp,
    input logic                    rst_dsp_n,
    input logic                    write,
    input logic                    zero,
    input logic signed [SUM_W-1:0] sum,
    input logic signed [SUM_W-1:0] sum_low,
    input logic signed [SUM_W-1:0] sum_high,
    input logic                    level_update,  // a level written on this edge
    input logic                    catchup  // level_catchup of the engine
);
  default clocking @(posedge clk_dsp);
  endclocking

  default disable iff (!rst_dsp_n);

  // BOUNDS
  c_adapt_clamp_low :
  cover property (write && !zero && sum < sum_low);
  c_adapt_clamp_high :
  cover property (write && !zero && sum > sum_high);
  c_adapt_zero_tap :
  cover property (write && zero);

  // LEVEL CATCH-UP
  c_adapt_level_catchup :
  cover property (level_update && $past(catchup, LAT_ADAPT));

endmodule

bind stg_adapt stg_adapt_cov #(
    .SUM_W(SUM_W)
) u_cov (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .write(a_write_q),
    .zero(a_zero_q),
    .sum(sum),
    .sum_low(sum_low),
    .sum_high(sum_high),
    .level_update(upd.valid && (upd.sel >= UPD_SEL_W'(UPD_LEVEL0))),
    .catchup(level_catchup)
);
