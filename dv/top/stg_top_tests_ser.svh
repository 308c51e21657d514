// SYMBOL ERROR RATE

localparam int SER_DUMP_LEAD = 64;  // blocks dumped before the sink is armed
localparam int SER_DUMP_TAIL = 4;  // blocks dumped after the last counted block

stg_sample_dump #(LANES) ser_dump;
string ser_dump_path;
bit ser_dump_on = 1'b0;
bit ser_dump_due = 1'b0;  // the block driven at the last falling edge goes to the dump
longint ser_dump_first = 0;  // transmit number of the first dumped level index

bit ser_counting = 1'b0;
longint ser_symbols_seen = 0;
longint ser_first_counted = -1;  // transmit number of the first counted symbol
longint ser_last_counted = -1;
longint ser_counted_blocks = 0;
bit ser_adapted = 1'b0;  // the RTL taps were adapted, so the model fits its own
set_t ser_start_set;  // working set of the model, and so of the RTL, when the count starts

// The dump takes the block after the edge that drove it, so the driving order is untouched
always @(negedge clk_dsp) ser_dump_due = ser_dump_on;

always @(posedge clk_dsp) begin
  if (ser_dump_due) ser_dump.put(adc_data, adc_slice, adc_valid);
  if (ser_counting) ser_count_block();
end

// Every counted block must follow the previous one at the sink's delay
function automatic void ser_count_block();
  longint output_first;
  if (sink.symbols == ser_symbols_seen) return;
  ser_symbols_seen = sink.symbols;
  output_first = (sink.cycles - 1) * LANES - sink.delay;
  if (ser_first_counted < 0) ser_first_counted = output_first;
  else if (output_first != ser_last_counted + 1)
    fail($sformatf(
         "counted block at transmit symbol %0d does not follow %0d", output_first, ser_last_counted));
  ser_last_counted = output_first + LANES - 1;
  ser_counted_blocks++;
endfunction

// Transmitter and channel of the LR taps file (or of +pulse) with the run's noise, frequency
// offset and jitter
task automatic ser_channel(stg_taps_file taps);
  /*verilator no_inline_task*/
  real value;
  tx = new(PATTERN_PRBS31, seed, 1'b0);
  tx.set_fir(taps.tx_fir, taps.tx_main);
  channel = new(tx, pulse_table(1'b0), seed + 1);
  if ($value$plusargs("noise_rms=%f", value)) channel.noise_rms = value;
  if ($value$plusargs("ppm=%f", value)) channel.ppm = value;
  if ($value$plusargs("sj_ui=%f", value)) channel.sj_amplitude = value;
  if ($value$plusargs("sj_freq=%f", value)) channel.sj_frequency = value;
  pi = new(PI_LATENCY);
  adc = new(channel, pi, seed + 2);
  sink = new(tx);
  sink.armed = 1'b0;
  sink.report_errors = 1'b0;
endtask

// Counts the symbols, dumping the samples from a lead before the first counted block. Given
// count_from, the sink aligns during the lead and the count starts on that cycle.
task automatic ser_measure(longint symbols, longint count_from = -1);
  /*verilator no_inline_task*/
  longint blocks = (symbols + LANES - 1) / LANES;
  longint limit;
  if (count_from >= 0)
    expect_that(cycle <= count_from - SER_DUMP_LEAD, $sformatf(
                "dump lead of %0d cycles fits before the count at cycle %0d (now %0d)",
                SER_DUMP_LEAD,
                count_from,
                cycle
                ));
  ser_dump = new(ser_dump_path, tx, adc);
  ser_dump_first = tx.count;
  ser_dump_on = 1'b1;

  if (count_from < 0) begin
    wait_cycles(SER_DUMP_LEAD);
    ser_symbols_seen = sink.symbols;
    ser_counting = 1'b1;
    sink.armed = 1'b1;
  end else begin
    sink.armed = 1'b1;
    while (cycle < count_from) wait_cycles(1);
    expect_that(sink.aligned, $sformatf("PCS sink aligned before the count at cycle %0d", cycle));
    sink.clear_counts();
    ser_symbols_seen = 0;
    ser_counting = 1'b1;
    ser_start_set = model.sets[model.work_tag];
  end
  limit = cycle + blocks + 4 * longint'(sink.max_search_blocks);
  while (sink.symbols < blocks * LANES && !sink.gave_up && cycle < limit) wait_cycles(1);
  sink.armed = 1'b0;
  wait_cycles(SER_DUMP_TAIL);
  ser_dump_on = 1'b0;
  @(negedge clk_dsp);
  ser_dump.close();
  ser_counting = 1'b0;
endtask

// The dump gets the counted range and the bench's count for the comparison script
task automatic ser_report();
  /*verilator no_inline_task*/
  int file;
  expect_that(sink.aligned, $sformatf(
              "PCS sink aligned (%0d valid blocks searched)", sink.searched_blocks));
  expect_that(sink.slips == 0, $sformatf("%0d symbol slips", sink.slips));
  expect_that(sink.symbols == ser_counted_blocks * LANES &&
                  ser_last_counted - ser_first_counted + 1 == sink.symbols,
              $sformatf(
              "counted range %0d to %0d matches %0d symbols",
              ser_first_counted,
              ser_last_counted,
              sink.symbols
              ));
  expect_that(ser_first_counted >= ser_dump_first, $sformatf(
              "first counted symbol %0d follows the dump start %0d",
              ser_first_counted,
              ser_dump_first
              ));

  file = $fopen(ser_dump_path, "a");
  if (file == 0) begin
    fail($sformatf("cannot append to sample dump %s", ser_dump_path));
    return;
  end
  $fdisplay(file, "rtl_first %0d", ser_first_counted - ser_dump_first);
  $fdisplay(file, "rtl_symbols %0d", sink.symbols);
  $fdisplay(file, "rtl_errors %0d", sink.symbol_errors);
  if (ser_adapted) $fdisplay(file, "rtl_adapted 1");
  if (model_on) begin
    ser_set_line(file, "rtl_set_start", ser_start_set);
    ser_set_line(file, "rtl_set_end", model.sets[model.work_tag]);
  end
  $fdisplay(file, "rtl_flagged %0d %0d %0d", sink.flagged, sink.flagged_wrong,
            sink.unflagged_wrong);
  $fclose(file);
  $display("SER_RTL %0d %0d", sink.symbol_errors, sink.symbols);
endtask

// The coefficients of a set for the study of the ratio: tap count, main cursor, feedback tap,
// the four levels and the taps
function automatic void ser_set_line(int file, string key, set_t set);
  $fwrite(file, "%s %0d %0d %0d", key, set.shape.ntaps, set.shape.main,
          int'(set.coef.feedback));
  for (int level = 0; level < 4; level++) $fwrite(file, " %0d", int'(set.coef.level[level]));
  for (int tap = 0; tap < NT_MAX; tap++) $fwrite(file, " %0d", int'(set.coef.ffe[tap]));
  $fwrite(file, "\n");
endfunction

// Sign-sign LMS from the file's taps with the default steps, the main and first precursor held
task automatic ser_adapt(stg_taps_file taps, int cycles);
  /*verilator no_inline_task*/
  logic [NT_MAX-1:0] holds = '0;
  holds[taps.main] = 1'b1;
  if (taps.main > 0) holds[taps.main-1] = 1'b1;
  ctrl_write(CTRL_HOLD, {6'b0, 1'b0, 1'b0, holds});
  ctrl_write(CTRL_ADAPT, {4'b0, 4'd0, 4'b0, 4'd8, 4'd8, 4'd8, 7'b0, 1'b0});
  commit_ok(groups(0, 0, 0, 0, 1), 0);
  wait_cycles(cycles);
endtask

// Reliability threshold of a study run in bank 0, the reset value unless +rel_thr gives another
task automatic ser_study_rel_thr();
  /*verilator no_inline_task*/
  coef_grp_t coef = bank_default(VARIANT).coef;
  int rel_thr;
  if (!$value$plusargs("rel_thr=%d", rel_thr)) return;
  bank_write(0, BANK_THRESH, {16'b0, coef.slicer_margin, 8'(rel_thr)});
  $display("study: mlse_rel_thr %0d", rel_thr);
endtask

// LR symbol error rate on PRBS31 with MLSE on, at a fixed phase or in loop mode, scored
// against the floating-point model on the same dumped samples
task automatic test_ser();
  /*verilator no_inline_task*/
  stg_taps_file taps = load_taps();
  longint symbols;
  int acquire_cycles;
  int adapt_cycles;
  int result;
  if (!needs(VARIANT_LR)) return;
  if (!$value$plusargs("symbols=%d", symbols)) symbols = 2000000;
  if (!$value$plusargs("acquire_cycles=%d", acquire_cycles)) acquire_cycles = 16384;
  if (!$value$plusargs("dump=%s", ser_dump_path)) ser_dump_path = "ser_lr_dump.txt";
  if (!$value$plusargs("adapt_cycles=%d", adapt_cycles)) adapt_cycles = 24576;
  if (!$test$plusargs("adapt")) adapt_cycles = 0;
  ser_adapted = $test$plusargs("adapt");
  watchdog_limit = 3 * (symbols / LANES) + acquire_cycles + adapt_cycles + 40000;

  // The floating-point model scores this run instead of the reference model
  power_on();
  model_on = 1'b0;
  loop_updates.delete();
  ser_channel(taps);
  source = SOURCE_CHANNEL;

  write_coef(0, taps.coefficients, taps.feedback, taps.levels);
  write_shape(0, taps.taps, taps.main);
  bank_write(0, BANK_MLSE, 32'h1);
  ser_study_rel_thr();
  ctrl_write(CTRL_CDR, cdr_word(1'b1, taps.pi_code));
  commit_ok(groups(1, 1, 1, 0, 1), 0);
  settle_manual(taps.pi_code);
  if ($test$plusargs("loop")) begin
    ctrl_write(CTRL_CDR, cdr_word(1'b0, taps.pi_code));
    commit_ok(groups(0, 0, 0, 0, 1), 0);
    wait_cycles(acquire_cycles);
  end
  if ($test$plusargs("adapt")) ser_adapt(taps, adapt_cycles);

  ser_measure(symbols);
  ser_report();
  if ($test$plusargs("compare") && failures == 0) begin
    result = $system({"python3 dv/scripts/ser_compare.py ", ser_dump_path});
    expect_that(result == 0, "symbol error rate within the limit of the floating-point model");
  end
endtask
