// Register file and commit controller with the handshake signals of four ports opened into flat ports.
module stg_regs_cdc_flat
  import stg_pkg::*;
(
    input  logic             pclk,
    input  logic             presetn,
    input  logic             clk_dsp,
    input  logic             rst_dsp_n,
    input  logic             psel,
    input  logic             penable,
    input  logic             pwrite,
    input  logic [ 1:0]      paddr_sel,
    input  logic [31:0]      pwdata,
    input  logic             sw_grant,
    input  logic             sw_abort,
    input  logic [ 1:0]      status_bits,
    input  logic [ 1:0]      hist_bits,
    // Ports: 0 START, 1 SNAPSHOT, 2 histogram readout, 3 commit
    output logic [ 3:0]      req,
    output logic [ 3:0]      done,
    output logic [ 3:0]      take_served,
    output logic [ 3:0][1:0] take_data,
    output logic [ 3:0][2:0] recv_state,
    output logic [ 3:0]      req_sync,
    output logic [ 3:0]      req_held,
    output logic [ 3:0]      answer,
    output logic [ 3:0]      answer_served,
    output logic [ 3:0][1:0] answer_data,
    output logic [ 3:0]      serve,
    output logic             sw_start,
    output logic             sw_flip,
    // Flag states
    output logic             apb_ready,
    output logic             apb_flag,
    output logic             apb_done,
    output logic             dsp_seen,
    output logic             dsp_ready_sync,
    output logic             active_valid,
    output logic             dsp_ready,
    output logic             dsp_flag,
    output logic             dsp_done,
    output logic             apb_seen,
    output logic             dsp_seen_sync,
    output logic             torn,
    // First synchronizer stages of the flags and seens, and every request and acknowledge
    output logic             apb_flag_first,
    output logic             apb_seen_first,
    output logic             dsp_flag_first,
    output logic             dsp_seen_first,
    output logic             request_any,
    output logic             receive_busy,
    output logic             apb_round,
    output logic             dsp_round,
    output logic             apb_seen_sync
);
  stg_cdc_if cdc ();
  stg_set_if sets ();
  stg_seq_if seq ();
  stg_upd_if upd ();

  logic    [ADDR_W-1:0] paddr;
  logic    [      31:0] prdata;
  logic                 pready;
  logic                 pslverr;
  logic                 irq;
  logic                 flip;
  logic    [  CMDS-1:0] cmd_pulse;
  logic                 hist_rd_req;
  logic    [       8:0] hist_rd_addr;
  logic                 hist_rd_valid_q;
  status_t              status;

  always_comb begin
    unique case (paddr_sel)
      2'd0: paddr = REG_CMD;
      2'd1: paddr = REG_COMMIT;
      2'd2: paddr = REG_HIST_ADDR;
      default: paddr = REG_COMMIT_STATUS;
    endcase
  end

  stg_apb_regs #(
      .LANES  (16),
      .VARIANT(VARIANT_LR)
  ) u_regs (
      .pclk(pclk),
      .presetn(presetn),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(4'hf),
      .pprot(3'd0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cdc(cdc.apb)
  );

  // No sequencer commit, so the grant and the abort stand for the whole sequencer
  assign seq.sw_grant = sw_grant;
  assign seq.sw_abort = sw_abort;
  assign seq.seq_req = 1'b0;
  assign seq.seq_mask = '0;
  assign seq.seq_gear = '0;
  assign seq.seq_mlse_en = 1'b0;
  assign upd.valid = 1'b0;
  assign upd.tag = 1'b0;
  assign upd.sel = '0;
  assign upd.value = '0;

  always_comb begin
    status = '0;
    status.prbs_errors[1:0] = status_bits;
  end

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      hist_rd_valid_q <= 1'b0;
    end else begin
      hist_rd_valid_q <= hist_rd_req;
    end
  end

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
      .event_pulse('0),
      .hist_rd_req(hist_rd_req),
      .hist_rd_addr(hist_rd_addr),
      .hist_rd_valid(hist_rd_valid_q),
      .hist_rd_data({14'd0, hist_bits})
  );

  // CONFIGURATION SIDE
  assign req = {cdc.commit_req, cdc.hist_req, cdc.cmd_req[CMD_SNAPSHOT], cdc.cmd_req[CMD_START]};
  assign done = {
    u_regs.commit_done, u_regs.hist_done, u_regs.cmd_done[CMD_SNAPSHOT], u_regs.cmd_done[CMD_START]
  };
  assign take_served = {
    u_regs.commit_result_sync == RESULT_DONE,
    u_regs.hist_served_sync,
    u_regs.cmd_served_sync[CMD_SNAPSHOT],
    u_regs.cmd_served_sync[CMD_START]
  };
  assign take_data[0] = '0;
  assign take_data[1] = '0;
  assign take_data[2] = u_regs.hist_data_sync[1:0];
  assign take_data[3] = u_regs.commit_result_sync;

  assign apb_ready = u_regs.ready;
  assign apb_flag = u_regs.apb_rst_flag;
  assign apb_done = u_regs.apb_done;
  assign dsp_seen = u_regs.dsp_rst_seen_q;
  assign dsp_ready_sync = u_regs.dsp_ready_sync;
  assign active_valid = u_regs.active_valid_q;

  // DSP SIDE
  assign recv_state[0] = u_ctrl.u_cmd.g_cmd[CMD_START].u_cmd.state_q;
  assign recv_state[1] = u_ctrl.u_cmd.g_cmd[CMD_SNAPSHOT].u_cmd.state_q;
  assign recv_state[2] = u_ctrl.u_cmd.u_hist.state_q;
  assign recv_state[3] = u_ctrl.u_commit.state_q;
  assign req_sync = {
    u_ctrl.u_commit.req_sync,
    u_ctrl.u_cmd.u_hist.req_sync,
    u_ctrl.u_cmd.g_cmd[CMD_SNAPSHOT].u_cmd.req_sync,
    u_ctrl.u_cmd.g_cmd[CMD_START].u_cmd.req_sync
  };
  assign req_held = {
    u_ctrl.u_commit.req_held_q,
    u_ctrl.u_cmd.u_hist.req_held_q,
    u_ctrl.u_cmd.g_cmd[CMD_SNAPSHOT].u_cmd.req_held_q,
    u_ctrl.u_cmd.g_cmd[CMD_START].u_cmd.req_held_q
  };
  assign answer = {
    u_ctrl.commit_answer,
    u_ctrl.u_cmd.hist_answer,
    u_ctrl.u_cmd.cmd_answer[CMD_SNAPSHOT],
    u_ctrl.u_cmd.cmd_answer[CMD_START]
  };
  assign answer_served = {
    u_ctrl.commit_served,
    u_ctrl.u_cmd.hist_answer_served,
    u_ctrl.u_cmd.cmd_answer_served[CMD_SNAPSHOT],
    u_ctrl.u_cmd.cmd_answer_served[CMD_START]
  };

  // Returned values as they stand, read after the edge that raised an acknowledge
  assign answer_data[0] = '0;
  assign answer_data[1] = '0;
  assign answer_data[2] = cdc.hist_data[1:0];
  assign answer_data[3] = cdc.commit_result;

  assign sw_start = u_ctrl.sw_start;
  assign sw_flip = u_ctrl.flip_now && !u_ctrl.owner_seq_q;
  assign serve = {
    sw_flip,
    u_ctrl.u_cmd.hist_answer && u_ctrl.u_cmd.hist_answer_served,
    u_ctrl.u_cmd.cmd_pending[CMD_SNAPSHOT],
    u_ctrl.u_cmd.cmd_pending[CMD_START]
  };

  assign dsp_ready = u_ctrl.ready;
  assign dsp_flag = u_ctrl.dsp_rst_flag;
  assign dsp_done = u_ctrl.dsp_done;
  assign apb_seen = u_ctrl.apb_rst_seen_q;
  assign dsp_seen_sync = u_ctrl.dsp_rst_seen_sync;
  assign torn = u_regs.u_hist_data_sync.torn;

  assign apb_flag_first = u_ctrl.u_apb_rst_flag_sync.first_q;
  assign apb_seen_first = u_regs.u_apb_rst_seen_sync.first_q;
  assign dsp_flag_first = u_regs.u_dsp_rst_flag_sync.first_q;
  assign dsp_seen_first = u_ctrl.u_dsp_rst_seen_sync.first_q;
  assign apb_round = u_regs.apb_flag_q[1];
  assign dsp_round = u_ctrl.dsp_flag_q[1];
  assign apb_seen_sync = u_regs.apb_rst_seen_sync;

  // Every request receiver: both synchronizer stages and the acknowledge
  logic [CMDS-1:0] cmd_stages;
  logic [DSP_EVENTS-1:0] clear_stages;

  for (genvar index = 0; index < CMDS; index++) begin : g_cmd_stages
    assign cmd_stages[index] = u_ctrl.u_cmd.g_cmd[index].u_cmd.u_req_sync.first_q ||
        u_ctrl.u_cmd.g_cmd[index].u_cmd.u_req_sync.second_q;
  end

  for (genvar index = 0; index < DSP_EVENTS; index++) begin : g_clear_stages
    assign clear_stages[index] = u_ctrl.u_cmd.g_event[index].u_event.u_clear.u_req_sync.first_q ||
        u_ctrl.u_cmd.g_event[index].u_event.u_clear.u_req_sync.second_q;
  end

  assign request_any = cdc.commit_req || cdc.hist_req || (cdc.cmd_req != '0) ||
      (cdc.clear_req != '0);
  assign receive_busy = (cmd_stages != '0) || (clear_stages != '0) ||
      u_ctrl.u_commit.u_req_sync.first_q || u_ctrl.u_commit.u_req_sync.second_q ||
      u_ctrl.u_cmd.u_hist.u_req_sync.first_q || u_ctrl.u_cmd.u_hist.u_req_sync.second_q ||
      cdc.commit_ack || cdc.hist_ack || (cdc.cmd_ack != '0) || (cdc.clear_ack != '0);

  logic unused;
  assign unused = ^{prdata, pready, pslverr, irq, flip, cmd_pulse, hist_rd_addr, sets.set0,
                    sets.set1, sets.work_tag};

endmodule
