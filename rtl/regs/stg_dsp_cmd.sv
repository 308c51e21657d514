// DSP side of the commands, the status snapshot, the interrupt events and the histogram readout.
module stg_dsp_cmd
  import stg_pkg::*;
(
    input  logic                     clk_dsp,
    input  logic                     rst_dsp_n,
    input  logic                     ready,
    // Commands and snapshot
    input  logic    [      CMDS-1:0] cmd_req_async,
    output logic    [      CMDS-1:0] cmd_ack,
    output logic    [      CMDS-1:0] cmd_pulse,
    input  status_t                  status,
    output status_t                  snapshot,
    // Events
    input  logic    [DSP_EVENTS-1:0] event_pulse,
    output logic    [DSP_EVENTS-1:0] event_level,
    input  logic    [DSP_EVENTS-1:0] clear_req_async,
    output logic    [DSP_EVENTS-1:0] clear_ack,
    // Histogram readout
    input  logic                     hist_req_async,
    input  logic    [           8:0] hist_addr_async,
    output logic                     hist_ack,
    output logic    [          15:0] hist_data,
    output logic                     hist_rd_req,
    output logic    [           8:0] hist_rd_addr,
    input  logic                     hist_rd_valid,
    input  logic    [          15:0] hist_rd_data
);
  localparam int unsigned HIST_ADDR_W = 9;
  localparam int unsigned HIST_DATA_W = 16;
  localparam logic [CMDS-1:0] PULSED_CMDS = ~(CMDS'(1) << CMD_SNAPSHOT);

  // COMMANDS
  logic [CMDS-1:0] cmd_pending;

  for (genvar index = 0; index < CMDS; index++) begin : g_cmd
    stg_hs_recv u_cmd (
        .clk(clk_dsp),
        .rst_n(rst_dsp_n),
        .ready(ready),
        .req_async(cmd_req_async[index]),
        .respond(cmd_pending[index]),
        .ack(cmd_ack[index]),
        .pending(cmd_pending[index])
    );
  end

  // The receiver is pending for exactly one cycle because it responds at once
  assign cmd_pulse = cmd_pending & PULSED_CMDS;

  // SNAPSHOT
  status_t snapshot_q;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      snapshot_q <= '0;
    end else if (cmd_pending[CMD_SNAPSHOT]) begin
      snapshot_q <= status;
    end
  end

  assign snapshot = snapshot_q;

  // EVENTS
  for (genvar index = 0; index < DSP_EVENTS; index++) begin : g_event
    stg_event_cdc_src u_event (
        .clk(clk_dsp),
        .rst_n(rst_dsp_n),
        .ready(ready),
        .event_pulse(event_pulse[index]),
        .level(event_level[index]),
        .clear_req_async(clear_req_async[index]),
        .clear_ack(clear_ack[index])
    );
  end

  // HISTOGRAM READOUT
  typedef enum logic {
    HIST_IDLE,
    HIST_WAIT
  } hist_state_e;

  hist_state_e                   hist_state_q;
  logic                          hist_pending;
  logic                          hist_respond;
  logic        [HIST_ADDR_W-1:0] hist_addr_sync;
  logic                          hist_rd_req_q;
  logic        [HIST_ADDR_W-1:0] hist_rd_addr_q;
  logic        [HIST_DATA_W-1:0] hist_data_q;

  stg_hs_recv u_hist (
      .clk(clk_dsp),
      .rst_n(rst_dsp_n),
      .ready(ready),
      .req_async(hist_req_async),
      .respond(hist_respond),
      .ack(hist_ack),
      .pending(hist_pending)
  );

  stg_sync_2ff #(
      .WIDTH(HIST_ADDR_W)
  ) u_hist_addr_sync (
      .clk(clk_dsp),
      .rst_n(rst_dsp_n),
      .d(hist_addr_async),
      .q(hist_addr_sync)
  );

  assign hist_respond = (hist_state_q == HIST_WAIT) && hist_rd_valid;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      hist_state_q <= HIST_IDLE;
      hist_rd_req_q <= 1'b0;
      hist_rd_addr_q <= '0;
      hist_data_q <= '0;
    end else begin
      hist_rd_req_q <= 1'b0;
      unique case (hist_state_q)
        HIST_IDLE: begin
          if (hist_pending) begin
            hist_state_q   <= HIST_WAIT;
            hist_rd_req_q  <= 1'b1;
            hist_rd_addr_q <= hist_addr_sync;
          end
        end
        HIST_WAIT: begin
          if (hist_rd_valid) begin
            hist_state_q <= HIST_IDLE;
            hist_data_q  <= hist_rd_data;
          end
        end
        default: hist_state_q <= HIST_IDLE;
      endcase
    end
  end

  assign hist_rd_req = hist_rd_req_q;
  assign hist_rd_addr = hist_rd_addr_q;
  assign hist_data = hist_data_q;

endmodule
