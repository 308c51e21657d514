// DSP-side configuration sets, commit sequence and the DSP side of the clock-domain crossing.
module stg_commit_ctrl
  import stg_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_LR
) (
    input  logic                            clk_dsp,
    input  logic                            rst_dsp_n,
           stg_cdc_if.dsp                   cdc,
           stg_set_if.ctrl                  sets,
           stg_seq_if.ctrl                  seq,
           stg_upd_if.ctrl                  upd,
    output logic                            flip,
    output logic           [      CMDS-1:0] cmd_pulse,
    input  status_t                         status,
    input  logic           [DSP_EVENTS-1:0] event_pulse,
    output logic                            hist_rd_req,
    output logic           [           8:0] hist_rd_addr,
    input  logic                            hist_rd_valid,
    input  logic           [          15:0] hist_rd_data
);
  localparam int unsigned EPOCH_W = 16;
  localparam logic [3:0] EPOCH_LOG2_MIN = 4'd4;
  localparam int unsigned COUNT_W = $clog2(DRAIN_CYCLES);
  localparam int unsigned UPD_SELS = UPD_LEVEL0 + 4;  // higher selects are ignored
  localparam set_t SET_RESET = set_default(VARIANT);
  localparam group_mask_t SEQ_GROUPS = group_mask_t'((1 << GRP_MLSE) | (1 << GRP_GEAR));
  localparam group_mask_t DROPPED_GROUPS =
      (VARIANT == VARIANT_SR) ? group_mask_t'(1 << GRP_MLSE) : group_mask_t'(0);

  typedef enum logic [2:0] {
    COMMIT_IDLE,
    COMMIT_COPY_WAIT,
    COMMIT_FLIP_WAIT,
    COMMIT_DRAIN,
    COMMIT_SEQ_DONE
  } commit_state_e;

  // IN-RESET FLAGS
  flag_state_e dsp_flag_q;
  logic        dsp_rst_flag;
  logic        dsp_done;
  logic        apb_rst_seen_q;
  logic        apb_rst_flag_sync;
  logic        dsp_rst_seen_sync;
  logic        ready;
  logic        sw_active;
  logic        quiet;
  logic        commit_quiet;
  logic        cmd_quiet;

  // Samples taken before a reset can set three levels of the seen, and the fourth one,
  // which ends RAISED, is fresh only with two synchronizer stages.
  if (SYNC_STAGES != FLAG_SYNC_STAGES) begin : g_sync_stages
    $fatal(1, "stg_commit_ctrl: the flag handshake needs SYNC_STAGES = %0d", FLAG_SYNC_STAGES);
  end

  stg_sync_2ff #(
      .WIDTH(1)
  ) u_apb_rst_flag_sync (
      .clk(clk_dsp),
      .rst_n(rst_dsp_n),
      .d(cdc.apb_rst_flag),
      .q(apb_rst_flag_sync)
  );

  // Reset to 1 so that the flag waits for a real low sample of the seen
  stg_sync_2ff #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_dsp_rst_seen_sync (
      .clk(clk_dsp),
      .rst_n(rst_dsp_n),
      .d(cdc.dsp_rst_seen),
      .q(dsp_rst_seen_sync)
  );

  // The first raise absorbs a seen raised for the flag of an earlier reset
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      dsp_flag_q <= FLAG_WAIT;
    end else begin
      unique case (dsp_flag_q)
        FLAG_WAIT: begin
          if (!dsp_rst_seen_sync) dsp_flag_q <= FLAG_FLUSH;
        end
        FLAG_FLUSH: begin
          if (dsp_rst_seen_sync) dsp_flag_q <= FLAG_REWAIT;
        end
        FLAG_REWAIT: begin
          if (!dsp_rst_seen_sync) dsp_flag_q <= FLAG_RAISED;
        end
        FLAG_RAISED: begin
          if (dsp_rst_seen_sync) dsp_flag_q <= FLAG_DONE;
        end
        FLAG_DONE: begin
        end
        default: begin
          dsp_flag_q <= FLAG_WAIT;
        end
      endcase
    end
  end

  assign dsp_rst_flag = dsp_flag_q[FLAG_BIT];
  assign dsp_done = dsp_flag_q[FLAG_READY_BIT];

  // The APB reset is acknowledged only once no software commit is left and every receiver
  // is quiet, so a commit that has flipped finishes its drain first and no acknowledge
  // outlives the handshake.
  assign quiet = commit_quiet && cmd_quiet;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      apb_rst_seen_q <= 1'b0;
    end else if (!apb_rst_flag_sync) begin
      apb_rst_seen_q <= 1'b0;
    end else if (!sw_active && quiet) begin
      apb_rst_seen_q <= 1'b1;
    end
  end

  assign ready = dsp_done && !apb_rst_flag_sync && !apb_rst_seen_q;

  assign cdc.dsp_rst_flag = dsp_rst_flag;
  assign cdc.dsp_ready = dsp_done;
  assign cdc.apb_rst_seen = apb_rst_seen_q;

  // COMMIT REQUEST
  logic           sw_request;
  logic           sw_respond;
  logic           commit_answer;
  logic           commit_served;
  group_mask_t    commit_mask_sync;
  bank_t          commit_bank_sync;
  ctrl_grp_t      commit_ctrl_sync;
  commit_result_e result_q;

  stg_hs_recv u_commit (
      .clk(clk_dsp),
      .rst_n(rst_dsp_n),
      .decide(dsp_done),
      .ready(ready),
      .req_async(cdc.commit_req),
      .respond(sw_respond),
      .ack(cdc.commit_ack),
      .pending(sw_request),
      .answer(commit_answer),
      .served(commit_served),
      .quiet(commit_quiet)
  );

  stg_sync_2ff #(
      .WIDTH($bits(group_mask_t))
  ) u_mask_sync (
      .clk(clk_dsp),
      .rst_n(rst_dsp_n),
      .d(cdc.commit_mask),
      .q(commit_mask_sync)
  );

  stg_sync_2ff #(
      .WIDTH($bits(bank_t))
  ) u_bank_sync (
      .clk(clk_dsp),
      .rst_n(rst_dsp_n),
      .d(cdc.commit_bank),
      .q(commit_bank_sync)
  );

  stg_sync_2ff #(
      .WIDTH($bits(ctrl_grp_t))
  ) u_ctrl_sync (
      .clk(clk_dsp),
      .rst_n(rst_dsp_n),
      .d(cdc.commit_ctrl),
      .q(commit_ctrl_sync)
  );

  assign cdc.commit_result = result_q;

  // EPOCH COUNTER
  logic [EPOCH_W-1:0] epoch_q;
  logic [        3:0] epoch_log2;
  logic [EPOCH_W-1:0] epoch_low;
  logic               epoch_end;
  logic               work_tag_q;
  set_t [        1:0] set_q;
  set_t               work_set;
  set_t               free_set;

  assign work_set = set_q[work_tag_q];
  assign free_set = set_q[!work_tag_q];

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      epoch_q <= '0;
    end else begin
      epoch_q <= epoch_q + 1'b1;
    end
  end

  // The epoch ends on the edge at which the low bits of the counter become zero
  assign epoch_log2 = (work_set.ctrl.epoch_log2 < EPOCH_LOG2_MIN) ?
      EPOCH_LOG2_MIN : work_set.ctrl.epoch_log2;
  assign epoch_low = (EPOCH_W'(1) << epoch_log2) - 1'b1;
  assign epoch_end = (epoch_q & epoch_low) == epoch_low;

  // COMMIT SEQUENCE
  commit_state_e               state_q;
  logic                        owner_seq_q;  // the running commit is the sequencer's
  logic          [COUNT_W-1:0] count_q;
  group_mask_t                 mask_q;
  logic                        sw_waiting;
  logic                        sw_cancel;
  logic                        sw_abort;
  logic                        sw_stop;
  logic                        sw_pending;
  logic                        seq_start;
  logic                        seq_armed_q;  // seq_req seen low since the last seq_done
  logic                        sw_start;
  logic                        copy;
  logic                        flip_now;
  logic                        drain_end;
  group_mask_t                 copy_mask;
  set_t                        copy_source;

  assign sw_active = !owner_seq_q && (state_q != COMMIT_IDLE);
  assign sw_waiting = !owner_seq_q &&
      ((state_q == COMMIT_COPY_WAIT) || (state_q == COMMIT_FLIP_WAIT));
  assign sw_pending = sw_request && !(!owner_seq_q && (state_q == COMMIT_DRAIN));

  // A software commit that lost its request or saw an APB reset before its flip is
  // dropped without an acknowledge.
  assign sw_cancel = sw_waiting && (apb_rst_flag_sync || !sw_request);
  assign sw_abort = sw_pending && seq.sw_abort && !sw_cancel;
  assign sw_stop = sw_cancel || (sw_waiting && sw_abort);

  assign seq_start = (state_q == COMMIT_IDLE) && seq.seq_req && seq_armed_q;
  assign sw_start = (state_q == COMMIT_IDLE) && !seq.seq_req && sw_request && seq.sw_grant &&
      !seq.sw_abort && !apb_rst_flag_sync;
  assign copy = seq_start || sw_start;
  assign flip_now = (state_q == COMMIT_FLIP_WAIT) && epoch_end && !sw_stop;
  assign drain_end = (state_q == COMMIT_DRAIN) && (count_q == '0);

  assign copy_mask = (seq_start ? (seq.seq_mask & SEQ_GROUPS) : commit_mask_sync) & ~DROPPED_GROUPS;

  always_comb begin
    copy_source.coef  = commit_bank_sync.coef;
    copy_source.shape = commit_bank_sync.shape;
    copy_source.mlse  = commit_bank_sync.mlse;
    copy_source.gear  = commit_bank_sync.gear;
    copy_source.ctrl  = commit_ctrl_sync;
    if (seq_start) begin
      copy_source.mlse.enable = seq.seq_mlse_en;
      copy_source.gear = seq.seq_gear;
    end
  end

  // A request still high after its seq_done is the old one, so it must fall before the next
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      seq_armed_q <= 1'b0;
    end else if (state_q == COMMIT_SEQ_DONE) begin
      seq_armed_q <= 1'b0;
    end else if (!seq.seq_req) begin
      seq_armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      state_q <= COMMIT_IDLE;
      owner_seq_q <= 1'b0;
      count_q <= '0;
      mask_q <= '0;
    end else begin
      unique case (state_q)
        COMMIT_IDLE: begin
          if (copy) begin
            state_q <= COMMIT_COPY_WAIT;
            owner_seq_q <= seq_start;
            count_q <= COUNT_W'(COPY_WAIT - 1);
            mask_q <= copy_mask;
          end
        end
        COMMIT_COPY_WAIT: begin
          if (sw_stop) begin
            state_q <= COMMIT_IDLE;
          end else if (count_q == '0) begin
            state_q <= COMMIT_FLIP_WAIT;
          end else begin
            count_q <= count_q - 1'b1;
          end
        end
        COMMIT_FLIP_WAIT: begin
          if (sw_stop) begin
            state_q <= COMMIT_IDLE;
          end else if (flip_now) begin
            state_q <= COMMIT_DRAIN;
            count_q <= COUNT_W'(DRAIN_CYCLES - 1);
          end
        end
        COMMIT_DRAIN: begin
          if (drain_end) begin
            state_q <= owner_seq_q ? COMMIT_SEQ_DONE : COMMIT_IDLE;
          end else begin
            count_q <= count_q - 1'b1;
          end
        end
        COMMIT_SEQ_DONE: state_q <= COMMIT_IDLE;
        default: state_q <= COMMIT_IDLE;
      endcase
    end
  end

  // RESULT
  // The receiver ignores the response when the request is gone, so a drain that outlives
  // an APB reset ends without an acknowledge. The result is not reset, because the
  // configuration side may sample it on the edge of a DSP reset.
  assign sw_respond = sw_abort || (drain_end && !owner_seq_q);

  always_ff @(posedge clk_dsp) begin
    if (commit_answer) begin
      result_q <= (commit_served && !sw_abort) ? RESULT_DONE : RESULT_ABORTED;
    end
  end

  // ADAPTATION UPDATES
  logic upd_apply;

  function automatic logic [7:0] clamp_byte(coef_t value);
    logic [7:0] result;
    if (value > coef_t'(127)) begin
      result = 8'h7f;
    end else if (value < coef_t'(-128)) begin
      result = 8'h80;
    end else begin
      result = value[7:0];
    end
    return result;
  endfunction

  function automatic set_t apply_update(set_t value, logic [UPD_SEL_W-1:0] select, coef_t coef);
    set_t result;
    result = value;
    for (int tap = 0; tap < NT_MAX; tap++) begin
      if (select == UPD_SEL_W'(tap)) begin
        result.coef.ffe[tap] = coef;
      end
    end
    if (select == UPD_SEL_W'(UPD_FB)) begin
      result.coef.feedback = clamp_byte(coef);
    end
    for (int level = 0; level < 4; level++) begin
      if (select == UPD_SEL_W'(UPD_LEVEL0 + level)) begin
        result.coef.level[level] = clamp_byte(coef);
      end
    end
    return result;
  endfunction

  assign upd_apply = upd.valid && (upd.tag == work_tag_q) && !flip_now &&
      (upd.sel < UPD_SEL_W'(UPD_SELS));

  // SETS
  // The copy and the flip write the free set, updates the working set, so no two writers
  // meet on one set.
  set_t [1:0] set_next;

  always_comb begin
    set_next = set_q;
    if (copy) begin
      set_next[!work_tag_q] = set_merge(free_set, copy_source, copy_mask);
    end
    if (flip_now) begin
      set_next[!work_tag_q] = set_merge(work_set, free_set, mask_q);
    end
    if (upd_apply) begin
      set_next[work_tag_q] = apply_update(work_set, upd.sel, upd.value);
    end
  end

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      set_q <= {SET_RESET, SET_RESET};
      work_tag_q <= 1'b0;
    end else begin
      set_q <= set_next;
      if (flip_now) begin
        work_tag_q <= !work_tag_q;
      end
    end
  end

  assign sets.set0 = set_q[0];
  assign sets.set1 = set_q[1];
  assign sets.work_tag = work_tag_q;

  // SEQUENCER PORT
  assign seq.sw_pending = sw_pending;
  assign seq.seq_done = (state_q == COMMIT_SEQ_DONE);
  assign seq.flip = flip_now;
  assign flip = flip_now;

  // COMMANDS, SNAPSHOT, EVENTS AND HISTOGRAM
  stg_dsp_cmd u_cmd (
      .clk_dsp(clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .decide(dsp_done),
      .ready(ready),
      .quiet(cmd_quiet),
      .cmd_req_async(cdc.cmd_req),
      .cmd_ack(cdc.cmd_ack),
      .cmd_served(cdc.cmd_served),
      .cmd_pulse(cmd_pulse),
      .status(status),
      .snapshot(cdc.status),
      .event_pulse(event_pulse),
      .event_level(cdc.event_level),
      .clear_req_async(cdc.clear_req),
      .clear_ack(cdc.clear_ack),
      .hist_req_async(cdc.hist_req),
      .hist_addr_async(cdc.hist_addr),
      .hist_ack(cdc.hist_ack),
      .hist_served(cdc.hist_served),
      .hist_data(cdc.hist_data),
      .hist_rd_req(hist_rd_req),
      .hist_rd_addr(hist_rd_addr),
      .hist_rd_valid(hist_rd_valid),
      .hist_rd_data(hist_rd_data)
  );

endmodule
