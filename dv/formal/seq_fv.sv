// Sequencer with the real commit controller as its environment; every other input is free.
module seq_fv
  import stg_pkg::*;
#(
    parameter bit SHORT_REACH = 1'b0
) (
    input logic                        clk_dsp,
    input logic                        rst_dsp_n,
    // Configuration side, asynchronous
    input logic                        apb_rst_flag,
    input logic                        dsp_rst_seen,
    input logic                        commit_req,
    input group_mask_t                 commit_mask,
    input bank_t                       commit_bank,
    input ctrl_grp_t                   commit_ctrl,
    // Loops, adaptation and the START command
    input logic                        start,
    input logic                        signal_detect,
    input logic                        lock,
    input logic                        upd_valid,
    input logic                        upd_tag,
    input logic        [UPD_SEL_W-1:0] upd_sel,
    input coef_t                       upd_value
);
  localparam variant_e VARIANT = SHORT_REACH ? VARIANT_SR : VARIANT_LR;

  stg_cdc_if cdc ();
  stg_set_if sets ();
  stg_seq_if seq ();
  stg_upd_if upd ();

  logic                       flip;
  logic       [     CMDS-1:0] cmd_pulse;
  logic                       hist_rd_req;
  logic       [          8:0] hist_rd_addr;
  logic                       agc_run;
  logic                       agc_fast;
  logic                       agc_track;
  logic                       adapt_run;
  logic                       cdr_hold;
  logic                       cdr_scale;
  logic                       cdr_service;
  seq_state_e                 state;
  logic                       bringup_done;
  logic                       bringup_fail;
  logic       [BRINGUP_W-1:0] bringup_cycles;

  assign cdc.apb_rst_flag = apb_rst_flag;
  assign cdc.dsp_rst_seen = dsp_rst_seen;
  assign cdc.commit_req   = commit_req;
  assign cdc.commit_mask  = commit_mask;
  assign cdc.commit_bank  = commit_bank;
  assign cdc.commit_ctrl  = commit_ctrl;
  assign cdc.cmd_req      = '0;
  assign cdc.hist_req     = 1'b0;
  assign cdc.hist_addr    = '0;
  assign cdc.clear_req    = '0;
  assign upd.valid        = upd_valid;
  assign upd.tag          = upd_tag;
  assign upd.sel          = upd_sel;
  assign upd.value        = upd_value;

  stg_commit_ctrl #(
      .VARIANT(VARIANT)
  ) u_ctrl (
      .clk_dsp(clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .cdc(cdc.dsp),
      .sets(sets.ctrl),
      .seq(seq.ctrl),
      .upd(upd.ctrl),
      .flip(flip),
      .cmd_pulse(cmd_pulse),
      .status('0),
      .event_pulse('0),
      .hist_rd_req(hist_rd_req),
      .hist_rd_addr(hist_rd_addr),
      .hist_rd_valid(1'b0),
      .hist_rd_data('0)
  );

  stg_seq #(
      .VARIANT(VARIANT)
  ) u_seq (
      .clk_dsp(clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .sets(sets.stage),
      .seq(seq.seq),
      .start(start),
      .signal_detect(signal_detect),
      .lock(lock),
      .agc_run(agc_run),
      .agc_fast(agc_fast),
      .agc_track(agc_track),
      .adapt_run(adapt_run),
      .cdr_hold(cdr_hold),
      .cdr_scale(cdr_scale),
      .cdr_service(cdr_service),
      .state(state),
      .bringup_done(bringup_done),
      .bringup_fail(bringup_fail),
      .bringup_cycles(bringup_cycles)
  );

  // ENVIRONMENT
  logic init_q = 1'b1;

  always_ff @(posedge clk_dsp) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_dsp_n);
  end

  // OBSERVER
  logic live_q = 1'b0;
  seq_state_e state_prev;
  ctrl_grp_t ctrl_prev;
  logic [15:0] dwell_q;
  logic [15:0] dwell;
  logic [7:0] wait_q;  // cycles a raised request has waited for its copy, saturating
  logic started_q;  // the raised request has been copied
  logic [15:0] limit;
  set_t work_set;

  assign work_set = sets.view(sets.work_tag);
  assign dwell = (!live_q || (state != state_prev)) ? '0 : dwell_q;

  always_ff @(posedge clk_dsp) begin
    live_q <= rst_dsp_n;
    state_prev <= state;
    ctrl_prev <= work_set.ctrl;
    dwell_q <= (dwell == '1) ? dwell : dwell + 1'b1;
    if (!rst_dsp_n || !seq.seq_req) begin
      wait_q <= '0;
      started_q <= 1'b0;
    end else begin
      if (u_ctrl.seq_start) started_q <= 1'b1;
      if (!started_q && !u_ctrl.seq_start && wait_q != '1) wait_q <= wait_q + 1'b1;
    end
  end

  always_comb begin
    unique case (state)
      SEQ_WAIT_SIGNAL: limit = work_set.ctrl.t_sigdet;
      SEQ_AGC: limit = work_set.ctrl.t_agc;
      SEQ_ACQUIRE, SEQ_REACQUIRE: limit = work_set.ctrl.t_acq;
      SEQ_FFE: limit = work_set.ctrl.t_ffe;
      default: limit = work_set.ctrl.t_track;
    endcase
  end

  // EXIT ORDER
  // Next state from the inputs of the last cycle, ranked as loss of signal, loss of lock, lock or
  // commit done, then the timer
  logic lock_seen_q;
  logic trained_q;
  logic track_done;
  seq_state_e expected;
  seq_state_e expected_q;
  logic counting_q;
  logic [BRINGUP_W-1:0] count_q;  // edges since WAIT_SIGNAL was left on signal detect, less one
  logic [BRINGUP_W-1:0] count_next;
  logic length_taken_q;  // the last edge ended a counted bring-up
  logic [BRINGUP_W-1:0] length_q;
  logic [BRINGUP_W-1:0] bringup_prev;
  logic track_done_q;
  logic from_track_q;  // the last REACQUIRE was entered from TRACK
  logic agc_run_row;
  logic adapt_run_row;

  assign track_done = (state == SEQ_TRACK) && seq.seq_req && seq.seq_done && u_seq.req_current_q;

  always_comb begin
    expected = state;
    if (!signal_detect && !(state inside {SEQ_IDLE, SEQ_WAIT_SIGNAL, SEQ_FAIL})) begin
      expected = SEQ_WAIT_SIGNAL;
    end else if (lock_seen_q && !lock && (state inside {SEQ_FFE, SEQ_MLSE, SEQ_TRACK})) begin
      expected = (state == SEQ_TRACK) ? SEQ_REACQUIRE : SEQ_ACQUIRE;
    end else begin
      unique case (state)
        SEQ_IDLE, SEQ_FAIL: if (start) expected = SEQ_WAIT_SIGNAL;
        SEQ_WAIT_SIGNAL: begin
          if (signal_detect) expected = SEQ_AGC;
          else if (dwell >= limit) expected = SEQ_FAIL;
        end
        SEQ_AGC: begin
          if (dwell >= limit) expected = trained_q ? SEQ_REACQUIRE : SEQ_ACQUIRE;
        end
        SEQ_ACQUIRE: begin
          if (u_seq.commit_done_q && lock) expected = SEQ_FFE;
          else if (dwell >= limit) expected = SEQ_FAIL;
        end
        SEQ_FFE: begin
          if (dwell >= limit) expected = SHORT_REACH ? SEQ_TRACK : SEQ_MLSE;
        end
        SEQ_MLSE: begin
          if (u_seq.commit_done_q) expected = SEQ_TRACK;
          else if (dwell >= limit) expected = SEQ_FAIL;
        end
        SEQ_TRACK: begin
          if (!u_seq.commit_done_q && !track_done && dwell >= limit) expected = SEQ_FAIL;
        end
        SEQ_REACQUIRE: begin
          if (u_seq.commit_done_q && lock) expected = SEQ_TRACK;
          else if (dwell >= limit) expected = SEQ_FAIL;
        end
        default: ;
      endcase
    end
  end

  assign count_next = (count_q == '1) ? count_q : count_q + 1'b1;

  always_ff @(posedge clk_dsp) begin
    lock_seen_q <= rst_dsp_n && lock;
    expected_q <= expected;
    track_done_q <= track_done;
    length_taken_q <= counting_q && track_done;
    length_q <= count_next;
    if (!rst_dsp_n) begin
      counting_q <= 1'b0;
      count_q <= '0;
    end else if (state == SEQ_WAIT_SIGNAL && signal_detect) begin
      counting_q <= 1'b1;
      count_q <= '0;
    end else if ((state inside {SEQ_WAIT_SIGNAL, SEQ_FAIL}) || track_done) begin
      counting_q <= 1'b0;
    end else if (counting_q) begin
      count_q <= count_next;
    end
    bringup_prev <= bringup_cycles;
    if (!rst_dsp_n || (start && (state inside {SEQ_IDLE, SEQ_FAIL}))) trained_q <= 1'b0;
    else if (track_done) trained_q <= 1'b1;
    if (!rst_dsp_n) from_track_q <= 1'b0;
    else if (expected == SEQ_REACQUIRE && state != SEQ_REACQUIRE)
      from_track_q <= state == SEQ_TRACK;
  end

  // LOOP ENABLES AND SERVICE OUTPUTS
  // The rows of the state table, and the service flag of a REACQUIRE from the state it left
  assign agc_run_row   = state inside {SEQ_IDLE, SEQ_AGC, SEQ_TRACK, SEQ_REACQUIRE, SEQ_FAIL};
  assign adapt_run_row = state inside {SEQ_IDLE, SEQ_FFE, SEQ_MLSE, SEQ_TRACK};

  // PROPERTIES
  logic bounded;
  logic grant_prev;
  logic sw_waiting;
  logic ctrl_idle;
  logic ctrl_sw_drain;

  assign grant_prev = state_prev inside {SEQ_IDLE, SEQ_FAIL, SEQ_TRACK};
  assign sw_waiting = !u_ctrl.owner_seq_q && (u_ctrl.state_q inside {3'd1, 3'd2});
  assign ctrl_idle = (u_ctrl.state_q == 3'd0);
  assign ctrl_sw_drain = !u_ctrl.owner_seq_q && (u_ctrl.state_q == 3'd3);

  assign bounded = !(state inside {SEQ_IDLE, SEQ_FAIL, SEQ_TRACK}) ||
      (state == SEQ_TRACK && !u_seq.commit_done_q);

  always_comb begin
    if (rst_dsp_n && live_q) begin
      // Every state but IDLE, FAIL and a tracking state whose commit is done is left within its
      // timer, read from the working set, whose CTRL group no commit changes meanwhile
      a_state_bound : assert (!bounded || dwell <= limit);
      a_ctrl_held : assert (!bounded || (state != state_prev) || (work_set.ctrl == ctrl_prev));
      a_timer : assert (u_seq.timer_q == dwell);

      // Exit order, and a TRACK commit done completes the bring-up whatever the same edge enters
      a_legal_state : assert (state <= SEQ_FAIL);
      a_exit_order : assert (state == expected_q);
      a_bringup_done : assert (bringup_done == track_done_q);
      a_bringup_length : assert (!length_taken_q || bringup_cycles == length_q);
      a_bringup_held : assert (length_taken_q || bringup_cycles == bringup_prev);
      a_trained : assert (trained_q == u_seq.trained_q);
      a_lock_seen : assert (lock_seen_q == u_seq.lock_q);

      a_agc_run : assert (agc_run == agc_run_row);
      a_adapt_run : assert (adapt_run == adapt_run_row);
      a_cdr_hold : assert (cdr_hold == (state == SEQ_WAIT_SIGNAL));
      a_agc_fast : assert (agc_fast == (state == SEQ_AGC));
      a_agc_track : assert (agc_track == (state inside {SEQ_TRACK, SEQ_REACQUIRE}));
      a_cdr_scale : assert (cdr_scale == ((state inside {SEQ_TRACK, SEQ_REACQUIRE}) || trained_q));
      a_cdr_service :
      assert (cdr_service == ((state == SEQ_TRACK) || (state == SEQ_REACQUIRE && from_track_q)));

      // Lemmas: the sequencer stops its count on the edge that enters WAIT_SIGNAL or FAIL, one
      // edge before this one
      a_count_match :
      assert (!u_seq.counting_q || (counting_q && (count_q == u_seq.count_q) &&
          !(state inside {SEQ_WAIT_SIGNAL, SEQ_FAIL})));
      a_count_stopped :
      assert (!counting_q || u_seq.counting_q || (state inside {SEQ_WAIT_SIGNAL, SEQ_FAIL}));

      // A sequencer request is copied within a software commit's drain, and a copied one
      // ends by seq_done (its flip and drain are bounded in the commit controller proof)
      a_request_wait : assert (!seq.seq_req || started_q || wait_q <= 8'(DRAIN_CYCLES + 2));
      a_seq_runs :
      assert (!started_q || !seq.seq_req || seq.seq_done ||
          (u_ctrl.owner_seq_q && (u_ctrl.state_q != 3'd0)));

      // Lemmas: no software commit waits in a bounded state once its first cycle has stopped
      // it, the sequencer's own commits hold GEAR and MLSE only, and a request waits only
      // behind a software commit's drain
      a_no_sw_wait : assert (!bounded || ((state != state_prev) && grant_prev) || !sw_waiting);
      a_abort_entry : assert (!((state != state_prev) && grant_prev) || seq.sw_abort);
      a_seq_mask :
      assert (!u_ctrl.owner_seq_q || ctrl_idle ||
          ((u_ctrl.mask_q & ~(group_mask_t'((1 << GRP_GEAR) | (1 << GRP_MLSE)))) == '0));
      a_seq_held : assert (!u_ctrl.owner_seq_q || ctrl_idle || (seq.seq_req && started_q));
      a_request_armed : assert (!seq.seq_req || started_q || u_ctrl.seq_armed_q);
      a_request_place :
      assert (!seq.seq_req || started_q || (ctrl_idle && wait_q <= 8'(DRAIN_CYCLES)) ||
          (ctrl_sw_drain && (9'(wait_q) + 9'(u_ctrl.count_q) <= 9'(DRAIN_CYCLES - 1))));
    end
  end
endmodule
