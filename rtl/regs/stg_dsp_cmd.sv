// DSP side of the commands, the status snapshot, the interrupt events and the histogram readout.
module stg_dsp_cmd
  import stg_pkg::*;
(
    input  logic                     clk_dsp,
    input  logic                     rst_dsp_n,
    input  logic                     decide,
    input  logic                     ready,
    output logic                     quiet,
    // Commands and snapshot
    input  logic    [      CMDS-1:0] cmd_req_async,
    output logic    [      CMDS-1:0] cmd_ack,
    output logic    [      CMDS-1:0] cmd_served,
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
    output logic                     hist_served,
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
  logic [      CMDS-1:0] cmd_pending;
  logic [      CMDS-1:0] cmd_answer;
  logic [      CMDS-1:0] cmd_answer_served;
  logic [      CMDS-1:0] cmd_quiet;
  logic [      CMDS-1:0] cmd_served_q;
  logic [DSP_EVENTS-1:0] clear_quiet;
  logic                  hist_quiet;

  for (genvar index = 0; index < CMDS; index++) begin : g_cmd
    stg_hs_recv u_cmd (
        .clk(clk_dsp),
        .rst_n(rst_dsp_n),
        .decide(decide),
        .ready(ready),
        .req_async(cmd_req_async[index]),
        .respond(cmd_pending[index]),
        .ack(cmd_ack[index]),
        .pending(cmd_pending[index]),
        .answer(cmd_answer[index]),
        .served(cmd_answer_served[index]),
        .quiet(cmd_quiet[index])
    );
  end

  // The receiver is pending for exactly one cycle because it responds at once. A command
  // whose request falls in that cycle is served without an answer.
  assign cmd_pulse = cmd_pending & PULSED_CMDS;

  assign quiet = &{cmd_quiet, clear_quiet, hist_quiet};

  // RETURNED VALUES
  // Not reset, so that a DSP reset on the sender's second acknowledge sample cannot tear
  // them. Each changes only on the edge that raises its acknowledge.
  status_t snapshot_q;

  for (genvar index = 0; index < CMDS; index++) begin : g_served
    always_ff @(posedge clk_dsp) begin
      if (cmd_answer[index]) begin
        cmd_served_q[index] <= cmd_answer_served[index];
      end
    end
  end

  always_ff @(posedge clk_dsp) begin
    if (cmd_answer[CMD_SNAPSHOT] && cmd_answer_served[CMD_SNAPSHOT]) begin
      snapshot_q <= status;
    end
  end

  assign cmd_served = cmd_served_q;
  assign snapshot   = snapshot_q;

  // EVENTS
  for (genvar index = 0; index < DSP_EVENTS; index++) begin : g_event
    stg_event_cdc_src u_event (
        .clk(clk_dsp),
        .rst_n(rst_dsp_n),
        .decide(decide),
        .ready(ready),
        .event_pulse(event_pulse[index]),
        .level(event_level[index]),
        .clear_req_async(clear_req_async[index]),
        .clear_ack(clear_ack[index]),
        .quiet(clear_quiet[index])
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
  logic                          hist_answer;
  logic                          hist_answer_served;
  logic                          hist_served_q;
  logic        [HIST_ADDR_W-1:0] hist_addr_sync;
  logic                          hist_rd_req_q;
  logic        [HIST_ADDR_W-1:0] hist_rd_addr_q;
  logic        [HIST_DATA_W-1:0] hist_data_q;

  stg_hs_recv u_hist (
      .clk(clk_dsp),
      .rst_n(rst_dsp_n),
      .decide(decide),
      .ready(ready),
      .req_async(hist_req_async),
      .respond(hist_respond),
      .ack(hist_ack),
      .pending(hist_pending),
      .answer(hist_answer),
      .served(hist_answer_served),
      .quiet(hist_quiet)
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
      hist_state_q   <= HIST_IDLE;
      hist_rd_req_q  <= 1'b0;
      hist_rd_addr_q <= '0;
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
          end
        end
        default: hist_state_q <= HIST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_dsp) begin
    if (hist_answer) begin
      hist_served_q <= hist_answer_served;
      if (hist_answer_served) begin
        hist_data_q <= hist_rd_data;
      end
    end
  end

  assign hist_rd_req = hist_rd_req_q;
  assign hist_rd_addr = hist_rd_addr_q;
  assign hist_served = hist_served_q;
  assign hist_data = hist_data_q;

endmodule
