// MONITOR TEST STATE

bit mon_started = 1'b0;
bit mon_pause = 1'b0;  // every block invalid while set
int mon_drop_period = 0;  // one invalid block in this many, 0 for none
int mon_pclk = 0;  // falling pclk edges
bit irq_high = 1'b0;
int irq_rises[$];  // falling pclk edge on which irq was first seen high
int mon_drop_phase = 0;

localparam int HIST_ZERO_BIN = 8 * 32 + 16;  // y_0 = y_1 = 0
localparam int SNAP_SYNC_BIT = 24;
localparam int HIST_DONE_BIT = 31;
localparam int CMD_NOT_SERVED_LSB = 16;
localparam int HIST_CLEAR_WAIT = 600;  // DSP cycles, longer than the 512-cycle clear
localparam int DRAIN_WAIT = 64;  // DSP cycles for the pipeline to empty of valid blocks

// Background processes for the pause, the periodic drops and the irq edges
task automatic mon_start();
  /*verilator no_inline_task*/
  if (mon_started) return;
  mon_started = 1'b1;
  fork
    forever begin
      @(posedge clk_dsp);
      if (mon_pause) drop_next = 1'b1;
      if (mon_drop_period > 0) begin
        mon_drop_phase++;
        if (mon_drop_phase >= mon_drop_period) begin
          mon_drop_phase = 0;
          drop_next = 1'b1;
        end
      end
    end
    forever begin
      @(negedge pclk);
      mon_pclk++;
      if (irq === 1'b1 && !irq_high) irq_rises.push_back(mon_pclk);
      irq_high = irq === 1'b1;
    end
  join_none
endtask

// REGISTER WORDS

function automatic logic [31:0] mon_word(int poly, bit prbs_en, bit hist_mode, int snr_window);
  return {20'b0, 4'(snr_window), 4'b0, hist_mode, prbs_en, 2'(poly)};
endfunction

// COMMANDS AND READOUT

task automatic command(int which);
  /*verilator no_inline_task*/
  logic        slverr;
  logic [31:0] status;
  int          polls = 0;
  apb.write(REG_CMD, 32'(1 << which), 4'hf, slverr);
  if (slverr) fail($sformatf("CMD %0d returned PSLVERR", which));
  do begin
    reg_read(REG_CMD_STATUS, status);
    polls++;
  end while (status[which] && polls < 200);
  expect_that(!status[which], $sformatf("CMD %0d completes", which));
  expect_that(!status[CMD_NOT_SERVED_LSB+which], $sformatf("CMD %0d served", which));
endtask

// Snapshot of the monitor fields, with the model blocks around it
task automatic mon_snapshot(output mon_status_t seen, output longint first, output longint last);
  /*verilator no_inline_task*/
  logic [31:0] word;
  first = model.index - 1;
  snapshot();
  last = model.index;
  seen = '0;
  reg_read(REG_SNAP_PRBS_ERR, word);
  seen.prbs_errors = word;
  reg_read(REG_SNAP_PRBS_BITS, word);
  seen.prbs_bits = {word, 16'b0};
  reg_read(REG_SNAP_SET, word);
  seen.prbs_sync = word[SNAP_SYNC_BIT];
  reg_read(REG_SNAP_SNR_SIG, word);
  seen.snr_signal = word;
  reg_read(REG_SNAP_SNR_ERR, word);
  seen.snr_error = word;
endtask

function automatic string status_text(mon_status_t status);
  return $sformatf(
      "errors %0d, bits/2^16 %0d, sync %0d, SNR %0d / %0d",
      status.prbs_errors,
      status.prbs_bits[47:16],
      status.prbs_sync,
      status.snr_signal,
      status.snr_error
  );
endfunction

// The snapshot must equal the model's monitor status after one edge of its window
task automatic check_snapshot(string step, output mon_status_t seen);
  /*verilator no_inline_task*/
  longint first;
  longint last;
  longint found;
  mon_snapshot(seen, first, last);
  found = model.mon.snapshot_edge(seen, first - 2, last + 1);
  if (found < 0)
    fail($sformatf(
         "%s: snapshot (%s) matches no edge of blocks %0d to %0d; model after the last: %s",
         step,
         status_text(
             seen
         ),
         first - 2,
         last + 1,
         status_text(
             model.mon.status_at(last)
         )
         ));
  else $display("%s: snapshot %s", step, status_text(seen));
endtask

task automatic hist_read(input int bin, output int count, output longint first,
                         output longint last);
  /*verilator no_inline_task*/
  logic [31:0] word;
  int          polls = 0;
  first = model.index - 1;
  reg_write(REG_HIST_ADDR, 32'(bin));
  do begin
    reg_read(REG_HIST_DATA, word);
    polls++;
  end while (!word[HIST_DONE_BIT] && polls < 2000);
  last = model.index;
  expect_that(word[HIST_DONE_BIT], $sformatf("histogram read of bin %0d completes", bin));
  count = int'(word[15:0]);
endtask

// Every bin against the model once nothing is in flight
task automatic check_hist(string step, output int filled);
  /*verilator no_inline_task*/
  int count;
  longint first;
  longint last;
  int wrong = 0;
  longint total = 0;
  filled = 0;
  for (int bin = 0; bin < HIST_BINS; bin++) begin
    hist_read(bin, count, first, last);
    total += count;
    if (count != 0) filled++;
    if (count != model.mon.hist[bin]) begin
      wrong++;
      if (wrong <= 4)
        fail($sformatf(
             "%s: bin %0d (row %0d, column %0d) reads %0d, model %0d",
             step,
             bin,
             bin / 32,
             bin % 32,
             count,
             model.mon.hist[bin]
             ));
    end
  end
  $display("%s: %0d bins read, %0d filled, %0d samples, %0d bins differ from the model", step,
           HIST_BINS, filled, total, wrong);
endtask

// A read while counting returns a count the bin had at some point during the read
task automatic check_hist_live(string step, int bin, int slack);
  /*verilator no_inline_task*/
  int     count;
  longint first;
  longint last;
  int     low;
  int     high;
  hist_read(bin, count, first, last);
  low  = model.mon.hist_at(bin, first - slack);
  high = model.mon.hist_at(bin, last + 2);
  expect_that(count >= low && count <= high, $sformatf(
              "%s: bin %0d read %0d while counting, model %0d to %0d over the read",
              step,
              bin,
              count,
              low,
              high
              ));
endtask

task automatic irq_status(output logic [31:0] status);
  /*verilator no_inline_task*/
  reg_read(REG_IRQ_STATUS, status);
endtask

task automatic irq_clear(logic [31:0] bits);
  /*verilator no_inline_task*/
  reg_write(REG_IRQ_STATUS, bits);
endtask

// Pause: every block invalid until the pipeline holds no valid block
task automatic pause_traffic();
  /*verilator no_inline_task*/
  mon_pause = 1'b1;
  wait_cycles(DRAIN_WAIT);
endtask

task automatic resume_traffic();
  /*verilator no_inline_task*/
  mon_pause = 1'b0;
endtask

// HIST_RUN on a quiet pipeline, so the model starts counting on the same block
task automatic hist_start();
  /*verilator no_inline_task*/
  pause_traffic();
  command(CMD_HIST_RUN);
  wait_cycles(HIST_CLEAR_WAIT);
  model.mon.hist_run();
  resume_traffic();
endtask

task automatic hist_finish();
  /*verilator no_inline_task*/
  pause_traffic();
  command(CMD_HIST_STOP);
  model.mon.hist_stop();
  wait_cycles(8);
endtask

// LINK

// Channel with fixed taps at the manual phase, monitors set by the CTRL word
task automatic mon_link(pattern_e pattern, bit precode, logic [31:0] monitors, bit lane_rev = 1'b0,
                        bit bit_swap = 1'b0, real noise = 0.0);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  power_on();
  mon_start();
  make_channel(taps, pattern, precode);
  channel.noise_rms = noise;
  source = SOURCE_CHANNEL;
  ctrl_write(CTRL_MON, monitors);
  configure_taps(taps, 1'b1, precode);
  if (lane_rev || bit_swap) begin
    ctrl_write(CTRL_DECODE, decode_word(precode, lane_rev, bit_swap));
    commit_ok(groups(0, 0, 0, 0, 1), free_bank());
    cfg_lane_rev = lane_rev;
    cfg_bit_swap = bit_swap;
    sink.lane_reverse = lane_rev;
    sink.bit_swap = bit_swap;
  end
  settle_manual(taps.pi_code);
endtask

task automatic commit_ctrl_word(int word, logic [31:0] data);
  /*verilator no_inline_task*/
  ctrl_write(word, data);
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());
endtask

// ERROR INJECTION

// First transmitted symbol that starts an output block, at least the given blocks ahead of the
// symbols the transmitter has made
function automatic longint block_start(int ahead);
  longint symbol = tx.next_free_bit() / 2 + longint'(ahead) * LANES;
  while ((((symbol + sink.delay) % LANES) + LANES) % LANES != 0) symbol++;
  return symbol;
endfunction

// Inverts count bits of the block starting at symbol, from bit first with the given stride
function automatic void inject_block(longint symbol, int count, int first = 0, int stride = 1);
  for (int i = 0; i < count; i++) tx.inject_error(2 * symbol + longint'(first + i * stride));
endfunction

// Waits until the transmitter has sent every marked bit and the checker has counted it
task automatic wait_injected();
  /*verilator no_inline_task*/
  int waited = 0;
  while (tx.error_at.size() != 0 && waited < 20000) begin
    wait_cycles(1);
    waited++;
  end
  expect_that(tx.error_at.size() == 0, "every injected error was transmitted");
  wait_cycles(4 * spec_data_latency() + 64);
endtask

// PRBS CHECKER

// Errors in separate blocks, a block of 31 errors, then a block of 32 errors and the blocks
// after it. Returns the number the checker must count and the number injected.
task automatic prbs_scenario(output longint counted, output longint injected);
  /*verilator no_inline_task*/
  longint start;
  int     singles[6] = '{1, 2, 1, 3, 1, 5};
  counted  = 0;
  injected = 0;

  // Separate blocks, spread over the block
  start = block_start(8);
  foreach (singles[i]) begin
    inject_block(start + longint'(3 * i) * LANES, singles[i], 7 * i, 3);
    counted += singles[i];
  end
  start += longint'(3 * $size(singles) + 4) * LANES;

  // 31 errors keep sync
  inject_block(start, 31, 1, 2);
  counted += 31;
  start += longint'(6) * LANES;

  // 32 errors: this block and the next two are counted, the third is out of sync and fails to
  // acquire, the fourth acquires unchecked and the fifth is checked again
  inject_block(start, 32, 0, 2);
  inject_block(start + LANES, 2, 9, 5);
  inject_block(start + 2 * LANES, 3, 4, 7);
  inject_block(start + 3 * LANES, 5, 0, 6);
  inject_block(start + 5 * LANES, 1, 17);
  counted += 32 + 2 + 3 + 1;
  injected = counted + 5;
endtask

task automatic test_mon_prbs(variant_e variant, pattern_e pattern, int poly, bit precode,
                             bit lane_rev, bit bit_swap);
  /*verilator no_inline_task*/
  mon_status_t status;
  longint      counted;
  longint      injected;
  longint      lost;
  longint      acquired;
  logic [31:0] word;
  if (!needs(variant)) return;
  watchdog_limit = 60000;
  mon_link(PATTERN_PRBS31, precode, mon_word(poly, 1'b1, 1'b0, 10), lane_rev, bit_swap);
  sink.armed = 1'b1;
  run_blocks(300);

  // The sink aligns on PRBS31, whose delay is unambiguous; the pattern under test follows
  tx.set_pattern(pattern);
  run_blocks(300);
  check_sink("before the errors");

  // Counters cleared on a quiet pipeline; the generator runs on through invalid blocks
  pause_traffic();
  command(CMD_CLEAR);
  model.mon.prbs_clear();
  resume_traffic();
  wait_cycles(2 * spec_data_latency());
  check_snapshot("after CLEAR", status);
  expect_that(status.prbs_sync && status.prbs_errors == 0, $sformatf(
              "checker in sync with no errors after CLEAR: %s", status_text(status)));
  irq_clear(32'h7f);

  lost = model.mon.prbs_lost;
  acquired = model.mon.prbs_acquired;
  prbs_scenario(counted, injected);
  wait_injected();
  pause_traffic();
  check_snapshot("after the errors", status);
  $display("PRBS poly %0d, precode %0d, lane_rev %0d, bit_swap %0d: %0d errors injected, %0d counted, %0d expected",
           poly, precode, lane_rev, bit_swap, injected, status.prbs_errors, counted);
  expect_that(tx.errors_sent == injected, $sformatf(
              "transmitter sent %0d of %0d errors", tx.errors_sent, injected));
  expect_that(status.prbs_errors == 32'(counted), $sformatf(
              "PRBS error count %0d, %0d injected in checked blocks", status.prbs_errors, counted));
  expect_that(model.mon.status.prbs_errors == 32'(counted), $sformatf(
              "model counts %0d, spec rules give %0d", model.mon.status.prbs_errors, counted));
  expect_that(model.mon.prbs_lost == lost + 1 && model.mon.prbs_acquired == acquired + 1,
              "model loses sync once and acquires once");
  expect_that(status.prbs_sync, "checker back in sync");
  irq_status(word);
  expect_that(word[EV_PRBS], "PRBS event raised");

  // Disabled: counts held, sync dropped
  resume_traffic();
  commit_ctrl_word(CTRL_MON, mon_word(poly, 1'b0, 1'b0, 10));
  inject_block(block_start(8), 4, 3, 3);
  wait_injected();
  check_snapshot("disabled", status);
  expect_that(!status.prbs_sync && status.prbs_errors == 32'(counted), $sformatf(
              "disabled checker holds its count and drops sync: %s", status_text(status)));
  check_sink("PRBS link");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// HISTOGRAM

task automatic test_mon_hist(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  int                  filled;
  logic         [31:0] word;
  int                  zeros[$];
  if (!needs(variant)) return;
  watchdog_limit = 110000;
  mon_link(PATTERN_PRBS31, 1'b0, mon_word(2, 1'b0, 1'b0, 10), 1'b0, 1'b0, 3.0);

  // Previous symbol against the current one, with reads while counting
  hist_start();
  wait_cycles(1500);
  mon_drop_period = 40;
  for (int i = 0; i < 12; i++) check_hist_live("mode 0", model.mon.hits[$].bin, 120);
  mon_drop_period = 0;
  wait_cycles(1000);
  hist_finish();
  check_hist("mode 0", filled);
  expect_that(filled >= 40, $sformatf("mode 0 fills %0d bins", filled));

  // Slice pair of lane 1, with the first slice moving
  commit_ctrl_word(CTRL_MON, mon_word(2, 1'b0, 1'b1, 10));
  hist_start();
  for (int i = 0; i < 16; i++) begin
    wait_cycles(150);
    adc.first_slice = (adc.first_slice + 5) % SLICES;
  end
  hist_finish();
  check_hist("mode 1", filled);
  expect_that(filled >= 64, $sformatf("mode 1 fills %0d bins", filled));

  // Zero taps put every sample in one bin: back-to-back hits, then saturation
  for (int tap = 0; tap < NT; tap++) zeros.push_back(0);
  write_coef(free_bank(), zeros, taps.feedback, taps.levels);
  ctrl_write(CTRL_MON, mon_word(2, 1'b0, 1'b0, 10));
  pause_traffic();
  commit_ok(groups(1, 0, 0, 0, 1), free_bank());
  reg_write(REG_IRQ_ENABLE, 32'(1 << EV_HIST_FULL));
  irq_clear(32'h7f);
  hist_start();
  for (int i = 0; i < 8; i++) begin
    wait_cycles(200 + 37 * i);
    check_hist_live("one bin", HIST_ZERO_BIN, 16);
    check_hist_live("one bin, other", (i * 67) % HIST_BINS == HIST_ZERO_BIN ? 0 : (i * 67) % HIST_BINS,
                    16);
  end
  while (model.mon.hist[HIST_ZERO_BIN] < HIST_MAX - 300) wait_cycles(100);
  irq_status(word);
  expect_that(!word[EV_HIST_FULL] && irq === 1'b0, $sformatf(
              "no HIST_FULL below the limit (bin at %0d)", model.mon.hist[HIST_ZERO_BIN]));
  wait_cycles(600);
  expect_that(model.mon.hist_full_events.size() > 1, $sformatf(
              "model raised HIST_FULL %0d times", model.mon.hist_full_events.size()));
  wait_pclk(8);
  irq_status(word);
  expect_that(word[EV_HIST_FULL] && irq === 1'b1, "HIST_FULL raised with irq at saturation");

  // Saturated updates raise the event again after a clear
  irq_clear(32'(1 << EV_HIST_FULL));
  wait_pclk(40);
  irq_status(word);
  expect_that(word[EV_HIST_FULL], "HIST_FULL raised again by saturated updates");
  hist_finish();
  irq_clear(32'(1 << EV_HIST_FULL));
  wait_pclk(40);
  irq_status(word);
  expect_that(!word[EV_HIST_FULL] && irq === 1'b0, "HIST_FULL stays clear once counting stops");
  check_hist("saturation", filled);
  expect_that(filled == 1 && model.mon.hist[HIST_ZERO_BIN] == HIST_MAX,
              "only the zero bin is filled, at 65,535");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// SNR METER

task automatic test_mon_snr(variant_e variant);
  /*verilator no_inline_task*/
  mon_status_t status;
  int          windows[3] = '{6, 10, 3};
  if (!needs(variant)) return;
  watchdog_limit = 40000;
  power_on();
  mon_start();
  check_snapshot("SNR before traffic", status);
  expect_that(status.snr_signal == 0 && status.snr_error == 0, "SNR sums read 0 before a window");
  mon_link(PATTERN_PRBS31, 1'b0, mon_word(2, 1'b0, 1'b0, windows[0]), 1'b0, 1'b0, 2.5);
  foreach (windows[w]) begin
    longint first_window;
    if (w > 0) commit_ctrl_word(CTRL_MON, mon_word(2, 1'b0, 1'b0, windows[w]));
    first_window = model.mon.snr_windows;
    wait_cycles(2 << windows[w]);
    for (int i = 0; i < 5; i++) begin
      wait_cycles(97 + 61 * i);
      if (i == 2) mon_drop_period = 7;
      check_snapshot($sformatf("SNR window 2^%0d", windows[w]), status);
      expect_that(status.snr_signal != 0 && status.snr_error != 0, "SNR sums are not zero");
    end
    mon_drop_period = 0;
    $display("SNR window 2^%0d: %0d windows ended in the model", windows[w],
             model.mon.snr_windows - first_window);
    expect_that(model.mon.snr_windows - first_window >= 2, "at least two windows ended");
  end
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// INTERRUPTS

// A single error, raised as a PRBS event in the model before the task returns
task automatic prbs_event();
  /*verilator no_inline_task*/
  int events = model.mon.prbs_events.size();
  int waited = 0;
  inject_block(block_start(4), 1, 11);
  while (model.mon.prbs_events.size() == events && waited < 4000) begin
    wait_cycles(1);
    waited++;
  end
  expect_that(model.mon.prbs_events.size() > events, "model raises the PRBS event");
endtask

task automatic test_mon_irq(variant_e variant);
  /*verilator no_inline_task*/
  logic [31:0] word;
  int          rises;
  int          hits = 0;
  int          earlier = 0;
  int          later = 0;
  longint      waited;
  stg_taps_file taps = load_taps();
  if (!needs(variant)) return;
  watchdog_limit = 90000;
  mon_link(PATTERN_PRBS31, 1'b0, mon_word(2, 1'b1, 1'b0, 10));
  sink.armed = 1'b1;
  run_blocks(200);
  irq_clear(32'h7f);
  wait_pclk(20);
  irq_status(word);
  expect_that(word[6:0] == 0 && irq === 1'b0, $sformatf("IRQ_STATUS 0x%02h after the clear", word));

  // Enabled event
  reg_write(REG_IRQ_ENABLE, 32'(1 << EV_PRBS));
  prbs_event();
  wait_pclk(20);
  irq_status(word);
  expect_that(word[6:0] == 7'(1 << EV_PRBS) && irq === 1'b1, $sformatf(
              "PRBS sets only its bit and irq: 0x%02h, irq %b", word, irq));
  irq_clear(32'(1 << EV_PRBS));
  wait_pclk(20);
  irq_status(word);
  expect_that(word[EV_PRBS] == 1'b0 && irq === 1'b0, "W1C clears PRBS and irq");

  // Masked event
  reg_write(REG_IRQ_ENABLE, 32'h0);
  rises = irq_rises.size();
  prbs_event();
  wait_pclk(20);
  irq_status(word);
  expect_that(word[EV_PRBS] && irq_rises.size() == rises, "masked PRBS sets its bit and no irq");
  reg_write(REG_IRQ_ENABLE, 32'(1 << EV_PRBS));
  wait_pclk(2);
  expect_that(irq === 1'b1, "irq follows when the bit is enabled");
  irq_clear(32'(1 << EV_PRBS));

  // COMMIT
  reg_write(REG_IRQ_ENABLE, 32'(1 << EV_COMMIT));
  commit_ctrl_word(CTRL_MON, mon_word(2, 1'b1, 1'b0, 10));
  wait_pclk(2);
  irq_status(word);
  expect_that(word[EV_COMMIT] && irq === 1'b1, "COMMIT raises its bit and irq");
  irq_clear(32'(1 << EV_COMMIT));

  // W1C swept across the cycle the PRBS bit is set
  reg_write(REG_IRQ_ENABLE, 32'(1 << EV_PRBS));
  wait_pclk(4);
  for (int round = 0; round < 36; round++) begin
    int write_at;
    int set_at;
    rises = irq_rises.size();
    prbs_event();
    wait_pclk(round % 12);
    irq_clear(32'(1 << EV_PRBS));
    write_at = mon_pclk;
    wait_pclk(40);
    irq_status(word);
    if (irq_rises.size() == rises) begin
      fail($sformatf("round %0d: PRBS event never reached IRQ_STATUS (W1C at pclk %0d)", round,
                     write_at));
      continue;
    end
    set_at = irq_rises[rises] - 2;
    if (write_at == set_at) begin
      hits++;
      expect_that(word[EV_PRBS] && irq === 1'b1, $sformatf(
                  "round %0d: W1C on the cycle PRBS was set cleared it", round));
    end else if (write_at < set_at) begin
      earlier++;
      expect_that(word[EV_PRBS], $sformatf(
                  "round %0d: W1C %0d cycles before the set cleared it", round, set_at - write_at));
    end else begin
      later++;
      expect_that(!word[EV_PRBS] && irq === 1'b0, $sformatf(
                  "round %0d: W1C %0d cycles after the set left it", round, write_at - set_at));
    end
    if (word[EV_PRBS]) irq_clear(32'(1 << EV_PRBS));
    wait_pclk(10);
  end
  $display("W1C sweep: %0d on the set cycle, %0d before, %0d after", hits, earlier, later);
  expect_that(hits > 0, "a W1C met the cycle its bit was set");

  // Errors in every block: a W1C during them leaves the bit set again
  begin
    longint start = block_start(4);
    for (int block = 0; block < 200; block++) inject_block(start + longint'(block) * LANES, 1, block % 50);
    while (tx.error_at.size() > 150) wait_cycles(1);
    irq_clear(32'(1 << EV_PRBS));
    wait_pclk(30);
    irq_status(word);
    expect_that(word[EV_PRBS] || tx.error_at.size() == 0, "continuing errors set PRBS again");
    wait_injected();
    irq_clear(32'(1 << EV_PRBS));
    wait_pclk(30);
    irq_status(word);
    expect_that(!word[EV_PRBS], "PRBS stays clear after the errors end");
  end

  // Loss of signal: no valid block for three AGC windows
  reg_write(REG_IRQ_ENABLE, 32'((1 << EV_LOS) | (1 << EV_LOL)));
  expect_that(model.exp_signal_detect, "signal detect is set before the pause");
  mon_pause = 1'b1;
  wait_cycles(3 << 8);
  mon_pause = 1'b0;
  wait_pclk(20);
  irq_status(word);
  expect_that(model.mon.los_events.size() == 1, $sformatf(
              "model loses the signal once (%0d)", model.mon.los_events.size()));
  expect_that(word[EV_LOS] && irq === 1'b1, "LOS raises its bit and irq");
  irq_clear(32'(1 << EV_LOS));
  wait_cycles(3 << 8);

  // Loss of lock: the manual phase moves away from the eye after lock
  waited = 0;
  while (!model.exp_lock && waited < 8000) begin
    wait_cycles(64);
    waited += 64;
  end
  expect_that(model.exp_lock, "model reports lock at the manual phase");
  irq_status(word);
  expect_that(!word[EV_LOL], "no LOL before the phase moves");
  commit_ctrl_word(CTRL_CDR, cdr_word(1'b1, (taps.pi_code + 40) % PI_STEPS));
  waited = 0;
  while (model.mon.lol_events.size() == 0 && waited < 8000) begin
    wait_cycles(64);
    waited += 64;
  end
  wait_pclk(20);
  irq_status(word);
  expect_that(model.mon.lol_events.size() > 0, "model loses lock");
  expect_that(word[EV_LOL] && irq === 1'b1, "LOL raises its bit and irq");
  commit_ctrl_word(CTRL_CDR, cdr_word(1'b1, taps.pi_code));
  settle_manual(taps.pi_code);
  irq_clear(32'h7f);

  // Events while pclk is stopped are seen when it returns
  reg_write(REG_IRQ_ENABLE, 32'((1 << EV_PRBS) | (1 << EV_LOS)));
  wait_cycles(3 << 8);
  irq_clear(32'h7f);
  wait_pclk(20);
  rises = irq_rises.size();
  @(apb.cb);
  pclk_run = 1'b0;
  prbs_event();
  mon_pause = 1'b1;
  wait_cycles(3 << 8);
  mon_pause = 1'b0;
  wait_cycles(200);
  expect_that(irq === 1'b0 && irq_rises.size() == rises, "irq holds while pclk is stopped");
  pclk_run = 1'b1;
  wait_pclk(10);
  expect_that(irq === 1'b1, "irq raised when pclk returns");
  irq_status(word);
  expect_that(word[EV_PRBS] && word[EV_LOS], $sformatf(
              "PRBS and LOS seen after pclk returns: 0x%02h", word));
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// PRBS EVENT AFTER A W1C WITH PCLK STOPPED

localparam int W1C_DELAYS[6] = '{2, 5, 7, 12, 26, 47};  // DSP edges from the W1C to the event
localparam int W1C_ERROR_BITS = 16;  // both bits of eight lanes
localparam int W1C_MIN_AHEAD = 2;  // blocks between the injection and the transmitter
localparam int W1C_RESTART = 60;  // DSP edges from the W1C edge to the pclk restart
localparam int W1C_FIRST_READ = 60;  // pclk edges after the restart
localparam int W1C_LAST_READ = 460;
localparam int W1C_ACCESS_EDGES = 3;  // pclk edges from a BFM call to its access phase
localparam realtime APB_PERIOD = 2 * APB_HALF;

realtime w1c_pclk_rise = 0.0;
longint w1c_offset = 0;  // from the model's edge numbers to rising edges

// Rising clk_dsp edges up to a time, the first being half a period after time 0
function automatic longint dsp_rises_until(realtime at);
  longint at_ps = longint'(at * 1000.0);
  longint half_ps = longint'(DSP_HALF * 1000.0);
  return (at_ps + half_ps) / (2 * half_ps);
endfunction

// One error block, injected on a rising edge; returns the edge of the model's PRBS event
task automatic w1c_error_block(int ahead, output longint event_edge);
  /*verilator no_inline_task*/
  int events = model.mon.prbs_events.size();
  int waited = 0;
  inject_block(block_start(ahead), W1C_ERROR_BITS);
  while (model.mon.prbs_events.size() == events && waited < 4000) begin
    wait_cycles(1);
    waited++;
  end
  expect_that(model.mon.prbs_events.size() == events + 1, $sformatf(
              "one PRBS event from the error block, %0d seen", model.mon.prbs_events.size() - events
              ));
  event_edge = (model.mon.prbs_events.size() > events) ?
      model.mon.prbs_events[events] + w1c_offset : -1;
endtask

// IRQ_STATUS and irq after the second event; returns the status
task automatic w1c_check(int delay, string when, output logic [31:0] status);
  /*verilator no_inline_task*/
  reg_read(REG_IRQ_STATUS, status);
  if ($isunknown(status[6:0]) || $isunknown(irq))
    fail($sformatf("d %0d, %s: IRQ_STATUS 0x%02h, irq %b", delay, when, status[6:0], irq));
  else if (status[6:0] & ~7'(1 << EV_PRBS))
    fail($sformatf("d %0d, %s: IRQ_STATUS 0x%02h has bits other than PRBS", delay, when,
                   status[6:0]));
  else if (delay > stg_reg_words_pkg::IRQ_CLEAR_FREE_EDGES && !(status[EV_PRBS] && irq === 1'b1))
    fail($sformatf("d %0d, %s: PRBS event lost, IRQ_STATUS 0x%02h, irq %b", delay, when,
                   status[6:0], irq));
  else if (irq !== status[EV_PRBS])
    fail($sformatf("d %0d, %s: irq %b with IRQ_STATUS 0x%02h", delay, when, irq, status[6:0]));
endtask

// A PRBS event sets the bit, the W1C clears it and pclk stops after that access. A second error
// block raises the event again the given DSP edges after the W1C edge, and pclk returns later.
task automatic w1c_round(int delay, int latency, output int seen_delay, output bit kept);
  /*verilator no_inline_task*/
  logic [31:0] status;
  logic [31:0] last;
  logic        slverr;
  longint      first_edge;
  longint      event_edge;
  int          events;
  longint      write_edge;
  longint      start_edge;
  realtime     write_time;
  realtime     call_time;
  int          ahead;
  int          restart;

  // First event
  irq_status(status);
  expect_that(status[6:0] == 0, $sformatf("d %0d: IRQ_STATUS 0x%02h before the round", delay,
                                          status[6:0]));
  wait_cycles(1);
  w1c_error_block(4, first_edge);
  wait_pclk(20);
  irq_status(status);
  expect_that(status[6:0] == 7'(1 << EV_PRBS) && irq === 1'b1, $sformatf(
              "d %0d: first event gives IRQ_STATUS 0x%02h, irq %b", delay, status[6:0], irq));

  // The W1C call that follows a pclk edge has its access phase three edges later, so the second
  // block is placed ahead of the transmitter to be checked delay edges after that
  wait_cycles(1);
  start_edge = dsp_rises_until($realtime);
  call_time = w1c_pclk_rise;
  do begin
    call_time += APB_PERIOD;
    write_time = call_time + W1C_ACCESS_EDGES * APB_PERIOD;
    ahead = int'(dsp_rises_until(write_time) + longint'(delay) - start_edge - longint'(latency));
  end while (ahead < W1C_MIN_AHEAD);
  events = model.mon.prbs_events.size();
  inject_block(block_start(ahead), W1C_ERROR_BITS);
  while ($realtime < call_time - 0.001) @(apb.cb);
  apb.write(REG_IRQ_STATUS, 32'(1 << EV_PRBS), 4'hf, slverr);
  pclk_run = 1'b0;
  expect_that(!slverr && $realtime > write_time - 0.001 && $realtime < write_time + 0.001,
              $sformatf("W1C access phase at %0t, %0t planned, PSLVERR %b", $realtime, write_time,
                        slverr));
  write_edge = dsp_rises_until($realtime);

  // pclk returns, then two reads that must agree
  while (dsp_rises_until($realtime) < write_edge + W1C_RESTART) wait_cycles(1);
  pclk_run = 1'b1;
  restart  = apb_edges;
  while (apb_edges < restart + W1C_FIRST_READ) @(apb.cb);
  expect_that(model.mon.prbs_events.size() == events + 1, $sformatf(
              "d %0d: one PRBS event from the second block, %0d seen", delay,
              model.mon.prbs_events.size() - events));
  event_edge = (model.mon.prbs_events.size() > events) ?
      model.mon.prbs_events[events] + w1c_offset : -1;
  seen_delay = int'(event_edge - write_edge);
  w1c_check(seen_delay, "first read", status);
  while (apb_edges < restart + W1C_LAST_READ) @(apb.cb);
  w1c_check(seen_delay, "second read", last);
  expect_that(last[6:0] == status[6:0], $sformatf(
              "d %0d: IRQ_STATUS 0x%02h, then 0x%02h with no event or W1C", seen_delay,
              status[6:0], last[6:0]));
  kept = last[EV_PRBS];
  $display("W1C round: second event %0d DSP edges after the W1C (%0d planned), %s", seen_delay,
           delay, kept ? "kept" : "lost");

  // Back to a clean state
  if (kept) irq_clear(32'(1 << EV_PRBS));
  wait_pclk(20);
endtask

task automatic test_mon_irq_w1c_pclk_stop(variant_e variant);
  /*verilator no_inline_task*/
  logic  [31:0] word;
  longint       inject_edge;
  longint       event_edge;
  int           latency;
  int           seen_delay;
  bit           kept;
  string        lost = "";
  if (!needs(variant)) return;
  watchdog_limit = 40000;
  mon_link(PATTERN_PRBS31, 1'b0, mon_word(2, 1'b1, 1'b0, 10));
  fork
    forever begin
      @(posedge pclk);
      w1c_pclk_rise = $realtime;
    end
  join_none
  sink.armed = 1'b1;
  run_blocks(200);
  snapshot();
  reg_read(REG_SNAP_SET, word);
  expect_that(word[SNAP_SYNC_BIT] && model.mon.prbs_sync, "PRBS checker in sync");
  reg_write(REG_IRQ_ENABLE, 32'(1 << EV_PRBS));
  irq_clear(32'h7f);
  wait_pclk(20);

  // Edges from an injection made on a rising edge to the model's event
  wait_cycles(1);
  inject_edge = dsp_rises_until($realtime);
  w1c_offset  = inject_edge - (model.index - 1);
  w1c_error_block(4, event_edge);
  latency = int'(event_edge - inject_edge) - 4;
  $display("W1C: the PRBS event is raised %0d edges after the injection of a block 4 ahead",
           latency + 4);
  wait_pclk(20);
  irq_clear(32'(1 << EV_PRBS));
  wait_pclk(20);

  foreach (W1C_DELAYS[round]) begin
    w1c_round(W1C_DELAYS[round], latency, seen_delay, kept);
    expect_that(seen_delay == W1C_DELAYS[round], $sformatf(
                "second event %0d edges after the W1C, %0d planned", seen_delay,
                W1C_DELAYS[round]));
    if (!kept) lost = {lost, $sformatf(" %0d", seen_delay)};
  end
  $display("W1C with pclk stopped: PRBS event lost at d =%s", (lost == "") ? " none" : lost);
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// RESETS WHILE THE MONITORS COUNT

typedef enum {
  MON_READ_SNAPSHOT,
  MON_WRITE_HIST_ADDR,
  MON_WRITE_CMD
} mon_access_e;

task automatic mon_access(mon_access_e kind, output logic [31:0] data, output logic slverr);
  /*verilator no_inline_task*/
  data = '0;
  case (kind)
    MON_READ_SNAPSHOT: apb.read(REG_SNAP_PRBS_ERR, data, slverr);
    MON_WRITE_HIST_ADDR: apb.write(REG_HIST_ADDR, 32'd5, 4'hf, slverr);
    default: apb.write(REG_CMD, 32'(1 << CMD_SNAPSHOT), 4'hf, slverr);
  endcase
endtask

// rst_dsp_n rises after a pclk edge and before the one that samples the setup phase
task automatic mon_dsp_reset(int cycles, mon_access_e kind, output logic [31:0] data,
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
    mon_access(kind, data, slverr);
  join
endtask

task automatic mon_apb_reset(mon_access_e kind, output logic [31:0] data, output logic slverr);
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
    mon_access(kind, data, slverr);
  join
endtask

task automatic test_mon_reset(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  mon_status_t         status;
  mon_status_t         first_status;
  logic         [31:0] data;
  logic                slverr;
  int                  waited;
  int                  filled;
  int                  result;
  longint              counted;
  longint              injected;
  if (!needs(variant)) return;
  watchdog_limit = 80000;
  mon_link(PATTERN_PRBS31, 1'b0, mon_word(2, 1'b1, 1'b0, 6));
  sink.armed = 1'b1;
  run_blocks(200);
  hist_start();
  pause_traffic();
  command(CMD_CLEAR);
  model.mon.prbs_clear();
  resume_traffic();
  inject_block(block_start(4), 3, 0, 9);
  wait_injected();
  check_snapshot("before the resets", first_status);
  expect_that(first_status.prbs_errors == 3, $sformatf("3 errors before the resets, %0d counted",
                                                   first_status.prbs_errors));

  // APB resets alone: the DSP side keeps counting
  mon_apb_reset(MON_READ_SNAPSHOT, data, slverr);
  expect_that(!slverr && data == 0, $sformatf(
              "SNAP_PRBS_ERR in the first cycle after presetn rises: 0x%08h, PSLVERR %0d", data,
              slverr));
  wait_ready(waited);
  irq_status(data);
  expect_that(data[EV_PRBS], "PRBS still pending on the DSP side after the APB reset");
  mon_apb_reset(MON_WRITE_HIST_ADDR, data, slverr);
  expect_that(slverr, "HIST_ADDR write in the first cycle after presetn rises returns PSLVERR");
  wait_ready(waited);
  mon_apb_reset(MON_WRITE_CMD, data, slverr);
  expect_that(slverr, "CMD write in the first cycle after presetn rises returns PSLVERR");
  wait_ready(waited);
  inject_block(block_start(4), 2, 5, 3);
  wait_injected();
  check_snapshot("after the APB resets", status);
  expect_that(status.prbs_errors == 5 && status.prbs_sync, $sformatf(
              "counting continues through APB resets: %s", status_text(status)));
  hist_finish();
  check_hist("across APB resets", filled);

  // The APB resets returned the banks and the shadow to their defaults, so bank 0 and the
  // shadow are written again for the recommit after the DSP resets
  write_coef(0, taps.coefficients, taps.feedback, taps.levels);
  write_shape(0, taps.taps, taps.main);
  if (VARIANT == VARIANT_LR) bank_write(0, BANK_MLSE, 32'h0);
  ctrl_write(CTRL_MON, mon_word(2, 1'b0, 1'b0, 6));
  ctrl_write(CTRL_CDR, cdr_word(1'b1, taps.pi_code));

  // DSP resets alone while the histogram, the checker and the SNR meter count
  hist_start();
  wait_cycles(500);
  mon_dsp_reset(20, MON_WRITE_HIST_ADDR, data, slverr);
  expect_that(slverr, "HIST_ADDR write in the first pclk cycle after rst_dsp_n rises returns PSLVERR");
  wait_ready(waited);
  mon_dsp_reset(1, MON_WRITE_CMD, data, slverr);
  expect_that(slverr, "CMD write in the first pclk cycle after rst_dsp_n rises returns PSLVERR");
  wait_ready(waited);
  mon_dsp_reset(6, MON_READ_SNAPSHOT, data, slverr);
  expect_that(!slverr && data == status.prbs_errors, $sformatf(
              "SNAP_PRBS_ERR in the first pclk cycle after rst_dsp_n rises: %0d, PSLVERR %0d",
              data, slverr));
  wait_ready(waited);
  check_snapshot("after the DSP resets", status);
  expect_that(status.prbs_errors == 0 && !status.prbs_sync && status.snr_signal == 0,
              $sformatf("monitors back in reset: %s", status_text(status)));

  // Recommit with the checker off and arm it once the manual walk has settled. Armed by the
  // recommit, it can acquire during the walk and count the bits decoded wrong on the way.
  commit(groups(1, 1, VARIANT == VARIANT_LR, 0, 1), 0, result);
  expect_that(result == RESULT_DONE, "recommit after the DSP resets");
  settle_manual(taps.pi_code);
  sink = new(tx);
  sink.report_errors = 1'b0;
  run_blocks(200);
  check_snapshot("before the checker is armed", status);
  expect_that(status.prbs_errors == 0 && !status.prbs_sync, $sformatf(
              "the disabled checker holds the counters at zero: %s", status_text(status)));

  // The monitors count from zero
  commit_ctrl_word(CTRL_MON, mon_word(2, 1'b1, 1'b0, 6));
  hist_start();
  inject_block(block_start(4), 4, 2, 11);
  wait_injected();
  check_snapshot("counting after the DSP resets", status);
  expect_that(status.prbs_errors == 4 && status.prbs_sync && status.snr_signal != 0, $sformatf(
              "monitors count again after the DSP resets: %s", status_text(status)));
  hist_finish();
  check_hist("after the DSP resets", filled);
  check_sink("after the resets");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// DISPATCH

task automatic run_mon_test(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "mon_prbs7_sr": test_mon_prbs(VARIANT_SR, PATTERN_PRBS7, 0, 1'b1, 1'b0, 1'b0);
    "mon_prbs15_sr": test_mon_prbs(VARIANT_SR, PATTERN_PRBS15, 1, 1'b0, 1'b1, 1'b1);
    "mon_prbs31_sr": test_mon_prbs(VARIANT_SR, PATTERN_PRBS31, 2, 1'b0, 1'b0, 1'b0);
    "mon_prbs7_lr": test_mon_prbs(VARIANT_LR, PATTERN_PRBS7, 0, 1'b1, 1'b0, 1'b0);
    "mon_prbs15_lr": test_mon_prbs(VARIANT_LR, PATTERN_PRBS15, 1, 1'b0, 1'b1, 1'b1);
    "mon_prbs31_lr": test_mon_prbs(VARIANT_LR, PATTERN_PRBS31, 3, 1'b1, 1'b1, 1'b0);
    "mon_hist_sr": test_mon_hist(VARIANT_SR);
    "mon_hist_lr": test_mon_hist(VARIANT_LR);
    "mon_snr_sr": test_mon_snr(VARIANT_SR);
    "mon_snr_lr": test_mon_snr(VARIANT_LR);
    "mon_irq_sr": test_mon_irq(VARIANT_SR);
    "mon_irq_lr": test_mon_irq(VARIANT_LR);
    "mon_irq_w1c_pclk_stop_sr": test_mon_irq_w1c_pclk_stop(VARIANT_SR);
    "mon_irq_w1c_pclk_stop_lr": test_mon_irq_w1c_pclk_stop(VARIANT_LR);
    "mon_reset_sr": test_mon_reset(VARIANT_SR);
    "mon_reset_lr": test_mon_reset(VARIANT_LR);
    default: found = 1'b0;
  endcase
endtask
