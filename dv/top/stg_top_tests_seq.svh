// Top-level tests of the bring-up sequencer against the reference model.

localparam longint BRINGUP_LIMIT = 32768;  // signal detect to TRACK
localparam int SIGNAL_DELAY = 64;  // cycles from START to the first signal
localparam int SIGNAL_SLACK = 256;  // signal detect (two windows) and the event crossing
localparam real WEAKER_DB = 2.0;
localparam int SHORT_FFE = 4096;  // t_ffe where the test is not about the figure
localparam int LOS_WAIT = 300;  // cycles without signal once WAIT_SIGNAL is seen
localparam int DEAD_LINE_CYCLES = 20000;  // cycles in FAIL with no signal
localparam int START_CROSSING_LIMIT = 16;  // DSP cycles from the CMD write to the START pulse

int seq_target = -1;  // AGC target, the window mean of the nominal channel at the reset gain
longint seq_signal_on = -1;  // cycle the signal was applied
longint seq_irq_cycle = -1;  // cycle irq was first seen high since the last arm
bit seq_watching = 1'b0;
longint seq_worst[string];
longint seq_snapshots = 0;

// IRQ WATCH

task automatic seq_watch();
  /*verilator no_inline_task*/
  if (seq_watching) return;
  seq_watching = 1'b1;
  fork
    forever begin
      @(posedge clk_dsp);
      if (irq === 1'b1 && seq_irq_cycle < 0) seq_irq_cycle = cycle;
    end
  join_none
endtask

// Clears every event and enables only the one to be waited for
task automatic seq_arm(int event_bit);
  /*verilator no_inline_task*/
  reg_write(REG_IRQ_ENABLE, 32'(1 << event_bit));
  irq_clear(32'h7f);
  wait_pclk(4);
  seq_irq_cycle = -1;
endtask

// WINDOW TRACE

// With +trace_windows, one line per lock window judged by the model: the window, the loop, the
// AGC, the sequencer state and the working taps and levels
bit seq_tracing = 1'b0;
longint seq_traced_edge = -1;

// Fields are copied out one at a time, because Verilator formats an indexed member of a packed
// struct argument with the wrong width
function automatic string coef_text(coef_grp_t coef);
  string text = "taps";
  for (int tap = 0; tap < NT; tap++) begin
    coef_t value = coef.ffe[tap];
    text = {text, $sformatf(" %0d", int'(value))};
  end
  text = {text, $sformatf(", feedback %0d, levels", int'(coef.feedback))};
  for (int level = 0; level < 4; level++) begin
    level_t value = coef.level[level];
    text = {text, $sformatf(" %0d", int'(value))};
  end
  return text;
endfunction

task automatic seq_trace_windows();
  /*verilator no_inline_task*/
  if (seq_tracing || !$test$plusargs("trace_windows")) return;
  seq_tracing = 1'b1;
  fork
    forever begin
      @(posedge clk_dsp);
      if (model == null || !model_on || model.judged.size() == 0) continue;
      if (model.judged[$].judged_edge == seq_traced_edge) continue;
      seq_traced_edge = model.judged[$].judged_edge;
      $display("window %0d: %s, slips %0d, closed %0d/16, mean %0d, lock %0d, f %0d, pi_code %0d, vga %0d, agc mean %0d, sd %0d, %s",
               seq_traced_edge, model.seq.state.name(), model.judged[$].slips, model.judged[$].closed,
               model.judged[$].mean, model.judged[$].lock, int'($signed(model.loop.freq)), pi_code,
               model.agc.vga_code, model.agc.mean, model.agc.signal_detect,
               coef_text(model.sets[model.work_tag].coef));
    end
  join_none
endtask

// CONFIGURATION WORDS

function automatic logic [31:0] seq_timer_word(int low, int high);
  return {16'(high), 16'(low)};
endfunction

// Mean of the AGC measure at the reset gain, the nominal channel at the eye centre in manual mode,
// which is also the target on a channel of other loss
task automatic seq_measure_target(stg_taps_file taps);
  /*verilator no_inline_task*/
  if (seq_target >= 0) return;
  power_on();
  make_channel(taps, PATTERN_PRBS31, 1'b0, 1'b1);
  source = SOURCE_CHANNEL;
  configure_taps(taps, 1'b1);
  settle_manual(taps.pi_code);
  agc_mean(seq_target);
  $display("bring-up: AGC target %0d, the window mean at vga_code %0d", seq_target, vga_code);
  source = SOURCE_IDLE;
endtask

// Fresh resets, preset taps, the manual walk to the start code with no data, then loop mode,
// the AGC and adaptation enabled by one CTRL commit. The link is left in IDLE with no signal.
task automatic seq_prepare(stg_taps_file taps, int code, int t_ffe);
  /*verilator no_inline_task*/
  ctrl_grp_t defaults = ctrl_default(VARIANT);
  int walked = 0;
  source = SOURCE_IDLE;
  if (sink != null) sink.armed = 1'b0;
  model_on = 1'b0;
  dsp_reset_hold = 1'b1;
  wait_cycles(2);
  power_on();
  write_coef(0, taps.coefficients, taps.feedback, taps.levels);
  write_shape(0, taps.taps, taps.main);
  if (VARIANT == VARIANT_LR) bank_write(0, BANK_MLSE, 32'h0);
  ctrl_write(CTRL_CDR, cdr_word(1'b1, code));
  ctrl_write(CTRL_DECODE, decode_word(1'b0, 1'b0, 1'b0));
  cfg_precode = 1'b0;
  cfg_mlse = 1'b0;
  commit_ok(groups(1, 1, VARIANT == VARIANT_LR, 0, 1), 0);
  while (int'(pi_code) != code && walked < MANUAL_WALK) begin
    wait_cycles(1);
    walked++;
  end
  expect_that(int'(pi_code) == code, $sformatf("pi_code %0d before START, start code %0d", pi_code,
                                                code));

  ctrl_write(CTRL_CDR, cdr_word(1'b0, code));
  ctrl_write(CTRL_AGC, agc_word(1'b1, defaults.agc_window, seq_target, defaults.agc_deadband));
  ctrl_write(CTRL_ADAPT, adapt_word(1'b0, 8, 8, 8, 0));
  ctrl_write(CTRL_HOLD, hold_word(cursor_holds(taps.main), 1'b0, 1'b0));
  ctrl_write(CTRL_SEQ1, seq_timer_word(defaults.t_acq, t_ffe));
  write_tracking_trial();
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());
endtask

// START just after an AGC window ends, so that every bring-up starts at the same point of the
// window. The model takes START from the design's pulse.
task automatic seq_start(bit expect_error = 1'b0);
  /*verilator no_inline_task*/
  logic slverr;
  int   waited = 0;
  int   crossing = 0;
  while (model.agc.count != 1 && waited < 1000) begin
    wait_cycles(1);
    waited++;
  end
  starts_written++;
  apb.write(REG_CMD, 32'(1 << CMD_START), 4'hf, slverr);
  expect_that(slverr == expect_error, $sformatf("CMD START returned PSLVERR %0d", slverr));
  if (slverr) begin
    starts_written--;
    return;
  end
  while (starts_taken != starts_written && crossing < START_CROSSING_LIMIT) begin
    wait_cycles(1);
    crossing++;
  end
  expect_that(starts_taken == starts_written, $sformatf(
              "START pulse within %0d cycles of the CMD write", START_CROSSING_LIMIT));
endtask

// Channel on at the given level, after the transmitter is made
task automatic seq_apply_signal(stg_taps_file taps, real ppm, real jitter, real amplitude);
  /*verilator no_inline_task*/
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  channel.ppm = ppm;
  channel.sj_amplitude = jitter;
  channel.sj_frequency = sj_per_symbol;
  channel.amplitude = amplitude;
  source = SOURCE_CHANNEL;
  seq_signal_on = cycle;
endtask

// SNAPSHOT AGAINST THE MODEL

// The loop, AGC and sequencer fields must show the model's state after one edge of the snapshot
task automatic seq_snapshot(string step, output logic [31:0] cdr, output logic [31:0] agc,
                            output logic [31:0] set_word, output logic [31:0] bringup);
  /*verilator no_inline_task*/
  logic   [31:0] freq;
  longint        first = model.index;
  longint        found = -1;
  snapshot();
  reg_read(REG_SNAP_CDR, cdr);
  reg_read(REG_SNAP_FREQ, freq);
  reg_read(REG_SNAP_AGC, agc);
  reg_read(REG_SNAP_SET, set_word);
  reg_read(REG_SNAP_BRINGUP, bringup);
  seq_snapshots++;
  for (longint at = model.index; at >= first - 2 && found < 0; at--) begin
    snap_state_t expected;
    bit          loop_match;
    if (!model.status.exists(at) || !model.seq.history.exists(at)) continue;
    expected = model.status[at];
    loop_match = expected.lock == cdr[8] && expected.freq == freq[FREQ_W-1:0] &&
        expected.vga_code == agc[VGA_W-1:0] && expected.signal_detect == agc[8] &&
        (expected.pi_code == cdr[PI_W-1:0] ||
         (model.status.exists(at + 1) && model.status[at+1].pi_code == cdr[PI_W-1:0]) ||
         (at == model.index && model.loop.theta[THETA_W-1:PHASE_FRAC] == cdr[PI_W-1:0]));
    if (loop_match && model.seq.history[at].state == set_word[23:20] &&
        model.seq.history[at].bringup == bringup[BRINGUP_W-1:0])
      found = at;
  end
  if (found < 0)
    fail($sformatf(
         "%s: snapshot state %0d, SNAP_BRINGUP %0d, pi_code %0d, lock %0d, vga %0d matches no edge of the model (model: %s, bring-up %0d)",
         step,
         set_word[23:20],
         bringup[BRINGUP_W-1:0],
         cdr[PI_W-1:0],
         cdr[8],
         agc[VGA_W-1:0],
         model.seq.state.name(),
         model.seq.bringup
         ));
endtask

// WAITS ON THE MODEL

task automatic seq_wait_state(seq_state_e state, longint limit, string step);
  /*verilator no_inline_task*/
  longint start = cycle;
  while (model.seq.state != state && cycle - start < limit) wait_cycles(1);
  expect_that(model.seq.state == state, $sformatf(
              "%s: model sequencer reaches %s within %0d cycles, in %s", step, state.name(), limit,
              model.seq.state.name()));
endtask

// Waits for the BRINGUP_DONE interrupt; returns the bench's count from the signal, or -1
task automatic seq_wait_done(string step, longint limit, output longint counted);
  /*verilator no_inline_task*/
  longint start = cycle;
  while (seq_irq_cycle < 0 && cycle - start < limit) wait_cycles(1);
  counted = (seq_irq_cycle < 0) ? -1 : seq_irq_cycle - seq_signal_on;
  expect_that(counted >= 0, $sformatf("%s: BRINGUP_DONE within %0d cycles", step, limit));
endtask

// BRINGUP_DONE, SNAP_BRINGUP against the bench and the model, TRACK with lock and tracking gear
task automatic seq_check_done(string step, longint counted, output longint figure);
  /*verilator no_inline_task*/
  logic [31:0] cdr;
  logic [31:0] agc;
  logic [31:0] set_word;
  logic [31:0] bringup;
  logic [31:0] status;
  irq_status(status);
  expect_that(status[EV_BRINGUP_DONE] && !status[EV_BRINGUP_FAIL], $sformatf(
              "%s: IRQ_STATUS 0x%02h, BRINGUP_DONE without BRINGUP_FAIL", step, status));
  seq_snapshot(step, cdr, agc, set_word, bringup);
  figure = longint'(bringup[BRINGUP_W-1:0]);
  $display("%s: SNAP_BRINGUP %0d cycles, bench %0d from the signal to the interrupt, model %0d, vga_code %0d",
           step, figure, counted, model.seq.bringup, agc[VGA_W-1:0]);
  expect_that(set_word[23:20] == SEQ_TRACK, $sformatf(
              "%s: snapshot state %0d, TRACK expected", step, set_word[23:20]));
  expect_that(cdr[8] && cdr[9], $sformatf("%s: lock %0d and tracking gear %0d", step, cdr[8], cdr[9]
              ));
  expect_that(figure > 0 && figure <= counted && counted - figure <= SIGNAL_SLACK, $sformatf(
              "%s: SNAP_BRINGUP %0d within %0d cycles below the bench's %0d",
              step,
              figure,
              SIGNAL_SLACK,
              counted
              ));
  expect_that(figure <= BRINGUP_LIMIT, $sformatf(
              "%s: bring-up %0d cycles, limit %0d", step, figure, BRINGUP_LIMIT));
  if (VARIANT == VARIANT_LR)
    expect_that(model.sets[model.work_tag].mlse.enable, $sformatf("%s: MLSE on in TRACK", step));
endtask

// Error-free PRBS31 after TRACK, on a sink that aligns afresh
task automatic seq_check_data(string step);
  /*verilator no_inline_task*/
  sink = new(tx);
  sink.report_errors = 1'b0;
  sink.max_search_blocks = 4000;
  run_blocks(1000);
  check_sink(step);
endtask

// One bring-up from IDLE; returns SNAP_BRINGUP
task automatic seq_bringup(stg_taps_file taps, int code, real ppm, real jitter, int t_ffe,
                           output longint figure);
  /*verilator no_inline_task*/
  string  step = $sformatf("%0.0f ppm, SJ %0.2f UI, start code %0d", ppm, jitter, code);
  longint counted;
  seq_prepare(taps, code, t_ffe);
  seq_watch();
  seq_arm(EV_BRINGUP_DONE);
  seq_start();
  wait_cycles(SIGNAL_DELAY);
  seq_apply_signal(taps, ppm, jitter, 1.0);
  seq_wait_done(step, BRINGUP_LIMIT + SIGNAL_SLACK, counted);
  seq_check_done(step, counted, figure);
endtask

function automatic void seq_record(string name, longint figure);
  if (!seq_worst.exists(name) || figure > seq_worst[name]) seq_worst[name] = figure;
endfunction

function automatic void seq_report();
  foreach (seq_worst[name]) $display("longest bring-up, %s: %0d cycles", name, seq_worst[name]);
  $display("sequencer snapshots checked against the model: %0d", seq_snapshots);
endfunction

// BRING-UP FROM SIGNAL DETECT TO TRACK

// Codes 0 and 64 at one frequency offset, default timers
task automatic test_seq_bringup(variant_e variant, real ppm, real jitter);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  int           codes[2] = '{0, 64};
  longint       figure;
  if (!needs(variant)) return;
  watchdog_limit = 2 * (BRINGUP_LIMIT + 12000) + 20000;
  seq_measure_target(taps);
  foreach (codes[i]) begin
    seq_bringup(taps, codes[i], ppm, jitter, int'(ctrl_default(VARIANT).t_ffe), figure);
    seq_record($sformatf("%0.0f ppm", ppm), figure);
    seq_check_data($sformatf("%0.0f ppm from code %0d, TRACK", ppm, codes[i]));
  end
  seq_report();
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// LOSS OF SIGNAL

// The signal goes away; WAIT_SIGNAL and then AGC are seen in snapshots, and the signal returns
// at the given level
task automatic seq_lose_signal(string step, real amplitude);
  /*verilator no_inline_task*/
  logic [31:0] cdr;
  logic [31:0] agc;
  logic [31:0] set_word;
  logic [31:0] bringup;
  set_t        frozen;
  channel.amplitude = 0.0;
  seq_wait_state(SEQ_WAIT_SIGNAL, 4 * 64 + 64, step);
  wait_cycles(8);
  frozen = model.sets[model.work_tag];
  seq_snapshot({step, ", no signal"}, cdr, agc, set_word, bringup);
  expect_that(set_word[23:20] == SEQ_WAIT_SIGNAL && !agc[8], $sformatf(
              "%s: state %0d and signal detect %0d without signal", step, set_word[23:20], agc[8]));
  wait_cycles(LOS_WAIT);
  channel.amplitude = amplitude;
  seq_signal_on = cycle;
  seq_wait_state(SEQ_AGC, 4 * 64 + 64, step);
  wait_cycles(256);
  seq_snapshot({step, ", signal back"}, cdr, agc, set_word, bringup);
  expect_that(set_word[23:20] == SEQ_AGC, $sformatf("%s: state %0d, AGC expected", step,
                                                     set_word[23:20]));

  // Adaptation stays stopped until the loop is locked again
  while (!(model.seq.state inside {SEQ_FFE, SEQ_TRACK, SEQ_FAIL}) && cycle - seq_signal_on < BRINGUP_LIMIT)
    wait_cycles(1);
  expect_that(model.sets[model.work_tag].coef == frozen.coef, $sformatf(
              "%s: taps and levels unchanged from the loss of signal to %s", step,
              model.seq.state.name()));
endtask

// DR-16: loss of signal in the middle of FFE convergence and in TRACK, each time returning 2 dB
// weaker, with default timers
task automatic test_seq_los(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  real          weaker = 10.0 ** (-WEAKER_DB / 20.0);
  longint       figure;
  longint       counted;
  int           vga_before;
  if (!needs(variant)) return;
  watchdog_limit = 2 * (BRINGUP_LIMIT + 8000) + 30000;
  seq_measure_target(taps);
  seq_trace_windows();

  // Signal lost halfway through FFE, before the sequencer is trained
  seq_prepare(taps, 0, int'(ctrl_default(VARIANT).t_ffe));
  seq_watch();
  seq_arm(EV_BRINGUP_DONE);
  seq_start();
  wait_cycles(SIGNAL_DELAY);
  seq_apply_signal(taps, 0.0, 0.0, 1.0);
  seq_wait_state(SEQ_FFE, BRINGUP_LIMIT, "to FFE");
  wait_cycles(int'(ctrl_default(VARIANT).t_ffe) / 2);
  expect_that(model.seq.state == SEQ_FFE, "signal lost in FFE");
  vga_before = int'(vga_code);
  seq_lose_signal("loss in FFE", weaker);
  expect_that(model.seq.state == SEQ_FFE && !model.seq.trained, $sformatf(
              "loss in FFE: back in FFE untrained, in %s", model.seq.state.name()));
  seq_wait_done("loss in FFE", BRINGUP_LIMIT + SIGNAL_SLACK, counted);
  seq_check_done("loss in FFE, 2 dB weaker", counted, figure);
  seq_record("after a loss in FFE", figure);
  $display("loss in FFE: vga_code %0d before, %0d after", vga_before, vga_code);
  expect_that(int'(vga_code) > vga_before, "the AGC raised the gain for the weaker signal");
  seq_check_data("loss in FFE, TRACK");

  // In TRACK, trained: back through WAIT_SIGNAL, AGC and REACQUIRE, again 2 dB weaker
  seq_arm(EV_BRINGUP_DONE);
  vga_before = int'(vga_code);
  sink.armed = 1'b0;
  seq_lose_signal("loss in TRACK", weaker * weaker);
  expect_that(model.seq.state == SEQ_TRACK && model.seq.state_edges.exists(SEQ_REACQUIRE) &&
              model.seq.state_edges[SEQ_REACQUIRE] > model.seq.state_edges[SEQ_AGC], $sformatf(
              "loss in TRACK: back in TRACK through REACQUIRE, in %s", model.seq.state.name()));
  seq_wait_done("loss in TRACK", BRINGUP_LIMIT + SIGNAL_SLACK, counted);
  seq_check_done("loss in TRACK, 4 dB weaker", counted, figure);
  seq_record("after a loss in TRACK", figure);
  $display("loss in TRACK: vga_code %0d before, %0d after", vga_before, vga_code);
  expect_that(int'(vga_code) > vga_before, "the AGC raised the gain for the weaker signal");
  seq_check_data("loss in TRACK, TRACK");
  seq_report();
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// FAIL AND RESTART

// No signal within t_sigdet ends in FAIL; a CTRL commit there lengthens t_sigdet, and the next
// START waits for a signal that comes after the old timer
task automatic test_seq_fail(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  ctrl_grp_t           defaults = ctrl_default(VARIANT);
  int                  longer = 4 * int'(defaults.t_sigdet);
  int                  result;
  longint              counted;
  longint              figure;
  logic         [31:0] cdr;
  logic         [31:0] agc;
  logic         [31:0] set_word;
  logic         [31:0] bringup;
  logic         [31:0] status;
  if (!needs(variant)) return;
  watchdog_limit = 2 * BRINGUP_LIMIT + 20000;
  seq_measure_target(taps);
  seq_prepare(taps, 0, SHORT_FFE);
  seq_watch();
  seq_arm(EV_BRINGUP_FAIL);
  seq_start();
  seq_wait_state(SEQ_FAIL, int'(defaults.t_sigdet) + 64, "no signal");
  wait_cycles(64);
  irq_status(status);
  expect_that(status[EV_BRINGUP_FAIL] && seq_irq_cycle >= 0, $sformatf(
              "BRINGUP_FAIL raised without a signal, IRQ_STATUS 0x%02h", status));
  seq_snapshot("FAIL", cdr, agc, set_word, bringup);
  expect_that(set_word[23:20] == SEQ_FAIL && bringup == 0, $sformatf(
              "FAIL: snapshot state %0d, SNAP_BRINGUP %0d", set_word[23:20], bringup));

  // Granted and taken in FAIL
  ctrl_write(CTRL_SEQ0, seq_timer_word(longer, defaults.t_agc));
  commit(groups(0, 0, 0, 0, 1), free_bank(), result);
  expect_that(result == RESULT_DONE, $sformatf("CTRL commit in FAIL ended with %0d, done expected",
                                                result));
  expect_that(model.seq.state == SEQ_FAIL, "still in FAIL after the commit");

  // The restart waits past the old t_sigdet
  seq_arm(EV_BRINGUP_DONE);
  seq_start();
  wait_cycles(2 * int'(defaults.t_sigdet));
  irq_status(status);
  expect_that(!status[EV_BRINGUP_FAIL] && model.seq.state == SEQ_WAIT_SIGNAL, $sformatf(
              "still waiting for the signal after twice the old t_sigdet, IRQ_STATUS 0x%02h, %s",
              status, model.seq.state.name()));
  seq_apply_signal(taps, 0.0, 0.0, 1.0);
  seq_wait_done("restart from FAIL", BRINGUP_LIMIT + SIGNAL_SLACK, counted);
  seq_check_done("restart from FAIL", counted, figure);
  seq_check_data("restart from FAIL, TRACK");
  $display("sequencer events: %0d fail, %0d done, %0d aborts", model.seq.fail_events,
           model.seq.done_events, model.seq.aborts);
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// RESETS IN MID BRING-UP

// rst_dsp_n rises after a pclk edge and before the one that samples a CMD START write
task automatic seq_dsp_reset(int cycles, output logic slverr);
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
    apb.write(REG_CMD, 32'(1 << CMD_START), 4'hf, slverr);
  join
endtask

task automatic seq_apb_reset(output logic slverr);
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
    apb.write(REG_CMD, 32'(1 << CMD_START), 4'hf, slverr);
  join
endtask

// A DSP reset in ACQUIRE returns the sequencer to IDLE; software recommits and starts again, and an
// APB reset in FFE leaves the bring-up to finish
task automatic test_seq_reset(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  ctrl_grp_t           defaults = ctrl_default(VARIANT);
  seq_state_e          state_before;
  logic                slverr;
  int                  waited;
  longint              counted;
  longint              figure;
  logic         [31:0] cdr;
  logic         [31:0] agc;
  logic         [31:0] set_word;
  logic         [31:0] bringup;
  if (!needs(variant)) return;
  watchdog_limit = 2 * BRINGUP_LIMIT + 30000;
  seq_measure_target(taps);
  seq_prepare(taps, 0, SHORT_FFE);
  seq_watch();
  seq_arm(EV_BRINGUP_DONE);
  seq_start();
  wait_cycles(SIGNAL_DELAY);
  seq_apply_signal(taps, 0.0, 0.0, 1.0);
  seq_wait_state(SEQ_ACQUIRE, BRINGUP_LIMIT, "to ACQUIRE");
  wait_cycles(300);

  // DSP reset alone
  state_before = model.seq.state;
  seq_dsp_reset(20, slverr);
  expect_that(slverr, "CMD START in the first pclk cycle after rst_dsp_n rises returns PSLVERR");
  wait_ready(waited);
  $display("DSP reset in %s: ready %0d pclk cycles after the first access", state_before.name(),
           waited);
  seq_snapshot("after the DSP reset", cdr, agc, set_word, bringup);
  expect_that(set_word[23:20] == SEQ_IDLE && bringup == 0, $sformatf(
              "after the DSP reset: state %0d, SNAP_BRINGUP %0d", set_word[23:20], bringup));

  // The banks and the shadow kept their contents; the signal is held off across the recommit
  source = SOURCE_IDLE;
  sink.armed = 1'b0;
  commit_ok(groups(1, 1, VARIANT == VARIANT_LR, 0, 1), 0);
  seq_arm(EV_BRINGUP_DONE);
  seq_start();
  wait_cycles(SIGNAL_DELAY);
  seq_apply_signal(taps, 0.0, 0.0, 1.0);
  seq_wait_state(SEQ_FFE, BRINGUP_LIMIT, "to FFE");
  wait_cycles(SHORT_FFE / 2);

  // APB reset alone
  seq_apb_reset(slverr);
  expect_that(slverr, "CMD START in the first pclk cycle after presetn rises returns PSLVERR");
  wait_ready(waited);
  $display("APB reset in %s: ready %0d pclk cycles after the first access", model.seq.state.name(),
           waited);
  reg_write(REG_IRQ_ENABLE, 32'(1 << EV_BRINGUP_DONE));
  seq_wait_done("APB reset in FFE", BRINGUP_LIMIT + SIGNAL_SLACK, counted);
  seq_check_done("APB reset in FFE", counted, figure);
  seq_check_data("after the resets, TRACK");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// START with a COEF commit granted and waiting for its flip, which the long epoch puts well
// after the start; the commit is raised just after an epoch boundary
task automatic seq_start_aborts(string step);
  /*verilator no_inline_task*/
  logic   [31:0] status;
  longint        boundary = last_flip_edge;
  longint        flips;
  int            kept_bank = active_bank;
  while (boundary <= cycle) boundary += longint'(1) << INSERVICE_LONG_EPOCH;
  wait_until(boundary + 8);
  boundary += longint'(1) << INSERVICE_LONG_EPOCH;
  flips = flips_seen;
  raw_commit(groups(1, 0, 0, 0, 0), free_bank());
  reg_read(REG_COMMIT_STATUS, status);
  expect_that(status[0], $sformatf("%s: the COEF commit is in flight", step));
  seq_start();
  wait_commit_end(longint'(1) << INSERVICE_LONG_EPOCH, status);
  expect_that(status[2:1] == RESULT_ABORTED, $sformatf(
              "%s: commit ended with %0d, aborted expected", step, status[2:1]));
  expect_that(cycle < boundary && flips_seen == flips, $sformatf(
              "%s: ended before its flip was due, without a flip", step));
  expect_that(
      status[3] && status[4] == 1'(kept_bank) && status[7:6] == 2'b00, $sformatf(
      "%s: active bank %0d (valid %0d) kept and both banks unlocked", step, status[4], status[3]));
  seq_wait_state(SEQ_WAIT_SIGNAL, 64, step);
endtask

// A software commit waiting for its flip is aborted when START leaves IDLE and when it
// leaves FAIL
task automatic test_seq_abort_start(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  ctrl_grp_t    defaults = ctrl_default(VARIANT);
  if (!needs(variant)) return;
  watchdog_limit = 4 * int'(defaults.t_sigdet) + 16 * (1 << INSERVICE_LONG_EPOCH) + 20000;
  seq_measure_target(taps);
  seq_prepare(taps, 0, SHORT_FFE);
  seq_watch();

  // The second commit flips on a boundary of the long epoch, which later boundaries follow
  ctrl_write(CTRL_EPOCH, 32'(INSERVICE_LONG_EPOCH));
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());
  seq_start_aborts("START in IDLE");
  seq_wait_state(SEQ_FAIL, int'(defaults.t_sigdet) + 64, "no signal");
  seq_start_aborts("START in FAIL");
  $display("sequencer events: %0d fail, %0d aborts", model.seq.fail_events, model.seq.aborts);
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// DEAD LINE IN FAIL

task automatic seq_wait_core_state(seq_state_e state, longint limit, string step);
  /*verilator no_inline_task*/
  longint start = cycle;
  while (core_seq_state != state && cycle - start < limit) wait_cycles(1);
  expect_that(core_seq_state == state, $sformatf(
              "%s: sequencer reaches %s within %0d cycles, in %s", step, state.name(), limit,
              core_seq_state.name()));
endtask

function automatic string level_list(coef_grp_t coef);
  set_t  set;
  string text = "";
  set.coef = coef;
  for (int level = 0; level < 4; level++)
    text = {text, $sformatf(" %0d", adapt_coefficient(set, int'(UPD_LEVEL0) + level))};
  return text;
endfunction

// The signal goes away halfway through FFE and stays away, so the sequencer passes through
// WAIT_SIGNAL to FAIL after t_sigdet. The design's taps and levels must stay as they were at the
// loss through DEAD_LINE_CYCLES in FAIL, and a START with the signal back must reach TRACK.
task automatic test_seq_dead_line(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  ctrl_grp_t           defaults = ctrl_default(VARIANT);
  coef_grp_t           held;
  int                  changed = 0;
  longint              counted;
  longint              figure;
  logic         [31:0] status;
  if (!needs(variant)) return;
  watchdog_limit = 2 * BRINGUP_LIMIT + 2 * int'(defaults.t_sigdet) + DEAD_LINE_CYCLES + 30000;
  seq_measure_target(taps);
  seq_prepare(taps, 0, int'(defaults.t_ffe));
  seq_watch();
  seq_arm(EV_BRINGUP_FAIL);
  seq_start();
  wait_cycles(SIGNAL_DELAY);
  seq_apply_signal(taps, 0.0, 0.0, 1.0);
  seq_wait_core_state(SEQ_FFE, BRINGUP_LIMIT, "to FFE");
  wait_cycles(int'(defaults.t_ffe) / 2);
  expect_that(core_seq_state == SEQ_FFE, "signal lost in FFE");

  // No signal for twice t_sigdet ends in FAIL
  channel.amplitude = 0.0;
  seq_wait_core_state(SEQ_WAIT_SIGNAL, 4 * 64 + 64, "loss in FFE");
  held = core_coef;
  wait_cycles(2 * int'(defaults.t_sigdet));
  irq_status(status);
  expect_that(core_seq_state == SEQ_FAIL && status[EV_BRINGUP_FAIL], $sformatf(
              "no signal for twice t_sigdet: in %s, IRQ_STATUS 0x%02h, FAIL and BRINGUP_FAIL expected",
              core_seq_state.name(), status));
  $display("dead line: FAIL at cycle %0d, levels%s at the loss", cycle, level_list(core_coef));

  // Dead line in FAIL
  for (int waited = 0; waited < DEAD_LINE_CYCLES; waited += 100) begin
    wait_cycles(100);
    if (core_coef != held) changed++;
  end
  $display("dead line: %0d cycles in FAIL, levels%s, model levels%s", DEAD_LINE_CYCLES,
           level_list(core_coef), level_list(model.sets[model.work_tag].coef));
  expect_that(core_seq_state == SEQ_FAIL && changed == 0 && core_coef == held, $sformatf(
              "dead line: taps and levels as at the loss through %0d cycles in FAIL (%0d of %0d samples differ), in %s",
              DEAD_LINE_CYCLES, changed, DEAD_LINE_CYCLES / 100, core_seq_state.name()));

  // START with the signal back
  seq_arm(EV_BRINGUP_DONE);
  seq_start();
  wait_cycles(SIGNAL_DELAY);
  channel.amplitude = 1.0;
  seq_signal_on = cycle;
  seq_wait_done("restart after the dead line", BRINGUP_LIMIT + SIGNAL_SLACK, counted);
  seq_check_done("restart after the dead line", counted, figure);
  seq_check_data("restart after the dead line, TRACK");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// DISPATCH

task automatic run_seq_test(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "seq_bringup_sr_0ppm": test_seq_bringup(VARIANT_SR, 0.0, 0.1);
    "seq_bringup_sr_p200": test_seq_bringup(VARIANT_SR, 200.0, 0.1);
    "seq_bringup_sr_m200": test_seq_bringup(VARIANT_SR, -200.0, 0.1);
    "seq_bringup_lr_0ppm": test_seq_bringup(VARIANT_LR, 0.0, 0.1);
    "seq_bringup_lr_p200": test_seq_bringup(VARIANT_LR, 200.0, 0.1);
    "seq_bringup_lr_m200": test_seq_bringup(VARIANT_LR, -200.0, 0.1);
    "seq_los_sr": test_seq_los(VARIANT_SR);
    "seq_los_lr": test_seq_los(VARIANT_LR);
    "seq_fail_sr": test_seq_fail(VARIANT_SR);
    "seq_fail_lr": test_seq_fail(VARIANT_LR);
    "seq_abort_start_sr": test_seq_abort_start(VARIANT_SR);
    "seq_abort_start_lr": test_seq_abort_start(VARIANT_LR);
    "seq_reset_sr": test_seq_reset(VARIANT_SR);
    "seq_reset_lr": test_seq_reset(VARIANT_LR);
    "seq_dead_line_sr": test_seq_dead_line(VARIANT_SR);
    "seq_dead_line_lr": test_seq_dead_line(VARIANT_LR);
    default: found = 1'b0;
  endcase
endtask
