// Register file and commit controller on two free clocks with free resets: every request ends once.
module regs_cdc_fv (
    input wire        pclk,
    input wire        presetn,
    input wire        clk_dsp,
    input wire        rst_dsp_n,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [ 1:0] paddr_sel,
    input wire [31:0] pwdata,
    input wire        sw_grant,
    input wire        sw_abort,
    input wire [ 1:0] status_bits,
    input wire [ 1:0] hist_bits
);
  localparam PORTS = 4;
  localparam COMMIT = 3;
  localparam SYNC_STAGES = 2;
  localparam RECV_WAIT = 3'd0;
  localparam RECV_IDLE = 3'd1;
  localparam RESULT_DONE = 2'd1;
  localparam ID_W = 2;  // ids count rises modulo four
  localparam IDS = 1 << ID_W;

  // Fairness of the progress task: each clock rises at least once in every R global steps
  localparam R = 3;
  localparam READY_BOUND = (48 + 19) * R;  // flipped commit draining across an APB reset
  localparam CMD_BOUND = (6 + 5) * R;  // command written to its answer taken

  wire [PORTS-1:0] req;
  wire [PORTS-1:0] done;
  wire [PORTS-1:0] take_served;
  wire [2*PORTS-1:0] take_data;
  wire [3*PORTS-1:0] recv_state;
  wire [PORTS-1:0] req_sync;
  wire [PORTS-1:0] req_held;
  wire [PORTS-1:0] answer;
  wire [PORTS-1:0] answer_served;
  wire [2*PORTS-1:0] answer_data;
  wire [PORTS-1:0] serve;
  wire sw_start;
  wire sw_flip;
  wire apb_ready;
  wire apb_flag;
  wire apb_done;
  wire dsp_seen;
  wire dsp_ready_sync;
  wire active_valid;
  wire dsp_ready;
  wire dsp_flag;
  wire dsp_done;
  wire apb_seen;
  wire dsp_seen_sync;
  wire torn;
  wire apb_flag_first;
  wire apb_seen_first;
  wire dsp_flag_first;
  wire dsp_seen_first;
  wire request_any;
  wire receive_busy;
  wire apb_round;
  wire dsp_round;
  wire apb_seen_sync;

  stg_regs_cdc_flat u_dut (
      .pclk(pclk),
      .presetn(presetn),
      .clk_dsp(clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr_sel(paddr_sel),
      .pwdata(pwdata),
      .sw_grant(sw_grant),
      .sw_abort(sw_abort),
      .status_bits(status_bits),
      .hist_bits(hist_bits),
      .req(req),
      .done(done),
      .take_served(take_served),
      .take_data(take_data),
      .recv_state(recv_state),
      .req_sync(req_sync),
      .req_held(req_held),
      .answer(answer),
      .answer_served(answer_served),
      .answer_data(answer_data),
      .serve(serve),
      .sw_start(sw_start),
      .sw_flip(sw_flip),
      .apb_ready(apb_ready),
      .apb_flag(apb_flag),
      .apb_done(apb_done),
      .dsp_seen(dsp_seen),
      .dsp_ready_sync(dsp_ready_sync),
      .active_valid(active_valid),
      .dsp_ready(dsp_ready),
      .dsp_flag(dsp_flag),
      .dsp_done(dsp_done),
      .apb_seen(apb_seen),
      .dsp_seen_sync(dsp_seen_sync),
      .torn(torn),
      .apb_flag_first(apb_flag_first),
      .apb_seen_first(apb_seen_first),
      .dsp_flag_first(dsp_flag_first),
      .dsp_seen_first(dsp_seen_first),
      .request_any(request_any),
      .receive_busy(receive_busy),
      .apb_round(apb_round),
      .dsp_round(dsp_round),
      .apb_seen_sync(apb_seen_sync)
  );

  // PREVIOUS STEP
  // The observer runs on the formal global clock. An edge shows as a clock low on the last
  // step and high on this one, and the design acted on the values of the last step (_g).
  reg init_q = 1'b1;
  reg pclk_g = 1'b0;
  reg clk_dsp_g = 1'b0;
  reg presetn_g = 1'b0;
  reg rst_dsp_n_g = 1'b0;
  reg apb_started_q = 1'b0;
  reg dsp_started_q = 1'b0;
  reg [PORTS-1:0] req_g = 0;
  reg [PORTS-1:0] done_g = 0;
  reg [PORTS-1:0] take_served_g = 0;
  reg [2*PORTS-1:0] take_data_g = 0;
  reg [3*PORTS-1:0] recv_state_g = 0;
  reg [PORTS-1:0] req_sync_g = 0;
  reg [PORTS-1:0] req_held_g = 0;
  reg [PORTS-1:0] answer_g = 0;
  reg [PORTS-1:0] answer_served_g = 0;
  reg [PORTS-1:0] serve_g = 0;
  reg sw_start_g = 1'b0;
  reg apb_ready_g = 1'b0;
  reg apb_done_g = 1'b0;
  reg dsp_seen_g = 1'b0;
  reg dsp_ready_sync_g = 1'b0;
  reg active_valid_g = 1'b0;
  reg dsp_ready_g = 1'b0;
  reg dsp_done_g = 1'b0;
  reg apb_seen_g = 1'b0;

  always @($global_clock) begin
    init_q <= 1'b0;
    pclk_g <= pclk;
    clk_dsp_g <= clk_dsp;
    presetn_g <= presetn;
    rst_dsp_n_g <= rst_dsp_n;
    req_g <= req;
    done_g <= done;
    take_served_g <= take_served;
    take_data_g <= take_data;
    recv_state_g <= recv_state;
    req_sync_g <= req_sync;
    req_held_g <= req_held;
    answer_g <= answer;
    answer_served_g <= answer_served;
    serve_g <= serve;
    sw_start_g <= sw_start;
    apb_ready_g <= apb_ready;
    apb_done_g <= apb_done;
    dsp_seen_g <= dsp_seen;
    dsp_ready_sync_g <= dsp_ready_sync;
    active_valid_g <= active_valid;
    dsp_ready_g <= dsp_ready;
    dsp_done_g <= dsp_done;
    apb_seen_g <= apb_seen;
  end

  wire edge_apb = pclk && !pclk_g && !init_q;
  wire edge_dsp = clk_dsp && !clk_dsp_g && !init_q;
  wire apb_reset = edge_apb && !presetn_g;
  wire dsp_reset = edge_dsp && !rst_dsp_n_g;
  wire apb_live = edge_apb && presetn_g;
  wire dsp_live = edge_dsp && rst_dsp_n_g;
  wire live = apb_started_q && dsp_started_q;

  // ENVIRONMENT
  // Each domain starts in reset and stays there until it has taken a reset edge
  always @($global_clock) begin
    if (apb_reset) apb_started_q <= 1'b1;
    if (dsp_reset) dsp_started_q <= 1'b1;
  end

  always @(*) begin
    if (!apb_started_q) assume (!presetn);
    if (!dsp_started_q) assume (!rst_dsp_n);
  end

  // RESET HISTORY
  // DSP edges since the last APB reset, with the edge of this step counted as the next
  reg [2:0] dsp_edges_q = 3'd7;
  reg dsp_seen_after_q = 1'b0;  // dsp_rst_seen rose after the last DSP reset
  reg apb_seen_after_q = 1'b0;  // apb_rst_seen rose after the last APB reset
  reg stale_q = 1'b0;  // dsp_ready read low and no DONE commit answer raised since
  reg dsp_reset_seen_q = 1'b0;  // a DSP reset after the start
  wire commit_done_raised = dsp_live && answer_g[COMMIT] &&
      (answer_data[2*COMMIT+:2] == RESULT_DONE);

  always @($global_clock) begin
    if (apb_reset) dsp_edges_q <= 3'd0;
    else if (edge_dsp && dsp_edges_q != 3'd7) dsp_edges_q <= dsp_edges_q + 3'd1;

    if (dsp_reset) dsp_seen_after_q <= 1'b0;
    else if (dsp_seen && !dsp_seen_g) dsp_seen_after_q <= 1'b1;

    if (apb_reset) apb_seen_after_q <= 1'b0;
    else if (apb_seen && !apb_seen_g) apb_seen_after_q <= 1'b1;

    if (commit_done_raised) stale_q <= 1'b0;
    else if (edge_apb && !dsp_ready_sync_g) stale_q <= 1'b1;

    if (dsp_reset && dsp_started_q) dsp_reset_seen_q <= 1'b1;
  end

  // FLAG PROPERTIES
  always @(*) begin
    if (live) begin
`ifdef SAFETY
      // Every reset seen: DONE only after a seen raised after the last reset of that side
      a_dsp_reset_seen : assert (!(dsp_live && dsp_done && !dsp_done_g) || dsp_seen_after_q);
      a_apb_reset_seen : assert (!(apb_live && apb_done && !apb_done_g) || apb_seen_after_q);
`endif
    end
  end

`ifdef FRESH
`define FRESH_TAGS
`endif
`ifdef COVER
`define FRESH_TAGS
`endif

`ifdef FRESH_TAGS
  // FRESH SAMPLES
  // Each tag goes with the level beside it: bit 1 says that the level comes from a sample of
  // the flag taken after the last reset of the flag's side, and bit 0 that the flag was
  // raised for FLUSH. Only the tags of high levels matter. A first stage that holds something
  // else than the input of the last step kept its old value, and its old tag.
  reg apb_flag_g = 1'b0;
  reg dsp_flag_g = 1'b0;
  reg apb_round_g = 1'b0;
  reg dsp_round_g = 1'b0;
  reg request_since_q = 1'b0;  // a request raised since the last APB reset
  wire apb_seen_rise;
  wire [1:0] apb_seen_second_tag_q;  // DSP side, second stage of apb_rst_flag
  wire [1:0] apb_answer_tag_q;  // configuration side, second stage of apb_rst_seen
  wire dsp_seen_rise;
  wire [1:0] dsp_seen_second_tag_q;  // configuration side, second stage of dsp_rst_flag
  wire [1:0] dsp_answer_tag_q;  // DSP side, second stage of dsp_rst_seen

  regs_cdc_fresh_tags u_apb_tags (
      .clear(apb_reset),
      .flag_edge(edge_apb),
      .seen_edge(edge_dsp),
      .seen_rst_n_g(rst_dsp_n_g),
      .flag_g(apb_flag_g),
      .round_g(apb_round_g),
      .flag_first(apb_flag_first),
      .seen(apb_seen),
      .seen_g(apb_seen_g),
      .seen_first(apb_seen_first),
      .seen_rise(apb_seen_rise),
      .seen_second_tag_q(apb_seen_second_tag_q),
      .answer_tag_q(apb_answer_tag_q)
  );

  regs_cdc_fresh_tags u_dsp_tags (
      .clear(dsp_reset),
      .flag_edge(edge_dsp),
      .seen_edge(edge_apb),
      .seen_rst_n_g(presetn_g),
      .flag_g(dsp_flag_g),
      .round_g(dsp_round_g),
      .flag_first(dsp_flag_first),
      .seen(dsp_seen),
      .seen_g(dsp_seen_g),
      .seen_first(dsp_seen_first),
      .seen_rise(dsp_seen_rise),
      .seen_second_tag_q(dsp_seen_second_tag_q),
      .answer_tag_q(dsp_answer_tag_q)
  );

  // Flag states leaving FLUSH and RAISED on this edge, with the tag of the seen they read
  wire apb_flush_end = apb_live && apb_flag_g && !apb_flag && !apb_done;
  wire apb_raised_end = apb_live && apb_done && !apb_done_g;
  wire dsp_flush_end = dsp_live && dsp_flag_g && !dsp_flag && !dsp_done;
  wire dsp_raised_end = dsp_live && dsp_done && !dsp_done_g;

  always @($global_clock) begin
    apb_flag_g <= apb_flag;
    dsp_flag_g <= dsp_flag;
    apb_round_g <= apb_round;
    dsp_round_g <= dsp_round;
    if (apb_reset) request_since_q <= 1'b0;
    else if (request_any) request_since_q <= 1'b1;
  end
`endif

`ifdef FRESH
  always @(*) begin
    if (live) begin
      // Own flag answered: DONE only on a fresh seen, read by the flag state on this edge
      a_apb_own_flag : assert (!apb_raised_end || apb_answer_tag_q[1]);
      a_dsp_own_flag : assert (!dsp_raised_end || dsp_answer_tag_q[1]);
      // Quiet at the APB seen: a fresh seen finds every forgotten request gone
      a_apb_seen_quiet :
      assert (!(apb_seen_rise && apb_seen_second_tag_q[1] && !request_since_q) ||
          !receive_busy);
    end
  end
`endif

  always @(*) begin
    if (live) begin
`ifdef ANSWERS
      // Active bank: after dsp_ready is read low, only a DONE raised since makes a bank active
      a_active_bank : assert (!(apb_live && active_valid && !active_valid_g) || !stale_q);
`endif
    end
  end

`ifdef PROGRESS
  // Global steps since the last reset of either side, saturating
  reg [8:0] quiet_q = 9'd0;

  always @($global_clock) begin
    if (apb_reset || dsp_reset) quiet_q <= 9'd0;
    else if (quiet_q != 9'h1ff) quiet_q <= quiet_q + 9'd1;
  end
`endif

  // PORTS
  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      wire [2:0] state_g = recv_state_g[3*port+:3];
      wire rise = edge_apb && req[port] && !req_g[port];
      wire take = apb_live && done_g[port];
      wire serve_now = dsp_live && serve_g[port];
      wire enter_pending = dsp_live && (state_g == RECV_IDLE) && dsp_ready_g &&
          req_sync_g[port] && req_held_g[port];
      wire raise = dsp_live && answer_g[port];
      wire refuse = raise && (state_g == RECV_WAIT);

      // Id of each request, counted by its rises
      reg [ID_W-1:0] id_q = 0;
      wire [ID_W-1:0] id = id_q + rise;
      reg open_q = 1'b0;  // raised and neither answered nor reset
      reg reset_since_q = 1'b0;  // sender reset since the last rise
      reg [IDS-1:0] served_mark_q = 0;  // served, never cleared by a reset
      reg [IDS-1:0] served_fresh_q = 0;  // served since the last DSP reset
      reg [IDS-1:0] taken_mark_q = 0;

      // Ids carried with the request through the DSP synchronizer
      reg [ID_W-1:0] id_first_q = 0;
      reg [ID_W-1:0] id_second_q = 0;
      reg [ID_W-1:0] id_held_q = 0;
      reg [ID_W-1:0] pending_id_q = 0;
      reg [ID_W-1:0] commit_id_q = 0;
      // The receiver acts on the request in its second stage when that stage is high, and
      // otherwise on the one it became pending for, whose sender was reset
      wire [ID_W-1:0] acted_id = req_sync_g[port] ? id_second_q : pending_id_q;
      wire [ID_W-1:0] serve_id = (port == COMMIT) ? commit_id_q : acted_id;

      // Tag of the last acknowledge raised, carried back through the APB synchronizer
      wire [ID_W-1:0] raise_id = id_second_q;
      wire raise_served = (port == COMMIT) ? (answer_data[2*port+:2] == RESULT_DONE) :
          answer_served_g[port];
      localparam TAG_W = ID_W + 3;
      reg [TAG_W-1:0] tag_q = 0;
      wire [TAG_W-1:0] tag = raise ? {raise_id, raise_served, answer_data[2*port+:2]} : tag_q;
      reg [TAG_W-1:0] tag_first_q = 0;
      reg [TAG_W-1:0] tag_second_q = 0;
      reg [TAG_W-1:0] tag_held_q = 0;
      wire [ID_W-1:0] take_id = tag_second_q[TAG_W-1:3];
      wire take_tag_served = tag_second_q[2];
      wire [1:0] take_tag_data = tag_second_q[1:0];

      always @($global_clock) begin
        id_q  <= id;
        tag_q <= tag;

        if (rise) open_q <= 1'b1;
        else if (take || apb_reset) open_q <= 1'b0;

        if (rise) reset_since_q <= 1'b0;
        else if (apb_reset) reset_since_q <= 1'b1;

        if (edge_dsp) begin
          id_first_q  <= id_q;
          id_second_q <= id_first_q;
          id_held_q   <= id_second_q;
        end
        if (enter_pending) pending_id_q <= id_second_q;
        if (dsp_live && sw_start_g) commit_id_q <= acted_id;

        if (edge_apb) begin
          tag_first_q  <= tag_q;
          tag_second_q <= tag_first_q;
          tag_held_q   <= tag_second_q;
        end

        if (dsp_reset) served_fresh_q <= 0;
        if (serve_now) begin
          served_mark_q[serve_id]  <= 1'b1;
          served_fresh_q[serve_id] <= 1'b1;
        end
        if (take) taken_mark_q[id_q] <= 1'b1;
        if (rise) begin
          served_mark_q[id]  <= 1'b0;
          served_fresh_q[id] <= 1'b0;
          taken_mark_q[id]   <= 1'b0;
        end
      end

`ifdef STALE_ACK
      // STALE_ACK names the port, or every port when it is PORTS
      always @(*) begin
        if (live && (port == `STALE_ACK || `STALE_ACK == PORTS)) begin
          // No stale acknowledge: both samples taken were raised for the request held
          assert (!take || (take_id == id_q && tag_held_q[TAG_W-1:3] == id_q));
        end
      end
`endif

`ifdef ANSWERS
      always @(*) begin
        if (live) begin
          // Served and not-served answers, and the data taken with them
          assert (!take || take_served_g[port] == take_tag_served);
          assert (!(take && take_served_g[port]) || served_mark_q[id_q]);
          assert (!(take && !take_served_g[port]) || !served_fresh_q[id_q]);
          assert (!(take && take_served_g[port]) || take_data_g[2*port+:2] == take_tag_data);

          // No duplicate served
          assert (!serve_now || !served_mark_q[serve_id]);
        end
      end
`endif

`ifdef SAFETY
      always @(*) begin
        if (live) begin
          // No duplicate taken
          assert (!take || !taken_mark_q[id_q]);

          // No loss: a request ends before the next of its port is raised
          assert (!rise || !open_q);

          // None served in reset
          assert (!serve_now || dsp_ready_g);
          assert (!refuse || dsp_done_g);
        end
      end
`endif

`ifdef FORGOTTEN
      // A request whose sender was reset is served only from the synchronizer. Such a
      // request may still be served after the next one is raised, when a late apb_rst_seen
      // ends the APB flag handshake early.
      always @(*) begin
        if (live) begin
          assert (!(serve_now && reset_since_q) || dsp_edges_q < SYNC_STAGES + 2);
        end
      end
`endif


`ifdef PROGRESS
      // Command progress: answered within the bound unless a reset comes
      reg [7:0] wait_q = 8'd0;
      // Raised after both sides had recovered from the last reset, and no reset since. A
      // request raised before the configuration side knows of a DSP reset waits for the
      // recovery, whose bound is the longer one of the ready check below.
      reg quiet_since_q = 1'b0;

      always @($global_clock) begin
        if (rise) wait_q <= 8'd0;
        else if (wait_q != 8'hff) wait_q <= wait_q + 8'd1;
        if (rise) quiet_since_q <= (quiet_q > READY_BOUND);
        else if (apb_reset || dsp_reset) quiet_since_q <= 1'b0;
      end

      if (port < 2) begin : g_progress
        always @(*) begin
          if (live) begin
            assert (!(req[port] && !rise && quiet_since_q && wait_q > CMD_BOUND));
          end
        end
      end
`endif

`ifdef COVER
      always @(*) begin
        if (live) begin
          cover (refuse);
          if (port < 2) cover (serve_now && dsp_reset_seen_q);
        end
      end
`endif

`ifdef COVER_LONG
      always @(*) begin
        if (live) begin
          cover (take && !take_served_g[port]);
          if (port >= 2) cover (serve_now && dsp_reset_seen_q);
        end
      end
`endif
    end
  endgenerate

`ifdef PROGRESS
  // FAIRNESS AND RECOVERY
  reg [1:0] apb_idle_q = 2'd0;
  reg [1:0] dsp_idle_q = 2'd0;

  always @($global_clock) begin
    apb_idle_q <= edge_apb ? 2'd0 : apb_idle_q + 2'd1;
    dsp_idle_q <= edge_dsp ? 2'd0 : dsp_idle_q + 2'd1;
  end

  always @(*) begin
    assume (apb_idle_q < R);
    assume (dsp_idle_q < R);
    if (live) begin
      a_ready_progress :
      assert (quiet_q <= READY_BOUND || apb_reset || dsp_reset || (apb_ready && dsp_ready));
    end
  end
`endif

`ifdef COVER
  // COVER POINTS
  reg done_before_q = 1'b0;  // the DSP flag state reached DONE before the last DSP reset
  reg done_then_q = 1'b0;

  reg ready_before_q = 1'b0;  // the configuration side was ready, no reset since
  reg apb_seen_sync_g = 1'b0;

  always @($global_clock) begin
    if (apb_reset || dsp_reset) ready_before_q <= 1'b0;
    else if (apb_ready) ready_before_q <= 1'b1;
    apb_seen_sync_g <= apb_seen_sync;
    if (dsp_reset) done_before_q <= done_then_q;
    if (dsp_reset) done_then_q <= 1'b0;
    else if (dsp_done) done_then_q <= 1'b1;
  end

  always @(*) begin
    if (live) begin
      c_dsp_wait_seen_high : cover (rst_dsp_n && !dsp_flag && !dsp_done && dsp_seen);
      c_apb_wait_seen_high : cover (presetn && !apb_flag && !apb_done && apb_seen);
      c_torn : cover (torn);
      c_done_twice : cover (dsp_live && dsp_done && !dsp_done_g && done_before_q);
      c_apb_ready_first : cover (apb_ready && !dsp_ready);
      c_apb_flush_stale : cover (apb_flush_end && !apb_answer_tag_q[1]);
      c_dsp_flush_stale : cover (dsp_flush_end && !dsp_answer_tag_q[1]);
      c_apb_done_on_flush : cover (apb_raised_end && apb_answer_tag_q[0]);
      c_dsp_done_on_flush : cover (dsp_raised_end && dsp_answer_tag_q[0]);
      c_apb_seen_again : cover (ready_before_q && apb_live && apb_seen_sync && !apb_seen_sync_g);
      c_dsp_seen_again : cover (ready_before_q && dsp_seen_rise);
    end
  end
`endif

`ifdef COVER_LONG
  // COVER POINTS OF LONG SEQUENCES
  wire commit_take = apb_live && done_g[COMMIT];
  reg [2:0] apb_edges_q = 3'd7;  // pclk edges since the last DSP reset

  always @($global_clock) begin
    if (dsp_reset) apb_edges_q <= 3'd0;
    else if (edge_apb && apb_edges_q != 3'd7) apb_edges_q <= apb_edges_q + 3'd1;
  end

  // Both clocks toggle on every step, so that these points fit a depth that the solver
  // reaches. A trace found here is also one of free clocks, and none of these points
  // depends on the clock ratio.
  always @(*) begin
    if (!init_q) begin
      assume (pclk != pclk_g);
      assume (clk_dsp != clk_dsp_g);
    end
  end

  always @(*) begin
    if (live) begin
      c_commit_after_dsp_reset :
      cover (commit_take && dsp_reset_seen_q && apb_edges_q <= SYNC_STAGES + 1);
    end
  end
`endif
endmodule

// Tags of one flag on the seen side's synchronizer and seen, and of that seen on its way back
// through the flag side's synchronizer. A reset of the flag's side clears every tag.
module regs_cdc_fresh_tags (
    input wire clear,  // reset edge of the flag's side
    input wire flag_edge,
    input wire seen_edge,
    input wire seen_rst_n_g,  // reset of the seen's side on the last step
    input wire flag_g,
    input wire round_g,
    input wire flag_first,  // first stage of the flag on the seen's side
    input wire seen,
    input wire seen_g,
    input wire seen_first,  // first stage of the seen on the flag's side
    output wire seen_rise,
    output reg [1:0] seen_second_tag_q = 2'b00,
    output reg [1:0] answer_tag_q = 2'b00
);
  reg [1:0] seen_first_tag_q = 2'b00;
  reg [1:0] seen_tag_q = 2'b00;
  reg [1:0] answer_first_tag_q = 2'b00;

  wire [1:0] sample_tag = {seen_rst_n_g, seen_rst_n_g && flag_g && !round_g};
  wire [1:0] seen_first_tag = clear ? 2'b00 : !seen_edge ? seen_first_tag_q :
      (flag_first == flag_g) ? sample_tag : seen_first_tag_q;
  wire [1:0] seen_second_tag = clear ? 2'b00 : !seen_edge ? seen_second_tag_q :
      seen_rst_n_g ? seen_first_tag_q : 2'b00;
  assign seen_rise = seen_edge && seen_rst_n_g && seen && !seen_g;
  wire [1:0] seen_tag = clear ? 2'b00 : seen_rise ? seen_second_tag_q : seen_tag_q;
  wire [1:0] answer_first_tag = clear ? 2'b00 : !flag_edge ? answer_first_tag_q :
      (seen_first == seen_g) ? seen_tag_q : answer_first_tag_q;
  wire [1:0] answer_tag = clear ? 2'b00 : flag_edge ? answer_first_tag_q : answer_tag_q;

  always @($global_clock) begin
    seen_first_tag_q <= seen_first_tag;
    seen_second_tag_q <= seen_second_tag;
    seen_tag_q <= seen_tag;
    answer_first_tag_q <= answer_first_tag;
    answer_tag_q <= answer_tag;
  end
endmodule
