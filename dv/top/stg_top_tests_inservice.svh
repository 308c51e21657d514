// IN-SERVICE SETTINGS

localparam int INSERVICE_T_AGC = 256;  // shortened sequencer timers; every state is still entered
localparam int INSERVICE_T_FFE = 256;
localparam int INSERVICE_LONG_EPOCH = 11;
localparam int INSERVICE_LONG_TRACK = 4096;  // t_track that covers a commit waiting 2^11 cycles
localparam int STEADY_CYCLES = 2000;
localparam int POST_CYCLES = 1000;
localparam int MIN_REFERENCE_ERRORS = 50;
localparam int REFERENCE_LANES = 160;  // lane count the reference minimum is given for
localparam int INSERVICE_BRINGUP_WAIT = 40000;
localparam int REACQUIRE_LIMIT = 20000;
localparam int TRACE_KEEP = 40000;

// SEQUENCER VIEW

typedef struct {
  int     state;
  int     flips;
  bit     lock;
  bit     tracking;
  longint freq;
} seq_view_t;

typedef struct {
  string  kind;
  longint reference;
  longint post;
  int     step_min;
  int     step_max;
  int     step_low;
  int     step_high;
  longint delay;
} inservice_result_t;

bit inservice_started = 1'b0;
longint error_trace[longint];  // sink errors after the output of each cycle
longint flip_edges[$];
bit step_watch = 1'b0;
int step_min;
int step_max;
longint step_cycles;
logic [PI_W-1:0] step_last;
bit step_last_known = 1'b0;
int inservice_states[$];
inservice_result_t inservice_results[$];

function automatic real inservice_noise();
  real noise;
  if ($value$plusargs("noise_rms=%f", noise)) return noise;
  return (VARIANT == VARIANT_LR) ? 3.0 : 3.5;
endfunction

// Closed-lane threshold, the reset value unless +eye_thr is given for a trial run
function automatic int inservice_eye_thr();
  int threshold;
  if ($value$plusargs("eye_thr=%d", threshold)) return threshold;
  return int'(ctrl_default(VARIANT).eye_thr);
endfunction

function automatic void step_sample();
  int delta;
  if ($isunknown(pi_code)) begin
    step_last_known = 1'b0;
    return;
  end
  if (step_watch && step_last_known) begin
    delta = int'(signed'(PI_W'(pi_code - step_last)));
    if (delta < step_min) step_min = delta;
    if (delta > step_max) step_max = delta;
    step_cycles++;
  end
  step_last = pi_code;
  step_last_known = 1'b1;
endfunction

function automatic void step_reset();
  step_min = PI_STEPS;
  step_max = -PI_STEPS;
  step_cycles = 0;
endfunction

// The minimum of 50 reference errors bounds the error rate from below, 50 in 2,000 cycles of
// 160 lanes or 1.6e-4 per symbol, so that the noise is on at its operating level. A window of
// fewer lanes holds proportionally fewer symbols at the same rate, so the minimum is scaled by
// the lane count and rounded up; at 160 lanes it stays 50.
function automatic longint reference_minimum();
  return (longint'(MIN_REFERENCE_ERRORS) * LANES + REFERENCE_LANES - 1) / REFERENCE_LANES;
endfunction

// Error trace, flip edges and phase-code steps, sampled once per cycle
task automatic inservice_start();
  /*verilator no_inline_task*/
  if (inservice_started) return;
  inservice_started = 1'b1;
  fork
    forever begin
      longint flips = flips_seen;
      @(posedge clk_dsp);
      error_trace[cycle] = (sink != null) ? sink.symbol_errors : 0;
      if (error_trace.exists(cycle - TRACE_KEEP)) error_trace.delete(cycle - TRACE_KEEP);
      if (flips_seen != flips) flip_edges.push_back(last_flip_edge);
      step_sample();
    end
  join_none
endtask

// Errors in the output of cycles first to last
function automatic longint errors_between(longint first, longint last);
  if (!error_trace.exists(first - 1) || !error_trace.exists(last)) begin
    fail($sformatf("no error trace for cycles %0d to %0d", first, last));
    return -1;
  end
  return error_trace[last] - error_trace[first-1];
endfunction

task automatic wait_until(longint target);
  /*verilator no_inline_task*/
  while (cycle < target) wait_cycles(1);
endtask

task automatic seq_read(output seq_view_t view);
  /*verilator no_inline_task*/
  logic [31:0] set_word;
  logic [31:0] cdr;
  logic [31:0] freq;
  snapshot();
  reg_read(REG_SNAP_SET, set_word);
  reg_read(REG_SNAP_CDR, cdr);
  reg_read(REG_SNAP_FREQ, freq);
  view.state = int'(set_word[23:20]);
  view.flips = int'(set_word[15:0]);
  view.lock = cdr[8];
  view.tracking = cdr[9];
  view.freq = longint'(signed'(freq));
  if (inservice_states.size() == 0 || inservice_states[$] != view.state)
    inservice_states.push_back(view.state);
endtask

function automatic string state_list();
  string text = "";
  foreach (inservice_states[i]) begin
    seq_state_e state = seq_state_e'(inservice_states[i]);
    text = {text, (i == 0) ? "" : " ", state.name()};
  end
  return text;
endfunction

// Snapshots until the state is reached; returns the cycles it took, or -1
task automatic wait_state(input int want, input longint limit, output longint took);
  /*verilator no_inline_task*/
  seq_view_t view;
  longint    start = cycle;
  took = -1;
  do begin
    seq_read(view);
    if (view.state == want) took = cycle - start;
  end while (took < 0 && cycle - start < limit);
endtask

// Polls IRQ_STATUS until the event bit is set; returns the cycles it took, or -1
task automatic wait_event(input int event_bit, input longint limit, output longint took);
  /*verilator no_inline_task*/
  logic   [31:0] status;
  longint        start = cycle;
  took = -1;
  do begin
    irq_status(status);
    if (status[event_bit]) took = cycle - start;
    else wait_cycles(16);
  end while (took < 0 && cycle - start < limit);
endtask

// Polls COMMIT_STATUS until the commit in flight ends
task automatic wait_commit_end(input longint limit, output logic [31:0] status);
  /*verilator no_inline_task*/
  longint start = cycle;
  do reg_read(REG_COMMIT_STATUS, status); while (status[0] && cycle - start < limit);
  expect_that(!status[0], $sformatf("commit still busy after %0d cycles", limit));
endtask

task automatic raw_commit(group_mask_t mask, int bank);
  /*verilator no_inline_task*/
  logic slverr;
  apb.write(REG_COMMIT, {23'b0, 1'(bank), 3'b0, mask}, 4'hf, slverr);
  expect_that(!slverr, $sformatf("COMMIT of mask 0x%02h from bank %0d accepted", mask, bank));
endtask

// A ramp of several UI: one classified slip ends lock, and with noise on the detector sums a
// single slip is not always classified
function automatic int forced_slips();
  int count;
  if ($value$plusargs("forced_slips=%d", count)) return count;
  return 3;
endfunction

task automatic force_loss_of_lock(real direction);
  /*verilator no_inline_task*/
  repeat (forced_slips()) force_slip(direction);
endtask

// Slips cycles until lock falls. The phase moves by 1/16 UI per cycle, eight codes against the
// one of the tracking gear, so the loop slips without end, and lock is not held while it slips.
// Snapshots watch for the loss of lock, and the ramp then stops on a whole UI. A ramp of 3 UI is
// not enough: under the in-service noise its slips are not always classified, and lock can stay
// while the output has moved.
bit slip_stop = 1'b0;
bit slip_running = 1'b0;
int slip_ui = 0;

task automatic slip_until_unlocked(input real direction, output longint took, output int ui);
  /*verilator no_inline_task*/
  seq_view_t view;
  longint    start = cycle;
  int        window = 1 << ctrl_default(VARIANT).lock_window;
  slip_stop = 1'b0;
  slip_running = 1'b1;
  slip_ui = 0;
  fork
    begin
      while (!slip_stop) begin
        force_slip(direction);
        slip_ui++;
      end
      slip_running = 1'b0;
    end
  join_none
  do seq_read(view); while (view.lock && view.state == SEQ_TRACK && cycle - start < 3 * window);
  took = (!view.lock || view.state != SEQ_TRACK) ? cycle - start : -1;
  slip_stop = 1'b1;
  wait (!slip_running);
  ui = slip_ui;
endtask

// BRING-UP

// Taps of the file with the last tap at zero, so that a tap-count commit keeps the steady state
function automatic void inservice_taps(stg_taps_file taps, ref int coefficients[$]);
  coefficients = taps.coefficients;
  while (coefficients.size() < NT) coefficients.push_back(0);
  coefficients[NT-1] = 0;
endfunction

function automatic logic [31:0] timer_word(int low, int high);
  return {16'(high), 16'(low)};
endfunction

// The loop starts at the eye code in loop mode; START then runs the whole bring-up under noise
task automatic inservice_bringup(stg_taps_file taps, int coefficients[$]);
  /*verilator no_inline_task*/
  ctrl_grp_t   defaults = ctrl_default(VARIANT);
  seq_view_t   view;
  logic [31:0] word;
  longint      flips;
  longint      took;
  longint      start;
  watchdog_limit = 200000;
  power_on();

  // The reference model does not follow these runs; every check here works from the
  // transmitted symbols, the pi_code trace and register reads
  model_on = 1'b0;
  inservice_start();
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  channel.noise_rms = inservice_noise();
  sink.report_errors = 1'b0;
  sink.armed = 1'b1;
  source = SOURCE_CHANNEL;

  write_coef(0, coefficients, taps.feedback, taps.levels);
  write_shape(0, NT, taps.main);
  if (VARIANT == VARIANT_LR) bank_write(0, BANK_MLSE, 32'h0);
  ctrl_write(CTRL_CDR, cdr_word(1'b1, taps.pi_code));
  if (inservice_eye_thr() != int'(defaults.eye_thr))
    ctrl_write(CTRL_EYE, {8'(defaults.lock_eye_thr), 8'(defaults.eye_closed),
                          8'(defaults.eye_open), 8'(inservice_eye_thr())});
  ctrl_write(CTRL_SEQ0, timer_word(defaults.t_sigdet, INSERVICE_T_AGC));
  ctrl_write(CTRL_SEQ1, timer_word(defaults.t_acq, INSERVICE_T_FFE));
  commit_ok(groups(1, 1, VARIANT == VARIANT_LR, 0, 1), 0);
  settle_manual(taps.pi_code);
  ctrl_write(CTRL_CDR, cdr_word(1'b0, taps.pi_code));
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());

  irq_clear(32'h7f);
  flips = flips_seen;
  inservice_states.delete();
  $display("bring-up: noise %0.2f codes rms, eye_thr %0d", inservice_noise(), inservice_eye_thr());
  start = cycle;
  command(CMD_START);
  took = -1;
  do begin
    seq_read(view);
    irq_status(word);
    if (word[EV_BRINGUP_DONE]) took = cycle - start;
  end while (took < 0 && cycle - start < INSERVICE_BRINGUP_WAIT);
  seq_read(view);
  reg_read(REG_SNAP_BRINGUP, word);
  $display("bring-up: done seen %0d cycles after START, SNAP_BRINGUP %0d cycles, %0d flips, states seen: %s",
           took, word[BRINGUP_W-1:0], flips_seen - flips, state_list());
  expect_that(took >= 0, "BRINGUP_DONE after START");
  expect_that(word[BRINGUP_W-1:0] >= INSERVICE_T_AGC + INSERVICE_T_FFE, $sformatf(
              "SNAP_BRINGUP %0d covers t_agc and t_ffe", word[BRINGUP_W-1:0]));
  expect_that(view.state == SEQ_TRACK && view.lock && view.tracking, $sformatf(
              "TRACK with lock in the tracking gear (state %0d, lock %0d, tracking %0d)",
              view.state,
              view.lock,
              view.tracking
              ));

  // ACQUIRE and TRACK commit the gears, MLSE the detector
  expect_that(flips_seen - flips == ((VARIANT == VARIANT_LR) ? 3 : 2), $sformatf(
              "%0d sequencer flips in the bring-up", flips_seen - flips));
  irq_status(word);
  expect_that(!word[EV_BRINGUP_FAIL], "no BRINGUP_FAIL");
  expect_that(sink.aligned, "PCS sink aligned after the bring-up");
  cfg_mlse = (VARIANT == VARIANT_LR);
endtask

// A CTRL commit in TRACK that lengthens the epoch and the TRACK commit timer
task automatic long_epoch();
  /*verilator no_inline_task*/
  ctrl_grp_t defaults = ctrl_default(VARIANT);
  ctrl_write(CTRL_EPOCH, 32'(INSERVICE_LONG_EPOCH));
  ctrl_write(CTRL_SEQ2, 32'(INSERVICE_LONG_TRACK));
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());
endtask

// Errors of the steady state over the window that ends now
task automatic steady_errors(output longint errors);
  /*verilator no_inline_task*/
  wait_cycles(STEADY_CYCLES);
  errors = errors_between(cycle - STEADY_CYCLES + 1, cycle);
endtask

// COMMITS UNDER TRAFFIC

// One software commit in TRACK: constant delay, phase-code step bound and the error rate of the
// 1,000 output cycles from the first block of the new set against the reference window
task automatic inservice_commit(string kind, group_mask_t mask, int bank, bit detector);
  /*verilator no_inline_task*/
  seq_view_t         start_view;
  seq_view_t         end_view;
  inservice_result_t result;
  longint            reference;
  longint            later;
  longint            flips = flips_seen;
  longint            slips = sink.slips;
  longint            delay = sink.delay;
  longint            first_out;
  int                outcome;
  steady_errors(reference);
  seq_read(start_view);
  step_reset();
  step_watch = 1'b1;
  commit(mask, bank, outcome);
  expect_that(outcome == RESULT_DONE, $sformatf("%s: commit ended with %0d", kind, outcome));
  expect_that(flips_seen == flips + 1, $sformatf("%s: %0d flips", kind, flips_seen - flips));
  first_out = last_flip_edge + spec_data_latency() - 1;
  wait_until(first_out + POST_CYCLES);
  step_watch = 1'b0;
  result.post = errors_between(first_out, first_out + POST_CYCLES - 1);

  // A detector change moves the steady state, so the new one is measured after the window
  if (detector) begin
    steady_errors(later);
    if (later > reference) reference = later;
  end
  seq_read(end_view);
  result.kind = kind;
  result.reference = reference;
  result.step_min = step_min;
  result.step_max = step_max;
  result.step_low = int'(((start_view.freq < end_view.freq) ? start_view.freq : end_view.freq) >>> PHASE_FRAC) - 1;
  result.step_high = int'(((start_view.freq > end_view.freq) ? start_view.freq : end_view.freq) >>> PHASE_FRAC) + 2;
  result.delay = sink.delay;
  inservice_results.push_back(result);
  $display("%s: %0d errors in %0d cycles after the flip, reference %0d in %0d (%0.2e per symbol), pi_code steps %0d to %0d, f %0.4f to %0.4f codes per cycle, delay %0d",
           kind, result.post, POST_CYCLES, reference, STEADY_CYCLES,
           real'(reference) / real'(STEADY_CYCLES * LANES), step_min, step_max,
           real'(start_view.freq) / 65536.0, real'(end_view.freq) / 65536.0, sink.delay);

  expect_that(sink.slips == slips && sink.delay == delay && sink.aligned, $sformatf(
              "%s: output delay %0d to %0d, %0d symbol slips", kind, delay, sink.delay,
              sink.slips - slips));
  expect_that(step_cycles >= POST_CYCLES && step_min >= result.step_low &&
                  step_max <= result.step_high, $sformatf(
              "%s: pi_code steps %0d to %0d outside %0d to %0d", kind, step_min, step_max,
              result.step_low, result.step_high));
  expect_that(reference >= MIN_REFERENCE_ERRORS, $sformatf(
              "%s: %0d reference errors, at least %0d needed for the comparison", kind, reference,
              MIN_REFERENCE_ERRORS));
  expect_that(result.post * STEADY_CYCLES <= 2 * reference * POST_CYCLES, $sformatf(
              "%s: %0d errors after the flip, more than twice the reference rate", kind,
              result.post));
  expect_that(end_view.state == SEQ_TRACK && end_view.lock, $sformatf(
              "%s: still tracking with lock (state %0d, lock %0d)", kind, end_view.state, end_view.lock));
endtask

task automatic test_inservice_commits(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  gear_grp_t    gear = gear_trk_default();
  gear_grp_t    trial;
  bit           trial_changed;
  int           coefficients[$];
  int           bank;
  trial = tracking_trial(trial_changed);
  if (!needs(variant)) return;
  inservice_taps(taps, coefficients);
  inservice_bringup(taps, coefficients);

  bank = free_bank();
  write_coef(bank, coefficients, taps.feedback, taps.levels);
  inservice_commit("COEF bank swap", groups(1, 0, 0, 0, 0), bank, 1'b0);

  bank = free_bank();
  write_shape(bank, NT - 1, taps.main);
  inservice_commit("tap count", groups(0, 1, 0, 0, 0), bank, 1'b0);

  if (VARIANT == VARIANT_LR) begin
    bank = free_bank();
    write_coef(bank, coefficients, taps.feedback - 4, taps.levels);
    inservice_commit("alpha", groups(1, 0, 0, 0, 0), bank, 1'b1);
    bank = free_bank();
    bank_write(bank, BANK_MLSE, 32'h0);
    inservice_commit("MLSE off", groups(0, 0, 1, 0, 0), bank, 1'b1);
    bank = free_bank();
    bank_write(bank, BANK_MLSE, 32'h1);
    inservice_commit("MLSE on", groups(0, 0, 1, 0, 0), bank, 1'b1);
  end

  // A second tracking gear, inside the pmax that keeps the step bound; a study run shifts to its
  // candidate gear instead. It is slower than the preset because kp 11 is unstable at 160 lanes.
  bank = free_bank();
  if (trial_changed) write_gear(bank, trial.kp, trial.ki, trial.pmax, 1'b0, 0);
  else write_gear(bank, gear.kp + 1, gear.ki + 2, 12, 1'b0, 0);
  inservice_commit("gear shift", groups(0, 0, 0, 1, 0), bank, 1'b0);

  ctrl_write(CTRL_CDR, cdr_word(1'b1, int'(pi_code)));
  inservice_commit("loop to manual", groups(0, 0, 0, 0, 1), free_bank(), 1'b0);
  ctrl_write(CTRL_CDR, cdr_word(1'b0, int'(pi_code)));
  inservice_commit("manual to loop", groups(0, 0, 0, 0, 1), free_bank(), 1'b0);

  $display("in-service commits of the %s build, %0d lanes, noise %0.2f codes rms:",
           (VARIANT == VARIANT_LR) ? "LR" : "SR", LANES, inservice_noise());
  foreach (inservice_results[i])
    $display("  %-16s errors %4d against reference %4d per %0d, ratio %0.2f of the allowed, steps %0d..%0d within %0d..%0d",
             inservice_results[i].kind, inservice_results[i].post, inservice_results[i].reference,
             STEADY_CYCLES, real'(inservice_results[i].post * STEADY_CYCLES) /
                 real'(2 * inservice_results[i].reference * POST_CYCLES),
             inservice_results[i].step_min, inservice_results[i].step_max,
             inservice_results[i].step_low, inservice_results[i].step_high);
endtask

// ABORT ON LOSS OF LOCK

// A COEF commit granted in TRACK waits for a long epoch; a forced slip ends lock before its flip.
// The commit holds cursor-only taps, which would close the eye if they were ever applied.
task automatic test_inservice_abort(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  int                  coefficients[$];
  int                  cursor_only[$];
  int                  bank;
  int                  kept_bank;
  longint              reference;
  longint              errors;
  longint              boundary;
  longint              flips;
  longint              slips;
  longint              raised;
  longint              ended;
  longint              took;
  longint              lock_lost;
  longint              left_track;
  logic         [31:0] status;
  seq_view_t           view;
  if (!needs(variant)) return;
  inservice_taps(taps, coefficients);
  for (int tap = 0; tap < NT; tap++) cursor_only.push_back((tap == taps.main) ? taps.coefficients[tap] : 0);
  inservice_bringup(taps, coefficients);
  long_epoch();
  steady_errors(reference);

  // A bank swap under the long epoch gives its boundaries
  bank = free_bank();
  write_coef(bank, coefficients, taps.feedback, taps.levels);
  commit_ok(groups(1, 0, 0, 0, 0), bank);
  boundary = last_flip_edge;
  kept_bank = active_bank;

  bank = free_bank();
  write_coef(bank, cursor_only, taps.feedback, taps.levels);
  while (boundary <= cycle) boundary += longint'(1) << INSERVICE_LONG_EPOCH;
  wait_until(boundary + 8);
  boundary += longint'(1) << INSERVICE_LONG_EPOCH;
  irq_clear(32'h7f);
  flips = flips_seen;
  slips = sink.slips;
  raised = cycle;
  raw_commit(groups(1, 0, 0, 0, 0), bank);
  reg_read(REG_COMMIT_STATUS, status);
  expect_that(status[0], "the COEF commit is in flight");
  force_loss_of_lock(1.0);

  // Snapshots while the commit waits show when lock fell and the sequencer left TRACK
  lock_lost = -1;
  left_track = -1;
  do begin
    seq_read(view);
    if (!view.lock && lock_lost < 0) lock_lost = cycle;
    if (view.state != SEQ_TRACK && left_track < 0) left_track = cycle;
    reg_read(REG_COMMIT_STATUS, status);
  end while (status[0] && cycle - raised < REACQUIRE_LIMIT);
  expect_that(!status[0], "the COEF commit ends");
  ended = cycle;

  // The abort can cross back between a snapshot and the status read, so one more snapshot
  // shows the state the abort came from
  seq_read(view);
  if (!view.lock && lock_lost < 0) lock_lost = cycle;
  if (view.state != SEQ_TRACK && left_track < 0) left_track = cycle;
  $display("COEF commit raised on cycle %0d, its flip due on edge %0d; lock low seen on cycle %0d, TRACK left (state %0d) seen on cycle %0d; the commit ended on cycle %0d with result %0d, %0d flips meanwhile",
           raised, boundary, lock_lost, view.state, left_track, ended, status[2:1],
           flips_seen - flips);
  expect_that(left_track >= 0 && left_track < boundary, $sformatf(
              "the sequencer left TRACK before the flip was due (seen on cycle %0d)", left_track));
  expect_that(status[2:1] == RESULT_ABORTED, $sformatf("commit ended with %0d, expected aborted",
                                                       status[2:1]));
  expect_that(ended < boundary, "the commit ended before its flip was due");
  expect_that(status[3] && status[4] == 1'(kept_bank), $sformatf(
              "active bank %0d (valid %0d), expected %0d", status[4], status[3], kept_bank));
  expect_that(status[7:6] == 2'b00, "both banks unlocked after the abort");

  // Re-acquisition: the sequencer's two gear commits are the only flips
  inservice_states.delete();
  wait_event(EV_BRINGUP_DONE, REACQUIRE_LIMIT, took);
  seq_read(view);
  irq_status(status);
  $display("re-acquisition: done seen %0d cycles after the abort, %0d flips since the COMMIT, states seen: %s",
           took, flips_seen - flips, state_list());
  expect_that(status[EV_LOL], "LOL raised by the forced slip");
  expect_that(took >= 0 && view.state == SEQ_TRACK && view.lock, "TRACK again with lock");
  expect_that(flips_seen == flips + 2, $sformatf(
              "%0d flips after the COMMIT, expected the two gear commits", flips_seen - flips));
  expect_that(sink.aligned && sink.slips > slips, $sformatf(
              "%0d symbol slips at the sink for the forced ramp of %0d UI", sink.slips - slips,
              forced_slips()));

  // The taps in force are still the committed ones
  steady_errors(errors);
  $display("after re-acquisition: %0d errors in %0d cycles, %0d before the slip", errors,
           STEADY_CYCLES, reference);
  expect_that(reference >= reference_minimum(), $sformatf(
              "%0d reference errors, at least %0d needed at %0d lanes", reference,
              reference_minimum(), LANES));
  expect_that(errors <= 2 * reference, $sformatf(
              "%0d errors after re-acquisition, more than twice the %0d before", errors, reference));
endtask

// SOFTWARE AND SEQUENCER COMMITS

function automatic string edge_list(int first);
  string text = "";
  for (int i = first; i < flip_edges.size(); i++) text = {text, $sformatf(" %0d", flip_edges[i])};
  return text;
endfunction

// A GEAR commit of a marker gear (frequency aid enabled with a zero step) is raised while the
// sequencer re-acquires. It must wait for TRACK's commit, so the marker gear is in force at the end.
task automatic test_inservice_order(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  gear_grp_t           gear = gear_trk_default();
  int                  coefficients[$];
  real                 directions[2] = '{1.0, -1.0};
  longint              reference;
  longint              errors;
  logic         [31:0] status;
  seq_view_t           view;
  if (!needs(variant)) return;
  inservice_taps(taps, coefficients);
  inservice_bringup(taps, coefficients);
  long_epoch();
  steady_errors(reference);

  foreach (directions[round]) begin
    int     bank = free_bank();
    int     first = flip_edges.size();
    longint flips = flips_seen;
    longint raised;
    longint took;
    int     ramp_ui;
    string  met;
    write_gear(bank, gear.kp, gear.ki, gear.pmax, 1'b1, 0);
    irq_clear(32'h7f);
    slip_until_unlocked(directions[round], took, ramp_ui);
    $display("round %0d: lock low or TRACK left seen %0d cycles into a ramp of %0d UI", round, took,
             ramp_ui);
    expect_that(took >= 0, $sformatf("round %0d: lock falls while the loop slips cycles", round));

    // First round: as soon as a snapshot shows REACQUIRE; second: on the sequencer's flip
    if (round == 0) begin
      wait_state(SEQ_REACQUIRE, REACQUIRE_LIMIT, took);
      expect_that(took >= 0, "REACQUIRE after the forced slip");
    end else begin
      longint start = cycle;
      while (flips_seen == flips && cycle - start < REACQUIRE_LIMIT) wait_cycles(1);
    end
    raised = cycle;
    raw_commit(groups(0, 0, 0, 1, 0), bank);
    if (flips_seen == flips) met = "pending";
    else if (flips_seen == flips + 1 && cycle - last_flip_edge < DRAIN_CYCLES) met = "draining";
    else met = "done";
    wait_commit_end(REACQUIRE_LIMIT, status);
    seq_read(view);
    $display("round %0d: GEAR commit raised on cycle %0d with REACQUIRE's commit %s, result %0d, flips on edges%s",
             round, raised, met, status[2:1], edge_list(first));
    expect_that(status[2:1] == RESULT_DONE, $sformatf("round %0d: commit ended with %0d", round,
                                                      status[2:1]));
    if (status[2:1] == RESULT_DONE) active_bank = bank;
    if (round == 1)
      expect_that(met == "draining", $sformatf(
                  "round 1: COMMIT raised in the drain of REACQUIRE's commit, seen %s", met));

    // REACQUIRE's gear, TRACK's gear, then the software commit one epoch later
    expect_that(flip_edges.size() - first == 3, $sformatf(
                "round %0d: %0d flips, expected 3", round, flip_edges.size() - first));
    if (flip_edges.size() - first == 3)
      expect_that(flip_edges[first+2] - flip_edges[first+1] == (longint'(1) << INSERVICE_LONG_EPOCH),
                  $sformatf("round %0d: software flip %0d edges after TRACK's", round,
                            flip_edges[first+2] - flip_edges[first+1]));
    expect_that(view.state == SEQ_TRACK && view.lock && !view.tracking, $sformatf(
                "round %0d: TRACK with lock and the marker gear (state %0d, lock %0d, tracking %0d)",
                round,
                view.state,
                view.lock,
                view.tracking
                ));
    irq_status(status);
    expect_that(status[EV_BRINGUP_DONE] && !status[EV_BRINGUP_FAIL], $sformatf(
                "round %0d: BRINGUP_DONE and no BRINGUP_FAIL", round));
  end

  steady_errors(errors);
  $display("after both rounds: %0d errors in %0d cycles, %0d before", errors, STEADY_CYCLES,
           reference);
  expect_that(reference >= reference_minimum(), $sformatf(
              "%0d reference errors, at least %0d needed at %0d lanes", reference,
              reference_minimum(), LANES));
  expect_that(errors <= 2 * reference, $sformatf(
              "%0d errors after the rounds, more than twice the %0d before", errors, reference));
endtask

// CONFIGURATION CLOCK STOPPED

// A COEF bank swap raised in TRACK completes with pclk stopped; a forced slip then makes the
// sequencer re-acquire through its own commits before pclk returns
task automatic test_inservice_pclk(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  int                  coefficients[$];
  int                  bank;
  longint              reference;
  longint              post;
  longint              errors;
  longint              flips;
  longint              first_out;
  longint              waited;
  longint              stopped_edges;
  longint              stopped_at;
  longint              delay;
  int                  steps[2];
  int                  step_low;
  int                  step_high;
  logic         [31:0] status;
  seq_view_t           start_view;
  seq_view_t           view;
  if (!needs(variant)) return;
  inservice_taps(taps, coefficients);
  inservice_bringup(taps, coefficients);

  bank = free_bank();
  write_coef(bank, coefficients, taps.feedback, taps.levels);
  steady_errors(reference);
  seq_read(start_view);
  irq_clear(32'h7f);
  flips = flips_seen;
  delay = sink.delay;
  step_reset();
  step_watch = 1'b1;
  raw_commit(groups(1, 0, 0, 0, 0), bank);
  @(apb.cb);
  pclk_run = 1'b0;
  stopped_edges = apb_edges;
  stopped_at = cycle;
  waited = 0;
  while (flips_seen == flips && waited < 4000) begin
    wait_cycles(1);
    waited++;
  end
  expect_that(flips_seen == flips + 1, "flip with pclk stopped");
  first_out = last_flip_edge + spec_data_latency() - 1;
  wait_until(first_out + POST_CYCLES);
  step_watch = 1'b0;
  steps = '{step_min, step_max};
  post = errors_between(first_out, first_out + POST_CYCLES - 1);
  expect_that(sink.slips == 0 && sink.delay == delay, $sformatf(
              "output delay %0d to %0d across the commit", delay, sink.delay));

  // Loss of lock and re-acquisition, all inside the DSP domain
  force_loss_of_lock(1.0);
  waited = 0;
  while (flips_seen < flips + 3 && waited < REACQUIRE_LIMIT) begin
    wait_cycles(1);
    waited++;
  end
  wait_cycles(4 * DRAIN_CYCLES);
  expect_that(apb_edges == stopped_edges, "pclk stayed stopped");
  $display("pclk stopped for %0d DSP cycles: %0d flips", cycle - stopped_at, flips_seen - flips);
  expect_that(flips_seen == flips + 3, $sformatf(
              "%0d flips with pclk stopped, expected the COEF commit and two gear commits",
              flips_seen - flips));
  pclk_run = 1'b1;

  wait_commit_end(2000, status);
  expect_that(status[2:1] == RESULT_DONE && status[4] == 1'(bank), $sformatf(
              "commit after pclk returns: result %0d, active bank %0d", status[2:1], status[4]));
  active_bank = bank;
  wait_cycles(200);
  irq_status(status);
  $display("IRQ_STATUS after pclk returns: 0x%02h", status[6:0]);
  expect_that(status[EV_COMMIT] && status[EV_LOL] && status[EV_BRINGUP_DONE] &&
                  !status[EV_BRINGUP_FAIL], "COMMIT, LOL and BRINGUP_DONE events, no BRINGUP_FAIL");
  seq_read(view);
  expect_that(view.state == SEQ_TRACK && view.lock && view.tracking, $sformatf(
              "TRACK with lock in the tracking gear (state %0d, lock %0d, tracking %0d)", view.state,
              view.lock, view.tracking));

  steady_errors(errors);

  // f is read before the commit and after pclk returns, so both bound the window between
  step_low = int'(((start_view.freq < view.freq) ? start_view.freq : view.freq) >>> PHASE_FRAC) - 1;
  step_high = int'(((start_view.freq > view.freq) ? start_view.freq : view.freq) >>> PHASE_FRAC) + 2;
  $display("pclk stopped: %0d errors in %0d cycles after the flip, reference %0d in %0d, pi_code steps %0d to %0d within %0d to %0d, f %0.4f then %0.4f; %0d errors in %0d cycles after re-acquisition",
           post, POST_CYCLES, reference, STEADY_CYCLES, steps[0], steps[1], step_low, step_high,
           real'(start_view.freq) / 65536.0, real'(view.freq) / 65536.0, errors, STEADY_CYCLES);
  expect_that(steps[0] >= step_low && steps[1] <= step_high, $sformatf(
              "pi_code steps %0d to %0d outside %0d to %0d", steps[0], steps[1], step_low, step_high));
  expect_that(reference >= MIN_REFERENCE_ERRORS, $sformatf("%0d reference errors", reference));
  expect_that(post * STEADY_CYCLES <= 2 * reference * POST_CYCLES, $sformatf(
              "%0d errors after the flip, more than twice the reference rate", post));
  expect_that(errors <= 2 * reference, $sformatf(
              "%0d errors after re-acquisition, more than twice the %0d before", errors, reference));
endtask

// DISPATCH

task automatic run_inservice_test(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "inservice_commits_sr": test_inservice_commits(VARIANT_SR);
    "inservice_commits_lr": test_inservice_commits(VARIANT_LR);
    "inservice_abort_sr": test_inservice_abort(VARIANT_SR);
    "inservice_abort_lr": test_inservice_abort(VARIANT_LR);
    "inservice_order_sr": test_inservice_order(VARIANT_SR);
    "inservice_order_lr": test_inservice_order(VARIANT_LR);
    "inservice_pclk_sr": test_inservice_pclk(VARIANT_SR);
    "inservice_pclk_lr": test_inservice_pclk(VARIANT_LR);
    default: found = 1'b0;
  endcase
endtask
