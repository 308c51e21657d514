// Top-level tests of the sequencer's error exits and of the software commits that meet them.

localparam int EXIT_EPOCH = 11;  // every sequencer commit waits for a boundary of 2,048 cycles
localparam int EXIT_T_AGC = 1024;
localparam int EXIT_T_ACQ = 16384;  // a commit of one epoch and lock from any phase
localparam int EXIT_T_TRACK = 8192;
localparam int EXIT_SHORT_ACQ = 32;  // ends before any commit can be done
localparam int EXIT_SHORT_TRACK = 1000;  // longer than a commit raised just before a boundary
localparam int EXIT_EARLY = 100;  // cycles into a state before the signal or the lock goes
localparam int EXIT_SIGNAL_LIMIT = 4 * 64 + 64;  // signal detect falls or rises
localparam int EXIT_LOCK_LIMIT = 4096;  // lock falls after a forced slip, or comes back
localparam longint EXIT_STATE_LIMIT = 40000;
localparam int EXIT_SNR_WINDOW = 8;  // marker of the commit written during the first bring-up

// MLSE, and TRACK in SR, are entered t_ffe + 1 edges after FFE. A START from FAIL with lock
// held enters FFE one edge after ACQUIRE's commit is done, 34 edges after an epoch boundary.
// With t_ffe of two epochs the next commit then waits almost a whole epoch; with EXIT_T_FFE_EARLY
// it is raised about 100 edges before the boundary.
localparam int EXIT_T_FFE = 2 << EXIT_EPOCH;
localparam int EXIT_T_FFE_EARLY = (2 << EXIT_EPOCH) - 135;

bit exit_watching = 1'b0;
longint exit_state_checked = 0;
longint exit_state_mismatches = 0;
int exit_seen[string];  // transitions of the design's sequencer, by "FROM>TO"

// STATE WATCH

// The design's state after every edge against the model's, which is stepped for that edge on
// the falling edge before it; every transition of the design is counted
task automatic exit_watch();
  /*verilator no_inline_task*/
  if (exit_watching) return;
  exit_watching = 1'b1;
  fork
    begin
      seq_state_e last = SEQ_IDLE;
      forever begin
        @(posedge clk_dsp);
        #1ns;
        if (dsp_reset_hold || !model_on || !model_live) continue;
        exit_state_checked++;
        if (core_seq_state !== model.seq.state) begin
          exit_state_mismatches++;
          if (exit_state_mismatches <= 10)
            $display(
                "[%0d] sequencer state %s, model %s (model edge %0d)",
                cycle,
                core_seq_state.name(),
                model.seq.state.name(),
                model.index - 1
            );
        end
        if (core_seq_state != last) begin
          string key = {last.name(), ">", core_seq_state.name()};
          exit_seen[key] = exit_seen.exists(key) ? exit_seen[key] + 1 : 1;
          last = core_seq_state;
        end
      end
    end
  join_none
endtask

function automatic int exit_count(seq_state_e from, seq_state_e to);
  string key = {from.name(), ">", to.name()};
  return exit_seen.exists(key) ? exit_seen[key] : 0;
endfunction

// The design's working set against the model's, between edges
task automatic exit_compare_sets(string step);
  /*verilator no_inline_task*/
  set_t expected;
  @(posedge clk_dsp);
  #1ns;
  expected = model.sets[model.work_tag];
  expect_that(core_work_set.coef == expected.coef, $sformatf(
              "%s: working COEF differs from the model's", step));
  expect_that(
      core_work_set.shape == expected.shape && core_work_set.mlse == expected.mlse &&
                  core_work_set.gear == expected.gear,
      $sformatf("%s: working SHAPE, MLSE or GEAR differs from the model's", step));
  expect_that(core_work_set.ctrl == expected.ctrl, $sformatf(
              "%s: working CTRL differs from the model's", step));
endtask

// CONFIGURATION

task automatic exit_timers(int t_acq, int t_ffe, int t_track);
  /*verilator no_inline_task*/
  ctrl_write(CTRL_SEQ1, seq_timer_word(t_acq, t_ffe));
  ctrl_write(CTRL_SEQ2, 32'(t_track));
endtask

// New timers by a CTRL commit in a grant state
task automatic exit_commit_timers(string step, int t_acq, int t_ffe, int t_track);
  /*verilator no_inline_task*/
  seq_state_e state = model.seq.state;
  exit_timers(t_acq, t_ffe, t_track);
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());
  expect_that(model.seq.state == state, $sformatf(
              "%s: still in %s after the timer commit", step, state.name()));
endtask

// EXITS

// The signal on or off at the ADC
function automatic void exit_signal(bit on);
  channel.amplitude = on ? 1.0 : 0.0;
  if (on) seq_signal_on = cycle;
endfunction

// Waits until the model moves from one state to the other. The design must make the same move,
// and the events in want must be set in IRQ_STATUS.
task automatic exit_expect(string step, seq_state_e from, seq_state_e to, longint limit,
                           logic [31:0] want);
  /*verilator no_inline_task*/
  logic   [31:0] status;
  int            seen = exit_count(from, to);
  longint        start = cycle;
  while (!(model.seq.state == to && model.seq.previous == from) && cycle - start < limit)
    wait_cycles(1);
  wait_cycles(2);
  $display("%s: model %s to %s at edge %0d, %0d cycles after the cause", step,
           model.seq.previous.name(), model.seq.state.name(), model.seq.entered, cycle - start);
  expect_that(model.seq.state == to && model.seq.previous == from, $sformatf(
              "%s: model sequencer goes from %s to %s within %0d cycles, in %s from %s",
              step,
              from.name(),
              to.name(),
              limit,
              model.seq.state.name(),
              model.seq.previous.name()
              ));
  expect_that(exit_count(from, to) == seen + 1, $sformatf(
              "%s: the design's sequencer goes from %s to %s", step, from.name(), to.name()));
  wait_pclk(8);
  irq_status(status);
  expect_that((status & want) == want, $sformatf(
              "%s: IRQ_STATUS 0x%02h, 0x%02h expected set", step, status[6:0], want[6:0]));
endtask

// Snapshot of the sequencer against the model, which must still be in the state
task automatic exit_snapshot(string step, seq_state_e state);
  /*verilator no_inline_task*/
  logic [31:0] cdr;
  logic [31:0] agc;
  logic [31:0] set_word;
  logic [31:0] bringup;
  seq_snapshot(step, cdr, agc, set_word, bringup);
  expect_that(set_word[23:20] == state, $sformatf(
              "%s: snapshot state %0d, %s expected", step, set_word[23:20], state.name()));
endtask

// Signal off a little after the state is entered; the sequencer returns to WAIT_SIGNAL and, with
// the signal back, to AGC
task automatic exit_lose_signal(string step, seq_state_e from);
  /*verilator no_inline_task*/
  seq_wait_state(from, EXIT_STATE_LIMIT, step);
  wait_cycles(EXIT_EARLY);
  irq_clear(32'h7f);
  exit_signal(1'b0);
  exit_expect(step, from, SEQ_WAIT_SIGNAL, EXIT_SIGNAL_LIMIT, 32'(1 << EV_LOS));
  exit_snapshot(step, SEQ_WAIT_SIGNAL);
  exit_signal(1'b1);
  exit_expect({step, ", signal back"}, SEQ_WAIT_SIGNAL, SEQ_AGC, EXIT_SIGNAL_LIMIT, 32'h0);
endtask

// Forced slips a little after the state is entered; lock falls at the end of that window
task automatic exit_lose_lock(string step, seq_state_e from, seq_state_e to);
  /*verilator no_inline_task*/
  seq_wait_state(from, EXIT_STATE_LIMIT, step);
  wait_cycles(EXIT_EARLY);
  irq_clear(32'h7f);
  force_loss_of_lock(1.0);
  exit_expect(step, from, to, EXIT_LOCK_LIMIT, 32'(1 << EV_LOL));
endtask

// Waits until the sequencer's own request has fallen, so that a software commit is granted at once
task automatic exit_wait_seq_idle(string step);
  /*verilator no_inline_task*/
  longint start = cycle;
  while (model.seq.raised && cycle - start < EXIT_STATE_LIMIT) wait_cycles(1);
  expect_that(!model.seq.raised, $sformatf("%s: the sequencer's commit ends", step));
endtask

// Waits in a state until the model's lock is high
task automatic exit_wait_lock(string step);
  /*verilator no_inline_task*/
  longint start = cycle;
  while (!model.lock.lock && cycle - start < EXIT_LOCK_LIMIT) wait_cycles(1);
  expect_that(model.lock.lock, $sformatf("%s: lock within %0d cycles", step, EXIT_LOCK_LIMIT));
endtask

// START from FAIL with lock held; returns the edge FFE is entered on and its distance from the
// epoch boundary before it
task automatic exit_start_locked(string step, output longint ffe_entered);
  /*verilator no_inline_task*/
  longint epoch = longint'(1) << EXIT_EPOCH;
  exit_wait_lock(step);
  irq_clear(32'h7f);
  seq_start();
  seq_signal_on = cycle;
  seq_wait_state(SEQ_FFE, EXIT_STATE_LIMIT, step);
  ffe_entered = model.seq.entered;
  $display("%s: FFE entered on edge %0d, %0d edges after an epoch boundary", step, ffe_entered,
           (ffe_entered + 1) % epoch);
endtask

// Waits for the commit in flight to end; returns its result
task automatic exit_commit_end(string step, output int result);
  /*verilator no_inline_task*/
  logic [31:0] status;
  wait_commit_end(EXIT_STATE_LIMIT, status);
  result = int'(status[2:1]);
  if (result == RESULT_ABORTED) model.commit_dropped();
endtask

// SOFTWARE COMMITS IN FAIL

// Two commits in FAIL that between them change every group: the COEF bank swap, the tap count,
// the MLSE enable off and on (LR), the gear, and cdr_manual set and cleared
task automatic exit_fail_commits(stg_taps_file taps);
  /*verilator no_inline_task*/
  int        coefficients                     [$];
  gear_grp_t acquisition = gear_acq_default();
  int        bank;
  int        code;
  longint    flips;
  inservice_taps(taps, coefficients);

  // Loop to manual, one tap fewer, MLSE off and a second acquisition gear
  bank = free_bank();
  code = int'(pi_code);
  write_coef(bank, coefficients, taps.feedback, taps.levels);
  write_shape(bank, NT - 1, taps.main);
  if (VARIANT == VARIANT_LR) bank_write(bank, BANK_MLSE, 32'h0);
  write_gear(bank, acquisition.kp, acquisition.ki, acquisition.pmax - 16, 1'b1,
             acquisition.faid_step);
  ctrl_write(CTRL_CDR, cdr_word(1'b1, code));
  flips = flips_seen;
  commit_ok(groups(1, 1, VARIANT == VARIANT_LR, 1, 1), bank);
  expect_that(flips_seen == flips + 1, $sformatf(
              "first commit in FAIL: %0d flips", flips_seen - flips));
  exit_compare_sets("first commit in FAIL");
  expect_that(model.seq.state == SEQ_FAIL && core_seq_state == SEQ_FAIL,
              "first commit in FAIL: still in FAIL");
  expect_that(
      int'(core_work_set.shape.ntaps) == NT - 1 && core_work_set.ctrl.cdr_manual &&
                  int'(core_work_set.gear.pmax) == int'(acquisition.pmax) - 16 &&
                  (VARIANT == VARIANT_SR || !core_work_set.mlse.enable),
      $sformatf(
      "first commit in FAIL: ntaps %0d, cdr_manual %0d, pmax %0d, MLSE %0d in force",
      core_work_set.shape.ntaps,
      core_work_set.ctrl.cdr_manual,
      core_work_set.gear.pmax,
      core_work_set.mlse.enable
      ));
  cfg_mlse = 1'b0;
  settle_manual(code);

  // Back to the loop, every tap, MLSE on and the acquisition gear
  bank = free_bank();
  write_shape(bank, NT, taps.main);
  if (VARIANT == VARIANT_LR) bank_write(bank, BANK_MLSE, 32'h1);
  write_gear(bank, acquisition.kp, acquisition.ki, acquisition.pmax, acquisition.faid_en,
             acquisition.faid_step);
  ctrl_write(CTRL_CDR, cdr_word(1'b0, code));
  flips = flips_seen;
  commit_ok(groups(0, 1, VARIANT == VARIANT_LR, 1, 1), bank);
  expect_that(flips_seen == flips + 1, $sformatf(
              "second commit in FAIL: %0d flips", flips_seen - flips));
  exit_compare_sets("second commit in FAIL");
  expect_that(model.seq.state == SEQ_FAIL && core_seq_state == SEQ_FAIL,
              "second commit in FAIL: still in FAIL");
  expect_that(
      int'(core_work_set.shape.ntaps) == NT && !core_work_set.ctrl.cdr_manual &&
                  core_work_set.gear == acquisition &&
                  (VARIANT == VARIANT_SR || core_work_set.mlse.enable),
      $sformatf(
      "second commit in FAIL: ntaps %0d, cdr_manual %0d, pmax %0d, MLSE %0d in force",
      core_work_set.shape.ntaps,
      core_work_set.ctrl.cdr_manual,
      core_work_set.gear.pmax,
      core_work_set.mlse.enable
      ));
  cfg_mlse = (VARIANT == VARIANT_LR);
endtask

// THE TEST

// Every error exit of the sequencer in turn, each checked against the model on every cycle, with
// a software commit that waits through the first bring-up and the commits of every kind in FAIL
task automatic test_seq_exits(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  ctrl_grp_t           defaults = ctrl_default(VARIANT);
  longint              ffe_entered;
  longint              counted;
  longint              figure;
  longint              track_entered;
  int                  result;
  int                  waiting_bank;
  logic         [31:0] status;
  if (!needs(variant)) return;
  watchdog_limit = 400000;
  seq_measure_target(taps);
  seq_trace_windows();
  seq_prepare(taps, taps.pi_code, EXIT_T_FFE);
  exit_watch();
  seq_watch();

  // Long epoch and the timers of the first bring-up
  ctrl_write(CTRL_EPOCH, 32'(EXIT_EPOCH));
  ctrl_write(CTRL_SEQ0, seq_timer_word(defaults.t_sigdet, EXIT_T_AGC));
  exit_timers(EXIT_T_ACQ, EXIT_T_FFE, EXIT_T_TRACK);
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());

  // A COEF and CTRL commit written in WAIT_SIGNAL waits, ungranted, until TRACK's commit is done
  seq_arm(EV_BRINGUP_DONE);
  seq_start();
  seq_wait_state(SEQ_WAIT_SIGNAL, 64, "START");
  wait_cycles(8);
  waiting_bank = free_bank();
  write_coef(waiting_bank, taps.coefficients, taps.feedback, taps.levels);
  ctrl_write(CTRL_MON, {20'b0, 4'(EXIT_SNR_WINDOW), 6'b0, 2'(defaults.prbs_poly)});
  raw_commit(groups(1, 0, 0, 0, 1), waiting_bank);
  model.commit_accepted(groups(1, 0, 0, 0, 1), 1'(waiting_bank));
  seq_apply_signal(taps, 0.0, 0.0, 1.0);

  // Loss of signal in AGC
  exit_lose_signal("loss of signal in AGC", SEQ_AGC);

  // Loss of lock in FFE, then loss of signal in the ACQUIRE that follows, before lock is back
  exit_lose_lock("loss of lock in FFE", SEQ_FFE, SEQ_ACQUIRE);
  exit_lose_signal("loss of signal in ACQUIRE", SEQ_ACQUIRE);
  reg_read(REG_COMMIT_STATUS, status);
  expect_that(status[0], "the commit written in WAIT_SIGNAL is still in flight");

  // First TRACK: the waiting commit flips after TRACK's commit is done
  seq_wait_done("first bring-up", EXIT_STATE_LIMIT, counted);
  seq_check_done("first bring-up", counted, figure);
  track_entered = model.seq.state_edges[SEQ_TRACK];
  exit_commit_end("commit written in WAIT_SIGNAL", result);
  $display("commit written in WAIT_SIGNAL: result %0d, flip on edge %0d, TRACK entered on edge %0d",
           result, model.flip_edge, track_entered);
  expect_that(result == RESULT_DONE, $sformatf(
              "commit written in WAIT_SIGNAL ended with %0d, done expected", result));
  if (result == RESULT_DONE) active_bank = waiting_bank;
  expect_that(
      model.flip_edge > track_entered + longint'(DRAIN_CYCLES), $sformatf(
      "commit written in WAIT_SIGNAL flipped on edge %0d, after TRACK's commit", model.flip_edge));
  exit_compare_sets("commit written in WAIT_SIGNAL");
  expect_that(int'(core_work_set.ctrl.snr_window) == EXIT_SNR_WINDOW,
              "commit written in WAIT_SIGNAL: its CTRL is in force");
  seq_check_data("first bring-up, TRACK");

  // Loss of signal in REACQUIRE, which then runs again after AGC
  exit_lose_lock("loss of lock in TRACK", SEQ_TRACK, SEQ_REACQUIRE);
  exit_lose_signal("loss of signal in REACQUIRE", SEQ_REACQUIRE);
  seq_arm(EV_BRINGUP_DONE);
  seq_wait_done("re-acquisition", EXIT_STATE_LIMIT, counted);
  expect_that(model.seq.state == SEQ_TRACK && model.seq.previous == SEQ_REACQUIRE,
              "re-acquisition: TRACK from REACQUIRE");

  // REACQUIRE's timer runs out
  exit_commit_timers("short t_acq in TRACK", EXIT_SHORT_ACQ, EXIT_T_FFE, EXIT_T_TRACK);
  exit_lose_lock("loss of lock in TRACK, short t_acq", SEQ_TRACK, SEQ_REACQUIRE);
  exit_expect("REACQUIRE timer", SEQ_REACQUIRE, SEQ_FAIL, EXIT_SHORT_ACQ + 8,
              32'(1 << EV_BRINGUP_FAIL));
  exit_snapshot("REACQUIRE timer", SEQ_FAIL);

  // Commits of every kind in FAIL, then ACQUIRE's timer runs out
  exit_wait_seq_idle("in FAIL");
  exit_wait_lock("in FAIL");
  exit_fail_commits(taps);
  exit_wait_lock("in FAIL after the commits");
  seq_start();
  exit_expect("ACQUIRE timer", SEQ_ACQUIRE, SEQ_FAIL, longint'(EXIT_T_AGC) + 2 * EXIT_SIGNAL_LIMIT,
              32'(1 << EV_BRINGUP_FAIL));
  exit_snapshot("ACQUIRE timer", SEQ_FAIL);

  // TRACK's commit outlasts t_track: MLSE's commit is raised just before a boundary in LR, and
  // TRACK's in SR one epoch before it
  exit_commit_timers("TRACK timer setup", EXIT_T_ACQ,
                     (VARIANT == VARIANT_LR) ? EXIT_T_FFE_EARLY : EXIT_T_FFE, EXIT_SHORT_TRACK);
  exit_start_locked("TRACK timer", ffe_entered);
  if (VARIANT == VARIANT_LR)
    exit_expect("TRACK timer, MLSE", SEQ_MLSE, SEQ_TRACK, 2 * longint'(EXIT_T_FFE), 32'h0);
  else exit_expect("TRACK timer, FFE", SEQ_FFE, SEQ_TRACK, 2 * longint'(EXIT_T_FFE), 32'h0);
  exit_expect("TRACK timer", SEQ_TRACK, SEQ_FAIL, longint'(EXIT_SHORT_TRACK) + 8,
              32'(1 << EV_BRINGUP_FAIL));
  exit_snapshot("TRACK timer", SEQ_FAIL);
  irq_status(status);
  expect_that(!status[EV_BRINGUP_DONE], "TRACK timer: no BRINGUP_DONE");

  if (VARIANT == VARIANT_LR) begin
    // MLSE's commit outlasts t_track
    exit_commit_timers("MLSE timer setup", EXIT_T_ACQ, EXIT_T_FFE, EXIT_SHORT_TRACK);
    exit_start_locked("MLSE timer", ffe_entered);
    exit_expect("MLSE timer", SEQ_MLSE, SEQ_FAIL, longint'(EXIT_T_FFE + EXIT_SHORT_TRACK) + 8,
                32'(1 << EV_BRINGUP_FAIL));
    exit_snapshot("MLSE timer", SEQ_FAIL);

    // Loss of signal in MLSE; the bring-up then completes
    exit_commit_timers("MLSE exits setup", EXIT_T_ACQ, EXIT_T_FFE, EXIT_T_TRACK);
    exit_start_locked("loss of signal in MLSE", ffe_entered);
    exit_lose_signal("loss of signal in MLSE", SEQ_MLSE);
    seq_arm(EV_BRINGUP_DONE);
    seq_wait_done("after the loss in MLSE", EXIT_STATE_LIMIT, counted);
    seq_check_done("after the loss in MLSE", counted, figure);

    // Back to FAIL through REACQUIRE's timer, then loss of lock in MLSE
    exit_commit_timers("short t_acq in TRACK again", EXIT_SHORT_ACQ, EXIT_T_FFE, EXIT_T_TRACK);
    exit_lose_lock("loss of lock in TRACK, short t_acq again", SEQ_TRACK, SEQ_REACQUIRE);
    exit_expect("REACQUIRE timer again", SEQ_REACQUIRE, SEQ_FAIL, EXIT_SHORT_ACQ + 8,
                32'(1 << EV_BRINGUP_FAIL));
    exit_commit_timers("loss of lock in MLSE setup", EXIT_T_ACQ, EXIT_T_FFE, EXIT_T_TRACK);
    exit_start_locked("loss of lock in MLSE", ffe_entered);
    exit_lose_lock("loss of lock in MLSE", SEQ_MLSE, SEQ_ACQUIRE);
    seq_arm(EV_BRINGUP_DONE);
    seq_wait_done("after the loss of lock in MLSE", EXIT_STATE_LIMIT, counted);
    seq_check_done("after the loss of lock in MLSE", counted, figure);
    seq_check_data("after the loss of lock in MLSE, TRACK");
  end

  $display("sequencer: %0d states compared with the model, %0d differ; transitions seen:",
           exit_state_checked, exit_state_mismatches);
  foreach (exit_seen[key]) $display("  %s %0d", key, exit_seen[key]);
  $display("sequencer events: %0d fail, %0d done, %0d aborts", model.seq.fail_events,
           model.seq.done_events, model.seq.aborts);
  expect_that(exit_state_mismatches == 0, "the sequencer state agrees with the model's");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// TRACK'S COMMIT DONE ON THE EDGE ITS TIMER EXPIRES

localparam int TIE_EPOCH = 4;
localparam int TIE_T_SIGDET = 64;  // FAIL soon after the line is taken away
localparam int TIE_T_AGC = 32;
localparam int TIE_AGC_STEP = 16;  // one epoch more per run, so every bring-up is longer
localparam int TIE_T_ACQ = 512;
// MLSE is then entered about eight edges before an epoch boundary, so that in LR its own commit,
// which t_track also bounds, is done several edges before TRACK's
localparam int TIE_T_FFE = 37;
localparam int TIE_T_TRACK_LONG = 1000;
localparam int TIE_OFFSETS[6] = '{-3, -2, -1, 0, 0, 1};  // t_track around the tie
localparam int TIE_RETRIES = 3;
localparam longint TIE_LIMIT = 4000;

int tie_runs = 0;
longint tie_bringup = 0;  // SNAP_BRINGUP of the last bring-up that completed
int tie_floor = 0;  // shortest t_track that lets MLSE reach TRACK

function automatic logic [31:0] lock_word(int window, int good, int slips, int pd_thr);
  return {16'(pd_thr), 8'(slips), 2'b0, 2'(good), 4'(window)};
endfunction

// Manual clock recovery at the eye, one-block lock windows and short epochs, the line present
task automatic tie_prepare(stg_taps_file taps);
  /*verilator no_inline_task*/
  ctrl_grp_t defaults = ctrl_default(VARIANT);
  power_on();
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  source = SOURCE_CHANNEL;
  write_coef(0, taps.coefficients, taps.feedback, taps.levels);
  write_shape(0, taps.taps, taps.main);
  if (VARIANT == VARIANT_LR) bank_write(0, BANK_MLSE, 32'h0);
  ctrl_write(CTRL_CDR, cdr_word(1'b1, taps.pi_code));
  ctrl_write(CTRL_EPOCH, 32'(TIE_EPOCH));
  ctrl_write(CTRL_LOCK0, lock_word(0, defaults.lock_good, defaults.lol_slips,
                                   defaults.lock_pd_thr));
  ctrl_write(CTRL_SEQ1, seq_timer_word(TIE_T_ACQ, TIE_T_FFE));
  commit_ok(groups(1, 1, VARIANT == VARIANT_LR, 0, 1), 0);
  settle_manual(taps.pi_code);
endtask

// One bring-up from IDLE or FAIL with the given t_track. The outcome follows from the edge at
// which TRACK's timer expires and the edge at which its commit is done. Updates the t_track of
// the tie, and reports whether the run met the tie and whether the design followed the rule.
task automatic tie_run(int t_track, inout longint tie_track, output bit tie, output bit agreed);
  /*verilator no_inline_task*/
  string         step = $sformatf("run %0d, t_track %0d", tie_runs, t_track);
  logic   [31:0] status;
  logic   [31:0] cdr;
  logic   [31:0] agc;
  logic   [31:0] set_word;
  logic   [31:0] bringup;
  longint        start = cycle;
  longint        left_wait;
  longint        entered;
  longint        timer_edge;
  longint        done_edge;
  longint        expected;
  bit            to_track;

  // Timers, then START with lock held
  exit_wait_seq_idle(step);
  ctrl_write(CTRL_SEQ0, seq_timer_word(TIE_T_SIGDET, TIE_T_AGC + TIE_AGC_STEP * tie_runs));
  ctrl_write(CTRL_SEQ2, 32'(t_track));
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());
  exit_wait_lock(step);
  irq_clear(32'h7f);
  wait_pclk(8);
  seq_start();
  tie_runs++;

  // TRACK, then its commit's end
  tie = 1'b0;
  agreed = 1'b0;
  seq_wait_state(SEQ_TRACK, TIE_LIMIT, step);
  if (model.seq.state != SEQ_TRACK) return;
  entered = model.seq.entered;
  left_wait = model.seq.state_edges[SEQ_AGC];
  if (VARIANT == VARIANT_LR) tie_floor = int'(entered - 1 - model.seq.state_edges[SEQ_MLSE]);
  exit_wait_seq_idle(step);
  wait_cycles(4);
  done_edge  = model.seq.released_edge;
  timer_edge = entered + 1 + longint'(t_track);
  tie_track  = done_edge - entered - 1;
  tie = done_edge == timer_edge;
  to_track = done_edge <= timer_edge;
  $display("%s: TRACK entered on edge %0d, its commit done on %0d, timer expiry on %0d", step,
           entered, done_edge, timer_edge);

  // The design's outcome
  seq_snapshot(step, cdr, agc, set_word, bringup);
  irq_status(status);
  agreed = core_seq_state == (to_track ? SEQ_TRACK : SEQ_FAIL);
  if (to_track) begin
    expected = done_edge - left_wait;
    expect_that(core_seq_state == SEQ_TRACK && set_word[23:20] == SEQ_TRACK, $sformatf(
                "%s: state %0d, snapshot %0d, TRACK expected", step, core_seq_state,
                set_word[23:20]));
    expect_that(status[6:0] == 7'(1 << EV_BRINGUP_DONE), $sformatf(
                "%s: IRQ_STATUS 0x%02h, BRINGUP_DONE alone expected", step, status[6:0]));
    expect_that(longint'(bringup[BRINGUP_W-1:0]) == expected && expected != tie_bringup,
                $sformatf("%s: SNAP_BRINGUP %0d, %0d expected, %0d before", step,
                          bringup[BRINGUP_W-1:0], expected, tie_bringup));
    tie_bringup = expected;
  end else begin
    expect_that(core_seq_state == SEQ_FAIL && set_word[23:20] == SEQ_FAIL, $sformatf(
                "%s: state %0d, snapshot %0d, FAIL expected", step, core_seq_state,
                set_word[23:20]));
    expect_that(status[EV_BRINGUP_FAIL] && !status[EV_BRINGUP_DONE], $sformatf(
                "%s: IRQ_STATUS 0x%02h, BRINGUP_FAIL without BRINGUP_DONE expected", step,
                status[6:0]));
    expect_that(longint'(bringup[BRINGUP_W-1:0]) == tie_bringup, $sformatf(
                "%s: SNAP_BRINGUP %0d, %0d of the last completed bring-up expected", step,
                bringup[BRINGUP_W-1:0], tie_bringup));
  end
  $display("%s: %s, IRQ_STATUS 0x%02h, SNAP_BRINGUP %0d", step, to_track ? "TRACK" : "FAIL",
           status[6:0], bringup[BRINGUP_W-1:0]);

  // Back to FAIL through a loss of signal, then the line returns
  if (model.seq.state != SEQ_FAIL) begin
    channel.amplitude = 0.0;
    seq_wait_state(SEQ_FAIL, TIE_LIMIT, {step, ", line off"});
    channel.amplitude = 1.0;
  end
  expect_that(cycle - start < 4 * TIE_LIMIT, $sformatf("%s: within %0d cycles", step,
                                                        4 * TIE_LIMIT));
endtask

// t_track swept across the edge at which TRACK's commit is done, each run checked against the
// exit order: the commit done wins over the timer on one edge
task automatic test_seq_track_tie(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  longint       tie_track = TIE_T_TRACK_LONG;
  int           ties = 0;
  bit           tie;
  bit           agreed;
  if (!needs(variant)) return;
  watchdog_limit = 150000;
  tie_prepare(taps);
  exit_watch();

  // A long t_track finds the tie, and its bring-up sets SNAP_BRINGUP for the next one. Once the
  // design has left the rule the model no longer follows it, so the sweep ends there.
  tie_run(TIE_T_TRACK_LONG, tie_track, tie, agreed);
  foreach (TIE_OFFSETS[index]) begin
    int t_track = int'(tie_track) + TIE_OFFSETS[index];
    if (!agreed) break;
    tie_run((t_track > tie_floor) ? t_track : tie_floor, tie_track, tie, agreed);
    if (tie) ties++;
  end
  for (int retry = 0; retry < TIE_RETRIES && ties == 0 && agreed; retry++) begin
    tie_run(int'(tie_track), tie_track, tie, agreed);
    if (tie) ties++;
  end
  expect_that(ties > 0, "a run met the tie of TRACK's commit and its timer");
  $display("sequencer: %0d runs, %0d at the tie; %0d states compared with the model, %0d differ",
           tie_runs, ties, exit_state_checked, exit_state_mismatches);
  expect_that(exit_state_mismatches == 0, "the sequencer state agrees with the model's");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// DISPATCH

task automatic run_seq_exit_test(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "seq_exits_sr": test_seq_exits(VARIANT_SR);
    "seq_exits_lr": test_seq_exits(VARIANT_LR);
    "seq_track_tie_sr": test_seq_track_tie(VARIANT_SR);
    "seq_track_tie_lr": test_seq_track_tie(VARIANT_LR);
    default: found = 1'b0;
  endcase
endtask
