// WAITS

task automatic wait_cycles(longint cycles);
  /*verilator no_inline_task*/
  repeat (cycles) @(posedge clk_dsp);
endtask

task automatic wait_pclk(int cycles);
  /*verilator no_inline_task*/
  repeat (cycles) @(apb.cb);
endtask

// REGISTER ACCESS

int active_bank = -1;  // bank committed last, -1 when none is active

task automatic reg_read(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
  /*verilator no_inline_task*/
  logic slverr;
  apb.read(addr, data, slverr);
  if (slverr) fail($sformatf("read of 0x%03h returned PSLVERR", addr));
endtask

// Accepted bank and shadow writes are passed on to the model
task automatic reg_write_status(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                                output logic slverr);
  /*verilator no_inline_task*/
  apb.write(addr, data, 4'hf, slverr);
  if (!slverr && model != null) model.apb_write(addr, data, 4'hf);
endtask

task automatic reg_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
  /*verilator no_inline_task*/
  logic slverr;
  reg_write_status(addr, data, slverr);
  if (slverr) fail($sformatf("write of 0x%08h to 0x%03h returned PSLVERR", data, addr));
endtask

task automatic bank_write(int bank, int word, logic [31:0] data);
  /*verilator no_inline_task*/
  reg_write((bank == 0 ? REG_BANK0 : REG_BANK1) + ADDR_W'(4 * word), data);
endtask

task automatic ctrl_write(int word, logic [31:0] data);
  /*verilator no_inline_task*/
  reg_write(REG_CTRL + ADDR_W'(4 * word), data);
endtask

// CONFIGURATION WORDS

function automatic logic [31:0] gear_word(int kp, int ki, int pmax, bit faid_en);
  return {7'b0, faid_en, 8'(pmax), 3'b0, 5'(ki), 3'b0, 5'(kp)};
endfunction

function automatic logic [31:0] cdr_word(bit manual, int code, int ctle = 8);
  return {12'b0, 4'(ctle), 1'b0, 7'(code), 7'b0, manual};
endfunction

function automatic logic [31:0] decode_word(bit precode, bit lane_rev, bit bit_swap);
  return {29'b0, bit_swap, lane_rev, precode};
endfunction

function automatic logic [31:0] adapt_word(bit freeze, int mu_ffe, int mu_level, int mu_fb,
                                          int leak);
  return {4'b0, 4'(leak), 4'b0, 4'(mu_fb), 4'(mu_level), 4'(mu_ffe), 7'b0, freeze};
endfunction

function automatic logic [31:0] hold_word(logic [NT_MAX-1:0] taps, bit feedback, bit levels);
  return {6'b0, levels, feedback, taps};
endfunction

function automatic logic [31:0] bound_word(int bound_tap, int bound_fb, int level_min,
                                          int level_max);
  return {1'b0, 7'(level_max), 1'b0, 7'(level_min), 1'b0, 7'(bound_fb), 8'(bound_tap)};
endfunction

task automatic write_shape(int bank, int taps, int main);
  /*verilator no_inline_task*/
  bank_write(bank, BANK_SHAPE, {19'b0, 5'(main), 3'b0, 5'(taps)});
endtask

// Taps beyond the list are written as zero
task automatic write_coef(int bank, int coefficients[$], int feedback, int levels[4]);
  /*verilator no_inline_task*/
  for (int word = 0; word < NT; word++)
    bank_write(bank, BANK_FFE + word, {
               23'b0, 9'(word < coefficients.size() ? coefficients[word] : 0)});
  bank_write(bank, BANK_FEEDBACK, {24'b0, 8'(feedback)});
  bank_write(bank, BANK_LEVELS, {8'(levels[3]), 8'(levels[2]), 8'(levels[1]), 8'(levels[0])});
endtask

task automatic write_gear(int bank, int kp, int ki, int pmax, bit faid_en, int faid_step);
  /*verilator no_inline_task*/
  bank_write(bank, BANK_GEAR0, gear_word(kp, ki, pmax, faid_en));
  bank_write(bank, BANK_GEAR1, {24'b0, 8'(faid_step)});
endtask

task automatic write_tracking_gear(int bank);
  /*verilator no_inline_task*/
  gear_grp_t gear = gear_trk_default();
  write_gear(bank, gear.kp, gear.ki, gear.pmax, gear.faid_en, gear.faid_step);
endtask

// Candidate tracking gear of a study run, the reset value with +kp_trk, +ki_trk and +pmax_trk
function automatic gear_grp_t tracking_trial(output bit changed);
  gear_grp_t gear = gear_trk_default();
  int value;
  changed = 1'b0;
  if ($value$plusargs("kp_trk=%d", value)) begin
    gear.kp = 5'(value);
    changed = 1'b1;
  end
  if ($value$plusargs("ki_trk=%d", value)) begin
    gear.ki = 5'(value);
    changed = 1'b1;
  end
  if ($value$plusargs("pmax_trk=%d", value)) begin
    gear.pmax = 8'(value);
    changed   = 1'b1;
  end
  return gear;
endfunction

// The sequencer's tracking preset of a study run, written to CTRL only when a candidate is given
task automatic write_tracking_trial();
  /*verilator no_inline_task*/
  bit        changed;
  gear_grp_t gear = tracking_trial(changed);
  if (!changed) return;
  $display("study: tracking preset kp %0d ki %0d pmax %0d", gear.kp, gear.ki, gear.pmax);
  ctrl_write(CTRL_GEAR_TRK0, gear_word(gear.kp, gear.ki, gear.pmax, gear.faid_en));
  ctrl_write(CTRL_GEAR_TRK1, {24'b0, 8'(gear.faid_step)});
endtask

function automatic int free_bank();
  return (active_bank == 0) ? 1 : 0;
endfunction

function automatic group_mask_t groups(bit coef, bit shape, bit mlse, bit gear, bit ctrl);
  return {ctrl, gear, mlse, shape, coef};
endfunction

// COMMITS

// Result: 1 done, 2 aborted, -1 refused with PSLVERR
task automatic commit(input group_mask_t mask, input int bank, output int result);
  /*verilator no_inline_task*/
  logic        slverr;
  logic [31:0] status;
  int          polls = 0;
  apb.write(REG_COMMIT, {23'b0, 1'(bank), 3'b0, mask}, 4'hf, slverr);
  if (slverr) begin
    result = -1;
    return;
  end
  model.commit_accepted(mask, 1'(bank));
  do begin
    reg_read(REG_COMMIT_STATUS, status);
    polls++;
  end while (status[0] && polls < 5000);
  if (status[0]) fail($sformatf("commit of mask 0x%02h still busy after %0d polls", mask, polls));
  result = int'(status[2:1]);
  if (result == RESULT_ABORTED) model.commit_dropped();
  if (result == RESULT_DONE && (mask & 5'b01111) != 0) active_bank = bank;
endtask

task automatic commit_ok(group_mask_t mask, int bank);
  /*verilator no_inline_task*/
  int result;
  commit(mask, bank, result);
  if (result != RESULT_DONE)
    fail($sformatf(
         "commit of mask 0x%02h from bank %0d ended with %0d, expected done", mask, bank, result));
endtask

// Polls COMMIT_STATUS.ready; returns the pclk cycles it took
task automatic wait_ready(output int waited);
  /*verilator no_inline_task*/
  logic [31:0] status;
  int          start = apb_edges;
  do reg_read(REG_COMMIT_STATUS, status); while (!status[5] && apb_edges - start < 2000);
  waited = apb_edges - start;
  if (!status[5]) fail("COMMIT_STATUS.ready stays low");
endtask

// SNAPSHOT

task automatic snapshot();
  /*verilator no_inline_task*/
  logic        slverr;
  logic [31:0] status;
  int          polls = 0;
  apb.write(REG_CMD, 32'h2, 4'hf, slverr);
  if (slverr) fail("CMD SNAPSHOT returned PSLVERR");
  do begin
    reg_read(REG_CMD_STATUS, status);
    polls++;
  end while (status[CMD_SNAPSHOT] && polls < 200);
  expect_that(!status[CMD_SNAPSHOT] && status[8], "snapshot completes");
endtask

// RESETS

task automatic power_on();
  /*verilator no_inline_task*/
  int waited;
  apb.presetn = 1'b0;
  dsp_reset_hold = 1'b1;
  model = new();
  model_on = 1'b1;
  direct_rng = new(seed ^ 64'h0d15_ea5e);
  wait_pclk(4);
  wait_cycles(8);
  @(apb.cb);
  apb.presetn <= 1'b1;
  @(posedge clk_dsp);
  dsp_reset_hold = 1'b0;
  wait_ready(waited);
  active_bank = -1;
endtask

// STIMULUS

// Transmitter, channel, PI and ADC for the taps file of the build's variant. The line is the
// channel of +pulse unless the nominal one is asked for; the taps stay those of the taps file.
task automatic make_channel(stg_taps_file taps, pattern_e pattern, bit precode, bit nominal = 1'b0);
  /*verilator no_inline_task*/
  tx = new(pattern, seed, precode);
  tx.set_fir(taps.tx_fir, taps.tx_main);
  channel = new(tx, pulse_table(nominal), seed + 1);
  pi = new(pi_latency());
  adc = new(channel, pi, seed + 2);
  sink = new(tx);
  sink.armed = 1'b0;
  sink.report_errors = 1'b0;
  sink.max_search_blocks = 4000;
endtask

// Cycles from pi_code to the sampling phase, PI_LATENCY unless +pi_latency gives another
function automatic int pi_latency();
  int value;
  if ($value$plusargs("pi_latency=%d", value)) return value;
  return PI_LATENCY;
endfunction

function automatic string cases_dir();
  string path;
  if (!$value$plusargs("cases_dir=%s", path)) path = "dv/tests/cases";
  return path;
endfunction

function automatic string pulse_table(bit nominal);
  string path;
  if (!nominal && $value$plusargs("pulse=%s", path)) return path;
  return {cases_dir(), (VARIANT == VARIANT_LR) ? "/pulse_lr.txt" : "/pulse_sr.txt"};
endfunction

// Taps file of the variant, or of +taps for a line of its own
function automatic stg_taps_file load_taps();
  string path;
  stg_taps_file taps;
  if (!$value$plusargs("taps=%s", path))
    path = {cases_dir(), (VARIANT == VARIANT_LR) ? "/taps_lr.txt" : "/taps_sr.txt"};
  taps = new(path);
  return taps;
endfunction

// Taps, levels, shape and the manual phase of the taps file, committed from bank 0
task automatic configure_taps(stg_taps_file taps, bit manual, bit precode = 1'b0);
  /*verilator no_inline_task*/
  write_coef(0, taps.coefficients, taps.feedback, taps.levels);
  write_shape(0, taps.taps, taps.main);
  if (VARIANT == VARIANT_LR) bank_write(0, BANK_MLSE, 32'h0);
  ctrl_write(CTRL_CDR, cdr_word(manual, taps.pi_code));
  ctrl_write(CTRL_DECODE, decode_word(precode, 1'b0, 1'b0));
  cfg_precode = precode;
  commit_ok(groups(1, 1, VARIANT == VARIANT_LR, 0, 1), 0);
endtask

// Waits for the manual walk to reach the code, then for the pipeline and the PI to follow
task automatic settle_manual(int code);
  /*verilator no_inline_task*/
  int waited = 0;
  while (int'(pi_code) != code && waited < 1000) begin
    wait_cycles(1);
    waited++;
  end
  expect_that(int'(pi_code) == code, $sformatf(
              "manual walk reaches code %0d (at %0d)", code, pi_code));
  wait_cycles(PI_LATENCY + spec_data_latency() + 8);
endtask

// Counts sink symbols; returns once the count grew by the given number of blocks
task automatic run_blocks(longint blocks);
  /*verilator no_inline_task*/
  longint target = sink.symbols + blocks * LANES;
  longint limit = cycle + 2 * blocks + 4 * longint'(sink.max_search_blocks);
  while (sink.symbols < target && cycle < limit) wait_cycles(1);
  expect_that(sink.symbols >= target, $sformatf(
              "sink counted %0d of %0d symbols", sink.symbols, target));
endtask

// Aligned, no slip and no error since the last clear
function automatic void check_sink(string step);
  expect_that(sink.aligned, $sformatf("%s: PCS sink aligned", step));
  expect_that(sink.slips == 0, $sformatf("%s: %0d symbol slips", step, sink.slips));
  expect_that(sink.symbol_errors == 0, $sformatf(
              "%s: %0d symbol errors in %0d", step, sink.symbol_errors, sink.symbols));
endfunction

// END OF TEST

task automatic finish_test();
  /*verilator no_inline_task*/
  if (sink != null) sink.report("PCS sink");
  if (model_on)
    $display(
        "reference model: %0d cycles compared, %0d mismatches", model_checked, model_mismatches
    );
  $display("phase-code step bound: %0d updates checked, %0d violations", bound_checked,
           bound_violations);
  if (failures == 0) begin
    $display("TEST %s PASSED", test_name);
    $finish;
  end else begin
    $display("TEST %s FAILED: %s (%0d failed checks)", test_name, first_failure, failures);
    $fatal(1, "test failed");
  end
endtask
