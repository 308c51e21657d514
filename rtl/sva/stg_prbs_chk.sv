// Assertions for the PRBS checker: sync rules, error count and saturating counters.
module stg_prbs_chk
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160
) (
    input logic                         clk_dsp,
    input logic                         rst_dsp_n,
    input logic                         enable,
    input logic                         clear,
    input logic                         sync,
    input logic                         acquire,
    input logic                         checked,
    input logic                         loss,
    input logic [          2*LANES-1:0] mismatch_q,
    input logic                         counted,
    input logic [$clog2(2*LANES+1)-1:0] block_errors,
    input logic [       PRBS_ERR_W-1:0] errors,
    input logic [      PRBS_BITS_W-1:0] bits,
    input logic                         error_event
);

  localparam int unsigned BITS = 2 * LANES;
  localparam longint ERRORS_MAX = (longint'(1) << PRBS_ERR_W) - 1;
  localparam longint BITS_MAX = (longint'(1) << PRBS_BITS_W) - 1;

  function automatic longint saturate(longint value, longint limit);
    return (value > limit) ? limit : value;
  endfunction

  // The first edge has no past sample, so the checks start one edge later
  logic past_known;
  initial past_known = 1'b0;
  always @(posedge clk_dsp) past_known <= 1'b1;

  // SYNC
  a_checked_in_sync :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) checked |-> sync && enable);

  a_acquire_out_of_sync :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) acquire |-> !sync && enable);

  a_sync_rises_on_acquire :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && $past(
      rst_dsp_n
  ) && sync && !$past(
      sync
  ) |-> $past(
      acquire && !loss
  ));

  a_sync_falls_on_loss :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && $past(
      rst_dsp_n
  ) && !sync && $past(
      sync
  ) |-> $past(
      loss || !enable
  ));

  a_loss_threshold :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    loss == (counted && int'(block_errors) >= int'(PRBS_LOSS_ERRORS)));

  // ERROR COUNT OF A BLOCK
  a_block_errors :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && $past(
      rst_dsp_n
  ) && counted |-> block_errors == $countones(
      $past(mismatch_q)
  ));

  // Both edges of the span must be out of reset, because a reset on either clears a stage
  a_counted_follows_checked :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && $past(
      rst_dsp_n
  ) && $past(
      rst_dsp_n, 2
  ) |-> counted == $past(
      checked, 2
  ));

  a_reset_clears_count :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && !$past(
      rst_dsp_n
  ) |-> !counted);

  a_event :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    error_event == (counted && block_errors != 0));

  // COUNTERS
  a_clear :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && $past(
      rst_dsp_n && clear
  ) |-> errors == '0 && bits == '0);

  a_count :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && $past(
      rst_dsp_n && !clear && counted
  ) |-> longint'(errors) == saturate(
      longint'($past(errors)) + longint'($past(block_errors)), ERRORS_MAX
  ) && longint'(bits) == saturate(
      longint'($past(bits)) + longint'(BITS), BITS_MAX
  ));

  a_hold :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && $past(
      rst_dsp_n && !clear && !counted
  ) |-> $stable(
      errors
  ) && $stable(
      bits
  ));

endmodule

bind stg_prbs stg_prbs_chk #(
    .LANES(LANES)
) u_stg_prbs_chk (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .enable(enable),
    .clear(clear),
    .sync(sync_q),
    .acquire(acquire),
    .checked(checked),
    .loss(loss),
    .mismatch_q(mismatch_q),
    .counted(counted_q),
    .block_errors(block_errors_q),
    .errors(errors_q),
    .bits(bits_q),
    .error_event(error_event)
);
