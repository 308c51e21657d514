// Bring-up sequencer: signal detect to tracking, re-acquisition and the grant of software commits.
module stg_seq
  import stg_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_LR
) (
    input  logic                            clk_dsp,
    input  logic                            rst_dsp_n,
           stg_set_if.stage                 sets,
           stg_seq_if.seq                   seq,
    input  logic                            start,
    input  logic                            signal_detect,
    input  logic                            lock,
    output logic                            agc_run,
    output logic                            agc_fast,
    output logic                            agc_track,
    output logic                            adapt_run,
    output logic                            cdr_hold,
    output logic                            cdr_scale,
    output logic                            cdr_service,
    output seq_state_e                      state,
    output logic                            bringup_done,
    output logic                            bringup_fail,
    output logic            [BRINGUP_W-1:0] bringup_cycles
);

  localparam int unsigned TIMER_W = 16;
  localparam logic [TIMER_W-1:0] TIMER_MAX = '1;
  localparam logic [BRINGUP_W-1:0] BRINGUP_MAX = '1;
  localparam group_mask_t MASK_GEAR = group_mask_t'(1 << GRP_GEAR);
  localparam group_mask_t MASK_MLSE = group_mask_t'(1 << GRP_MLSE);

  logic [15:0] t_sigdet;
  logic [15:0] t_agc;
  logic [15:0] t_acq;
  logic [15:0] t_ffe;
  logic [15:0] t_track;
  gear_grp_t gear_acq;
  gear_grp_t gear_trk;
  seq_state_e state_q;
  seq_state_e state_next;
  logic [TIMER_W-1:0] timer_q;
  logic lock_q;
  logic lock_fall;
  logic trained_q;
  logic service_q;  // REACQUIRE was entered from TRACK
  logic grant_state;
  logic abort_q;

  // Commit of the current state
  logic commit_state;  // the state commits on entry
  logic commit_done_q;  // the current state's commit is done
  logic commit_done_now;  // the current state's commit is done on this edge
  logic track_done;  // TRACK's commit is done on this edge
  logic req_q;
  logic req_current_q;  // the outstanding request belongs to the current state
  logic req_low_q;  // the request has been low for a cycle
  group_mask_t req_mask_q;
  gear_grp_t req_gear_q;

  logic counting_q;
  logic [BRINGUP_W-1:0] count_q;

  // Timers and presets of the working set
  assign t_sigdet = sets.work_tag ? sets.set1.ctrl.t_sigdet : sets.set0.ctrl.t_sigdet;
  assign t_agc = sets.work_tag ? sets.set1.ctrl.t_agc : sets.set0.ctrl.t_agc;
  assign t_acq = sets.work_tag ? sets.set1.ctrl.t_acq : sets.set0.ctrl.t_acq;
  assign t_ffe = sets.work_tag ? sets.set1.ctrl.t_ffe : sets.set0.ctrl.t_ffe;
  assign t_track = sets.work_tag ? sets.set1.ctrl.t_track : sets.set0.ctrl.t_track;
  assign gear_acq = sets.work_tag ? sets.set1.ctrl.gear_acq : sets.set0.ctrl.gear_acq;
  assign gear_trk = sets.work_tag ? sets.set1.ctrl.gear_trk : sets.set0.ctrl.gear_trk;

  function automatic logic expired(logic [TIMER_W-1:0] timer, logic [15:0] limit);
    return timer >= limit;
  endfunction

  // NEXT STATE
  // Exits on one edge rank as loss of signal, loss of lock, lock or commit done, then the timer
  assign lock_fall = lock_q && !lock;
  assign commit_done_now = req_q && seq.seq_done && req_current_q;
  assign track_done = state_q == SEQ_TRACK && commit_done_now;

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      SEQ_IDLE, SEQ_FAIL: begin
        if (start) state_next = SEQ_WAIT_SIGNAL;
      end
      SEQ_WAIT_SIGNAL: begin
        if (signal_detect) state_next = SEQ_AGC;
        else if (expired(timer_q, t_sigdet)) state_next = SEQ_FAIL;
      end
      SEQ_AGC: begin
        if (!signal_detect) state_next = SEQ_WAIT_SIGNAL;
        else if (expired(timer_q, t_agc)) begin
          state_next = trained_q ? SEQ_REACQUIRE : SEQ_ACQUIRE;
        end
      end
      SEQ_ACQUIRE: begin
        if (!signal_detect) state_next = SEQ_WAIT_SIGNAL;
        else if (commit_done_q && lock) state_next = SEQ_FFE;
        else if (expired(timer_q, t_acq)) state_next = SEQ_FAIL;
      end
      SEQ_FFE: begin
        if (!signal_detect) state_next = SEQ_WAIT_SIGNAL;
        else if (lock_fall) state_next = SEQ_ACQUIRE;
        else if (expired(timer_q, t_ffe)) begin
          state_next = (VARIANT == VARIANT_LR) ? SEQ_MLSE : SEQ_TRACK;
        end
      end
      SEQ_MLSE: begin
        if (!signal_detect) state_next = SEQ_WAIT_SIGNAL;
        else if (lock_fall) state_next = SEQ_ACQUIRE;
        else if (commit_done_q) state_next = SEQ_TRACK;
        else if (expired(timer_q, t_track)) state_next = SEQ_FAIL;
      end
      SEQ_TRACK: begin
        if (!signal_detect) state_next = SEQ_WAIT_SIGNAL;
        else if (lock_fall) state_next = SEQ_REACQUIRE;
        else if (!commit_done_q && !track_done && expired(timer_q, t_track)) begin
          state_next = SEQ_FAIL;
        end
      end
      SEQ_REACQUIRE: begin
        if (!signal_detect) state_next = SEQ_WAIT_SIGNAL;
        else if (commit_done_q && lock) state_next = SEQ_TRACK;
        else if (expired(timer_q, t_acq)) state_next = SEQ_FAIL;
      end
      default: state_next = SEQ_IDLE;
    endcase
  end

  // STATE AND TIMER
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      state_q   <= SEQ_IDLE;
      timer_q   <= '0;
      lock_q    <= 1'b0;
      trained_q <= 1'b0;
      service_q <= 1'b0;
    end else begin
      state_q <= state_next;
      lock_q  <= lock;
      if (state_next != state_q) begin
        timer_q <= '0;
      end else if (timer_q != TIMER_MAX) begin
        timer_q <= timer_q + 1'b1;
      end
      if (start && (state_q == SEQ_IDLE || state_q == SEQ_FAIL)) begin
        trained_q <= 1'b0;
      end else if (track_done) begin
        trained_q <= 1'b1;
      end
      if (state_next == SEQ_REACQUIRE && state_q != SEQ_REACQUIRE) begin
        service_q <= state_q == SEQ_TRACK;
      end
    end
  end

  // SEQUENCER COMMITS
  // A raised request is never withdrawn: the commit controller starts it on its first idle
  // cycle, and a request that falls after the start would take the next state's seq_done.
  assign commit_state = (state_q == SEQ_ACQUIRE) || (state_q == SEQ_REACQUIRE) ||
      (state_q == SEQ_MLSE) || (state_q == SEQ_TRACK);

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      req_q <= 1'b0;
      req_current_q <= 1'b0;
      req_low_q <= 1'b0;
      req_mask_q <= '0;
      req_gear_q <= '0;
      commit_done_q <= 1'b0;
    end else begin
      req_low_q <= !req_q;
      if (state_next != state_q) begin
        commit_done_q <= 1'b0;
        req_current_q <= 1'b0;
      end else if (commit_done_now) begin
        commit_done_q <= 1'b1;
      end

      if (req_q) begin
        if (seq.seq_done) req_q <= 1'b0;
      end else if (commit_state && !commit_done_q && req_low_q && state_next == state_q) begin
        req_q <= 1'b1;
        req_current_q <= 1'b1;
        if (state_q == SEQ_MLSE) begin
          req_mask_q <= MASK_MLSE;
          req_gear_q <= gear_trk;
        end else begin
          req_mask_q <= MASK_GEAR;
          req_gear_q <= (state_q == SEQ_TRACK) ? gear_trk : gear_acq;
        end
      end
    end
  end

  assign seq.seq_req = req_q;
  assign seq.seq_mask = req_mask_q;
  assign seq.seq_gear = req_gear_q;
  assign seq.seq_mlse_en = 1'b1;

  // SOFTWARE GRANT AND ABORT
  assign grant_state = (state_q == SEQ_IDLE) || (state_q == SEQ_FAIL) || (state_q == SEQ_TRACK);

  // Leaving a grant state aborts a software commit that has not flipped, granted or not
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= grant_state && (state_next != state_q);
    end
  end

  assign seq.sw_grant = !req_q && ((state_q == SEQ_IDLE) || (state_q == SEQ_FAIL) ||
                                   (state_q == SEQ_TRACK && commit_done_q));
  assign seq.sw_abort = abort_q;

  // LOOP ENABLES
  // FAIL stops adaptation because it is also reached on a dead line, where the sign-sign
  // updates on zero input would drive the inner levels to level_min before the next START.
  always_comb begin
    agc_run   = 1'b0;
    adapt_run = 1'b0;
    cdr_hold  = 1'b0;
    unique case (state_q)
      SEQ_IDLE, SEQ_TRACK: begin
        agc_run   = 1'b1;
        adapt_run = 1'b1;
      end
      SEQ_FAIL: agc_run = 1'b1;
      SEQ_WAIT_SIGNAL: cdr_hold = 1'b1;
      SEQ_AGC, SEQ_REACQUIRE: agc_run = 1'b1;
      SEQ_FFE, SEQ_MLSE: adapt_run = 1'b1;
      default: ;
    endcase
  end

  assign agc_fast = state_q == SEQ_AGC;
  assign agc_track = (state_q == SEQ_TRACK) || (state_q == SEQ_REACQUIRE);

  // SERVICE OUTPUTS
  // A REACQUIRE entered from the AGC state follows a loss of signal, after which the line can
  // return at another frequency, so it keeps the frequency aid.
  assign cdr_scale = (state_q == SEQ_TRACK) || (state_q == SEQ_REACQUIRE) || trained_q;
  assign cdr_service = (state_q == SEQ_TRACK) || (state_q == SEQ_REACQUIRE && service_q);

  // EVENTS AND BRING-UP TIME
  // TRACK's commit done completes the bring-up even when a loss of signal or of lock leaves
  // TRACK on the same edge, so the length is taken ahead of the leave.
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      counting_q <= 1'b0;
      count_q <= '0;
      bringup_cycles <= '0;
      bringup_done <= 1'b0;
      bringup_fail <= 1'b0;
    end else begin
      bringup_done <= track_done;
      bringup_fail <= state_next == SEQ_FAIL && state_q != SEQ_FAIL;
      if (state_q == SEQ_WAIT_SIGNAL && state_next == SEQ_AGC) begin
        counting_q <= 1'b1;
        count_q <= '0;
      end else if (counting_q && track_done) begin
        counting_q <= 1'b0;
        bringup_cycles <= (count_q == BRINGUP_MAX) ? BRINGUP_MAX : count_q + 1'b1;
      end else if (state_next == SEQ_WAIT_SIGNAL || state_next == SEQ_FAIL) begin
        counting_q <= 1'b0;
      end else if (counting_q && count_q != BRINGUP_MAX) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  assign state = state_q;

endmodule
