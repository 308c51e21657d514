// Top-level bring-up tests on the channels of other loss, from the nominal preset.

localparam real CHANNEL_SJ_UI = 0.1;
localparam int SER_SETTLE = 4096;  // from BRINGUP_DONE to the first counted symbol

// RUN OPTIONS

// Frequency offset, jitter and start code of a channel run, from +ppm, +sj_ui and +start_code
function automatic real channel_ppm();
  real value;
  if ($value$plusargs("ppm=%f", value)) return value;
  return 0.0;
endfunction

function automatic real channel_sj();
  real value;
  if ($value$plusargs("sj_ui=%f", value)) return value;
  return CHANNEL_SJ_UI;
endfunction

function automatic int channel_start_code();
  int value;
  if ($value$plusargs("start_code=%d", value)) return value;
  return 0;
endfunction

// FFE timer of the run, the reset value unless +t_ffe gives another for a study
function automatic int channel_t_ffe();
  int value;
  if ($value$plusargs("t_ffe=%d", value)) return value;
  return int'(ctrl_default(VARIANT).t_ffe);
endfunction

function automatic string channel_name();
  string path;
  if (!$value$plusargs("pulse=%s", path)) path = pulse_table(1'b1);
  return path;
endfunction

// Acquisition fields of CTRL for a study, the reset values unless +eye_thr, +eye_open,
// +eye_closed, +lock_eye_thr, +esc_step, +kp, +ki, +pmax or +faid_step give others (the last
// four in the acquisition gear)
task automatic channel_study_ctrl();
  /*verilator no_inline_task*/
  ctrl_grp_t ctrl = ctrl_default(VARIANT);
  stg_reg_words_pkg::ctrl_words_t words;
  bit changed = 1'b0;
  int value;
  if ($value$plusargs("eye_thr=%d", value)) {changed, ctrl.eye_thr} = {1'b1, 8'(value)};
  if ($value$plusargs("eye_open=%d", value)) {changed, ctrl.eye_open} = {1'b1, 8'(value)};
  if ($value$plusargs("eye_closed=%d", value)) {changed, ctrl.eye_closed} = {1'b1, 8'(value)};
  if ($value$plusargs("lock_eye_thr=%d", value)) {changed, ctrl.lock_eye_thr} = {1'b1, 8'(value)};
  if ($value$plusargs("esc_step=%d", value)) {changed, ctrl.esc_step} = {1'b1, 8'(value)};
  if ($value$plusargs("kp=%d", value)) {changed, ctrl.gear_acq.kp} = {1'b1, 5'(value)};
  if ($value$plusargs("ki=%d", value)) {changed, ctrl.gear_acq.ki} = {1'b1, 5'(value)};
  if ($value$plusargs("pmax=%d", value)) {changed, ctrl.gear_acq.pmax} = {1'b1, 8'(value)};
  if ($value$plusargs("faid_step=%d", value))
    {changed, ctrl.gear_acq.faid_step} = {1'b1, 8'(value)};
  if (!changed) return;
  words = stg_reg_words_pkg::ctrl_to_words(ctrl);
  foreach (words[word])
    if (word inside {CTRL_EYE, CTRL_LOCK2, CTRL_GEAR_ACQ0, CTRL_GEAR_ACQ1})
      ctrl_write(word, words[word]);
  $display(
      "study: eye_thr %0d, eye_open %0d, eye_closed %0d, lock_eye_thr %0d, esc_step %0d, acquisition kp %0d ki %0d pmax %0d faid_step %0d",
      ctrl.eye_thr, ctrl.eye_open, ctrl.eye_closed, ctrl.lock_eye_thr, ctrl.esc_step,
      ctrl.gear_acq.kp, ctrl.gear_acq.ki, ctrl.gear_acq.pmax, ctrl.gear_acq.faid_step);
endtask

// BRING-UP WITH THE LEARNING CURVE

// The preparation of the other bring-up tests, then the reset values of the adaptation steps
task automatic channel_prepare(stg_taps_file taps, int code);
  /*verilator no_inline_task*/
  ctrl_grp_t defaults = ctrl_default(VARIANT);
  seq_prepare(taps, code, channel_t_ffe());
  ctrl_write(CTRL_ADAPT, adapt_word(
             1'b0, int'(defaults.mu_ffe), int'(defaults.mu_level), int'(defaults.mu_fb), 0));
  channel_study_ctrl();
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());
endtask

// START from IDLE on the channel of +pulse. With the curve, the learning curve runs from the entry
// into FFE, where adaptation starts, on through MLSE and TRACK, and must meet the convergence rules
// in loop mode; converged_at is -1 without it, and figure is -1 when FFE is never reached.
task automatic channel_bringup(stg_taps_file taps, int code, real ppm, real jitter, real noise,
                               bit with_curve, output longint figure, output longint converged_at);
  /*verilator no_inline_task*/
  string step = $sformatf(
      "%s, %0.0f ppm, SJ %0.2f UI, start code %0d", channel_name(), ppm, jitter, code
  );
  longint counted;
  longint start;
  set_t first_set;
  converged_at = -1;
  channel_prepare(taps, code);
  seq_watch();
  seq_arm(EV_BRINGUP_DONE);
  seq_start();
  wait_cycles(SIGNAL_DELAY);
  seq_apply_signal(taps, ppm, jitter, 1.0);
  channel.noise_rms = noise;
  start = cycle;
  figure = -1;
  if (with_curve) begin
    // FAIL ends the wait, because a bring-up that never reaches FFE has failed and its curve and
    // the wait for TRACK say nothing more
    while (!(model.seq.state inside {SEQ_FFE, SEQ_FAIL}) && cycle - start < BRINGUP_LIMIT)
    wait_cycles(1);
    expect_that(model.seq.state == SEQ_FFE, $sformatf(
                "%s: model sequencer reaches SEQ_FFE within %0d cycles, in %s",
                step,
                BRINGUP_LIMIT,
                model.seq.state.name()
                ));
    if (model.seq.state != SEQ_FFE) return;
    first_set = model.sets[model.work_tag];
    learning_curve(cycle, step, first_set, 1'b1, converged_at);
  end
  seq_wait_done(step, BRINGUP_LIMIT + SIGNAL_SLACK, counted);
  seq_check_done(step, counted, figure);
  $display("CHANNEL %s: SNAP_BRINGUP %0d cycles, converged %0d cycles after FFE entry", step,
           figure, converged_at);
endtask

// Bring-up on a channel of other loss, then error-free PRBS31 on the adapted taps
task automatic test_seq_channel();
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  longint       figure;
  longint       converged_at;
  watchdog_limit = 2 * (BRINGUP_LIMIT + ADAPT_BUDGET + ADAPT_SETTLE) + 20000;
  seq_measure_target(taps);
  seq_trace_windows();
  channel_bringup(taps, channel_start_code(), channel_ppm(), channel_sj(), 0.0, 1'b1, figure,
                  converged_at);
  if (figure >= 0) seq_check_data("PRBS31 in TRACK");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// LOSS OF SIGNAL IN FFE

// The signal goes away halfway through FFE and returns 2 dB weaker. The taps stay frozen until the
// sequencer is back in FFE, which it reaches through ACQUIRE because it is not trained yet.
task automatic test_seq_los_channel();
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  real          weaker = 10.0 ** (-WEAKER_DB / 20.0);
  int           t_ffe = channel_t_ffe();
  longint       figure;
  longint       counted;
  int           vga_before;
  string        step = $sformatf("loss in FFE on %s", channel_name());
  watchdog_limit = 2 * (BRINGUP_LIMIT + 8000) + 30000;
  seq_measure_target(taps);
  seq_trace_windows();
  channel_prepare(taps, channel_start_code());
  seq_watch();
  seq_arm(EV_BRINGUP_DONE);
  seq_start();
  wait_cycles(SIGNAL_DELAY);
  seq_apply_signal(taps, channel_ppm(), channel_sj(), 1.0);
  seq_wait_state(SEQ_FFE, BRINGUP_LIMIT, "to FFE");
  wait_cycles(t_ffe / 2);
  expect_that(model.seq.state == SEQ_FFE, "signal lost in FFE");
  vga_before = int'(vga_code);
  seq_lose_signal(step, weaker);
  expect_that(model.seq.state == SEQ_FFE && !model.seq.trained, $sformatf(
              "%s: back in FFE untrained, in %s", step, model.seq.state.name()));
  seq_wait_done(step, BRINGUP_LIMIT + SIGNAL_SLACK, counted);
  seq_check_done({step, ", 2 dB weaker"}, counted, figure);
  $display("CHANNEL %s: SNAP_BRINGUP %0d cycles after the signal returned", step, figure);
  $display("%s: vga_code %0d before, %0d after", step, vga_before, vga_code);
  expect_that(int'(vga_code) > vga_before, "the AGC raised the gain for the weaker signal");
  seq_check_data({step, ", TRACK"});
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// ERROR RATE AFTER BRING-UP

// LR bring-up with the noise of +noise_rms, then the symbol error rate in TRACK against the
// floating-point model with the MMSE taps of the run, counted from SER_SETTLE cycles after
// BRINGUP_DONE (+settle_cycles for a study). The ratio to the model is a measured figure here.
task automatic test_seq_ser_channel();
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  longint       symbols;
  real          noise;
  int           settle;
  longint       figure;
  longint       converged_at;
  int           result;
  if (!needs(VARIANT_LR)) return;
  if (!$value$plusargs("symbols=%d", symbols)) symbols = 2000000;
  if (!$value$plusargs("noise_rms=%f", noise)) noise = 0.0;
  if (!$value$plusargs("settle_cycles=%d", settle)) settle = SER_SETTLE;
  if (!$value$plusargs("dump=%s", ser_dump_path)) ser_dump_path = "ser_lr_dump.txt";
  ser_adapted = 1'b1;
  watchdog_limit = 2 * (BRINGUP_LIMIT + ADAPT_BUDGET + ADAPT_SETTLE) + 3 * (symbols / LANES) +
      settle + 20000;
  seq_measure_target(taps);
  seq_trace_windows();
  channel_bringup(taps, channel_start_code(), channel_ppm(), channel_sj(), noise, 1'b0, figure,
                  converged_at);
  expect_that(seq_irq_cycle >= 0, "BRINGUP_DONE seen on irq");
  if (seq_irq_cycle < 0) return;
  wait_cycles(seq_irq_cycle + settle - SER_DUMP_LEAD - cycle);

  // The count starts settle cycles after the cycle on which irq rose for BRINGUP_DONE. The
  // counted range is found from the sink's cycles, so the sink made with the transmitter stays.
  sink.report_errors = 1'b0;
  $display("SER count from cycle %0d, %0d cycles after irq rose for BRINGUP_DONE on cycle %0d",
           seq_irq_cycle + settle, settle, seq_irq_cycle);
  ser_measure(symbols, seq_irq_cycle + settle);
  ser_report();
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
  if (failures == 0) begin
    result = $system({"python3 dv/scripts/ser_compare.py --measured ", ser_dump_path});
    expect_that(result == 0, "symbol error rate measured against the floating-point model");
  end
endtask

// DISPATCH

task automatic run_channel_test(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "seq_channel": test_seq_channel();
    "seq_los_channel": test_seq_los_channel();
    "seq_ser_channel": test_seq_ser_channel();
    default: found = 1'b0;
  endcase
endtask
