// LEVEL STEP IN TRACK

localparam int STEP_NOISE_SETTLE = 4096;  // noise on before the reference window
localparam int STEP_WINDOW = 8192;  // reference and checked windows
localparam int STEP_AGC_LIMIT = 1024;  // the specification's AGC figure, 16 codes in 1,024 cycles
localparam int STEP_SNAPSHOT_GAP = 1024;
localparam real STEP_SER_RATIO = 1.25;
localparam longint STEP_MIN_ERRORS = 500;  // in the reference window
localparam real VGA_STEP_DB = 0.25;
localparam int STEP_BURST_ERRORS = LANES / 8;  // the sink's match limit of a block
localparam int STEP_LOCK_WINDOWS = 4;  // after a lock window commit, before the noise

// Wrong symbols of every block the sink compares, from the noise to the end
bit step_burst_on = 1'b0;
longint step_burst_last = 0;
longint step_bursts = 0;
longint step_worst_block = 0;
longint step_worst_cycle = -1;

// Read between the sink's updates, which come on the rising edge
always @(negedge clk_dsp)
  if (step_burst_on && sink != null) begin
    longint wrong;
    wrong = sink.symbol_errors - step_burst_last;
    step_burst_last = sink.symbol_errors;
    if (wrong > step_worst_block) begin
      step_worst_block = wrong;
      step_worst_cycle = cycle;
    end
    if (wrong > STEP_BURST_ERRORS) begin
      step_bursts++;
      if (step_bursts <= 4)
        $display("[%0d] burst: %0d wrong symbols in one block", cycle, wrong);
    end
  end

longint step_cycles_out_of_track = 0;
bit step_watching_track = 1'b0;

// Mean |x| of lanes 0 to 15 at the ADC, as the bench drives them, over valid blocks
bit step_level_on = 1'b0;
longint step_level_sum = 0;
longint step_level_samples = 0;

always @(posedge clk_dsp)
  if (step_level_on && adc_valid === 1'b1)
    for (int lane = 0; lane < 16; lane++) begin
      int sample;
      sample = int'($signed(adc_data[lane*ADC_W+:ADC_W]));
      step_level_sum += (sample < 0) ? -sample : sample;
      step_level_samples++;
    end

function automatic real step_level();
  return (step_level_samples == 0) ? 0.0 : real'(step_level_sum) / real'(step_level_samples);
endfunction

function automatic void step_level_restart();
  step_level_sum = 0;
  step_level_samples = 0;
  step_level_on = 1'b1;
endfunction

// Cycles the model's sequencer spends outside TRACK while the watch is on
task automatic step_watch_track();
  /*verilator no_inline_task*/
  step_watching_track = 1'b1;
  fork
    while (step_watching_track) begin
      @(posedge clk_dsp);
      if (model.seq.state != SEQ_TRACK) step_cycles_out_of_track++;
    end
  join_none
endtask

// Commits the lock window of +lock_window in TRACK, if given, and checks lock after a few windows
task automatic step_lock_window();
  /*verilator no_inline_task*/
  ctrl_grp_t ctrl = model.sets[model.work_tag].ctrl;
  stg_reg_words_pkg::ctrl_words_t words;
  int window;
  if (!$value$plusargs("lock_window=%d", window)) return;
  ctrl.lock_window = 4'(window);
  words = stg_reg_words_pkg::ctrl_to_words(ctrl);
  ctrl_write(CTRL_LOCK0, words[CTRL_LOCK0]);
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());
  wait_cycles(STEP_LOCK_WINDOWS << window);
  $display("lock window of %0d blocks committed, edge %0d", 1 << window, cycle);
  expect_that(model.exp_lock && sink.aligned, $sformatf(
              "lock and alignment %0d windows of %0d blocks after the commit", STEP_LOCK_WINDOWS,
              1 << window));
endtask

// Runs the given cycles with a checked snapshot every STEP_SNAPSHOT_GAP; counts the snapshots
// that read no lock or not the tracking gear
task automatic step_run(longint cycles, inout longint snapshots, inout longint unlocked);
  /*verilator no_inline_task*/
  logic   [31:0] cdr;
  logic   [31:0] freq;
  logic   [31:0] agc;
  longint        captured;
  longint        last = cycle + cycles;
  while (last - cycle > STEP_SNAPSHOT_GAP + 256) begin
    wait_cycles(STEP_SNAPSHOT_GAP);
    checked_snapshot(cdr, freq, agc, captured);
    snapshots++;
    if (!cdr[8] || !cdr[9]) begin
      unlocked++;
      if (unlocked <= 4)
        $display("[%0d] snapshot: lock %0d, tracking gear %0d", cycle, cdr[8], cdr[9]);
    end
  end
  if (cycle < last) wait_cycles(last - cycle);
endtask

// Bring-up by the sequencer at +ppm with the jitter of +sj_ui, the lock window of +lock_window if
// given committed in TRACK, noise of +noise_rms, then the line level steps by +step_db. The AGC
// must restore the level to its dead band within STEP_AGC_LIMIT cycles, lock must hold with no slip
// counted, the output must stay at one delay with every block compared and none beyond
// STEP_BURST_ERRORS wrong, and the errors of the STEP_WINDOW cycles that follow STEP_AGC_LIMIT must
// be at most STEP_SER_RATIO times those of the same span before the step. With about 1,000 errors a
// window the ratio of two equal windows has a standard deviation of about 4.5 percent, or 6.3
// percent when errors come in pairs, so the limit lies about four deviations above one. With
// +step_checks=data only the output is judged, at one delay with every block compared from the
// step.
task automatic test_agc_step();
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  real                 step_db;
  real                 noise = track_noise_rms();
  real                 ppm = channel_ppm();
  real                 jitter = channel_sj();
  longint              figure;
  longint              converged_at;
  longint              delay;
  longint              falls;
  longint              snapshots = 0;
  longint              unlocked = 0;
  longint              reference_errors;
  longint              reference_symbols;
  longint              checked_errors;
  longint              checked_symbols;
  longint              step_edge;
  longint              step_symbols;
  string               checks;
  longint              noise_edge;
  longint              noise_symbols;
  longint              slips_before;
  longint              slips_counted;
  longint              window_errors;
  longint              window_symbols;
  longint              settled_at = -1;
  int                  first_move;
  int                  vga_before;
  int                  vga_after;
  int                  restoring;
  int                  path[$];
  longint              path_edges[$];
  real                 low;
  real                 high;
  real                 reference_level;
  real                 checked_level;
  real                 restored_db;
  real                 reference_rate;
  real                 checked_rate;
  logic         [31:0] status;
  ctrl_grp_t           ctrl;
  if (!$value$plusargs("step_db=%f", step_db)) step_db = 2.0;
  if (!$value$plusargs("step_checks=%s", checks)) checks = "all";
  expect_that(checks == "all" || checks == "data", $sformatf(
              "+step_checks=%s is all or data", checks));
  watchdog_limit = 2 * (BRINGUP_LIMIT + SIGNAL_SLACK) + STEP_NOISE_SETTLE + 2 * STEP_WINDOW +
      STEP_AGC_LIMIT + 40000;
  seq_measure_target(taps);
  seq_trace_windows();

  // Bring-up without noise, then error-free PRBS31 in TRACK
  channel_bringup(taps, channel_start_code(), ppm, jitter, 0.0, 1'b0, figure, converged_at);
  if (figure < 0) return;
  seq_check_data("PRBS31 in TRACK before the noise");
  expect_that(sink.aligned, "sink aligned in TRACK");
  if (!sink.aligned) return;
  step_lock_window();
  delay = sink.delay;
  falls = model.lock_falls;
  irq_clear(32'h7f);
  step_watch_track();

  // The sink's counts run on from here, so a slip anywhere stays counted
  slips_before = model.slips_late + model.slips_early;
  noise_edge = cycle;
  noise_symbols = sink.symbols;
  step_burst_last = sink.symbol_errors;
  step_burst_on = 1'b1;

  // Steady state under noise
  channel.noise_rms = noise;
  $display("noise %0.2f codes rms on at edge %0d, %0.0f ppm, SJ %0.2f UI", noise, cycle, ppm,
           jitter);
  step_run(STEP_NOISE_SETTLE, snapshots, unlocked);
  window_errors = sink.symbol_errors;
  window_symbols = sink.symbols;
  step_level_restart();
  step_run(STEP_WINDOW, snapshots, unlocked);
  reference_level = step_level();
  reference_errors = sink.symbol_errors - window_errors;
  reference_symbols = sink.symbols - window_symbols;
  reference_rate = real'(reference_errors) / real'((reference_symbols > 0) ? reference_symbols : 1);

  // Step, and every vga_code change from it
  vga_before = int'(vga_code);
  channel.amplitude = 10.0 ** (step_db / 20.0);
  step_edge = cycle;
  step_symbols = sink.symbols;
  restoring = (step_db > 0.0) ? -1 : 1;
  $display("line level %0.1f dB at edge %0d, vga_code %0d", step_db, step_edge, vga_before);
  path.push_back(vga_before);
  path_edges.push_back(step_edge);
  fork
    begin
      logic [VGA_W-1:0] last = vga_code;
      while (cycle - step_edge < STEP_AGC_LIMIT + STEP_WINDOW) begin
        @(posedge clk_dsp);
        if (vga_code !== last) begin
          path.push_back(int'(vga_code));
          path_edges.push_back(cycle);
          last = vga_code;
        end
      end
    end
  join_none
  step_run(STEP_AGC_LIMIT, snapshots, unlocked);
  window_errors = sink.symbol_errors;
  window_symbols = sink.symbols;
  step_level_restart();
  step_run(STEP_WINDOW, snapshots, unlocked);
  checked_level = step_level();
  step_level_on = 1'b0;
  checked_errors = sink.symbol_errors - window_errors;
  checked_symbols = sink.symbols - window_symbols;
  checked_rate = real'(checked_errors) / real'((checked_symbols > 0) ? checked_symbols : 1);
  wait_cycles(2);
  vga_after = int'(vga_code);
  step_watching_track = 1'b0;
  step_burst_on = 1'b0;
  slips_counted = model.slips_late + model.slips_early - slips_before;
  irq_status(status);

  // Data rule alone
  if (checks == "data") begin
    $display("data: %0d symbols compared in %0d cycles from the step, %0d symbol slips, delay %0d to %0d",
             sink.symbols - step_symbols, cycle - step_edge, sink.slips, delay, sink.delay);
    expect_that(sink.aligned && sink.slips == 0 && sink.delay == delay, $sformatf(
                "output at one delay: %0d symbol slips, delay %0d to %0d", sink.slips, delay,
                sink.delay));
    expect_that(sink.symbols - step_symbols >= (cycle - step_edge - 4) * LANES, $sformatf(
                "every block compared from the step to the end: %0d symbols in %0d cycles",
                sink.symbols - step_symbols, cycle - step_edge));
    return;
  end

  // Settled from the change after which every code lies within one of the last
  settled_at = 0;
  foreach (path[i])
    if (path[i] - vga_after > 1 || vga_after - path[i] > 1)
      settled_at = (i + 1 < path.size()) ? path_edges[i+1] - step_edge : -1;
  first_move = (path.size() > 1) ? path[1] - path[0] : 0;

  // Gain. The AGC truncates its mean, so a level up to one code above the dead band is inside it.
  ctrl = model.sets[model.work_tag].ctrl;
  low = real'(int'(ctrl.agc_target) - int'(ctrl.agc_deadband));
  high = real'(int'(ctrl.agc_target) + int'(ctrl.agc_deadband) + 1);
  restored_db = step_db + real'(vga_after - vga_before) * VGA_STEP_DB;
  $display("AGC: vga_code %0d before the step, %0d at the end, settled %0d cycles after the step, %0d changes:%s",
           vga_before, vga_after, settled_at, path.size() - 1, vga_path_text(path, path_edges,
                                                                             step_edge));
  $display("AGC: mean |x| at the ADC %0.2f before the step and %0.2f after it, dead band %0.0f to %0.0f, level %0.2f dB from the steady state",
           reference_level, checked_level, low, high, restored_db);
  expect_that(first_move == restoring, $sformatf(
              "first vga_code move %0d after a step of %0.1f dB, %0d expected", first_move,
              step_db, restoring));
  expect_that((vga_after - vga_before) * restoring > 0, $sformatf(
              "vga_code moves to restore the level: %0d to %0d", vga_before, vga_after));
  expect_that(checked_level >= low && checked_level < high, $sformatf(
              "mean |x| %0.2f after the step within the dead band %0.0f to %0.0f", checked_level,
              low, high));
  expect_that(settled_at >= 0 && settled_at <= STEP_AGC_LIMIT, $sformatf(
              "gain settled within %0d cycles of the step (at %0d)", STEP_AGC_LIMIT, settled_at));

  // Lock and slips
  $display("lock: %0d falls in the model, %0d of %0d snapshots without lock or tracking gear, %0d cycles out of TRACK, LOL event %0d",
           model.lock_falls - falls, unlocked, snapshots, step_cycles_out_of_track, status[EV_LOL]);
  expect_that(model.lock_falls == falls && unlocked == 0 && step_cycles_out_of_track == 0 &&
              !status[EV_LOL], $sformatf(
              "lock held in TRACK: %0d falls, %0d snapshots without lock, %0d cycles out of TRACK, LOL event %0d",
              model.lock_falls - falls, unlocked, step_cycles_out_of_track, status[EV_LOL]));
  expect_that(slips_counted == 0, $sformatf(
              "no slip counted from the noise to the end: %0d in the model, which follows the RTL",
              slips_counted));
  expect_that(sink.aligned && sink.slips == 0 && sink.delay == delay, $sformatf(
              "output at one delay: %0d symbol slips, delay %0d to %0d", sink.slips, delay,
              sink.delay));

  // Every block compared, and no burst beyond the noise
  $display("data: %0d symbols compared in %0d cycles from the noise, worst block %0d wrong at edge %0d from the step, %0d blocks above %0d",
           sink.symbols - noise_symbols, cycle - noise_edge, step_worst_block,
           step_worst_cycle - step_edge, step_bursts, STEP_BURST_ERRORS);
  expect_that(sink.symbols - noise_symbols >= (cycle - noise_edge - 4) * LANES, $sformatf(
              "every block compared from the noise to the end: %0d symbols in %0d cycles",
              sink.symbols - noise_symbols, cycle - noise_edge));
  expect_that(step_bursts == 0, $sformatf(
              "no block with more than %0d wrong symbols: %0d, worst %0d", STEP_BURST_ERRORS,
              step_bursts, step_worst_block));

  // Error rate
  $display("errors: reference %0d in %0d (%0.2e), checked %0d in %0d (%0.2e), ratio %0.3f, limit %0.2f",
           reference_errors, reference_symbols, reference_rate, checked_errors, checked_symbols,
           checked_rate, (reference_errors > 0) ? real'(checked_errors) / real'(reference_errors) :
           0.0, STEP_SER_RATIO);
  expect_that(reference_errors >= STEP_MIN_ERRORS, $sformatf(
              "reference window holds %0d errors, at least %0d needed", reference_errors,
              STEP_MIN_ERRORS));
  expect_that(checked_symbols >= reference_symbols - 4 * LANES, $sformatf(
              "checked window counted %0d symbols against %0d", checked_symbols, reference_symbols));
  expect_that(real'(checked_errors) <= STEP_SER_RATIO * real'(reference_errors), $sformatf(
              "errors after the gain settled: %0d against %0d before the step, limit %0.2f times",
              checked_errors, reference_errors, STEP_SER_RATIO));
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

function automatic string vga_path_text(int path[$], longint edges[$], longint first);
  string text = "";
  foreach (path[i]) if (i < 40) text = {text, $sformatf(" %0d@%0d", path[i], edges[i] - first)};
  return text;
endfunction

// REPEATED LEVEL STEPS IN TRACK

localparam int STEPS_COUNT = 4;
localparam real STEPS_DB[STEPS_COUNT] = '{2.0, -2.0, 2.0, -2.0};
localparam int STEPS_GAP = 7000;
localparam int STEPS_MIN_TAIL = 6000;
localparam int STEPS_SJ_CYCLES = 625;  // 531 kHz
localparam int STEPS_ALIGN_LIMIT = 64;  // cycles from BRINGUP_DONE to the sink's alignment
localparam int STEPS_END_CYCLES = 256;  // closing span of a level, read at the sink's delay
localparam int STEPS_GEAR_CUT_16 = 3;  // kp and ki below the presets at 16 lanes

// One level of the line, from its step (or from BRINGUP_DONE) to the next step or the end
typedef struct {
  real        db;
  longint     start;
  longint     cycles;
  longint     falls;
  longint     out_of_track;
  longint     in_fail;
  longint     slips;
  longint     bursts;
  longint     worst;
  longint     end_errors;
  longint     end_symbols;
  longint     delay;
  longint     sink_slips;
  int         vga_before;
  int         vga_after;
  int         changes;
  longint     settled;
  string      path;
  seq_state_e state;
  bit         lock;
  longint     left_track;    // first cycle out of TRACK from the start, or -1
  longint     entered_track; // last entry into TRACK from the start, or -1
  int         feedback_first;
  int         feedback_last;
  int         feedback_low;
  int         feedback_high;
} level_span_t;

// The reset CTRL with the AGC, adaptation, timers and lock window of the run
function automatic ctrl_grp_t steps_ctrl();
  ctrl_grp_t ctrl = ctrl_default(VARIANT);
  int window;
  ctrl.agc_en = 1'b1;
  ctrl.agc_window = 4'd6;
  ctrl.agc_target = 8'((VARIANT == VARIANT_LR) ? 25 : 32);
  ctrl.agc_deadband = 8'd2;
  ctrl.adapt_freeze = 1'b0;
  ctrl.t_agc = 16'd1024;
  ctrl.t_acq = 16'd8192;
  ctrl.t_ffe = 16'((LANES == 16) ? 4096 : 2048);
  ctrl.t_track = 16'd1024;
  if (!$value$plusargs("lock_window=%d", window)) window = (LANES == 16) ? 7 : 10;
  ctrl.lock_window = 4'(window);
  ctrl.hold_fb = $test$plusargs("hold_fb");

  // The block sums of 16 lanes are a tenth of those of 160, so both gears step three lower
  if (LANES == 16) begin
    ctrl.gear_acq.kp -= 5'(STEPS_GEAR_CUT_16);
    ctrl.gear_acq.ki -= 5'(STEPS_GEAR_CUT_16);
    ctrl.gear_trk.kp -= 5'(STEPS_GEAR_CUT_16);
    ctrl.gear_trk.ki -= 5'(STEPS_GEAR_CUT_16);
  end
  return ctrl;
endfunction

// Fresh resets, the preset taps in bank 0 and every CTRL word, committed together in IDLE
task automatic steps_prepare(stg_taps_file taps, ctrl_grp_t ctrl);
  /*verilator no_inline_task*/
  stg_reg_words_pkg::ctrl_words_t words = stg_reg_words_pkg::ctrl_to_words(ctrl);
  source = SOURCE_IDLE;
  if (sink != null) sink.armed = 1'b0;
  model_on = 1'b0;
  dsp_reset_hold = 1'b1;
  wait_cycles(2);
  power_on();
  write_coef(0, taps.coefficients, taps.feedback, taps.levels);
  write_shape(0, taps.taps, taps.main);
  if (VARIANT == VARIANT_LR) bank_write(0, BANK_MLSE, 32'h0);
  foreach (words[word]) ctrl_write(word, words[word]);
  cfg_precode = 1'b0;
  cfg_mlse = 1'b0;
  commit_ok(groups(1, 1, VARIANT == VARIANT_LR, 0, 1), 0);
  $display("CTRL: AGC target %0d window %0d dead band %0d, t_agc %0d t_acq %0d t_ffe %0d t_track %0d, lock_window %0d, gears kp %0d ki %0d and kp %0d ki %0d",
           ctrl.agc_target, ctrl.agc_window, ctrl.agc_deadband, ctrl.t_agc, ctrl.t_acq, ctrl.t_ffe,
           ctrl.t_track, ctrl.lock_window, ctrl.gear_acq.kp, ctrl.gear_acq.ki, ctrl.gear_trk.kp,
           ctrl.gear_trk.ki);
endtask

function automatic int steps_feedback();
  return int'($signed(model.sets[model.work_tag].coef.feedback));
endfunction

// Runs one level and fills in its figures. With after_entry < 0 the level lasts the given cycles.
// Otherwise it lasts them only if the link stays in TRACK, and else ends after_entry cycles after
// the link is back in TRACK, by the model's sequencer state, or at twice the cycles if that comes
// first.
task automatic steps_span(longint cycles, int after_entry, inout level_span_t span);
  /*verilator no_inline_task*/
  longint             falls = model.lock_falls;
  longint             slips = model.slips_late + model.slips_early;
  longint             bursts = step_bursts;
  longint             sink_slips = sink.slips;
  longint             last = cycle + cycles;
  longint             ring_errors[STEPS_END_CYCLES];
  longint             ring_symbols[STEPS_END_CYCLES];
  longint             elapsed = 0;
  logic   [VGA_W-1:0] code = vga_code;
  int                 path[$];
  longint             path_edges[$];
  bit                 in_track = model.seq.state == SEQ_TRACK;
  bit                 done = cycle >= last;
  span.start = cycle;
  span.out_of_track = 0;
  span.in_fail = 0;
  span.left_track = in_track ? -1 : 0;
  span.entered_track = -1;
  span.end_errors = -1;
  span.end_symbols = -1;
  span.vga_before = int'(vga_code);
  span.feedback_first = steps_feedback();
  span.feedback_low = span.feedback_first;
  span.feedback_high = span.feedback_first;
  step_worst_block = 0;
  path.push_back(span.vga_before);
  path_edges.push_back(cycle);
  while (!done) begin
    int feedback;
    int slot;
    wait_cycles(1);
    elapsed++;
    if (model.seq.state != SEQ_TRACK) span.out_of_track++;
    if (model.seq.state == SEQ_FAIL) span.in_fail++;
    if (in_track && model.seq.state != SEQ_TRACK && span.left_track < 0) span.left_track = elapsed;
    if (!in_track && model.seq.state == SEQ_TRACK) span.entered_track = elapsed;
    in_track = model.seq.state == SEQ_TRACK;
    if (vga_code !== code) begin
      code = vga_code;
      path.push_back(int'(code));
      path_edges.push_back(cycle);
    end
    feedback = steps_feedback();
    if (feedback < span.feedback_low) span.feedback_low = feedback;
    if (feedback > span.feedback_high) span.feedback_high = feedback;

    // Wrong symbols of the closing span, from a ring of the sink's counts
    slot = int'(elapsed % STEPS_END_CYCLES);
    if (elapsed > STEPS_END_CYCLES) begin
      span.end_errors  = sink.symbol_errors - ring_errors[slot];
      span.end_symbols = sink.symbols - ring_symbols[slot];
    end
    ring_errors[slot]  = sink.symbol_errors;
    ring_symbols[slot] = sink.symbols;

    if (after_entry < 0 || span.left_track < 0) done = cycle >= last;
    else
      done = (in_track && span.entered_track >= 0 && elapsed - span.entered_track >= after_entry) ||
          elapsed >= 2 * cycles;
  end
  span.cycles = elapsed;
  span.feedback_last = steps_feedback();
  span.vga_after = int'(vga_code);
  span.settled = 0;
  foreach (path[i])
    if (path[i] - span.vga_after > 1 || span.vga_after - path[i] > 1)
      span.settled = (i + 1 < path.size()) ? path_edges[i+1] - span.start : -1;
  span.changes = path.size() - 1;
  span.path = vga_path_text(path, path_edges, span.start);
  span.falls = model.lock_falls - falls;
  span.slips = model.slips_late + model.slips_early - slips;
  span.bursts = step_bursts - bursts;
  span.worst = step_worst_block;
  span.delay = sink.delay;
  span.sink_slips = sink.slips - sink_slips;
  span.state = model.seq.state;
  span.lock = model.exp_lock;
endtask

function automatic void steps_report(int index, level_span_t span);
  string name = (index == 0) ? "TRACK before the steps" : $sformatf(
      "level step %0d of %0.1f dB", index, span.db);
  $display("%s at edge %0d, %0d cycles: %0d lock falls, %0d cycles out of TRACK, %0d in FAIL, %0d slips in the model, %0d blocks above %0d wrong (worst %0d), sink delay %0d with %0d slips, %0d wrong in the last %0d cycles, %s with lock %0d at the end",
           name, span.start, span.cycles, span.falls, span.out_of_track, span.in_fail, span.slips,
           span.bursts, STEP_BURST_ERRORS, span.worst, span.delay, span.sink_slips,
           span.end_errors, STEPS_END_CYCLES, span.state.name(), span.lock);
  $display("%s: vga_code %0d to %0d, settled %0d cycles after the start, %0d changes:%s", name,
           span.vga_before, span.vga_after, span.settled, span.changes, span.path);
  $display("%s: feedback tap %0d to %0d, %0d to %0d in between, out of TRACK first at %0d, back in TRACK last at %0d",
           name, span.feedback_first, span.feedback_last, span.feedback_low, span.feedback_high,
           span.left_track, span.entered_track);
endfunction

// Bring-up by the sequencer from the preset on the line of +pulse and +taps, at +ppm with the
// jitter of +sj_ui (one period in +sj_cycles cycles) and the noise of +noise_rms from the signal
// on. The line level then steps by +2, -2, +2 and -2 dB, the first step +step_gap cycles after
// BRINGUP_DONE and each later one +step_gap cycles after the previous, with +step_tail cycles
// after the last. The sink, armed at BRINGUP_DONE, must compare every block to the end at one
// delay with no slip, the link must end in TRACK with lock and without BRINGUP_FAIL, and the
// model must agree on every cycle. The figures of each level are reported, not judged. +feedback
// presets the feedback tap in place of the taps file's, and +hold_fb holds it. With
// +step_after_entry a step that takes the link out of TRACK is followed by the next one that many
// cycles after the link is back in TRACK (see steps_span).
task automatic test_agc_steps();
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  ctrl_grp_t           ctrl = steps_ctrl();
  real                 noise = track_noise_rms();
  real                 ppm = channel_ppm();
  real                 jitter = channel_sj();
  string               step;
  int                  gap;
  int                  tail;
  int                  sj_cycles;
  int                  feedback;
  int                  after_entry;
  longint              counted;
  longint              figure;
  longint              aligned_edge;
  longint              aligned_symbols;
  longint              delay;
  level_span_t         spans[STEPS_COUNT+1];
  logic         [31:0] status;
  logic         [31:0] cdr;
  logic         [31:0] agc;
  logic         [31:0] set_word;
  logic         [31:0] bringup;
  if (!$value$plusargs("step_gap=%d", gap)) gap = STEPS_GAP;
  if (!$value$plusargs("step_tail=%d", tail)) tail = gap;
  if (tail < STEPS_MIN_TAIL) tail = STEPS_MIN_TAIL;
  if ($value$plusargs("feedback=%d", feedback)) taps.feedback = feedback;
  if (!$value$plusargs("step_after_entry=%d", after_entry)) after_entry = -1;
  if (!$value$plusargs("sj_cycles=%d", sj_cycles)) sj_cycles = STEPS_SJ_CYCLES;
  sj_per_symbol = 1.0 / real'(sj_cycles * LANES);
  step = $sformatf("%s, %0.0f ppm, SJ %0.2f UI in %0d cycles, noise %0.2f", channel_name(), ppm,
                   jitter, sj_cycles, noise);
  watchdog_limit = 2 * (BRINGUP_LIMIT + SIGNAL_SLACK) + 2 * STEPS_COUNT * longint'(gap) + tail +
      20000;
  seq_trace_windows();

  // Bring-up with the noise on from the signal
  steps_prepare(taps, ctrl);
  seq_watch();
  seq_arm(EV_BRINGUP_DONE);
  seq_start();
  wait_cycles(SIGNAL_DELAY);
  seq_apply_signal(taps, ppm, jitter, 1.0);
  channel.noise_rms = noise;
  $display("%s: signal on at edge %0d, PI latency %0d cycles, step gap %0d, tail %0d, feedback tap %0d held %0d, next step %0d cycles after a return to TRACK",
           step, cycle, pi_latency(), gap, tail, taps.feedback, ctrl.hold_fb, after_entry);
  seq_wait_done(step, BRINGUP_LIMIT + SIGNAL_SLACK, counted);
  if (counted < 0) return;

  // A fresh sink from BRINGUP_DONE, whose counts run on to the end
  sink = new(tx);
  sink.report_errors = 1'b0;
  sink.max_search_blocks = 4000;
  while (!sink.aligned && cycle - seq_irq_cycle < STEPS_ALIGN_LIMIT) wait_cycles(1);
  expect_that(sink.aligned, $sformatf(
              "sink aligned within %0d cycles of BRINGUP_DONE", STEPS_ALIGN_LIMIT));
  if (!sink.aligned) return;
  aligned_edge = cycle;
  aligned_symbols = sink.symbols;
  delay = sink.delay;
  step_burst_last = sink.symbol_errors;
  step_bursts = 0;
  step_burst_on = 1'b1;
  $display("sink aligned at delay %0d on edge %0d, %0d cycles after BRINGUP_DONE", delay,
           aligned_edge, aligned_edge - seq_irq_cycle);
  seq_check_done(step, counted, figure);

  // Steps, each a gap (or +step_after_entry) after the previous one and the first a gap after
  // BRINGUP_DONE
  spans[0].db = 0.0;
  steps_span(seq_irq_cycle + longint'(gap) - cycle, -1, spans[0]);
  steps_report(0, spans[0]);
  for (int index = 1; index <= STEPS_COUNT; index++) begin
    spans[index].db = STEPS_DB[index-1];
    channel.amplitude *= 10.0 ** (STEPS_DB[index-1] / 20.0);
    if (index == STEPS_COUNT) steps_span(tail, -1, spans[index]);
    else steps_span(gap, after_entry, spans[index]);
    steps_report(index, spans[index]);
  end
  step_burst_on = 1'b0;
  irq_status(status);
  seq_snapshot("end of the run", cdr, agc, set_word, bringup);

  // Data rule from BRINGUP_DONE
  $display("data: %0d symbols compared in %0d cycles from the alignment, %0d symbol slips, delay %0d to %0d, %0d errors",
           sink.symbols - aligned_symbols, cycle - aligned_edge, sink.slips, delay, sink.delay,
           sink.symbol_errors);
  expect_that(sink.aligned && sink.slips == 0 && sink.delay == delay &&
              4 * spans[STEPS_COUNT].end_errors < spans[STEPS_COUNT].end_symbols, $sformatf(
              "output at one delay: %0d symbol slips, delay %0d to %0d, %0d wrong of %0d in the last %0d cycles",
              sink.slips, delay, sink.delay, spans[STEPS_COUNT].end_errors,
              spans[STEPS_COUNT].end_symbols, STEPS_END_CYCLES));
  expect_that(sink.symbols - aligned_symbols >= (cycle - aligned_edge - 4) * LANES, $sformatf(
              "every block compared from BRINGUP_DONE to the end: %0d symbols in %0d cycles",
              sink.symbols - aligned_symbols, cycle - aligned_edge));

  // Link state at the end
  $display("end: snapshot state %0d, lock %0d, tracking gear %0d, model in %s, IRQ_STATUS 0x%02h",
           set_word[23:20], cdr[8], cdr[9], model.seq.state.name(), status);
  expect_that(set_word[23:20] == SEQ_TRACK && cdr[8] && model.seq.state == SEQ_TRACK, $sformatf(
              "TRACK with lock at the end: snapshot state %0d, lock %0d", set_word[23:20], cdr[8]));
  expect_that(!status[EV_BRINGUP_FAIL], "BRINGUP_FAIL never raised");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// DISPATCH

task automatic run_agc_step_test(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "agc_step": test_agc_step();
    "agc_steps": test_agc_steps();
    default: found = 1'b0;
  endcase
endtask
