// Assertions of the bring-up sequencer: exits, timers, events, grants and its commit requests.
module stg_seq_chk
  import stg_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_LR
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic start,
    input logic signal_detect,
    input logic lock,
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
    input logic req_current_q,
    input group_mask_t req_mask_q,
    input gear_grp_t req_gear_q,
    input logic seq_done,
    input logic sw_grant,
    input logic sw_abort,
    input logic adapt_run,
    input logic agc_run,
    input logic agc_fast,
    input logic agc_track,
    input logic cdr_hold,
    input logic cdr_scale,
    input logic cdr_service,
    input logic bringup_done,
    input logic bringup_fail,
    input logic [BRINGUP_W-1:0] bringup_cycles
);

  localparam int unsigned DWELL_W = 17;

  logic timed;  // the state has a running timer
  logic [15:0] limit;
  logic first_cycle;
  seq_state_e state_seen;
  logic [DWELL_W-1:0] dwell_q;
  logic [DWELL_W-1:0] dwell;  // cycles since state_q took its value
  logic expired;
  logic lock_seen_q;
  logic lock_fall;
  logic track_done;  // TRACK's own commit is done on this edge
  logic trained_q;
  logic loss_of_signal;
  logic loss_of_lock;
  logic progress;
  seq_state_e progress_state;
  seq_state_e timer_state;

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
        timed = !commit_done_q && !track_done;
        limit = t_track;
      end
      default: timed = 1'b0;
    endcase
  end

  assign expired = dwell >= DWELL_W'(limit);

  // EXIT ORDER
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      lock_seen_q <= 1'b0;
      trained_q   <= 1'b0;
    end else begin
      lock_seen_q <= lock;
      if (start && state_q inside {SEQ_IDLE, SEQ_FAIL}) begin
        trained_q <= 1'b0;
      end else if (track_done) begin
        trained_q <= 1'b1;
      end
    end
  end

  assign lock_fall = lock_seen_q && !lock;
  assign track_done = state_q == SEQ_TRACK && req_q && seq_done && req_current_q;
  assign loss_of_signal = !signal_detect &&
      (state_q inside {SEQ_AGC, SEQ_ACQUIRE, SEQ_FFE, SEQ_MLSE, SEQ_TRACK, SEQ_REACQUIRE});
  assign loss_of_lock = signal_detect && lock_fall &&
      (state_q inside {SEQ_FFE, SEQ_MLSE, SEQ_TRACK});

  always_comb begin
    progress = 1'b0;
    progress_state = state_q;
    timer_state = SEQ_FAIL;
    unique case (state_q)
      SEQ_IDLE, SEQ_FAIL: begin
        progress = start;
        progress_state = SEQ_WAIT_SIGNAL;
      end
      SEQ_WAIT_SIGNAL: begin
        progress = signal_detect;
        progress_state = SEQ_AGC;
      end
      SEQ_AGC: timer_state = trained_q ? SEQ_REACQUIRE : SEQ_ACQUIRE;
      SEQ_ACQUIRE: begin
        progress = commit_done_q && lock;
        progress_state = SEQ_FFE;
      end
      SEQ_FFE: timer_state = (VARIANT == VARIANT_LR) ? SEQ_MLSE : SEQ_TRACK;
      SEQ_MLSE: begin
        progress = commit_done_q;
        progress_state = SEQ_TRACK;
      end
      SEQ_TRACK: begin
        progress = commit_done_q || track_done;
        progress_state = SEQ_TRACK;
      end
      SEQ_REACQUIRE: begin
        progress = commit_done_q && lock;
        progress_state = SEQ_TRACK;
      end
      default: ;
    endcase
  end

  a_loss_of_signal_first :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      loss_of_signal |=> state_q == SEQ_WAIT_SIGNAL);

  a_loss_of_lock_in_track :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      loss_of_lock && state_q == SEQ_TRACK |=> state_q == SEQ_REACQUIRE);

  a_loss_of_lock_in_training :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      loss_of_lock && state_q != SEQ_TRACK |=> state_q == SEQ_ACQUIRE);

  // A TRACK commit done on the edge its timer expires keeps TRACK
  a_progress_before_timer :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      !loss_of_signal && !loss_of_lock && progress |=> state_q == $past(
      progress_state
  ));

  a_timer_last :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      !loss_of_signal && !loss_of_lock && !progress && timed && expired |=> state_q == $past(
      timer_state
  ));

  // A START is taken in IDLE and FAIL only, so one on the edge that enters FAIL is dropped
  a_no_other_exit :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      !loss_of_signal && !loss_of_lock && !progress && !(timed && expired) |=> $stable(
      state_q
  ));

  // STATE
  a_legal_state :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) state_q <= SEQ_FAIL);

  // Progress: a timed state never outlives its timer
  a_timer_bound :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      timed && expired |=> state_q != $past(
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

  // EVENTS AND BRING-UP TIME
  logic counting_q;
  logic [BRINGUP_W-1:0] count_q;
  logic [BRINGUP_W-1:0] count_next;

  assign count_next = (count_q == '1) ? count_q : count_q + 1'b1;

  // Counted from the leave of WAIT_SIGNAL on signal detect to TRACK's commit done, whatever
  // state the same edge enters
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      counting_q <= 1'b0;
      count_q <= '0;
    end else if (state_q == SEQ_WAIT_SIGNAL && signal_detect) begin
      counting_q <= 1'b1;
      count_q <= '0;
    end else if (state_q inside {SEQ_WAIT_SIGNAL, SEQ_FAIL} || track_done) begin
      counting_q <= 1'b0;
    end else if (counting_q) begin
      count_q <= count_next;
    end
  end

  a_bringup_done :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) track_done |=> bringup_done);

  a_bringup_done_only :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) !track_done |=> !bringup_done);

  a_bringup_fail :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      1'b1 |=> bringup_fail == (state_q == SEQ_FAIL && $past(
      state_q
  ) != SEQ_FAIL));

  a_bringup_length :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      counting_q && track_done |=> bringup_cycles == $past(
      count_next
  ));

  a_bringup_length_held :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      !(counting_q && track_done) |=> $stable(
      bringup_cycles
  ));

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

  a_agc_run :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      agc_run == (state_q inside {SEQ_IDLE, SEQ_AGC, SEQ_TRACK, SEQ_REACQUIRE, SEQ_FAIL}));

  // The AGC's wide band applies in TRACK and REACQUIRE, so a follow started in TRACK goes on
  // through a re-acquisition
  a_agc_track :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      agc_track == (state_q inside {SEQ_TRACK, SEQ_REACQUIRE}) && agc_fast == (state_q == SEQ_AGC) &&
      (!agc_track || agc_run) && (!agc_fast || agc_run));

  // SERVICE OUTPUTS
  logic reacquire_entry;
  logic from_track;  // the current REACQUIRE was entered from TRACK
  logic from_track_q;

  assign reacquire_entry = state_q == SEQ_REACQUIRE && (first_cycle || state_seen != SEQ_REACQUIRE);
  assign from_track = reacquire_entry ? (state_seen == SEQ_TRACK) : from_track_q;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      from_track_q <= 1'b0;
    end else begin
      from_track_q <= from_track;
    end
  end

  a_reacquire_entry :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      reacquire_entry |-> !first_cycle && state_seen inside {SEQ_TRACK, SEQ_AGC});

  a_cdr_scale :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      cdr_scale == (state_q inside {SEQ_TRACK, SEQ_REACQUIRE} || trained_q));

  a_cdr_service :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      cdr_service == (state_q == SEQ_TRACK || (state_q == SEQ_REACQUIRE && from_track)));

  a_service_scaled :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) cdr_service |-> cdr_scale);

endmodule

bind stg_seq stg_seq_chk #(
    .VARIANT(VARIANT)
) u_chk (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .start(start),
    .signal_detect(signal_detect),
    .lock(lock),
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
    .req_current_q(req_current_q),
    .req_mask_q(req_mask_q),
    .req_gear_q(req_gear_q),
    .seq_done(seq.seq_done),
    .sw_grant(seq.sw_grant),
    .sw_abort(seq.sw_abort),
    .adapt_run(adapt_run),
    .agc_run(agc_run),
    .agc_fast(agc_fast),
    .agc_track(agc_track),
    .cdr_hold(cdr_hold),
    .cdr_scale(cdr_scale),
    .cdr_service(cdr_service),
    .bringup_done(bringup_done),
    .bringup_fail(bringup_fail),
    .bringup_cycles(bringup_cycles)
);
