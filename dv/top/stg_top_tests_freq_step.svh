// FREQUENCY STEP IN TRACK

localparam int FSTEP_AFTER = 600;  // cycles from BRINGUP_DONE to the step
localparam int FSTEP_TAIL = 4000;  // cycles of output checked after the return
localparam int FSTEP_FALL_LIMIT = 2048;  // step to REACQUIRE
localparam int FSTEP_ALIGN_LIMIT = 16;  // BRINGUP_DONE on irq to the alignment
localparam int FSTEP_IRQ_LIMIT = 16;  // BRINGUP_DONE read to irq seen
localparam int FSTEP_PATH_LIMIT = 24;  // state changes listed
localparam int FSTEP_LOS_LIMIT = 4 * 64 + 64;  // line off to WAIT_SIGNAL

// Updates of blocks that left the slicer in TRACK can still land LAT_ADAPT edges into
// REACQUIRE, or into WAIT_SIGNAL after a loss of signal. One more cycle allows for a registered
// adapt_run.
localparam int FSTEP_FROZEN_AFTER = LAT_ADAPT + 1;

// Design's sequencer and working taps from the step on, read half a cycle from the clock edge
bit         fstep_watching = 1'b0;
seq_state_e fstep_state;
longint     fstep_step_edge = -1;
longint     fstep_reacquire_edge = -1;  // first entry into REACQUIRE
longint     fstep_return_edge = -1;  // first entry into TRACK from REACQUIRE
longint     fstep_fail_edge = -1;
int         fstep_reacquires = 0;
int         fstep_changes = 0;
string      fstep_path = "";
longint     fstep_inside = 0;  // cycles in the current REACQUIRE
longint     fstep_out_of_track = 0;  // cycles out of TRACK after the return
coef_grp_t  fstep_frozen;
bit         fstep_frozen_known = 1'b0;
longint     fstep_taps_changed = 0;  // REACQUIRE cycles whose taps differ from the frozen ones
longint     fstep_taps_first = -1;
longint     fstep_slips_entry = -1;  // model's slips at the first REACQUIRE entry and at the return
longint     fstep_slips_return = -1;
longint     fstep_reacquire_f = 0;  // model's f at the first REACQUIRE entry

// Loss of signal at the step
int         fstep_off_cycles = 0;
longint     fstep_back_edge = -1;  // line back on
longint     fstep_wait_edge = -1;  // first entry into WAIT_SIGNAL
longint     fstep_agc_edge = -1;  // first entry into AGC
longint     fstep_hold_edge = -1;  // first entry into a state that holds the taps

// Output symbols before the sink's first, less the transmitted symbols before its first
longint     fstep_sink_base = 0;
longint     fstep_sink_edge = -1;  // the sink made after the return starts to compare
longint     fstep_aligned_edge = -1;

always @(negedge clk_dsp) if (fstep_watching) fstep_observe();

// States out of TRACK in which the working taps must hold: REACQUIRE, and after a loss of
// signal also WAIT_SIGNAL and AGC
function automatic bit fstep_holds(seq_state_e state);
  return state == SEQ_REACQUIRE ||
      (fstep_off_cycles > 0 && state inside {SEQ_WAIT_SIGNAL, SEQ_AGC});
endfunction

function automatic void fstep_observe();
  seq_state_e state = core_seq_state;
  if (state != fstep_state) begin
    fstep_changes++;
    if (fstep_changes <= FSTEP_PATH_LIMIT)
      fstep_path = {fstep_path, $sformatf(" %s@%0d", state.name(), cycle - fstep_step_edge)};
    if (fstep_holds(state) && !fstep_holds(fstep_state)) begin
      fstep_inside = 0;
      if (fstep_hold_edge < 0) fstep_hold_edge = cycle;
    end
    if (state == SEQ_WAIT_SIGNAL && fstep_wait_edge < 0) fstep_wait_edge = cycle;
    if (state == SEQ_AGC && fstep_agc_edge < 0) fstep_agc_edge = cycle;

    // After a loss of signal the re-acquisition is the REACQUIRE that follows AGC
    if (state == SEQ_REACQUIRE) begin
      fstep_reacquires++;
      if (fstep_reacquire_edge < 0 && (fstep_off_cycles == 0 || fstep_state == SEQ_AGC)) begin
        fstep_reacquire_edge = cycle;
        fstep_slips_entry = model.slips_late + model.slips_early;
        fstep_reacquire_f = longint'($signed(model.loop.freq));
      end
    end
    if (state == SEQ_TRACK && fstep_state == SEQ_REACQUIRE && fstep_reacquire_edge >= 0 &&
        fstep_return_edge < 0) begin
      fstep_return_edge = cycle;
      fstep_slips_return = model.slips_late + model.slips_early;
    end
    if (state == SEQ_FAIL && fstep_fail_edge < 0) fstep_fail_edge = cycle;
    fstep_state = state;
  end
  if (fstep_return_edge >= 0 && state != SEQ_TRACK) fstep_out_of_track++;
  if (fstep_sink_edge > fstep_step_edge && fstep_aligned_edge < 0 && sink.aligned)
    fstep_aligned_edge = cycle;

  // Frozen taps
  if (fstep_holds(state)) begin
    if (fstep_inside == FSTEP_FROZEN_AFTER) begin
      fstep_frozen = core_coef;
      fstep_frozen_known = 1'b1;
    end else if (fstep_inside > FSTEP_FROZEN_AFTER && core_coef != fstep_frozen) begin
      fstep_taps_changed++;
      if (fstep_taps_first < 0) begin
        fstep_taps_first = cycle;
        $display("[%0d] working taps changed in %s: %s, frozen %s", cycle, state.name(),
                 coef_text(core_coef), coef_text(fstep_frozen));
      end
    end
    fstep_inside++;
  end
endfunction

// A fresh sink, with the offset that turns its delay into one counted from the start
function automatic void fstep_new_sink();
  sink = new(tx);
  sink.report_errors = 1'b0;
  sink.max_search_blocks = 4000;
  fstep_sink_base = cycle * LANES - (tx.count - longint'(tx.sent.size()));
endfunction

function automatic longint fstep_line_delay();
  return sink.delay + fstep_sink_base;
endfunction

// TRACK is reached again when its commit is done, so the new sink compares from BRINGUP_DONE,
// which alone drives irq. It collects the transmitted symbols from the return on, so that it can
// align on the first blocks it is given.
task automatic fstep_resink();
  /*verilator no_inline_task*/
  while (fstep_watching && fstep_return_edge < 0) wait_cycles(1);
  if (!fstep_watching) return;
  fstep_new_sink();
  sink.armed = 1'b0;
  while (fstep_watching && seq_irq_cycle < 0) wait_cycles(1);
  if (!fstep_watching) return;
  sink.armed = 1'b1;
  fstep_sink_edge = cycle;
endtask

// Snapshot against the model's loop, AGC and sequencer, with f of the same snapshot
task automatic fstep_snapshot(input string step, output logic [31:0] cdr,
                              output logic [31:0] freq, output logic [31:0] set_word);
  /*verilator no_inline_task*/
  logic [31:0] agc;
  logic [31:0] bringup;
  seq_snapshot(step, cdr, agc, set_word, bringup);
  reg_read(REG_SNAP_FREQ, freq);
endtask

// f of a line offset, codes per cycle with 16 fraction bits. A positive offset slows the
// receive clock, so the loop turns the phase code back.
function automatic longint fstep_expected_f(real ppm);
  return -longint'(ppm * 1.0e-6 * real'(LANES) * real'(PI_STEPS) * 65536.0);
endfunction

// The line comes back at its new frequency. The channel integrates ppm while its amplitude is 0,
// so the phase runs on through the loss.
task automatic fstep_line_back(real new_ppm, real amplitude);
  /*verilator no_inline_task*/
  wait_cycles(fstep_off_cycles);
  channel.ppm = new_ppm;
  channel.amplitude = amplitude;
  fstep_back_edge = cycle;
endtask

// COEF words of bank 0 as written from the taps file
task automatic fstep_check_bank(stg_taps_file taps);
  /*verilator no_inline_task*/
  logic [31:0] word;
  int          wrong = 0;
  for (int tap = 0; tap < NT; tap++) begin
    reg_read(REG_BANK0 + ADDR_W'(4 * (BANK_FFE + tap)), word);
    if (word[8:0] != 9'(tap < taps.coefficients.size() ? taps.coefficients[tap] : 0)) wrong++;
  end
  reg_read(REG_BANK0 + ADDR_W'(4 * BANK_FEEDBACK), word);
  if (word[7:0] != 8'(taps.feedback)) wrong++;
  reg_read(REG_BANK0 + ADDR_W'(4 * BANK_LEVELS), word);
  if (word != {8'(taps.levels[3]), 8'(taps.levels[2]), 8'(taps.levels[1]), 8'(taps.levels[0])})
    wrong++;
  expect_that(wrong == 0, $sformatf("bank 0 COEF words as written: %0d differ", wrong));
endtask

// Bring-up by the sequencer from the preset on the line of +pulse and +taps at +ppm, with the
// jitter of +sj_ui and the noise of +noise_rms from the signal on. +fstep_after cycles after
// BRINGUP_DONE, with the output at one delay, the line's frequency steps to +fstep_ppm from the
// next block on. Lock must fall, the sequencer must enter REACQUIRE within FSTEP_FALL_LIMIT cycles
// and lock there within t_acq, with its working taps as they were on entry, and the link must
// return to TRACK without BRINGUP_FAIL. From the BRINGUP_DONE that follows, a fresh sink must
// align at once and compare every block for +fstep_tail cycles with no wrong symbol at one
// delay, in TRACK throughout, and SNAP_FREQ must then give the new frequency within lock_f_thr.
// Lock can rise with the eye still partly closed, so the blocks before TRACK's commit are not
// compared.
// At 16 lanes a block carries a tenth of the symbols, so the lines there take ten times the
// offsets to give the loop the phase walk per cycle of 160 lanes. +fstep_jump_ui adds a phase
// jump at the step, which takes lock away with the frequency unchanged.
// With +fstep_off the line goes off (amplitude 0, the receiver's noise stays) at the step and
// comes back +fstep_off cycles later at +fstep_ppm, phase-continuously. Signal detect falls and
// raises LOS, the sequencer goes to WAIT_SIGNAL, where cdr_hold keeps f, and once the line is back
// it runs the AGC state and re-acquires in the REACQUIRE that follows it. That REACQUIRE has
// cdr_service 0 and aids every slip, so it must pull f to the line whatever the line returned at.
// Adaptation stops from the loss, so the taps hold through WAIT_SIGNAL, AGC and REACQUIRE. A lock
// window that the zero input closes before signal detect falls can end lock first, which puts a
// REACQUIRE from TRACK ahead of WAIT_SIGNAL, so LOL is not checked there. The LOS bit is cleared
// once the output is aligned after the return, and must stay clear to the end.
task automatic test_freq_step();
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  ctrl_grp_t           ctrl = steps_ctrl();
  real                 noise = track_noise_rms();
  real                 ppm = channel_ppm();
  real                 jitter = channel_sj();
  real                 new_ppm;
  real                 jump;
  string               step;
  string               held;
  real                 level;
  int                  off;
  int                  after;
  int                  tail;
  longint              budget;
  longint              counted;
  longint              bringup_done;
  longint              figure;
  longint              aligned_edge;
  longint              aligned_symbols;
  longint              delay;
  longint              line_delay;
  longint              step_edge;
  longint              lol_edge = -1;
  longint              los_edge = -1;
  longint              done_edge = -1;
  longint              fail_edge = -1;
  longint              slips_before;
  longint              aided_before;
  longint              slips_model;
  longint              f_before;
  longint              f_after;
  longint              f_expected;
  logic         [31:0] status;
  logic         [31:0] cdr;
  logic         [31:0] freq;
  logic         [31:0] agc;
  logic         [31:0] set_word;
  longint              captured;
  if (!$value$plusargs("fstep_ppm=%f", new_ppm)) begin
    fail("+fstep_ppm gives the line's new frequency and is required");
    return;
  end
  if (!$value$plusargs("fstep_jump_ui=%f", jump)) jump = 0.0;
  if (!$value$plusargs("fstep_off=%d", off)) off = 0;
  if (!$value$plusargs("fstep_after=%d", after)) after = FSTEP_AFTER;
  if (!$value$plusargs("fstep_tail=%d", tail)) tail = FSTEP_TAIL;
  fstep_off_cycles = off;
  held = (off > 0) ? "WAIT_SIGNAL, AGC and REACQUIRE" : "REACQUIRE";
  budget = FSTEP_FALL_LIMIT + longint'(ctrl.t_acq) + longint'(ctrl.t_track);
  if (off > 0) budget += longint'(off) + SIGNAL_SLACK + longint'(ctrl.t_agc);
  watchdog_limit = 2 * (BRINGUP_LIMIT + SIGNAL_SLACK) + after + budget + tail + 20000;
  step = $sformatf("%s, %0.0f ppm to %0.0f ppm with a jump of %0.2f UI%s, SJ %0.2f UI, noise %0.2f",
                   channel_name(), ppm, new_ppm, jump,
                   (off > 0) ? $sformatf(" and the line off %0d cycles", off) : "", jitter, noise);
  seq_trace_windows();

  // Bring-up with the noise on from the signal
  steps_prepare(taps, ctrl);
  seq_watch();
  seq_arm(EV_BRINGUP_DONE);
  seq_start();
  wait_cycles(SIGNAL_DELAY);
  seq_apply_signal(taps, ppm, jitter, 1.0);
  channel.noise_rms = noise;
  $display("%s: signal on at edge %0d, PI latency %0d cycles, step %0d cycles after BRINGUP_DONE, tail %0d",
           step, cycle, pi_latency(), after, tail);
  seq_wait_done(step, BRINGUP_LIMIT + SIGNAL_SLACK, counted);
  if (counted < 0) return;

  // Output at one delay from BRINGUP_DONE
  fstep_new_sink();
  while (!sink.aligned && cycle - seq_irq_cycle < STEPS_ALIGN_LIMIT) wait_cycles(1);
  expect_that(sink.aligned, $sformatf(
              "sink aligned within %0d cycles of BRINGUP_DONE", STEPS_ALIGN_LIMIT));
  if (!sink.aligned) return;
  aligned_edge = cycle;
  aligned_symbols = sink.symbols;
  delay = sink.delay;
  line_delay = fstep_line_delay();
  bringup_done = seq_irq_cycle;
  seq_check_done(step, counted, figure);
  irq_clear(32'h7f);
  checked_snapshot(cdr, freq, agc, captured);
  f_before = longint'(signed'(freq));

  // Step
  expect_that(cycle < bringup_done + after, $sformatf(
              "checks before the step end within %0d cycles of BRINGUP_DONE (at %0d)", after,
              cycle - bringup_done));
  while (cycle < bringup_done + after) wait_cycles(1);
  irq_status(status);
  $display("before the step at edge %0d: sink delay %0d, %0d symbols compared, %0d wrong, %0d symbol slips, f %0d (%0d expected), %s, IRQ_STATUS 0x%02h",
           cycle, sink.delay, sink.symbols - aligned_symbols, sink.symbol_errors, sink.slips,
           f_before, fstep_expected_f(ppm), core_seq_state.name(), status);
  expect_that(sink.aligned && sink.slips == 0 && sink.delay == delay && sink.symbol_errors == 0,
              $sformatf(
              "before the step: output at one delay with no wrong symbol, %0d symbol slips, delay %0d to %0d, %0d wrong",
              sink.slips, delay, sink.delay, sink.symbol_errors));
  expect_that(sink.symbols - aligned_symbols >= (cycle - aligned_edge - 4) * LANES, $sformatf(
              "before the step: every block compared, %0d symbols in %0d cycles",
              sink.symbols - aligned_symbols, cycle - aligned_edge));
  expect_that(core_seq_state == SEQ_TRACK && !status[EV_LOL] && !status[EV_BRINGUP_FAIL] &&
              irq === 1'b0, $sformatf(
              "before the step: TRACK without LOL and irq low, in %s, IRQ_STATUS 0x%02h, irq %b",
              core_seq_state.name(), status, irq));
  expect_that(f_before - fstep_expected_f(ppm) <= longint'(ctrl.lock_f_thr) &&
              fstep_expected_f(ppm) - f_before <= longint'(ctrl.lock_f_thr), $sformatf(
              "before the step: f %0d within lock_f_thr %0d of the line's %0d", f_before,
              ctrl.lock_f_thr, fstep_expected_f(ppm)));
  expect_that(model_mismatches == 0, "reference model agrees on every cycle up to the step");
  if (failures != 0) return;

  // The channel integrates ppm sample by sample, so the new value bends the sampling time
  // without a jump
  step_edge = cycle;
  fstep_step_edge = cycle;
  fstep_state = core_seq_state;
  fstep_watching = 1'b1;
  level = channel.amplitude;
  if (off > 0) channel.amplitude = 0.0;
  else channel.ppm = new_ppm;
  channel.phase_offset += jump;
  sink.armed = 1'b0;
  seq_irq_cycle = -1;
  slips_before = model.slips_late + model.slips_early;
  aided_before = model.slips_aided;
  $display("line %0.0f ppm to %0.0f ppm at edge %0d, off for %0d cycles, drift %0.3f UI with the jump",
           ppm, new_ppm, step_edge, off, channel.drift_ui());
  fork
    fstep_resink();
  join_none
  if (off > 0)
    fork
      fstep_line_back(new_ppm, level);
    join_none

  // Events until BRINGUP_DONE or BRINGUP_FAIL, or the budget
  while (cycle - step_edge < budget && done_edge < 0 && fail_edge < 0) begin
    irq_status(status);
    if (status[EV_LOL] && lol_edge < 0) lol_edge = cycle;
    if (status[EV_LOS] && los_edge < 0) los_edge = cycle;
    if (status[EV_BRINGUP_DONE] && done_edge < 0) done_edge = cycle;
    if (status[EV_BRINGUP_FAIL] && fail_edge < 0) fail_edge = cycle;
  end
  slips_model = model.slips_late + model.slips_early;
  $display("after the step: LOL read %0d cycles after it, REACQUIRE entered after %0d, %0d entries, lock in REACQUIRE (TRACK) %0d cycles after the entry, BRINGUP_DONE read after %0d, BRINGUP_FAIL read after %0d, FAIL after %0d",
           (lol_edge < 0) ? -1 : lol_edge - step_edge,
           (fstep_reacquire_edge < 0) ? -1 : fstep_reacquire_edge - step_edge, fstep_reacquires,
           (fstep_return_edge < 0) ? -1 : fstep_return_edge - fstep_reacquire_edge,
           (done_edge < 0) ? -1 : done_edge - step_edge,
           (fail_edge < 0) ? -1 : fail_edge - step_edge,
           (fstep_fail_edge < 0) ? -1 : fstep_fail_edge - step_edge);
  $display("after the step: states%s", fstep_path);
  if (off > 0)
    $display("after the loss: LOS read %0d cycles after it, WAIT_SIGNAL entered after %0d, line back after %0d, AGC entered %0d cycles after that, REACQUIRE from AGC %0d cycles after AGC",
             (los_edge < 0) ? -1 : los_edge - step_edge,
             (fstep_wait_edge < 0) ? -1 : fstep_wait_edge - step_edge,
             (fstep_back_edge < 0) ? -1 : fstep_back_edge - step_edge,
             (fstep_agc_edge < 0 || fstep_back_edge < 0) ? -1 : fstep_agc_edge - fstep_back_edge,
             (fstep_reacquire_edge < 0 || fstep_agc_edge < 0) ? -1 :
             fstep_reacquire_edge - fstep_agc_edge);
  $display("after the step: f %0d at the REACQUIRE entry, %0d before the step, %0d for the new line",
           fstep_reacquire_f, f_before, fstep_expected_f(new_ppm));
  $display("after the step: slips classified by the model %0d to REACQUIRE, %0d in REACQUIRE, %0d in all to the end of the wait, %0d of them aided",
           (fstep_slips_entry < 0) ? slips_model - slips_before : fstep_slips_entry - slips_before,
           (fstep_slips_entry < 0) ? 0 : ((fstep_slips_return < 0) ? slips_model :
           fstep_slips_return) - fstep_slips_entry, slips_model - slips_before,
           model.slips_aided - aided_before);
  $display("after the step: working taps frozen %0d cycles after leaving TRACK, %0d cycles in %s differ",
           FSTEP_FROZEN_AFTER, fstep_taps_changed, held);

  // Loss of lock or of signal, re-acquisition and the frozen taps
  if (off == 0) begin
    expect_that(lol_edge >= 0, "LOL raised after the step");
    expect_that(fstep_reacquire_edge >= 0 && fstep_reacquire_edge - step_edge <= FSTEP_FALL_LIMIT,
                $sformatf("sequencer enters REACQUIRE within %0d cycles of the step (after %0d)",
                          FSTEP_FALL_LIMIT, (fstep_reacquire_edge < 0) ? -1 :
                          fstep_reacquire_edge - step_edge));
  end else begin
    expect_that(los_edge >= 0, "LOS raised after the line went off");
    expect_that(fstep_wait_edge >= 0 && fstep_wait_edge - step_edge <= FSTEP_LOS_LIMIT &&
                fstep_wait_edge < step_edge + off, $sformatf(
                "sequencer enters WAIT_SIGNAL within %0d cycles of the loss and before the line is back after %0d (after %0d)",
                FSTEP_LOS_LIMIT, off, (fstep_wait_edge < 0) ? -1 : fstep_wait_edge - step_edge));
    expect_that(fstep_back_edge >= 0 && fstep_agc_edge > fstep_back_edge &&
                fstep_agc_edge - fstep_back_edge <= SIGNAL_SLACK, $sformatf(
                "sequencer enters AGC within %0d cycles of the line's return (after %0d)",
                SIGNAL_SLACK, (fstep_agc_edge < 0 || fstep_back_edge < 0) ? -1 :
                fstep_agc_edge - fstep_back_edge));

    // A timer t leaves its state on the edge that ends the state's (t + 1)-th cycle
    expect_that(fstep_reacquire_edge >= 0 && fstep_agc_edge >= 0 &&
                fstep_reacquire_edge - fstep_agc_edge == longint'(ctrl.t_agc) + 1, $sformatf(
                "sequencer enters REACQUIRE from AGC t_agc %0d cycles after the AGC state's first (after %0d)",
                ctrl.t_agc, (fstep_reacquire_edge < 0 || fstep_agc_edge < 0) ? -1 :
                fstep_reacquire_edge - fstep_agc_edge));
  end
  expect_that(fail_edge < 0 && fstep_fail_edge < 0, $sformatf(
              "no BRINGUP_FAIL: read %0d and FAIL entered %0d cycles after the step",
              (fail_edge < 0) ? -1 : fail_edge - step_edge,
              (fstep_fail_edge < 0) ? -1 : fstep_fail_edge - step_edge));
  expect_that(fstep_return_edge >= 0 &&
              fstep_return_edge - fstep_reacquire_edge <= longint'(ctrl.t_acq), $sformatf(
              "REACQUIRE locks and returns to TRACK within t_acq %0d (after %0d)", ctrl.t_acq,
              (fstep_return_edge < 0) ? -1 : fstep_return_edge - fstep_reacquire_edge));
  expect_that(done_edge >= 0, $sformatf("BRINGUP_DONE within %0d cycles of the step", budget));
  expect_that(fstep_hold_edge < 0 || (fstep_frozen_known && fstep_taps_changed == 0),
              $sformatf(
              "working taps kept through %s: %0d cycles differ, first %0d cycles after the step",
              held, fstep_taps_changed, (fstep_taps_first < 0) ? -1 : fstep_taps_first - step_edge
              ));
  if (done_edge < 0 || fstep_return_edge < 0) begin
    fstep_watching = 1'b0;
    fstep_snapshot("end", cdr, freq, set_word);
    $display("end: snapshot state %0d, lock %0d, f %0d before the step and %0d now (%0d and %0d expected)",
             set_word[23:20], cdr[8], f_before, longint'(signed'(freq)), fstep_expected_f(ppm),
             fstep_expected_f(new_ppm));
    return;
  end

  // Output at one delay after the return
  while (fstep_sink_edge <= step_edge && cycle - done_edge < FSTEP_IRQ_LIMIT) wait_cycles(1);
  while (fstep_sink_edge > step_edge && fstep_aligned_edge < 0 &&
         cycle - fstep_sink_edge <= FSTEP_ALIGN_LIMIT)
    wait_cycles(1);
  expect_that(fstep_sink_edge > step_edge, $sformatf(
              "irq within %0d cycles of the BRINGUP_DONE read", FSTEP_IRQ_LIMIT));
  expect_that(fstep_aligned_edge >= 0 && fstep_aligned_edge - fstep_sink_edge <= FSTEP_ALIGN_LIMIT,
              $sformatf("sink aligned within %0d cycles of BRINGUP_DONE on irq (at %0d)",
                        FSTEP_ALIGN_LIMIT, (fstep_aligned_edge < 0) ? -1 :
                        fstep_aligned_edge - fstep_sink_edge));
  if (fstep_aligned_edge < 0) begin
    fstep_watching = 1'b0;
    return;
  end
  delay = sink.delay;
  if (off > 0) irq_clear(32'(1 << EV_LOS));
  $display("sink aligned at delay %0d on edge %0d, %0d cycles after the return and %0d after BRINGUP_DONE on irq, output moved by %0d symbols",
           delay, fstep_aligned_edge, fstep_aligned_edge - fstep_return_edge,
           fstep_aligned_edge - fstep_sink_edge, fstep_line_delay() - line_delay);
  while (cycle < fstep_aligned_edge + tail) wait_cycles(1);
  fstep_watching = 1'b0;
  fstep_snapshot("end of the tail", cdr, freq, set_word);
  irq_status(status);
  f_after = longint'(signed'(freq));
  f_expected = fstep_expected_f(new_ppm);

  // Figures and rules after the return
  $display("tail: %0d symbols compared in %0d cycles, %0d wrong, %0d symbol slips, delay %0d to %0d, %0d cycles out of TRACK",
           sink.symbols, cycle - fstep_aligned_edge, sink.symbol_errors, sink.slips, delay,
           sink.delay, fstep_out_of_track);
  $display("end: snapshot state %0d, lock %0d, tracking gear %0d, f %0d before the step and %0d after (%0d and %0d expected), IRQ_STATUS 0x%02h",
           set_word[23:20], cdr[8], cdr[9], f_before, f_after, fstep_expected_f(ppm), f_expected,
           status);
  expect_that(sink.aligned && sink.slips == 0 && sink.delay == delay && sink.symbol_errors == 0,
              $sformatf(
              "after the return: output at one delay with no wrong symbol, %0d symbol slips, delay %0d to %0d, %0d wrong",
              sink.slips, delay, sink.delay, sink.symbol_errors));
  expect_that(sink.symbols >= (cycle - fstep_aligned_edge - 4) * LANES, $sformatf(
              "after the return: every block compared, %0d symbols in %0d cycles", sink.symbols,
              cycle - fstep_aligned_edge));
  expect_that(fstep_out_of_track == 0 && set_word[23:20] == SEQ_TRACK && cdr[8] && cdr[9],
              $sformatf(
              "TRACK with lock and tracking gear from the return to the end: %0d cycles out, state %0d, lock %0d, gear %0d",
              fstep_out_of_track, set_word[23:20], cdr[8], cdr[9]));
  expect_that(!status[EV_BRINGUP_FAIL] && !status[EV_LOS], $sformatf(
              "neither BRINGUP_FAIL nor LOS at the end, IRQ_STATUS 0x%02h", status));
  expect_that(f_after - f_expected <= longint'(ctrl.lock_f_thr) &&
              f_expected - f_after <= longint'(ctrl.lock_f_thr), $sformatf(
              "f %0d after the return within lock_f_thr %0d of the line's %0d", f_after,
              ctrl.lock_f_thr, f_expected));
  fstep_check_bank(taps);
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// DISPATCH

task automatic run_freq_step_test(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "freq_step": test_freq_step();
    default: found = 1'b0;
  endcase
endtask
