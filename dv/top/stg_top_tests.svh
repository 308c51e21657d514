// VARIANT GUARD

function automatic bit needs(variant_e variant);
  if (VARIANT == variant) return 1'b1;
  fail($sformatf("test needs the %s build", (variant == VARIANT_LR) ? "LR" : "SR"));
  return 1'b0;
endfunction

// PRBS31 ON FIXED TAPS

// 20,000 blocks at LANES = 32 and 2,000 blocks at LANES = 160 at the least
function automatic longint prbs_blocks();
  return (LANES <= 32) ? 20000 : 2000;
endfunction

task automatic test_prbs31(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  if (!needs(variant)) return;
  watchdog_limit = 3 * prbs_blocks() + 20000;
  power_on();
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  source = SOURCE_CHANNEL;
  configure_taps(taps, 1'b1);
  settle_manual(taps.pi_code);
  sink.armed = 1'b1;
  run_blocks(prbs_blocks());
  check_sink("PRBS31");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// LATENCY

typedef struct {
  int main;
  int taps;
  bit precode;
  bit lane_rev;
  bit bit_swap;
  bit mlse;
} latency_case_t;

// Every cursor position with the shortest and the longest tap count, and some in between
function automatic void latency_cases(ref latency_case_t cases[$]);
  int index = 0;
  for (int main = 0; main < NT; main++) begin
    int counts[$] = '{main + 1, NT, (main + 1 + NT + 1) / 2};
    int seen  [$];
    foreach (counts[i]) begin
      latency_case_t entry;
      if (counts[i] inside {seen}) continue;
      seen.push_back(counts[i]);
      entry.main = main;
      entry.taps = counts[i];
      entry.precode = index[0];
      entry.lane_rev = index[1];
      entry.bit_swap = index[2];
      entry.mlse = (VARIANT == VARIANT_LR) && index[3];
      cases.push_back(entry);
      index++;
    end
  end
endfunction

// Identity FFE at the cursor, no feedback, levels on the direct source
task automatic commit_identity(latency_case_t entry);
  /*verilator no_inline_task*/
  int bank = free_bank();
  int coefficients[$];
  for (int tap = 0; tap < NT; tap++) coefficients.push_back(tap == entry.main ? 64 : 0);
  write_coef(bank, coefficients, 0, DIRECT_LEVEL);
  write_shape(bank, entry.taps, entry.main);
  if (VARIANT == VARIANT_LR) bank_write(bank, BANK_MLSE, {31'b0, entry.mlse});
  ctrl_write(CTRL_DECODE, decode_word(entry.precode, entry.lane_rev, entry.bit_swap));
  latency_on = 1'b0;
  commit_ok(groups(1, 1, VARIANT == VARIANT_LR, 0, 1), bank);
  cfg_precode = entry.precode;
  cfg_lane_rev = entry.lane_rev;
  cfg_bit_swap = entry.bit_swap;
  cfg_mlse = entry.mlse;
endtask

// Detector step on a quiet loop: pi_code moves by one code exactly once
task automatic measure_loop_latency(output int latency);
  /*verilator no_inline_task*/
  longint start;
  wait_cycles(64);
  expect_that(pi_change_edge < cycle - 40, "pi_code is quiet before the detector step");
  start = cycle;
  step_next = 1'b1;
  wait_cycles(LATENCY_SEARCH);
  latency = (pi_change_edge > start) ? int'(pi_change_edge - step_edge + 1) : -1;
  expect_that(pi_change_step == 1, $sformatf(
              "detector step moves pi_code by +1, seen %0d", pi_change_step));
endtask

task automatic test_latency(variant_e variant);
  /*verilator no_inline_task*/
  latency_case_t cases        [$];
  int            measured     [$];
  int            loop_latency;
  if (!needs(variant)) return;
  latency_cases(cases);
  watchdog_limit = 2000 * cases.size() + 20000;
  power_on();
  ctrl_write(CTRL_EPOCH, 32'd4);

  // No valid block reaches the loop before the first case, so f stays at zero
  foreach (cases[i]) begin
    int counts[int];
    commit_identity(cases[i]);
    if (i == 0) begin
      source = SOURCE_DIRECT;
      wait_cycles(LATENCY_SEARCH);
    end
    latencies.delete();
    latency_on = 1'b1;
    wait_cycles(24);
    latency_on = 1'b0;
    foreach (latencies[j]) counts[latencies[j]]++;
    if (counts.size() != 1 || latencies.size() < 16) begin
      string seen = "";
      foreach (counts[value]) seen = {seen, $sformatf(" %0d x%0d", value, counts[value])};
      fail($sformatf(
           "M %0d N %0d precode %0d lane_rev %0d bit_swap %0d mlse %0d: latencies%s",
           cases[i].main,
           cases[i].taps,
           cases[i].precode,
           cases[i].lane_rev,
           cases[i].bit_swap,
           cases[i].mlse,
           seen
           ));
    end else begin
      measured.push_back(latencies[0]);
    end
  end
  foreach (measured[i]) begin
    if (measured[i] != spec_data_latency() || measured[i] > data_limit()) begin
      fail($sformatf(
           "data latency %0d, specified %0d, limit %0d",
           measured[i],
           spec_data_latency(),
           data_limit()
           ));
      break;
    end
  end
  $display("data latency: %0d cases, measured %0d cycles, specified %0d", measured.size(),
           measured.size() > 0 ? measured[0] : -1, spec_data_latency());

  // Proportional step of one code at any LANES: kp 4, ki 31, pmax 16, no frequency aid
  write_gear(free_bank(), 4, 31, 16, 1'b0, 0);
  ctrl_write(CTRL_CDR, cdr_word(1'b0, 0));
  commit_ok(groups(0, 0, 0, 1, 1), free_bank());
  for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
    measure_loop_latency(loop_latency);
    expect_that(
        loop_latency == spec_loop_latency() && loop_latency <= LOOP_LIMIT, $sformatf(
        "loop latency %0d, specified %0d, limit %0d", loop_latency, spec_loop_latency(), LOOP_LIMIT
        ));
  end
  $display("loop latency: measured %0d cycles, specified %0d", loop_latency, spec_loop_latency());
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// COMMITS UNDER TRAFFIC

// The commit completes on the DSP side while pclk is stopped
task automatic commit_across_stopped_pclk(group_mask_t mask, int bank);
  /*verilator no_inline_task*/
  logic          slverr;
  logic   [31:0] status;
  longint        flips = flips_seen;
  int            waited = 0;
  apb.write(REG_COMMIT, {23'b0, 1'(bank), 3'b0, mask}, 4'hf, slverr);
  expect_that(!slverr, "COMMIT accepted before pclk stops");
  if (slverr) return;
  model.commit_accepted(mask, 1'(bank));
  @(apb.cb);
  pclk_run = 1'b0;
  while (flips_seen == flips && waited < 2000) begin
    wait_cycles(1);
    waited++;
  end
  expect_that(flips_seen == flips + 1, "flip while pclk is stopped");
  wait_cycles(DRAIN_CYCLES + 16);
  pclk_run = 1'b1;
  do reg_read(REG_COMMIT_STATUS, status); while (status[0]);
  expect_that(status[2:1] == RESULT_DONE, "commit done after pclk returns");
  active_bank = bank;
endtask

task automatic test_commits(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  int           trimmed            [$];
  int           shifted            [$];
  if (!needs(variant)) return;
  watchdog_limit = 80000;
  power_on();
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  source = SOURCE_CHANNEL;
  configure_taps(taps, 1'b1);
  settle_manual(taps.pi_code);
  sink.armed = 1'b1;
  run_blocks(500);
  check_sink("fixed taps");

  // COEF from the other bank, last tap dropped
  trimmed = taps.coefficients;
  trimmed[taps.taps-1] = 0;
  write_coef(1, trimmed, taps.feedback, taps.levels);
  commit_across_stopped_pclk(groups(1, 0, 0, 0, 0), 1);
  run_blocks(500);
  check_sink("COEF bank swap");

  // Tap count
  write_shape(0, taps.taps - 2, taps.main);
  commit_ok(groups(0, 1, 0, 0, 0), 0);
  run_blocks(500);
  check_sink("SHAPE tap count");

  // Cursor one later with the taps moved along, so the output stays the same
  shifted.push_back(0);
  for (int tap = 0; tap < taps.taps - 1; tap++) shifted.push_back(taps.coefficients[tap]);
  write_coef(1, shifted, taps.feedback, taps.levels);
  write_shape(1, taps.taps, taps.main + 1);
  commit_ok(groups(1, 1, 0, 0, 0), 1);
  run_blocks(500);
  check_sink("SHAPE cursor position");

  write_coef(0, taps.coefficients, taps.feedback, taps.levels);
  write_shape(0, taps.taps, taps.main);
  commit_ok(groups(1, 1, 0, 0, 0), 0);
  run_blocks(500);
  check_sink("SHAPE cursor back");

  // Tracking gear, then the loop takes over from the manual code and hands it back
  write_tracking_gear(1);
  commit_ok(groups(0, 0, 0, 1, 0), 1);
  run_blocks(500);
  check_sink("GEAR");
  ctrl_write(CTRL_CDR, cdr_word(1'b0, taps.pi_code));
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());
  run_blocks(2000);
  check_sink("manual to loop");
  ctrl_write(CTRL_CDR, cdr_word(1'b1, taps.pi_code));
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());
  run_blocks(1000);
  check_sink("loop to manual");

  if (VARIANT == VARIANT_LR) begin
    bank_write(free_bank(), BANK_MLSE, 32'h1);
    commit_ok(groups(0, 0, 1, 0, 0), free_bank());
    run_blocks(1000);
    check_sink("MLSE on");
    bank_write(free_bank(), BANK_MLSE, 32'h0);
    commit_ok(groups(0, 0, 1, 0, 0), free_bank());
    run_blocks(500);
    check_sink("MLSE off");
  end
  expect_that(flips_seen == ((VARIANT == VARIANT_LR) ? 10 : 8), $sformatf("%0d flips", flips_seen));
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// VALID DROPS

task automatic test_valid_drop(variant_e variant, bit precode, bit mlse);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  int           drops = 40;
  int           per_drop;
  if (!needs(variant)) return;
  watchdog_limit = 30000;
  power_on();
  make_channel(taps, PATTERN_PRBS31, precode);
  source = SOURCE_CHANNEL;
  if (mlse) bank_write(1, BANK_MLSE, 32'h1);
  configure_taps(taps, 1'b1, precode);
  settle_manual(taps.pi_code);
  if (mlse) begin
    commit_ok(groups(0, 0, 1, 0, 0), 1);
    cfg_mlse = 1'b1;
  end
  sink.armed = 1'b1;
  run_blocks(300);

  ctrl_write(CTRL_CDR, cdr_word(1'b0, taps.pi_code));
  ctrl_write(CTRL_DECODE, decode_word(precode, 1'b0, 1'b0));
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());
  run_blocks(1500);
  check_sink("loop before the drops");

  valid_check_on = 1'b1;
  for (int drop = 0; drop < drops; drop++) begin
    wait_cycles(37 + drop % 5);
    drop_next = 1'b1;
  end
  wait_cycles(64);
  valid_check_on = 1'b0;

  // FFE 2B + 1 blocks, one more for the slicer or two for the MLSE, one for the precoder
  per_drop = 2 * SPAN + 1 + (mlse ? 2 : 1) + int'(precode);
  $display("single drops: %0d, invalid output blocks %0d, rx_valid checked on %0d cycles", drops,
           invalid_outputs, valid_checked);
  expect_that(
      valid_wrong == 0, $sformatf(
      "rx_valid differs from the valid table on %0d of %0d cycles", valid_wrong, valid_checked));
  expect_that(invalid_outputs == drops * per_drop, $sformatf(
              "%0d invalid output blocks for %0d single drops, expected %0d each",
              invalid_outputs,
              drops,
              per_drop
              ));
  run_blocks(500);
  check_sink("single-block drops");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// RESETS

typedef enum {
  ACCESS_READ_ID,
  ACCESS_READ_STATUS,
  ACCESS_COMMIT,
  ACCESS_BANK_WRITE
} first_access_e;

// Drives the access whose setup phase is sampled on the first pclk edge after the release
task automatic first_access(first_access_e kind, output logic [31:0] data, output logic slverr);
  /*verilator no_inline_task*/
  case (kind)
    ACCESS_READ_ID: apb.read(REG_ID, data, slverr);
    ACCESS_READ_STATUS: apb.read(REG_COMMIT_STATUS, data, slverr);
    ACCESS_COMMIT: apb.write(REG_COMMIT, {23'b0, 1'b1, 3'b0, groups(1, 0, 0, 0, 0)}, 4'hf, slverr);
    default: begin
      data = 32'h0000_5a3c;
      reg_write_status(REG_BANK0 + ADDR_W'(4 * BANK_THRESH), data, slverr);
    end
  endcase
endtask

task automatic apb_reset_with_access(first_access_e kind, output logic [31:0] data,
                                     output logic slverr);
  /*verilator no_inline_task*/
  @(apb.cb);
  apb.presetn <= 1'b0;
  model.apb_reset();
  active_bank = -1;
  wait_pclk(3);
  fork
    begin
      @(apb.cb);
      apb.presetn <= 1'b1;
    end
    first_access(kind, data, slverr);
  join
endtask

// rst_dsp_n rises after a pclk edge and before the next, on which the setup phase is sampled
task automatic dsp_reset_with_access(int cycles, first_access_e kind, output logic [31:0] data,
                                     output logic slverr);
  /*verilator no_inline_task*/
  @(posedge clk_dsp);
  dsp_reset_hold = 1'b1;
  active_bank = -1;
  wait_cycles(cycles);
  fork
    begin
      @(apb.cb);
      #0.1ns dsp_reset_hold = 1'b0;
    end
    first_access(kind, data, slverr);
  join
endtask

task automatic test_reset_apb(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  logic         [31:0] data;
  logic                slverr;
  int                  waited;
  longint              flips;
  if (!needs(variant)) return;
  watchdog_limit = 30000;
  power_on();
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  source = SOURCE_CHANNEL;
  configure_taps(taps, 1'b1);
  settle_manual(taps.pi_code);
  sink.armed = 1'b1;
  run_blocks(300);

  // Reads are served in the first cycle
  apb_reset_with_access(ACCESS_READ_ID, data, slverr);
  expect_that(data == ID_VALUE && !slverr, $sformatf(
              "ID read in the first cycle: 0x%08h, PSLVERR %0d", data, slverr));
  wait_ready(waited);
  $display("APB reset: ready %0d pclk cycles after the first access", waited);
  // The 16 cycles of the single raise and the 8 Td + 8 Tp (13 pclk cycles) of the second
  expect_that(waited <= 29, $sformatf("flag handshake took %0d pclk cycles", waited));
  reg_read(REG_COMMIT_STATUS, data);
  expect_that(data[3] == 1'b0 && data[2:1] == RESULT_NONE, $sformatf(
              "COMMIT_STATUS after APB reset 0x%08h", data));
  reg_read(REG_BANK0 + ADDR_W'(4 * BANK_SHAPE), data);
  expect_that(data == {19'b0, 5'(main_default(VARIANT)), 3'b0, 5'(NT)}, $sformatf(
              "bank 0 SHAPE back to its default: 0x%08h", data));
  reg_read(REG_CTRL + ADDR_W'(4 * CTRL_CDR), data);
  expect_that(data == cdr_word(1'b0, 0), $sformatf("CTRL word 13 back to its default: 0x%08h", data
              ));
  run_blocks(200);

  // COMMIT waits for the flag handshake
  flips = flips_seen;
  apb_reset_with_access(ACCESS_COMMIT, data, slverr);
  expect_that(slverr, "COMMIT in the first cycle after presetn rises returns PSLVERR");
  wait_ready(waited);
  reg_read(REG_COMMIT_STATUS, data);
  expect_that(data[2:0] == 3'b000, $sformatf("refused COMMIT left COMMIT_STATUS 0x%08h", data));

  // Bank writes are served in the first cycle
  apb_reset_with_access(ACCESS_BANK_WRITE, data, slverr);
  expect_that(!slverr, "bank write in the first cycle after presetn rises");
  reg_read(REG_BANK0 + ADDR_W'(4 * BANK_THRESH), data);
  expect_that(data == 32'h0000_5a3c, $sformatf("bank write in the first cycle kept: 0x%08h", data));
  wait_ready(waited);

  // An APB reset right after COMMIT cancels it before the flip
  write_coef(1, taps.coefficients, taps.feedback, taps.levels);
  apb.write(REG_COMMIT, {23'b0, 1'b1, 3'b0, groups(1, 0, 0, 0, 0)}, 4'hf, slverr);
  expect_that(!slverr, "COMMIT accepted before the APB reset");
  if (!slverr) model.commit_accepted(groups(1, 0, 0, 0, 0), 1'b1);
  apb_reset_with_access(ACCESS_READ_ID, data, slverr);
  wait_cycles(3 * 256);
  expect_that(flips_seen == flips, "no flip after an APB reset cancelled the commit");
  if (flips_seen == flips) model.commit_dropped();
  wait_ready(waited);
  expect_that(sink.symbol_errors == 0 && sink.slips == 0, "traffic continues through APB resets");

  // Software commits again after the resets
  write_coef(0, taps.coefficients, taps.feedback, taps.levels);
  bank_write(0, BANK_THRESH, 32'h0000_0808);
  write_shape(0, taps.taps, taps.main);
  ctrl_write(CTRL_CDR, cdr_word(1'b1, taps.pi_code));
  commit_ok(groups(1, 1, 0, 0, 1), 0);
  run_blocks(500);
  check_sink("APB resets");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

task automatic test_reset_dsp(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  logic         [31:0] data;
  logic                slverr;
  int                  waited;
  int                  result;
  if (!needs(variant)) return;
  watchdog_limit = 30000;
  power_on();
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  source = SOURCE_CHANNEL;
  configure_taps(taps, 1'b1);
  settle_manual(taps.pi_code);
  sink.armed = 1'b1;
  run_blocks(300);
  check_sink("before the DSP resets");
  sink.armed = 1'b0;

  // COMMIT in the first pclk cycle after the reset
  dsp_reset_with_access(20, ACCESS_COMMIT, data, slverr);
  expect_that(slverr, "COMMIT in the first pclk cycle after rst_dsp_n rises returns PSLVERR");
  wait_ready(waited);
  $display("DSP reset: ready %0d pclk cycles after the first access", waited);

  // Status in the first pclk cycle after a one-cycle reset
  dsp_reset_with_access(1, ACCESS_READ_STATUS, data, slverr);
  expect_that(!slverr && data[3] == 1'b0 && data[5] == 1'b0 && data[0] == 1'b0, $sformatf(
              "COMMIT_STATUS in the first pclk cycle after a DSP reset: 0x%08h", data));
  wait_ready(waited);

  // A DSP reset aborts a commit that has not flipped
  ctrl_write(CTRL_DECODE, decode_word(1'b0, 1'b0, 1'b0));
  apb.write(REG_COMMIT, {23'b0, 1'b0, 3'b0, groups(1, 1, 0, 0, 1)}, 4'hf, slverr);
  expect_that(!slverr, "COMMIT accepted before the DSP reset");
  dsp_reset_with_access(4, ACCESS_READ_ID, data, slverr);
  do reg_read(REG_COMMIT_STATUS, data); while (data[0]);
  expect_that(data[2:1] == RESULT_ABORTED, $sformatf(
              "commit ended with %0d, expected aborted", data[2:1]));
  wait_ready(waited);

  // Software recommits the banks it still holds; the loop state was lost, so the sink realigns
  commit(groups(1, 1, 0, 0, 1), 0, result);
  expect_that(result == RESULT_DONE, $sformatf("recommit after the DSP reset ended with %0d", result
              ));
  settle_manual(taps.pi_code);
  sink = new(tx);
  sink.report_errors = 1'b0;
  run_blocks(1000);
  check_sink("after the DSP resets");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// OFFSET TRACKING

localparam int OFFSET_MU = 13;  // 2^-13 per sample keeps the estimate noise near a quarter LSB

task automatic test_offsets(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  stg_rng              rng = new(seed ^ 64'h0ff5_e700);
  longint              blocks = 8 * (longint'(1) << OFFSET_MU) * SLICES / LANES;
  logic         [31:0] data;
  int                  worst = 0;
  if (!needs(variant)) return;
  watchdog_limit = blocks + 30000;
  power_on();
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  for (int slice = 0; slice < SLICES; slice++)
    adc.slice_offset[slice] = (slice < 2) ? ((slice == 0) ? 4.0 : -4.0) : 8.0 * rng.uniform() - 4.0;
  source = SOURCE_CHANNEL;
  ctrl_write(CTRL_TRIM, {20'b0, 4'(OFFSET_MU), 7'b0, 1'b1});
  configure_taps(taps, 1'b1);
  settle_manual(taps.pi_code);
  wait_cycles(blocks);

  snapshot();
  for (int slice = 0; slice < SLICES; slice++) begin
    int expected = int'($floor(16.0 * adc.slice_offset[slice] + 0.5));
    int seen;
    reg_read(REG_SNAP_OFFSET + ADDR_W'(4 * slice), data);
    seen = int'(signed'(data));
    if (seen - expected > worst) worst = seen - expected;
    if (expected - seen > worst) worst = expected - seen;
    expect_that(seen - expected <= 16 && expected - seen <= 16, $sformatf(
                "slice %0d offset %0d sixteenths, true %0d", slice, seen, expected));
  end
  $display("offset tracking after %0d blocks: largest error %0d sixteenths of an LSB", blocks,
           worst);
  sink.armed = 1'b1;
  run_blocks(1000);
  check_sink("offsets tracked");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// DISPATCH

task automatic run_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "ser_lr": test_ser();
    "sr_prbs31": test_prbs31(VARIANT_SR);
    "lr_prbs31_slicer": test_prbs31(VARIANT_LR);
    "latency_sr": test_latency(VARIANT_SR);
    "latency_lr": test_latency(VARIANT_LR);
    "commits_sr": test_commits(VARIANT_SR);
    "commits_lr": test_commits(VARIANT_LR);
    "cdr_sr_0ppm": test_cdr(VARIANT_SR, 0.0);
    "cdr_sr_p200ppm": test_cdr(VARIANT_SR, 200.0);
    "cdr_sr_m200ppm": test_cdr(VARIANT_SR, -200.0);
    "cdr_sr_p300ppm": test_cdr(VARIANT_SR, 300.0);
    "cdr_sr_m300ppm": test_cdr(VARIANT_SR, -300.0);
    "cdr_sr_wrap": test_cdr_wrap(VARIANT_SR);
    "cdr_lr_0ppm": test_cdr(VARIANT_LR, 0.0);
    "cdr_lr_p200ppm": test_cdr(VARIANT_LR, 200.0);
    "cdr_lr_m200ppm": test_cdr(VARIANT_LR, -200.0);
    "cdr_lr_p300ppm": test_cdr(VARIANT_LR, 300.0);
    "cdr_lr_m300ppm": test_cdr(VARIANT_LR, -300.0);
    "cdr_lr_wrap": test_cdr_wrap(VARIANT_LR);
    "valid_drop_sr": test_valid_drop(VARIANT_SR, 1'b0, 1'b0);
    "valid_drop_sr_precode": test_valid_drop(VARIANT_SR, 1'b1, 1'b0);
    "valid_drop_lr": test_valid_drop(VARIANT_LR, 1'b0, 1'b0);
    "valid_drop_lr_mlse_precode": test_valid_drop(VARIANT_LR, 1'b1, 1'b1);
    "reset_apb_sr": test_reset_apb(VARIANT_SR);
    "reset_apb_lr": test_reset_apb(VARIANT_LR);
    "reset_dsp_sr": test_reset_dsp(VARIANT_SR);
    "reset_dsp_lr": test_reset_dsp(VARIANT_LR);
    "offset_sr": test_offsets(VARIANT_SR);
    "offset_lr": test_offsets(VARIANT_LR);
    default: begin
      bit found;
      run_mon_test(name, found);
      if (!found) run_mlse_test(name, found);
      if (!found) run_cdr_test(name);
    end
  endcase
endtask
