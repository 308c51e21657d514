// Assertions for the histogram: readout handshake, clear, forwarding and conservation of hits.
module stg_hist_chk
  import stg_pkg::*;
(
    input logic                    clk_dsp,
    input logic                    rst_dsp_n,
    input logic [             1:0] state,
    input logic                    run,
    input logic                    rd_req,
    input logic                    rd_valid,
    input logic                    read_pending,
    input logic                    serve_read,
    input logic [  HIST_BIN_W-1:0] read_bin,
    input logic                    sample_valid,
    input logic                    held_valid,
    input logic [HIST_COUNT_W-1:0] held_count,
    input logic                    op_valid,
    input logic                    op_from_held,
    input logic [  HIST_BIN_W-1:0] op_bin,
    input logic                    op_needs_read,
    input logic                    defer_op,
    input logic                    issue_op,
    input logic                    update_valid,
    input logic [  HIST_BIN_W-1:0] update_bin,
    input logic [HIST_COUNT_W-1:0] update_step,
    input logic                    update_forward,
    input logic [HIST_COUNT_W-1:0] base,
    input logic [HIST_COUNT_W-1:0] new_count,
    input logic                    ram_rd_en,
    input logic [  HIST_BIN_W-1:0] ram_rd_addr,
    input logic                    ram_wr_en,
    input logic [  HIST_BIN_W-1:0] ram_wr_addr,
    input logic [HIST_COUNT_W-1:0] ram_wr_data,
    input logic                    full_event
);

  localparam logic [1:0] STATE_CLEAR = 2'd1;
  localparam logic [1:0] STATE_COUNT = 2'd2;
  localparam longint COUNT_MAX = (longint'(1) << HIST_COUNT_W) - 1;

  // The first edge has no past sample, so the checks start one edge later
  logic past_known;
  initial past_known = 1'b0;
  always @(posedge clk_dsp) past_known <= 1'b1;

  // BOOKS OF HITS
  // Every sample taken is in the update stage, the deferred hit or the RAM writes
  longint arrived;
  longint written;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n || run) begin
      arrived <= 0;
      written <= 0;
    end else begin
      arrived <= arrived + longint'(sample_valid);
      written <= written + (update_valid ? longint'(update_step) : 0);
    end
  end

  // READOUT HANDSHAKE
  a_one_read_at_a_time :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) rd_req |-> !read_pending);

  a_answer_follows_serve :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && rd_valid |-> $past(
      read_pending && serve_read
  ));

  a_serve_clears_pending :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && $past(
      serve_read && !rd_req
  ) |-> !read_pending);

  a_shared_read_same_bin :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    serve_read && issue_op && op_needs_read |-> op_bin == read_bin);

  // RAM READ PORT
  // The RAM output is taken only in the cycle after its read. A read nobody takes wastes
  // power, and taking the output later would rely on the macro holding it while rd_en is
  // low, which its Liberty view does not state.
  logic ram_data_taken;

  assign ram_data_taken = rd_valid || (update_valid && !update_forward);

  a_ram_read_taken :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && $past(
      rst_dsp_n && ram_rd_en
  ) |-> ram_data_taken);

  a_ram_data_fresh :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && ram_data_taken |->
      $past(
      ram_rd_en
  ) && $past(
      ram_rd_addr
  ) == (rd_valid ? $past(
      read_bin
  ) : update_bin));

  // An update never reads the bin written on the same edge, so the RAM's read-during-write
  // behaviour does not matter to the counts
  a_update_read_not_written :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    issue_op && op_needs_read |-> !(ram_wr_en && ram_wr_addr == op_bin));

  // CLEAR
  a_clear_owns_write_port :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    state == STATE_CLEAR |-> !update_valid && !held_valid && !sample_valid && ram_wr_en
        && ram_wr_data == '0);

  a_samples_only_counting :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && sample_valid |-> $past(
      state == STATE_COUNT
  ));

  // DEFERRED HIT AND UPDATES
  a_held_nonzero :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) held_valid |-> held_count != '0);

  a_defer_has_room :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    defer_op |-> op_valid && (!held_valid || op_from_held) && serve_read);

  a_forward_from_last_write :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    past_known && update_valid && update_forward |->
        $past(
      update_valid
  ) && $past(
      update_bin
  ) == update_bin);

  a_update_saturates :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    update_valid |-> longint'(new_count) ==
        ((longint'(base) + longint'(update_step) > COUNT_MAX) ? COUNT_MAX :
         longint'(base) + longint'(update_step)));

  a_full_event :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    full_event == (update_valid && longint'(new_count) == COUNT_MAX));

  a_no_hit_lost :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) past_known && !$past(
      run
  ) && !(held_valid && longint'(held_count) == COUNT_MAX) |-> arrived == written +
      (held_valid ? longint'(held_count) : 0) + (update_valid ? longint'(update_step) : 0));

endmodule

bind stg_hist stg_hist_chk u_stg_hist_chk (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .state(state_q),
    .run(run),
    .rd_req(rd_req),
    .rd_valid(rd_valid),
    .read_pending(read_pending_q),
    .serve_read(serve_read),
    .read_bin(read_bin_q),
    .sample_valid(sample_valid_q),
    .held_valid(held_valid_q),
    .held_count(held_count_q),
    .op_valid(op_valid),
    .op_from_held(op_from_held),
    .op_bin(op_bin),
    .op_needs_read(op_needs_read),
    .defer_op(defer_op),
    .issue_op(issue_op),
    .update_valid(update_valid_q),
    .update_bin(update_bin_q),
    .update_step(update_step_q),
    .update_forward(update_forward_q),
    .base(base),
    .new_count(new_count),
    .ram_rd_en(ram_rd_en),
    .ram_rd_addr(ram_rd_addr),
    .ram_wr_en(ram_wr_en),
    .ram_wr_addr(ram_wr_addr),
    .ram_wr_data(ram_wr_data),
    .full_event(full_event)
);
