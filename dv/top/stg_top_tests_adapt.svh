// Top-level tests of the adaptation engine against the reference model.

localparam int ADAPT_BUDGET = 16384;  // t_ffe default
localparam int ADAPT_SETTLE = 8192;  // run beyond the budget that gives the steady state
localparam int ADAPT_WINDOW = 256;
localparam int ADAPT_COUNT = NT + 5;
localparam int EPOCH_CYCLES = 256;  // epoch_log2 default

// Learning-curve margin: a window is converged within 10 % plus a quarter LSB of the steady state
localparam real CONVERGED_RATIO = 1.1;
localparam real CONVERGED_MARGIN = 0.25;

// No rise after convergence: every later window within 25 % plus a quarter LSB of the lowest
// level reached before it, a level being the mean of four consecutive windows
localparam real RISE_RATIO = 1.25;
localparam real RISE_MARGIN = 0.25;
localparam int RISE_SPAN = 4;

// MEASUREMENT

// Lanes a learning curve averages: lanes 0 to 15, the observation lanes or every lane
typedef enum int {
  CURVE_FIRST,
  CURVE_OBS,
  CURVE_ALL
} curve_lanes_e;

localparam int CURVE_MEASURES = 3;
localparam int CURVE_LANES = 16;  // lanes of the first and of the observation measure
localparam int CURVE_OBS_FIRST = LANES / 2 - 8;

typedef struct {
  longint cycles;
  longint lanes[CURVE_MEASURES];  // slicer lanes of valid blocks in each measure
  longint error_sum[CURVE_MEASURES];  // sum of |e_k| over those lanes
  longint symbol_errors;
} adapt_stats_t;

curve_lanes_e curve_lanes = CURVE_ALL;
bit curve_lanes_read = 1'b0;

function automatic string curve_name(curve_lanes_e measure);
  case (measure)
    CURVE_FIRST: return "lanes 0-15";
    CURVE_OBS:
    return $sformatf("lanes %0d-%0d", CURVE_OBS_FIRST, CURVE_OBS_FIRST + CURVE_LANES - 1);
    default: return $sformatf("lanes 0-%0d", LANES - 1);
  endcase
endfunction

// The measure that passes or fails a curve, every lane unless +curve_lanes=first or obs
function automatic curve_lanes_e selected_curve();
  string name;
  if (curve_lanes_read) return curve_lanes;
  curve_lanes_read = 1'b1;
  if (!$value$plusargs("curve_lanes=%s", name)) name = "all";
  case (name)
    "first": curve_lanes = CURVE_FIRST;
    "obs": curve_lanes = CURVE_OBS;
    "all": curve_lanes = CURVE_ALL;
    default: fail($sformatf("+curve_lanes=%s is not first, obs or all", name));
  endcase
  return curve_lanes;
endfunction

function automatic adapt_stats_t empty_stats();
  adapt_stats_t stats;
  stats.cycles = 0;
  for (int measure = 0; measure < CURVE_MEASURES; measure++) begin
    stats.lanes[measure] = 0;
    stats.error_sum[measure] = 0;
  end
  stats.symbol_errors = 0;
  return stats;
endfunction

function automatic void add_stats(ref adapt_stats_t total, input adapt_stats_t part);
  total.cycles += part.cycles;
  for (int measure = 0; measure < CURVE_MEASURES; measure++) begin
    total.lanes[measure] += part.lanes[measure];
    total.error_sum[measure] += part.error_sum[measure];
  end
  total.symbol_errors += part.symbol_errors;
endfunction

function automatic real measure_error(adapt_stats_t stats, curve_lanes_e measure);
  return (stats.lanes[measure] == 0) ? 0.0 :
      real'(stats.error_sum[measure]) / real'(stats.lanes[measure]);
endfunction

function automatic real mean_error(adapt_stats_t stats);
  return measure_error(stats, selected_curve());
endfunction

function automatic string curve_means(adapt_stats_t stats);
  return $sformatf("%6.2f %6.2f %6.2f", measure_error(stats, CURVE_FIRST),
                   measure_error(stats, CURVE_OBS), measure_error(stats, CURVE_ALL));
endfunction

// Runs the given cycles and sums the slicer error of the model's blocks and the sink's errors
task automatic measure_errors(input longint cycles, output adapt_stats_t stats);
  /*verilator no_inline_task*/
  longint errors_before = (sink != null) ? sink.symbol_errors : 0;
  stats = empty_stats();
  stats.cycles = cycles;
  for (longint step = 0; step < cycles; step++) begin
    stg_ref_block block;
    wait_cycles(1);
    block = model.latest_slicer();
    if (!block.slicer_valid) continue;
    for (int lane = 0; lane < LANES; lane++) begin
      longint magnitude = abs_value(block.slicer_err[lane]);
      stats.error_sum[CURVE_ALL] += magnitude;
      stats.lanes[CURVE_ALL]++;
      if (lane < CURVE_LANES) begin
        stats.error_sum[CURVE_FIRST] += magnitude;
        stats.lanes[CURVE_FIRST]++;
      end
      if (lane >= CURVE_OBS_FIRST && lane < CURVE_OBS_FIRST + CURVE_LANES) begin
        stats.error_sum[CURVE_OBS] += magnitude;
        stats.lanes[CURVE_OBS]++;
      end
    end
  end
  stats.symbol_errors = (sink != null) ? sink.symbol_errors - errors_before : 0;
endtask

function automatic int working_coefficient(int select);
  return adapt_coefficient(model.sets[model.work_tag], select);
endfunction

function automatic string coefficient_list(set_t set);
  string text = "taps";
  for (int tap = 0; tap < NT; tap++) text = {text, $sformatf(" %0d", adapt_coefficient(set, tap))};
  text = {text, $sformatf(", feedback %0d, levels", adapt_coefficient(set, int'(UPD_FB)))};
  for (int level = 0; level < 4; level++)
    text = {text, $sformatf(" %0d", adapt_coefficient(set, int'(UPD_LEVEL0) + level))};
  return text;
endfunction

// The main tap and the first precursor are held, as the defaults do for the default cursor
function automatic logic [NT_MAX-1:0] cursor_holds(int main);
  logic [NT_MAX-1:0] holds = '0;
  holds[main] = 1'b1;
  if (main > 0) holds[main-1] = 1'b1;
  return holds;
endfunction

// START

// Taps, levels, shape, holds and the manual phase at the eye centre, adaptation frozen
task automatic configure_adapt(stg_taps_file taps, bit cursor_only);
  /*verilator no_inline_task*/
  int coefficients[$];
  for (int tap = 0; tap < taps.taps; tap++)
    coefficients.push_back((!cursor_only || tap == taps.main) ? taps.coefficients[tap] : 0);
  write_coef(0, coefficients, taps.feedback, taps.levels);
  write_shape(0, taps.taps, taps.main);
  if (VARIANT == VARIANT_LR) bank_write(0, BANK_MLSE, 32'h0);
  ctrl_write(CTRL_CDR, cdr_word(1'b1, taps.pi_code));
  ctrl_write(CTRL_DECODE, decode_word(1'b0, 1'b0, 1'b0));
  ctrl_write(CTRL_HOLD, hold_word(cursor_holds(taps.main), 1'b0, 1'b0));
  commit_ok(groups(1, 1, VARIANT == VARIANT_LR, 0, 1), 0);
  settle_manual(taps.pi_code);
endtask

// Starts adaptation with a CTRL commit; returns the tb cycle of the flip
task automatic start_adapt(input int mu_ffe, input int mu_level, input int mu_fb, input int leak,
                           output longint start);
  /*verilator no_inline_task*/
  ctrl_write(CTRL_ADAPT, adapt_word(1'b0, mu_ffe, mu_level, mu_fb, leak));
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());
  start = last_flip_edge;
endtask

// CONVERGENCE

// One measure of a learning curve judged by the convergence rules
typedef struct {
  real steady;
  int converged;  // first window of the converged run, or -1
  int worst_window;  // window with the largest excess over the no-rise limit, or -1
  real worst;
  real lowest;  // lowest level before the worst window
} curve_result_t;

function automatic curve_result_t judge_curve(adapt_stats_t windows[$], curve_lanes_e measure);
  curve_result_t result;
  adapt_stats_t  tail = empty_stats();
  real           lowest = 0.0;
  real           lowest_before[$];
  result.converged = -1;
  result.worst_window = -1;
  result.worst = 0.0;
  result.lowest = 0.0;
  for (int window = 0; window < windows.size(); window++)
    if (window * ADAPT_WINDOW >= ADAPT_BUDGET) add_stats(tail, windows[window]);
  result.steady = measure_error(tail, measure);
  for (int window = windows.size() - 1; window >= 0; window--) begin
    if (measure_error(windows[window], measure) > CONVERGED_RATIO * result.steady + CONVERGED_MARGIN)
      break;
    result.converged = window;
  end

  // lowest_before[w] is the lowest level of the windows that end before window w
  for (int window = 0; window < windows.size(); window++) begin
    int first = window - RISE_SPAN;
    if (first >= 0) begin
      adapt_stats_t run = empty_stats();
      for (int part = first; part < window; part++) add_stats(run, windows[part]);
      if (first == 0 || measure_error(run, measure) < lowest) lowest = measure_error(run, measure);
    end
    lowest_before.push_back(lowest);
  end
  for (int window = (result.converged < RISE_SPAN) ? RISE_SPAN : result.converged;
       window < windows.size(); window++) begin
    real excess = measure_error(windows[window], measure) - RISE_RATIO * lowest_before[window] -
        RISE_MARGIN;
    if (result.worst_window < 0 || excess > result.worst) begin
      result.worst = excess;
      result.worst_window = window;
      result.lowest = lowest_before[window];
    end
  end
  return result;
endfunction

// Mean |e| in windows from the flip at start until the budget and the settling run have passed,
// over lanes 0 to 15, over the observation lanes and over every lane. Each measure is judged and
// printed, and the one of +curve_lanes passes or fails the test. Returns the cycle after the flip
// from which every window of that measure stays within the margin of its steady state, or -1.
task automatic learning_curve(input longint start, input string label, input set_t first_set,
                              input bit check_rise, output longint converged_at);
  /*verilator no_inline_task*/
  adapt_stats_t  windows[$];
  curve_result_t results[CURVE_MEASURES];
  curve_lanes_e  selected = selected_curve();
  longint        offset;

  // The curve starts at the end of the commit, which is later than the flip
  offset = cycle - start;
  for (int window = 0; window < (ADAPT_BUDGET + ADAPT_SETTLE) / ADAPT_WINDOW; window++) begin
    adapt_stats_t stats;
    measure_errors(ADAPT_WINDOW, stats);
    windows.push_back(stats);
    if ($test$plusargs("trace_adapt"))
      $display("TRACE cycle %6d pi_code %3d mean |e| %s %s %s", offset + (window + 1) * ADAPT_WINDOW,
               pi_code, curve_means(stats), model_on ? model.seq.state.name() : "-",
               coefficient_list(model.sets[model.work_tag]));
  end
  for (int measure = 0; measure < CURVE_MEASURES; measure++)
    results[measure] = judge_curve(windows, curve_lanes_e'(measure));

  $display("adaptation from %s: mean |e| of %s, %s and %s", label, curve_name(CURVE_FIRST),
           curve_name(CURVE_OBS), curve_name(CURVE_ALL));
  for (int window = 0; window < windows.size(); window += 4)
    $display("  cycle %6d: %s", offset + window * ADAPT_WINDOW, curve_means(windows[window]));
  $display("  start: %s", coefficient_list(first_set));
  $display("  end:   %s", coefficient_list(model.sets[model.work_tag]));

  // One line a measure, the selected one marked
  for (int measure = 0; measure < CURVE_MEASURES; measure++) begin
    curve_result_t result = results[measure];
    longint at = (result.converged < 0) ? -1 : offset + result.converged * ADAPT_WINDOW;
    bit in_budget = result.converged >= 0 && at <= ADAPT_BUDGET;
    bit quiet = result.worst_window < 0 || result.worst <= 0.0;
    string verdict = (in_budget && (quiet || !check_rise)) ? "pass" : "fail";
    if (measure == int'(selected)) verdict = {verdict, " (selected)"};
    $display("CURVE %-12s first %6.2f steady %6.2f converged %6d worst excess %6.2f at %6d: %s",
             curve_name(curve_lanes_e'(measure)), measure_error(windows[0], curve_lanes_e'(measure)),
             result.steady, at, result.worst,
             (result.worst_window < 0) ? -1 : offset + result.worst_window * ADAPT_WINDOW, verdict);
  end

  converged_at = (results[selected].converged < 0) ? -1 :
      offset + results[selected].converged * ADAPT_WINDOW;
  $display("converged %0d cycles after the flip (windows of %0d cycles, %s), budget %0d",
           converged_at, ADAPT_WINDOW, curve_name(selected), ADAPT_BUDGET);
  expect_that(converged_at >= 0 && converged_at <= ADAPT_BUDGET, $sformatf(
              "%s: learning curve of %s within %0.1f x steady + %0.2f by cycle %0d (converged at %0d)",
              label,
              curve_name(selected),
              CONVERGED_RATIO,
              CONVERGED_MARGIN,
              ADAPT_BUDGET,
              converged_at
              ));

  // NO RISE AFTER CONVERGENCE
  if (results[selected].worst_window >= 0) begin
    curve_result_t result = results[selected];
    longint at = offset + result.worst_window * ADAPT_WINDOW;
    $display("after convergence: window at cycle %0d has mean |e| %0.2f, lowest level before it %0.2f (limit %0.2f x lowest + %0.2f, worst excess %0.2f)",
             at, measure_error(windows[result.worst_window], selected), result.lowest, RISE_RATIO,
             RISE_MARGIN, result.worst);
    if (check_rise)
      expect_that(result.worst <= 0.0, $sformatf(
                  "%s: window at cycle %0d with mean |e| %0.2f of %s, above %0.2f x the lowest level %0.2f before it + %0.2f",
                  label,
                  at,
                  measure_error(windows[result.worst_window], selected),
                  curve_name(selected),
                  RISE_RATIO,
                  result.lowest,
                  RISE_MARGIN
                  ));
  end
endtask

// Steps of the convergence tests, the reset values unless +mu_ffe, +mu_level or +mu_fb give
// others for a study
function automatic int adapt_step(string name);
  ctrl_grp_t defaults = ctrl_default(VARIANT);
  int        value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  case (name)
    "mu_ffe": return int'(defaults.mu_ffe);
    "mu_level": return int'(defaults.mu_level);
    default: return int'(defaults.mu_fb);
  endcase
endfunction

// Preset taps or a cursor-only FFE, default steps; the learning curve of the mean |e| must reach
// its steady state within the budget, and the link must then run PRBS31 error-free.
task automatic test_adapt_converge(variant_e variant, bit cursor_only);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  longint       start;
  longint       converged_at;
  set_t         first_set;
  if (!needs(variant)) return;
  watchdog_limit = ADAPT_BUDGET + ADAPT_SETTLE + 3 * prbs_blocks() + 30000;
  power_on();
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  source = SOURCE_CHANNEL;
  configure_adapt(taps, cursor_only);
  first_set = model.sets[model.work_tag];
  start_adapt(adapt_step("mu_ffe"), adapt_step("mu_level"), adapt_step("mu_fb"), 0, start);
  learning_curve(start, cursor_only ? "a cursor-only FFE" : "the preset taps", first_set, 1'b0,
                 converged_at);

  // PRBS31 on the adapted taps, adaptation still running
  sink.armed = 1'b1;
  run_blocks(prbs_blocks());
  check_sink("PRBS31 after adaptation");
  expect_that(model.adapt.writes > 0, "the engine wrote updates");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// CLOCK RECOVERY IN LOOP MODE

// Lock at the eye centre with the preset taps, then adaptation from the preset taps in the
// acquisition gear, as in bring-up, and on the same lock from a cursor-only FFE in the tracking
// gear. The loop runs throughout, and after each start the link runs PRBS31 error-free at the
// delay the sink found first.
task automatic test_adapt_loop(variant_e variant, real ppm);
  /*verilator no_inline_task*/
  stg_taps_file        taps = load_taps();
  longint              lock_time;
  longint              start;
  longint              converged_at;
  longint              delay = 0;
  longint              convergence[2];
  set_t                first_set;
  logic         [31:0] status;
  if (!needs(variant)) return;
  watchdog_limit = 3 * T_ACQ + 2 * (ADAPT_BUDGET + ADAPT_SETTLE + 3 * prbs_blocks()) + 30000;
  acquire_at(taps, taps.pi_code, ppm, lock_time);
  ctrl_write(CTRL_HOLD, hold_word(cursor_holds(taps.main), 1'b0, 1'b0));

  for (int phase = 0; phase < 2; phase++) begin
    bit     cursor_only = (phase == 1);
    string  label = $sformatf("%s at %0.0f ppm, loop mode", cursor_only ? "a cursor-only FFE" :
                              "the preset taps", ppm);
    logic   [31:0] cdr;
    logic   [31:0] freq;
    logic   [31:0] agc;
    longint captured;
    sink.armed = 1'b0;
    irq_clear(32'h7f);

    // The preset start only clears the freeze. The cursor-only start loads the taps and the
    // tracking gear in one commit, because the acquisition gear would start an escape ramp on the
    // closed eye of a cursor-only FFE and move the phase away from it.
    if (!cursor_only) begin
      first_set = model.sets[model.work_tag];
      start_adapt(adapt_step("mu_ffe"), adapt_step("mu_level"), adapt_step("mu_fb"), 0, start);
    end else begin
      int coefficients[$];
      int bank = free_bank();
      for (int tap = 0; tap < taps.taps; tap++)
        coefficients.push_back((tap == taps.main) ? taps.coefficients[tap] : 0);
      write_coef(bank, coefficients, taps.feedback, taps.levels);
      write_tracking_gear(bank);
      commit_ok(groups(1, 0, 0, 1, 0), bank);
      start = last_flip_edge;
      first_set = model.flip_set;
    end
    learning_curve(start, label, first_set, 1'b1, converged_at);
    convergence[phase] = converged_at;

    sink.clear_counts();
    sink.armed = 1'b1;
    run_blocks(prbs_blocks());
    check_sink($sformatf("PRBS31 after adaptation from %s", label));
    if (phase == 0) delay = sink.delay;
    expect_that(sink.delay == delay, $sformatf(
                "%s: sink delay %0d, %0d after the first adaptation", label, sink.delay, delay));

    checked_snapshot(cdr, freq, agc, captured);
    reg_read(REG_IRQ_STATUS, status);
    $display("%s: lock %s during adaptation, lock %0d at the end, f %0.4f codes per cycle", label,
             irq_bit(status, EV_LOL) ? "fell" : "held", cdr[8], real'(signed'(freq)) / 65536.0);
  end
  $display("loop mode at %0.0f ppm: lock after %0d cycles, converged after %0d (preset) and %0d (cursor-only) cycles",
           ppm, lock_time, convergence[0], convergence[1]);
  expect_that(model.adapt.writes > 0, "the engine wrote updates");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// BOUNDS

// Largest steps inside tight bounds with leakage, then a level range with level_min > level_max
task automatic test_adapt_bounds(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  longint       start;
  int           low;
  int           high;
  if (!needs(variant)) return;
  watchdog_limit = 40000;
  power_on();
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  source = SOURCE_CHANNEL;
  configure_adapt(taps, 1'b0);
  ctrl_write(CTRL_BOUND, bound_word(20, 6, 20, 40));
  start_adapt(0, 0, 0, 4, start);
  wait_cycles(4000);
  $display("tight bounds: %0d writes, %0d at a bound, %s", model.adapt.writes, model.bound_hits,
           coefficient_list(model.sets[model.work_tag]));
  expect_that(model.bound_hits > 0, "a bound acted");
  for (int position = 0; position < ADAPT_COUNT; position++) begin
    int select = adapt_select(VARIANT, position);
    int value = working_coefficient(select);
    if (adapt_held(model.sets[model.work_tag].ctrl, select)) continue;
    adapt_bounds(model.sets[model.work_tag].ctrl, select, low, high);
    expect_that(value >= low && value <= high, $sformatf(
                "select %0d at %0d outside [%0d, %0d]", select, value, low, high));
  end

  // level_min above level_max writes the upper end of each level range
  ctrl_write(CTRL_BOUND, bound_word(20, 6, 60, 40));
  commit_ok(groups(0, 0, 0, 0, 1), free_bank());
  wait_cycles(2000);
  $display("level_min 60 above level_max 40: %s", coefficient_list(model.sets[model.work_tag]));
  for (int level = 0; level < 4; level++) begin
    adapt_bounds(model.sets[model.work_tag].ctrl, int'(UPD_LEVEL0) + level, low, high);
    expect_that(working_coefficient(int'(UPD_LEVEL0) + level) == high, $sformatf(
                "level %0d at %0d, expected %0d", level, working_coefficient(int'(UPD_LEVEL0) + level),
                high));
  end
  expect_that(model.bound_checks > 0, "written values checked against their bounds");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// UPDATE AGAINST A FLIP

// Position visited on edge U when every block until then is a valid slicer block
function automatic int visit_position(longint update_edge);
  return int'((longint'(model.adapt.pointer) + update_edge - model.index) % ADAPT_COUNT);
endfunction

// Only one tap adapts, with a large step, so a write that lands in the wrong set shows in the data.
// Before each COEF commit the round robin is shifted with a run of dropped blocks so that the
// tap's update is on the port in the cycle ending one edge before, on and one edge after the flip.
task automatic test_adapt_flip(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  int           tap = taps.main + 1;
  longint       start;
  int           offsets        [3] = '{-1, 0, 1};
  logic         [NT_MAX-1:0] holds = '0;
  if (!needs(variant)) return;
  watchdog_limit = 40000;
  power_on();
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  source = SOURCE_CHANNEL;
  configure_adapt(taps, 1'b0);
  for (int other = 0; other < NT; other++) holds[other] = (other != tap);
  ctrl_write(CTRL_HOLD, hold_word(holds, 1'b1, 1'b1));
  ctrl_write(CTRL_BOUND, bound_word(abs_value(taps.coefficients[tap]) + 24, 127, 8, 120));
  start_adapt(0, 8, 8, 0, start);
  wait_cycles(600);
  model.adapt_logging = 1'b1;

  foreach (offsets[case_index]) begin
    int            bank = free_bank();
    int            committed = taps.coefficients[tap] + 6 * (case_index + 1);
    int            coefficients[$];
    longint        flip_at;
    int            shift;
    int            drops;
    bit            found = 1'b0;
    adapt_outcome_e expected;
    for (int other = 0; other < taps.taps; other++)
      coefficients.push_back((other == tap) ? committed : taps.coefficients[other]);
    write_coef(bank, coefficients, taps.feedback, taps.levels);

    // Early in an epoch, so that the commit flips at its end
    while (model.index % EPOCH_CYCLES != 16) wait_cycles(1);
    flip_at = model.index - 16 + EPOCH_CYCLES - 1;
    shift = (visit_position(flip_at + offsets[case_index]) - tap + ADAPT_COUNT) % ADAPT_COUNT;
    if (shift != 0 && shift < 2 * SPAN + 2) shift += ADAPT_COUNT;
    drops = (shift == 0) ? 0 : shift - 2 * SPAN - 1;
    for (int drop = 0; drop < drops; drop++) begin
      drop_next = 1'b1;
      wait_cycles(1);
    end
    model.adapt_log.delete();
    commit_ok(groups(1, 0, 0, 0, 0), bank);
    expect_that(model.flip_edge == flip_at, $sformatf(
                "flip on edge %0d, planned %0d", model.flip_edge, flip_at));

    // The outcome the specification gives for each edge
    case (offsets[case_index])
      -1: expected = ADAPT_WRITTEN;
      0: expected = ADAPT_DROPPED_FLIP;
      default: expected = ADAPT_DROPPED_TAG;
    endcase
    foreach (model.adapt_log[entry]) begin
      if (model.adapt_log[entry].select != tap) continue;
      if (model.adapt_log[entry].at_edge != model.flip_edge + offsets[case_index]) continue;
      found = 1'b1;
      expect_that(model.adapt_log[entry].outcome == expected, $sformatf(
                  "update of tap %0d on flip edge F + (%0d): outcome %s, expected %s",
                  tap,
                  offsets[case_index],
                  model.adapt_log[entry].outcome.name(),
                  expected.name()
                  ));
    end
    expect_that(found, $sformatf(
                "an update of tap %0d on flip edge F + (%0d) (%0d drops)", tap, offsets[case_index],
                drops));
    expect_that(adapt_coefficient(model.flip_set, tap) == committed, $sformatf(
                "tap %0d of the new set %0d, committed %0d",
                tap,
                adapt_coefficient(model.flip_set, tap),
                committed
                ));
    $display("update of tap %0d on flip edge F + (%0d): %0d drops before the commit, %s, new set %0d",
             tap, offsets[case_index], drops, found ? expected.name() : "not seen",
             adapt_coefficient(model.flip_set, tap));
    wait_cycles(400);
  end
  model.adapt_logging = 1'b0;
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// TAP COUNT CHANGES

// Lowers and raises the tap count after convergence; re-enabled taps start from zero and the
// errors of the next 1,000 cycles stay within twice the steady state
task automatic test_adapt_shape(variant_e variant);
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  int           fewer = (VARIANT == VARIANT_LR) ? 12 : 4;
  longint       start;
  adapt_stats_t steady;
  adapt_stats_t lowered;
  adapt_stats_t raised;
  longint       allowed;
  if (!needs(variant)) return;
  watchdog_limit = ADAPT_BUDGET + 30000;
  power_on();
  make_channel(taps, PATTERN_PRBS31, 1'b0);
  source = SOURCE_CHANNEL;
  configure_adapt(taps, 1'b0);
  start_adapt(8, 8, 8, 0, start);
  sink.armed = 1'b1;
  wait_cycles(ADAPT_BUDGET / 2);

  // Steady state over four blocks of 1,000 cycles
  measure_errors(4000, steady);
  $display("steady state: mean |e| %0.3f, %0d symbol errors in 4,000 cycles", mean_error(steady),
           steady.symbol_errors);

  write_shape(free_bank(), fewer, taps.main);
  commit_ok(groups(0, 1, 0, 0, 0), free_bank());
  measure_errors(1000, lowered);
  for (int tap = fewer; tap < taps.taps; tap++)
    expect_that(working_coefficient(tap) == 0, $sformatf(
                "tap %0d at %0d with %0d taps enabled", tap, working_coefficient(tap), fewer));
  $display("%0d taps: mean |e| %0.3f, %0d symbol errors in 1,000 cycles, %s", fewer, mean_error(
           lowered), lowered.symbol_errors, coefficient_list(model.sets[model.work_tag]));

  write_shape(free_bank(), taps.taps, taps.main);
  commit_ok(groups(0, 1, 0, 0, 0), free_bank());
  for (int tap = fewer; tap < taps.taps; tap++)
    expect_that(adapt_coefficient(model.flip_set, tap) == 0, $sformatf(
                "re-enabled tap %0d starts at %0d", tap, adapt_coefficient(model.flip_set, tap)));
  measure_errors(1000, raised);
  allowed = 2 * ((steady.symbol_errors + 3) / 4);
  $display("%0d taps again: mean |e| %0.3f, %0d symbol errors in 1,000 cycles (steady %0.3f, %0d per 1,000)",
           taps.taps, mean_error(raised), raised.symbol_errors, mean_error(steady),
           (steady.symbol_errors + 3) / 4);
  expect_that(mean_error(raised) <= 2.0 * mean_error(steady), $sformatf(
              "mean |e| %0.3f after the taps return, steady %0.3f", mean_error(raised), mean_error(
              steady)));
  expect_that(raised.symbol_errors <= allowed, $sformatf(
              "%0d symbol errors in 1,000 cycles after the taps return, at most %0d",
              raised.symbol_errors,
              allowed
              ));
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// DISPATCH

task automatic run_adapt_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "adapt_preset_sr": test_adapt_converge(VARIANT_SR, 1'b0);
    "adapt_cursor_sr": test_adapt_converge(VARIANT_SR, 1'b1);
    "adapt_bounds_sr": test_adapt_bounds(VARIANT_SR);
    "adapt_flip_sr": test_adapt_flip(VARIANT_SR);
    "adapt_shape_sr": test_adapt_shape(VARIANT_SR);
    "adapt_preset_lr": test_adapt_converge(VARIANT_LR, 1'b0);
    "adapt_cursor_lr": test_adapt_converge(VARIANT_LR, 1'b1);
    "adapt_bounds_lr": test_adapt_bounds(VARIANT_LR);
    "adapt_flip_lr": test_adapt_flip(VARIANT_LR);
    "adapt_shape_lr": test_adapt_shape(VARIANT_LR);
    "adapt_loop_sr_0ppm": test_adapt_loop(VARIANT_SR, 0.0);
    "adapt_loop_sr_p200ppm": test_adapt_loop(VARIANT_SR, 200.0);
    "adapt_loop_sr_m200ppm": test_adapt_loop(VARIANT_SR, -200.0);
    "adapt_loop_lr_0ppm": test_adapt_loop(VARIANT_LR, 0.0);
    "adapt_loop_lr_p200ppm": test_adapt_loop(VARIANT_LR, 200.0);
    "adapt_loop_lr_m200ppm": test_adapt_loop(VARIANT_LR, -200.0);
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
