// Commit controller with every input free: the crossing, the sequencer and adaptation.
module commit_fv
  import stg_pkg::*;
(
    input logic                         clk_dsp,
    input logic                         rst_dsp_n,
    // Configuration side, asynchronous
    input logic                         apb_rst_flag,
    input logic                         dsp_rst_seen,
    input logic                         commit_req,
    input group_mask_t                  commit_mask,
    input bank_t                        commit_bank,
    input ctrl_grp_t                    commit_ctrl,
    input logic        [      CMDS-1:0] cmd_req,
    input logic                         hist_req,
    input logic        [           8:0] hist_addr,
    input logic        [DSP_EVENTS-1:0] clear_req,
    // Sequencer
    input logic                         sw_grant,
    input logic                         sw_abort,
    input logic                         seq_req,
    input group_mask_t                  seq_mask,
    input gear_grp_t                    seq_gear,
    input logic                         seq_mlse_en,
    // Adaptation
    input logic                         upd_valid,
    input logic                         upd_tag,
    input logic        [ UPD_SEL_W-1:0] upd_sel,
    input coef_t                        upd_value,
    // Status, events and histogram
    input status_t                      status,
    input logic        [DSP_EVENTS-1:0] event_pulse,
    input logic                         hist_rd_valid,
    input logic        [          15:0] hist_rd_data
);
  stg_cdc_if cdc ();
  stg_set_if sets ();
  stg_seq_if seq ();
  stg_upd_if upd ();

  logic            flip;
  logic [CMDS-1:0] cmd_pulse;
  logic            hist_rd_req;
  logic [     8:0] hist_rd_addr;

  assign cdc.apb_rst_flag = apb_rst_flag;
  assign cdc.dsp_rst_seen = dsp_rst_seen;
  assign cdc.commit_req   = commit_req;
  assign cdc.commit_mask  = commit_mask;
  assign cdc.commit_bank  = commit_bank;
  assign cdc.commit_ctrl  = commit_ctrl;
  assign cdc.cmd_req      = cmd_req;
  assign cdc.hist_req     = hist_req;
  assign cdc.hist_addr    = hist_addr;
  assign cdc.clear_req    = clear_req;
  assign seq.sw_grant     = sw_grant;
  assign seq.sw_abort     = sw_abort;
  assign seq.seq_req      = seq_req;
  assign seq.seq_mask     = seq_mask;
  assign seq.seq_gear     = seq_gear;
  assign seq.seq_mlse_en  = seq_mlse_en;
  assign upd.valid        = upd_valid;
  assign upd.tag          = upd_tag;
  assign upd.sel          = upd_sel;
  assign upd.value        = upd_value;

  stg_commit_ctrl #(
      .VARIANT(VARIANT_LR)
  ) u_ctrl (
      .clk_dsp(clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .cdc(cdc.dsp),
      .sets(sets.ctrl),
      .seq(seq.ctrl),
      .upd(upd.ctrl),
      .flip(flip),
      .cmd_pulse(cmd_pulse),
      .status(status),
      .event_pulse(event_pulse),
      .hist_rd_req(hist_rd_req),
      .hist_rd_addr(hist_rd_addr),
      .hist_rd_valid(hist_rd_valid),
      .hist_rd_data(hist_rd_data)
  );

  // ENVIRONMENT
  logic init_q = 1'b1;

  always_ff @(posedge clk_dsp) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_dsp_n);
  end
endmodule

module commit_fv_chk
  import stg_pkg::*;
(
    input logic               clk_dsp,
    input logic               rst_dsp_n,
    input set_t        [ 1:0] set_q,
    input logic               work_tag,
    input logic               flip,
    input logic               copy,
    input logic               upd_apply,
    input logic               upd_valid,
    input logic               upd_tag,
    input logic               upd_in_range,
    input logic        [ 2:0] state,
    input logic        [ 4:0] count,
    input logic               owner_seq,
    input logic        [15:0] epoch,
    input logic        [15:0] epoch_low,
    input group_mask_t        mask,
    input logic               drain_end,
    input logic               sw_abort,
    input logic               sw_cancel
);
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_COPY_WAIT = 3'd1;
  localparam logic [2:0] STATE_FLIP_WAIT = 3'd2;
  localparam logic [2:0] STATE_DRAIN = 3'd3;
  localparam logic [2:0] STATE_SEQ_DONE = 3'd4;
  localparam int unsigned AGE_W = 6;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // PREVIOUS CYCLE
  logic              live_q = 1'b0;
  set_t        [1:0] set_prev;
  logic              work_tag_prev;
  logic              flip_prev;
  logic              copy_prev;
  logic              upd_apply_prev;
  logic              upd_port_prev;  // a valid update of the working tag on the port
  group_mask_t       mask_prev;
  logic        [2:0] state_prev;

  always_ff @(posedge clk_dsp) begin
    live_q <= rst_dsp_n;
    set_prev <= set_q;
    work_tag_prev <= work_tag;
    flip_prev <= flip;
    copy_prev <= copy;
    upd_apply_prev <= upd_apply;
    upd_port_prev <= upd_valid && (upd_tag == work_tag) && !flip && upd_in_range;
    mask_prev <= mask;
    state_prev <= state;
  end

  // BLOCK AGES
  // The input register of the top level tags the block taken on the flip edge with the new
  // tag. age[t] counts the cycles since the last block with tag t was taken in.
  logic                  in_tag;
  logic [1:0][AGE_W-1:0] age;
  logic [1:0][AGE_W-1:0] age_prev;

  always_ff @(posedge clk_dsp) age_prev <= age;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      in_tag <= 1'b0;
      age <= {AGE_MAX, AGE_MAX};
    end else begin
      in_tag <= work_tag ^ flip;
      for (int tag = 0; tag < 2; tag++) begin
        if ((work_tag ^ flip) == tag[0]) age[tag] <= '0;
        else if (age[tag] != AGE_MAX) age[tag] <= age[tag] + 1'b1;
      end
    end
  end

  // CYCLES IN THE CURRENT STATE
  logic [15:0] dwell_q;
  logic [15:0] dwell;

  assign dwell = (!live_q || (state != state_prev)) ? '0 : dwell_q;

  always_ff @(posedge clk_dsp) begin
    dwell_q <= (dwell == '1) ? dwell : dwell + 1'b1;
  end

  // COMMIT OWNER
  // A commit runs from its copy to its return to idle. flipped_q is set by its flip.
  logic flipped_q;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n || copy) flipped_q <= 1'b0;
    else if (flip) flipped_q <= 1'b1;
  end

  // PROPERTIES
  logic [1:0] changed;
  logic       coef_only;

  assign coef_only = (set_q[work_tag_prev].shape == set_prev[work_tag_prev].shape) &&
      (set_q[work_tag_prev].mlse == set_prev[work_tag_prev].mlse) &&
      (set_q[work_tag_prev].gear == set_prev[work_tag_prev].gear) &&
      (set_q[work_tag_prev].ctrl == set_prev[work_tag_prev].ctrl);

  always_comb begin
    for (int tag = 0; tag < 2; tag++) changed[tag] = (set_q[tag] != set_prev[tag]);
  end

  function automatic logic set_atomic(logic tag);
    return !changed[tag] || ((age_prev[tag] >= AGE_W'(DRAIN_CYCLES)) && (copy_prev || flip_prev)) ||
        (upd_apply_prev && (tag == work_tag_prev) && coef_only);
  endfunction

  always_comb begin
    if (rst_dsp_n) begin
      // The flip lands on an epoch boundary and flips the tag with it
      a_flip_epoch : assert (!flip || ((epoch + 16'd1) & epoch_low) == '0);
      a_flip_state : assert (!flip || (state == STATE_FLIP_WAIT));
    end

    if (live_q && rst_dsp_n) begin
      a_tag_flip : assert (work_tag == (work_tag_prev ^ flip_prev));

      // A set changes for its blocks in flight only by an accepted adaptation update of its
      // coefficients. Every other write finds the blocks of its tag DRAIN_CYCLES old.
      a_set0_atomic : assert (set_atomic(1'b0));
      a_set1_atomic : assert (set_atomic(1'b1));

      // The draining set holds from the flip edge to the end of the drain, so an update on
      // the flip cycle or with the old tag is dropped
      a_drain_held :
      assert (!(flip_prev || (state_prev == STATE_DRAIN)) ||
          (set_q[!work_tag] == set_prev[!work_tag]));

      // Nothing but the copy, the flip and an accepted update writes a set
      a_set_writers : assert (changed == '0 || copy_prev || flip_prev || upd_apply_prev);

      // The working set changes between flips only for a valid update of its own tag and a
      // select in range, so an update with a stale tag is never written
      a_update_tag : assert (flip_prev || !changed[work_tag_prev] || upd_port_prev);

      // The copied set is not touched until its flip, and the flip takes it whole
      a_copy_held :
      assert (!(state_prev inside {STATE_COPY_WAIT, STATE_FLIP_WAIT}) ||
          (set_q[!work_tag_prev] == set_prev[!work_tag_prev]) || flip_prev);
      a_flip_whole :
      assert (!flip_prev || (set_q[work_tag] == set_merge(
          set_prev[work_tag_prev], set_prev[!work_tag_prev], mask_prev
      )));
    end

    if (rst_dsp_n) begin
      // Lemmas: the input tag and the ages in each state
      a_in_tag : assert (!live_q || in_tag == work_tag);
      a_age_work : assert (!live_q || age[work_tag] == '0);
      a_age_drain : assert (state != STATE_DRAIN || age[!work_tag] == AGE_W'(DRAIN_CYCLES) - count);
      a_age_free : assert ((state == STATE_DRAIN) || (age[!work_tag] > AGE_W'(DRAIN_CYCLES)));

      // Each commit ends: bounded stay in every state, the flip wait within one epoch
      a_copy_wait :
      assert (state != STATE_COPY_WAIT ||
          (dwell < 16'(COPY_WAIT) && count == 5'(COPY_WAIT - 1) - 5'(dwell)));
      a_flip_wait :
      assert (state != STATE_FLIP_WAIT ||
          (dwell <= (epoch & epoch_low) && dwell < (epoch_low + 16'd1)));
      a_drain :
      assert (state != STATE_DRAIN ||
          (dwell < 16'(DRAIN_CYCLES) && count == 5'(DRAIN_CYCLES - 1) - 5'(dwell)));
      a_seq_done : assert (state != STATE_SEQ_DONE || (dwell == '0 && owner_seq && flipped_q));
      a_state_legal :
      assert (state inside {STATE_IDLE, STATE_COPY_WAIT, STATE_FLIP_WAIT,
                                           STATE_DRAIN, STATE_SEQ_DONE});

      // A software commit ends as done only after its flip, as aborted only before it
      a_done_flipped : assert (!(drain_end && !owner_seq) || flipped_q);
      a_abort_unflipped :
      assert (!sw_abort || !(state inside {STATE_DRAIN, STATE_SEQ_DONE}) || owner_seq);
      a_stop_unflipped :
      assert (!(sw_cancel || sw_abort) || !flipped_q || owner_seq || state == STATE_IDLE);
      a_drain_flipped : assert (!(state inside {STATE_DRAIN, STATE_SEQ_DONE}) || flipped_q);
      a_wait_unflipped : assert (!(state inside {STATE_COPY_WAIT, STATE_FLIP_WAIT}) || !flipped_q);
    end
  end
endmodule

bind stg_commit_ctrl commit_fv_chk u_fv_chk (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .set_q(set_q),
    .work_tag(work_tag_q),
    .flip(flip_now),
    .copy(copy),
    .upd_apply(upd_apply),
    .upd_valid(upd.valid),
    .upd_tag(upd.tag),
    .upd_in_range(upd.sel < UPD_SEL_W'(UPD_SELS)),
    .state(state_q),
    .count(count_q),
    .owner_seq(owner_seq_q),
    .epoch(epoch_q),
    .epoch_low(epoch_low),
    .mask(mask_q),
    .drain_end(drain_end),
    .sw_abort(sw_abort),
    .sw_cancel(sw_cancel)
);
