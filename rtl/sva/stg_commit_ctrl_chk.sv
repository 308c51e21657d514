// Assertions on the DSP-side sets, the commit sequence and the DSP side of the crossing.
module stg_commit_ctrl_chk
  import stg_pkg::*;
(
    input logic                         clk_dsp,
    input logic                         rst_dsp_n,
    // Crossing
    input logic                         apb_rst_flag,
    input logic                         apb_rst_seen,
    input logic                         dsp_rst_flag,
    input logic                         dsp_ready,
    input flag_state_e                  dsp_flag_state,
    input logic                         apb_rst_flag_sync,
    input logic                         dsp_rst_seen_sync,
    input logic                         commit_req,
    input logic                         commit_ack,
    input logic        [           1:0] commit_result,
    input logic        [      CMDS-1:0] cmd_req,
    input logic        [      CMDS-1:0] cmd_ack,
    input logic        [      CMDS-1:0] cmd_served,
    input status_t                      snapshot,
    input logic                         hist_req,
    input logic                         hist_ack,
    input logic                         hist_served,
    input logic        [          15:0] hist_data,
    input logic        [DSP_EVENTS-1:0] clear_req,
    input logic        [DSP_EVENTS-1:0] clear_ack,
    // Sets and sequencer
    input set_t                         set0,
    input set_t                         set1,
    input logic                         work_tag,
    input logic                         flip,
    input logic                         seq_done,
    input logic                         sw_pending,
    input logic                         upd_valid,
    input logic                         upd_tag,
    input logic        [ UPD_SEL_W-1:0] upd_sel,
    input coef_t                        upd_value,
    input logic        [      CMDS-1:0] cmd_pulse,
    input logic                         hist_rd_req,
    input logic                         hist_rd_valid,
    // Internal state
    input logic                         ready,
    input logic        [           2:0] state,
    input group_mask_t                  mask,
    input logic                         owner_seq,
    input logic                         seq_start,
    input logic                         sw_start,
    input logic                         hist_state
);
  // Encodings of the commit sequence
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_COPY_WAIT = 3'd1;
  localparam logic [2:0] STATE_FLIP_WAIT = 3'd2;
  localparam logic [2:0] STATE_DRAIN = 3'd3;
  localparam logic [2:0] STATE_SEQ_DONE = 3'd4;
  localparam int unsigned UPD_SELS = UPD_LEVEL0 + 4;

  default clocking @(posedge clk_dsp);
  endclocking

  default disable iff (!rst_dsp_n);

  // PREVIOUS CYCLE
  // Every history-based property needs the previous cycle out of reset too
  logic                     live_q;
  logic                     ready_q;
  logic                     flip_q;
  logic                     work_tag_q;
  set_t                     set0_q;
  set_t                     set1_q;
  logic                     apb_rst_flag_q;
  logic                     commit_req_q;
  logic                     hist_req_q;
  logic    [      CMDS-1:0] cmd_req_q;
  logic    [DSP_EVENTS-1:0] clear_req_q;
  logic                     dsp_rst_seen_q;  // as synchronized, which the flag acts on
  logic                     apb_rst_flag_sync_q;
  logic                     commit_ack_q;
  logic    [           1:0] commit_result_q;
  logic                     hist_ack_q;
  logic    [          15:0] hist_data_q;
  logic    [      CMDS-1:0] cmd_ack_q;
  logic    [      CMDS-1:0] cmd_served_q;
  logic                     hist_served_q;
  logic                     dsp_ready_q;
  status_t                  snapshot_q;
  logic                     upd_accept_q;
  logic    [ UPD_SEL_W-1:0] upd_sel_q;
  coef_t                    upd_value_q;

  logic                     upd_accept;

  assign upd_accept = upd_valid && (upd_tag == work_tag) && !flip &&
      (upd_sel < UPD_SEL_W'(UPD_SELS));

  always_ff @(posedge clk_dsp) begin
    live_q <= rst_dsp_n;
    ready_q <= ready;
    flip_q <= flip;
    work_tag_q <= work_tag;
    set0_q <= set0;
    set1_q <= set1;
    apb_rst_flag_q <= apb_rst_flag;
    commit_req_q <= commit_req;
    hist_req_q <= hist_req;
    cmd_req_q <= cmd_req;
    clear_req_q <= clear_req;
    dsp_rst_seen_q <= dsp_rst_seen_sync;
    apb_rst_flag_sync_q <= apb_rst_flag_sync;
    commit_ack_q <= commit_ack;
    commit_result_q <= commit_result;
    hist_ack_q <= hist_ack;
    hist_data_q <= hist_data;
    cmd_ack_q <= cmd_ack;
    cmd_served_q <= cmd_served;
    hist_served_q <= hist_served;
    dsp_ready_q <= dsp_ready;
    snapshot_q <= snapshot;
    upd_accept_q <= upd_accept;
    upd_sel_q <= upd_sel;
    upd_value_q <= upd_value;
  end

  // EPOCH
  // Own epoch counter, running from the DSP reset
  logic [15:0] epoch;
  logic [ 3:0] epoch_log2;
  logic [15:0] epoch_low;
  set_t        work_set;
  set_t        work_set_q;
  logic        copy;
  logic        commit_ack_rise;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      epoch <= '0;
    end else begin
      epoch <= epoch + 16'd1;
    end
  end

  assign work_set = work_tag ? set1 : set0;
  assign work_set_q = work_tag ? set1_q : set0_q;
  assign epoch_log2 = (work_set.ctrl.epoch_log2 < 4'd4) ? 4'd4 : work_set.ctrl.epoch_log2;
  assign epoch_low = (16'd1 << epoch_log2) - 16'd1;
  assign copy = seq_start || sw_start;
  assign commit_ack_rise = commit_ack && !commit_ack_q;

  // REQUEST HISTORY
  // A receiver acts on a request sampled up to SYNC_STAGES + 1 edges earlier
  localparam int unsigned REQ_AGE = SYNC_STAGES + 2;

  logic [REQ_AGE-1:0] commit_req_age_q;
  logic [REQ_AGE-1:0] hist_req_age_q;
  logic [REQ_AGE-1:0][CMDS-1:0] cmd_req_age_q;
  logic [REQ_AGE-1:0][DSP_EVENTS-1:0] clear_req_age_q;
  logic commit_req_recent;
  logic hist_req_recent;
  logic [CMDS-1:0] cmd_req_recent;
  logic [DSP_EVENTS-1:0] clear_req_recent;

  always_ff @(posedge clk_dsp) begin
    commit_req_age_q <= {commit_req_age_q[REQ_AGE-2:0], commit_req};
    hist_req_age_q <= {hist_req_age_q[REQ_AGE-2:0], hist_req};
    cmd_req_age_q <= {cmd_req_age_q[REQ_AGE-2:0], cmd_req};
    clear_req_age_q <= {clear_req_age_q[REQ_AGE-2:0], clear_req};
  end

  always_comb begin
    commit_req_recent = |commit_req_age_q;
    hist_req_recent = |hist_req_age_q;
    cmd_req_recent = '0;
    clear_req_recent = '0;
    for (int age = 0; age < REQ_AGE; age++) begin
      cmd_req_recent |= cmd_req_age_q[age];
      clear_req_recent |= clear_req_age_q[age];
    end
  end

  // RETURNED VALUES
  // These registers have no reset, so their checks start on the second edge after the first
  // reset edge, once every copy above holds a real sample.
  logic reset_seen;
  logic tracking;

  initial begin
    reset_seen = 1'b0;
    tracking   = 1'b0;
  end

  always @(posedge clk_dsp) begin
    if (!rst_dsp_n) reset_seen <= 1'b1;
    tracking <= reset_seen;
  end

  // OWN RESET
  a_reset_state :
  assert property (@(posedge clk_dsp) disable iff (1'b0)
      !rst_dsp_n |=> (dsp_flag_state == FLAG_WAIT) && !dsp_rst_flag && !dsp_ready &&
          !apb_rst_seen && !commit_ack &&
          (cmd_ack == '0) && !hist_ack && (clear_ack == '0) && !work_tag &&
          (state == STATE_IDLE) && !flip);

  // IN-RESET FLAGS
  // The flag rises only on a low seen sample after the reset and falls only on a high one,
  // the second time into DONE
  a_flag_raise :
  assert property (live_q && $rose(dsp_rst_flag) |-> !dsp_rst_seen_q && !dsp_ready_q);
  a_flag_clear :
  assert property (live_q && $fell(dsp_rst_flag) |-> dsp_rst_seen_q);
  a_flag_state :
  assert property (!(dsp_rst_flag && dsp_ready));

  // Five codes, visited in order, and left for WAIT only by a reset
  flag_state_e dsp_flag_state_q;
  flag_state_e dsp_flag_expected;

  always_ff @(posedge clk_dsp) dsp_flag_state_q <= dsp_flag_state;

  assign dsp_flag_expected = flag_next(dsp_flag_state_q);

  a_flag_code :
  assert property (dsp_flag_state inside {FLAG_WAIT, FLAG_FLUSH, FLAG_REWAIT, FLAG_RAISED,
                                          FLAG_DONE});
  a_flag_order :
  assert property (live_q && (dsp_flag_state != dsp_flag_state_q) |->
      dsp_flag_state == dsp_flag_expected);
  a_flag_bits :
  assert property (dsp_rst_flag == dsp_flag_state[FLAG_BIT] &&
      dsp_ready == (dsp_flag_state == FLAG_DONE));
  a_done_held :
  assert property (live_q && dsp_ready_q |-> dsp_ready);
  a_ready_done :
  assert property (ready |-> dsp_ready);
  a_seen_rise :
  assert property (live_q && $rose(apb_rst_seen) |-> apb_rst_flag_sync_q);
  a_seen_idle :
  assert property (apb_rst_seen |-> (state == STATE_IDLE) || owner_seq);

  // HANDSHAKES
  // An acknowledge rises only for a request, falls only after it, and its data holds while
  // it is high. Signals of the configuration side are taken at the deciding edge.
  a_commit_ack_rise :
  assert property (live_q && commit_ack_rise |-> commit_req_recent && dsp_ready_q);
  a_commit_ack_fall :
  assert property (live_q && $fell(commit_ack) |-> !commit_req_age_q[SYNC_STAGES]);
  a_commit_result :
  assert property (live_q && commit_ack_q && commit_ack |-> commit_result == commit_result_q);
  a_refuse_aborted :
  assert property (live_q && commit_ack_rise && !ready_q |-> commit_result == RESULT_ABORTED);

  // Returned values change only on the edge that raises an acknowledge, also across a reset
  a_result_kept :
  assert property (@(posedge clk_dsp) disable iff (1'b0)
      tracking && !commit_ack_rise |-> commit_result == commit_result_q);
  a_hist_data_kept :
  assert property (@(posedge clk_dsp) disable iff (1'b0)
      tracking && !(hist_ack && !hist_ack_q) |->
          hist_data == hist_data_q && hist_served == hist_served_q);
  a_snapshot_kept :
  assert property (@(posedge clk_dsp) disable iff (1'b0)
      tracking && !(cmd_ack[CMD_SNAPSHOT] && !cmd_ack_q[CMD_SNAPSHOT]) |->
          snapshot == snapshot_q);
  a_commit_result_legal :
  assert property (commit_ack |-> commit_result inside {RESULT_DONE, RESULT_ABORTED});
  a_hist_ack_rise :
  assert property (live_q && $rose(hist_ack) |-> hist_req_recent && dsp_ready_q);
  a_hist_ack_fall :
  assert property (live_q && $fell(hist_ack) |-> !hist_req_age_q[SYNC_STAGES]);
  a_hist_data :
  assert property (live_q && hist_ack_q && hist_ack |-> hist_data == hist_data_q);
  a_snapshot :
  assert property (
      live_q && cmd_ack_q[CMD_SNAPSHOT] && cmd_ack[CMD_SNAPSHOT] |-> snapshot == snapshot_q);

  for (genvar index = 0; index < CMDS; index++) begin : g_cmd
    a_cmd_ack_rise :
    assert property (live_q && $rose(cmd_ack[index]) |-> cmd_req_recent[index] && dsp_ready_q);
    a_cmd_ack_fall :
    assert property (live_q && $fell(cmd_ack[index]) |-> !cmd_req_age_q[SYNC_STAGES][index]);
    a_cmd_served_kept :
    assert property (@(posedge clk_dsp) disable iff (1'b0)
        tracking && !(cmd_ack[index] && !cmd_ack_q[index]) |->
            cmd_served[index] == cmd_served_q[index]);
    // A command is pulsed only while ready
    a_cmd_pulse_ready :
    assert property (cmd_pulse[index] |-> ready);
    a_cmd_pulse :
    assert property (cmd_pulse[index] |=> !cmd_pulse[index]);
  end

  for (genvar index = 0; index < DSP_EVENTS; index++) begin : g_clear
    a_clear_ack_rise :
    assert property (live_q && $rose(clear_ack[index]) |-> clear_req_recent[index] && dsp_ready_q);
  end

  // HISTOGRAM READOUT
  a_hist_rd_req :
  assert property (hist_rd_req |=> !hist_rd_req);
  a_hist_rd_valid :
  assert property (hist_rd_valid |-> hist_state);

  // COMMIT OWNER MODEL
  // Follows the running commit from its start to the event that ends it: seq_done, the
  // rise of the acknowledge, or the return of the controller to idle. The end of a
  // software commit is seen on the cycle after its last edge, so owner takes it at once.
  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_SW,
    OWNER_SEQ
  } owner_e;

  owner_e       owner_q;
  owner_e       owner;
  logic         flipped_q;
  logic   [2:0] state_q;
  logic         sw_ended;

  assign sw_ended = commit_ack_rise || ((state == STATE_IDLE) && (state_q != STATE_IDLE));
  assign owner = ((owner_q == OWNER_SW) && sw_ended) ? OWNER_NONE : owner_q;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      owner_q   <= OWNER_NONE;
      flipped_q <= 1'b0;
      state_q   <= STATE_IDLE;
    end else begin
      state_q <= state;
      if (flip) begin
        flipped_q <= 1'b1;
      end

      unique case (owner)
        OWNER_NONE: begin
          owner_q   <= seq_start ? OWNER_SEQ : sw_start ? OWNER_SW : OWNER_NONE;
          flipped_q <= 1'b0;
        end
        OWNER_SEQ: begin
          if (seq_done) begin
            owner_q <= OWNER_NONE;
          end
        end
        default: owner_q <= owner;
      endcase
    end
  end

  a_state_legal :
  assert property (
      state inside {STATE_IDLE, STATE_COPY_WAIT, STATE_FLIP_WAIT, STATE_DRAIN, STATE_SEQ_DONE});
  a_one_outstanding :
  assert property (copy |-> owner == OWNER_NONE);
  a_seq_done :
  assert property (seq_done |-> owner_q == OWNER_SEQ && flipped_q ##1 !seq_done);
  a_flip_owner :
  assert property (flip |-> owner_q != OWNER_NONE && !flipped_q);
  a_seq_no_done :
  assert property (owner_q == OWNER_SEQ && commit_ack_rise |-> commit_result == RESULT_ABORTED);
  a_done_flipped :
  assert property (
      commit_ack_rise && (commit_result == RESULT_DONE) |-> owner_q == OWNER_SW && flipped_q);
  a_abort_unflipped :
  assert property (
      commit_ack_rise && (commit_result == RESULT_ABORTED) |-> !flipped_q || owner_q != OWNER_SW);
  a_sw_pending :
  assert property (
      owner == OWNER_SW && !flipped_q && commit_req && !commit_ack && !apb_rst_flag &&
          !apb_rst_seen |-> sw_pending);

  // FLIP TIMING
  // The flip comes at least COPY_WAIT cycles after the copy and on an epoch boundary
  a_copy_wait :
  assert property (copy |=> !flip [* COPY_WAIT]);
  a_flip_boundary :
  assert property (flip |-> ((epoch + 16'd1) & epoch_low) == '0);

  // SETS
  // After a flip the old set drains frozen, so neither a copy nor a flip may touch it
  logic draining_held;
  assign draining_held = work_tag ? (set0 == set0_q) : (set1 == set1_q);

  a_drain :
  assert property (flip |=> (!flip && draining_held) [* DRAIN_CYCLES]);
  a_tag_flip :
  assert property (live_q && !flip_q |-> work_tag == work_tag_q);
  a_tag_flipped :
  assert property (live_q && flip_q |-> work_tag != work_tag_q);

  // The working set changes only by an accepted update or by the flip
  logic working_held;
  logic update_coef_only;

  assign working_held = (work_set == work_set_q);
  assign update_coef_only = (work_set.shape == work_set_q.shape) &&
      (work_set.mlse == work_set_q.mlse) && (work_set.gear == work_set_q.gear) &&
      (work_set.ctrl == work_set_q.ctrl);

  a_working_stable :
  assert property (live_q && !flip_q && !upd_accept_q |-> working_held);
  a_update_coef_only :
  assert property (live_q && upd_accept_q |-> update_coef_only);
  a_update_tap :
  assert property (
      live_q && upd_accept_q && (upd_sel_q < UPD_SEL_W'(NT_MAX)) |->
          work_set.coef.ffe[upd_sel_q] == upd_value_q);

  // BLOCK AGES
  // age_q[t] counts the cycles since the input register last took a block with tag t. The top
  // level gives the block taken on the flip edge the new tag.
  localparam int unsigned AGE_W = 6;

  logic        [ 1:0][AGE_W-1:0] age_q;
  logic        [ 1:0][AGE_W-1:0] age_prev_q;
  group_mask_t                   mask_q;
  logic        [15:0]            flip_wait_q;  // cycles in FLIP_WAIT

  always_ff @(posedge clk_dsp) begin
    age_prev_q <= age_q;
    mask_q <= mask;
    if (!rst_dsp_n) begin
      age_q <= '1;
      flip_wait_q <= '0;
    end else begin
      for (int tag = 0; tag < 2; tag++) begin
        if ((work_tag ^ flip) == tag[0]) begin
          age_q[tag] <= '0;
        end else if (age_q[tag] != '1) begin
          age_q[tag] <= age_q[tag] + 1'b1;
        end
      end
      flip_wait_q <= (state == STATE_FLIP_WAIT) ? flip_wait_q + 16'd1 : '0;
    end
  end

  // ATOMICITY
  // A set changes under blocks of its tag only by an accepted update. Every other write, by
  // the copy or the flip, finds the last block of that tag DRAIN_CYCLES old.
  set_t free_set_q;
  set_t free_set;
  set_t old_work_set_q;

  assign old_work_set_q = work_tag_q ? set1_q : set0_q;
  assign free_set_q = work_tag_q ? set0_q : set1_q;
  assign free_set = work_tag_q ? set0 : set1;

  a_set0_age :
  assert property (live_q && (set0 != set0_q) && !(upd_accept_q && !work_tag_q) |->
      age_prev_q[0] >= AGE_W'(DRAIN_CYCLES));
  a_set1_age :
  assert property (live_q && (set1 != set1_q) && !(upd_accept_q && work_tag_q) |->
      age_prev_q[1] >= AGE_W'(DRAIN_CYCLES));

  // The copied set holds until its flip, and the flip takes it whole
  a_copy_held :
  assert property (live_q && (state_q inside {STATE_COPY_WAIT, STATE_FLIP_WAIT}) && !flip_q |->
      free_set == free_set_q);
  a_flip_whole :
  assert property (live_q && flip_q |-> work_set == set_merge(old_work_set_q, free_set_q, mask_q));

  // The flip wait ends within one epoch
  a_flip_wait :
  assert property ((state == STATE_FLIP_WAIT) |-> flip_wait_q <= epoch_low);

endmodule

bind stg_commit_ctrl stg_commit_ctrl_chk u_chk (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .apb_rst_flag(cdc.apb_rst_flag),
    .apb_rst_seen(cdc.apb_rst_seen),
    .dsp_rst_flag(cdc.dsp_rst_flag),
    .dsp_ready(cdc.dsp_ready),
    .dsp_flag_state(dsp_flag_q),
    .apb_rst_flag_sync(apb_rst_flag_sync),
    .dsp_rst_seen_sync(dsp_rst_seen_sync),
    .commit_req(cdc.commit_req),
    .commit_ack(cdc.commit_ack),
    .commit_result(cdc.commit_result),
    .cmd_req(cdc.cmd_req),
    .cmd_ack(cdc.cmd_ack),
    .cmd_served(cdc.cmd_served),
    .snapshot(cdc.status),
    .hist_req(cdc.hist_req),
    .hist_ack(cdc.hist_ack),
    .hist_served(cdc.hist_served),
    .hist_data(cdc.hist_data),
    .clear_req(cdc.clear_req),
    .clear_ack(cdc.clear_ack),
    .set0(sets.set0),
    .set1(sets.set1),
    .work_tag(sets.work_tag),
    .flip(flip),
    .seq_done(seq.seq_done),
    .sw_pending(seq.sw_pending),
    .upd_valid(upd.valid),
    .upd_tag(upd.tag),
    .upd_sel(upd.sel),
    .upd_value(upd.value),
    .cmd_pulse(cmd_pulse),
    .hist_rd_req(hist_rd_req),
    .hist_rd_valid(hist_rd_valid),
    .ready(ready),
    .state(state_q),
    .mask(mask_q),
    .owner_seq(owner_seq_q),
    .seq_start(seq_start),
    .sw_start(sw_start),
    .hist_state(u_cmd.hist_state_q)
);
