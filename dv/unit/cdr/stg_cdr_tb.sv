// Clock recovery and AGC bench: channel model into the real trim, FFE, slicer and clock recovery.
module stg_cdr_tb;
  timeunit 1ns; timeprecision 1ps;

  import stg_pkg::*;
  import stg_tb_pkg::*;

  parameter int LANES = 32;
  parameter variant_e VARIANT = VARIANT_SR;

  localparam realtime DSP_HALF = 1.506ns;
  localparam int PI_LATENCY = 4;
  localparam int MANUAL_APPROACH_MAX = 2 ** (PI_W - 1) + PI_LATENCY + 8;  // half the codes, then the pipe
  localparam int EYE_LANES = 16;
  localparam int OBS_FIRST = LANES / 2 - 8;  // first of the observation lanes

  typedef logic [LANES*ADC_W-1:0] adc_block_t;

  // CLOCK AND DEVICE UNDER TEST
  logic clk_dsp = 1'b0;
  logic rst_dsp_n = 1'b0;
  always #(DSP_HALF) clk_dsp = !clk_dsp;

  set_t set0;
  set_t set1;
  logic bench_tag = 1'b0;
  logic cdr_hold = 1'b0;
  logic agc_run = 1'b1;
  logic agc_fast = 1'b0;
  logic agc_track = 1'b0;
  logic cdr_scale = 1'b0;
  logic cdr_service = 1'b0;
  logic [VGA_W-1:0] cdr_vga_code = 6'd32;  // vga_code seen by the clock recovery

  stg_set_if sets ();
  assign sets.set0 = set0;
  assign sets.set1 = set1;
  assign sets.work_tag = bench_tag;

  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(ADC_W)
  ) in_blk ();
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(SAMPLE_W)
  ) trim_blk ();
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(Y_W)
  ) ffe_blk ();
  stg_dec_if #(.LANES(LANES)) dec ();

  adc_block_t adc_data = '0;
  logic [4:0] adc_slice = '0;
  logic adc_valid = 1'b0;
  logic [4:0] in_slice;
  logic [PI_W-1:0] pi_code;
  logic [VGA_W-1:0] vga_code;
  logic signal_detect;
  logic [SLICES-1:0][OFS_W-1:0] offset;
  logic lock;
  logic signed [FREQ_W-1:0] freq;
  logic slip_late;
  logic slip_early;
  logic eye_valid;
  logic [EYE_COUNT_W-1:0] eye_closed;
  logic level_hold;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      in_blk.valid <= 1'b0;
      in_blk.tag   <= 1'b0;
      in_blk.data  <= '0;
      in_slice     <= '0;
    end else begin
      in_blk.valid <= adc_valid;
      in_blk.tag   <= bench_tag;
      in_blk.data  <= adc_valid ? adc_data : '0;
      in_slice     <= adc_slice;
    end
  end

  stg_trim #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_trim (
      .clk_dsp      (clk_dsp),
      .rst_dsp_n    (rst_dsp_n),
      .in_blk       (in_blk.dst),
      .in_slice     (in_slice),
      .sets         (sets.stage),
      .agc_run      (agc_run),
      .agc_fast     (agc_fast),
      .agc_track    (agc_track),
      .eye_valid    (eye_valid),
      .eye_closed   (eye_closed),
      .out_blk      (trim_blk.src),
      .vga_code     (vga_code),
      .signal_detect(signal_detect),
      .offset       (offset)
  );

  stg_ffe #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_ffe (
      .clk_dsp  (clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .in_blk   (trim_blk.dst),
      .sets     (sets.stage),
      .out_blk  (ffe_blk.src)
  );

  stg_slicer #(
      .LANES(LANES)
  ) u_slicer (
      .clk_dsp  (clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .in_blk   (ffe_blk.dst),
      .sets     (sets.stage),
      .out_dec  (dec.src)
  );

  stg_cdr #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_cdr (
      .clk_dsp    (clk_dsp),
      .rst_dsp_n  (rst_dsp_n),
      .in_dec     (dec.dst),
      .sets       (sets.stage),
      .cdr_hold   (cdr_hold),
      .cdr_scale  (cdr_scale),
      .cdr_service(cdr_service),
      .vga_code   (cdr_vga_code),
      .pi_code    (pi_code),
      .lock       (lock),
      .freq       (freq),
      .slip_late  (slip_late),
      .slip_early (slip_early),
      .eye_valid  (eye_valid),
      .eye_closed (eye_closed),
      .level_hold (level_hold)
  );

  // ENVIRONMENT
  string test_name;
  longint unsigned seed;
  stg_tx_model tx;
  stg_channel_model channel;
  stg_pi_model pi;
  stg_adc_model #(LANES) adc;
  stg_taps_file taps;

  stg_pcs_sink #(LANES) sink;

  longint cycle = 0;
  int code_override = -1;  // phase code given to the PI instead of pi_code
  int phase_push = 0;  // codes added to the channel phase per cycle
  int push_cycles = 0;
  longint slips_late_seen = 0;
  longint slips_early_seen = 0;
  longint ramp_cycles = 0;
  bit trace = 1'b0;
  bit step_check_on = 1'b0;
  longint step_checked = 0;
  logic [PI_W-1:0] code_last;
  real freq_last;
  bit source_on = 1'b0;
  bit channel_off = 1'b0;  // blocks of zero signal
  real sj_ui = 0.0;  // sinusoidal jitter of the closed-loop runs
  real sj_per_symbol = 1.0e-5;

  int failures = 0;
  string first_failure = "";

  function automatic void fail(string reason);
    failures++;
    if (failures == 1) first_failure = reason;
    if (failures <= 10) $display("[%0d] check failed: %s", cycle, reason);
  endfunction

  function automatic void expect_that(bit condition, string reason);
    if (!condition) fail(reason);
  endfunction

  // Inputs are driven on the falling edge
  always @(negedge clk_dsp) begin
    adc_block_t data;
    logic [4:0] slice;
    logic valid;
    if (source_on) begin
      adc.next_block(code_override >= 0 ? PI_W'(code_override) : pi_code, vga_code, 4'd8, 1'b0,
                     data, slice, valid);
      if (channel_off) data = '0;
      adc_data  = data;
      adc_slice = slice;
      adc_valid = valid;
    end else begin
      adc_valid = 1'b0;
    end
  end

  // Slicer decisions as Gray symbols for the PCS sink
  always @(negedge clk_dsp) begin
    logic [2*LANES-1:0] symbols;
    for (int lane = 0; lane < LANES; lane++)
    symbols[2*lane+:2] = index_to_gray(int'(dec.sym[lane]));
    if (sink != null && source_on) sink.put(symbols, dec.valid);
    if (pi != null && push_cycles > 0) begin
      pi.phase += longint'(phase_push);
      push_cycles--;
    end
  end

  // Coarse phase-code step check beside the checker's exact one: with pmax <= 16 the code
  // moves at most one code beyond f, plus one for the floor
  always @(posedge clk_dsp) begin
    if (step_check_on) begin
      logic signed [PI_W-1:0] step = pi_code - code_last;
      real beyond = real'(step) - freq_last;
      step_checked++;
      if (beyond > 2.0 || beyond < -2.0)
        fail($sformatf("code step %0d with f %0.3f codes per cycle", step, freq_last));
    end
    code_last <= pi_code;
    freq_last <= real'(freq) / 65536.0;
  end

  always @(posedge clk_dsp) begin
    if (trace && u_cdr.u_lock.judge)
      $display(
          "[%0d] window: good %0d bad %0d mean %0d closed %0d drift %0d slips %0d lock %0d eye %0d",
          cycle,
          u_cdr.u_lock.good,
          u_cdr.u_lock.bad,
          u_cdr.u_lock.mean,
          u_cdr.u_lock.closed_mean,
          u_cdr.u_lock.drift,
          u_cdr.u_lock.total_slips,
          lock,
          (pi != null) ? eye_distance() : 0
      );
  end

  always @(posedge clk_dsp) begin
    cycle++;
    if (rst_dsp_n) begin
      slips_late_seen += slip_late;
      slips_early_seen += slip_early;
      ramp_cycles += u_cdr.u_freq.ramp_on;
    end
  end

  task automatic wait_cycles(longint count);
    /*verilator no_inline_task*/
    repeat (count) @(posedge clk_dsp);
  endtask

  // CONFIGURATION
  function automatic string cases_dir();
    string path;
    if (!$value$plusargs("cases_dir=%s", path)) path = "dv/tests/cases";
    return path;
  endfunction

  function automatic set_t taps_set(bit cursor_only);
    set_t set = set_default(VARIANT);
    int   override;
    for (int j = 0; j < NT_MAX; j++) begin
      set.coef.ffe[j] = (j < taps.coefficients.size()) ? coef_t'(taps.coefficients[j]) : '0;
      if (cursor_only && j != taps.main) set.coef.ffe[j] = '0;
    end
    set.coef.feedback = fb_t'(taps.feedback);
    for (int i = 0; i < 4; i++) set.coef.level[i] = level_t'(taps.levels[i]);
    set.shape.ntaps = 5'(taps.taps);
    set.shape.main  = 5'(taps.main);
    set.mlse.enable = 1'b0;
    if ($value$plusargs("faid_step=%d", override)) set.gear.faid_step = 8'(override);
    if ($value$plusargs("kp=%d", override)) set.gear.kp = 5'(override);
    if ($value$plusargs("ki=%d", override)) set.gear.ki = 5'(override);
    if ($value$plusargs("lock_pd_thr=%d", override)) set.ctrl.lock_pd_thr = 16'(override);
    if ($value$plusargs("lock_window=%d", override)) set.ctrl.lock_window = 4'(override);
    if ($value$plusargs("lock_good=%d", override)) set.ctrl.lock_good = 2'(override);
    if ($value$plusargs("lock_f_thr=%d", override)) set.ctrl.lock_f_thr = 16'(override);
    if ($value$plusargs("eye_thr=%d", override)) set.ctrl.eye_thr = 8'(override);
    if ($value$plusargs("eye_open=%d", override)) set.ctrl.eye_open = EYE_SUM_W'(override);
    if ($value$plusargs("eye_closed=%d", override)) set.ctrl.eye_closed = EYE_SUM_W'(override);
    if ($value$plusargs("lock_eye_thr=%d", override)) set.ctrl.lock_eye_thr = 8'(override);
    if ($value$plusargs("esc_step=%d", override)) set.ctrl.esc_step = 8'(override);
    if ($value$plusargs("pmax=%d", override)) set.gear.pmax = 8'(override);
    if ($value$plusargs("feedback_delta=%d", override))
      set.coef.feedback = fb_t'(taps.feedback + override);
    return set;
  endfunction

  task automatic start_channel(real ppm, longint unsigned channel_seed);
    /*verilator no_inline_task*/
    string variant = (VARIANT == VARIANT_LR) ? "lr" : "sr";
    string pulse_path;
    real   gain_db;
    tx = new(PATTERN_PRBS31, channel_seed, 1'b0);
    tx.set_fir(taps.tx_fir, taps.tx_main);
    if (!$value$plusargs("pulse=%s", pulse_path))
      pulse_path = {cases_dir(), "/pulse_", variant, ".txt"};
    channel = new(tx, pulse_path, channel_seed + 1);
    channel.ppm = ppm;
    channel.sj_amplitude = sj_ui;
    channel.sj_frequency = sj_per_symbol;
    void'($value$plusargs("noise_rms=%f", channel.noise_rms));
    if ($value$plusargs("channel_gain_db=%f", gain_db))
      channel.amplitude = 10.0 ** (gain_db / 20.0);
    pi = new(PI_LATENCY);
    adc = new(channel, pi, channel_seed + 2);
    sink = new(tx);
    sink.armed = 1'b0;
    sink.report_errors = 1'b0;
    sink.max_search_blocks = 4000;
  endtask

  task automatic reset_dut();
    /*verilator no_inline_task*/
    source_on = 1'b0;
    rst_dsp_n = 1'b0;
    wait_cycles(4);
    @(negedge clk_dsp);
    rst_dsp_n = 1'b1;
  endtask

  // SWEEP OF THE DETECTOR AND EYE INDICATOR AGAINST PHASE
  localparam int THRESHOLDS = 6;
  localparam int THRESHOLD[THRESHOLDS] = '{6, 8, 10, 12, 16, 20};

  task automatic sweep(bit cursor_only, int blocks);
    /*verilator no_inline_task*/
    string label = cursor_only ? "cursor" : "preset";
    set0 = taps_set(cursor_only);
    set0.ctrl.cdr_manual = 1'b1;
    set1 = set0;
    reset_dut();
    start_channel(0.0, seed);
    code_override = 0;
    source_on = 1'b1;
    for (int code = 0; code < 128; code++) begin
      longint pd_total = 0;
      longint closed[THRESHOLDS];
      longint all_closed[THRESHOLDS];
      int closed_max[THRESHOLDS];
      foreach (closed[t]) begin
        closed[t] = 0;
        all_closed[t] = 0;
        closed_max[t] = 0;
      end
      code_override = code;
      wait_cycles(40);
      for (int b = 0; b < blocks; b++) begin
        @(negedge clk_dsp);
        pd_total += longint'(u_cdr.pd_sum);
        for (int t = 0; t < THRESHOLDS; t++) begin
          int count = 0;
          int count_all = 0;
          for (int k = 0; k < LANES; k++) begin
            int magnitude = int'(dec.err[k]);
            if (magnitude < 0) magnitude = -magnitude;
            if (magnitude > THRESHOLD[t]) begin
              count_all++;
              if (k >= OBS_FIRST && k < OBS_FIRST + EYE_LANES) count++;
            end
          end
          closed[t] += count;
          all_closed[t] += count_all;
          if (count > closed_max[t]) closed_max[t] = count;
        end
      end
      $write("SWEEP %s %s code %3d pd %8.1f", (VARIANT == VARIANT_LR) ? "lr" : "sr", label, code,
             real'(pd_total) / blocks);
      for (int t = 0; t < THRESHOLDS; t++)
      $write(
          " | T%0d %5.2f %2d %5.2f",
          THRESHOLD[t],
          real'(closed[t]) / blocks,
          closed_max[t],
          real'(all_closed[t]) * EYE_LANES / blocks / LANES
      );
      $write("\n");
    end
    source_on = 1'b0;
    code_override = -1;
  endtask


  // CLOSED LOOP
  localparam int T_ACQ = 8192;
  localparam int EYE_TOLERANCE = 8;  // codes from the eye centre of the sweep

  function automatic int eye_centre();
    int code;
    if ($value$plusargs("eye_centre=%d", code)) return code;
    return (VARIANT == VARIANT_LR) ? 56 : 62;
  endfunction

  // Sampling phase against the channel, in codes modulo 128, from the PI, the drift and the
  // jitter of the last sample
  function automatic int channel_phase();
    real drift = real'(channel.sample_count) * channel.ppm * 1.0e-6 * PI_STEPS;
    real cycles = real'(channel.sample_count - 1) * channel.sj_frequency;
    real jitter = channel.sj_amplitude * $sin(2.0 * 3.141592653589793 * (cycles - $floor(cycles)));
    longint whole = longint'($floor(real'(pi.phase) + drift + jitter * PI_STEPS + 0.5));
    return int'(((whole % PI_STEPS) + PI_STEPS) % PI_STEPS);
  endfunction

  // Sampling phase against the eye centre from the jitter the channel applied, which stays right
  // when the jitter frequency changes during a run
  function automatic int tracking_error();
    real drift = real'(channel.sample_count) * channel.ppm * 1.0e-6 * PI_STEPS;
    longint whole = longint'($floor(real'(pi.phase) + drift + channel.sj_last * PI_STEPS + 0.5));
    int distance = int'(((whole % PI_STEPS) + PI_STEPS) % PI_STEPS) - eye_centre();
    distance = ((distance % PI_STEPS) + PI_STEPS) % PI_STEPS;
    return (distance >= PI_STEPS / 2) ? distance - PI_STEPS : distance;
  endfunction

  function automatic int eye_distance();
    int distance = channel_phase() - eye_centre();
    distance = ((distance % PI_STEPS) + PI_STEPS) % PI_STEPS;
    return (distance >= PI_STEPS / 2) ? distance - PI_STEPS : distance;
  endfunction

  // Loop mode from a start code reached in manual mode; the flip to set 1 starts the clock.
  // With data_at_flip the walk runs without data and the channel starts with loop mode, as
  // in the top-level tests, so the first lock window starts with the first block.
  bit data_at_flip = 1'b0;

  task automatic start_loop(int start_code, real ppm, set_t loop_set);
    /*verilator no_inline_task*/
    int approach;
    reset_dut();
    set0 = loop_set;
    set0.ctrl.cdr_manual = 1'b1;
    set0.ctrl.manual_code = PI_W'(start_code);
    set1 = loop_set;
    bench_tag = 1'b0;
    start_channel(ppm, seed);
    slips_late_seen = 0;
    slips_early_seen = 0;
    ramp_cycles = 0;
    source_on = !data_at_flip;
    // Manual mode approaches a new code one code per cycle (DR-8)
    approach = 0;
    while (int'(pi_code) != start_code) begin
      if (approach == MANUAL_APPROACH_MAX) begin
        fail($sformatf(
             "manual mode: pi_code %0d, not %0d, after %0d cycles", pi_code, start_code, approach));
        break;
      end
      wait_cycles(1);
      approach++;
    end
    wait_cycles(PI_LATENCY + 30);
    @(negedge clk_dsp);
    bench_tag = 1'b1;
    source_on = 1'b1;
  endtask

  task automatic wait_lock(int limit, output longint lock_time);
    /*verilator no_inline_task*/
    longint start = cycle;
    lock_time = -1;
    while (cycle - start < limit) begin
      wait_cycles(1);
      if (lock) begin
        lock_time = cycle - start;
        break;
      end
    end
  endtask

  // Lock in time, at the eye, and error-free symbols afterwards
  task automatic check_acquire(string label, int start_code, real ppm);
    /*verilator no_inline_task*/
    longint lock_time;
    int distance;
    start_loop(start_code, ppm, taps_set(1'b0));
    wait_lock(3 * T_ACQ, lock_time);
    distance = eye_distance();
    $display(
        "%s: start code %0d, %0.0f ppm: lock after %0d cycles, %0d codes from the eye, f %0.4f codes per cycle (channel %0.4f), %0d ramp cycles, slips %0d late %0d early",
        label, start_code, ppm, lock_time, distance, real'(freq) / 65536.0,
        -ppm * 1.0e-6 * LANES * PI_STEPS, ramp_cycles, slips_late_seen, slips_early_seen);
    expect_that(lock_time >= 0 && lock_time <= T_ACQ, $sformatf(
                "%s: lock within %0d cycles from code %0d at %0.0f ppm (took %0d)",
                label,
                T_ACQ,
                start_code,
                ppm,
                lock_time
                ));
    if (lock_time < 0) return;
    wait_cycles(200);
    distance = eye_distance();
    expect_that(
        distance >= -EYE_TOLERANCE && distance <= EYE_TOLERANCE, $sformatf(
        "%s: sampling %0d codes from the eye centre %0d after lock", label, distance, eye_centre()
        ));
    sink.armed = 1'b1;
    wait_cycles(3000);
    $display("%s: %0d symbol errors in %0d symbols, %0d sink slips, slips %0d late %0d early",
             label, sink.symbol_errors, sink.symbols, sink.slips, slips_late_seen,
             slips_early_seen);
    expect_that(sink.aligned && sink.symbol_errors == 0 && sink.slips == 0, $sformatf(
                "%s: decisions after lock: aligned %0d, %0d errors in %0d symbols, %0d slips",
                label,
                sink.aligned,
                sink.symbol_errors,
                sink.symbols,
                sink.slips
                ));
    expect_that(lock, $sformatf("%s: lock held after 3,000 cycles", label));
  endtask

  task automatic test_acquire(real ppm);
    /*verilator no_inline_task*/
    for (int start = 0; start < 8; start++) begin
      check_acquire("acquire", 16 * start, ppm);
    end
  endtask

  // 0.1 UI of sinusoidal jitter on top of the frequency offset, from codes 0 and 64
  task automatic test_acquire_jitter(real ppm);
    /*verilator no_inline_task*/
    sj_ui = 0.1;
    data_at_flip = 1'b1;
    check_acquire("acquire with SJ", 0, ppm);
    check_acquire("acquire with SJ", 64, ppm);
  endtask

  // Stable false zeros of the sweep, below and above the eye
  task automatic test_escape();
    /*verilator no_inline_task*/
    int zeros[$];
    if (VARIANT == VARIANT_LR) zeros = '{10, 105};
    else zeros = '{9, 104};
    foreach (zeros[i]) begin
      check_acquire("escape", zeros[i], 0.0);
      expect_that(ramp_cycles > 0, $sformatf("escape: a ramp ran from code %0d", zeros[i]));
    end
  endtask


  function automatic set_t tracking_set();
    set_t set = taps_set(1'b0);
    set.gear = gear_trk_default();
    return set;
  endfunction

  // Rewrites the set that is not in use and flips to it, as a commit would
  task automatic flip_to(set_t next);
    /*verilator no_inline_task*/
    wait_cycles(64);
    @(negedge clk_dsp);
    if (bench_tag) set0 = next;
    else set1 = next;
    bench_tag = !bench_tag;
  endtask

  // A gear shift to tracking in the middle of an escape ramp (pmax 16 in both gears)
  task automatic test_gear_ramp();
    /*verilator no_inline_task*/
    set_t acquisition = taps_set(1'b0);
    longint waited = 0;
    int start_code = (VARIANT == VARIANT_LR) ? 10 : 9;
    acquisition.gear.pmax = 8'd16;
    start_loop(start_code, 0.0, acquisition);
    wait_cycles(8);
    step_check_on = 1'b1;
    while (!u_cdr.u_freq.ramp_on && waited < 3 * T_ACQ) begin
      wait_cycles(1);
      waited++;
    end
    expect_that(u_cdr.u_freq.ramp_on, "gear_ramp: an escape ramp starts at the false zero");

    // A second acquisition gear on the ramp's own tag, as only this bench can drive it: the
    // product changes a gear by a flip, which ends the ramp. Slips are masked during the ramp, so
    // the new frequency-aid step leaves the loop as it was, and the ramp goes on.
    wait_cycles(8);
    @(negedge clk_dsp);
    if (bench_tag) set1.gear.faid_step = acquisition.gear.faid_step / 2;
    else set0.gear.faid_step = acquisition.gear.faid_step / 2;
    wait_cycles(4);
    expect_that(u_cdr.u_freq.ramp_on, "gear_ramp: a gear change on the ramp's tag keeps the ramp");
    wait_cycles(28);
    expect_that(u_cdr.u_freq.ramp_on, "gear_ramp: the ramp is still on before the flip");
    @(negedge clk_dsp);
    set0 = tracking_set();
    bench_tag = 1'b0;
    waited = 0;
    while (u_cdr.u_freq.ramp_on && waited < 40) begin
      wait_cycles(1);
      waited++;
    end
    $display("gear_ramp: ramp ran %0d cycles, ended %0d cycles after the flip", ramp_cycles,
             waited);
    expect_that(!u_cdr.u_freq.ramp_on, "gear_ramp: the flip to the tracking gear ends the ramp");
    wait_cycles(2000);
    expect_that(ramp_cycles > 0 && !u_cdr.u_freq.ramp_on,
                "gear_ramp: no ramp in the tracking gear");
    step_check_on = 1'b0;
    $display("gear_ramp: %0d code steps checked by the bench", step_checked);
  endtask

  localparam int LOCK_BLOCKS = 1024;  // default lock window
  localparam int RELOCK_WINDOWS = 4;

  // Lock at the eye, tracking gear, then one UI of channel phase in 64 cycles each way
  task automatic test_slip();
    /*verilator no_inline_task*/
    longint lock_time;
    int pushes[2] = '{2, -2};
    start_loop(eye_centre(), 0.0, taps_set(1'b0));
    wait_lock(T_ACQ, lock_time);
    expect_that(lock_time >= 0, "slip: lock at the eye");
    flip_to(tracking_set());
    wait_cycles(3000);
    expect_that(lock, "slip: lock held in the tracking gear");
    sink.armed = 1'b1;
    wait_cycles(1000);
    expect_that(sink.aligned, "slip: decisions aligned before the slip");
    foreach (pushes[i]) begin
      longint late_before = slips_late_seen;
      longint early_before = slips_early_seen;
      longint sink_before = sink.slips;
      longint waited = 0;
      longint fell_at = -1;
      longint relocked_at = -1;
      bit lock_fell;
      phase_push  = pushes[i];
      push_cycles = 64;
      while (waited < 3000 ||
             (fell_at >= 0 && relocked_at < 0 && cycle - fell_at < RELOCK_WINDOWS * LOCK_BLOCKS)) begin
        wait_cycles(1);
        waited++;
        if (!lock && fell_at < 0) fell_at = cycle;
        if (lock && fell_at >= 0 && relocked_at < 0) relocked_at = cycle;
      end
      lock_fell = fell_at >= 0;
      $display(
          "slip: push %0d codes per cycle: %0d late and %0d early slips counted, lock fell %0d, sink slips %0d, lock again in the tracking gear after %0d cycles",
          pushes[i], slips_late_seen - late_before, slips_early_seen - early_before, lock_fell,
          sink.slips - sink_before, (relocked_at >= 0) ? relocked_at - fell_at : -1);
      expect_that(sink.slips - sink_before == 1, $sformatf(
                  "slip: the channel slipped one symbol (sink saw %0d)", sink.slips - sink_before));
      if (pushes[i] > 0) begin
        expect_that(slips_late_seen - late_before == 1 && slips_early_seen == early_before,
                    "slip: one late slip counted for a later sampling phase");
      end else begin
        expect_that(slips_early_seen - early_before == 1 && slips_late_seen == late_before,
                    "slip: one early slip counted for an earlier sampling phase");
      end
      expect_that(lock_fell, "slip: loss of lock follows the slip");
      expect_that(relocked_at >= 0, $sformatf(
                  "slip: lock again in the tracking gear within %0d lock windows of its fall",
                  RELOCK_WINDOWS
                  ));

      // Re-acquisition as the sequencer does it, then back to tracking
      flip_to(taps_set(1'b0));
      wait_lock(T_ACQ, lock_time);
      $display("slip: relock in the acquisition gear after %0d cycles", lock_time);
      expect_that(lock_time >= 0, "slip: lock regained on the next eye");
      flip_to(tracking_set());
      wait_cycles(2000);
      expect_that(lock, "slip: lock held in the tracking gear again");
    end
  endtask

  // Hold the loop while locked at 200 ppm: f holds and theta keeps moving by f
  task automatic test_hold();
    /*verilator no_inline_task*/
    longint lock_time;
    logic signed [FREQ_W-1:0] held;
    longint moved = 0;
    real expected;
    start_loop(eye_centre(), 200.0, taps_set(1'b0));
    wait_lock(T_ACQ, lock_time);
    expect_that(lock_time >= 0, "hold: lock at 200 ppm");
    wait_cycles(500);
    @(negedge clk_dsp);
    cdr_hold = 1'b1;
    wait_cycles(3);
    held = freq;
    for (int i = 0; i < 2000; i++) begin
      logic [PI_W-1:0] code_before = pi_code;
      wait_cycles(1);
      moved += longint'(signed'(PI_W'(pi_code - code_before)));
      if (freq != held) begin
        fail($sformatf("hold: f moved from %0d to %0d", held, freq));
        break;
      end
    end
    expected = real'(held) / 65536.0 * 2000.0;
    $display("hold: f %0.4f codes per cycle held, code moved %0d over 2,000 cycles (f gives %0.1f)",
             real'(held) / 65536.0, moved, expected);
    expect_that(real'(moved) > expected - 2.0 && real'(moved) < expected + 2.0,
                "hold: theta kept moving by f alone");
    @(negedge clk_dsp);
    cdr_hold = 1'b0;
    wait_cycles(3000);
    expect_that(lock, "hold: lock after the hold");
  endtask

  // IN SERVICE
  longint service_aid_cycles = 0;  // aid applied to F after a cycle with cdr_service
  longint held_windows = 0;  // windows that asked for a ramp and were held
  longint adapt_hold_cycles = 0;
  logic service_q = 1'b0;

  always @(posedge clk_dsp) begin
    if (rst_dsp_n) begin
      if (service_q && u_cdr.u_loop.aid_3 != '0) service_aid_cycles++;
      if (u_cdr.u_lock.escape_window && !u_cdr.escape && !u_cdr.u_freq.ramp_on) held_windows++;
      adapt_hold_cycles += cdr_service && level_hold;
    end
    service_q <= cdr_service;
  end

  // Acquisition gear with cdr_service 1: a slip is counted and ends lock but never steps F,
  // and the fall of lock loads the level hold. Then from a false zero a level hold kept
  // loaded by VGA steps holds every escape window, and the ramp starts once it runs out.
  task automatic test_service();
    /*verilator no_inline_task*/
    localparam int HOLD_CYCLES = 1 << (6 + CDR_LEVEL_HOLD_SHIFT);
    longint lock_time;
    longint late_before;
    longint waited = 0;
    longint fell_at = -1;
    int false_zero = (VARIANT == VARIANT_LR) ? 10 : 9;

    cdr_scale = 1'b1;
    start_loop(eye_centre(), 0.0, taps_set(1'b0));
    wait_lock(T_ACQ, lock_time);
    expect_that(lock_time >= 0, "service: lock at the eye with cdr_scale 1");
    if (lock_time < 0) return;
    @(negedge clk_dsp);
    cdr_service = 1'b1;
    wait_cycles(2000);
    expect_that(lock && !level_hold, "service: lock held in service, no level hold");

    // Slip in the acquisition gear
    late_before = slips_late_seen;
    adapt_hold_cycles = 0;
    phase_push = 2;
    push_cycles = 64;
    while (waited < 3000 || (fell_at >= 0 && cycle - fell_at < HOLD_CYCLES + 8)) begin
      wait_cycles(1);
      waited++;
      if (!lock && fell_at < 0) fell_at = cycle;
    end
    $display(
        "service: %0d late slips counted, lock fell %0d, aid applied on %0d cycles, adapt_hold on %0d cycles",
        slips_late_seen - late_before, fell_at >= 0, service_aid_cycles, adapt_hold_cycles);
    expect_that(slips_late_seen - late_before >= 1, "service: the push is counted as a late slip");
    expect_that(fell_at >= 0, "service: loss of lock follows the slip");
    expect_that(service_aid_cycles == 0, "service: no slip steps F while cdr_service is 1");
    expect_that(adapt_hold_cycles >= HOLD_CYCLES, $sformatf(
                "service: adapt_hold for the %0d cycles of the hold after the fall of lock",
                HOLD_CYCLES));

    // Escape held at a false zero while vga_code keeps moving
    @(negedge clk_dsp);
    cdr_service = 1'b0;
    start_loop(false_zero, 0.0, taps_set(1'b0));
    @(negedge clk_dsp);
    cdr_service = 1'b1;
    held_windows = 0;
    for (int i = 0; i < 12; i++) begin
      @(negedge clk_dsp);
      cdr_vga_code = (i % 2 == 0) ? 6'd33 : 6'd32;
      wait_cycles(HOLD_CYCLES / 2);
    end
    $display("service: %0d escape windows held, %0d ramp cycles while vga_code moved",
             held_windows, ramp_cycles);
    expect_that(held_windows > 0, "service: a window at the false zero asks for a ramp");
    expect_that(ramp_cycles == 0, "service: no ramp while the level hold runs");
    wait_lock(3 * T_ACQ, lock_time);
    $display("service: lock %0d cycles after the last VGA step, %0d ramp cycles", lock_time,
             ramp_cycles);
    expect_that(ramp_cycles > 0, "service: the ramp starts once the hold has run out");
    expect_that(lock_time >= 0, "service: lock from the false zero after the hold");
    @(negedge clk_dsp);
    cdr_service = 1'b0;
    cdr_scale = 1'b0;
  endtask

  // TRACKING UNDER JITTER AND GEAR SHIFTS
  bit window_watch = 1'b0;
  int windows_seen = 0;
  int windows_slipped = 0;
  int lock_falls = 0;
  longint mean_max = 0;
  longint drift_max = 0;
  longint closed_max = 0;

  // Phase error against the eye centre and slicer error, for the study figures
  longint watch_cycles = 0;
  real phase_sum = 0.0;
  real phase_square_sum = 0.0;
  int phase_peak = 0;
  longint error_lanes = 0;
  longint error_sum = 0;
  real watch_phase_rms = 0.0;  // of the last watched windows, codes

  task automatic watch_start();
    /*verilator no_inline_task*/
    watch_cycles = 0;
    phase_sum = 0.0;
    phase_square_sum = 0.0;
    phase_peak = 0;
    error_lanes = 0;
    error_sum = 0;
    windows_seen = 0;
    windows_slipped = 0;
    lock_falls = 0;
    mean_max = 0;
    drift_max = 0;
    closed_max = 0;
    window_watch = 1'b1;
  endtask

  always @(posedge clk_dsp) begin
    if (window_watch && u_cdr.u_lock.judge) begin
      windows_seen++;
      if (u_cdr.u_lock.total_slips != 0) windows_slipped++;
      if (longint'(u_cdr.u_lock.mean) > mean_max) mean_max = longint'(u_cdr.u_lock.mean);
      if (longint'(u_cdr.u_lock.drift) > drift_max) drift_max = longint'(u_cdr.u_lock.drift);
      if (longint'(u_cdr.u_lock.closed_mean) > closed_max)
        closed_max = longint'(u_cdr.u_lock.closed_mean);
    end
    if (window_watch && !lock) lock_falls++;
    if (window_watch && pi != null) begin
      int distance;
      distance = tracking_error();
      watch_cycles++;
      phase_sum += real'(distance);
      phase_square_sum += real'(distance * distance);
      if (distance > phase_peak) phase_peak = distance;
      if (-distance > phase_peak) phase_peak = -distance;
    end
    if (window_watch && dec.valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int error;
        error = int'(dec.err[lane]);
        error_sum += (error < 0) ? -error : error;
      end
      error_lanes += LANES;
    end
  end

  // Judged windows while tracking: lock held, every window within the loss-of-lock limits
  task automatic watch_windows(string label, int windows, ctrl_grp_t ctrl);
    /*verilator no_inline_task*/
    longint sink_before = sink.slips;
    longint late_before = slips_late_seen;
    longint early_before = slips_early_seen;
    longint waited = 0;
    watch_start();
    // One window is LOCK_BLOCKS blocks of data; allow twice that and one window more
    while (windows_seen < windows && waited < longint'(2 * windows + 1) * LOCK_BLOCKS) begin
      wait_cycles(1);
      waited++;
    end
    window_watch = 1'b0;
    expect_that(
        windows_seen == windows, $sformatf(
        "%s: %0d of %0d lock windows judged in %0d cycles", label, windows_seen, windows, waited));
    $display(
        "%s: %0d windows, mean up to %0d, drift up to %0d, closed up to %0d, %0d windows with slips, lock low on %0d cycles, slips %0d late %0d early, sink slips %0d",
        label, windows_seen, mean_max, drift_max, closed_max, windows_slipped, lock_falls,
        slips_late_seen - late_before, slips_early_seen - early_before, sink.slips - sink_before);
    watch_phase_rms = 0.0;
    if (watch_cycles > 0 && error_lanes > 0) begin
      real phase_mean = phase_sum / real'(watch_cycles);
      real phase_spread = phase_square_sum / real'(watch_cycles) - phase_mean * phase_mean;
      watch_phase_rms = (phase_spread > 0.0) ? $sqrt(phase_spread) : 0.0;
      $display(
          "%s: phase from the eye centre mean %0.2f, rms about the mean %0.2f, peak %0d codes, slicer mean |e| %0.3f",
          label, phase_mean, (phase_spread > 0.0) ? $sqrt(phase_spread) : 0.0, phase_peak,
          real'(error_sum) / real'(error_lanes));
    end
    expect_that(lock_falls == 0, $sformatf("%s: lock held on every cycle", label));
    expect_that(mean_max <= longint'(ctrl.lol_pd_thr), $sformatf(
                "%s: window mean %0d within lol_pd_thr %0d", label, mean_max, ctrl.lol_pd_thr));
    expect_that(drift_max <= longint'(ctrl.lol_f_thr), $sformatf(
                "%s: window drift %0d within lol_f_thr %0d", label, drift_max, ctrl.lol_f_thr));
    expect_that(
        windows_slipped == 0 && slips_late_seen == late_before && slips_early_seen == early_before,
        $sformatf("%s: no slip classified", label));
    expect_that(sink.slips == sink_before && sink.aligned, $sformatf(
                "%s: no symbol slip at the sink (%0d)", label, sink.slips - sink_before));
  endtask

  localparam int JITTER_WINDOWS = 16;
  localparam int JITTER_POINTS = 3;
  localparam real JITTER_FREQUENCY[JITTER_POINTS] = '{1.0e-5, 3.2e-6, 2.0e-5};  // per symbol

  // The tracking gear and lock thresholds, with overrides for trial runs
  function automatic set_t tracking_trial();
    set_t set = tracking_set();
    int   override;
    if ($value$plusargs("kp_trk=%d", override)) set.gear.kp = 5'(override);
    if ($value$plusargs("ki_trk=%d", override)) set.gear.ki = 5'(override);
    if ($value$plusargs("pmax_trk=%d", override)) set.gear.pmax = 8'(override);
    if ($value$plusargs("lol_pd_thr=%d", override)) set.ctrl.lol_pd_thr = 16'(override);
    return set;
  endfunction

  // Lock in the acquisition gear, shift to tracking, then 0.1 UI of jitter at each frequency
  task automatic test_track_jitter(real ppm);
    /*verilator no_inline_task*/
    set_t   tracking = tracking_trial();
    longint lock_time;
    real    amplitude = 0.1;
    real    frequencies[$];
    real    frequency;
    void'($value$plusargs("sj_ui=%f", amplitude));
    if ($value$plusargs("sj_per_symbol=%f", frequency)) frequencies.push_back(frequency);
    else foreach (JITTER_FREQUENCY[i]) frequencies.push_back(JITTER_FREQUENCY[i]);
    data_at_flip = 1'b1;
    start_loop(eye_centre(), ppm, taps_set(1'b0));
    wait_lock(T_ACQ, lock_time);
    expect_that(lock_time >= 0, $sformatf("track_jitter: lock at %0.0f ppm", ppm));
    if (lock_time < 0) return;
    flip_to(tracking);
    wait_cycles(3 * LOCK_BLOCKS);
    sink.armed = 1'b1;
    watch_windows("track_jitter: tracking gear, no jitter", 2, tracking.ctrl);
    expect_that(sink.symbol_errors == 0, "track_jitter: error-free before the jitter");

    // The phase of the jitter runs on across each change of frequency
    channel.sj_amplitude = amplitude;
    foreach (frequencies[i]) begin
      longint errors;
      string label = $sformatf(
          "track_jitter: %0.0f ppm, %0.2f UI at %0.0f kHz",
          ppm,
          amplitude,
          frequencies[i] * 53.125e6
      );
      channel.sj_frequency = frequencies[i];
      wait_cycles(LOCK_BLOCKS);
      wait_lock(RELOCK_WINDOWS * LOCK_BLOCKS, lock_time);
      expect_that(lock_time >= 0, $sformatf("%s: lock before the windows are watched", label));
      errors = sink.symbol_errors;
      watch_windows(label, JITTER_WINDOWS, tracking.ctrl);
      expect_that(sink.symbol_errors == errors, $sformatf(
                  "%s: %0d symbol errors", label, sink.symbol_errors - errors));
    end
  endtask

  localparam real TRACK_GEAR_PHASE_RATIO = 2.0;

  // Noise as in the in-service tests, lock, tracking gear, then a second tracking gear
  task automatic test_track_gear();
    /*verilator no_inline_task*/
    set_t   acquisition = taps_set(1'b0);
    set_t   tracking;
    set_t   shifted;
    longint lock_time;
    real    first_phase_rms;
    real    noise = (VARIANT == VARIANT_LR) ? 3.0 : 3.5;
    void'($value$plusargs("noise_rms=%f", noise));
    tracking = tracking_trial();
    shifted = tracking;
    // Slower than the preset, because kp 11 is unstable at 160 lanes
    shifted.gear.kp = tracking.gear.kp + 1;
    shifted.gear.ki = tracking.gear.ki + 2;
    shifted.gear.pmax = 8'd12;
    data_at_flip = 1'b1;
    start_loop(eye_centre(), 0.0, acquisition);
    channel.noise_rms = noise;
    wait_lock(T_ACQ, lock_time);
    expect_that(lock_time >= 0, "track_gear: lock under noise");
    if (lock_time < 0) return;
    flip_to(tracking);
    wait_cycles(2 * LOCK_BLOCKS);
    sink.armed = 1'b1;
    watch_windows($sformatf("track_gear: tracking gear, noise %0.2f", noise), 4, tracking.ctrl);
    first_phase_rms = watch_phase_rms;
    flip_to(shifted);
    watch_windows("track_gear: second tracking gear", 8, shifted.ctrl);

    // A gear in a limit cycle held by the clamp keeps lock and slips nothing, and shows only in
    // the phase error
    expect_that(
        first_phase_rms > 0.0 && watch_phase_rms <= TRACK_GEAR_PHASE_RATIO * first_phase_rms,
        $sformatf(
        "track_gear: phase error %0.2f codes rms in the second gear, at most %0.1f times the %0.2f of the first",
        watch_phase_rms,
        TRACK_GEAR_PHASE_RATIO,
        first_phase_rms
        ));
  endtask

  // HOLD UNDER NOISE AND JITTER
  localparam longint HOLD_CYCLES = 200000;

  bit eye_stats = 1'b0;
  longint stat_blocks = 0;
  longint stat_closed = 0;
  int stat_window_max = 0;

  always @(posedge clk_dsp) begin
    if (eye_stats && u_cdr.take) begin
      stat_blocks++;
      stat_closed += longint'(u_cdr.closed);
      if (int'(u_cdr.u_freq.window) > stat_window_max) stat_window_max = int'(u_cdr.u_freq.window);
    end
  end

  // Lock at the eye without noise, shift to tracking, then HOLD_CYCLES under 0.1 UI of
  // sinusoidal jitter and the noise of +hold_noise. The slicer's symbol error rate must come
  // within a factor of two of +hold_ser, so the run cannot pass at a milder operating point.
  task automatic test_noise_hold(real ppm);
    /*verilator no_inline_task*/
    set_t   tracking = tracking_trial();
    longint lock_time;
    real    noise = 0.0;
    real    nominal = 0.0;
    real    error_rate;
    real    mean_closed;
    longint late_before;
    longint early_before;
    longint sink_before;
    longint errors_before;
    longint symbols_before;
    longint low_cycles = 0;
    string  label = $sformatf("noise_hold: %0.0f ppm", ppm);
    void'($value$plusargs("hold_noise=%f", noise));
    void'($value$plusargs("hold_ser=%f", nominal));
    expect_that(noise > 0.0 && nominal > 0.0, "noise_hold: +hold_noise and +hold_ser given");
    sj_ui = 0.1;
    data_at_flip = 1'b1;
    start_loop(eye_centre(), ppm, taps_set(1'b0));
    wait_lock(T_ACQ, lock_time);
    expect_that(lock_time >= 0, $sformatf("%s: lock at the eye", label));
    if (lock_time < 0) return;
    flip_to(tracking);
    wait_cycles(2 * LOCK_BLOCKS);
    sink.armed = 1'b1;
    wait_cycles(LOCK_BLOCKS);
    expect_that(lock && sink.aligned, $sformatf("%s: locked and aligned before the noise", label));

    channel.noise_rms = noise;
    late_before = slips_late_seen;
    early_before = slips_early_seen;
    sink_before = sink.slips;
    errors_before = sink.symbol_errors;
    symbols_before = sink.symbols;
    stat_blocks = 0;
    stat_closed = 0;
    stat_window_max = 0;
    eye_stats = 1'b1;
    for (longint i = 0; i < HOLD_CYCLES; i++) begin
      wait_cycles(1);
      if (!lock) low_cycles++;
    end
    eye_stats = 1'b0;

    error_rate = real'(sink.symbol_errors - errors_before) /
        real'((sink.symbols > symbols_before) ? sink.symbols - symbols_before : 1);
    mean_closed = real'(stat_closed) / real'((stat_blocks > 0) ? stat_blocks : 1);
    $display(
        "%s, noise %0.2f, 0.1 UI SJ: symbol error rate %0.2e (%0d in %0d), mean c %0.2f, largest W %0d (eye_open %0d, eye_closed %0d), slips %0d late %0d early, lock low on %0d cycles, sink slips %0d",
        label, noise, error_rate, sink.symbol_errors - errors_before,
        sink.symbols - symbols_before, mean_closed, stat_window_max, tracking.ctrl.eye_open,
        tracking.ctrl.eye_closed, slips_late_seen - late_before, slips_early_seen - early_before,
        low_cycles, sink.slips - sink_before);
    expect_that(
        error_rate >= nominal / 2.0 && error_rate <= nominal * 2.0, $sformatf(
        "%s: symbol error rate %0.2e within a factor of two of %0.1e", label, error_rate, nominal));
    expect_that(stat_blocks >= HOLD_CYCLES - 16, $sformatf(
                "%s: %0d blocks taken in", label, stat_blocks));
    expect_that(slips_late_seen == late_before && slips_early_seen == early_before, $sformatf(
                "%s: no slip classified", label));
    expect_that(low_cycles == 0, $sformatf("%s: lock held on every cycle", label));
    expect_that(sink.slips == sink_before && sink.aligned, $sformatf(
                "%s: no symbol slip at the sink", label));
  endtask

  // BLOCK TRACE
  // With +block_trace every block at the loop filter input prints one BLOCK line: cycle,
  // taken in, tag, pd_in, c, E after the block, late and early slip, ramp applied, distance
  // from the eye centre in codes, f, then c at each of TRACE_THRESHOLD. The closed counts
  // are formed from the slicer errors and delayed to the detector's stage 3.
  localparam int TRACE_THRESHOLDS = 6;
  localparam int TRACE_THRESHOLD[TRACE_THRESHOLDS] = '{12, 14, 16, 20, 24, 32};
  localparam int TRACE_DELAY = 2;  // slicer output to stage 3 of the detector

  bit block_trace = 1'b0;
  int trace_count[TRACE_DELAY][TRACE_THRESHOLDS];
  longint trace_mismatches = 0;

  // The variables of an always block are static, so each one is set before its use
  always @(posedge clk_dsp) begin
    int stage_3[TRACE_THRESHOLDS];
    int at_eye_thr;
    int count;
    int magnitude;
    string counts;
    stage_3 = trace_count[TRACE_DELAY-1];
    for (int d = TRACE_DELAY - 1; d > 0; d--) trace_count[d] = trace_count[d-1];
    for (int t = 0; t < TRACE_THRESHOLDS; t++) begin
      count = 0;
      for (int k = OBS_FIRST; k < OBS_FIRST + EYE_LANES; k++) begin
        magnitude = int'(dec.err[k]);
        if (magnitude < 0) magnitude = -magnitude;
        if (magnitude > TRACE_THRESHOLD[t]) count++;
      end
      trace_count[0][t] = count;
    end
    if (block_trace && rst_dsp_n && u_cdr.sum_valid) begin
      counts = "";
      at_eye_thr = -1;
      for (int t = 0; t < TRACE_THRESHOLDS; t++) begin
        counts = {counts, $sformatf(" %0d", stage_3[t])};
        if (TRACE_THRESHOLD[t] == int'(u_cdr.eye_thr)) at_eye_thr = stage_3[t];
      end
      if (at_eye_thr >= 0 && at_eye_thr != int'(u_cdr.closed)) trace_mismatches++;
      $display("BLOCK %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d%s", cycle, u_cdr.take,
               u_cdr.sum_tag, u_cdr.pd_in, u_cdr.closed, u_cdr.u_freq.eye_next, u_cdr.late,
               u_cdr.early, u_cdr.ramp_apply, (pi != null) ? eye_distance() : 0, u_cdr.freq,
               counts);
    end
  end

  function automatic void mark(string label);
    $display("MARK %0d %s symbols %0d errors %0d sink_slips %0d slips %0d late %0d early", cycle,
             label, sink.symbols, sink.symbol_errors, sink.slips, slips_late_seen,
             slips_early_seen);
  endfunction

  // Statistics of the eye state and the detector under noise while locked in the tracking
  // gear, then real slips under the same noise: one UI of phase each way in 64 cycles, and
  // frequency steps. Lock is acquired without noise; the run prints only, checking that the
  // traced closed counts match the detector's.
  task automatic test_slip_stats();
    /*verilator no_inline_task*/
    longint lock_time;
    real noise = 0.0;
    int blocks = 100000;
    void'($value$plusargs("stat_noise=%f", noise));
    void'($value$plusargs("stat_blocks=%d", blocks));
    data_at_flip = 1'b1;
    start_loop(eye_centre(), 0.0, taps_set(1'b0));
    wait_lock(T_ACQ, lock_time);
    expect_that(lock_time >= 0, "slip_stats: lock at the eye");
    if (lock_time < 0) return;
    flip_to(tracking_set());
    wait_cycles(3000);
    channel.noise_rms = noise;
    wait_cycles(2000);
    sink.armed = 1'b1;
    wait_cycles(1000);
    block_trace = 1'b1;
    mark("stats");
    wait_cycles(blocks);
    mark("fast_late");
    phase_push  = 2;
    push_cycles = 64;
    wait_cycles(4000);
    mark("fast_early");
    phase_push  = -2;
    push_cycles = 64;
    wait_cycles(4000);
    mark("step_p200");
    channel.ppm = 200.0;
    wait_cycles(16384);
    mark("step_m100");
    channel.ppm = -100.0;
    wait_cycles(16384);
    mark("end");
    block_trace = 1'b0;
    $display("slip_stats: %0d traced blocks disagree with the detector's closed count",
             trace_mismatches);
    expect_that(trace_mismatches == 0, "slip_stats: traced closed counts match the detector");
  endtask

  // LEVEL STEPS IN THE TRACKING GEAR
  // Lock at +200 ppm with 0.1 UI of jitter, the tracking gear, noise of +noise_rms and the AGC
  // in TRACK, then a line level step of +2 dB and one of -2 dB back, each followed for
  // LEVEL_STEP_CYCLES. The fixed slicer references bias the detector until the AGC has followed,
  // and neither step may count a slip, drop lock or slip the data.
  localparam int LEVEL_STEP_CYCLES = 8192;
  localparam real LEVEL_STEP_DB[2] = '{2.0, -2.0};

  task automatic test_level_step();
    /*verilator no_inline_task*/
    set_t   acquisition = agc_set();
    set_t   tracking = agc_set();
    real    noise = (VARIANT == VARIANT_LR) ? 3.2 : 3.65;
    longint lock_time;
    void'($value$plusargs("noise_rms=%f", noise));
    tracking.gear = gear_trk_default();
    sj_ui = 0.1;
    agc_run = 1'b0;
    agc_track = 1'b0;
    start_loop(eye_centre(), 200.0, acquisition);
    wait_lock(T_ACQ, lock_time);
    expect_that(lock_time >= 0, "level_step: lock at +200 ppm");
    if (lock_time < 0) return;
    flip_to(tracking);
    wait_cycles(3000);
    channel.noise_rms = noise;
    agc_track = 1'b1;
    agc_run = 1'b1;
    wait_cycles(4000);
    sink.armed = 1'b1;
    wait_cycles(LOCK_BLOCKS);
    expect_that(lock && sink.aligned, "level_step: locked and aligned before the steps");

    foreach (LEVEL_STEP_DB[i]) begin
      longint late_before = slips_late_seen;
      longint early_before = slips_early_seen;
      longint sink_before = sink.slips;
      longint low_cycles = 0;
      int     vga_before = int'(vga_code);
      string  label = $sformatf("level_step: %0.1f dB", LEVEL_STEP_DB[i]);
      channel.amplitude *= 10.0 ** (LEVEL_STEP_DB[i] / 20.0);
      for (int c = 0; c < LEVEL_STEP_CYCLES; c++) begin
        wait_cycles(1);
        if (!lock) low_cycles++;
      end
      $display("%s: vga_code %0d to %0d, slips %0d late %0d early, lock low on %0d cycles, sink slips %0d",
               label, vga_before, vga_code, slips_late_seen - late_before,
               slips_early_seen - early_before, low_cycles, sink.slips - sink_before);
      expect_that(slips_late_seen == late_before && slips_early_seen == early_before, $sformatf(
                  "%s: no slip classified", label));
      expect_that(low_cycles == 0, $sformatf("%s: lock held on every cycle", label));
      expect_that(sink.slips == sink_before && sink.aligned, $sformatf(
                  "%s: no symbol slip at the sink", label));
    end
  endtask

  // AGC AND SIGNAL DETECT
  localparam real VGA_STEP_DB = 0.25;

  // Mean of |trimmed sample| over the observation lanes, from the bench's own ADC blocks
  task automatic measure_magnitude(int blocks, int gain, output real mean);
    /*verilator no_inline_task*/
    longint total = 0;
    for (int b = 0; b < blocks; b++) begin
      @(posedge clk_dsp);
      for (int lane = OBS_FIRST; lane < OBS_FIRST + EYE_LANES; lane++) begin
        int x = int'(signed'(adc_data[lane*ADC_W+:ADC_W]));
        int trimmed = ((x * 16) * gain + 1024) >>> 11;
        if (trimmed > 127) trimmed = 127;
        if (trimmed < -128) trimmed = -128;
        total += (trimmed < 0) ? -trimmed : trimmed;
      end
    end
    mean = real'(total) / real'(blocks * EYE_LANES);
  endtask


  // AGC OVER A BRING-UP
  // The sequencer's AGC state, ACQUIRE with the gain held, a wait for the FFE and MLSE phases,
  // and 2^15 cycles of TRACK. +channel_gain_db stands in for the code the AGC comes from.
  localparam int AGC_STATE_CYCLES = 2048;
  localparam int TRACK_HOLD_CYCLES = 1 << 15;
  localparam int T_FFE_WAIT = 16384;

  int vga_steps = 0;
  logic [VGA_W-1:0] vga_seen;

  always @(posedge clk_dsp) begin
    if (rst_dsp_n && vga_code != vga_seen) vga_steps++;
    vga_seen <= vga_code;
  end

  function automatic set_t agc_set();
    set_t set = taps_set(1'b0);
    int   value;
    set.ctrl.agc_en = 1'b1;
    set.ctrl.agc_target = (VARIANT == VARIANT_LR) ? 8'd22 : 8'd25;
    if ($value$plusargs("agc_target=%d", value)) set.ctrl.agc_target = 8'(value);
    if ($value$plusargs("agc_ungated=%d", value)) set.ctrl.agc_ungated = 1'(value);
    return set;
  endfunction

  task automatic test_agc_bringup();
    /*verilator no_inline_task*/
    set_t acquisition = agc_set();
    set_t tracking = agc_set();
    int start_code = 0;
    real ppm = 0.0;
    real step_db = 0.0;
    longint lock_time;
    int vga_acquire;
    int track_steps;
    real eye_mean;
    void'($value$plusargs("start_code=%d", start_code));
    void'($value$plusargs("ppm=%f", ppm));
    void'($value$plusargs("level_step_db=%f", step_db));
    tracking.gear = gear_trk_default();
    sj_ui = 0.1;
    agc_run = 1'b0;
    agc_track = 1'b0;
    start_loop(start_code, ppm, acquisition);

    vga_steps = 0;
    agc_fast = 1'b1;
    agc_run = 1'b1;
    wait_cycles(AGC_STATE_CYCLES);
    agc_run = 1'b0;
    agc_fast = 1'b0;
    $display("agc_bringup: AGC state from code 32 ended at %0d after %0d steps", vga_code,
             vga_steps);
    wait_lock(T_ACQ, lock_time);
    vga_acquire = int'(vga_code);
    expect_that(lock_time >= 0, $sformatf(
                "agc_bringup: lock within %0d cycles at vga_code %0d", T_ACQ, vga_acquire));
    if (lock_time < 0) return;

    flip_to(tracking);
    wait_cycles(T_FFE_WAIT);
    vga_steps = 0;
    agc_track = 1'b1;
    agc_run = 1'b1;
    wait_cycles(TRACK_HOLD_CYCLES);
    track_steps = vga_steps;
    measure_magnitude(2048, 128, eye_mean);
    $display("agc_bringup: lock after %0d cycles at vga_code %0d, %0d steps in TRACK, eye mean %0.2f",
             lock_time, vga_acquire, track_steps, eye_mean);
    expect_that(track_steps == 0, $sformatf(
                "agc_bringup: no gain step in %0d cycles of TRACK (%0d)", TRACK_HOLD_CYCLES,
                track_steps));
    expect_that(lock, "agc_bringup: lock held through TRACK");

    // A level step in TRACK must be followed back into the dead band
    if (step_db != 0.0) begin
      int vga_before = int'(vga_code);
      int moved;
      int expected = int'(-step_db / VGA_STEP_DB);
      channel.amplitude *= 10.0 ** (step_db / 20.0);
      wait_cycles(TRACK_HOLD_CYCLES / 2);
      moved = int'(vga_code) - vga_before;
      measure_magnitude(2048, 128, eye_mean);
      $display("agc_bringup: level step %0.1f dB moved vga_code by %0d, eye mean %0.2f", step_db,
               moved, eye_mean);
      expect_that(moved * expected > 0 && moved * moved >= (expected * expected) / 4, $sformatf(
                  "agc_bringup: a level step of %0.1f dB moves vga_code toward %0d (moved %0d)",
                  step_db, expected, moved));
      expect_that(eye_mean >= real'(acquisition.ctrl.agc_target) - 2.0 * real'(acquisition.ctrl.agc_deadband) - 1.0
                  && eye_mean <= real'(acquisition.ctrl.agc_target) + 2.0 * real'(acquisition.ctrl.agc_deadband) + 1.0,
                  $sformatf("agc_bringup: eye mean %0.2f back within the TRACK band after the step",
                            eye_mean));
    end
  endtask

  // Mean AGC measure against the phase code, and its mean over the UI, at the reset gain. A
  // study of the gain that the AGC sets while the phase drifts; it prints only.
  task automatic magnitude_sweep();
    /*verilator no_inline_task*/
    set_t set = taps_set(1'b0);
    real  mean;
    real  total = 0.0;
    set.ctrl.cdr_manual = 1'b1;
    set0 = set;
    set1 = set;
    reset_dut();
    start_channel(0.0, seed);
    code_override = 0;
    source_on = 1'b1;
    for (int code = 0; code < PI_STEPS; code++) begin
      code_override = code;
      wait_cycles(8);
      measure_magnitude(200, 128, mean);
      total += mean;
      $display("MAGNITUDE code %3d mean %6.2f", code, mean);
    end
    $display("MAGNITUDE over the UI %6.2f", total / PI_STEPS);
    source_on = 1'b0;
    code_override = -1;
  endtask

  task automatic check_agc(int offset_codes);
    /*verilator no_inline_task*/
    set_t set = taps_set(1'b0);
    real  m32;
    real  mean;
    int   target;
    int   low_code = 64;
    int   high_code = -1;
    set.ctrl.cdr_manual = 1'b1;
    set.ctrl.manual_code = PI_W'(eye_centre());
    set0 = set;
    set1 = set;
    bench_tag = 1'b0;
    reset_dut();
    start_channel(0.0, seed);
    source_on = 1'b1;
    wait_cycles(100);
    measure_magnitude(1024, 128, m32);

    // The target of a gain offset_codes steps above the reset code 32
    target = int'(m32 * (10.0 ** (real'(offset_codes) * VGA_STEP_DB / 20.0)) + 0.5);
    for (int code = 0; code < 64; code++) begin
      real expected = m32 * (10.0 ** (real'(code - 32) * VGA_STEP_DB / 20.0));
      if (expected >= real'(target - int'(set.ctrl.agc_deadband)) - 0.5 &&
          expected < real'(target + int'(set.ctrl.agc_deadband)) + 1.0) begin
        if (code < low_code) low_code = code;
        if (code > high_code) high_code = code;
      end
    end

    // No step while agc_run is low
    set.ctrl.agc_target = 8'(target);
    set.ctrl.agc_en = 1'b1;
    set0 = set;
    agc_run = 1'b0;
    wait_cycles(1024);
    expect_that(vga_code == 6'd32, $sformatf(
                "agc: vga_code %0d moved while agc_run is low", vga_code));
    agc_run = 1'b1;
    wait_cycles(2048);
    measure_magnitude(256, 128, mean);
    $display(
        "agc: mean %0.2f at code 32, target %0d, expected codes %0d to %0d, vga_code %0d after 2,048 cycles, mean %0.2f",
        m32, target, low_code, high_code, vga_code, mean);
    expect_that(
        int'(vga_code) >= low_code && int'(vga_code) <= high_code, $sformatf(
        "agc: vga_code %0d within the dead band's codes %0d to %0d", vga_code, low_code, high_code
        ));
    expect_that(
        mean >= real'(target - int'(set.ctrl.agc_deadband)) - 1.0 &&
                mean <= real'(target + int'(set.ctrl.agc_deadband)) + 1.0,
        $sformatf("agc: measured mean %0.2f near target %0d", mean, target));
  endtask

  task automatic test_sigdet();
    /*verilator no_inline_task*/
    set_t set = taps_set(1'b0);
    real  full;
    real  reduced;
    int   gain;
    int   window = 1 << set.ctrl.agc_window;
    set.ctrl.cdr_manual = 1'b1;
    set.ctrl.manual_code = PI_W'(eye_centre());
    set0 = set;
    set1 = set;
    bench_tag = 1'b0;
    reset_dut();
    start_channel(0.0, seed);
    channel_off = 1'b1;
    source_on   = 1'b1;
    wait_cycles(4 * window);
    expect_that(!signal_detect, "sigdet: low without signal");

    channel_off = 1'b0;
    measure_magnitude(3 * window, 128, full);
    expect_that(signal_detect, $sformatf("sigdet: rises within 3 windows (mean %0.2f)", full));

    // A trim gain that puts the mean between sd_deassert and sd_assert
    gain = int'(128.0 * 0.5 * real'(int'(set.ctrl.sd_assert) + int'(set.ctrl.sd_deassert)) / full);
    set.ctrl.trim_gain = {SLICES{8'(gain)}};
    set0 = set;
    measure_magnitude(4 * window, gain, reduced);
    $display("sigdet: mean %0.2f at gain 128, %0.2f at gain %0d", full, reduced, gain);
    expect_that(
        reduced > real'(set.ctrl.sd_deassert) + 0.5 && reduced < real'(set.ctrl.sd_assert) - 0.5,
        "sigdet: reduced mean between thresholds");
    expect_that(signal_detect, "sigdet: held high between the thresholds");

    channel_off = 1'b1;
    wait_cycles(3 * window);
    expect_that(!signal_detect, "sigdet: falls within 3 windows of the signal going away");

    channel_off = 1'b0;
    wait_cycles(4 * window);
    expect_that(!signal_detect, "sigdet: held low between the thresholds");

    set.ctrl.trim_gain = {SLICES{8'd128}};
    set0 = set;
    wait_cycles(3 * window);
    expect_that(signal_detect, "sigdet: rises again at full gain");
  endtask

  task automatic run_test(string name);
    /*verilator no_inline_task*/
    case (name)
      "sweep": begin
        sweep(1'b0, 200);
        sweep(1'b1, 200);
      end
      "magnitude_sweep": magnitude_sweep();
      "agc_bringup": test_agc_bringup();
      "acquire_0ppm": test_acquire(0.0);
      "acquire_p200ppm": test_acquire(200.0);
      "acquire_m200ppm": test_acquire(-200.0);
      "acquire_p300ppm": test_acquire(300.0);
      "acquire_m300ppm": test_acquire(-300.0);
      "acquire_p200_sj": test_acquire_jitter(200.0);
      "acquire_m200_sj": test_acquire_jitter(-200.0);
      "escape": test_escape();
      "gear_ramp": test_gear_ramp();
      "slip": test_slip();
      "hold": test_hold();
      "service": test_service();
      "track_jitter": test_track_jitter(0.0);
      "track_jitter_p200": test_track_jitter(200.0);
      "track_jitter_m200": test_track_jitter(-200.0);
      "track_gear": test_track_gear();
      "noise_hold_0ppm": test_noise_hold(0.0);
      "noise_hold_p200": test_noise_hold(200.0);
      "noise_hold_m200": test_noise_hold(-200.0);
      "slip_stats": test_slip_stats();
      "level_step": test_level_step();
      "agc_up": check_agc(16);
      "agc_down": check_agc(-16);
      "sigdet": test_sigdet();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sweep";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    block_trace = $test$plusargs("block_trace");
    taps = new({cases_dir(), (VARIANT == VARIANT_LR) ? "/taps_lr.txt" : "/taps_sr.txt"});
    set0 = set_default(VARIANT);
    set1 = set0;
    $display("TEST %s starting: variant %s, LANES %0d, seed %0d", test_name,
             (VARIANT == VARIANT_LR) ? "LR" : "SR", LANES, seed);
    run_test(test_name);
    if (failures == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED: %s (%0d failed checks)", test_name, first_failure, failures);
      $fatal(1, "test failed");
    end
  end

endmodule
