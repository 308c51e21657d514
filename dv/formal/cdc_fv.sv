// Request handshake and event crossing between two free-running clocks with free resets.
module cdc_fv (
    input wire clk_apb,
    input wire clk_dsp,
    input wire presetn,
    input wire rst_dsp_n,
    input wire start,        // APB side asks for a transfer
    input wire respond,      // DSP side answers the pending request
    input wire dsp_hold,     // DSP side delays its APB-reset acknowledge (commit in drain)
    input wire event_pulse,  // DSP event
    input wire clear         // W1C of the status bit
);
  // IN-RESET FLAGS
  // Model of the flag logic of stg_apb_regs (APB side) and stg_commit_ctrl (DSP side)
  localparam [2:0] FLAG_DONE = 3'b011;
  reg  [2:0] apb_flag_q;  // flag, round, ready
  reg  [2:0] dsp_flag_q;
  wire       apb_rst_flag_q = apb_flag_q[2];
  wire       apb_done_q = apb_flag_q[0];
  wire       dsp_rst_flag_q = dsp_flag_q[2];
  wire       dsp_done_q = dsp_flag_q[0];
  reg        dsp_rst_seen_q;
  reg        apb_rst_seen_q;
  wire apb_rst_seen_sync;
  wire dsp_rst_flag_sync;
  wire dsp_ready_sync;
  wire apb_rst_flag_sync;
  wire dsp_rst_seen_sync;
  wire ready_apb;
  wire ready_dsp;
  wire recv_quiet;
  wire event_quiet;
  // The seen synchronizers reset to 1, built from the default one on the inverted level
  wire apb_rst_seen_sync_n;
  wire dsp_rst_seen_sync_n;

  stg_sync_2ff u_apb_rst_seen_sync (
      .clk(clk_apb),
      .rst_n(presetn),
      .d(!apb_rst_seen_q),
      .q(apb_rst_seen_sync_n)
  );

  assign apb_rst_seen_sync = !apb_rst_seen_sync_n;

  stg_sync_2ff u_dsp_rst_flag_sync (
      .clk(clk_apb),
      .rst_n(presetn),
      .d(dsp_rst_flag_q),
      .q(dsp_rst_flag_sync)
  );

  stg_sync_2ff u_dsp_ready_sync (
      .clk(clk_apb),
      .rst_n(presetn),
      .d(dsp_done_q),
      .q(dsp_ready_sync)
  );

  stg_sync_2ff u_apb_rst_flag_sync (
      .clk(clk_dsp),
      .rst_n(rst_dsp_n),
      .d(apb_rst_flag_q),
      .q(apb_rst_flag_sync)
  );

  stg_sync_2ff u_dsp_rst_seen_sync (
      .clk(clk_dsp),
      .rst_n(rst_dsp_n),
      .d(!dsp_rst_seen_q),
      .q(dsp_rst_seen_sync_n)
  );

  assign dsp_rst_seen_sync = !dsp_rst_seen_sync_n;

  // Flag states, raised twice: a state other than DONE moves on when the synchronized seen
  // equals its flag bit. A falling flag sets the round bit, and the ready bit takes the old
  // round bit.
  always @(posedge clk_apb) begin
    if (!presetn) begin
      apb_flag_q <= 3'b000;
      dsp_rst_seen_q <= 1'b0;
    end else begin
      if (apb_flag_q != FLAG_DONE && apb_rst_seen_sync == apb_flag_q[2])
        apb_flag_q <= apb_flag_q[2] ? {2'b01, apb_flag_q[1]} : {1'b1, apb_flag_q[1], 1'b0};
      dsp_rst_seen_q <= dsp_rst_flag_sync;
    end
  end

  always @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      dsp_flag_q <= 3'b000;
      apb_rst_seen_q <= 1'b0;
    end else begin
      if (dsp_flag_q != FLAG_DONE && dsp_rst_seen_sync == dsp_flag_q[2])
        dsp_flag_q <= dsp_flag_q[2] ? {2'b01, dsp_flag_q[1]} : {1'b1, dsp_flag_q[1], 1'b0};
      if (!apb_rst_flag_sync) apb_rst_seen_q <= 1'b0;
      else if (!dsp_hold && recv_quiet && event_quiet) apb_rst_seen_q <= 1'b1;
    end
  end

  assign ready_apb = apb_done_q && dsp_ready_sync && !dsp_rst_flag_sync && !dsp_rst_seen_q &&
      !apb_rst_seen_sync;
  assign ready_dsp = dsp_done_q && !apb_rst_flag_sync && !apb_rst_seen_q;

  // REQUEST HANDSHAKE, APB TO DSP
  wire req;
  wire ack;
  wire busy;
  wire done;
  wire pending;
  wire answer;
  wire served;

  stg_hs_send u_send (
      .clk(clk_apb),
      .rst_n(presetn),
      .ready(ready_apb),
      .start(start),
      .ack_async(ack),
      .req(req),
      .busy(busy),
      .done(done)
  );

  stg_hs_recv u_recv (
      .clk(clk_dsp),
      .rst_n(rst_dsp_n),
      .decide(dsp_done_q),
      .ready(ready_dsp),
      .req_async(req),
      .respond(respond),
      .ack(ack),
      .pending(pending),
      .answer(answer),
      .served(served),
      .quiet(recv_quiet)
  );

  // EVENT CROSSING, DSP TO APB
  wire level;
  wire status;
  wire clear_req;
  wire clear_ack;

  stg_event_cdc_src u_event_src (
      .clk(clk_dsp),
      .rst_n(rst_dsp_n),
      .decide(dsp_done_q),
      .ready(ready_dsp),
      .event_pulse(event_pulse),
      .level(level),
      .clear_req_async(clear_req),
      .clear_ack(clear_ack),
      .quiet(event_quiet)
  );

  stg_event_cdc_dst u_event_dst (
      .clk(clk_apb),
      .rst_n(presetn),
      .ready(ready_apb),
      .level_async(level),
      .clear(clear),
      .status(status),
      .clear_req(clear_req),
      .clear_ack_async(clear_ack)
  );

  // OBSERVER
  // Runs on the formal global clock and sees every edge of either domain. An edge shows
  // as a clock sampled low on the last step and high on this one, and the registers of
  // that domain then hold the values computed from the last step.
  reg init_q = 1'b1;
  reg presetn_g = 1'b0;
  reg rst_dsp_n_g = 1'b0;
  reg apb_started_q = 1'b0;  // the APB side has taken a reset edge
  reg dsp_started_q = 1'b0;
  reg clk_apb_g = 1'b0;
  reg clk_dsp_g = 1'b0;
  reg req_g = 1'b0;
  reg ack_g = 1'b0;
  reg ready_apb_g = 1'b0;
  reg ready_dsp_g = 1'b0;
  reg pending_g = 1'b0;
  reg respond_g = 1'b0;
  reg answer_g = 1'b0;
  reg done_g = 1'b0;
  reg served_g = 1'b0;
  reg dsp_done_g = 1'b0;
  reg level_g = 1'b0;
  reg status_g = 1'b0;
  reg clear_g = 1'b0;
  reg event_g = 1'b0;
  reg fresh_q = 1'b0;  // a request raised and its answer not taken
  reg [2:0] dsp_edges_q = 3'd7;  // DSP edges since the last APB reset, saturating
  reg [1:0] credit_q = 2'd0;  // W1Cs that have not cleared the sticky bit yet, saturating
  reg [2:0] clear_edges_q = 3'd7;  // DSP edges since the last W1C of a set bit, saturating
  reg apb_reset_since_clear_q = 1'b1;

  wire edge_apb = clk_apb && !clk_apb_g && !init_q;
  wire edge_dsp = clk_dsp && !clk_dsp_g && !init_q;
  wire apb_reset = edge_apb && !presetn_g;
  wire dsp_reset = edge_dsp && !rst_dsp_n_g;
  wire live = apb_started_q && dsp_started_q;
  wire req_rise = req && !req_g;
  wire ack_rise = ack && !ack_g;
  wire level_rise = level && !level_g;
  wire level_fall = !level && level_g;
  wire status_rise = status && !status_g;
  wire cleared = status_g && !status && edge_apb && presetn_g;
  // A refused clear raises its acknowledge too, and a DSP reset can drop it before it is
  // taken, so only a fall of the sticky level counts as a clear served.
  wire serviced = level_fall && !dsp_reset;

  always @($global_clock) begin
    init_q <= 1'b0;
    presetn_g <= presetn;
    rst_dsp_n_g <= rst_dsp_n;
    if (apb_reset) apb_started_q <= 1'b1;
    if (dsp_reset) dsp_started_q <= 1'b1;
    clk_apb_g <= clk_apb;
    clk_dsp_g <= clk_dsp;
    req_g <= req;
    ack_g <= ack;
    ready_apb_g <= ready_apb;
    ready_dsp_g <= ready_dsp;
    pending_g <= pending;
    respond_g <= respond;
    answer_g <= answer;
    done_g <= done;
    served_g <= served;
    dsp_done_g <= dsp_done_q;
    level_g <= level;
    status_g <= status;
    clear_g <= clear;
    event_g <= event_pulse;

    // A DSP reset can drop an acknowledge before it is taken, and the request is then
    // answered again, so the request counts until its answer is taken.
    if (req_rise) fresh_q <= 1'b1;
    else if (apb_reset || (edge_apb && presetn_g && done_g)) fresh_q <= 1'b0;
    if (apb_reset) dsp_edges_q <= 3'd0;
    else if (edge_dsp && dsp_edges_q != 3'd7) dsp_edges_q <= dsp_edges_q + 3'd1;


    if (cleared) clear_edges_q <= 3'd0;
    else if (edge_dsp && clear_edges_q != 3'd7) clear_edges_q <= clear_edges_q + 3'd1;
    if (cleared) apb_reset_since_clear_q <= 1'b0;
    else if (apb_reset) apb_reset_since_clear_q <= 1'b1;

    if (cleared && !serviced && credit_q != 2'd3) credit_q <= credit_q + 2'd1;
    else if (serviced && !cleared && credit_q != 2'd0) credit_q <= credit_q - 2'd1;
  end

  // ENVIRONMENT
  // Each domain starts in reset and stays there until it has taken a clock edge. From then
  // on clocks, resets and every other input are free.
  always @(*) begin
    if (!apb_started_q) assume (!presetn);
    if (!dsp_started_q) assume (!rst_dsp_n);
  end

  // PROPERTIES
  always @(*) begin
    if (live) begin
      // Nothing is accepted or answered by a side in reset or not ready
      a_req_rise_ready : assert (!req_rise || (edge_apb && presetn_g && ready_apb_g));
      a_ack_rise_ready :
      assert (!ack_rise || (edge_dsp && rst_dsp_n_g && answer_g &&
          (served_g ? (ready_dsp_g && pending_g && respond_g) : dsp_done_g)));
      a_req_reset : assert (!apb_reset || !req);
      a_ack_reset : assert (!dsp_reset || !ack);

      // No acknowledge without a request whose answer is not taken, except from the
      // synchronizer just after an APB reset
      a_ack_once : assert (!ack_rise || fresh_q || dsp_edges_q < 3'd4);

      // The status bit falls only by its own W1C
      a_status_fall : assert (!(status_g && !status) || (edge_apb && (clear_g || !presetn_g)));

      // The DSP side clears its sticky bit only for a W1C, and at most once for each
      a_clear_once : assert (!serviced || credit_q != 2'd0 || cleared);

      // A clear acts on the fifth DSP edge after its W1C at the latest, whatever the APB clock
      // does after the write, unless the APB side has been reset since
      a_clear_edge : assert (!serviced || apb_reset_since_clear_q || clear_edges_q <= 3'd4);
    end
  end
endmodule
