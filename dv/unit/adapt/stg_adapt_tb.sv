// Unit testbench of the adaptation engine against a bench model written from the specification.
module stg_adapt_tb;
  import stg_pkg::*;

  parameter int unsigned LANES = 16;
  parameter variant_e VARIANT = VARIANT_LR;

  localparam int NT = int'(ntaps(VARIANT));
  localparam int NC = NT + 5;
  localparam int OBS_FIRST = LANES / 2 - 8;  // first of the observation lanes
  localparam int SPAN = int'(ffe_span(VARIANT, LANES));
  localparam int SLICER_DELAY = int'(lat_ffe(VARIANT, LANES)) + 3;  // trim output to slicer output
  localparam int FRAC = 15;
  localparam int ONE = 1 << FRAC;
  localparam int HALF = ONE / 2;  // fraction after reset and flips
  localparam int DRAIN = 40;  // cycles between flips, longer than any block's pass

  // DUT

  logic clk_dsp;
  logic rst_dsp_n;
  logic adapt_run;
  logic flip;
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(SAMPLE_W)
  ) trim_blk ();
  stg_dec_if #(.LANES(LANES)) slc_dec ();
  stg_set_if sets ();
  stg_upd_if upd ();

  stg_adapt #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) dut (
      .clk_dsp  (clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .adapt_run(adapt_run),
      .flip     (flip),
      .trim_blk (trim_blk),
      .slc_dec  (slc_dec),
      .sets     (sets),
      .upd      (upd)
  );

  initial begin
    clk_dsp = 1'b0;
    forever #5 clk_dsp = !clk_dsp;
  end

  // TEST KNOBS
  string test_name;
  int cycles;
  int flip_gap_max;  // cycles between flips beyond DRAIN
  int tight_bounds;  // percent of sets with bounds near the coefficients
  int freeze_rate;  // percent of sets frozen
  int hold_rate;  // percent of holds set
  int leak_rate;  // percent of sets with leakage
  int run_low_rate;  // percent of cycles with adapt_run low
  int drop_rate;  // percent of invalid trim blocks

  // BENCH STATE
  set_t set_m[2];
  bit work_tag;
  longint cycle;
  longint last_flip;
  longint next_flip;
  bit flip_pending;
  int trim_block;  // index of the next trim block
  int samples[int];  // trimmed sample by absolute index
  bit trim_valid[int];
  bit trim_tag[int];
  int slc_block;
  int slc_sym[int][];
  int slc_err[int][];
  int frac_m[NC];
  int pointer;

  typedef struct {
    bit write;
    bit tag;
    int position;
    int select;
    int value;
    int frac;
    int block;
  } expect_t;

  expect_t due[$];  // update expected on the port in order, one per slicer cycle
  int failures;
  string first_failure;

  // Coverage of the cases the tests must reach
  int n_written;
  int n_checked;
  int n_before_flip;
  int n_on_flip;
  int n_after_old;
  int n_after_new;
  int n_clamped;
  int n_zeroed;
  int n_held;
  int n_frozen;
  int n_leaked;

  function automatic void fail(string reason);
    failures++;
    if (failures == 1) first_failure = reason;
    if (failures <= 10) $display("[%0d] check failed: %s", cycle, reason);
  endfunction

  // MODEL OF THE SPECIFICATION

  function automatic int sgn(int value);
    return (value < 0) ? -1 : 1;
  endfunction

  function automatic int nominal(int level);
    return 2 * level - 3;
  endfunction

  function automatic int select_of(int position);
    if (position < NT) return position;
    if (position == NT) return UPD_FB;
    return UPD_LEVEL0 + position - NT - 1;
  endfunction

  function automatic int coefficient(set_t set, int position);
    if (position < NT) return int'(set.coef.ffe[position]);
    if (position == NT) return int'(set.coef.feedback);
    return int'(set.coef.level[position-NT-1]);
  endfunction

  // Update of the valid slicer block b from the set it names
  function automatic expect_t predict(int block, bit tag, bit run);
    expect_t e;
    set_t set = set_m[tag];
    int position = pointer;
    int main = int'(set.shape.main);
    int count = int'(set.shape.ntaps);
    int g = 0;
    int mu;
    int low;
    int high;
    bit held;
    bit negate = 0;
    longint acc;
    longint step;
    longint clamped;
    e.block = block;
    e.tag = tag;
    e.position = position;
    e.select = select_of(position);
    if (position < NT) begin
      for (int k = OBS_FIRST; k < OBS_FIRST + 16; k++)
        g += sgn(slc_err[block][k]) * sgn(samples[block*LANES+k+main-position]);
      mu = int'(set.ctrl.mu_ffe);
      high = int'(set.ctrl.bound_tap);
      low = -high;
      held = set.ctrl.hold_tap[position] && position < count;
      negate = 1;
    end else if (position == NT) begin
      for (int k = OBS_FIRST; k < OBS_FIRST + 16; k++) begin
        int previous = (k == 0) ? slc_sym[block-1][LANES-1] : slc_sym[block][k-1];
        g += sgn(slc_err[block][k]) * nominal(previous);
      end
      mu = int'(set.ctrl.mu_fb);
      high = int'(set.ctrl.bound_fb);
      low = -high;
      held = set.ctrl.hold_fb;
    end else begin
      int level = position - NT - 1;
      for (int k = OBS_FIRST; k < OBS_FIRST + 16; k++)
        if (slc_sym[block][k] == level) g += sgn(slc_err[block][k]);
      mu = int'(set.ctrl.mu_level);
      if (level >= 2) begin
        low  = int'(set.ctrl.level_min);
        high = int'(set.ctrl.level_max);
      end else begin
        low  = -int'(set.ctrl.level_max);
        high = -int'(set.ctrl.level_min);
      end
      held = set.ctrl.hold_level;
    end
    e.write = run && !set.ctrl.adapt_freeze && !held;
    if (run && !set.ctrl.adapt_freeze && held) n_held++;
    if (run && set.ctrl.adapt_freeze) n_frozen++;

    acc = longint'(coefficient(set, position)) * ONE + longint'(frac_m[position]);
    if (set.ctrl.leak != 0) begin
      acc = acc - (acc >>> (16 - int'(set.ctrl.leak)));
      if (e.write) n_leaked++;
    end
    step = longint'(g) * (longint'(1) << (FRAC - mu));
    acc = negate ? acc - step : acc + step;
    clamped = acc;
    if (clamped < longint'(low) * ONE) clamped = longint'(low) * ONE;
    if (clamped > longint'(high) * ONE) clamped = longint'(high) * ONE;
    if (clamped != acc && e.write) n_clamped++;
    if (position < NT && position >= count) begin
      clamped = 0;
      if (e.write) n_zeroed++;
    end
    e.value = int'(clamped >>> FRAC);
    e.frac = int'(clamped - longint'(e.value) * ONE);
    return e;
  endfunction

  // RANDOM CONFIGURATION

  // $urandom_range works on unsigned values, so negative ranges are offset
  function automatic int pick(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(int percent);
    return pick(0, 99) < percent;
  endfunction

  function automatic void random_coef(ref set_t set);
    for (int tap = 0; tap < NT_MAX; tap++) set.coef.ffe[tap] = coef_t'(pick(-256, 255));
    set.coef.feedback = fb_t'(pick(-128, 127));
    set.coef.level[0] = level_t'(pick(-128, -1));
    set.coef.level[1] = level_t'(pick(-80, 0));
    set.coef.level[2] = level_t'(pick(0, 80));
    set.coef.level[3] = level_t'(pick(1, 127));
  endfunction

  function automatic void random_shape(ref set_t set);
    set.shape.ntaps = 5'(chance(70) ? NT : pick(1, NT));
    set.shape.main = 5'(pick(0, NT - 1));
  endfunction

  function automatic void random_ctrl(ref set_t set);
    set.ctrl.adapt_freeze = chance(freeze_rate);
    set.ctrl.mu_ffe = 4'(pick(0, 15));
    set.ctrl.mu_fb = 4'(pick(0, 15));
    set.ctrl.mu_level = 4'(pick(0, 15));
    set.ctrl.leak = chance(leak_rate) ? 4'(pick(1, 15)) : 4'd0;
    for (int tap = 0; tap < NT_MAX; tap++) set.ctrl.hold_tap[tap] = chance(hold_rate);
    set.ctrl.hold_fb = chance(hold_rate);
    set.ctrl.hold_level = chance(hold_rate);
    if (chance(tight_bounds)) begin
      set.ctrl.bound_tap = 8'(pick(0, 40));
      set.ctrl.bound_fb = 7'(pick(0, 30));
      set.ctrl.level_min = 7'(pick(10, 40));
      set.ctrl.level_max = 7'(pick(30, 70));
    end else begin
      set.ctrl.bound_tap = 8'(pick(100, 255));
      set.ctrl.bound_fb = 7'(pick(60, 127));
      set.ctrl.level_min = 7'(pick(0, 10));
      set.ctrl.level_max = 7'(pick(100, 127));
    end
  endfunction

  // CYCLE ENGINE
  // Inputs are driven on the falling edge; the rising edge applies updates and flips.

  function automatic bit slicer_valid(int block);
    for (int other = block - 1 - SPAN; other <= block + SPAN; other++)
    if (!trim_valid.exists(other) || !trim_valid[other]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drive_cycle();
    expect_t e;
    bit run;
    int block;

    // Trim block
    trim_valid[trim_block] = !chance(drop_rate);
    trim_tag[trim_block] = work_tag;
    trim_blk.valid <= trim_valid[trim_block];
    trim_blk.tag <= work_tag;
    for (int lane = 0; lane < LANES; lane++) begin
      int value = 0;
      if (trim_valid[trim_block]) value = chance(5) ? 0 : pick(-128, 127);
      samples[trim_block*LANES+lane] = value;
      trim_blk.data[lane] <= SAMPLE_W'(value);
    end
    for (int lane = 0; lane < LANES; lane++) samples.delete((trim_block - 20) * LANES + lane);
    trim_block++;

    // Slicer block, SLICER_DELAY cycles behind the trim block of the same index
    block = trim_block - 1 - SLICER_DELAY;
    slc_sym[block] = new[LANES];
    slc_err[block] = new[LANES];
    for (int lane = 0; lane < LANES; lane++) begin
      slc_sym[block][lane] = pick(0, 3);
      slc_err[block][lane] = chance(10) ? 0 : pick(-128, 127);
      slc_dec.sym[lane] <= sym_t'(slc_sym[block][lane]);
      slc_dec.err[lane] <= err_t'(slc_err[block][lane]);
      slc_dec.flag[lane] <= 1'b0;
      slc_dec.rail[lane] <= 1'b0;
    end
    slc_dec.feedback <= '0;
    slc_dec.valid <= block >= 0 && slicer_valid(block);
    slc_dec.tag <= trim_tag.exists(block) ? trim_tag[block] : 1'b0;
    run = !chance(run_low_rate);
    adapt_run <= run;

    if (block >= 0 && slicer_valid(block)) begin
      e = predict(block, trim_tag[block], run);
      pointer = (pointer + 1) % NC;
    end else begin
      e.write = 1'b0;
      e.block = block;
    end
    due.push_back(e);
    slc_sym.delete(block - 2);
    slc_err.delete(block - 2);

  endtask

  // The port holds the update of the slicer block driven two cycles earlier. Whether the
  // coming edge accepts it is decided here, exactly as the commit controller does.
  bit accept_pending;
  expect_t accept_update;

  task automatic check_port();
    expect_t e;
    accept_pending = 1'b0;
    if (due.size() < LAT_ADAPT) return;
    e = due.pop_front();
    n_checked++;
    if (upd.valid !== e.write) begin
      fail($sformatf("block %0d: update valid %b, expected %b", e.block, upd.valid, e.write));
      return;
    end
    if (!e.write) return;
    n_written++;
    if (upd.tag !== e.tag || int'(upd.sel) != e.select || int'(upd.value) != e.value)
      fail($sformatf(
           "block %0d: update tag %0d sel %0d value %0d, expected tag %0d sel %0d value %0d",
           e.block,
           upd.tag,
           upd.sel,
           upd.value,
           e.tag,
           e.select,
           e.value
           ));
    if (flip_pending) begin
      n_on_flip++;
    end else if (e.tag != work_tag) begin
      n_after_old++;
    end else begin
      if (cycle + 1 == next_flip) n_before_flip++;
      if (cycle - last_flip < 2 * SLICER_DELAY + 8) n_after_new++;
      accept_pending = 1'b1;
      accept_update = e;
    end
  endtask

  function automatic void write_working(int select, int value);
    if (select < NT) set_m[work_tag].coef.ffe[select] = coef_t'(value);
    else if (select == UPD_FB) set_m[work_tag].coef.feedback = fb_t'(value);
    else set_m[work_tag].coef.level[select-UPD_LEVEL0] = level_t'(value);
  endfunction

  // The flip merges fresh groups into the free set, which then becomes the working set
  function automatic void do_flip();
    set_t fresh = set_m[work_tag];
    if (chance(50)) random_coef(fresh);
    if (chance(40)) random_shape(fresh);
    if (chance(80)) random_ctrl(fresh);
    set_m[!work_tag] = fresh;
    work_tag = !work_tag;
    foreach (frac_m[i]) frac_m[i] = HALF;
    last_flip = cycle;
    next_flip = cycle + DRAIN + pick(0, flip_gap_max);
  endfunction

  always @(negedge clk_dsp) begin
    if (rst_dsp_n) begin
      // What the last rising edge did: the accepted update, then the flip
      if (accept_pending) begin
        frac_m[accept_update.position] = accept_update.frac;
        write_working(accept_update.select, accept_update.value);
      end
      if (flip_pending) do_flip();

      // This cycle
      cycle++;
      flip_pending = cycle == next_flip;
      flip <= flip_pending;
      check_port();
      drive_cycle();
      sets.set0 <= set_m[0];
      sets.set1 <= set_m[1];
      sets.work_tag <= work_tag;
    end
  end

  // RUN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    cycles = 20000;
    flip_gap_max = 200;
    tight_bounds = 30;
    freeze_rate = 10;
    hold_rate = 20;
    leak_rate = 30;
    run_low_rate = 5;
    drop_rate = 2;
    case (test_name)
      "random": ;
      "flips": begin
        flip_gap_max = 8;
        freeze_rate = 0;
        hold_rate = 5;
      end
      "rails": begin
        tight_bounds = 90;
        leak_rate = 60;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    set_m[0] = set_default(VARIANT);
    random_ctrl(set_m[0]);
    set_m[0].ctrl.adapt_freeze = 1'b0;
    set_m[1] = set_m[0];
    work_tag = 1'b0;
    cycle = 0;
    last_flip = -1000;
    next_flip = DRAIN + 20;
    flip_pending = 1'b0;
    trim_block = 0;
    pointer = 0;
    foreach (frac_m[i]) frac_m[i] = HALF;
    failures = 0;
    accept_pending = 1'b0;

    rst_dsp_n = 1'b0;
    adapt_run = 1'b0;
    flip = 1'b0;
    trim_blk.valid = 1'b0;
    trim_blk.tag = 1'b0;
    trim_blk.data = '0;
    slc_dec.valid = 1'b0;
    slc_dec.tag = 1'b0;
    slc_dec.sym = '0;
    slc_dec.err = '0;
    slc_dec.flag = '0;
    slc_dec.rail = '0;
    slc_dec.feedback = '0;
    sets.set0 = set_m[0];
    sets.set1 = set_m[1];
    sets.work_tag = 1'b0;
    repeat (4) @(posedge clk_dsp);
    @(negedge clk_dsp);
    rst_dsp_n = 1'b1;

    wait (cycle >= cycles);
    @(posedge clk_dsp);

    $display(
        "updates: %0d slots checked, %0d written, %0d clamped, %0d zeroed taps, %0d leaked, %0d held, %0d frozen",
        n_checked, n_written, n_clamped, n_zeroed, n_leaked, n_held, n_frozen);
    $display("updates meeting flips: %0d before, %0d on, %0d after with old tag, %0d new tag soon after",
             n_before_flip, n_on_flip, n_after_old, n_after_new);
    if (n_written < cycles / 4) fail($sformatf("only %0d updates written", n_written));
    if (n_clamped == 0 || n_held == 0 || n_leaked == 0 || n_zeroed == 0)
      fail("a case was never reached: clamp, hold, leak or zeroed tap");
    if (test_name == "flips" && (n_before_flip == 0 || n_on_flip == 0 || n_after_old == 0 ||
                                 n_after_new == 0))
      fail("an update-versus-flip case was never reached");
    if (failures == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED: %s", test_name, first_failure);
      $fatal(1, "test failed");
    end
  end

endmodule
