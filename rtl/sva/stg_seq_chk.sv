// Assertions of the bring-up sequencer: legal state, timer bounds, grants and its commit requests.
module stg_seq_chk
  import stg_pkg::*;
(
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic [15:0] t_sigdet,
    input logic [15:0] t_agc,
    input logic [15:0] t_acq,
    input logic [15:0] t_ffe,
    input logic [15:0] t_track,
    input logic [3:0] epoch_log2,
    input seq_state_e state_q,
    input logic [15:0] timer_q,
    input logic commit_done_q,
    input logic req_q,
    input group_mask_t req_mask_q,
    input gear_grp_t req_gear_q,
    input logic seq_done,
    input logic sw_grant,
    input logic sw_abort,
    input logic adapt_run,
    input logic agc_run,
    input logic agc_fast,
    input logic agc_track,
    input logic cdr_hold
);

  localparam int unsigned DWELL_W = 17;

  logic timed;  // the state has a running timer
  logic [15:0] limit;
  logic first_cycle;
  seq_state_e state_seen;
  logic [DWELL_W-1:0] dwell_q;
  logic [DWELL_W-1:0] dwell;  // cycles since state_q took its value

  // DWELL COUNT
  // Counted here rather than read from timer_q, so a timer that stops counting still fails
  // the bound below
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      first_cycle <= 1'b1;
      state_seen  <= SEQ_IDLE;
      dwell_q     <= '0;
    end else begin
      first_cycle <= 1'b0;
      state_seen  <= state_q;
      dwell_q     <= dwell;
    end
  end

  always_comb begin
    if (first_cycle || state_q != state_seen) begin
      dwell = '0;
    end else if (dwell_q != '1) begin
      dwell = dwell_q + 1'b1;
    end else begin
      dwell = dwell_q;
    end
  end

  always_comb begin
    timed = 1'b1;
    limit = '0;
    unique case (state_q)
      SEQ_WAIT_SIGNAL: limit = t_sigdet;
      SEQ_AGC: limit = t_agc;
      SEQ_ACQUIRE, SEQ_REACQUIRE: limit = t_acq;
      SEQ_FFE: limit = t_ffe;
      SEQ_MLSE: limit = t_track;
      SEQ_TRACK: begin
        timed = !commit_done_q;
        limit = t_track;
      end
      default: timed = 1'b0;
    endcase
  end

  // STATE
  a_legal_state :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) state_q <= SEQ_FAIL);

  // Progress: a timed state never outlives its timer
  a_timer_bound :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      timed && (dwell >= DWELL_W'(limit)) |=> state_q != $past(
      state_q
  ));

  a_timer_counts :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      DWELL_W'(timer_q) == ((dwell > DWELL_W'(16'hffff)) ? DWELL_W'(16'hffff) : dwell));

  // The limit holds while the state runs: no commit changes the CTRL group of the working set
  // in a timed state, so the bound above is counted against one timer
  a_limit_held :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      timed && !first_cycle && (state_q == state_seen) |-> $stable(
      limit
  ));

  // A sequencer request ends by seq_done within a software commit's drain, its own copy wait,
  // one epoch and its drain
  logic [ 3:0] epoch_bits;
  logic [16:0] commit_limit;
  logic [16:0] request_age_q;

  assign epoch_bits   = (epoch_log2 < 4'd4) ? 4'd4 : epoch_log2;
  assign commit_limit = (17'd1 << epoch_bits) + 17'(2 * DRAIN_CYCLES + COPY_WAIT + 3);

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n || !req_q) begin
      request_age_q <= '0;
    end else if (request_age_q != '1) begin
      request_age_q <= request_age_q + 1'b1;
    end
  end

  a_commit_bound :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      req_q |-> request_age_q <= commit_limit);

  // GRANTS
  a_grant_states :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_grant |-> state_q inside {SEQ_IDLE, SEQ_FAIL, SEQ_TRACK});

  a_grant_after_track_commit :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_grant && (state_q == SEQ_TRACK) |-> commit_done_q);

  a_no_grant_with_request :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) sw_grant |-> !req_q);

  a_abort_on_leaving :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) sw_abort |-> $past(
      state_q
  ) inside {SEQ_IDLE, SEQ_FAIL, SEQ_TRACK} && state_q != $past(
      state_q
  ));

  // SEQUENCER REQUESTS
  a_request_held :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      req_q && !seq_done |=> req_q && $stable(
      req_mask_q
  ) && $stable(
      req_gear_q
  ));

  a_request_falls_after_done :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) req_q && seq_done |=> !req_q);

  a_request_groups :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      req_q |-> req_mask_q inside {group_mask_t'(1 << GRP_GEAR), group_mask_t'(1 << GRP_MLSE)});

  // LOOP ENABLES
  a_no_adaptation_while_acquiring :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      state_q inside {SEQ_WAIT_SIGNAL, SEQ_AGC, SEQ_ACQUIRE, SEQ_REACQUIRE} |-> !adapt_run);

  a_no_adaptation_in_fail :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) state_q == SEQ_FAIL |-> !adapt_run);

  a_hold_without_signal :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      cdr_hold |-> state_q == SEQ_WAIT_SIGNAL && !agc_run);

  // The AGC's TRACK band and long windows apply in TRACK only, where its steps are allowed
  a_agc_track :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      agc_track == (state_q == SEQ_TRACK) && agc_fast == (state_q == SEQ_AGC) &&
      (!agc_track || agc_run) && (!agc_fast || agc_run));

endmodule

bind stg_seq stg_seq_chk u_chk (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .t_sigdet(t_sigdet),
    .t_agc(t_agc),
    .t_acq(t_acq),
    .t_ffe(t_ffe),
    .t_track(t_track),
    .epoch_log2(sets.work_tag ? sets.set1.ctrl.epoch_log2 : sets.set0.ctrl.epoch_log2),
    .state_q(state_q),
    .timer_q(timer_q),
    .commit_done_q(commit_done_q),
    .req_q(req_q),
    .req_mask_q(req_mask_q),
    .req_gear_q(req_gear_q),
    .seq_done(seq.seq_done),
    .sw_grant(seq.sw_grant),
    .sw_abort(seq.sw_abort),
    .adapt_run(adapt_run),
    .agc_run(agc_run),
    .agc_fast(agc_fast),
    .agc_track(agc_track),
    .cdr_hold(cdr_hold)
);
