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
