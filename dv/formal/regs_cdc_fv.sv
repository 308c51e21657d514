// Register file and commit controller on two free clocks: a command completes only when served.
module regs_cdc_fv
  import stg_pkg::*;
(
    input logic        pclk,
    input logic        presetn,
    input logic        clk_dsp,
    input logic        rst_dsp_n,
    input logic        psel,
    input logic        penable,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb
);
  stg_cdc_if cdc ();
  stg_set_if sets ();
  stg_seq_if seq ();
  stg_upd_if upd ();

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic flip;
  logic [CMDS-1:0] cmd_pulse;
  logic hist_rd_req;
  logic [8:0] hist_rd_addr;

  // Only CMD writes reach the register file
  stg_apb_regs #(
      .LANES  (16),
      .VARIANT(VARIANT_LR)
  ) u_regs (
      .pclk(pclk),
      .presetn(presetn),
      .paddr(REG_CMD),
      .psel(psel),
      .penable(penable),
      .pwrite(1'b1),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'd0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cdc(cdc.apb)
  );

  assign seq.sw_grant = 1'b0;
  assign seq.sw_abort = 1'b0;
  assign seq.seq_req = 1'b0;
  assign seq.seq_mask = '0;
  assign seq.seq_gear = '0;
  assign seq.seq_mlse_en = 1'b0;
  assign upd.valid = 1'b0;
  assign upd.tag = 1'b0;
  assign upd.sel = '0;
  assign upd.value = '0;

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
      .status('0),
      .event_pulse('0),
      .hist_rd_req(hist_rd_req),
      .hist_rd_addr(hist_rd_addr),
      .hist_rd_valid(1'b0),
      .hist_rd_data('0)
  );

  // ENVIRONMENT
  // Each domain stays in reset until it has taken a clock edge
  logic apb_started_q = 1'b0;
  logic dsp_started_q = 1'b0;

  always_ff @(posedge pclk) apb_started_q <= 1'b1;
  always_ff @(posedge clk_dsp) dsp_started_q <= 1'b1;

  always_comb begin
    if (!apb_started_q) assume (!presetn);
    if (!dsp_started_q) assume (!rst_dsp_n);
  end

  // OBSERVER
  // request_id_q counts the rises of the START request, and the DSP side records the count
  // of the request it serves, read across the crossing as only the formal tool can.
  logic req;
  logic req_seen_q = 1'b0;
  logic [1:0] request_id_q = '0;
  logic [1:0] request_id;
  logic [1:0] served_id_q = '0;
  logic served_q = 1'b0;
  logic serve;

  assign req = cdc.cmd_req[CMD_START];
  assign request_id = request_id_q + 2'(req && !req_seen_q);
  assign serve = u_ctrl.u_cmd.g_cmd[CMD_START].u_cmd.pending && u_ctrl.ready &&
      u_ctrl.u_cmd.g_cmd[CMD_START].u_cmd.req_sync;

  always_ff @(posedge pclk) begin
    req_seen_q   <= req;
    request_id_q <= request_id;
  end

  always_ff @(posedge clk_dsp) begin
    if (rst_dsp_n && serve) begin
      served_id_q <= request_id;
      served_q <= 1'b1;
    end
  end

  always_ff @(posedge pclk) begin
    if (presetn && u_regs.cmd_done[CMD_START]) begin
      a_done_served : assert (served_q && served_id_q == request_id);
    end
  end
endmodule
