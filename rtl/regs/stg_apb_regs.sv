// APB4 register slave and configuration side of the clock-domain crossing.
module stg_apb_regs
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR
) (
    input  logic                       pclk,
    input  logic                       presetn,
    // verilator lint_off UNUSEDSIGNAL
    // Address bits 1:0 are ignored, the access is always a whole word.
    input  logic          [ADDR_W-1:0] paddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       psel,
    input  logic                       penable,
    input  logic                       pwrite,
    input  logic          [      31:0] pwdata,
    input  logic          [       3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // The protection type is accepted and ignored.
    input  logic          [       2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic          [      31:0] prdata,
    output logic                       pready,
    output logic                       pslverr,
    output logic                       irq,
           stg_cdc_if.apb              cdc
);
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned WINDOW_LSB = 7;  // 32-word windows
  localparam int unsigned WORD_W = WINDOW_LSB - WORD_LSB;
  localparam int unsigned BANKS = 2;
  localparam int unsigned HIST_ADDR_W = 9;
  localparam int unsigned HIST_DATA_W = 16;
  localparam int unsigned STATUS_W = $bits(status_t);

  // Field positions
  localparam int unsigned COMMIT_BANK_BIT = 8;
  localparam int unsigned CMD_SNAPSHOT_DONE_BIT = 8;
  localparam int unsigned CMD_NOT_SERVED_LSB = 16;
  localparam int unsigned HIST_NOT_SERVED_BIT = 30;
  localparam int unsigned HIST_COMPLETE_BIT = 31;

  localparam group_mask_t BANK_GROUPS = group_mask_t'(
      (1 << GRP_COEF) | (1 << GRP_SHAPE) | (1 << GRP_MLSE) | (1 << GRP_GEAR));
  localparam group_mask_t DROPPED_GROUPS =
      (VARIANT == VARIANT_SR) ? group_mask_t'(1 << GRP_MLSE) : group_mask_t'(0);
  localparam bank_t BANK_RESET = bank_default(VARIANT);

  // IN-RESET FLAGS
  flag_state_e apb_flag_q;
  logic        apb_rst_flag;
  logic        apb_done;
  logic        dsp_rst_seen_q;
  logic        apb_rst_seen_sync;
  logic        dsp_rst_flag_sync;
  logic        dsp_ready_sync;
  logic        ready;

  // Samples taken before a reset can set three levels of the seen, and the fourth one,
  // which ends RAISED, is fresh only with two synchronizer stages.
  if (SYNC_STAGES != FLAG_SYNC_STAGES) begin : g_sync_stages
    $fatal(1, "stg_apb_regs: the flag handshake needs SYNC_STAGES = %0d", FLAG_SYNC_STAGES);
  end

  // Reset to 1 so that the flag waits for a real low sample of the seen
  stg_sync_2ff #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_apb_rst_seen_sync (
      .clk(pclk),
      .rst_n(presetn),
      .d(cdc.apb_rst_seen),
      .q(apb_rst_seen_sync)
  );

  stg_sync_2ff #(
      .WIDTH(1)
  ) u_dsp_rst_flag_sync (
      .clk(pclk),
      .rst_n(presetn),
      .d(cdc.dsp_rst_flag),
      .q(dsp_rst_flag_sync)
  );

  stg_sync_2ff #(
      .WIDTH(1)
  ) u_dsp_ready_sync (
      .clk(pclk),
      .rst_n(presetn),
      .d(cdc.dsp_ready),
      .q(dsp_ready_sync)
  );

  // The first raise absorbs a seen raised for the flag of an earlier reset
  always_ff @(posedge pclk) begin
    if (!presetn) begin
      apb_flag_q <= FLAG_WAIT;
    end else begin
      unique case (apb_flag_q)
        FLAG_WAIT: begin
          if (!apb_rst_seen_sync) apb_flag_q <= FLAG_FLUSH;
        end
        FLAG_FLUSH: begin
          if (apb_rst_seen_sync) apb_flag_q <= FLAG_REWAIT;
        end
        FLAG_REWAIT: begin
          if (!apb_rst_seen_sync) apb_flag_q <= FLAG_RAISED;
        end
        FLAG_RAISED: begin
          if (apb_rst_seen_sync) apb_flag_q <= FLAG_DONE;
        end
        FLAG_DONE: begin
        end
        default: begin
          apb_flag_q <= FLAG_WAIT;
        end
      endcase
    end
  end

  assign apb_rst_flag = apb_flag_q[FLAG_BIT];
  assign apb_done = apb_flag_q[FLAG_READY_BIT];

  always_ff @(posedge pclk) begin
    if (!presetn) begin
      dsp_rst_seen_q <= 1'b0;
    end else begin
      dsp_rst_seen_q <= dsp_rst_flag_sync;
    end
  end

  assign ready = apb_done && dsp_ready_sync && !dsp_rst_flag_sync && !dsp_rst_seen_q &&
      !apb_rst_seen_sync;

  assign cdc.apb_rst_flag = apb_rst_flag;
  assign cdc.dsp_rst_seen = dsp_rst_seen_q;

  // ACCESS
  logic              access;
  logic              write_ok;
  logic [      31:0] byte_mask;
  logic [      31:0] write_bits;  // strobed-off bytes count as zero
  logic [WORD_W-1:0] word;

  assign access = presetn && psel && penable;
  assign byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign write_bits = pwdata & byte_mask;
  assign word = paddr[WINDOW_LSB-1:WORD_LSB];

  // BANKS AND SHADOW
  bank_t     [BANKS-1:0]       bank;
  logic      [BANKS-1:0][31:0] bank_read;
  logic      [BANKS-1:0]       bank_write;
  logic      [BANKS-1:0]       bank_lock_q;
  logic      [BANKS-1:0]       bank_blocked;
  ctrl_grp_t                   shadow;
  logic      [     31:0]       shadow_read;
  logic                        shadow_write;
  logic                        shadow_lock_q;
  logic                        active_valid_q;
  logic                        active_bank_q;

  for (genvar index = 0; index < BANKS; index++) begin : g_bank
    stg_apb_bank #(
        .VARIANT(VARIANT)
    ) u_bank (
        .clk(pclk),
        .rst_n(presetn),
        .word(word),
        .wr_en(bank_write[index]),
        .wr_data(pwdata),
        .wr_mask(byte_mask),
        .rd_data(bank_read[index]),
        .bank(bank[index])
    );

    assign bank_blocked[index] = bank_lock_q[index] ||
        (active_valid_q && (active_bank_q == 1'(index)));
  end

  stg_apb_shadow #(
      .VARIANT(VARIANT)
  ) u_shadow (
      .clk(pclk),
      .rst_n(presetn),
      .word(word),
      .wr_en(shadow_write),
      .wr_data(pwdata),
      .wr_mask(byte_mask),
      .rd_data(shadow_read),
      .ctrl(shadow)
  );

  // COMMIT
  group_mask_t          commit_write_mask;
  logic                 commit_write_bank;
  logic                 commit_write_has_bank;
  logic                 commit_refused;
  logic                 commit_start;
  logic                 commit_req;
  logic                 commit_busy;
  logic                 commit_done;
  logic           [1:0] commit_result_sync;
  group_mask_t          commit_mask_q;
  logic                 commit_bank_q;
  bank_t                commit_payload_q;
  commit_result_e       result_q;

  assign commit_write_mask = write_bits[GROUPS-1:0] & ~DROPPED_GROUPS;
  assign commit_write_bank = write_bits[COMMIT_BANK_BIT];
  assign commit_write_has_bank = |(commit_write_mask & BANK_GROUPS);
  assign commit_refused = commit_busy || !ready || (commit_write_mask == '0) ||
      (commit_write_has_bank && active_valid_q && (active_bank_q == commit_write_bank));

  stg_hs_send u_commit (
      .clk(pclk),
      .rst_n(presetn),
      .ready(ready),
      .start(commit_start),
      .ack_async(cdc.commit_ack),
      .req(commit_req),
      .busy(commit_busy),
      .done(commit_done)
  );

  stg_sync_2ff #(
      .WIDTH(2)
  ) u_commit_result_sync (
      .clk(pclk),
      .rst_n(presetn),
      .d(cdc.commit_result),
      .q(commit_result_sync)
  );

  // The committed bank is copied so that writes to the other bank never ripple through
  // a multiplexer into the synchronizers while the request is high.
  always_ff @(posedge pclk) begin
    if (!presetn) begin
      commit_mask_q    <= '0;
      commit_bank_q    <= 1'b0;
      commit_payload_q <= BANK_RESET;
      bank_lock_q      <= '0;
      shadow_lock_q    <= 1'b0;
      active_valid_q   <= 1'b0;
      active_bank_q    <= 1'b0;
      result_q         <= RESULT_NONE;
    end else begin
      if (commit_start) begin
        commit_mask_q <= commit_write_mask;
        commit_bank_q <= commit_write_bank;
        commit_payload_q <= bank[commit_write_bank];
        bank_lock_q[commit_write_bank] <= commit_write_has_bank;
        shadow_lock_q <= commit_write_mask[GRP_CTRL];
      end

      if (commit_done) begin
        bank_lock_q   <= '0;
        shadow_lock_q <= 1'b0;
        if (commit_result_sync == RESULT_DONE) begin
          result_q <= RESULT_DONE;
          if (|(commit_mask_q & BANK_GROUPS)) begin
            active_valid_q <= 1'b1;
            active_bank_q  <= commit_bank_q;
          end
        end else begin
          result_q <= RESULT_ABORTED;
        end
      end

      // A DSP reset returns the sets to their defaults, so no bank is active after it
      if (!dsp_ready_sync) begin
        active_valid_q <= 1'b0;
      end
    end
  end

  assign cdc.commit_req  = commit_req;
  assign cdc.commit_mask = commit_mask_q;
  assign cdc.commit_bank = commit_payload_q;
  assign cdc.commit_ctrl = shadow;

  // INTERRUPTS
  logic [    EVENTS-1:0] irq_status;
  logic [    EVENTS-1:0] irq_enable_q;
  logic [    EVENTS-1:0] irq_clear;
  logic                  irq_enable_write;
  logic                  commit_irq_q;
  logic [DSP_EVENTS-1:0] clear_req;

  always_ff @(posedge pclk) begin
    if (!presetn) begin
      commit_irq_q <= 1'b0;
    end else if (commit_done) begin
      commit_irq_q <= 1'b1;
    end else if (irq_clear[EV_COMMIT]) begin
      commit_irq_q <= 1'b0;
    end
  end

  assign irq_status[EV_COMMIT] = commit_irq_q;

  for (genvar index = 0; index < DSP_EVENTS; index++) begin : g_event
    stg_event_cdc_dst u_event (
        .clk(pclk),
        .rst_n(presetn),
        .ready(ready),
        .level_async(cdc.event_level[index]),
        .clear(irq_clear[index+1]),
        .status(irq_status[index+1]),
        .clear_req(clear_req[index]),
        .clear_ack_async(cdc.clear_ack[index])
    );
  end

  assign cdc.clear_req = clear_req;

  always_ff @(posedge pclk) begin
    if (!presetn) begin
      irq_enable_q <= '0;
      irq <= 1'b0;
    end else begin
      if (irq_enable_write) begin
        irq_enable_q <= (irq_enable_q & ~byte_mask[EVENTS-1:0]) |
            (pwdata[EVENTS-1:0] & byte_mask[EVENTS-1:0]);
      end
      irq <= |(irq_status & irq_enable_q);
    end
  end

  // COMMANDS AND SNAPSHOT
  logic    [    CMDS-1:0] cmd_write;
  logic    [    CMDS-1:0] cmd_start;
  logic    [    CMDS-1:0] cmd_req;
  logic    [    CMDS-1:0] cmd_busy;
  logic    [    CMDS-1:0] cmd_done;
  logic                   cmd_refused;
  logic    [    CMDS-1:0] cmd_served_sync;
  logic    [    CMDS-1:0] cmd_not_served_q;
  logic    [STATUS_W-1:0] status_sync;
  status_t                snapshot_q;
  logic                   snapshot_done_q;

  assign cmd_write   = write_bits[CMDS-1:0];
  assign cmd_refused = !ready || |(cmd_write & cmd_busy);

  for (genvar index = 0; index < CMDS; index++) begin : g_cmd
    stg_hs_send u_cmd (
        .clk(pclk),
        .rst_n(presetn),
        .ready(ready),
        .start(cmd_start[index]),
        .ack_async(cdc.cmd_ack[index]),
        .req(cmd_req[index]),
        .busy(cmd_busy[index]),
        .done(cmd_done[index])
    );
  end

  assign cdc.cmd_req = cmd_req;

  stg_sync_2ff #(
      .WIDTH(CMDS)
  ) u_cmd_served_sync (
      .clk(pclk),
      .rst_n(presetn),
      .d(cdc.cmd_served),
      .q(cmd_served_sync)
  );

  stg_sync_2ff #(
      .WIDTH(STATUS_W)
  ) u_status_sync (
      .clk(pclk),
      .rst_n(presetn),
      .d(cdc.status),
      .q(status_sync)
  );

  always_ff @(posedge pclk) begin
    if (!presetn) begin
      cmd_not_served_q <= '0;
    end else begin
      for (int index = 0; index < CMDS; index++) begin
        if (cmd_start[index]) begin
          cmd_not_served_q[index] <= 1'b0;
        end else if (cmd_done[index] && !cmd_served_sync[index]) begin
          cmd_not_served_q[index] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge pclk) begin
    if (!presetn) begin
      snapshot_q <= '0;
      snapshot_done_q <= 1'b0;
    end else if (cmd_done[CMD_SNAPSHOT] && cmd_served_sync[CMD_SNAPSHOT]) begin
      snapshot_q <= status_t'(status_sync);
      snapshot_done_q <= 1'b1;
    end else if (cmd_start[CMD_SNAPSHOT]) begin
      snapshot_done_q <= 1'b0;
    end
  end

  // HISTOGRAM READOUT
  logic                   hist_start;
  logic                   hist_req;
  logic                   hist_busy;
  logic                   hist_done;
  logic                   hist_refused;
  logic                   hist_served_sync;
  logic [HIST_DATA_W-1:0] hist_data_sync;
  logic [HIST_ADDR_W-1:0] hist_addr_q;
  logic [HIST_DATA_W-1:0] hist_data_q;
  logic                   hist_not_served_q;
  logic                   hist_complete_q;

  assign hist_refused = !ready || hist_busy;

  stg_hs_send u_hist (
      .clk(pclk),
      .rst_n(presetn),
      .ready(ready),
      .start(hist_start),
      .ack_async(cdc.hist_ack),
      .req(hist_req),
      .busy(hist_busy),
      .done(hist_done)
  );

  stg_sync_2ff #(
      .WIDTH(1)
  ) u_hist_served_sync (
      .clk(pclk),
      .rst_n(presetn),
      .d(cdc.hist_served),
      .q(hist_served_sync)
  );

  stg_sync_2ff #(
      .WIDTH(HIST_DATA_W)
  ) u_hist_data_sync (
      .clk(pclk),
      .rst_n(presetn),
      .d(cdc.hist_data),
      .q(hist_data_sync)
  );

  always_ff @(posedge pclk) begin
    if (!presetn) begin
      hist_addr_q <= '0;
      hist_data_q <= '0;
      hist_not_served_q <= 1'b0;
      hist_complete_q <= 1'b0;
    end else if (hist_start) begin
      hist_addr_q <= (hist_addr_q & ~byte_mask[HIST_ADDR_W-1:0]) |
          (pwdata[HIST_ADDR_W-1:0] & byte_mask[HIST_ADDR_W-1:0]);
      hist_not_served_q <= 1'b0;
      hist_complete_q <= 1'b0;
    end else if (hist_done) begin
      if (hist_served_sync) begin
        hist_data_q <= hist_data_sync;
      end
      hist_not_served_q <= !hist_served_sync;
      hist_complete_q   <= 1'b1;
    end
  end

  assign cdc.hist_req  = hist_req;
  assign cdc.hist_addr = hist_addr_q;

  // DECODE AND READ DATA
  logic [     31:0] read_data;
  logic             mapped;
  logic             read_only;
  logic             refused;
  logic             error;
  logic             sel_commit;
  logic             sel_cmd;
  logic             sel_hist_addr;
  logic             sel_irq_status;
  logic             sel_irq_enable;
  logic             sel_ctrl;
  logic [BANKS-1:0] sel_bank;
  logic [     31:0] commit_status;

  assign commit_status = {
    18'b0,
    commit_mask_q,
    shadow_lock_q,
    bank_lock_q,
    ready,
    active_bank_q,
    active_valid_q,
    result_q,
    commit_busy
  };

  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    sel_commit = 1'b0;
    sel_cmd = 1'b0;
    sel_hist_addr = 1'b0;
    sel_irq_status = 1'b0;
    sel_irq_enable = 1'b0;
    sel_ctrl = 1'b0;
    sel_bank = '0;

    if (paddr[ADDR_W-1:WINDOW_LSB] == REG_SNAP_OFFSET[ADDR_W-1:WINDOW_LSB]) begin
      read_only = 1'b1;
      read_data = 32'(signed'(snapshot_q.offset[word]));
    end else if (paddr[ADDR_W-1:WINDOW_LSB] == REG_BANK0[ADDR_W-1:WINDOW_LSB]) begin
      sel_bank[0] = 1'b1;
      read_data   = bank_read[0];
    end else if (paddr[ADDR_W-1:WINDOW_LSB] == REG_BANK1[ADDR_W-1:WINDOW_LSB]) begin
      sel_bank[1] = 1'b1;
      read_data   = bank_read[1];
    end else if (paddr[ADDR_W-1:WINDOW_LSB] == REG_CTRL[ADDR_W-1:WINDOW_LSB]) begin
      sel_ctrl = (word < WORD_W'(CTRL_WORDS));
      mapped = sel_ctrl;
      read_data = shadow_read;
    end else begin
      unique case (paddr[ADDR_W-1:WORD_LSB])
        REG_ID[ADDR_W-1:WORD_LSB]: begin
          read_only = 1'b1;
          read_data = ID_VALUE;
        end
        REG_CONFIG[ADDR_W-1:WORD_LSB]: begin
          read_only = 1'b1;
          read_data[15:0] = 16'(LANES);
          read_data[20:16] = 5'(ntaps(VARIANT));
          read_data[24] = (VARIANT == VARIANT_SR);
        end
        REG_COMMIT[ADDR_W-1:WORD_LSB]: sel_commit = 1'b1;
        REG_COMMIT_STATUS[ADDR_W-1:WORD_LSB]: begin
          read_only = 1'b1;
          read_data = commit_status;
        end
        REG_IRQ_STATUS[ADDR_W-1:WORD_LSB]: begin
          sel_irq_status = 1'b1;
          read_data[EVENTS-1:0] = irq_status;
        end
        REG_IRQ_ENABLE[ADDR_W-1:WORD_LSB]: begin
          sel_irq_enable = 1'b1;
          read_data[EVENTS-1:0] = irq_enable_q;
        end
        REG_CMD[ADDR_W-1:WORD_LSB]: sel_cmd = 1'b1;
        REG_CMD_STATUS[ADDR_W-1:WORD_LSB]: begin
          read_only = 1'b1;
          read_data[CMDS-1:0] = cmd_busy;
          read_data[CMD_SNAPSHOT_DONE_BIT] = snapshot_done_q;
          read_data[CMD_NOT_SERVED_LSB+:CMDS] = cmd_not_served_q;
        end
        REG_SNAP_CDR[ADDR_W-1:WORD_LSB]: begin
          read_only = 1'b1;
          read_data[PI_W-1:0] = snapshot_q.pi_code;
          read_data[8] = snapshot_q.lock;
          read_data[9] = snapshot_q.gear_trk;
        end
        REG_SNAP_FREQ[ADDR_W-1:WORD_LSB]: begin
          read_only = 1'b1;
          read_data = 32'(signed'(snapshot_q.freq));
        end
        REG_SNAP_AGC[ADDR_W-1:WORD_LSB]: begin
          read_only = 1'b1;
          read_data[VGA_W-1:0] = snapshot_q.vga_code;
          read_data[8] = snapshot_q.signal_detect;
        end
        REG_SNAP_SET[ADDR_W-1:WORD_LSB]: begin
          read_only = 1'b1;
          read_data[15:0] = snapshot_q.flip_count;
          read_data[16] = snapshot_q.work_tag;
          read_data[23:20] = snapshot_q.seq_state;
          read_data[24] = snapshot_q.prbs_sync;
        end
        REG_SNAP_PRBS_ERR[ADDR_W-1:WORD_LSB]: begin
          read_only = 1'b1;
          read_data = snapshot_q.prbs_errors;
        end
        REG_SNAP_PRBS_BITS[ADDR_W-1:WORD_LSB]: begin
          read_only = 1'b1;
          read_data = snapshot_q.prbs_bits_hi;
        end
        REG_SNAP_SNR_SIG[ADDR_W-1:WORD_LSB]: begin
          read_only = 1'b1;
          read_data = snapshot_q.snr_signal;
        end
        REG_SNAP_SNR_ERR[ADDR_W-1:WORD_LSB]: begin
          read_only = 1'b1;
          read_data = snapshot_q.snr_error;
        end
        REG_SNAP_BRINGUP[ADDR_W-1:WORD_LSB]: begin
          read_only = 1'b1;
          read_data[BRINGUP_W-1:0] = snapshot_q.bringup_cycles;
        end
        REG_HIST_ADDR[ADDR_W-1:WORD_LSB]: begin
          sel_hist_addr = 1'b1;
          read_data[HIST_ADDR_W-1:0] = hist_addr_q;
        end
        REG_HIST_DATA[ADDR_W-1:WORD_LSB]: begin
          read_only = 1'b1;
          read_data[HIST_DATA_W-1:0] = hist_data_q;
          read_data[HIST_NOT_SERVED_BIT] = hist_not_served_q;
          read_data[HIST_COMPLETE_BIT] = hist_complete_q;
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  // ERRORS AND WRITE ENABLES
  assign refused = (sel_commit && commit_refused) || (sel_cmd && cmd_refused) ||
      (sel_hist_addr && hist_refused) || |(sel_bank & bank_blocked) ||
      (sel_ctrl && shadow_lock_q);
  assign error = !mapped || (pwrite && (read_only || refused));
  assign write_ok = access && pwrite && !error;

  assign bank_write = write_ok ? sel_bank : '0;
  assign shadow_write = write_ok && sel_ctrl;
  assign commit_start = write_ok && sel_commit;
  assign cmd_start = (write_ok && sel_cmd) ? cmd_write : '0;
  assign hist_start = write_ok && sel_hist_addr;
  assign irq_clear = (write_ok && sel_irq_status) ? write_bits[EVENTS-1:0] : '0;
  assign irq_enable_write = write_ok && sel_irq_enable;

  // APB OUTPUTS
  assign pready = 1'b1;
  assign pslverr = access && error;
  assign prdata = (access && !pwrite && mapped) ? read_data : '0;

endmodule
