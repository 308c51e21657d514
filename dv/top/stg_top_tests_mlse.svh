// Top-level tests of the LR MLSE against the reference model and the transmitted stream.

localparam real MLSE_NOISE_RMS = 3.25;  // ADC codes, a few hundred wrong symbols per run
localparam int MLSE_SWITCHES = 16;

// Thresholds wide enough that the flags of both sources fire on a noiseless channel
localparam int WIDE_REL_THR = 64;
localparam int WIDE_MARGIN = 20;

// Alpha values of the commits under traffic, 128 = 1.0
localparam int MLSE_ALPHAS_MANUAL[6] = '{48, 80, 64, 40, 88, 64};
localparam int MLSE_ALPHAS_LOOP[3] = '{56, 72, 64};

// CONFIGURATION

// Taps of the taps file, MLSE on, manual phase, committed from bank 0
task automatic configure_mlse(stg_taps_file taps, bit precode);
  /*verilator no_inline_task*/
  write_coef(0, taps.coefficients, taps.feedback, taps.levels);
  write_shape(0, taps.taps, taps.main);
  bank_write(0, BANK_MLSE, 32'h1);
  ctrl_write(CTRL_CDR, cdr_word(1'b1, taps.pi_code));
  ctrl_write(CTRL_DECODE, decode_word(precode, 1'b0, 1'b0));
  commit_ok(groups(1, 1, 1, 0, 1), 0);
  cfg_precode = precode;
  cfg_mlse = 1'b1;
endtask

// Reliability threshold and slicer margin in both banks, for the next COEF commits
task automatic widen_thresholds();
  /*verilator no_inline_task*/
  int rel_thr;
  int margin;
  if (!$value$plusargs("rel_thr=%d", rel_thr)) rel_thr = WIDE_REL_THR;
  if (!$value$plusargs("margin=%d", margin)) margin = WIDE_MARGIN;
  for (int bank = 0; bank < 2; bank++)
    bank_write(bank, BANK_THRESH, {16'b0, 8'(margin), 8'(rel_thr)});
endtask

// A noiseless run that never raises rx_reliability would not compare the flags
function automatic void check_flagged(string step);
  expect_that(sink.flagged > 0 && sink.flagged < sink.symbols, $sformatf(
              "%s: %0d of %0d symbols flagged", step, sink.flagged, sink.symbols));
endfunction

// Commits one mask from the free bank and checks that it flipped exactly once
task automatic commit_counted(group_mask_t mask, string step);
  /*verilator no_inline_task*/
  longint flips = flips_seen;
  commit_ok(mask, free_bank());
  expect_that(flips_seen == flips + 1, $sformatf(
              "%s: %0d flips for one commit", step, flips_seen - flips));
endtask

// RELIABILITY ACCOUNTING

// Wrong output symbols against the transmitted stream, sorted by the flag on rx_reliability and
// by the MLSE decisions and flags of the model behind them
typedef struct {
  longint symbols;
  longint wrong;
  longint flagged_wrong;
  longint unflagged_wrong;
  longint source_missed;   // unflagged, and no wrong decision behind it was flagged
  longint flag_lost;       // unflagged, though a wrong decision behind it was flagged
  longint carried;         // flagged only through the previous symbol's flag
  longint carried_across;  // the same on lane 0, from the last symbol of the previous block
  longint no_cause;        // wrong with both decisions behind it right
  longint rule_wrong;      // rx_reliability differs from the precoding rule
  longint wrong_decisions;
  longint flagged_decisions;
} flag_count_t;

bit flag_watch = 1'b0;
flag_count_t flag_count;
int truth_line[$];  // line level index of every transmitted symbol, from truth_base on
longint truth_base = 0;

// Level index of transmitted symbol m on the line, after the precoder
function automatic int line_index(longint symbol);
  if (symbol < 0) return 0;
  return truth_line[symbol-truth_base];
endfunction

// The block on rx_data, read after the bench's negative-edge step: the sink has just counted it
// and the model has stepped once past it
function automatic void account_block();
  stg_ref_block block = model.get(model.index - 1 - longint'(spec_data_latency()));
  stg_ref_block previous = model.get(model.index - 2 - longint'(spec_data_latency()));
  longint first = (sink.cycles - 1) * LANES - sink.delay;
  if (rx_valid !== 1'b1) return;
  if (!block.out_valid) begin
    fail("model block behind a valid output is invalid");
    return;
  end
  if (first - 1 < truth_base || first + LANES > truth_base + longint'(truth_line.size())) begin
    fail($sformatf("transmitted symbols %0d to %0d not kept", first - 1, first + LANES - 1));
    return;
  end
  for (int lane = 0; lane < LANES; lane++) begin
    longint symbol = first + longint'(lane);
    int line = line_index(symbol);
    int line_before = line_index(symbol - 1);
    int sent = cfg_precode ? (line + line_before) % 4 : line;
    int seen = gray_to_index(rx_data[2*lane+:2]);
    bit flag = rx_reliability[lane] === 1'b1;
    int decision = block.source_sym[lane];
    bit decision_flag = block.source_flag[lane];
    int decision_before = (lane == 0) ? previous.source_sym[LANES-1] : block.source_sym[lane-1];
    bit flag_before = (lane == 0) ? previous.source_flag[LANES-1] : block.source_flag[lane-1];
    bit wrong_here = decision != line;
    bit wrong_before = cfg_precode && decision_before != line_before;
    bit rule = cfg_precode ? decision_flag | flag_before : decision_flag;
    flag_count.symbols++;
    if (wrong_here) flag_count.wrong_decisions++;
    if (wrong_here && decision_flag) flag_count.flagged_decisions++;
    if (flag != rule) begin
      flag_count.rule_wrong++;
      if (flag_count.rule_wrong <= 4)
        fail($sformatf("output symbol %0d: rx_reliability %0d, precoding rule gives %0d", symbol,
                       flag, rule));
    end
    if (seen == sent) continue;

    flag_count.wrong++;
    if (!wrong_here && !wrong_before) flag_count.no_cause++;
    if (flag) begin
      flag_count.flagged_wrong++;
      if (!decision_flag && flag_before && wrong_before) begin
        flag_count.carried++;
        if (lane == 0) flag_count.carried_across++;
      end
    end else begin
      flag_count.unflagged_wrong++;
      if ((wrong_here && decision_flag) || (wrong_before && flag_before)) flag_count.flag_lost++;
      else flag_count.source_missed++;
    end
  end
endfunction

function automatic void collect_truth();
  while (tx.line_indices.size() > 0) truth_line.push_back(tx.line_indices.pop_front());
  while (truth_line.size() > 0 && sink.aligned &&
         truth_base < (sink.cycles - 8) * LANES - sink.delay) begin
    void'(truth_line.pop_front());
    truth_base++;
  end
endfunction

// Needs tx.keep_line_indices set before the first symbol
task automatic watch_flags();
  /*verilator no_inline_task*/
  forever begin
    @(negedge clk_dsp);
    #(0.1ns);
    collect_truth();
    if (flag_watch && sink.aligned) account_block();
  end
endtask

// The accounting and the sink count the same blocks, from the next negative edge on
task automatic count_flags(input longint blocks, output flag_count_t counted,
                           output flag_count_t sink_counted);
  /*verilator no_inline_task*/
  longint errors;
  longint flagged_wrong;
  longint unflagged_wrong;
  longint symbols;
  flag_count = '{default: 0};
  @(posedge clk_dsp);
  flag_watch = 1'b1;
  errors = sink.symbol_errors;
  flagged_wrong = sink.flagged_wrong;
  unflagged_wrong = sink.unflagged_wrong;
  symbols = sink.symbols;
  run_blocks(blocks);
  @(posedge clk_dsp);
  flag_watch = 1'b0;
  counted = flag_count;
  sink_counted = '{default: 0};
  sink_counted.symbols = sink.symbols - symbols;
  sink_counted.wrong = sink.symbol_errors - errors;
  sink_counted.flagged_wrong = sink.flagged_wrong - flagged_wrong;
  sink_counted.unflagged_wrong = sink.unflagged_wrong - unflagged_wrong;
endtask

// PRBS31 WITH THE MLSE

task automatic test_mlse_prbs31();
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  if (!needs(VARIANT_LR)) return;
  watchdog_limit = 3 * prbs_blocks() + 20000;
  power_on();
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  source = SOURCE_CHANNEL;
  configure_mlse(taps, 1'b0);
  settle_manual(taps.pi_code);
  sink.armed = 1'b1;
  run_blocks(prbs_blocks());
  check_sink("PRBS31, MLSE on");
  $display("MLSE PRBS31: %0d symbols, %0d flagged", sink.symbols, sink.flagged);
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// MLSE ENABLE AND DISABLE UNDER TRAFFIC

// Every flip puts the warm-up of the first block of the new set in the last block of the old
// one, and the lookahead of the last old block in the first new one. The middle commits change
// alpha with the enable, so the warm-up of the first enabled block meets new references.
task automatic test_mlse_switch(bit precode);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  int           alphas[4] = '{48, 80, 56, 72};
  if (!needs(VARIANT_LR)) return;
  watchdog_limit = 60000;
  power_on();
  make_channel(taps, PATTERN_PRBS31, precode);
  source = SOURCE_CHANNEL;
  ctrl_write(CTRL_EPOCH, 32'd4);
  widen_thresholds();
  configure_taps(taps, 1'b1, precode);
  settle_manual(taps.pi_code);
  sink.armed = 1'b1;
  run_blocks(300);
  check_sink("slicer before the switches");

  for (int step = 0; step < MLSE_SWITCHES; step++) begin
    bit          enable = (step % 2 == 0);
    bit          with_alpha = (step >= 4 && step < 8);
    int          bank = free_bank();
    group_mask_t mask = groups(with_alpha, 0, 1, 0, 0);
    bank_write(bank, BANK_MLSE, {31'b0, enable});
    if (with_alpha) write_coef(bank, taps.coefficients, alphas[step-4], taps.levels);
    if (step == 8) begin
      write_coef(bank, taps.coefficients, taps.feedback, taps.levels);
      mask = groups(1, 0, 1, 0, 0);
    end
    commit_counted(mask, $sformatf("switch %0d", step));
    cfg_mlse = enable;
    run_blocks(40 + 13 * step);
    check_sink($sformatf("MLSE %s (switch %0d%s)", enable ? "on" : "off", step,
                         with_alpha ? $sformatf(", alpha %0d", alphas[step-4]) : ""));
  end
  $display("MLSE switches: %0d flips, %0d symbols, %0d flagged, %0d symbol errors, %0d slips",
           flips_seen, sink.symbols, sink.flagged, sink.symbol_errors, sink.slips);
  check_flagged("MLSE switches");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// ALPHA UNDER TRAFFIC

task automatic test_mlse_alpha();
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  if (!needs(VARIANT_LR)) return;
  watchdog_limit = 80000;
  power_on();
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  source = SOURCE_CHANNEL;
  widen_thresholds();
  configure_mlse(taps, 1'b0);
  settle_manual(taps.pi_code);
  sink.armed = 1'b1;
  run_blocks(300);
  check_sink("MLSE on, preset alpha");

  foreach (MLSE_ALPHAS_MANUAL[i]) begin
    write_coef(free_bank(), taps.coefficients, MLSE_ALPHAS_MANUAL[i], taps.levels);
    commit_counted(groups(1, 0, 0, 0, 0), "alpha commit");
    run_blocks(500);
    check_sink($sformatf("alpha %0d, manual phase", MLSE_ALPHAS_MANUAL[i]));
  end

  // The same with the loop in the tracking gear, so the slicer errors of the new alpha steer it
  write_tracking_gear(free_bank());
  commit_counted(groups(0, 0, 0, 1, 0), "tracking gear");
  ctrl_write(CTRL_CDR, cdr_word(1'b0, taps.pi_code));
  commit_counted(groups(0, 0, 0, 0, 1), "loop mode");
  run_blocks(2000);
  check_sink("loop mode");
  foreach (MLSE_ALPHAS_LOOP[i]) begin
    write_coef(free_bank(), taps.coefficients, MLSE_ALPHAS_LOOP[i], taps.levels);
    commit_counted(groups(1, 0, 0, 0, 0), "alpha commit");
    run_blocks(1000);
    check_sink($sformatf("alpha %0d, loop mode", MLSE_ALPHAS_LOOP[i]));
  end
  $display("alpha commits: %0d flips, %0d symbols, %0d flagged, %0d symbol errors, %0d slips, pi_code %0d",
           flips_seen, sink.symbols, sink.flagged, sink.symbol_errors, sink.slips, pi_code);
  check_flagged("alpha commits");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// PRECODED RUN WITH NOISE

// With precoding, a wrong level corrupts its own decoded symbol and the next one, and the flag
// of the output symbol is its own decision's flag or the previous one's
task automatic test_mlse_precode_noise();
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  real          noise;
  longint       blocks = (LANES <= 32) ? 10000 : 2000;
  flag_count_t  counted;
  flag_count_t  sink_counted;
  if (!needs(VARIANT_LR)) return;
  if (!$value$plusargs("noise_rms=%f", noise)) noise = MLSE_NOISE_RMS;
  watchdog_limit = 3 * blocks + 20000;
  power_on();
  make_channel(taps, PATTERN_PRBS31, 1'b1);
  tx.keep_line_indices = 1'b1;
  fork
    watch_flags();
  join_none
  source = SOURCE_CHANNEL;
  configure_mlse(taps, 1'b1);
  settle_manual(taps.pi_code);
  sink.armed = 1'b1;
  run_blocks(300);
  check_sink("precoded, MLSE on, no noise");

  channel.noise_rms = noise;
  wait_cycles(PI_LATENCY + spec_data_latency() + 8);
  count_flags(blocks, counted, sink_counted);

  $display("precoded MLSE at noise %0.2f codes rms: %0d symbols, %0d wrong, %0d flagged, %0d without a flag",
           noise, counted.symbols, counted.wrong, counted.flagged_wrong, counted.unflagged_wrong);
  $display("  wrong without a flag: %0d behind decisions the MLSE did not flag, %0d behind a flagged decision",
           counted.source_missed, counted.flag_lost);
  $display("  flagged through the previous symbol only: %0d (%0d across a block boundary)",
           counted.carried, counted.carried_across);
  $display("  MLSE decisions: %0d wrong, %0d of them flagged; rx_reliability off the rule on %0d symbols",
           counted.wrong_decisions, counted.flagged_decisions, counted.rule_wrong);
  $display("  PCS sink over the same blocks: %0d symbols, %0d wrong, %0d flagged, %0d without a flag",
           sink_counted.symbols, sink_counted.wrong, sink_counted.flagged_wrong,
           sink_counted.unflagged_wrong);

  expect_that(counted.wrong >= 100, $sformatf(
              "%0d wrong symbols, the noise must give at least 100", counted.wrong));
  expect_that(counted.carried > 0, "some wrong symbol is flagged only through the previous flag");
  expect_that(counted.flag_lost == 0, $sformatf(
              "%0d wrong symbols without a flag behind a flagged decision", counted.flag_lost));
  expect_that(counted.rule_wrong == 0, $sformatf(
              "rx_reliability off the precoding rule on %0d symbols", counted.rule_wrong));
  expect_that(counted.no_cause == 0, $sformatf(
              "%0d wrong symbols with right decisions behind them (bench alignment)",
              counted.no_cause));
  expect_that(counted.symbols == sink_counted.symbols && counted.wrong == sink_counted.wrong &&
              counted.flagged_wrong == sink_counted.flagged_wrong &&
              counted.unflagged_wrong == sink_counted.unflagged_wrong,
              "accounting and PCS sink count the same symbols and errors");
  expect_that(sink.slips == 0, $sformatf("%0d symbol slips", sink.slips));
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// DISPATCH

task automatic run_mlse_test(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "lr_prbs31_mlse": test_mlse_prbs31();
    "mlse_switch_lr": test_mlse_switch(1'b0);
    "mlse_switch_lr_precode": test_mlse_switch(1'b1);
    "mlse_alpha_lr": test_mlse_alpha();
    "mlse_precode_noise_lr": test_mlse_precode_noise();
    default: found = 1'b0;
  endcase
endtask
