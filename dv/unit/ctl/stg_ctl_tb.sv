`timescale 1ps / 1ps
module stg_ctl_tb;
  import stg_pkg::*;
  import stg_ctl_tb_pkg::*;

  parameter bit SHORT_REACH = 1'b0;

  localparam variant_e VARIANT = SHORT_REACH ? VARIANT_SR : VARIANT_LR;
  localparam int unsigned LANES = 32;
  localparam int unsigned REQUEST_SKEW = 300;  // test requests after a DSP edge
  localparam int unsigned DRIVE_SKEW = 600;  // bench drive after a DSP edge

  // CLOCKS
  logic clk_dsp;
  logic pclk;
  logic pclk_run;
  bit   clocks_held;  // the test drives both clocks

  // Periods rounded down to even picoseconds. The pclk phase delays its first edge, so that
  // equal periods need not give coincident edges. A stopped pclk stays low and restarts with
  // a rising edge.
  initial begin
    int unsigned period;
    int unsigned phase;
    if ($value$plusargs("DSP_PERIOD_PS=%d", period)) dsp_period = realtime'(period / 2 * 2);
    if ($value$plusargs("PCLK_PERIOD_PS=%d", period)) apb_period = realtime'(period / 2 * 2);
    if (!$value$plusargs("PCLK_PHASE_PS=%d", phase)) phase = 0;
    clk_dsp = 1'b0;
    pclk = 1'b0;
    fork
      forever begin
        #(dsp_period / 2);
        if (!clocks_held) clk_dsp = ~clk_dsp;
      end
      begin
        #(phase);
        forever begin
          #(apb_period / 2);
          if (!clocks_held && (pclk_run || pclk)) pclk = ~pclk;
        end
      end
    join_none
  end

  // INTERFACES AND UNITS
  logic rst_dsp_n;
  logic irq;
  logic flip;
  logic [CMDS-1:0] cmd_pulse;
  status_t status_in;
  logic [DSP_EVENTS-1:0] event_pulse;
  logic hist_rd_req;
  logic [8:0] hist_rd_addr;
  logic hist_rd_valid;
  logic [15:0] hist_rd_data;

  stg_apb_if apb (.pclk(pclk));
  stg_cdc_if cdc ();
  stg_set_if sets ();
  stg_seq_if seq ();
  stg_upd_if upd ();

  stg_apb_regs #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_regs (
      .pclk   (pclk),
      .presetn(apb.presetn),
      .paddr  (apb.paddr),
      .psel   (apb.psel),
      .penable(apb.penable),
      .pwrite (apb.pwrite),
      .pwdata (apb.pwdata),
      .pstrb  (apb.pstrb),
      .pprot  (apb.pprot),
      .prdata (apb.prdata),
      .pready (apb.pready),
      .pslverr(apb.pslverr),
      .irq    (irq),
      .cdc    (cdc)
  );

  stg_commit_ctrl #(
      .VARIANT(VARIANT)
  ) u_ctrl (
      .clk_dsp      (clk_dsp),
      .rst_dsp_n    (rst_dsp_n),
      .cdc          (cdc),
      .sets         (sets),
      .seq          (seq),
      .upd          (upd),
      .flip         (flip),
      .cmd_pulse    (cmd_pulse),
      .status       (status_in),
      .event_pulse  (event_pulse),
      .hist_rd_req  (hist_rd_req),
      .hist_rd_addr (hist_rd_addr),
      .hist_rd_valid(hist_rd_valid),
      .hist_rd_data (hist_rd_data)
  );

  stg_ctl_cdc_chk u_cdc_chk (
      .pclk       (pclk),
      .presetn    (apb.presetn),
      .clk_dsp    (clk_dsp),
      .rst_dsp_n  (rst_dsp_n),
      .event_pulse(event_pulse),
      .cdc        (cdc)
  );

  // Every request synchronizer stage and acknowledge of the DSP side
  logic [CMDS-1:0] cmd_stages;
  logic [DSP_EVENTS-1:0] clear_stages;
  logic receive_busy;

  for (genvar index = 0; index < CMDS; index++) begin : g_cmd_stages
    assign cmd_stages[index] = |u_ctrl.u_cmd.g_cmd[index].u_cmd.u_req_sync.stage_q;
  end

  for (genvar index = 0; index < DSP_EVENTS; index++) begin : g_clear_stages
    assign clear_stages[index] = |u_ctrl.u_cmd.g_event[index].u_event.u_clear.u_req_sync.stage_q;
  end

  assign receive_busy = (cmd_stages != '0) || (clear_stages != '0) ||
      (|u_ctrl.u_commit.u_req_sync.stage_q) || (|u_ctrl.u_cmd.u_hist.u_req_sync.stage_q) ||
      cdc.commit_ack || cdc.hist_ack || (cdc.cmd_ack != '0) || (cdc.clear_ack != '0);

  stg_ctl_fresh_chk u_fresh_chk (
      .pclk          (pclk),
      .presetn       (apb.presetn),
      .clk_dsp       (clk_dsp),
      .rst_dsp_n     (rst_dsp_n),
      .apb_done      (u_regs.apb_done),
      .apb_flag_first(u_ctrl.u_apb_rst_flag_sync.stage_q[0]),
      .apb_seen_first(u_regs.u_apb_rst_seen_sync.stage_q[0]),
      .dsp_flag_first(u_regs.u_dsp_rst_flag_sync.stage_q[0]),
      .dsp_seen_first(u_ctrl.u_dsp_rst_seen_sync.stage_q[0]),
      .receive_busy  (receive_busy),
      .cdc           (cdc)
  );

  stg_ctl_model model;
  string test_name;
  bit trace;
  int unsigned seed;

  // BENCH STATE
  longint dsp_edges;  // DSP edges since time 0
  realtime dsp_edge_time;
  longint pclk_edges;
  logic [31:0] status_count;
  logic [DSP_EVENTS-1:0] event_request;
  int upd_rate;  // percent of cycles with an update
  int upd_stale;  // percent of updates with the other tag
  int upd_focus;  // tap most updates go to, -1 for any select
  logic [15:0] epoch_count;  // own epoch counter, from the DSP reset
  logic prev_tag;

  // Histogram RAM model
  int hist_latency;
  longint hist_due[$];
  logic [8:0] hist_due_addr[$];

  // Observations
  int cmd_pulses[CMDS];
  longint cmd_pulse_edges[CMDS][$];
  longint flip_edges[$];
  longint level_fall_edges[DSP_EVENTS][$];
  longint clear_ack_rise_edges[DSP_EVENTS][$];
  longint clear_req_rise_edges[DSP_EVENTS][$];
  longint event_edges[DSP_EVENTS][$];
  longint irq_rise_pclk[$];
  longint write_edges[$];  // pclk edge of every write access phase
  longint access_edges[$];  // pclk edge of every access phase
  realtime access_times[$];
  realtime commit_ack_rise;
  realtime apb_seen_rise;
  longint seq_done_edges[$];
  logic [8:0] hist_request_addr;
  int hist_requests;
  int committed_tap_updates;
  bit presetn_seen_low;  // the last access overlapped an APB reset
  stg_ctl_commit last_commit;
  int cmd_accepted[CMDS];
  longint cmd_accept_pclk[CMDS];
  bit hist_busy_possible;
  longint hist_accept_pclk;

  // DSP SAMPLING
  logic smp_rst;
  logic smp_upd_valid;
  logic smp_upd_tag;
  logic [UPD_SEL_W-1:0] smp_upd_sel;
  coef_t smp_upd_value;
  logic smp_seq_req;
  logic [HS_PORTS-1:0] smp_port_req;
  logic [HS_PORTS-1:0] smp_port_ack;
  logic [DSP_EVENTS-1:0] smp_event;
  logic [DSP_EVENTS-1:0] prev_level;
  logic [DSP_EVENTS-1:0] prev_clear_ack;
  logic [DSP_EVENTS-1:0] prev_clear_req;
  bit prev_commit_ack;
  bit prev_apb_seen;

  // Inputs are sampled at the edge; outputs are read half a cycle later
  always @(posedge clk_dsp) begin
    dsp_edges++;
    dsp_edge_time = $realtime;
    smp_rst = rst_dsp_n;
    smp_upd_valid = upd.valid;
    smp_upd_tag = upd.tag;
    smp_upd_sel = upd.sel;
    smp_upd_value = upd.value;
    smp_seq_req = seq.seq_req;
    smp_port_req = {cdc.hist_req, cdc.cmd_req};
    smp_port_ack = {cdc.hist_ack, cdc.cmd_ack};
    smp_event = event_pulse;
    status_count++;
    if (rst_dsp_n !== 1'b1) epoch_count = '0;
    else epoch_count++;
  end

  always @(negedge clk_dsp) begin
    if (model != null && dsp_edges > 0) begin
      model.dsp_cycle(smp_rst, smp_upd_valid, smp_upd_tag, smp_upd_sel, smp_upd_value,
                      cdc.commit_req, smp_seq_req, sets.set0, sets.set1, sets.work_tag, flip,
                      seq.flip);
      if (smp_rst && model.epoch !== epoch_count)
        bench_error(
            $sformatf(
            "model epoch 0x%04h differs from the bench count 0x%04h", model.epoch, epoch_count));
      if (flip === 1'b1) flip_edges.push_back(dsp_edges);
      if (trace) begin
        $write("[%0t] dsp %0d rst %b tag %b flip %b upd %b/%b/%0d/%0d", $realtime, dsp_edges,
               smp_rst, sets.work_tag, flip, smp_upd_valid, smp_upd_tag, smp_upd_sel,
               smp_upd_value);
        $write(" req %b ack %b epoch %0h seq %b done %b pending %b grant %b", cdc.commit_req,
               cdc.commit_ack, epoch_count, smp_seq_req, seq.seq_done, seq.sw_pending,
               seq.sw_grant);
        $display(" flags %b%b%b%b event %b/%b/%b/%b", cdc.apb_rst_flag, cdc.apb_rst_seen,
                 cdc.dsp_rst_flag, cdc.dsp_rst_seen, smp_event, cdc.event_level, cdc.clear_req,
                 cdc.clear_ack);
      end

      // Commands, one cycle each
      for (int command = 0; command < CMDS; command++) begin
        if (cmd_pulse[command] === 1'b1) begin
          cmd_pulses[command]++;
          cmd_pulse_edges[command].push_back(dsp_edges);
        end
      end

      // Event levels and clears
      for (int index = 0; index < DSP_EVENTS; index++) begin
        if (smp_event[index] && smp_rst) begin
          event_edges[index].push_back(dsp_edges);
          model.pulse_since_apb[index] = 1'b1;
          model.pulse_since_dsp[index] = 1'b1;
        end
        if (prev_level[index] === 1'b1 && cdc.event_level[index] === 1'b0)
          level_fall_edges[index].push_back(dsp_edges);
        if (prev_clear_ack[index] === 1'b0 && cdc.clear_ack[index] === 1'b1)
          clear_ack_rise_edges[index].push_back(dsp_edges);
        if (prev_clear_req[index] === 1'b0 && cdc.clear_req[index] === 1'b1)
          clear_req_rise_edges[index].push_back(dsp_edges);
      end
      prev_level = cdc.event_level;
      prev_clear_ack = cdc.clear_ack;
      prev_clear_req = cdc.clear_req;

      // Crossing events
      if (cdc.commit_ack === 1'b1 && !prev_commit_ack) commit_ack_rise = $realtime;
      if (cdc.apb_rst_seen === 1'b1 && !prev_apb_seen) apb_seen_rise = $realtime;
      prev_commit_ack = (cdc.commit_ack === 1'b1);
      prev_apb_seen   = (cdc.apb_rst_seen === 1'b1);
      if (seq.seq_done === 1'b1) seq_done_edges.push_back(dsp_edges);
      if (smp_upd_valid && smp_rst && model.inflight != null &&
          model.inflight.mask[GRP_COEF] && upd_focus >= 0 && smp_upd_sel == UPD_SEL_W'(upd_focus))
        committed_tap_updates++;

      // Histogram RAM reads
      if (hist_rd_req === 1'b1) begin
        hist_request_addr = hist_rd_addr;
        hist_requests++;
        hist_due.push_back(dsp_edges + longint'(hist_latency));
        hist_due_addr.push_back(hist_rd_addr);
      end

      // Command and histogram answers
      model.port_dsp(smp_rst, cdc.dsp_ready, {cdc.hist_req, cdc.cmd_req}, {cdc.hist_ack, cdc.cmd_ack
                     }, {cdc.hist_served, cdc.cmd_served}, cdc.status, cdc.hist_data, cmd_pulse,
                     hist_rd_req, status_count);

      // Sequencer bookkeeping of the model
      if (seq.sw_grant !== 1'b1) model.seq_grant_since = -1;
      else if (model.seq_grant_since < 0) model.seq_grant_since = model.cycle;
      model.seq_busy = (seq.seq_req === 1'b1);
    end
  end

  // DSP DRIVE
  always @(posedge clk_dsp) begin
    #(DRIVE_SKEW);
    status_in = status_pattern(status_count);
    event_pulse = event_request;
    event_request = '0;

    // Adaptation updates
    if (upd_rate > 0 && int'($urandom_range(99)) < upd_rate) begin
      upd.valid = 1'b1;
      upd.tag   = (int'($urandom_range(99)) < upd_stale) ? ~sets.work_tag : sets.work_tag;
      if (upd_focus >= 0 && $urandom_range(1) == 0) upd.sel = UPD_SEL_W'(upd_focus);
      else upd.sel = UPD_SEL_W'($urandom_range(UPD_LEVEL0 + 3));
      if (upd.sel >= ntaps(VARIANT) && upd.sel < NT_MAX) upd.sel = UPD_FB;

      // The feedback tap and the levels take 8-bit values only
      if (upd.sel < NT_MAX) upd.value = coef_t'($urandom);
      else upd.value = coef_t'(signed'(8'($urandom)));
    end else begin
      upd.valid = 1'b0;
      upd.tag   = $urandom_range(1);
      upd.sel   = '0;
      upd.value = '0;
    end

    // Histogram answers. The histogram unit is reset with the DSP side, so a DSP reset drops
    // the reads in flight.
    hist_rd_valid = 1'b0;
    hist_rd_data  = 16'hdead;
    if (!smp_rst) begin
      hist_due.delete();
      hist_due_addr.delete();
    end
    while (hist_due.size() > 0 && hist_due[0] <= dsp_edges) begin
      if (hist_due[0] == dsp_edges) begin
        hist_rd_valid = 1'b1;
        hist_rd_data  = hist_pattern(hist_due_addr[0], model.hist_salt);
      end
      void'(hist_due.pop_front());
      void'(hist_due_addr.pop_front());
    end
  end

  // PCLK SAMPLING
  always @(posedge pclk) begin
    pclk_edges++;
    if (model != null) model.pclk_edge(apb.presetn === 1'b1);
    if (model != null && cdc.commit_ack === 1'b1) model.commit_ack_pclk = model.pclk_edges;
    if (apb.presetn !== 1'b1 && apb.psel === 1'b1) presetn_seen_low = 1;
    if (apb.psel === 1'b1 && apb.penable === 1'b1) begin
      access_edges.push_back(pclk_edges);
      access_times.push_back($realtime);
      if (apb.pwrite === 1'b1 && apb.presetn === 1'b1) write_edges.push_back(pclk_edges);
    end
  end

  // Requests and answers of the configuration side, after the edge
  always @(negedge pclk) begin
    if (model != null) model.port_pclk({cdc.hist_req, cdc.cmd_req});
  end

  // Falls of the ready bit after its rise with no reset of either side in between
  int ready_refalls;
  bit ready_risen;

  always @(posedge pclk) begin
    if (apb.presetn !== 1'b1 || rst_dsp_n !== 1'b1) ready_risen <= 1'b0;
    else if (u_regs.ready === 1'b1) ready_risen <= 1'b1;
    else if (ready_risen) begin
      ready_refalls <= ready_refalls + 1;
      ready_risen   <= 1'b0;
    end
  end

  logic prev_irq;
  always @(negedge pclk) begin
    if (prev_irq === 1'b0 && irq === 1'b1) irq_rise_pclk.push_back(pclk_edges);
    prev_irq = irq;
  end

  // APB outputs, read half a cycle after the edge
  always @(negedge pclk) begin
    if (apb.presetn === 1'b0) begin
      if (apb.prdata !== '0 || apb.pslverr !== 1'b0 || apb.pready !== 1'b1)
        bench_error("APB outputs not idle while presetn is low");
    end else begin
      if (apb.pready !== 1'b1) bench_error("pready low");
      if (!(apb.psel === 1'b1 && apb.pwrite === 1'b0) && apb.prdata !== '0)
        bench_error("prdata not 0 outside a read access");
      if (!(apb.psel === 1'b1 && apb.penable === 1'b1) && apb.pslverr !== 1'b0)
        bench_error("pslverr high outside an access phase");
    end
  end

  `include "stg_ctl_tasks.svh"
  `include "stg_ctl_tests.svh"

  // TEST SELECTION
  initial begin
    realtime limit;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reg_access";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    model = new(VARIANT, LANES);
    model.hist_salt = 16'($urandom);
    pclk_run = 1'b1;
    clocks_held = 1'b0;
    rst_dsp_n = 1'b0;
    apb.presetn = 1'b0;
    event_request = '0;
    event_pulse = '0;
    upd_rate = 0;
    upd_stale = 0;
    upd_focus = -1;
    hist_latency = 1;
    status_count = '0;
    epoch_count = '0;
    seq.sw_grant = 1'b1;
    seq.sw_abort = 1'b0;
    seq.seq_req = 1'b0;
    seq.seq_mask = '0;
    seq.seq_gear = '0;
    seq.seq_mlse_en = 1'b0;
    upd.valid = 1'b0;
    upd.tag = 1'b0;
    upd.sel = '0;
    upd.value = '0;
    hist_rd_valid = 1'b0;
    hist_rd_data = '0;
    status_in = status_pattern('0);
    if (!$value$plusargs("LIMIT_US=%f", limit)) limit = 3000.0;

    fork
      begin
        power_on_reset();
        run_test(test_name);
        dsp_wait(50);
      end
      begin
        #(limit * 1.0e6);
        bench_error($sformatf("test did not finish within %0.0f us", limit));
      end
    join_any

    if (failures.size() == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      foreach (failures[index]) begin
        if (index < 20) $display("%s", failures[index]);
      end
      $display("TEST %s FAILED: %s", test_name, failures[0]);
      $fatal(1, "%0d failed checks", failures.size());
    end
  end

endmodule
