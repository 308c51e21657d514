// CLOSED LOOP

localparam int T_ACQ = 8192;  // acquisition timer default
localparam int LOCK_WINDOW = 1024;  // default lock window, in blocks taken in
localparam real WANDER_BOUND = 8.0;  // codes against the channel drift, in the tracking gear
localparam real CENTRE_BOUND = 8.0;  // codes between the mean sampling phase and the eye centre
localparam int CENTRE_CYCLES = 4096;
localparam int MANUAL_WALK = 200;
localparam real SLIP_RAMP = 1.0 / 16.0;  // UI per cycle of a forced slip

// Jitter of the closed-loop runs
real sj_ui = 0.0;
real sj_per_symbol = 1.0e-5;

// Lock times by ppm, worst over the start codes
longint worst_lock[real];

longint snapshots_checked = 0;
longint snapshot_misses = 0;

// SNAPSHOT AGAINST THE MODEL

// The snapshot must show the model's state after one edge of the span it was taken in
task automatic checked_snapshot(output logic [31:0] cdr, output logic [31:0] freq,
                                output logic [31:0] agc, output longint captured);
  /*verilator no_inline_task*/
  longint start = cycle;
  snapshot();
  reg_read(REG_SNAP_CDR, cdr);
  reg_read(REG_SNAP_FREQ, freq);
  reg_read(REG_SNAP_AGC, agc);
  snapshots_checked++;
  captured = model.snapshot_edge(cdr, freq, agc, cycle - start + 4);
  if (captured < 0) begin
    snapshot_misses++;
    fail($sformatf(
         "snapshot pi_code %0d lock %0d f %0d vga %0d sd %0d is no state of the model",
         cdr[PI_W-1:0],
         cdr[8],
         signed'(freq),
         agc[VGA_W-1:0],
         agc[8]
         ));
  end
endtask

// Snapshots until lock reads want; returns model edges from first to the capture, or -1
task automatic wait_lock(bit want, longint first, longint limit, output longint taken);
  /*verilator no_inline_task*/
  logic   [31:0] cdr;
  logic   [31:0] freq;
  logic   [31:0] agc;
  longint        captured;
  longint        start = cycle;
  taken = -1;
  while (taken < 0 && cycle - start < limit) begin
    checked_snapshot(cdr, freq, agc, captured);
    if (captured >= 0 && cdr[8] == want) taken = captured - first;
  end
endtask

function automatic bit irq_bit(logic [31:0] status, int event_bit);
  return status[event_bit];
endfunction

// ACQUISITION

// Manual walk to the start code with no data, loop mode, then the channel starts
task automatic acquire_at(stg_taps_file taps, int code, real ppm, output longint lock_time);
  /*verilator no_inline_task*/
  longint first;
  int     walked = 0;
  source = SOURCE_IDLE;
  if (sink != null) sink.armed = 1'b0;
  wander_on = 1'b0;

  // The DUT must be in reset before the fresh model is compared with it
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
  ctrl_write(CTRL_CDR, cdr_word(1'b0, code));
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());
  expect_that(int'(pi_code) == code, $sformatf("pi_code %0d before the data, start code %0d",
                                                pi_code, code));

  // The sink counts cycles from its creation, so it is made with the transmitter
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  channel.ppm = ppm;
  channel.sj_amplitude = sj_ui;
  channel.sj_frequency = sj_per_symbol;
  first = model.index;
  source = SOURCE_CHANNEL;
  wait_lock(1'b1, first, 3 * T_ACQ, lock_time);
  $display("%0.0f ppm, SJ %0.2f UI, start code %0d: lock seen %0d cycles after the first block (model lock edge %0d), %0d late and %0d early slips, %0d ramps",
           ppm, sj_ui, code, lock_time, model.last_lock_change - first, model.slips_late,
           model.slips_early, model.ramps);
  expect_that(lock_time >= 0 && lock_time <= T_ACQ, $sformatf(
              "%0.0f ppm from code %0d: lock within t_acq = %0d cycles (took %0d)",
              ppm,
              code,
              T_ACQ,
              lock_time
              ));
  // A run without lock marks the figure with -1
  if (!worst_lock.exists(ppm)) worst_lock[ppm] = lock_time;
  else if (worst_lock[ppm] >= 0 && (lock_time < 0 || lock_time > worst_lock[ppm]))
    worst_lock[ppm] = lock_time;
endtask

// Mean of the sampling phase against the eye centre of the taps file, in codes
task automatic measure_centre(stg_taps_file taps, output real offset);
  /*verilator no_inline_task*/
  real sum = 0.0;
  for (int count = 0; count < CENTRE_CYCLES; count++) begin
    real error;
    wait_cycles(1);
    error = real'(pi.phase) + real'(PI_STEPS) * channel.drift_ui() - real'(taps.pi_code);

    // drift_ui() is taken after the block, half a block past its mean sampling time
    error -= real'(PI_STEPS) * 0.5 * real'(LANES + 1) * channel.ppm * 1.0e-6;
    error -= real'(PI_STEPS) * $floor(error / real'(PI_STEPS) + 0.5);
    sum += error;
  end
  offset = sum / real'(CENTRE_CYCLES);
endtask

task automatic check_locked_data(stg_taps_file taps, string step);
  /*verilator no_inline_task*/
  real offset;
  sink.armed = 1'b1;
  run_blocks(2000);
  check_sink(step);
  measure_centre(taps, offset);
  $display("%s: sampling phase %0.2f codes from the eye centre", step, offset);
  expect_that(offset <= CENTRE_BOUND && offset >= -CENTRE_BOUND, $sformatf(
              "%s: sampling phase %0.2f codes from the eye centre, bound %0.1f",
              step,
              offset,
              CENTRE_BOUND
              ));
endtask

// Tracking gear after lock: wander against the channel drift and lock held
task automatic check_tracking(real ppm);
  /*verilator no_inline_task*/
  logic   [31:0] cdr;
  logic   [31:0] freq;
  logic   [31:0] agc;
  longint        captured;
  sink.armed = 1'b1;
  write_tracking_gear(free_bank());
  commit_ok(groups(0, 0, 0, 1, 0), free_bank());
  wait_cycles(2048);
  wander = 0.0;
  wander_peak = 0.0;
  net_wander = 0.0;
  net_wander_peak = 0.0;
  wander_rate = -ppm * 1.0e-6 * LANES * PI_STEPS;
  wander_on = 1'b1;
  wait_cycles(4096);
  wander_on = 1'b0;
  checked_snapshot(cdr, freq, agc, captured);
  expect_that(cdr[8] && cdr[9], "lock held in the tracking gear");
  $display(
      "%0.0f ppm tracking: phase wander %0.2f codes peak against the drift, %s, f %0.4f codes per cycle",
      ppm, wander_peak, model_mismatches == 0 ? $sformatf("%0.2f net of the frequency path",
                                                          net_wander_peak) : "model disagrees",
      real'(signed'(freq)) / 65536.0);
  expect_that(wander_peak <= WANDER_BOUND, $sformatf(
              "wander %0.2f codes, bound %0.1f", wander_peak, WANDER_BOUND));
  check_sink("tracking gear");
endtask

function automatic void report_lock_times();
  foreach (worst_lock[ppm])
    $display("worst lock time at %0.0f ppm: %0d cycles", ppm, worst_lock[ppm]);
  $display("snapshots checked against the model: %0d, %0d without a matching state",
           snapshots_checked, snapshot_misses);
endfunction

// From every eighth code at 0 ppm, from codes 0 and 64 otherwise
task automatic test_cdr(variant_e variant, real ppm);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  int           codes[$];
  longint       lock_time;
  if (!needs(variant)) return;
  if (ppm == 0.0) for (int code = 0; code < PI_STEPS; code += 16) codes.push_back(code);
  else codes = '{0, 64};
  watchdog_limit = codes.size() * (3 * T_ACQ + 12000 + CENTRE_CYCLES) + 20000;
  foreach (codes[i]) begin
    acquire_at(taps, codes[i], ppm, lock_time);
    check_locked_data(taps, $sformatf("%0.0f ppm from code %0d", ppm, codes[i]));
    if (VARIANT == VARIANT_LR && i == 0 && ppm == 0.0) begin
      bank_write(free_bank(), BANK_MLSE, 32'h1);
      commit_ok(groups(0, 0, 1, 0, 0), free_bank());
      cfg_mlse = 1'b1;
      sink.clear_counts();
      run_blocks(2000);
      check_sink("MLSE on after lock");
    end
  end
  check_tracking(ppm);
  report_lock_times();
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// Sinusoidal jitter of 0.1 UI on top of the frequency offset
task automatic test_cdr_jitter(variant_e variant, real ppm);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  int           codes[2] = '{0, 64};
  longint       lock_time;
  if (!needs(variant)) return;
  sj_ui = 0.1;
  watchdog_limit = 2 * (3 * T_ACQ + 12000 + CENTRE_CYCLES) + 20000;
  foreach (codes[i]) begin
    acquire_at(taps, codes[i], ppm, lock_time);
    check_locked_data(taps, $sformatf("%0.0f ppm with SJ from code %0d", ppm, codes[i]));
  end
  report_lock_times();
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// Gear shifts until the first update in the new gear crosses a code wrap
task automatic test_cdr_wrap(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  longint       lock_time;
  int           hits = 0;
  int           tries = 0;
  longint       slips;
  if (!needs(variant)) return;
  watchdog_limit = 3 * T_ACQ + 60000;
  acquire_at(taps, 0, 200.0, lock_time);
  sink.armed = 1'b1;
  run_blocks(500);
  slips = model.slips_late + model.slips_early;

  // Bank 1 holds the tracking gear and bank 0 the acquisition gear, so each commit shifts gear
  write_tracking_gear(1);
  while (hits < 2 && tries < 48) begin
    longint first;
    int     steps          [3];
    bit     wrapped = 1'b0;
    commit_ok(groups(0, 0, 0, 1, 0), free_bank());
    first = last_flip_edge + spec_loop_latency() - 1;
    for (int k = 0; k < 3; k++) begin
      steps[k] = pi_history[first+k] - pi_history[first+k-1];
      if (steps[k] > 64 || steps[k] < -64) wrapped = 1'b1;
    end
    if (wrapped) hits++;
    tries++;
    wait_cycles(97 + 13 * tries);
  end
  slips = model.slips_late + model.slips_early - slips;
  $display("gear shifts: %0d, of which %0d on a code wrap; %0d slips", tries, hits, slips);
  expect_that(hits > 0, "a gear shift landed on a code wrap");
  expect_that(slips == 0, "no slip across the gear shifts");
  check_sink("gear shifts on code wraps");
  expect_that(bound_checked > 0 && bound_violations == 0, "phase-code step bound checked and held");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// FREQUENCY STEP AND FORCED SLIPS

// Lock windows judged after an edge that counted a slip and left lock high
function automatic int locked_slip_windows(longint after);
  int count = 0;
  foreach (model.judged[i])
  if (model.judged[i].judged_edge > after && model.judged[i].slips > 0 && model.judged[i].lock) count++;
  return count;
endfunction

// From +200 to -100 ppm in the tracking gear
task automatic test_cdr_step(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  longint              lock_time;
  longint              lost;
  longint              first;
  logic         [31:0] status;
  if (!needs(variant)) return;
  watchdog_limit = 3 * T_ACQ + 40000;
  acquire_at(taps, 0, 200.0, lock_time);
  check_tracking(200.0);
  irq_clear(32'h7f);
  reg_read(REG_IRQ_STATUS, status);
  expect_that(!irq_bit(status, EV_LOL), "no loss of lock before the step");

  channel.ppm = -100.0;
  first = model.index;
  wait_lock(1'b0, first, 4 * LOCK_WINDOW, lost);
  $display("step to -100 ppm: loss of lock seen %0d cycles after the step, %0d late and %0d early slips",
           lost, model.slips_late, model.slips_early);
  expect_that(lost >= 0 && lost <= 2 * LOCK_WINDOW, $sformatf(
              "loss of lock within two lock windows (%0d cycles) of the step, seen after %0d",
              2 * LOCK_WINDOW,
              lost
              ));
  reg_read(REG_IRQ_STATUS, status);
  expect_that(irq_bit(status, EV_LOL), "LOL event raised");

  // Eight more windows, with snapshots throughout
  while (model.index - first < 10 * LOCK_WINDOW) begin
    logic   [31:0] cdr;
    logic   [31:0] freq;
    logic   [31:0] agc;
    longint        captured;
    checked_snapshot(cdr, freq, agc, captured);
    wait_cycles(64);
  end
  $display("after the step: %0d windows judged, %0d with a slip and lock high", model.judged.size(),
           locked_slip_windows(first));
  expect_that(locked_slip_windows(first) == 0, "lock never high at the end of a window with a slip");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// The channel phase moves by one UI faster than the loop can follow
task automatic force_slip(real direction);
  /*verilator no_inline_task*/
  for (int count = 0; count < int'(1.0 / SLIP_RAMP); count++) begin
    channel.phase_offset += direction * SLIP_RAMP;
    wait_cycles(1);
  end
endtask

task automatic test_cdr_slip(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  real                 directions[2] = '{1.0, -1.0};
  longint              lock_time;
  longint              lost;
  longint              first;
  longint              late;
  longint              early;
  logic         [31:0] status;
  if (!needs(variant)) return;
  watchdog_limit = 3 * T_ACQ + 80000;
  acquire_at(taps, 0, 0.0, lock_time);
  check_tracking(0.0);
  sink.report_errors = 1'b0;

  foreach (directions[i]) begin
    real    direction = directions[i];
    longint symbol_slips = sink.slips;
    irq_clear(32'h7f);
    late = model.slips_late;
    early = model.slips_early;
    first = model.index;
    force_slip(direction);
    wait_lock(1'b0, first, 3 * LOCK_WINDOW, lost);
    run_blocks(200);
    reg_read(REG_IRQ_STATUS, status);
    $display("phase %s by one UI: %0d late and %0d early slips, loss of lock seen after %0d cycles, %0d symbol slips at the sink",
             direction > 0 ? "later" : "earlier", model.slips_late - late,
             model.slips_early - early, lost, sink.slips - symbol_slips);
    expect_that(model.slips_late - late == (direction > 0) && model.slips_early - early == (direction < 0),
                $sformatf("one %s slip counted", direction > 0 ? "late" : "early"));
    expect_that(lost >= 0 && irq_bit(status, EV_LOL), "loss of lock follows the slip");
    expect_that(sink.slips - symbol_slips == 1, "the output moved by one symbol");
    wait_lock(1'b1, model.index, 4 * LOCK_WINDOW, lock_time);
    expect_that(lock_time >= 0, "lock again after the slip");
  end
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// AGC AND SIGNAL DETECT

localparam int AGC_LIMIT = 2048;
localparam int AGC_STEPS = 16;

// Mean of the AGC measure over a few windows at the present gain
task automatic agc_mean(output int mean);
  /*verilator no_inline_task*/
  wait_cycles(4 << model.set_of(model.get(model.index - 1)).ctrl.agc_window);
  mean = int'(model.agc.mean);
endtask

function automatic logic [31:0] agc_word(bit enable, int window, int target, int deadband);
  return {8'(deadband), 8'(target), 4'b0, 4'(window), 7'b0, enable};
endfunction

// Cycles from start until a window mean lies in the dead band; vga_code after 2 x AGC_LIMIT
task automatic agc_settle(longint start, int target, int deadband, output longint reached,
                          output int code);
  /*verilator no_inline_task*/
  longint moved = start;
  logic [VGA_W-1:0] last = vga_code;
  reached = -1;
  while (cycle - start < 2 * AGC_LIMIT) begin
    wait_cycles(1);
    if (vga_code !== last) moved = cycle;
    last = vga_code;
    if (reached < 0 && model.agc.count == 0 && int'(model.agc.mean) >= target - deadband &&
        int'(model.agc.mean) <= target + deadband)
      reached = cycle - start;
  end
  code = int'(vga_code);
  $display("AGC: window mean in the dead band after %0d cycles, vga_code last moved after %0d, now %0d",
           reached, moved - start, code);
endtask

task automatic test_agc(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  ctrl_grp_t    defaults = ctrl_default(VARIANT);
  int           target;
  int           code;
  longint       reached;
  if (!needs(variant)) return;
  watchdog_limit = 30000;
  power_on();
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  source = SOURCE_CHANNEL;
  configure_taps(taps, 1'b1);
  settle_manual(taps.pi_code);

  // The target is the mean at the reset code, so that code is right for the nominal channel
  agc_mean(target);
  $display("AGC: mean %0d at vga_code %0d", target, vga_code);
  ctrl_write(CTRL_AGC, agc_word(1'b1, defaults.agc_window, target, defaults.agc_deadband));
  ctrl_write(CTRL_CDR, cdr_word(1'b1, taps.pi_code));

  // 16 steps too low, then back to the nominal channel from 16 steps too high
  channel.amplitude = 1.0 / vga_gain(6'(VGA_RESET + AGC_STEPS));
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());
  agc_settle(last_flip_edge, target, defaults.agc_deadband, reached, code);
  expect_that(reached >= 0 && reached <= AGC_LIMIT, $sformatf(
              "16 steps too low: dead band within %0d cycles (took %0d)", AGC_LIMIT, reached));
  expect_that(code >= VGA_RESET + AGC_STEPS - 4 && code <= VGA_RESET + AGC_STEPS + 4, $sformatf(
              "16 steps too low: vga_code %0d", code));
  channel.amplitude = 1.0;
  agc_settle(cycle, target, defaults.agc_deadband, reached, code);
  expect_that(reached >= 0 && reached <= AGC_LIMIT, $sformatf(
              "16 steps too high: dead band within %0d cycles (took %0d)", AGC_LIMIT, reached));
  expect_that(code >= VGA_RESET - 4 && code <= VGA_RESET + 4, $sformatf(
              "16 steps too high: vga_code %0d", code));
  sink.armed = 1'b1;
  run_blocks(500);
  check_sink("after the AGC");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// Signal detect against sd_assert and sd_deassert, with the channel on, off and in between
task automatic test_sigdet(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  ctrl_grp_t           defaults = ctrl_default(VARIANT);
  real                 middle;
  int                  mean;
  logic         [31:0] cdr;
  logic         [31:0] freq;
  logic         [31:0] agc;
  logic         [31:0] status;
  longint              captured;
  if (!needs(variant)) return;
  watchdog_limit = 40000;
  power_on();
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  source = SOURCE_CHANNEL;
  configure_taps(taps, 1'b1);
  settle_manual(taps.pi_code);
  agc_mean(mean);

  // Amplitude for a mean halfway between the thresholds
  middle = 0.5 * real'(defaults.sd_assert + defaults.sd_deassert) / real'(mean);
  $display("signal detect: mean %0d with the channel on, %0.3f of it between the thresholds", mean,
           middle);
  checked_snapshot(cdr, freq, agc, captured);
  expect_that(agc[8], "signal detect with the channel on");
  irq_clear(32'h7f);

  channel.amplitude = middle;
  agc_mean(mean);
  checked_snapshot(cdr, freq, agc, captured);
  $display("signal detect at mean %0d after the channel was on: %0d", mean, agc[8]);
  expect_that(agc[8], "signal detect holds between the thresholds after the channel was on");
  reg_read(REG_IRQ_STATUS, status);
  expect_that(!irq_bit(status, EV_LOS), "no LOS between the thresholds");

  channel.amplitude = 0.0;
  agc_mean(mean);
  checked_snapshot(cdr, freq, agc, captured);
  expect_that(!agc[8], $sformatf("signal detect falls with the channel off (mean %0d)", mean));
  reg_read(REG_IRQ_STATUS, status);
  expect_that(irq_bit(status, EV_LOS), "LOS event with the channel off");

  channel.amplitude = middle;
  agc_mean(mean);
  checked_snapshot(cdr, freq, agc, captured);
  $display("signal detect at mean %0d after the channel was off: %0d", mean, agc[8]);
  expect_that(!agc[8], "signal detect stays low between the thresholds after the channel was off");

  channel.amplitude = 1.0;
  agc_mean(mean);
  checked_snapshot(cdr, freq, agc, captured);
  expect_that(agc[8], $sformatf("signal detect rises with the channel on (mean %0d)", mean));
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// DISPATCH

task automatic run_cdr_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "cdr_sr_p100ppm": test_cdr(VARIANT_SR, 100.0);
    "cdr_sr_m100ppm": test_cdr(VARIANT_SR, -100.0);
    "cdr_sr_p200_sj": test_cdr_jitter(VARIANT_SR, 200.0);
    "cdr_sr_m200_sj": test_cdr_jitter(VARIANT_SR, -200.0);
    "cdr_sr_step": test_cdr_step(VARIANT_SR);
    "cdr_sr_slip": test_cdr_slip(VARIANT_SR);
    "agc_sr": test_agc(VARIANT_SR);
    "sigdet_sr": test_sigdet(VARIANT_SR);
    "cdr_lr_p100ppm": test_cdr(VARIANT_LR, 100.0);
    "cdr_lr_m100ppm": test_cdr(VARIANT_LR, -100.0);
    "cdr_lr_p200_sj": test_cdr_jitter(VARIANT_LR, 200.0);
    "cdr_lr_m200_sj": test_cdr_jitter(VARIANT_LR, -200.0);
    "cdr_lr_step": test_cdr_step(VARIANT_LR);
    "cdr_lr_slip": test_cdr_slip(VARIANT_LR);
    "agc_lr": test_agc(VARIANT_LR);
    "sigdet_lr": test_sigdet(VARIANT_LR);
    default: run_adapt_test(name);
  endcase
endtask
