// Assertions on the APB slave and the configuration side of the crossing.
module stg_apb_regs_chk
  import stg_pkg::*;
(
    input logic                         pclk,
    input logic                         presetn,
    input logic                         psel,
    input logic                         penable,
    input logic                         pwrite,
    input logic        [          31:0] prdata,
    input logic                         pready,
    input logic                         pslverr,
    input logic                         irq,
    // Crossing
    input logic                         apb_rst_flag,
    input flag_state_e                  apb_flag_state,
    input logic                         apb_rst_seen_sync,
    input logic                         dsp_rst_flag,
    input logic                         dsp_ready_sync,
    input logic                         commit_req,
    input group_mask_t                  commit_mask,
    input bank_t                        commit_bank,
    input ctrl_grp_t                    commit_ctrl,
    input logic                         commit_ack,
    input logic        [      CMDS-1:0] cmd_req,
    input logic        [      CMDS-1:0] cmd_ack,
    input logic                         hist_req,
    input logic        [           8:0] hist_addr,
    input logic                         hist_ack,
    input logic        [DSP_EVENTS-1:0] clear_req,
    input logic        [DSP_EVENTS-1:0] clear_ack,
    // Internal state
    input logic                         ready,
    input logic                         commit_start,
    input logic                         commit_busy,
    input logic        [           1:0] bank_write,
    input logic        [           1:0] bank_lock,
    input logic                         shadow_write,
    input logic                         shadow_lock,
    input logic                         active_valid,
    input logic                         active_bank,
    input logic        [           1:0] result,
    input logic        [    EVENTS-1:0] irq_status,
    input logic        [    EVENTS-1:0] irq_enable,
    input logic        [    EVENTS-1:0] irq_clear,
    input logic        [      CMDS-1:0] cmd_start,
    input logic        [      CMDS-1:0] cmd_busy,
    input logic                         hist_start,
    input logic                         hist_busy,
    input logic        [      CMDS-1:0] cmd_done,
    input logic        [      CMDS-1:0] cmd_served_sync,
    input logic        [          31:0] snap_word,
    input logic                         snapshot_done,
    input logic                         hist_done,
    input logic                         hist_served_sync,
    input logic        [          15:0] hist_data,
    input logic                         hist_not_served
);
  default clocking @(posedge pclk);
  endclocking

  default disable iff (!presetn);

  // PREVIOUS CYCLE
  // Every history-based property needs the previous cycle out of reset too
  logic              live_q;
  logic              commit_busy_q;
  group_mask_t       commit_mask_q;
  bank_t             commit_bank_q;
  ctrl_grp_t         commit_ctrl_q;
  logic              irq_expected_q;
  logic              ready_q;
  logic              apb_rst_seen_q;
  logic              hist_busy_q;
  logic        [8:0] hist_addr_q;
  logic              access;
  logic              commit_data_held;
  logic              commit_ctrl_held;

  always_ff @(posedge pclk) begin
    live_q <= presetn;
    commit_busy_q <= commit_busy;
    commit_mask_q <= commit_mask;
    commit_bank_q <= commit_bank;
    commit_ctrl_q <= commit_ctrl;
    irq_expected_q <= |(irq_status & irq_enable);
    ready_q <= ready;
    apb_rst_seen_q <= apb_rst_seen_sync;
    hist_busy_q <= hist_busy;
    hist_addr_q <= hist_addr;
  end

  assign access = psel && penable;
  assign commit_data_held = (commit_mask == commit_mask_q) && (commit_bank == commit_bank_q);
  assign commit_ctrl_held = !commit_mask[GRP_CTRL] || (commit_ctrl == commit_ctrl_q);

  // APB
  a_pready :
  assert property (pready);
  a_pslverr_access :
  assert property (pslverr |-> access);
  a_prdata_read :
  assert property (!(access && !pwrite) |-> prdata == '0);
  a_irq :
  assert property (live_q |-> irq == irq_expected_q);

  // OWN RESET
  a_reset_quiet :
  assert property (@(posedge pclk) disable iff (1'b0)
      !presetn |=> (apb_flag_state == FLAG_WAIT) && !apb_rst_flag && !ready && !commit_req &&
          (cmd_req == '0) && !hist_req && (clear_req == '0) && !irq);

  // IN-RESET FLAGS
  a_flag_raise :
  assert property (live_q && $rose(apb_rst_flag) |-> !apb_rst_seen_q);
  a_flag_clear :
  assert property (live_q && $fell(apb_rst_flag) |-> apb_rst_seen_q);
  a_ready_dsp :
  assert property (ready |-> dsp_ready_sync && !apb_rst_flag);

  // Five codes, visited in order, and left for WAIT only by a reset
  flag_state_e apb_flag_state_q;
  flag_state_e apb_flag_expected;

  always_ff @(posedge pclk) apb_flag_state_q <= apb_flag_state;

  assign apb_flag_expected = flag_next(apb_flag_state_q);

  a_flag_code :
  assert property (apb_flag_state inside {FLAG_WAIT, FLAG_FLUSH, FLAG_REWAIT, FLAG_RAISED,
                                          FLAG_DONE});
  a_flag_order :
  assert property (live_q && (apb_flag_state != apb_flag_state_q) |->
      apb_flag_state == apb_flag_expected);
  a_flag_bits :
  assert property (apb_rst_flag == apb_flag_state[FLAG_BIT] &&
      (!ready || apb_flag_state == FLAG_DONE));

  // REQUESTS
  // A request falls only on its answer, the acknowledge read high on two edges through the
  // synchronizer, whatever the resets of the DSP side.
  localparam int unsigned ACK_AGE = SYNC_STAGES + 2;

  logic [ACK_AGE-1:0] commit_ack_age_q;
  logic [ACK_AGE-1:0] hist_ack_age_q;
  logic [ACK_AGE-1:0][CMDS-1:0] cmd_ack_age_q;
  logic [ACK_AGE-1:0][DSP_EVENTS-1:0] clear_ack_age_q;
  logic [CMDS-1:0] held_cmd;
  logic [DSP_EVENTS-1:0] held_clear;

  always_ff @(posedge pclk) begin
    commit_ack_age_q <= {commit_ack_age_q[ACK_AGE-2:0], commit_ack};
    hist_ack_age_q <= {hist_ack_age_q[ACK_AGE-2:0], hist_ack};
    cmd_ack_age_q <= {cmd_ack_age_q[ACK_AGE-2:0], cmd_ack};
    clear_ack_age_q <= {clear_ack_age_q[ACK_AGE-2:0], clear_ack};
  end

  assign held_cmd   = cmd_ack_age_q[SYNC_STAGES] & cmd_ack_age_q[SYNC_STAGES+1];
  assign held_clear = clear_ack_age_q[SYNC_STAGES] & clear_ack_age_q[SYNC_STAGES+1];

  a_commit_rise :
  assert property (live_q && $rose(commit_req) |-> ready_q);
  a_commit_held :
  assert property (live_q && $fell(
      commit_req
  ) |-> commit_ack_age_q[SYNC_STAGES] && commit_ack_age_q[SYNC_STAGES+1]);
  a_hist_rise :
  assert property (live_q && $rose(hist_req) |-> ready_q);
  a_hist_held :
  assert property (live_q && $fell(
      hist_req
  ) |-> hist_ack_age_q[SYNC_STAGES] && hist_ack_age_q[SYNC_STAGES+1]);

  for (genvar index = 0; index < CMDS; index++) begin : g_cmd
    a_cmd_rise :
    assert property (live_q && $rose(cmd_req[index]) |-> ready_q);
    a_cmd_held :
    assert property (live_q && $fell(cmd_req[index]) |-> held_cmd[index]);
    a_cmd_start :
    assert property (cmd_start[index] |-> !cmd_busy[index] && ready);
  end

  for (genvar index = 0; index < DSP_EVENTS; index++) begin : g_clear
    a_clear_rise :
    assert property (live_q && $rose(clear_req[index]) |-> ready_q);
    a_clear_held :
    assert property (live_q && $fell(clear_req[index]) |-> held_clear[index]);

    // A W1C of a set bit raises its clear request on the write edge itself, so the request
    // reaches the DSP side even if pclk stops after the access.
    a_clear_idle :
    assert property (irq_status[index+1] |-> !clear_req[index]);
    a_clear_launch :
    assert property (irq_clear[index+1] && irq_status[index+1] && ready |=> clear_req[index]);
  end

  // Data sent with a request holds until the acknowledge has fallen
  a_commit_data :
  assert property (live_q && commit_busy_q && commit_busy |-> commit_data_held);
  a_commit_ctrl :
  assert property (live_q && commit_busy_q && commit_req |-> commit_ctrl_held);
  a_hist_addr :
  assert property (live_q && hist_busy_q && hist_busy |-> hist_addr == hist_addr_q);

  // COMMITS
  a_one_commit :
  assert property (commit_start |-> !commit_busy && ready);
  a_commit_mask :
  assert property (commit_req |-> commit_mask != '0);
  a_hist_start :
  assert property (hist_start |-> !hist_busy && ready);

  for (genvar index = 0; index < 2; index++) begin : g_bank
    a_bank_locked :
    assert property (bank_write[index] |-> !bank_lock[index]);
    a_bank_active :
    assert property (bank_write[index] |-> !(active_valid && (active_bank == 1'(index))));
    a_lock_busy :
    assert property (bank_lock[index] |-> commit_busy);
  end

  a_shadow_locked :
  assert property (shadow_write |-> !shadow_lock);
  a_shadow_busy :
  assert property (shadow_lock |-> commit_busy);
  a_active_unlocked :
  assert property (active_valid |-> !bank_lock[active_bank]);
  a_result_legal :
  assert property (result != 2'd3);

  // A reset of the DSP side leaves no bank active once dsp_ready has been read low
  a_dsp_reset_inactive :
  assert property (!dsp_ready_sync |=> !active_valid);

  // NOT-SERVED ANSWERS
  // A refused SNAPSHOT or histogram read leaves the returned values as they were
  a_refused_snapshot :
  assert property (cmd_done[CMD_SNAPSHOT] && !cmd_served_sync[CMD_SNAPSHOT] |=> $stable(
      snap_word
  ) && !snapshot_done);
  a_refused_hist :
  assert property (hist_done && !hist_served_sync |=> $stable(hist_data) && hist_not_served);

endmodule

bind stg_apb_regs stg_apb_regs_chk u_chk (
    .pclk(pclk),
    .presetn(presetn),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .apb_rst_flag(cdc.apb_rst_flag),
    .apb_flag_state(apb_flag_q),
    .apb_rst_seen_sync(apb_rst_seen_sync),
    .dsp_rst_flag(cdc.dsp_rst_flag),
    .dsp_ready_sync(dsp_ready_sync),
    .commit_req(cdc.commit_req),
    .commit_mask(cdc.commit_mask),
    .commit_bank(cdc.commit_bank),
    .commit_ctrl(cdc.commit_ctrl),
    .commit_ack(cdc.commit_ack),
    .cmd_req(cdc.cmd_req),
    .cmd_ack(cdc.cmd_ack),
    .hist_req(cdc.hist_req),
    .hist_addr(cdc.hist_addr),
    .hist_ack(cdc.hist_ack),
    .clear_req(cdc.clear_req),
    .clear_ack(cdc.clear_ack),
    .ready(ready),
    .commit_start(commit_start),
    .commit_busy(commit_busy),
    .bank_write(bank_write),
    .bank_lock(bank_lock_q),
    .shadow_write(shadow_write),
    .shadow_lock(shadow_lock_q),
    .active_valid(active_valid_q),
    .active_bank(active_bank_q),
    .result(result_q),
    .irq_status(irq_status),
    .irq_enable(irq_enable_q),
    .irq_clear(irq_clear),
    .cmd_start(cmd_start),
    .cmd_busy(cmd_busy),
    .hist_start(hist_start),
    .hist_busy(hist_busy),
    .cmd_done(cmd_done),
    .cmd_served_sync(cmd_served_sync),
    .snap_word(snapshot_q.prbs_errors),
    .snapshot_done(snapshot_done_q),
    .hist_done(hist_done),
    .hist_served_sync(hist_served_sync),
    .hist_data(hist_data_q),
    .hist_not_served(hist_not_served_q)
);
