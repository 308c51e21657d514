// WAITS
// Returns REQUEST_SKEW after a DSP edge, where tests change DSP-side inputs
task automatic dsp_wait(int cycles);
  /*verilator no_inline_task*/
  repeat (cycles) @(posedge clk_dsp);
  #(REQUEST_SKEW);
endtask

task automatic pclk_wait(int cycles);
  /*verilator no_inline_task*/
  repeat (cycles) @(posedge pclk);
endtask

task automatic power_on_reset();
  /*verilator no_inline_task*/
  repeat (8) @(posedge pclk);
  apb.presetn <= 1'b1;
  dsp_wait(1);
  rst_dsp_n = 1'b1;
  wait_ready(5.0);
endtask

// APB ACCESS
function automatic logic [ADDR_W-1:0] bank_addr(int index, int word);
  return (index ? REG_BANK1 : REG_BANK0) + ADDR_W'(4 * word);
endfunction

function automatic logic [ADDR_W-1:0] ctrl_addr(int word);
  return REG_CTRL + ADDR_W'(4 * word);
endfunction

task automatic read_reg(input logic [ADDR_W-1:0] addr, output word_t data);
  /*verilator no_inline_task*/
  logic slverr;
  presetn_seen_low = 0;
  apb.read(addr, data, slverr);
  if (!presetn_seen_low) void'(model.check_plain_read(addr, data, slverr));
endtask

task automatic write_reg(input logic [ADDR_W-1:0] addr, input word_t data);
  /*verilator no_inline_task*/
  logic slverr;
  write_reg_strobe(addr, data, 4'hf, slverr);
endtask

// Outcome of a CMD write from the model: 1 PSLVERR, 0 accepted, -1 either
function automatic int cmd_write_blocked(logic [CMDS-1:0] commands);
  int ready;
  ready = model.ready_sure() ? 1 : (model.ready_never() ? 0 : -1);
  if (ready == 0) return 1;
  for (int command = 0; command < CMDS; command++) begin
    if (commands[command] && model.cmd_busy_possible[command]) begin
      if (pclk_edges - cmd_accept_pclk[command] < 4) return 1;
      return -1;
    end
  end
  return ready == 1 ? 0 : -1;
endfunction

function automatic int hist_write_blocked();
  int ready;
  ready = model.ready_sure() ? 1 : (model.ready_never() ? 0 : -1);
  if (ready == 0) return 1;
  if (hist_busy_possible) return (pclk_edges - hist_accept_pclk < 4) ? 1 : -1;
  return ready == 1 ? 0 : -1;
endfunction

function automatic void check_outcome(int blocked, logic slverr, string what);
  if (blocked == 1 && slverr !== 1'b1) bench_error({what, " accepted, PSLVERR expected"});
  if (blocked == 0 && slverr !== 1'b0) bench_error({what, " returned PSLVERR"});
endfunction

// Commands of a CMD write that returned no PSLVERR, at its access edge
function automatic void note_cmd_accept(logic [CMDS-1:0] commands);
  for (int command = 0; command < CMDS; command++) begin
    if (commands[command]) begin
      cmd_accepted[command]++;
      cmd_accept_pclk[command] = pclk_edges;
      model.cmd_busy_possible[command] = 1'b1;
      model.port_accept(command, status_count);
    end
  end
endfunction

// Write with the model check of its outcome and effect
task automatic write_reg_strobe(input logic [ADDR_W-1:0] addr, input word_t data,
                                input logic [3:0] strobe, output logic slverr);
  /*verilator no_inline_task*/
  reg_kind_e kind;
  int blocked;
  word_t counted;
  stg_ctl_commit record;
  kind = reg_kind(addr);
  counted = strobe_zero(data, strobe);
  presetn_seen_low = 0;
  apb.write(addr, data, strobe, slverr);

  // Expected outcome at the access phase, where the register file decides
  blocked = 0;
  case (kind)
    REG_KIND_COMMIT: blocked = model.commit_write_blocked(counted[GROUPS-1:0], counted[8]);
    REG_KIND_CMD: blocked = cmd_write_blocked(counted[CMDS-1:0]);
    REG_KIND_HIST_ADDR: blocked = hist_write_blocked();
    default: ;
  endcase
  if (trace)
    $display(
        "[%0t] write 0x%03h data 0x%08h strobe %b pslverr %b (model %0d)%s",
        $realtime,
        addr,
        data,
        strobe,
        slverr,
        blocked,
        presetn_seen_low ? " in APB reset" : ""
    );
  if (presetn_seen_low) return;
  case (kind)
    REG_KIND_COMMIT: begin
      check_outcome(blocked, slverr, $sformatf(
                    "COMMIT 0x%03h (model: active %b/%b, %s)",
                    counted[8:0],
                    model.active_valid,
                    model.active_bank,
                    (model.inflight == null) ? "idle" : "in flight"
                    ));
      if (slverr === 1'b0) begin
        record = model.accept_commit(counted[GROUPS-1:0], counted[8]);
        last_commit = record;
      end
    end
    REG_KIND_CMD: begin
      check_outcome(blocked, slverr, $sformatf("CMD 0x%02h", counted[CMDS-1:0]));
      if (slverr === 1'b0) note_cmd_accept(counted[CMDS-1:0]);
    end
    REG_KIND_HIST_ADDR: begin
      check_outcome(blocked, slverr, "HIST_ADDR write");
      if (slverr === 1'b0) begin
        model.hist_addr = 9'(apply_strobe(32'(model.hist_addr), data, strobe));
        model.port_accept(HIST_PORT, status_count);
        hist_busy_possible = 1;
        hist_accept_pclk   = pclk_edges;
      end
    end
    REG_KIND_IRQ_STATUS: begin
      if (slverr !== 1'b0) bench_error("IRQ_STATUS write returned PSLVERR");
    end
    default: void'(model.check_plain_write(addr, data, strobe, slverr));
  endcase
endtask

// COMMITS
task automatic commit_write(input group_mask_t mask, input bit bank_select, output logic slverr);
  /*verilator no_inline_task*/
  write_reg_strobe(REG_COMMIT, 32'(mask) | (32'(bank_select) << 8), 4'hf, slverr);
endtask

// Commit that must be accepted; leaves the record in last_commit
task automatic commit_start(input group_mask_t mask, input bit bank_select);
  /*verilator no_inline_task*/
  logic  slverr;
  logic  status_error;
  word_t status;
  commit_write(mask, bank_select, slverr);

  // Ready may fall once more after its first rise after a reset, so a refused write is
  // retried once ready reads 1 again. The model has already failed a refusal it ruled out.
  for (int attempt = 0; attempt < 2 && slverr === 1'b1; attempt++) begin
    wait_ready(5.0);
    commit_write(mask, bank_select, slverr);
  end
  if (slverr !== 1'b0) begin
    apb.read(REG_COMMIT_STATUS, status, status_error);
    bench_error($sformatf(
                "COMMIT of mask 0x%02h, bank %0d refused (COMMIT_STATUS then 0x%08h)",
                mask,
                bank_select,
                status
                ));
  end
endtask

task automatic wait_commit_end(input realtime timeout_us);
  /*verilator no_inline_task*/
  word_t   status;
  realtime deadline;
  deadline = $realtime + timeout_us * 1.0e6;
  do begin
    read_reg(REG_COMMIT_STATUS, status);
  end while ((model.inflight != null || status[0]) && $realtime < deadline);
  if (model.inflight != null || status[0])
    bench_error($sformatf("commit did not end within %0.1f us", timeout_us));
endtask

task automatic commit_done(input group_mask_t mask, input bit bank_select);
  /*verilator no_inline_task*/
  commit_start(mask, bank_select);
  wait_commit_end(400.0);
  if (model.result != RESULT_DONE)
    bench_error($sformatf("commit of mask 0x%02h ended with result %0d", mask, model.result));
endtask

task automatic wait_ready(input realtime timeout_us);
  /*verilator no_inline_task*/
  word_t   status;
  realtime deadline;
  deadline = $realtime + timeout_us * 1.0e6;
  do begin
    read_reg(REG_COMMIT_STATUS, status);
  end while (!status[5] && $realtime < deadline);
  if (!status[5]) bench_error($sformatf("not ready within %0.1f us", timeout_us));
endtask

function automatic bit free_bank();
  if (model.active_valid) return !model.active_bank;
  return 1'($urandom_range(1));
endfunction

// CONTENTS
task automatic fill_bank(int index);
  /*verilator no_inline_task*/
  for (int word = 0; word < BANK_WORDS; word++) write_reg(bank_addr(index, word), $urandom);
endtask

task automatic fill_shadow(int epoch_log2);
  /*verilator no_inline_task*/
  word_t data;
  for (int word = 0; word < CTRL_WORDS; word++) begin
    data = $urandom;
    if (word == CTRL_EPOCH) data[3:0] = 4'(epoch_log2);
    write_reg(ctrl_addr(word), data);
  end
endtask

task automatic set_epoch(int epoch_log2);
  /*verilator no_inline_task*/
  word_t data;
  data = model.shadow[CTRL_EPOCH];
  data[3:0] = 4'(epoch_log2);
  write_reg(ctrl_addr(CTRL_EPOCH), data);
  commit_done(5'b10000, 1'b0);
endtask

// Polls until a commit record has flipped or its copy is seen
task automatic wait_flipped(stg_ctl_commit record, int cycles);
  /*verilator no_inline_task*/
  for (int count = 0; count < cycles && !record.flipped; count++) dsp_wait(1);
  if (!record.flipped) bench_error($sformatf("commit %0d did not flip", record.id));
endtask

task automatic wait_copied(stg_ctl_commit record, int cycles);
  /*verilator no_inline_task*/
  for (int count = 0; count < cycles && record.copy_cycle < 0; count++) dsp_wait(1);
  if (record.copy_cycle < 0) bench_error($sformatf("copy of commit %0d not seen", record.id));
endtask

task automatic wait_request_seen(int cycles);
  /*verilator no_inline_task*/
  for (int count = 0; count < cycles && cdc.commit_req !== 1'b1; count++) dsp_wait(1);
  if (cdc.commit_req !== 1'b1) bench_error("commit request not raised");
endtask

// Waits for an epoch count in a window, far from the next boundary of 2^bits
task automatic wait_epoch_phase(int bits, int low, int high);
  /*verilator no_inline_task*/
  int phase;
  for (int count = 0; count < (1 << bits) + 4; count++) begin
    phase = int'(epoch_count) % (1 << bits);
    if (phase >= low && phase <= high) return;
    dsp_wait(1);
  end
  bench_error("epoch phase not reached");
endtask

// RESETS
task automatic apb_reset_pulse(int cycles);
  /*verilator no_inline_task*/
  @(posedge pclk);
  apb.presetn <= 1'b0;
  repeat (cycles) @(posedge pclk);
  apb.presetn <= 1'b1;
endtask

task automatic dsp_reset_pulse(int cycles);
  /*verilator no_inline_task*/
  dsp_wait(1);
  rst_dsp_n = 1'b0;
  dsp_wait(cycles);
  rst_dsp_n = 1'b1;
endtask

// APB reset of the given length, then one access whose access phase is the first
// edge that samples presetn high. A BFM call right after an edge has its access
// phase two edges later; the check below catches any other alignment.
task automatic apb_reset_then_access(input int cycles, input bit write_access,
                                     input logic [ADDR_W-1:0] addr, input word_t data,
                                     output word_t rdata, output logic slverr);
  /*verilator no_inline_task*/
  @(posedge pclk);
  apb.presetn <= 1'b0;
  repeat (cycles - 1) @(posedge pclk);
  fork
    begin
      if (write_access) apb.write(addr, data, 4'hf, slverr);
      else apb.read(addr, rdata, slverr);
    end
    begin
      @(posedge pclk);
      apb.presetn <= 1'b1;
    end
  join
  if (access_edges[$] != model.apb_release_edge)
    bench_error($sformatf(
                "access phase at pclk edge %0d, presetn released at %0d",
                access_edges[$],
                model.apb_release_edge
                ));
endtask

// DSP reset held for at least the given length, released so that the access phase is
// the first pclk edge after the first DSP edge that samples rst_dsp_n high
task automatic dsp_reset_then_access(input int cycles, input bit write_access,
                                     input logic [ADDR_W-1:0] addr, input word_t data,
                                     output word_t rdata, output logic slverr);
  /*verilator no_inline_task*/
  realtime edge_time;
  realtime release_edge;
  dsp_wait(1);
  rst_dsp_n = 1'b0;
  dsp_wait(cycles);
  @(posedge pclk);
  edge_time = $realtime;
  release_edge = dsp_edge_time;
  while (release_edge <= edge_time + apb_period) release_edge += dsp_period;
  fork
    begin
      if (write_access) apb.write(addr, data, 4'hf, slverr);
      else apb.read(addr, rdata, slverr);
    end
    begin
      #(release_edge - dsp_period + REQUEST_SKEW - $realtime);
      rst_dsp_n = 1'b1;
    end
  join
  if (!(access_times[$] > release_edge && access_times[$] - apb_period < release_edge))
    bench_error(
        $sformatf(
        "access phase at %0t is not the first pclk edge after %0t", access_times[$], release_edge));
endtask

// Exact COMMIT_STATUS fields
function automatic void expect_status(word_t data, bit busy, commit_result_e result,
                                      bit active_valid, bit ready, string where);
  word_t expected;
  expected = '0;
  expected[0] = busy;
  expected[2:1] = result;
  expected[3] = active_valid;
  expected[5] = ready;
  if ((data & 32'h0000_01ef) !== expected)
    bench_error(
        $sformatf(
        "%s: COMMIT_STATUS 0x%08h, expected 0x%08h in the bits 8:5 and 3:0", where, data, expected
        ));
endfunction

// EVENTS
task automatic pulse_event(int index);
  /*verilator no_inline_task*/
  event_request[index] = 1'b1;
  dsp_wait(1);
endtask

task automatic wait_clear_done(int index);
  /*verilator no_inline_task*/
  for (int count = 0; count < 400; count++) begin
    if (cdc.clear_req[index] === 1'b0 && cdc.clear_ack[index] === 1'b0) break;
    dsp_wait(1);
  end
  pclk_wait(8);
endtask

// Snapshot registers, read and checked for one capture edge
task automatic read_snapshot(output logic [31:0] count);
  /*verilator no_inline_task*/
  word_t data;
  logic slverr;
  status_t pattern;
  apb.read(REG_SNAP_PRBS_ERR, count, slverr);
  pattern = status_pattern(count);
  for (int word = 0; word < 8; word++) begin
    apb.read(REG_SNAP_CDR + ADDR_W'(4 * word), data, slverr);
    if (data !== snap_word(pattern, REG_SNAP_CDR + ADDR_W'(4 * word)))
      bench_error($sformatf(
                  "snapshot word 0x%03h reads 0x%08h, 0x%08h from the edge of count %0d",
                  REG_SNAP_CDR + 4 * word,
                  data,
                  snap_word(
                      pattern, REG_SNAP_CDR + ADDR_W'(4 * word)
                  ),
                  count
                  ));
  end
  apb.read(REG_SNAP_BRINGUP, data, slverr);
  if (data !== snap_word(pattern, REG_SNAP_BRINGUP))
    bench_error($sformatf(
                "SNAP_BRINGUP reads 0x%08h, 0x%08h from the edge of count %0d",
                data,
                snap_word(
                    pattern, REG_SNAP_BRINGUP
                ),
                count
                ));
  for (int slice = 0; slice < int'(SLICES); slice++) begin
    apb.read(REG_SNAP_OFFSET + ADDR_W'(4 * slice), data, slverr);
    if (data !== snap_word(pattern, REG_SNAP_OFFSET + ADDR_W'(4 * slice)))
      bench_error($sformatf(
                  "SNAP_OFFSET[%0d] reads 0x%08h, 0x%08h from the edge of count %0d",
                  slice,
                  data,
                  snap_word(
                      pattern, REG_SNAP_OFFSET + ADDR_W'(4 * slice)
                  ),
                  count
                  ));
  end
endtask

task automatic wait_cmd_idle(int command);
  /*verilator no_inline_task*/
  word_t data;
  for (int count = 0; count < 200; count++) begin
    read_reg(REG_CMD_STATUS, data);
    if (!data[command]) return;
  end
  bench_error($sformatf("command %0d still busy", command));
endtask

task automatic wait_hist_done();
  /*verilator no_inline_task*/
  word_t data;
  for (int count = 0; count < 200; count++) begin
    read_reg(REG_HIST_DATA, data);
    if (data[31]) begin
      hist_busy_possible = 0;
      if (data[30]) return;
      if (data[15:0] !== hist_pattern(model.hist_addr, model.hist_salt))
        bench_error($sformatf(
                    "HIST_DATA 0x%08h for bin %0d, expected count 0x%04h",
                    data,
                    model.hist_addr,
                    hist_pattern(
                        model.hist_addr, model.hist_salt
                    )
                    ));
      return;
    end
  end
  bench_error("histogram read did not complete");
endtask
