// REGISTER ACCESS
task automatic test_reg_access();
  /*verilator no_inline_task*/
  word_t data;
  logic slverr;
  logic [3:0] strobe;

  // Reset values of every mapped word
  for (int addr = 0; addr < int'(REG_CTRL) + 4 * int'(CTRL_WORDS); addr += 4) begin
    if (reg_kind(ADDR_W'(addr)) != REG_KIND_UNMAPPED) read_reg(ADDR_W'(addr), data);
  end
  read_reg(REG_ID + 12'h3, data);
  if (data !== ID_VALUE) bench_error("ID with paddr[1:0] set differs");

  // Write and read back with random strobes
  for (int round = 0; round < 3; round++) begin
    for (int word = 0; word < BANK_WORDS; word++) begin
      for (int index = 0; index < 2; index++) begin
        strobe = (round == 0) ? 4'hf : 4'($urandom);
        write_reg_strobe(bank_addr(index, word), $urandom, strobe, slverr);
        read_reg(bank_addr(index, word), data);
      end
    end
    for (int word = 0; word < CTRL_WORDS; word++) begin
      strobe = (round == 0) ? 4'hf : 4'($urandom);
      write_reg_strobe(ctrl_addr(word), $urandom, strobe, slverr);
      read_reg(ctrl_addr(word), data);
    end
    write_reg_strobe(REG_IRQ_ENABLE, $urandom, 4'($urandom), slverr);
    read_reg(REG_IRQ_ENABLE, data);
    write_reg_strobe(REG_HIST_ADDR, $urandom, (round == 0) ? 4'hf : 4'($urandom), slverr);
    read_reg(REG_HIST_ADDR, data);
    wait_hist_done();
  end

  // Write-only registers read 0
  read_reg(REG_COMMIT, data);
  read_reg(REG_CMD, data);
  write_reg(REG_IRQ_ENABLE, '0);
endtask

// RESET TABLE
// Bank words after reset, field by field from the bank word table of the interface specification
function automatic word_t spec_bank_word(int word);
  bit long_reach = (VARIANT == VARIANT_LR);
  int main = long_reach ? 3 : 1;
  case (word)
    BANK_FEEDBACK: return long_reach ? 32'd64 : 32'd0;
    BANK_LEVELS:
    return long_reach ? {8'sd72, 8'sd24, -8'sd24, -8'sd72} : {8'sd96, 8'sd32, -8'sd32, -8'sd96};
    BANK_THRESH: return long_reach ? {16'b0, 8'd8, 8'd20} : {16'b0, 8'd8, 8'd8};
    BANK_SHAPE: return long_reach ? {19'b0, 5'd3, 3'b0, 5'd24} : {19'b0, 5'd1, 3'b0, 5'd8};
    BANK_MLSE: return 32'd0;
    BANK_GEAR0: return {7'b0, 1'b1, 8'd64, 3'b0, 5'd21, 3'b0, 5'd12};
    BANK_GEAR1: return {24'b0, 8'd255};
    default: return (word == main) ? 32'd64 : 32'd0;
  endcase
endfunction

// Control shadow words after reset, from the control shadow word table
function automatic word_t spec_ctrl_word(int word);
  bit long_reach = (VARIANT == VARIANT_LR);
  if (word < CTRL_TRIM) return {4{8'd128}};
  case (word)
    CTRL_TRIM: return {20'b0, 4'd10, 7'b0, 1'b0};
    CTRL_AGC: return {8'd2, 8'd24, 4'b0, 4'd6, 7'b0, 1'b0};
    CTRL_SIGDET: return {16'b0, 8'd4, 8'd8};
    CTRL_DECODE: return 32'd0;
    CTRL_EPOCH: return 32'd8;
    CTRL_CDR: return {12'b0, 4'd8, 1'b0, 7'd0, 7'b0, 1'b0};
    CTRL_EYE: return long_reach ? {8'd88, 8'd56, 8'd32, 8'd12} : {8'd88, 8'd48, 8'd32, 8'd16};
    CTRL_LOCK0: return {16'd128, 8'd1, 2'b0, 2'd1, 4'd10};
    CTRL_LOCK1: return {16'd4096, 16'd768};
    CTRL_LOCK2: return {8'b0, 8'd4, 16'd16384};
    CTRL_GEAR_ACQ0: return {7'b0, 1'b1, 8'd64, 3'b0, 5'd21, 3'b0, 5'd12};
    CTRL_GEAR_ACQ1: return {24'b0, 8'd255};
    CTRL_GEAR_TRK0: return {7'b0, 1'b0, 8'd16, 3'b0, 5'd21, 3'b0, 5'd12};
    CTRL_GEAR_TRK1: return 32'd0;
    CTRL_ADAPT: return {4'b0, 4'd0, 4'b0, 4'd8, 4'd6, 4'd8, 7'b0, 1'b1};
    CTRL_HOLD: return 32'(2'b11) << (long_reach ? 2 : 0);  // main and first precursor
    CTRL_BOUND: return {1'b0, 7'd120, 1'b0, 7'd8, 1'b0, 7'd127, 8'd255};
    CTRL_MON: return {20'b0, 4'd10, 4'b0, 1'b0, 1'b0, 2'd2};
    CTRL_SEQ0: return {16'd2048, 16'd1024};
    CTRL_SEQ1: return {16'd16384, 16'd8192};
    CTRL_SEQ2: return {16'b0, 16'd1024};
    default: return 32'hxxxx_xxxx;
  endcase
endfunction

function automatic int reset_mismatch(string where, int word, word_t value, word_t expected);
  if (value === expected) return 0;
  bench_error($sformatf(
              "%s word %0d is 0x%08h after reset, table 0x%08h", where, word, value, expected));
  return 1;
endfunction

// Every bank and shadow word read through APB after reset, and both DSP-side sets, against the
// tables of the specification rather than the package defaults that the model shares
task automatic test_reset_table();
  /*verilator no_inline_task*/
  word_t data;
  int mismatches = 0;
  bank_words_t set_bank;
  ctrl_words_t set_ctrl;
  set_t dsp_set[2];
  bank_t bank;

  // APB reads
  for (int index = 0; index < 2; index++) begin
    for (int word = 0; word < BANK_WORDS; word++) begin
      read_reg(bank_addr(index, word), data);
      mismatches += reset_mismatch($sformatf("bank %0d", index), word, data, spec_bank_word(word));
    end
  end
  for (int word = 0; word < CTRL_WORDS; word++) begin
    read_reg(ctrl_addr(word), data);
    mismatches += reset_mismatch("CTRL", word, data, spec_ctrl_word(word));
  end

  // DSP-side sets
  dsp_set[0] = sets.set0;
  dsp_set[1] = sets.set1;
  foreach (dsp_set[index]) begin
    bank = '0;
    bank.coef = dsp_set[index].coef;
    bank.shape = dsp_set[index].shape;
    bank.mlse = dsp_set[index].mlse;
    bank.gear = dsp_set[index].gear;
    set_bank = bank_to_words(bank, VARIANT);
    set_ctrl = ctrl_to_words(dsp_set[index].ctrl);
    for (int word = 0; word < BANK_WORDS; word++) begin
      mismatches += reset_mismatch($sformatf("DSP set %0d bank", index), word, set_bank[word],
                                   spec_bank_word(word));
    end
    for (int word = 0; word < CTRL_WORDS; word++) begin
      mismatches += reset_mismatch($sformatf("DSP set %0d CTRL", index), word, set_ctrl[word],
                                   spec_ctrl_word(word));
    end
  end
  $display("reset table: %0d bank words, %0d CTRL words and two DSP sets compared, %0d differ",
           2 * BANK_WORDS, CTRL_WORDS, mismatches);
endtask

// ERROR RESPONSES
task automatic test_pslverr();
  /*verilator no_inline_task*/
  word_t data;
  word_t earlier;
  logic slverr;
  bit bank_select;
  bit first_bank;
  logic [ADDR_W-1:0] addr;

  // Unmapped words, read and write, with and without the low address bits
  for (int word = 0; word < 1024; word++) begin
    addr = ADDR_W'(4 * word);
    if (reg_kind(addr) == REG_KIND_UNMAPPED) begin
      read_reg(addr | ADDR_W'(word % 4), data);
      write_reg_strobe(addr, $urandom, 4'hf, slverr);
    end
  end

  // Read-only registers keep their value
  for (int word = 0; word < 64; word++) begin
    addr = ADDR_W'(4 * word);
    if (reg_kind(addr) == REG_KIND_RO) begin
      read_reg(addr, earlier);
      write_reg_strobe(addr, ~earlier, 4'hf, slverr);
      read_reg(addr, data);
      if (addr != REG_COMMIT_STATUS && data !== earlier)
        bench_error($sformatf("read-only 0x%03h changed by a write", addr));
    end
  end

  // Empty masks
  commit_write(5'b00000, 1'b0, slverr);
  write_reg_strobe(REG_COMMIT, 32'hffff_fee0, 4'hf, slverr);
  write_reg_strobe(REG_COMMIT, 32'h0000_001f, 4'b1110, slverr);

  // MLSE alone, refused in SR only
  commit_write(5'b00100, 1'b0, slverr);
  if ((VARIANT == VARIANT_SR) !== slverr) bench_error("MLSE-only COMMIT outcome wrong");
  if (!slverr) wait_commit_end(20.0);

  // Active bank, each bank in turn
  first_bank = free_bank();
  for (int index = 0; index < 2; index++) begin
    bank_select = (index == 0) ? first_bank : !first_bank;
    fill_bank(bank_select);
    commit_done(5'b00001, bank_select);
    write_reg_strobe(bank_addr(bank_select, 0), $urandom, 4'hf, slverr);
    if (slverr !== 1'b1)
      bench_error($sformatf("write to the active bank %0d accepted", bank_select));
    commit_write(5'b00010, bank_select, slverr);
    if (slverr !== 1'b1)
      bench_error($sformatf("COMMIT of the active bank %0d accepted", bank_select));
    if (slverr === 1'b0) wait_commit_end(20.0);
    commit_done(5'b10000, bank_select);
  end

  // Locks and a commit in flight, held by the sequencer
  dsp_wait(1);
  seq.sw_grant = 1'b0;
  fill_bank(!bank_select);
  commit_start(5'b10001, !bank_select);
  dsp_wait(20);
  write_reg_strobe(bank_addr(!bank_select, 3), $urandom, 4'hf, slverr);
  if (slverr !== 1'b1) bench_error("write to the locked bank accepted");
  write_reg_strobe(ctrl_addr(5), $urandom, 4'hf, slverr);
  if (slverr !== 1'b1) bench_error("write to the locked shadow accepted");
  commit_write(5'b00010, bank_select, slverr);
  commit_write(5'b10000, !bank_select, slverr);
  if (slverr !== 1'b1) bench_error("COMMIT in flight accepted");
  dsp_wait(1);
  seq.sw_grant = 1'b1;
  wait_commit_end(20.0);

  // A CTRL commit locks only the shadow
  dsp_wait(1);
  seq.sw_grant = 1'b0;
  commit_start(5'b10000, !model.active_bank);
  write_reg_strobe(bank_addr(!model.active_bank, 2), $urandom, 4'hf, slverr);
  if (slverr !== 1'b0) bench_error("bank write refused during a CTRL-only commit");
  write_reg_strobe(ctrl_addr(CTRL_ADAPT), $urandom, 4'hf, slverr);
  dsp_wait(1);
  seq.sw_grant = 1'b1;
  wait_commit_end(20.0);

  // DSP domain in reset
  dsp_wait(1);
  rst_dsp_n = 1'b0;
  pclk_wait(6);
  commit_write(5'b00001, !model.active_bank, slverr);
  if (slverr !== 1'b1) bench_error("COMMIT accepted in DSP reset");
  write_reg_strobe(REG_CMD, 32'h1, 4'hf, slverr);
  if (slverr !== 1'b1) bench_error("CMD accepted in DSP reset");
  write_reg_strobe(REG_HIST_ADDR, 32'h5, 4'hf, slverr);
  if (slverr !== 1'b1) bench_error("HIST_ADDR write accepted in DSP reset");
  dsp_wait(1);
  rst_dsp_n = 1'b1;

  // Flag handshake pending after each reset
  wait_ready(5.0);
  dsp_reset_then_access(4, 1'b1, REG_COMMIT, 32'h1, data, slverr);
  if (slverr !== 1'b1) bench_error("COMMIT accepted during the DSP flag handshake");
  dsp_reset_then_access(4, 1'b1, REG_CMD, 32'h1, data, slverr);
  if (slverr !== 1'b1) bench_error("CMD accepted during the DSP flag handshake");
  wait_ready(5.0);
  apb_reset_then_access(2, 1'b1, REG_COMMIT, 32'h1, data, slverr);
  if (slverr !== 1'b1) bench_error("COMMIT accepted during the APB flag handshake");
  apb_reset_then_access(3, 1'b1, REG_HIST_ADDR, 32'h7, data, slverr);
  if (slverr !== 1'b1) bench_error("HIST_ADDR write accepted during the APB flag handshake");
  wait_ready(5.0);
  commit_done(5'b00001, free_bank());
endtask

// COMMITS OF EVERY GROUP MASK
task automatic test_commit_groups();
  /*verilator no_inline_task*/
  bit bank_select;
  logic slverr;
  word_t data;
  int accepted;
  int flips;
  set_epoch(4);
  flips = model.flip_count;
  accepted = 0;
  upd_rate = 30;
  upd_stale = 10;
  for (int mask = 1; mask < (1 << GROUPS); mask++) begin
    bank_select = free_bank();
    fill_bank(bank_select);
    fill_shadow(4 + $urandom_range(1));
    commit_write(GROUPS'(mask), bank_select, slverr);
    if (slverr === 1'b0) begin
      accepted++;
      wait_commit_end(50.0);
      if (model.result != RESULT_DONE) bench_error($sformatf("mask 0x%02h not DONE", mask));
      read_reg(REG_IRQ_STATUS, data);
      if (!data[EV_COMMIT]) bench_error("IRQ_STATUS.COMMIT not set after a commit");
      write_reg(REG_IRQ_STATUS, 32'(1 << EV_COMMIT));
    end
  end
  upd_rate = 0;
  dsp_wait(4);
  if (model.flip_count - flips != accepted)
    bench_error($sformatf("%0d flips for %0d commits", model.flip_count - flips, accepted));
  if (accepted != ((VARIANT == VARIANT_SR) ? 30 : 31))
    bench_error($sformatf("%0d commits accepted", accepted));
endtask

// DRAIN
task automatic test_drain();
  /*verilator no_inline_task*/
  word_t data;
  realtime busy_low;
  bit bank_select;
  set_epoch(4);
  for (int round = 0; round < 4; round++) begin
    upd_rate = 100;
    upd_stale = (round % 2) ? 60 : 5;
    bank_select = free_bank();
    fill_bank(bank_select);
    commit_start(5'b01011, bank_select);
    busy_low = 0;
    for (int count = 0; count < 2000 && busy_low == 0; count++) begin
      read_reg(REG_COMMIT_STATUS, data);
      if (!data[0]) busy_low = $realtime;
    end
    if (!last_commit.flipped) bench_error("commit not flipped at the end of busy");
    else begin
      if (commit_ack_rise < last_commit.flip_time + (DRAIN_CYCLES - 0.5) * dsp_period)
        bench_error($sformatf(
                    "acknowledge %0.1f DSP cycles after the flip",
                    (commit_ack_rise - last_commit.flip_time) / dsp_period
                    ));
      if (busy_low > last_commit.flip_time + (DRAIN_CYCLES + 12) * dsp_period + 12 * apb_period)
        bench_error($sformatf(
                    "busy low %0.1f DSP cycles after the flip",
                    (busy_low - last_commit.flip_time) / dsp_period
                    ));
    end
    if (model.result != RESULT_DONE) bench_error("drain commit not DONE");
  end
  upd_rate = 0;
endtask

// TWO COMMITS BACK TO BACK
task automatic test_back_to_back();
  /*verilator no_inline_task*/
  logic slverr;
  int refused;
  stg_ctl_commit first;
  bit bank_select;
  set_epoch(5);
  for (int round = 0; round < 3; round++) begin
    bank_select = free_bank();
    fill_bank(bank_select);
    fill_bank(!bank_select);
    commit_start(5'b00011, bank_select);
    first   = last_commit;
    refused = 0;
    do begin
      commit_write(5'b00001, !bank_select, slverr);
      if (slverr) refused++;
    end while (slverr && refused < 5000);
    if (refused == 0) bench_error("second COMMIT accepted at once");
    if (!first.flipped) bench_error("second COMMIT accepted before the first flipped");
    wait_commit_end(50.0);
    if (model.result != RESULT_DONE) bench_error("second commit not DONE");
    if (first.flip_cycle >= last_commit.flip_cycle) bench_error("commits flipped out of order");

    // Same bank again right after: now active
    commit_write(5'b00001, !bank_select, slverr);
    if (slverr !== 1'b1) bench_error("COMMIT of the just activated bank accepted");
  end
endtask

// ADAPTATION UPDATES AT THE FLIP
task automatic test_upd_flip();
  /*verilator no_inline_task*/
  group_mask_t masks[8];
  bit bank_select;
  masks = '{5'b00001, 5'b00011, 5'b00010, 5'b10000, 5'b01000, 5'b10001, 5'b00001, 5'b11111};
  set_epoch(4);
  upd_rate  = 100;
  upd_stale = 20;
  foreach (masks[index]) begin
    bank_select = free_bank();
    upd_focus   = $urandom_range(ntaps(VARIANT) - 1);
    fill_bank(bank_select);
    fill_shadow(4);
    commit_done(masks[index], bank_select);
  end
  upd_rate  = 0;
  upd_focus = -1;
  dsp_wait(2);
  if (model.kept_updates == 0) bench_error("no update kept");
  if (model.stale_updates == 0) bench_error("no stale update");
  if (model.flip_updates == 0) bench_error("no update on a flip edge");
  if (committed_tap_updates == 0) bench_error("no update to a tap being committed");
endtask

// APB RESET OVER THE COPY
task automatic test_apb_reset_copy();
  /*verilator no_inline_task*/
  int overlaps;
  realtime reset_start;
  realtime reset_end;
  stg_ctl_commit record;
  bit bank_select;
  overlaps = 0;
  for (int round = 0; round < 12; round++) begin
    wait_epoch_phase(8, 8, 40);
    bank_select = free_bank();
    fill_bank(bank_select);
    commit_start(5'b00011, bank_select);
    record = last_commit;
    wait_request_seen(50);
    repeat (round % 6) @(posedge clk_dsp);
    @(posedge pclk);
    reset_start = $realtime;
    apb.presetn <= 1'b0;
    repeat (1 + round / 6) @(posedge pclk);
    apb.presetn <= 1'b1;
    reset_end = $realtime + apb_period;
    dsp_wait(600);
    if (record.flipped)
      bench_error($sformatf("commit flipped after an APB reset (round %0d)", round));
    if (record.copy_cycle >= 0 && record.copy_time >= reset_start &&
        record.copy_time <= reset_end + dsp_period)
      overlaps++;
    wait_ready(5.0);
  end
  if (overlaps == 0) bench_error("no APB reset overlapped a copy");
  commit_done(5'b00001, free_bank());
endtask

// DSP RESET ALONE
task automatic test_dsp_reset(bit mid_commit);
  /*verilator no_inline_task*/
  word_t data;
  logic slverr;
  bit bank_select;
  stg_ctl_commit record;
  int hold;

  // The configuration side knows of a DSP reset only SYNC_STAGES + 1 pclk edges after it, so
  // the reset is held at least that long before the access.
  hold = 10;
  while (hold * dsp_period < (SYNC_STAGES + 2) * apb_period) hold++;
  for (int round = 0; round < 6; round++) begin
    bank_select = free_bank();
    fill_bank(bank_select);
    commit_start(5'b00001, bank_select);
    record = last_commit;
    if (!mid_commit) wait_commit_end(50.0);
    else if (round % 2) begin
      wait_flipped(record, 2000);
      dsp_wait(5);
    end else begin
      wait_request_seen(50);
      dsp_wait(20);
    end
    case (round / 2)
      0: begin
        dsp_reset_then_access(hold, 1'b1, REG_COMMIT, 32'h1 | (32'(!bank_select) << 8), data,
                              slverr);
        if (slverr !== 1'b1) bench_error("COMMIT accepted in the first cycle after a DSP reset");
      end
      1: begin
        // A commit in flight stays busy until the DSP side refuses it
        dsp_reset_then_access(hold, 1'b0, REG_COMMIT_STATUS, '0, data, slverr);
        if (mid_commit) begin
          if (data[0] !== 1'b1 || data[3] !== 1'b0 || data[5] !== 1'b0)
            bench_error($sformatf(
                        "first cycle after a DSP reset: COMMIT_STATUS 0x%08h, expected busy, no active bank and not ready",
                        data
                        ));
        end else begin
          expect_status(data, 1'b0, RESULT_DONE, 1'b0, 1'b0, "first cycle after a DSP reset");
        end
      end
      default: begin
        // The committed bank stays locked until the commit in flight is answered
        dsp_reset_then_access(hold, 1'b1, bank_addr(bank_select, 0), 32'h0000_0155, data, slverr);
        if (mid_commit) begin
          if (slverr !== 1'b1)
            bench_error("write to the bank of a commit in flight accepted after a DSP reset");
        end else begin
          if (slverr !== 1'b0)
            bench_error("bank write refused in the first cycle after a DSP reset");
          model.bank[bank_select][0] = 32'h0000_0155 & bank_field_mask(VARIANT) [0];
        end
      end
    endcase
    if (mid_commit && record.flipped && round % 2 == 0) bench_error("aborted commit flipped");

    // Status after the handshake; banks keep their contents
    wait_ready(5.0);
    wait_commit_end(20.0);
    read_reg(REG_COMMIT_STATUS, data);
    expect_status(data, 1'b0, mid_commit ? RESULT_ABORTED : RESULT_DONE, 1'b0, 1'b1,
                  "after a DSP reset");
    for (int word = 0; word < BANK_WORDS; word++) read_reg(bank_addr(bank_select, word), data);
    commit_done(5'b00001, bank_select);
  end
endtask

// APB RESET ALONE
task automatic test_apb_reset(bit mid_commit);
  /*verilator no_inline_task*/
  word_t data;
  logic slverr;
  bit bank_select;
  stg_ctl_commit record;
  realtime seen_before;
  for (int round = 0; round < 6; round++) begin
    wait_epoch_phase(8, 8, 40);
    bank_select = free_bank();
    fill_bank(bank_select);
    commit_start(5'b00011, bank_select);
    record = last_commit;
    if (!mid_commit) wait_commit_end(50.0);
    else if (round % 2) begin
      wait_flipped(record, 2000);
      dsp_wait(3);
    end else begin
      wait_request_seen(50);
      dsp_wait(20);
    end
    seen_before = apb_seen_rise;
    case (round / 2)
      0: begin
        apb_reset_then_access(3, 1'b1, REG_COMMIT, 32'h1, data, slverr);
        if (slverr !== 1'b1) bench_error("COMMIT accepted in the first cycle after an APB reset");
      end
      1: begin
        apb_reset_then_access(3, 1'b0, REG_COMMIT_STATUS, '0, data, slverr);
        if (data !== '0)
          bench_error($sformatf("COMMIT_STATUS 0x%08h in the first cycle after an APB reset", data
                      ));
      end
      default: begin
        apb_reset_then_access(3, 1'b1, bank_addr(bank_select, 1), 32'h0000_01aa, data, slverr);
        if (slverr !== 1'b0)
          bench_error("bank write refused in the first cycle after an APB reset");
        model.bank[bank_select][1] = 32'h0000_01aa & bank_field_mask(VARIANT) [1];
      end
    endcase
    wait_ready(5.0);
    if (mid_commit && round % 2) begin
      // The flag is acknowledged only after the drain of the flipped commit
      if (apb_seen_rise == seen_before) bench_error("apb_rst_seen never rose");
      else if (apb_seen_rise < record.flip_time + DRAIN_CYCLES * dsp_period)
        bench_error("APB reset acknowledged before the drain ended");
    end
    dsp_wait(600);
    if (mid_commit && round % 2 == 0 && record.flipped) bench_error("cancelled commit flipped");
    read_reg(REG_COMMIT_STATUS, data);
    expect_status(data, 1'b0, RESULT_NONE, 1'b0, 1'b1, "after an APB reset");
    for (int word = 0; word < BANK_WORDS; word++) read_reg(bank_addr(bank_select, word), data);
    fill_bank(bank_select);
    commit_done(5'b00001, bank_select);
  end
endtask

// COMMIT WITH PCLK STOPPED
task automatic test_pclk_stop_commit();
  /*verilator no_inline_task*/
  realtime stopped;
  bit bank_select;
  set_epoch(6);
  for (int round = 0; round < 3; round++) begin
    bank_select = free_bank();
    fill_bank(bank_select);
    commit_start(5'b01001, bank_select);
    pclk_run = 1'b0;
    stopped  = $realtime;
    wait_flipped(last_commit, 3000);
    if (last_commit.flip_time < stopped) bench_error("flip before pclk stopped");
    dsp_wait(DRAIN_CYCLES + 40 + 50 * round);
    if (cdc.commit_ack !== 1'b1 || cdc.commit_result !== RESULT_DONE)
      bench_error("commit not acknowledged DONE while pclk is stopped");
    pclk_run = 1'b1;
    wait_commit_end(20.0);
    if (model.result != RESULT_DONE) bench_error("commit not DONE after pclk returned");
  end
endtask

// EVENTS WITH PCLK STOPPED
task automatic test_pclk_stop_events();
  /*verilator no_inline_task*/
  word_t data;
  logic [EVENTS-1:0] expected;
  expected = (1 << EV_LOS) | (1 << EV_PRBS);
  write_reg(REG_IRQ_ENABLE, 32'(expected));
  read_reg(REG_IRQ_STATUS, data);
  if (data != 0 || irq !== 1'b0) bench_error("interrupt pending before the events");
  pclk_run = 1'b0;
  dsp_wait(10);
  pulse_event(EV_LOS - 1);
  dsp_wait(30);
  pulse_event(EV_PRBS - 1);
  dsp_wait(30);
  pulse_event(EV_LOS - 1);
  dsp_wait(200);
  if (irq !== 1'b0) bench_error("irq changed while pclk is stopped");
  pclk_run = 1'b1;
  pclk_wait(10);
  if (irq !== 1'b1) bench_error("irq not raised when pclk returned");
  read_reg(REG_IRQ_STATUS, data);
  if (data[EVENTS-1:0] !== expected)
    bench_error($sformatf("IRQ_STATUS 0x%02h, expected 0x%02h", data[EVENTS-1:0], expected));
  write_reg(REG_IRQ_STATUS, 32'(expected));
  wait_clear_done(EV_LOS - 1);
  wait_clear_done(EV_PRBS - 1);
  read_reg(REG_IRQ_STATUS, data);
  if (data[EVENTS-1:0] !== 0) bench_error("IRQ_STATUS not cleared");
  if (cdc.event_level[EV_LOS-1] !== 1'b0 || cdc.event_level[EV_PRBS-1] !== 1'b0)
    bench_error("DSP sticky events not cleared");
  pclk_wait(2);
  if (irq !== 1'b0) bench_error("irq still high after the clear");
endtask

// INTERRUPT SET AND CLEAR ON ONE CYCLE
task automatic test_irq_set_clear();
  /*verilator no_inline_task*/
  word_t data;
  int dsp_hits;
  int apb_hits;
  longint pulse_edge;
  longint ack_edge;
  longint write_edge;
  int rises;
  bit fell_after;
  write_reg(REG_IRQ_ENABLE, 32'h7e);

  // DSP side: event pulse around the edge where the clear arrives
  dsp_hits = 0;
  for (int round = 0; round < 16; round++) begin
    pulse_event(EV_LOS - 1);
    pclk_wait(8);
    read_reg(REG_IRQ_STATUS, data);
    if (!data[EV_LOS]) bench_error("LOS not set");
    fork
      write_reg(REG_IRQ_STATUS, 32'(1 << EV_LOS));
      begin
        while (cdc.clear_req[EV_LOS-1] !== 1'b1) @(negedge clk_dsp);
        repeat (round % 8) @(posedge clk_dsp);
        #(REQUEST_SKEW);
        pulse_event(EV_LOS - 1);
      end
    join
    wait_clear_done(EV_LOS - 1);
    pulse_edge = event_edges[EV_LOS-1][$];
    ack_edge   = clear_ack_rise_edges[EV_LOS-1].size() ? clear_ack_rise_edges[EV_LOS-1][$] : -1;
    fell_after = 0;
    foreach (level_fall_edges[EV_LOS-1][index]) begin
      if (level_fall_edges[EV_LOS-1][index] > pulse_edge) fell_after = 1;
    end
    read_reg(REG_IRQ_STATUS, data);
    if (!fell_after && !data[EV_LOS])
      bench_error(
          $sformatf(
          "event at DSP edge %0d lost to the clear acknowledged at %0d", pulse_edge, ack_edge));
    if (ack_edge >= 0 && pulse_edge >= ack_edge - 1 && pulse_edge <= ack_edge + 1) dsp_hits++;
    if (data[EV_LOS]) begin
      write_reg(REG_IRQ_STATUS, 32'(1 << EV_LOS));
      wait_clear_done(EV_LOS - 1);
    end
  end
  if (dsp_hits == 0) bench_error("no event pulse met the clear edge");

  // APB side: W1C on the cycle the bit is raised
  apb_hits = 0;
  for (int round = 0; round < 30; round++) begin
    read_reg(REG_IRQ_STATUS, data);
    if (data[EV_PRBS]) bench_error("PRBS set before the round");
    rises = irq_rise_pclk.size();
    fork
      pulse_event(EV_PRBS - 1);
      begin
        pclk_wait(round % 10);
        write_reg(REG_IRQ_STATUS, 32'(1 << EV_PRBS));
      end
    join
    write_edge = write_edges[$];
    wait_clear_done(EV_PRBS - 1);
    read_reg(REG_IRQ_STATUS, data);
    if (irq_rise_pclk.size() > rises && write_edge == irq_rise_pclk[rises] - 1) begin
      apb_hits++;
      if (!data[EV_PRBS]) bench_error("W1C on the cycle PRBS was raised cleared it");
      if (irq !== 1'b1) bench_error("irq low after the set won over the clear");
    end
    if (data[EV_PRBS]) begin
      write_reg(REG_IRQ_STATUS, 32'(1 << EV_PRBS));
      wait_clear_done(EV_PRBS - 1);
    end
  end
  if (apb_hits == 0) bench_error("no W1C met the cycle its bit was raised");
endtask

// EVENT AFTER A W1C, PCLK STOPPED OR SLOW
// The clear acts on the last edge of the free span of the specification, or one edge later when
// the first synchronizer stage misses, so an event sampled after the span must be seen and one
// sampled before its last edge must be cleared.
task automatic test_pclk_stop_clear();
  /*verilator no_inline_task*/
  localparam int FIRST_KEPT = IRQ_CLEAR_FREE_EDGES + 1;
  localparam int LAST_CLEARED = IRQ_CLEAR_FREE_EDGES - 1;
  localparam int unsigned RESTART_CYCLES = 60;
  localparam logic [EVENTS-1:0] PRBS_BIT = EVENTS'(1 << EV_PRBS);
  word_t data;
  longint write_dsp_edges;
  longint offset;
  int pulses;
  int kept;
  int cleared;
  write_reg(REG_IRQ_ENABLE, 32'(PRBS_BIT));
  kept = 0;
  cleared = 0;

  for (int stop = 1; stop >= 0; stop--) begin
    for (int delay = 0; delay < 47; delay++) begin
      pulse_event(EV_PRBS - 1);
      pclk_wait(8);
      read_reg(REG_IRQ_STATUS, data);
      if (data[EVENTS-1:0] !== PRBS_BIT)
        bench_error($sformatf("IRQ_STATUS 0x%02h before the W1C", data[EVENTS-1:0]));

      // W1C, pclk stopped on the first pass
      write_reg(REG_IRQ_STATUS, 32'(PRBS_BIT));
      if (stop) pclk_run = 1'b0;
      write_dsp_edges = dsp_edges - ((dsp_edge_time == $realtime) ? 1 : 0);
      pulses = event_edges[EV_PRBS-1].size();

      dsp_wait(delay);
      pulse_event(EV_PRBS - 1);
      while (dsp_edges < write_dsp_edges + RESTART_CYCLES) dsp_wait(1);
      pclk_run = 1'b1;
      if (event_edges[EV_PRBS-1].size() != pulses + 1) bench_error("PRBS pulse not sampled");
      offset = event_edges[EV_PRBS-1][$] - write_dsp_edges;

      // Two reads after the clear handshake, then the irq
      pclk_wait(60);
      read_reg(REG_IRQ_STATUS, data);
      if (offset >= FIRST_KEPT && data[EV_PRBS] !== 1'b1)
        bench_error($sformatf(
                    "PRBS event on DSP edge %0d after the W1C lost (pclk %s)",
                    offset,
                    stop ? "stopped" : "running"
                    ));
      if (offset <= LAST_CLEARED && data[EV_PRBS] !== 1'b0)
        bench_error($sformatf("PRBS event on DSP edge %0d after the W1C not cleared", offset));
      pclk_wait(400);
      read_reg(REG_IRQ_STATUS, data);
      if (offset >= FIRST_KEPT && (data[EV_PRBS] !== 1'b1 || irq !== 1'b1))
        bench_error($sformatf(
                    "PRBS event on DSP edge %0d after the W1C gone 460 cycles later", offset));
      if (offset >= FIRST_KEPT) kept++;
      if (offset <= LAST_CLEARED) cleared++;

      if (data[EV_PRBS]) begin
        write_reg(REG_IRQ_STATUS, 32'(PRBS_BIT));
        wait_clear_done(EV_PRBS - 1);
      end
      if (cdc.event_level[EV_PRBS-1] !== 1'b0) bench_error("PRBS sticky after the last clear");
    end
  end
  if (kept == 0 || cleared == 0) bench_error("the delays met neither side of the clear edge");
endtask

localparam int W1C_STOP_SPAN = 47;
localparam int W1C_RUN_SPAN = 40;
localparam int W1C_RESTART = 60;  // DSP edges from the W1C edge to the pclk restart
localparam int W1C_FIRST_READ = 60;  // pclk edges after the restart
localparam int W1C_LAST_READ = 460;

// Pulse of one event sampled by the given DSP edge. The pulse is driven directly, after the
// bench's own drive of the cycle before, so that a pulse on the next edge can still be made.
task automatic pulse_event_on(int index, longint target);
  /*verilator no_inline_task*/
  realtime elapsed;
  while (dsp_edges < target - 1) dsp_wait(1);
  elapsed = $realtime - dsp_edge_time;
  if (elapsed < realtime'(DRIVE_SKEW + 3)) #(realtime'(DRIVE_SKEW + 3) - elapsed);
  if (dsp_edges != target - 1)
    bench_error($sformatf("DSP edge %0d passed before the pulse", target));
  event_pulse[index] = 1'b1;
  dsp_wait(1);
endtask

task automatic w1c_read_check(int bit_index, int delay, bit must_set, string when,
                              output word_t data);
  /*verilator no_inline_task*/
  read_reg(REG_IRQ_STATUS, data);
  if ($isunknown(data[EVENTS-1:0]) || $isunknown(irq))
    bench_error($sformatf("d %0d, %s: IRQ_STATUS 0x%02h, irq %b unknown", delay, when,
                          data[EVENTS-1:0], irq));
  else if ((data[EVENTS-1:0] & ~(EVENTS'(1) << bit_index)) != 0)
    bench_error($sformatf("d %0d, %s: IRQ_STATUS 0x%02h has bits other than %0d", delay, when,
                          data[EVENTS-1:0], bit_index));
  else if (must_set && !data[bit_index])
    bench_error($sformatf("event %0d at d %0d lost, IRQ_STATUS 0x%02h %s", bit_index, delay,
                          data[EVENTS-1:0], when));
  else if (irq !== data[bit_index])
    bench_error($sformatf("d %0d, %s: irq %b with IRQ_STATUS 0x%02h", delay, when, irq,
                          data[EVENTS-1:0]));
endtask

// One event, its W1C, and the same event again on the DSP edge delay after the W1C edge
task automatic w1c_round(int bit_index, int delay, bit stop, output bit kept);
  /*verilator no_inline_task*/
  word_t   data;
  word_t   last;
  longint  write_dsp;
  longint  restart_pclk;
  realtime write_time;

  // Clean start
  wait_clear_done(bit_index - 1);
  read_reg(REG_IRQ_STATUS, data);
  if (data[EVENTS-1:0] !== '0)
    bench_error($sformatf("d %0d: IRQ_STATUS 0x%02h before the round", delay, data[EVENTS-1:0]));

  // First event
  pulse_event(bit_index - 1);
  pclk_wait(10);
  read_reg(REG_IRQ_STATUS, data);
  if (data[EVENTS-1:0] !== EVENTS'(1) << bit_index)
    bench_error($sformatf("d %0d: first event gives IRQ_STATUS 0x%02h", delay, data[EVENTS-1:0]));

  // W1C, then pclk stops after its access phase
  write_reg(REG_IRQ_STATUS, 32'(1) << bit_index);
  if (stop) pclk_run = 1'b0;
  write_time = $realtime;
  write_dsp  = dsp_edges;
  if (dsp_edge_time == write_time) bench_error("W1C edge meets a DSP edge");

  // Second event, then pclk back
  pulse_event_on(bit_index - 1, write_dsp + longint'(delay));
  while (dsp_edges < write_dsp + W1C_RESTART) dsp_wait(1);
  if (event_edges[bit_index-1][$] != write_dsp + longint'(delay))
    bench_error($sformatf("second event on DSP edge %0d after the W1C, %0d wanted",
                          event_edges[bit_index-1][$] - write_dsp, delay));
  if (stop && pclk_edges != write_edges[$])
    bench_error($sformatf("pclk made %0d edges while stopped", pclk_edges - write_edges[$]));
  pclk_run = 1'b1;
  restart_pclk = pclk_edges;

  // Two reads, which must agree because nothing else sets or clears the bit
  while (pclk_edges < restart_pclk + W1C_FIRST_READ) @(posedge pclk);
  w1c_read_check(bit_index, delay, delay > IRQ_CLEAR_FREE_EDGES, "at the first read", data);
  while (pclk_edges < restart_pclk + W1C_LAST_READ) @(posedge pclk);
  w1c_read_check(bit_index, delay, delay > IRQ_CLEAR_FREE_EDGES, "at the second read", last);
  if (last[EVENTS-1:0] !== data[EVENTS-1:0])
    bench_error($sformatf("d %0d: IRQ_STATUS 0x%02h, then 0x%02h with no event or W1C", delay,
                          data[EVENTS-1:0], last[EVENTS-1:0]));
  kept = last[bit_index];

  // Back to clean
  if (last[bit_index]) write_reg(REG_IRQ_STATUS, 32'(1) << bit_index);
  wait_clear_done(bit_index - 1);
  read_reg(REG_IRQ_STATUS, data);
  if (data[EVENTS-1:0] !== '0)
    bench_error($sformatf("d %0d: IRQ_STATUS 0x%02h after the final W1C", delay, data[EVENTS-1:0]));
endtask

// Every event that crosses from the DSP side, unless +W1C_EVENTS gives a mask of IRQ_STATUS bits
task automatic test_w1c_pclk(bit stop);
  /*verilator no_inline_task*/
  int span;
  int mask;
  bit kept;
  string lost;
  int lost_count;
  span = stop ? W1C_STOP_SPAN : W1C_RUN_SPAN;
  if (!$value$plusargs("W1C_EVENTS=%h", mask)) mask = 32'h7e;
  write_reg(REG_IRQ_ENABLE, 32'h7f);
  for (int bit_index = EV_LOS; bit_index < EVENTS; bit_index++) begin
    if (!mask[bit_index]) continue;
    lost = "";
    lost_count = 0;
    for (int delay = 1; delay <= span; delay++) begin
      w1c_round(bit_index, delay, stop, kept);
      if (!kept) begin
        lost = {lost, $sformatf(" %0d", delay)};
        lost_count++;
      end
    end
    $display("event %0d, pclk %s: lost at d =%s (%0d of %0d)", bit_index,
             stop ? "stopped" : "running", lost_count ? lost : " none", lost_count, span);
  end
endtask

// SNAPSHOT
task automatic test_snapshot();
  /*verilator no_inline_task*/
  logic [31:0] first;
  logic [31:0] last;
  logic [31:0] count;
  logic [31:0] again;
  word_t data;
  for (int round = 0; round < 4; round++) begin
    first = status_count;
    write_reg(REG_CMD, 32'(1 << CMD_SNAPSHOT));
    if (round == 2) begin
      pclk_run = 1'b0;
      dsp_wait(100);
      pclk_run = 1'b1;
    end
    wait_cmd_idle(CMD_SNAPSHOT);
    last = status_count;
    read_reg(REG_CMD_STATUS, data);
    if (!data[8]) bench_error("CMD_STATUS does not show the completed snapshot");
    read_snapshot(count);
    if (count < first || count > last)
      bench_error($sformatf(
                  "snapshot of count %0d outside the window %0d to %0d", count, first, last));
    if (model.snap_state != 1 || count !== model.snap_count)
      bench_error($sformatf("snapshot of count %0d, the model took %0d", count, model.snap_count));
    dsp_wait(40);
    read_snapshot(again);
    if (again !== count) bench_error("snapshot registers changed without a snapshot");
  end
endtask

// COMMANDS
task automatic test_cmd();
  /*verilator no_inline_task*/
  logic slverr;
  int   earlier[CMDS];
  for (int command = 0; command < CMDS; command++) begin
    earlier = cmd_pulses;
    write_reg(REG_CMD, 32'(1 << command));
    write_reg_strobe(REG_CMD, 32'(1 << command), 4'hf, slverr);
    if (slverr !== 1'b1) bench_error($sformatf("CMD %0d accepted while busy", command));
    wait_cmd_idle(command);
    dsp_wait(4);
    if (command != CMD_SNAPSHOT && cmd_pulses[command] != earlier[command] + 1)
      bench_error($sformatf(
                  "command %0d gave %0d pulses", command, cmd_pulses[command] - earlier[command]));
  end
  earlier = cmd_pulses;
  write_reg(REG_CMD, 32'h1d);
  write_reg(REG_CMD, 32'h0);
  for (int command = 0; command < CMDS; command++) wait_cmd_idle(command);
  dsp_wait(4);
  for (int command = 0; command < CMDS; command++) begin
    if (command != CMD_SNAPSHOT && cmd_pulses[command] != earlier[command] + 1)
      bench_error(
          $sformatf(
          "command %0d gave %0d pulses in a group", command, cmd_pulses[command] - earlier[command]
          ));
  end

  // Strobe 0 counts as no command
  earlier = cmd_pulses;
  write_reg_strobe(REG_CMD, 32'h1f, 4'b1110, slverr);
  dsp_wait(30);
  if (cmd_pulses != earlier) bench_error("CMD with byte 0 not strobed started a command");
endtask

// HISTOGRAM READOUT
task automatic test_hist();
  /*verilator no_inline_task*/
  logic slverr;
  word_t data;
  logic [8:0] bin;
  for (int round = 0; round < 8; round++) begin
    hist_latency = 1 + round % 3;
    bin = 9'($urandom);
    write_reg(REG_HIST_ADDR, 32'(bin));
    write_reg_strobe(REG_HIST_ADDR, 32'(~bin), 4'hf, slverr);
    if (slverr !== 1'b1) bench_error("HIST_ADDR write accepted while a read is busy");
    wait_hist_done();
    if (hist_request_addr !== bin)
      bench_error($sformatf("RAM read of bin %0d for HIST_ADDR %0d", hist_request_addr, bin));
    read_reg(REG_HIST_ADDR, data);
  end
  hist_latency = 1;
endtask

// DSP RESET WITH A COMMIT IN FLIGHT
task automatic test_dsp_reset_inflight();
  /*verilator no_inline_task*/
  word_t data;
  bit bank_select;
  stg_ctl_commit record;
  for (int round = 0; round < 6; round++) begin
    bank_select = free_bank();
    fill_bank(bank_select);
    commit_start(5'b00001, bank_select);
    record = last_commit;
    wait_request_seen(50);
    if (round >= 4) begin
      wait_flipped(record, 2000);
      dsp_wait(2 + round);
    end else dsp_wait(3 + 7 * round);
    if (round % 2 == 0) pclk_run = 1'b0;
    dsp_reset_pulse(1);
    dsp_wait(600);
    pclk_run = 1'b1;
    if (record.flipped && round < 4) bench_error("commit flipped after a DSP reset");
    wait_commit_end(20.0);
    if (model.result != RESULT_ABORTED) bench_error("commit not ABORTED after a DSP reset");
    read_reg(REG_COMMIT_STATUS, data);
    if (data[3]) bench_error("a bank is active after a DSP reset");
    wait_ready(5.0);
    commit_done(5'b00001, bank_select);
  end
endtask

// APB RESET WITH A COPY WAITING FOR A FAR BOUNDARY
task automatic test_apb_reset_far_epoch();
  /*verilator no_inline_task*/
  logic slverr;
  stg_ctl_commit first;
  int tries;
  bit bank_select;
  fill_shadow(15);
  commit_done(5'b10000, 1'b0);
  bank_select = free_bank();
  fill_bank(bank_select);
  commit_start(5'b00001, bank_select);
  first = last_commit;
  wait_copied(first, 200);
  dsp_wait(COPY_WAIT + 4);
  apb_reset_pulse(1);
  wait_ready(5.0);
  bank_select = $urandom_range(1);
  fill_bank(bank_select);
  tries = 0;
  do begin
    commit_write(5'b00001, bank_select, slverr);
    tries++;
  end while (slverr && tries < 50);
  if (slverr) bench_error("COMMIT after the APB reset refused while ready");
  wait_commit_end(250.0);
  if (first.flipped) bench_error("commit cancelled by the APB reset flipped");
  if (model.result != RESULT_DONE) bench_error("commit after the APB reset not DONE");
endtask

// SEQUENCER PORT
task automatic test_seq_grant();
  /*verilator no_inline_task*/
  word_t data;
  set_epoch(4);
  for (int round = 0; round < 3; round++) begin
    dsp_wait(1);
    seq.sw_grant = 1'b0;
    fill_bank(free_bank());
    commit_start(5'b00001, free_bank());
    dsp_wait(200);
    if (last_commit.flipped) bench_error("commit flipped without a grant");
    if (seq.sw_pending !== 1'b1) bench_error("sw_pending low while a commit waits");
    seq.sw_grant = 1'b1;
    wait_commit_end(20.0);
    if (model.result != RESULT_DONE) bench_error("granted commit not DONE");
    dsp_wait(4);
    if (seq.sw_pending !== 1'b0) bench_error("sw_pending high with no commit");
  end
endtask

task automatic test_seq_abort();
  /*verilator no_inline_task*/
  for (int round = 0; round < 4; round++) begin
    wait_epoch_phase(8, 8, 40);
    fill_bank(free_bank());
    commit_start(5'b00011, free_bank());
    wait_request_seen(50);
    if (round % 2) wait_copied(last_commit, 100);
    else dsp_wait(1);
    dsp_wait(3);
    seq.sw_abort = 1'b1;
    model.sequencer_abort();
    dsp_wait(1);
    seq.sw_abort = 1'b0;
    wait_commit_end(20.0);
    if (model.result != RESULT_ABORTED) bench_error("commit not ABORTED by the sequencer");
    if (last_commit.flipped) bench_error("aborted commit flipped");
    commit_done(5'b00001, free_bank());
  end
endtask

task automatic test_seq_commit();
  /*verilator no_inline_task*/
  stg_ctl_commit record;
  gear_grp_t gear;
  longint done_edge;
  int done_count;
  set_epoch(4);
  for (int round = 0; round < 3; round++) begin
    gear = gear_grp_t'({$urandom, $urandom});
    dsp_wait(1);
    seq.sw_grant = 1'b0;
    seq.seq_mask = (VARIANT == VARIANT_LR && round == 1) ? 5'b01100 : 5'b01000;
    seq.seq_gear = gear;
    seq.seq_mlse_en = 1'b1;
    seq.seq_req = 1'b1;
    record = model.sequencer_commit(seq.seq_mask, gear, 1'b1);
    done_count = seq_done_edges.size();

    // A software commit waits for the sequencer
    if (round == 2) begin
      fill_bank(free_bank());
      commit_start(5'b00001, free_bank());
    end
    for (int count = 0; count < 2000 && seq_done_edges.size() == done_count; count++) dsp_wait(1);
    if (seq_done_edges.size() != done_count + 1) bench_error("seq_done not one pulse");
    if (!record.flipped) bench_error("sequencer commit did not flip");
    else if (seq_done_edges.size() > done_count) begin
      done_edge = seq_done_edges[done_count];
      if (done_edge < record.flip_cycle + DRAIN_CYCLES) bench_error("seq_done before the drain");
    end
    seq.seq_req  = 1'b0;
    record.ended = 1;
    dsp_wait(2);
    seq.sw_grant = 1'b1;
    if (round == 2) begin
      wait_commit_end(20.0);
      if (model.result != RESULT_DONE) bench_error("software commit after the sequencer not DONE");
    end
  end
endtask

// RANDOM TRAFFIC
task automatic test_random();
  /*verilator no_inline_task*/
  int steps;
  int choice;
  word_t data;
  logic slverr;
  logic [ADDR_W-1:0] addr;
  logic [31:0] count;
  if (!$value$plusargs("STEPS=%d", steps)) steps = 400;
  set_epoch(4);
  upd_rate  = 20;
  upd_stale = 10;
  for (int step = 0; step < steps; step++) begin
    choice = $urandom_range(99);
    if (trace) $display("[%0t] random step %0d choice %0d", $realtime, step, choice);
    if (choice < 22) begin
      addr = ($urandom_range(3) == 0) ? ADDR_W'($urandom) : ADDR_W'(4 * $urandom_range(160));
      read_reg(addr, data);
    end else if (choice < 42) begin
      addr = ($urandom_range(2) == 0) ? ctrl_addr($urandom_range(CTRL_WORDS - 1)) :
          bank_addr($urandom_range(1), $urandom_range(BANK_WORDS - 1));
      data = $urandom;
      if (addr == ctrl_addr(CTRL_EPOCH)) data[3:0] = 4'(4 + $urandom_range(2));
      write_reg_strobe(addr, data, 4'($urandom), slverr);
    end else if (choice < 52) begin
      read_reg(REG_COMMIT_STATUS, data);
      commit_write(GROUPS'($urandom_range(1, 31)), ($urandom_range(3
                   ) == 0) ? 1'($urandom) : free_bank(), slverr);
    end else if (choice < 56) begin
      write_reg(($urandom_range(1) == 0) ? REG_IRQ_ENABLE : REG_IRQ_STATUS, $urandom);
    end else if (choice < 60) begin
      write_reg_strobe(REG_CMD, 32'($urandom_range(31)) & ~32'(1 << CMD_SNAPSHOT), 4'hf, slverr);
    end else if (choice < 63) begin
      write_reg_strobe(REG_HIST_ADDR, $urandom, 4'hf, slverr);
    end else if (choice < 72) begin
      dsp_wait($urandom_range(1, 300));
    end else if (choice < 75) begin
      apb_reset_pulse($urandom_range(1, 4));
      hist_busy_possible = 0;
    end else if (choice < 78) begin
      dsp_reset_pulse($urandom_range(1, 12));
    end else if (choice < 82) begin
      pclk_run = 1'b0;
      for (int count = $urandom_range(2); count >= 0; count--) begin
        dsp_wait($urandom_range(10, 150));
        pulse_event($urandom_range(DSP_EVENTS - 1));
      end
      pclk_run = 1'b1;
    end else if (choice < 88) begin
      pulse_event($urandom_range(DSP_EVENTS - 1));
    end else if (choice < 96) begin
      read_reg(REG_COMMIT_STATUS, data);
    end else if (model.ready_sure()) begin
      write_reg_strobe(REG_CMD, 32'(1 << CMD_SNAPSHOT), 4'hf, slverr);
      if (slverr === 1'b0) begin
        wait_cmd_idle(CMD_SNAPSHOT);
        read_snapshot(count);
        if (count !== model.snap_count)
          bench_error($sformatf("snapshot of count %0d, the model took %0d", count, model.snap_count
                      ));
      end
    end
  end

  // Settle, then one commit must still complete
  upd_rate = 0;
  pclk_run = 1'b1;
  dsp_wait(1000);
  wait_ready(10.0);
  wait_commit_end(250.0);
  fill_bank(free_bank());
  commit_done(5'b00001, free_bank());
  $display("random: %0d commits done, %0d aborted, %0d flips", model.done_count,
           model.aborted_count, model.flip_count);
endtask

// RESETS CLOSE TOGETHER
// Outcome of a START that software saw accepted: served once, or answered as not served
// with no pulse after the last DSP reset. Returns the not-served bit.
task automatic check_start_outcome(input int pulses_before, input int pulses_at_reset,
                                   output bit not_served);
  /*verilator no_inline_task*/
  word_t data;
  wait_cmd_idle(CMD_START);
  read_reg(REG_CMD_STATUS, data);
  not_served = data[16];
  dsp_wait(4);
  if (cmd_pulses[CMD_START] - pulses_before > 1)
    bench_error($sformatf("START served %0d times", cmd_pulses[CMD_START] - pulses_before));
  if (!not_served && cmd_pulses[CMD_START] - pulses_at_reset != 1)
    bench_error("START answered as served without a pulse after the last DSP reset");
  if (not_served && cmd_pulses[CMD_START] != pulses_at_reset)
    bench_error("START answered as not served but pulsed after the last DSP reset");
endtask

// Two one-cycle DSP resets a synchronizer delay apart, with START written between them. The
// DSP side is in WAIT throughout, so a START that the configuration side accepted is
// answered as not served.
task automatic test_dsp_reset_twice_start();
  /*verilator no_inline_task*/
  logic slverr;
  int   pulses_before;
  int   pulses_at_reset;
  int   accepted;
  bit   not_served;
  accepted = 0;
  for (int round = 0; round < 12; round++) begin
    wait_ready(5.0);
    pulses_before = cmd_pulses[CMD_START];
    fork
      begin
        @(posedge pclk);
        dsp_wait(round % 2);
        dsp_reset_pulse(1);
        for (int count = 0; count < 3 && cdc.cmd_req[CMD_START] !== 1'b1; count++) dsp_wait(1);
        dsp_wait(round / 4);
        dsp_reset_pulse(1);
        pulses_at_reset = cmd_pulses[CMD_START];
      end
      write_reg_strobe(REG_CMD, 32'(1 << CMD_START), 4'hf, slverr);
    join
    if (slverr === 1'b0) begin
      accepted++;
      check_start_outcome(pulses_before, pulses_at_reset, not_served);
      if (!not_served) bench_error("START raised between two DSP resets was served");
    end
    wait_ready(5.0);
    pulses_before = cmd_pulses[CMD_START];
    write_reg(REG_CMD, 32'(1 << CMD_START));
    check_start_outcome(pulses_before, pulses_before, not_served);
    if (not_served) bench_error("START after the recovery answered as not served");
  end
  if (accepted == 0) bench_error("no START was accepted between the two DSP resets");
endtask

// The same for a commit, which ends ABORTED without a flip and leaves no bank active
task automatic test_dsp_reset_twice_commit();
  /*verilator no_inline_task*/
  logic slverr;
  word_t data;
  bit bank_select;
  int accepted;
  stg_ctl_commit record;
  accepted = 0;
  for (int round = 0; round < 12; round++) begin
    wait_ready(5.0);
    bank_select = free_bank();
    fill_bank(bank_select);
    record = null;
    last_commit = null;
    fork
      begin
        @(posedge pclk);
        dsp_wait(round % 2);
        dsp_reset_pulse(1);
        for (int count = 0; count < 3 && cdc.commit_req !== 1'b1; count++) dsp_wait(1);
        dsp_wait(round / 4);
        dsp_reset_pulse(1);
      end
      commit_write(5'b00001, bank_select, slverr);
    join
    if (slverr === 1'b0) begin
      accepted++;
      record = last_commit;
      wait_commit_end(20.0);
      if (model.result != RESULT_ABORTED)
        bench_error("commit raised between two DSP resets did not end ABORTED");
      if (record != null && record.flipped)
        bench_error("commit raised between two DSP resets flipped");
      read_reg(REG_COMMIT_STATUS, data);
      if (data[3]) bench_error("a bank is active after two DSP resets");
    end
    wait_ready(5.0);
    commit_done(5'b00001, bank_select);
  end
  if (accepted == 0) bench_error("no COMMIT was accepted between the two DSP resets");
endtask

// APB resets while the DSP flag is raised. Once COMMIT_STATUS.ready is 1, START is served.
task automatic test_apb_reset_dsp_handshake();
  /*verilator no_inline_task*/
  int pulses_before;
  bit not_served;
  for (int round = 0; round < 8; round++) begin
    wait_ready(5.0);
    dsp_reset_pulse(1);
    for (int count = 0; count < 100 && cdc.dsp_rst_flag !== 1'b1; count++) dsp_wait(1);
    if (cdc.dsp_rst_flag !== 1'b1) bench_error("DSP flag not raised after a DSP reset");
    dsp_wait(round % 4);
    apb_reset_pulse(1 + round % 2);
    if (round >= 4) begin
      pclk_wait(2 + round % 3);
      apb_reset_pulse(2);
    end
    wait_ready(5.0);
    pulses_before = cmd_pulses[CMD_START];
    write_reg(REG_CMD, 32'(1 << CMD_START));
    check_start_outcome(pulses_before, pulses_before, not_served);
    if (not_served) bench_error("START written with ready at 1 answered as not served");
  end
endtask

// Two APB resets a synchronizer delay or more apart, from the third block of rounds with a
// DSP reset between them, then a commit once ready reads 1. The ready bit may fall once more
// after its first rise, and commit_start then retries.
task automatic test_apb_reset_twice_commit();
  /*verilator no_inline_task*/
  bit bank_select;
  for (int round = 0; round < 48; round++) begin
    wait_ready(5.0);
    dsp_wait(round % 5);
    fork
      begin
        apb_reset_pulse(1 + round % 2);
        pclk_wait(SYNC_STAGES + round % 4);
        apb_reset_pulse(1 + (round / 8) % 2);
      end
      if (round >= 16) begin
        dsp_wait(round % 3);
        dsp_reset_pulse(1);
      end
    join
    wait_ready(5.0);
    bank_select = free_bank();
    fill_bank(bank_select);
    commit_done(5'b00001, bank_select);
  end
  $display("ready fell again after its first rise %0d times", ready_refalls);
endtask

// TWO APB RESETS AND A FORGOTTEN START
// Steps 0 to 36 of the regs_cdc_answers_bmc counterexample (design review, Findings of the
// regs_cdc proofs), one character a step. An edge samples the levels of the step before.
localparam string REPLAY_PCLK = "0101010100011010101010101010101010101";
localparam string REPLAY_CLK_DSP = "1101011010101010101110101101000001000";
localparam string REPLAY_PRESETN = "0010101000100101010110011101011101010";
localparam string REPLAY_RST_DSP_N = "0000100101110001110001011010100010000";
localparam int unsigned REPLAY_STEPS = 37;
localparam int unsigned REPLAY_STEP = 1000;  // ps
localparam int unsigned REPLAY_APB_RESET = 22;  // step of the second APB reset edge

// Synchronizers whose first stage resolves one edge late in the counterexample
typedef enum int {
  LATE_DSP_RST_FLAG,
  LATE_DSP_READY,
  LATE_COMMIT_ACK,
  LATE_START_ACK,
  LATE_CLEAR_ACK,
  LATE_CMD3_ACK,
  LATE_APB_RST_FLAG,
  LATE_DSP_RST_SEEN,
  LATE_START_REQ,
  LATE_APB_RST_SEEN,
  LATE_COMMIT_REQ,
  LATE_SYNCS
} late_sync_e;

function automatic logic [LATE_SYNCS-1:0] replay_late(int step);
  logic [LATE_SYNCS-1:0] late;
  late = '0;
  case (step)
    3: begin
      late[LATE_COMMIT_ACK] = 1'b1;
      late[LATE_DSP_READY]  = 1'b1;
    end
    5: late[LATE_DSP_RST_FLAG] = 1'b1;
    16: begin
      late[LATE_DSP_READY] = 1'b1;
      late[LATE_APB_RST_FLAG] = 1'b1;
    end
    22: late[LATE_DSP_RST_SEEN] = 1'b1;
    24: late[LATE_DSP_RST_FLAG] = 1'b1;
    26: late[LATE_DSP_READY] = 1'b1;
    28: begin
      late[LATE_START_ACK] = 1'b1;
      late[LATE_CLEAR_ACK] = 1'b1;
      late[LATE_CMD3_ACK]  = 1'b1;
    end
    33: late[LATE_START_REQ] = 1'b1;
    default: ;
  endcase
  return late;
endfunction

function automatic logic first_stage(late_sync_e sync);
  case (sync)
    LATE_DSP_RST_FLAG: return u_regs.u_dsp_rst_flag_sync.stage_q[0];
    LATE_DSP_READY: return u_regs.u_dsp_ready_sync.stage_q[0];
    LATE_COMMIT_ACK: return u_regs.u_commit.u_ack_sync.stage_q[0];
    LATE_START_ACK: return u_regs.g_cmd[CMD_START].u_cmd.u_ack_sync.stage_q[0];
    LATE_CLEAR_ACK: return u_regs.g_cmd[CMD_CLEAR].u_cmd.u_ack_sync.stage_q[0];
    LATE_CMD3_ACK: return u_regs.g_cmd[3].u_cmd.u_ack_sync.stage_q[0];
    LATE_APB_RST_FLAG: return u_ctrl.u_apb_rst_flag_sync.stage_q[0];
    LATE_DSP_RST_SEEN: return u_ctrl.u_dsp_rst_seen_sync.stage_q[0];
    LATE_APB_RST_SEEN: return u_regs.u_apb_rst_seen_sync.stage_q[0];
    LATE_COMMIT_REQ: return u_ctrl.u_commit.u_req_sync.stage_q[0];
    default: return u_ctrl.u_cmd.g_cmd[CMD_START].u_cmd.u_req_sync.stage_q[0];
  endcase
endfunction

// Puts back the value the first stage held before the edge, as a flip-flop that resolved late
task automatic keep_first_stage(late_sync_e sync, logic value);
  /*verilator no_inline_task*/
  case (sync)
    LATE_DSP_RST_FLAG: u_regs.u_dsp_rst_flag_sync.stage_q[0] <= value;
    LATE_DSP_READY: u_regs.u_dsp_ready_sync.stage_q[0] <= value;
    LATE_COMMIT_ACK: u_regs.u_commit.u_ack_sync.stage_q[0] <= value;
    LATE_START_ACK: u_regs.g_cmd[CMD_START].u_cmd.u_ack_sync.stage_q[0] <= value;
    LATE_CLEAR_ACK: u_regs.g_cmd[CMD_CLEAR].u_cmd.u_ack_sync.stage_q[0] <= value;
    LATE_CMD3_ACK: u_regs.g_cmd[3].u_cmd.u_ack_sync.stage_q[0] <= value;
    LATE_APB_RST_FLAG: u_ctrl.u_apb_rst_flag_sync.stage_q[0] <= value;
    LATE_DSP_RST_SEEN: u_ctrl.u_dsp_rst_seen_sync.stage_q[0] <= value;
    LATE_APB_RST_SEEN: u_regs.u_apb_rst_seen_sync.stage_q[0] <= value;
    LATE_COMMIT_REQ: u_ctrl.u_commit.u_req_sync.stage_q[0] <= value;
    default: u_ctrl.u_cmd.g_cmd[CMD_START].u_cmd.u_req_sync.stage_q[0] <= value;
  endcase
endtask

// Write whose access phase is sampled by the pclk edge of the given step. The reads of the
// counterexample change nothing and are left out.
function automatic bit replay_write(int step, output logic [ADDR_W-1:0] addr, output word_t data);
  addr = REG_CMD;
  case (step)
    14: data = 32'h3;
    20: data = 32'hd;
    22: data = 32'h2;
    30: data = 32'h3;
    32: data = 32'h1;
    24: begin
      addr = REG_HIST_ADDR;
      data = 32'h2;
    end
    26: begin
      addr = REG_HIST_ADDR;
      data = 32'h3;
    end
    default: return 0;
  endcase
  return 1;
endfunction

// The counterexample starts with the DSP flag raised and both sides then reset. We get there
// with a DSP reset and hold both clocks on the edge that raises the flag. The bench state
// differs from the trace only where the trace keeps a first stage at its reset value.
task automatic test_apb_reset_twice_start();
  /*verilator no_inline_task*/
  logic [LATE_SYNCS-1:0] late;
  logic first_before[LATE_SYNCS];
  logic [ADDR_W-1:0] addr;
  word_t data;
  logic [ADDR_W-1:0] next_addr;
  word_t next_data;
  bit write_due;
  bit pclk_edge;
  bit accepted;
  bit start_written;
  logic slverr;
  longint reset_dsp_edge;
  int forgotten_pulses;
  int later_pulses;
  dsp_reset_pulse(1);
  for (int count = 0; count < 100 && cdc.dsp_rst_flag !== 1'b1; count++) @(posedge clk_dsp);
  if (cdc.dsp_rst_flag !== 1'b1) begin
    bench_error("DSP flag not raised after a DSP reset");
    return;
  end
  clocks_held = 1'b1;

  start_written = 0;
  reset_dsp_edge = 0;
  write_due = 0;
  for (int step = 0; step < int'(REPLAY_STEPS); step++) begin
    // Edges of the step. The write for the next pclk edge goes through the clocking block
    // of the APB interface, so that the BFM finds the bus as it left it.
    late = (step == 0) ? '0 : replay_late(step);
    foreach (first_before[sync]) first_before[sync] = first_stage(late_sync_e'(sync));
    pclk_edge = (step > 0) && REPLAY_PCLK[step] == "1" && REPLAY_PCLK[step-1] == "0";
    accepted  = pclk_edge && write_due && apb.presetn === 1'b1 && apb.pslverr === 1'b0;
    if (pclk_edge) begin
      addr = next_addr;
      data = next_data;
      write_due = 0;
      for (int next = step + 1; next < int'(REPLAY_STEPS); next++) begin
        if (REPLAY_PCLK[next] == "1" && REPLAY_PCLK[next-1] == "0") begin
          write_due = replay_write(next, next_addr, next_data);
          break;
        end
      end
      apb.cb.psel <= write_due;
      apb.cb.penable <= write_due;
      apb.cb.pwrite <= write_due;
      apb.cb.paddr <= write_due ? next_addr : '0;
      apb.cb.pwdata <= write_due ? next_data : '0;
      apb.cb.pstrb <= write_due ? 4'hf : 4'h0;
    end
    pclk = (REPLAY_PCLK[step] == "1");
    clk_dsp = (REPLAY_CLK_DSP[step] == "1");
    #(REPLAY_STEP / 10);
    for (int sync = 0; sync < LATE_SYNCS; sync++) begin
      if (late[sync]) keep_first_stage(late_sync_e'(sync), first_before[sync]);
    end

    // The write sampled by this edge
    if (accepted) begin
      if (addr == REG_CMD) begin
        note_cmd_accept(data[CMDS-1:0]);
        if (data[CMD_START] && step > int'(REPLAY_APB_RESET)) start_written = 1;
      end else begin
        model.hist_addr = 9'(data);
        model.port_accept(HIST_PORT, status_count);
        hist_busy_possible = 1;
        hist_accept_pclk   = pclk_edges;
      end
    end
    if (step == int'(REPLAY_APB_RESET)) reset_dsp_edge = dsp_edges;
    if (trace)
      $display(
          "[%0t] step %0d flags %b ready %b%b START %b%b",
          $realtime,
          step,
          {
            cdc.apb_rst_flag, cdc.apb_rst_seen, cdc.dsp_rst_flag, cdc.dsp_rst_seen, cdc.dsp_ready
          },
          u_regs.ready,
          u_ctrl.ready,
          cdc.cmd_req[CMD_START],
          cdc.cmd_ack[CMD_START]
      );

    // Levels of the step
    #(REPLAY_STEP / 10);
    apb.presetn = (REPLAY_PRESETN[step] == "1");
    rst_dsp_n   = (REPLAY_RST_DSP_N[step] == "1");
    #(REPLAY_STEP - 2 * (REPLAY_STEP / 10));
  end

  // Free clocks from here
  apb.presetn = 1'b1;
  rst_dsp_n   = 1'b1;
  clocks_held = 1'b0;

  // The START written after the second APB reset is served once. One written later stands
  // for it when the replay ends before the configuration side is ready. Ready may fall once
  // more after its first rise, so a refused write is retried once ready reads 1 again.
  for (int attempt = 0; attempt < 3 && !start_written; attempt++) begin
    wait_ready(5.0);
    write_reg_strobe(REG_CMD, 32'(1 << CMD_START), 4'hf, slverr);
    start_written = (slverr === 1'b0);
  end
  if (!start_written) bench_error("START refused three times after ready read 1");
  wait_cmd_idle(CMD_START);
  read_reg(REG_CMD_STATUS, data);
  if (data[16+CMD_START])
    bench_error("START written after the second APB reset answered as not served");
  dsp_wait(8);

  // The START that the reset forgot may be served only from its synchronizer. The one
  // written after the reset needs two DSP edges to cross, so it is never served that early.
  forgotten_pulses = 0;
  later_pulses = 0;
  foreach (cmd_pulse_edges[CMD_START][index]) begin
    if (cmd_pulse_edges[CMD_START][index] <= reset_dsp_edge) continue;
    if (cmd_pulse_edges[CMD_START][index] <= reset_dsp_edge + SYNC_STAGES + 2) forgotten_pulses++;
    else later_pulses++;
  end
  if (forgotten_pulses > 1)
    bench_error($sformatf("START forgotten in the APB reset served %0d times", forgotten_pulses));
  if (later_pulses != 1)
    bench_error($sformatf("START written after the reset served %0d times", later_pulses));
endtask

// APB RESET WHILE A REFUSAL CROSSES
// Steps 0 to 75 of the regs_cdc_fresh counterexample on a copy of the tree whose apb_rst_seen
// rises without waiting for the receivers to go quiet, one character a step. A COMMIT taken
// just after a DSP reset waits in its receiver, an APB reset forgets it, and the DSP side
// refuses it on its first edge in DONE, the edge at which the new APB flag has also crossed.
// From the APB reset to the rise of the flag pclk has four edges to one of clk_dsp. With Tp at
// least Td the request falls three pclk edges ahead of the flag and reaches the receiver
// first, so no test on free-running clocks in the range of the specification gets here.
localparam string QUIET_PCLK =
    "0101010101010101010101010101000100101010000001010001010101000100101010111010";
localparam string QUIET_CLK_DSP =
    "0101010101100000010100001000010101101001010101010100001001010010100000010101";
localparam string QUIET_PRESETN =
    "0010101000101010001011111111001001111101110110101111101010111100010101100100";
localparam string QUIET_RST_DSP_N =
    "0000101011011101111111010100101010000011101000111000010111111111011100101010";
localparam int unsigned QUIET_STEPS = 76;
localparam int unsigned QUIET_COMMIT = 47;  // pclk edge that takes the COMMIT
localparam int unsigned QUIET_APB_RESET = 64;  // pclk edge of the APB reset

function automatic logic [LATE_SYNCS-1:0] quiet_late(int step);
  logic [LATE_SYNCS-1:0] late;
  late = '0;
  case (step)
    11, 21: late[LATE_APB_RST_SEEN] = 1'b1;
    19: begin
      late[LATE_DSP_RST_SEEN] = 1'b1;
      late[LATE_DSP_RST_FLAG] = 1'b1;
    end
    29: late[LATE_APB_RST_FLAG] = 1'b1;
    34: begin
      late[LATE_APB_RST_SEEN] = 1'b1;
      late[LATE_DSP_READY] = 1'b1;
    end
    38: late[LATE_DSP_READY] = 1'b1;
    47: late[LATE_DSP_RST_FLAG] = 1'b1;
    62: late[LATE_DSP_RST_SEEN] = 1'b1;
    71: late[LATE_COMMIT_REQ] = 1'b1;
    default: ;
  endcase
  return late;
endfunction

// COMMIT whose access phase is sampled by the pclk edge of the given step. The reads of the
// counterexample change nothing and are left out.
function automatic bit quiet_write(int step, output word_t data);
  case (step)
    47, 61:  data = 32'h008;
    51, 53:  data = 32'h00a;
    default: return 0;
  endcase
  return 1;
endfunction

// The trace starts with both sides in reset and never grants the sequencer port. Once the
// clocks run free, COMMIT_STATUS must show the defaults of an APB reset with no trace of the
// refusal, the forgotten COMMIT must never flip, and a new COMMIT must end DONE.
task automatic test_apb_reset_refusal();
  /*verilator no_inline_task*/
  logic [LATE_SYNCS-1:0] late;
  logic first_before[LATE_SYNCS];
  word_t data;
  word_t next_data;
  bit write_due;
  bit pclk_edge;
  bit sampled;
  logic slverr;
  int blocked;
  bit seen_last;
  bit bank_select;
  stg_ctl_commit forgotten;
  forgotten = null;
  write_due = 0;
  seen_last = 1'b0;
  seq.sw_grant = 1'b0;
  clocks_held = 1'b1;
  apb.presetn = 1'b0;
  rst_dsp_n = 1'b0;

  for (int step = 0; step < int'(QUIET_STEPS); step++) begin
    // Edges of the step, with the COMMIT for the next pclk edge put on the bus
    late = (step == 0) ? '0 : quiet_late(step);
    foreach (first_before[sync]) first_before[sync] = first_stage(late_sync_e'(sync));
    pclk_edge = (step > 0) && QUIET_PCLK[step] == "1" && QUIET_PCLK[step-1] == "0";
    sampled = pclk_edge && write_due && apb.presetn === 1'b1;
    slverr = apb.pslverr;
    if (pclk_edge) begin
      data = next_data;
      write_due = 0;
      for (int next = step + 1; next < int'(QUIET_STEPS); next++) begin
        if (QUIET_PCLK[next] == "1" && QUIET_PCLK[next-1] == "0") begin
          write_due = quiet_write(next, next_data);
          break;
        end
      end
      apb.cb.psel <= write_due;
      apb.cb.penable <= write_due;
      apb.cb.pwrite <= write_due;
      apb.cb.paddr <= write_due ? REG_COMMIT : '0;
      apb.cb.pwdata <= write_due ? next_data : '0;
      apb.cb.pstrb <= write_due ? 4'hf : 4'h0;
    end
    pclk = (QUIET_PCLK[step] == "1");
    clk_dsp = (QUIET_CLK_DSP[step] == "1");
    #(REPLAY_STEP / 10);
    for (int sync = 0; sync < LATE_SYNCS; sync++) begin
      if (late[sync]) keep_first_stage(late_sync_e'(sync), first_before[sync]);
    end

    // The COMMIT sampled by this edge, against the model
    if (sampled) begin
      blocked = model.commit_write_blocked(data[GROUPS-1:0], data[8]);
      check_outcome(blocked, slverr, $sformatf("COMMIT 0x%03h at step %0d", data[8:0], step));
      if (slverr === 1'b0) begin
        last_commit = model.accept_commit(data[GROUPS-1:0], data[8]);
        if (step == int'(QUIET_COMMIT)) forgotten = last_commit;
      end
    end

    // Every apb_rst_seen rise after the APB reset is for a flag raised after it, and must find
    // the forgotten COMMIT gone from the receiver
    if (step > int'(QUIET_APB_RESET) && cdc.apb_rst_seen === 1'b1 && !seen_last &&
        (cdc.commit_ack === 1'b1 || u_ctrl.u_commit.u_req_sync.stage_q != '0))
      bench_error(
          $sformatf(
          "apb_rst_seen rose at step %0d with the forgotten COMMIT still in its receiver", step));
    seen_last = (cdc.apb_rst_seen === 1'b1);
    if (trace)
      $display(
          "[%0t] step %0d flags %b ready %b%b commit %b%b",
          $realtime,
          step,
          {
            cdc.apb_rst_flag, cdc.apb_rst_seen, cdc.dsp_rst_flag, cdc.dsp_rst_seen, cdc.dsp_ready
          },
          u_regs.ready,
          u_ctrl.ready,
          cdc.commit_req,
          cdc.commit_ack
      );

    // Levels of the step
    #(REPLAY_STEP / 10);
    apb.presetn = (QUIET_PRESETN[step] == "1");
    rst_dsp_n   = (QUIET_RST_DSP_N[step] == "1");
    #(REPLAY_STEP - 2 * (REPLAY_STEP / 10));
  end

  // The refusal of the forgotten COMMIT is up when the replay ends
  if (forgotten == null) bench_error("COMMIT of the counterexample refused");
  if (cdc.commit_req !== 1'b0 || cdc.commit_ack !== 1'b1)
    bench_error("replay ended without the refusal of the forgotten COMMIT");

  // Free clocks from here
  apb.presetn = 1'b1;
  rst_dsp_n = 1'b1;
  clocks_held = 1'b0;
  seq.sw_grant = 1'b1;
  wait_ready(5.0);
  read_reg(REG_COMMIT_STATUS, data);
  expect_status(data, 1'b0, RESULT_NONE, 1'b0, 1'b1, "after the APB reset of the refusal");
  dsp_wait(50);
  if (forgotten != null && forgotten.flipped)
    bench_error("COMMIT forgotten in the APB reset flipped");
  bank_select = free_bank();
  fill_bank(bank_select);
  commit_done(5'b00001, bank_select);
  read_reg(REG_COMMIT_STATUS, data);
  expect_status(data, 1'b0, RESULT_DONE, 1'b1, 1'b1, "COMMIT after the refusal");
endtask

// SNAPSHOT AND HISTOGRAM READ ACROSS A DSP RESET
typedef enum int {
  PHASE_CROSSING,  // request high, no acknowledge yet: refused
  PHASE_SERVED,  // acknowledge high, not yet taken: either
  PHASE_ACK_CROSSING,  // answer taken, acknowledge still high: served
  PHASE_ENDED,  // both low: served
  PHASES
} port_phase_e;

// SNAPSHOT, or a histogram read of the given bin; returns PSLVERR
task automatic port_request(input int port, input logic [8:0] bin, output logic slverr);
  /*verilator no_inline_task*/
  if (port == HIST_PORT) write_reg_strobe(REG_HIST_ADDR, 32'(bin), 4'hf, slverr);
  else write_reg_strobe(REG_CMD, 32'(1 << port), 4'hf, slverr);
endtask

// Waits until the answer is taken and software sees the request end, then reads what it
// returned. The model checks every read.
task automatic wait_port_answer(input int port, input int taken_before);
  /*verilator no_inline_task*/
  word_t data;
  for (int count = 0; count < 400 && model.port_busy[port]; count++) pclk_wait(1);
  if (model.port_busy[port]) bench_error($sformatf("%s never answered", model.port_name(port)));
  if (model.served_count[port] + model.refused_count[port] != taken_before + 1)
    bench_error($sformatf(
                "%s: %0d answers taken for one request",
                model.port_name(
                    port
                ),
                model.served_count[port] + model.refused_count[port] - taken_before
                ));
  if (port == HIST_PORT) wait_hist_done();
  else wait_cmd_idle(port);
  read_reg(REG_CMD_STATUS, data);
  read_reg(REG_HIST_DATA, data);
  if (port == CMD_SNAPSHOT) begin
    for (logic [ADDR_W-1:0] addr = REG_SNAP_CDR; addr <= REG_SNAP_SNR_ERR; addr += 4)
    read_reg(addr, data);
    read_reg(REG_SNAP_BRINGUP, data);
    for (int slice = 0; slice < int'(SLICES); slice++)
    read_reg(REG_SNAP_OFFSET + ADDR_W'(4 * slice), data);
  end
endtask

function automatic int port_taken(int port);
  return model.served_count[port] + model.refused_count[port];
endfunction

// A request that software sees accepted, which must end as served or not
task automatic port_request_checked(input int port, input logic [8:0] bin, input bit served,
                                    input string where);
  /*verilator no_inline_task*/
  logic slverr;
  int   taken;
  taken = port_taken(port);
  port_request(port, bin, slverr);
  if (slverr !== 1'b0) begin
    bench_error($sformatf("%s %s returned PSLVERR", model.port_name(port), where));
    return;
  end
  wait_port_answer(port, taken);
  if (model.last_served[port] != served)
    bench_error($sformatf(
                "%s %s answered as %s",
                model.port_name(
                    port
                ),
                where,
                model.last_served[port] ? "served" : "not served"
                ));
endtask

// The request is raised, then a DSP reset falls 0 to 23 DSP cycles later, in each phase of the
// handshake. Then requests meet a DSP reset while it is held and after its release, and
// the first request after each recovery must be served. A write 3 pclk edges after the
// release has its access phase about 27 ns after it, and the configuration side cannot be
// ready before about 4 Td + 5 Tp (37 ns), so these writes must return PSLVERR.
task automatic test_port_dsp_reset(int port);
  /*verilator no_inline_task*/
  logic slverr;
  logic [8:0] bin;
  int taken;
  int phase_count[PHASES];
  port_phase_e phase;
  int accepted;
  int refused_writes;
  int length;
  bin = 9'($urandom);
  foreach (phase_count[index]) phase_count[index] = 0;

  // Reset after the request
  for (int round = 0; round < 48; round++) begin
    wait_ready(5.0);
    hist_latency = 1 + round % 3;
    bin++;
    taken = port_taken(port);
    port_request(port, bin, slverr);
    if (slverr !== 1'b0) begin
      bench_error($sformatf("%s returned PSLVERR while ready", model.port_name(port)));
      continue;
    end
    dsp_wait(round / 2);
    rst_dsp_n = 1'b0;
    dsp_wait(1);
    if (smp_port_req[port] && !smp_port_ack[port]) phase = PHASE_CROSSING;
    else if (smp_port_req[port]) phase = PHASE_SERVED;
    else if (smp_port_ack[port]) phase = PHASE_ACK_CROSSING;
    else phase = PHASE_ENDED;
    phase_count[phase]++;
    dsp_wait(round % 2 ? 7 : 0);
    rst_dsp_n = 1'b1;
    wait_port_answer(port, taken);
    if (phase == PHASE_CROSSING && model.last_served[port])
      bench_error($sformatf(
                  "%s reset before its acknowledge answered as served (round %0d)",
                  model.port_name(
                      port
                  ),
                  round
                  ));
    if (phase >= PHASE_ACK_CROSSING && !model.last_served[port])
      bench_error($sformatf(
                  "%s reset after its answer was taken answered as not served (round %0d)",
                  model.port_name(
                      port
                  ),
                  round
                  ));
    wait_ready(5.0);
    bin++;
    port_request_checked(port, bin, 1'b1, "after the recovery");
  end
  foreach (phase_count[index]) begin
    if (phase_count[index] == 0)
      bench_error($sformatf("no DSP reset fell in phase %0d of the handshake", index));
  end

  // Requests during and after the reset. One accepted before the configuration side knows
  // of the reset is not served; none is accepted from the release to the end of the flag
  // handshake.
  accepted = 0;
  refused_writes = 0;
  for (int round = 0; round < 16; round++) begin
    wait_ready(5.0);
    length = (round < 6) ? 1 : 40;
    bin++;
    taken = port_taken(port);

    // Each further DSP cycle moves the DSP edge of the reset against the pclk edges, at the
    // nominal clocks by 3012 ps modulo 5000 ps
    dsp_wait(round % 5);
    fork
      begin
        dsp_wait(1);
        rst_dsp_n = 1'b0;
        dsp_wait(length);
        rst_dsp_n = 1'b1;
      end
      begin
        @(posedge clk_dsp);
        if (round < 12) pclk_wait(round % 6);
        else begin
          wait (rst_dsp_n === 1'b0);
          wait (rst_dsp_n === 1'b1);
          pclk_wait(round % 4);
        end
        port_request(port, bin, slverr);
      end
    join
    if (slverr === 1'b0) begin
      accepted++;
      if (round >= 12)
        bench_error($sformatf(
                    "%s accepted in the flag handshake after the DSP reset (round %0d)",
                    model.port_name(
                        port
                    ),
                    round
                    ));
      wait_port_answer(port, taken);
      if (model.last_served[port])
        bench_error($sformatf(
                    "%s raised after the DSP reset answered as served (round %0d)",
                    model.port_name(
                        port
                    ),
                    round
                    ));
    end else begin
      refused_writes++;
    end
    wait_ready(5.0);
    bin++;
    port_request_checked(port, bin, 1'b1, "after the recovery");
  end
  if (accepted == 0) bench_error("no request was accepted after the DSP reset");
  if (refused_writes == 0) bench_error("no request returned PSLVERR during the DSP reset");
  $display("%s: %0d served, %0d not served; phases %0d %0d %0d %0d; %0d accepted in reset",
           model.port_name(port), model.served_count[port], model.refused_count[port],
           phase_count[PHASE_CROSSING], phase_count[PHASE_SERVED], phase_count[PHASE_ACK_CROSSING],
           phase_count[PHASE_ENDED], accepted);
  hist_latency = 1;
endtask

task automatic run_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "reg_access": test_reg_access();
    "reset_table": test_reset_table();
    "pslverr": test_pslverr();
    "commit_groups": test_commit_groups();
    "drain": test_drain();
    "back_to_back": test_back_to_back();
    "upd_flip": test_upd_flip();
    "apb_reset_copy": test_apb_reset_copy();
    "dsp_reset_done": test_dsp_reset(1'b0);
    "dsp_reset_mid": test_dsp_reset(1'b1);
    "apb_reset_done": test_apb_reset(1'b0);
    "apb_reset_mid": test_apb_reset(1'b1);
    "pclk_stop_commit": test_pclk_stop_commit();
    "pclk_stop_events": test_pclk_stop_events();
    "irq_set_clear": test_irq_set_clear();
    "pclk_stop_clear": test_pclk_stop_clear();
    "w1c_pclk_stop": test_w1c_pclk(1'b1);
    "w1c_pclk_run": test_w1c_pclk(1'b0);
    "snapshot": test_snapshot();
    "cmd": test_cmd();
    "hist": test_hist();
    "dsp_reset_inflight": test_dsp_reset_inflight();
    "apb_reset_far_epoch": test_apb_reset_far_epoch();
    "seq_grant": test_seq_grant();
    "seq_abort": test_seq_abort();
    "seq_commit": test_seq_commit();
    "random": test_random();
    "dsp_reset_twice_start": test_dsp_reset_twice_start();
    "dsp_reset_twice_commit": test_dsp_reset_twice_commit();
    "apb_reset_dsp_handshake": test_apb_reset_dsp_handshake();
    "apb_reset_twice_start": test_apb_reset_twice_start();
    "apb_reset_twice_commit": test_apb_reset_twice_commit();
    "apb_reset_refusal": test_apb_reset_refusal();
    "snapshot_dsp_reset": test_port_dsp_reset(CMD_SNAPSHOT);
    "hist_dsp_reset": test_port_dsp_reset(HIST_PORT);
    default: bench_error({"unknown test ", name});
  endcase
endtask
