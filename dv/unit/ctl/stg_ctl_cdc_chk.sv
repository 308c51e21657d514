`timescale 1ps / 1ps
module stg_ctl_cdc_chk
  import stg_pkg::*;
  import stg_ctl_tb_pkg::*;
(
    input logic pclk,
    input logic presetn,
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic [DSP_EVENTS-1:0] event_pulse,
    stg_cdc_if cdc
);

  localparam int unsigned REQUESTS = 1 + CMDS + 1 + DSP_EVENTS;

  // Nothing is checked before each domain has been reset once
  logic apb_live;
  logic dsp_live;

  initial begin
    apb_live = 1'b0;
    dsp_live = 1'b0;
  end

  always @(posedge pclk) if (presetn === 1'b0) apb_live <= 1'b1;
  always @(posedge clk_dsp) if (rst_dsp_n === 1'b0) dsp_live <= 1'b1;

  // Every request in one vector: commit, commands, histogram read, event clears
  logic [REQUESTS-1:0] request;
  logic [REQUESTS-1:0] acknowledge;

  assign request = {cdc.clear_req, cdc.hist_req, cdc.cmd_req, cdc.commit_req};
  assign acknowledge = {cdc.clear_ack, cdc.hist_ack, cdc.cmd_ack, cdc.commit_ack};

  // A clear request seen since the last event pulse
  logic [DSP_EVENTS-1:0] clear_seen;

  always @(posedge clk_dsp) begin
    for (int index = 0; index < DSP_EVENTS; index++) begin
      if (cdc.clear_req[index] === 1'b1) clear_seen[index] <= 1'b1;
      else if (event_pulse[index] === 1'b1 || rst_dsp_n !== 1'b1) clear_seen[index] <= 1'b0;
    end
  end

  // Data held from the rise of the request to the fall of the acknowledge. Only the
  // groups in the mask are carried, so the others may follow the bank registers.
  bank_t commit_bank_masked;
  ctrl_grp_t commit_ctrl_masked;

  always_comb begin
    commit_bank_masked = '0;
    commit_ctrl_masked = '0;
    if (cdc.commit_mask[GRP_COEF]) commit_bank_masked.coef = cdc.commit_bank.coef;
    if (cdc.commit_mask[GRP_SHAPE]) commit_bank_masked.shape = cdc.commit_bank.shape;
    if (cdc.commit_mask[GRP_MLSE]) commit_bank_masked.mlse = cdc.commit_bank.mlse;
    if (cdc.commit_mask[GRP_GEAR]) commit_bank_masked.gear = cdc.commit_bank.gear;
    if (cdc.commit_mask[GRP_CTRL]) commit_ctrl_masked = cdc.commit_ctrl;
  end

  // verilog_format: off
  // CONFIGURATION SIDE
  // A synchronized view may be three samples old, so the rules look back that far. A
  // request falls only on its answer or its own reset, never on a DSP reset.
  for (genvar index = 0; index < REQUESTS; index++) begin : g_request
    assert property (@(posedge pclk) disable iff (!apb_live)
        $fell(request[index]) |->
            $past(acknowledge[index], 2) || $past(acknowledge[index], 3) ||
            $past(acknowledge[index], 4) || !$past(presetn))
    else bench_error($sformatf("request %0d fell before its acknowledge", index));

    assert property (@(posedge pclk) disable iff (!apb_live)
        $rose(request[index]) |->
            !$past(cdc.apb_rst_flag) && !$past(cdc.dsp_rst_seen) && !$past(acknowledge[index]) &&
            ($past(cdc.dsp_ready, 2) || $past(cdc.dsp_ready, 3) || $past(cdc.dsp_ready, 4)) &&
            !($past(cdc.dsp_rst_flag) && $past(cdc.dsp_rst_flag, 2) &&
              $past(cdc.dsp_rst_flag, 3)))
    else bench_error($sformatf("request %0d rose while not ready or acknowledged", index));
  end

  assert property (@(posedge pclk) disable iff (!presetn || !apb_live)
      $past(presetn) && ($past(cdc.commit_req) || ($past(cdc.commit_ack) && cdc.commit_ack)) |->
          $stable({cdc.commit_mask, commit_bank_masked, commit_ctrl_masked}))
  else bench_error("commit data changed during the handshake");

  assert property (@(posedge pclk) disable iff (!presetn || !apb_live)
      $past(presetn) && ($past(cdc.hist_req) || ($past(cdc.hist_ack) && cdc.hist_ack)) |->
          $stable(cdc.hist_addr))
  else bench_error("histogram address changed during the handshake");

  assert property (@(posedge pclk) disable iff (!apb_live)
      !presetn |=> !cdc.apb_rst_flag && request == '0)
  else bench_error("APB reset with the flag up or a request up");

  assert property (@(posedge pclk) disable iff (!apb_live)
      $fell(cdc.apb_rst_flag) && $past(presetn) |->
          $past(cdc.apb_rst_seen) || $past(cdc.apb_rst_seen, 2) || $past(cdc.apb_rst_seen, 3))
  else bench_error("apb_rst_flag fell before apb_rst_seen");

  assert property (@(posedge pclk) disable iff (!apb_live)
      $rose(cdc.dsp_rst_seen) |->
          cdc.dsp_rst_flag || $past(cdc.dsp_rst_flag) || $past(cdc.dsp_rst_flag, 2) ||
          $past(cdc.dsp_rst_flag, 3))
  else bench_error("dsp_rst_seen rose without dsp_rst_flag");

  // DSP SIDE
  for (genvar index = 0; index < REQUESTS; index++) begin : g_acknowledge
    // An APB reset may drop the request while it is still in the synchronizer
    assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n || !dsp_live)
        $rose(acknowledge[index]) |->
            $past(request[index], 2) || $past(request[index], 3) || $past(request[index], 4))
    else bench_error($sformatf("acknowledge %0d rose without a request", index));

    assert property (@(posedge clk_dsp) disable iff (!dsp_live)
        $fell(acknowledge[index]) && $past(rst_dsp_n) |-> !request[index])
    else bench_error($sformatf("acknowledge %0d fell while its request is high", index));
  end

  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n || !dsp_live)
      cdc.commit_ack && $past(cdc.commit_ack) |-> $stable(cdc.commit_result))
  else bench_error("commit result changed while acknowledged");

  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n || !dsp_live)
      cdc.commit_ack |-> cdc.commit_result inside {RESULT_DONE, RESULT_ABORTED})
  else bench_error("commit acknowledged with result NONE");

  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n || !dsp_live)
      cdc.cmd_ack[CMD_SNAPSHOT] && $past(cdc.cmd_ack[CMD_SNAPSHOT]) |-> $stable(cdc.status))
  else bench_error("snapshot status changed while acknowledged");

  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n || !dsp_live)
      cdc.hist_ack && $past(cdc.hist_ack) |-> $stable(cdc.hist_data))
  else bench_error("histogram data changed while acknowledged");

  assert property (@(posedge clk_dsp) disable iff (!dsp_live)
      !rst_dsp_n |=> !cdc.dsp_rst_flag && !cdc.dsp_ready && acknowledge == '0)
  else bench_error("DSP reset with the flag up, dsp_ready up or an acknowledge up");

  assert property (@(posedge clk_dsp) disable iff (!dsp_live)
      $fell(cdc.dsp_rst_flag) && $past(rst_dsp_n) |->
          $past(cdc.dsp_rst_seen) || $past(cdc.dsp_rst_seen, 2) || $past(cdc.dsp_rst_seen, 3))
  else bench_error("dsp_rst_flag fell before dsp_rst_seen");

  assert property (@(posedge clk_dsp) disable iff (!dsp_live)
      $rose(cdc.apb_rst_seen) |->
          cdc.apb_rst_flag || $past(cdc.apb_rst_flag) || $past(cdc.apb_rst_flag, 2) ||
          $past(cdc.apb_rst_flag, 3))
  else bench_error("apb_rst_seen rose without apb_rst_flag");

  // Sticky events: set wins over a clear on the same edge
  for (genvar index = 0; index < DSP_EVENTS; index++) begin : g_event
    assert property (@(posedge clk_dsp) disable iff (!dsp_live)
        event_pulse[index] && rst_dsp_n |=> cdc.event_level[index])
    else bench_error($sformatf("event %0d not sticky after its pulse", index + 1));

    assert property (@(posedge clk_dsp) disable iff (!dsp_live)
        $fell(cdc.event_level[index]) && $past(rst_dsp_n) |-> $past(clear_seen[index]))
    else bench_error($sformatf("event %0d fell without a clear", index + 1));
  end
  // verilog_format: on

endmodule
