`timescale 1ps / 1ps
module stg_ctl_fresh_chk
  import stg_ctl_tb_pkg::*;
(
    input logic pclk,
    input logic presetn,
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic apb_done,  // APB flag state in DONE
    input logic apb_flag_first,  // first stages of the flag and seen synchronizers
    input logic apb_seen_first,
    input logic dsp_flag_first,
    input logic dsp_seen_first,
    input logic receive_busy,  // a request synchronizer stage or an acknowledge is high
    stg_cdc_if cdc
);

  // A tag is the reset count of the flag's side when the flag was sampled, and -1 for a level
  // that comes from a synchronizer reset. A level is fresh when its tag is the current count.
  // Each side works on the state left by its last edge, so a first stage that does not hold
  // the last sample kept its old value, and its old tag, as the replay's late stages do.
  localparam int STALE = -1;

  logic apb_live;
  logic dsp_live;
  int   apb_resets;
  int   dsp_resets;

  initial begin
    apb_live   = 1'b0;
    dsp_live   = 1'b0;
    apb_resets = 0;
    dsp_resets = 0;
  end

  always @(posedge pclk) begin
    if (presetn === 1'b0) begin
      apb_live   <= 1'b1;
      apb_resets <= apb_resets + 1;
    end
  end

  always @(posedge clk_dsp) begin
    if (rst_dsp_n === 1'b0) begin
      dsp_live   <= 1'b1;
      dsp_resets <= dsp_resets + 1;
    end
  end

  // DSP SIDE
  // APB flag into apb_rst_seen, and dsp_rst_seen into the DSP flag state
  logic dsp_rst_last;  // rst_dsp_n at the last DSP edge
  logic flag_sample;
  int   flag_sample_tag;
  int   flag_first_tag;
  int   flag_second_tag;
  logic apb_seen_last;
  int   apb_seen_tag;
  int   apb_seen_rise_tag;  // tag apb_rst_seen takes if it rose on the last edge
  logic answer_sample;
  int   answer_sample_tag;
  int   answer_first_tag;
  int   answer_second_tag;
  logic dsp_ready_last;
  logic dsp_done_entered;  // on the edge before the last
  logic dsp_done_fresh;
  logic seen_rose_fresh;
  logic requested_since_apb_reset;
  int   dsp_seen_tag_now;

  always @(posedge clk_dsp) begin
    int first;
    int second;
    int seen;
    int answer_first;
    int answer_second;
    first = flag_first_tag;
    second = flag_second_tag;
    seen = apb_seen_tag;
    answer_first = answer_first_tag;
    answer_second = answer_second_tag;

    // State after the last edge
    if (dsp_rst_last !== 1'b1) begin
      first = STALE;
      second = STALE;
      seen = STALE;
      answer_first = STALE;
      answer_second = STALE;
    end else begin
      first  = (apb_flag_first === flag_sample) ? flag_sample_tag : flag_first_tag;
      second = flag_first_tag;
      if (cdc.apb_rst_seen === 1'b1 && apb_seen_last !== 1'b1) seen = flag_second_tag;
      answer_first  = (dsp_seen_first === answer_sample) ? answer_sample_tag : answer_first_tag;
      answer_second = answer_first_tag;
    end
    dsp_done_entered <= dsp_rst_last === 1'b1 && cdc.dsp_ready === 1'b1 && dsp_ready_last !== 1'b1;
    dsp_done_fresh <= answer_second_tag == dsp_resets;
    seen_rose_fresh <= dsp_rst_last === 1'b1 && cdc.apb_rst_seen === 1'b1 &&
        apb_seen_last !== 1'b1 && flag_second_tag == apb_resets && !requested_since_apb_reset;

    flag_first_tag <= first;
    flag_second_tag <= second;
    apb_seen_tag <= seen;
    apb_seen_rise_tag <= second;
    answer_first_tag <= answer_first;
    answer_second_tag <= answer_second;
    apb_seen_last <= cdc.apb_rst_seen;
    dsp_ready_last <= cdc.dsp_ready;
    dsp_rst_last <= rst_dsp_n;

    // Samples of this edge
    flag_sample <= cdc.apb_rst_flag;
    flag_sample_tag <= apb_resets;
    answer_sample <= cdc.dsp_rst_seen;
    answer_sample_tag <= dsp_seen_tag_now;
  end

  // CONFIGURATION SIDE
  // DSP flag into dsp_rst_seen, and apb_rst_seen into the APB flag state
  logic apb_rst_last;
  logic dsp_flag_sample;
  int   dsp_flag_sample_tag;
  int   dsp_flag_first_tag;
  int   dsp_flag_second_tag;
  logic dsp_seen_last;
  int   dsp_seen_tag;
  int   dsp_seen_rise_tag;
  logic apb_answer_sample;
  int   apb_answer_sample_tag;
  int   apb_answer_first_tag;
  int   apb_answer_second_tag;
  logic apb_done_last;
  logic apb_done_entered;
  logic apb_done_fresh;
  int   apb_seen_tag_now;

  // Tags of the seens as the other side samples them now
  assign apb_seen_tag_now = (cdc.apb_rst_seen === 1'b1 && apb_seen_last !== 1'b1) ?
      apb_seen_rise_tag : apb_seen_tag;
  assign dsp_seen_tag_now = (cdc.dsp_rst_seen === 1'b1 && dsp_seen_last !== 1'b1) ?
      dsp_seen_rise_tag : dsp_seen_tag;

  always @(posedge pclk) begin
    int first;
    int second;
    int seen;
    int answer_first;
    int answer_second;
    first = dsp_flag_first_tag;
    second = dsp_flag_second_tag;
    seen = dsp_seen_tag;
    answer_first = apb_answer_first_tag;
    answer_second = apb_answer_second_tag;
    if (apb_rst_last !== 1'b1) begin
      first = STALE;
      second = STALE;
      seen = STALE;
      answer_first = STALE;
      answer_second = STALE;
    end else begin
      first  = (dsp_flag_first === dsp_flag_sample) ? dsp_flag_sample_tag : dsp_flag_first_tag;
      second = dsp_flag_first_tag;
      if (cdc.dsp_rst_seen === 1'b1 && dsp_seen_last !== 1'b1) seen = dsp_flag_second_tag;
      answer_first = (apb_seen_first === apb_answer_sample) ? apb_answer_sample_tag :
          apb_answer_first_tag;
      answer_second = apb_answer_first_tag;
    end
    apb_done_entered <= apb_rst_last === 1'b1 && apb_done === 1'b1 && apb_done_last !== 1'b1;
    apb_done_fresh <= apb_answer_second_tag == apb_resets;

    dsp_flag_first_tag <= first;
    dsp_flag_second_tag <= second;
    dsp_seen_tag <= seen;
    dsp_seen_rise_tag <= second;
    apb_answer_first_tag <= answer_first;
    apb_answer_second_tag <= answer_second;
    dsp_seen_last <= cdc.dsp_rst_seen;
    apb_done_last <= apb_done;
    apb_rst_last <= presetn;

    dsp_flag_sample <= cdc.dsp_rst_flag;
    dsp_flag_sample_tag <= dsp_resets;
    apb_answer_sample <= cdc.apb_rst_seen;
    apb_answer_sample_tag <= apb_seen_tag_now;

    if (presetn !== 1'b1) requested_since_apb_reset <= 1'b0;
    else if ({cdc.clear_req, cdc.hist_req, cdc.cmd_req, cdc.commit_req} != '0)
      requested_since_apb_reset <= 1'b1;
  end

  // verilog_format: off
  // OWN FLAG ANSWERED AND QUIET AT THE APB SEEN
  a_apb_own_flag :
  assert property (@(posedge pclk) disable iff (!apb_live || !dsp_live)
      apb_done_entered |-> apb_done_fresh)
  else bench_error("APB flag state entered DONE on a seen that is not fresh");

  a_dsp_own_flag :
  assert property (@(posedge clk_dsp) disable iff (!apb_live || !dsp_live)
      dsp_done_entered |-> dsp_done_fresh)
  else bench_error("DSP flag state entered DONE on a seen that is not fresh");

  a_apb_seen_quiet :
  assert property (@(posedge clk_dsp) disable iff (!apb_live || !dsp_live)
      seen_rose_fresh |-> !$past(receive_busy))
  else bench_error("apb_rst_seen rose on a fresh sample with a request or acknowledge up");
  // verilog_format: on

endmodule
