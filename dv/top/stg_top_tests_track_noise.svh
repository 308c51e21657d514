// TRACKING UNDER THE OPERATING NOISE

// Every clock-recovery field keeps its reset value. Only the mode, the start code and the gears
// are committed, as in the acquisition tests.
localparam int NOISE_TRACK_CYCLES = 30000;
localparam int NOISE_SETTLE_CYCLES = 2048;  // tracking gear in force before the noise starts
localparam int NOISE_SNAPSHOT_GAP = 1024;
localparam real NOISE_SER_LIMIT = 2.0e-3;  // twice the slicer symbol error rate aimed at
localparam int NOISE_REPORT_WINDOWS = 24;

// ADC noise for a slicer symbol error rate of about 1e-3 at 200 ppm with 0.1 UI of jitter
function automatic real track_noise_rms();
  real noise;
  if ($value$plusargs("noise_rms=%f", noise)) return noise;
  return (VARIANT == VARIANT_LR) ? 3.0 : 3.65;
endfunction

// Judged windows since the given edge with a slip or without lock, as the model saw them
function automatic void report_noisy_windows(longint after, output int slipped,
                                             output int unlocked);
  int shown = 0;
  slipped  = 0;
  unlocked = 0;
  foreach (model.judged[i]) begin
    lock_report_t report = model.judged[i];
    if (report.judged_edge <= after) continue;
    if (report.slips > 0) slipped++;
    if (!report.lock) unlocked++;
    if ((report.slips > 0 || !report.lock) && shown < NOISE_REPORT_WINDOWS) begin
      shown++;
      $display("  window judged on edge %0d: %0d slips, closed %0d/16, mean %0d, lock %0d",
               report.judged_edge, report.slips, report.closed, report.mean, report.lock);
    end
  end
endfunction

// Noiseless acquisition in the acquisition gear, the tracking gear, then the noise in TRACK with
// the sink, the lock bit, the LOL event and the model's slip count watched on every cycle
task automatic test_track_noise(variant_e variant, real ppm);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  real                 noise = track_noise_rms();
  longint              lock_time;
  longint              first;
  longint              late;
  longint              early;
  longint              masked;
  longint              falls;
  longint              delay;
  longint              sink_slips;
  longint              captured;
  longint              snapshots = 0;
  longint              unlocked_snapshots = 0;
  int                  slipped_windows;
  int                  unlocked_windows;
  real                 error_rate;
  logic         [31:0] cdr;
  logic         [31:0] freq;
  logic         [31:0] agc;
  logic         [31:0] status;
  if (!needs(variant)) return;
  sj_ui = 0.1;
  watchdog_limit = 3 * T_ACQ + NOISE_SETTLE_CYCLES + NOISE_TRACK_CYCLES + 40000;
  acquire_at(taps, 0, ppm, lock_time);
  check_locked_data(taps, $sformatf("%0.0f ppm with SJ, acquisition gear", ppm));
  sink.report_errors = 1'b0;

  // Tracking gear, noiseless, then the noise
  write_tracking_gear(free_bank());
  commit_ok(groups(0, 0, 0, 1, 0), free_bank());
  wait_cycles(NOISE_SETTLE_CYCLES);
  checked_snapshot(cdr, freq, agc, captured);
  expect_that(cdr[8] && cdr[9], $sformatf(
              "lock %0d in the tracking gear %0d before the noise", cdr[8], cdr[9]));
  check_sink("tracking gear before the noise");
  irq_clear(32'h7f);
  sink.clear_counts();
  delay = sink.delay;
  sink_slips = sink.slips;
  late = model.slips_late;
  early = model.slips_early;
  masked = model.slips_masked;
  falls = model.lock_falls;
  first = model.index;
  channel.noise_rms = noise;
  $display("noise %0.2f codes rms on at edge %0d, %0.0f ppm, SJ %0.2f UI", noise, first, ppm,
           sj_ui);

  while (model.index - first < NOISE_TRACK_CYCLES) begin
    wait_cycles(NOISE_SNAPSHOT_GAP);
    checked_snapshot(cdr, freq, agc, captured);
    snapshots++;
    if (!cdr[8] || !cdr[9]) begin
      unlocked_snapshots++;
      if (unlocked_snapshots <= 4)
        $display(
            "[%0d] snapshot: lock %0d, tracking gear %0d, f %0.4f codes per cycle",
            cycle,
            cdr[8],
            cdr[9],
            real'(signed'(freq)) / 65536.0
        );
    end
  end
  irq_status(status);

  error_rate = real'(sink.symbol_errors) / real'((sink.symbols > 0) ? sink.symbols : 1);
  $display(
      "%0.0f ppm, noise %0.2f: %0d cycles, %0d symbol errors in %0d (%0.2e), %0d symbol slips, delay %0d to %0d",
      ppm, noise, model.index - first, sink.symbol_errors, sink.symbols, error_rate,
      sink.slips - sink_slips, delay, sink.delay);
  $display(
      "%0.0f ppm, noise %0.2f: model %0d late, %0d early and %0d masked slips, %0d lock falls; %0d of %0d snapshots without lock in the tracking gear; LOL event %0d",
      ppm, noise, model.slips_late - late, model.slips_early - early, model.slips_masked - masked,
      model.lock_falls - falls, unlocked_snapshots, snapshots, status[EV_LOL]);
  report_noisy_windows(first, slipped_windows, unlocked_windows);
  $display("%0d judged windows with a slip, %0d without lock, last slip on block %0d, %0d edges after the noise",
           slipped_windows, unlocked_windows, model.last_slip_index,
           model.last_slip_index - first);

  expect_that(model.slips_late == late && model.slips_early == early, $sformatf(
              "no slip counted under noise, model counted %0d late and %0d early",
              model.slips_late - late,
              model.slips_early - early
              ));
  expect_that(model.lock_falls == falls && unlocked_snapshots == 0 && !status[EV_LOL], $sformatf(
              "lock held: %0d falls in the model, %0d snapshots without lock, LOL event %0d",
              model.lock_falls - falls,
              unlocked_snapshots,
              status[EV_LOL]
              ));
  expect_that(sink.aligned && sink.slips == sink_slips && sink.delay == delay, $sformatf(
              "output at one delay: %0d symbol slips, delay %0d to %0d",
              sink.slips - sink_slips,
              delay,
              sink.delay
              ));
  expect_that(sink.symbols >= longint'(NOISE_TRACK_CYCLES - 100) * LANES, $sformatf(
              "sink counted %0d symbols", sink.symbols));
  expect_that(error_rate <= NOISE_SER_LIMIT, $sformatf(
              "symbol error rate %0.2e, limit %0.1e", error_rate, NOISE_SER_LIMIT));
  report_lock_times();
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// DISPATCH

task automatic run_track_noise_test(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "cdr_noise_track_sr_p200": test_track_noise(VARIANT_SR, 200.0);
    "cdr_noise_track_sr_m200": test_track_noise(VARIANT_SR, -200.0);
    "cdr_noise_track_lr_p200": test_track_noise(VARIANT_LR, 200.0);
    "cdr_noise_track_lr_m200": test_track_noise(VARIANT_LR, -200.0);
    default: found = 1'b0;
  endcase
endtask
