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

// DISPATCH

task automatic run_agc_step_test(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "agc_step": test_agc_step();
    default: found = 1'b0;
  endcase
endtask
