// Assertions for the SNR meter: window counter, restart and the status update.
module stg_snr_chk
  import stg_pkg::*;
(
    input logic                 clk_dsp,
    input logic                 rst_dsp_n,
    input logic                 sum_valid,
    input logic                 window_end,
    input logic [         15:0] window_count,
    input logic [          3:0] snr_window,
    input logic [SNR_SUM_W-1:0] signal_acc,
    input logic [SNR_SUM_W-1:0] error_acc,
    input logic [SNR_SUM_W-1:0] signal_next,
    input logic [SNR_SUM_W-1:0] error_next,
    input logic [SNR_SUM_W-1:0] signal_sum,
    input logic [SNR_SUM_W-1:0] error_sum
);

  // The first edge has no past sample, so the checks start one edge later
  logic past_known;
  initial past_known = 1'b0;
  always @(posedge clk_dsp) past_known <= 1'b1;

  a_window_end :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    window_end == (32'(window_count) + 1 >= (32'd1 << snr_window)));

  a_count_bound :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) window_count < 16'h8000);

  a_restart :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && $past(
      rst_dsp_n && sum_valid && window_end
  ) |-> window_count == '0 && signal_acc == '0 && error_acc == '0 && signal_sum == $past(
      signal_next
  ) && error_sum == $past(
      error_next
  ));

  a_accumulate :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && $past(
      rst_dsp_n && sum_valid && !window_end
  ) |-> signal_acc == $past(
      signal_next
  ) && error_acc == $past(
      error_next
  ) && signal_acc >= $past(
      signal_acc
  ) && error_acc >= $past(
      error_acc
  ) && $stable(
      signal_sum
  ) && $stable(
      error_sum
  ));

  a_invalid_holds :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && $past(
      rst_dsp_n && !sum_valid
  ) |-> $stable(
      window_count
  ) && $stable(
      signal_acc
  ) && $stable(
      error_acc
  ) && $stable(
      signal_sum
  ) && $stable(
      error_sum
  ));

endmodule

bind stg_snr stg_snr_chk u_stg_snr_chk (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .sum_valid(sum_valid_q),
    .window_end(window_end),
    .window_count(window_count_q),
    .snr_window(window_set.ctrl.snr_window),
    .signal_acc(signal_acc_q),
    .error_acc(error_acc_q),
    .signal_next(signal_next),
    .error_next(error_next),
    .signal_sum(signal_sum_out_q),
    .error_sum(error_sum_out_q)
);
