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
  int   apb_seen_tag_now;
  int   dsp_seen_tag_now;
  logic dsp_done_entered;  // on the edge before the last
  logic dsp_done_fresh;
  logic apb_seen_rose_fresh;
  logic requested_at_dsp_edge;  // requested_since_apb_reset at the last DSP edge
  logic requested_since_apb_reset;

  stg_ctl_fresh_tags u_dsp_tags (
      .clk            (clk_dsp),
      .rst_n          (rst_dsp_n),
      .own_resets     (dsp_resets),
      .flag_resets    (apb_resets),
      .flag           (cdc.apb_rst_flag),
      .flag_first     (apb_flag_first),
      .seen           (cdc.apb_rst_seen),
      .answer         (cdc.dsp_rst_seen),
      .answer_first   (dsp_seen_first),
      .answer_tag     (dsp_seen_tag_now),
      .done           (cdc.dsp_ready),
      .seen_tag_now   (apb_seen_tag_now),
      .done_entered   (dsp_done_entered),
      .done_fresh     (dsp_done_fresh),
      .seen_rose_fresh(apb_seen_rose_fresh)
  );

  always @(posedge clk_dsp) requested_at_dsp_edge <= requested_since_apb_reset;

  // CONFIGURATION SIDE
  // DSP flag into dsp_rst_seen, and apb_rst_seen into the APB flag state
  logic apb_done_entered;
  logic apb_done_fresh;
  logic dsp_seen_rose_fresh;  // not checked

  stg_ctl_fresh_tags u_apb_tags (
      .clk            (pclk),
      .rst_n          (presetn),
      .own_resets     (apb_resets),
      .flag_resets    (dsp_resets),
      .flag           (cdc.dsp_rst_flag),
      .flag_first     (dsp_flag_first),
      .seen           (cdc.dsp_rst_seen),
      .answer         (cdc.apb_rst_seen),
      .answer_first   (apb_seen_first),
      .answer_tag     (apb_seen_tag_now),
      .done           (apb_done),
      .seen_tag_now   (dsp_seen_tag_now),
      .done_entered   (apb_done_entered),
      .done_fresh     (apb_done_fresh),
      .seen_rose_fresh(dsp_seen_rose_fresh)
  );

  always @(posedge pclk) begin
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
      apb_seen_rose_fresh && !requested_at_dsp_edge |-> !$past(receive_busy))
  else bench_error("apb_rst_seen rose on a fresh sample with a request or acknowledge up");
  // verilog_format: on

endmodule

// Tags of one side, for the other side's flag on its way into this side's seen and for the
// other side's seen of this side's flag on its way back into this side's flag state
module stg_ctl_fresh_tags (
    input logic clk,
    input logic rst_n,
    input int own_resets,  // reset count of this side
    input int flag_resets,  // reset count of the flag's side
    input logic flag,  // the other side's flag
    input logic flag_first,  // its first stage on this side
    input logic seen,  // this side's seen of that flag
    input logic answer,  // the other side's seen of this side's flag
    input logic answer_first,  // its first stage on this side
    input int answer_tag,  // tag of the answer as sampled now
    input logic done,  // this side's flag state in DONE
    output int seen_tag_now,  // tag of the seen as the other side samples it now
    output logic done_entered,  // on the edge before the last
    output logic done_fresh,
    output logic seen_rose_fresh
);

  // A tag is the reset count of the flag's side when the flag was sampled, and -1 for a level
  // that comes from a synchronizer reset. A level is fresh when its tag is the current count.
  // Each side works on the state left by its last edge, so a first stage that does not hold
  // the last sample kept its old value, and its old tag, as the replay's late stages do.
  localparam int STALE = -1;

  logic rst_last;  // rst_n at the last edge
  logic flag_sample;
  int   flag_sample_tag;
  int   flag_first_tag;
  int   flag_second_tag;
  logic seen_last;
  int   seen_tag;
  int   seen_rise_tag;  // tag the seen takes if it rose on the last edge
  logic answer_sample;
  int   answer_sample_tag;
  int   answer_first_tag;
  int   answer_second_tag;
  logic done_last;

  assign seen_tag_now = (seen === 1'b1 && seen_last !== 1'b1) ? seen_rise_tag : seen_tag;

  always @(posedge clk) begin
    int first;
    int second;
    int seen_next;
    int answer_first_next;
    int answer_second_next;
    first = flag_first_tag;
    second = flag_second_tag;
    seen_next = seen_tag;
    answer_first_next = answer_first_tag;
    answer_second_next = answer_second_tag;

    // State after the last edge
    if (rst_last !== 1'b1) begin
      first = STALE;
      second = STALE;
      seen_next = STALE;
      answer_first_next = STALE;
      answer_second_next = STALE;
    end else begin
      first  = (flag_first === flag_sample) ? flag_sample_tag : flag_first_tag;
      second = flag_first_tag;
      if (seen === 1'b1 && seen_last !== 1'b1) seen_next = flag_second_tag;
      answer_first_next  = (answer_first === answer_sample) ? answer_sample_tag : answer_first_tag;
      answer_second_next = answer_first_tag;
    end
    done_entered <= rst_last === 1'b1 && done === 1'b1 && done_last !== 1'b1;
    done_fresh <= answer_second_tag == own_resets;
    seen_rose_fresh <= rst_last === 1'b1 && seen === 1'b1 && seen_last !== 1'b1 &&
        flag_second_tag == flag_resets;

    flag_first_tag <= first;
    flag_second_tag <= second;
    seen_tag <= seen_next;
    seen_rise_tag <= second;
    answer_first_tag <= answer_first_next;
    answer_second_tag <= answer_second_next;
    seen_last <= seen;
    done_last <= done;
    rst_last <= rst_n;

    // Samples of this edge
    flag_sample <= flag;
    flag_sample_tag <= flag_resets;
    answer_sample <= answer;
    answer_sample_tag <= answer_tag;
  end

endmodule
