// Cover points of the histogram: readouts while counting and commands during a clear.
module stg_hist_cov
  import stg_pkg::*;
(
    input logic                  clk_dsp,
    input logic                  rst_dsp_n,
    input logic [           1:0] state,
    input logic                  run,
    input logic                  stop,
    input logic                  read_pending,
    input logic                  serve_read,
    input logic [HIST_BIN_W-1:0] read_bin,
    input logic                  op_needs_read,
    input logic [HIST_BIN_W-1:0] op_bin,
    input logic                  defer_op,
    input logic                  merge,
    input logic                  full_event
);
  // Encodings of the histogram state
  localparam logic [1:0] STATE_CLEAR = 2'd1;
  localparam logic [1:0] STATE_COUNT = 2'd2;

  default clocking @(posedge clk_dsp);
  endclocking

  default disable iff (!rst_dsp_n);

  // READOUT
  c_hist_read_counting :
  cover property (serve_read && state == STATE_COUNT);
  c_hist_read_same_bin :
  cover property (serve_read && op_needs_read && op_bin == read_bin && state == STATE_COUNT);
  c_hist_read_deferred :
  cover property (defer_op);
  c_hist_read_waits :
  cover property (read_pending && !serve_read);
  c_hist_read_clearing :
  cover property (serve_read && state == STATE_CLEAR);
  c_hist_deferred_merge :
  cover property (merge);

  // COMMANDS AND SATURATION
  c_hist_run_clearing :
  cover property (run && state == STATE_CLEAR);
  c_hist_stop_clearing :
  cover property (stop && !run && state == STATE_CLEAR);
  c_hist_run_and_stop :
  cover property (run && stop);
  c_hist_full :
  cover property (full_event);

endmodule

bind stg_hist stg_hist_cov u_cov (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .state(state_q),
    .run(run),
    .stop(stop),
    .read_pending(read_pending_q),
    .serve_read(serve_read),
    .read_bin(read_bin_q),
    .op_needs_read(op_needs_read),
    .op_bin(op_bin),
    .defer_op(defer_op),
    .merge(merge),
    .full_event(full_event)
);
