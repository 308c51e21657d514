// Unit testbench of the monitors against a bench-side model of the Monitors section.
module stg_monitor_tb;
  import stg_pkg::*;

  parameter int unsigned LANES = 32;
  parameter variant_e VARIANT = VARIANT_LR;

  localparam int BITS = 2 * LANES;
  localparam int OBS_FIRST = LANES / 2 - 8;  // first of the observation lanes
  localparam int SLICE_DELAY = int'(LAT_TRIM + lat_ffe(VARIANT, LANES));
  localparam int HORIZON = 1 << 20;  // longest test in cycles
  localparam int COUNT_MAX = (1 << HIST_COUNT_W) - 1;
  localparam longint ERRORS_MAX = (longint'(1) << PRBS_ERR_W) - 1;
  localparam longint BITS_MAX = (longint'(1) << PRBS_BITS_W) - 1;
  localparam longint SUM_MAX = (longint'(1) << SNR_SUM_W) - 1;
  localparam int READ_SLACK = 40;  // cycles a deferred hit may wait in the read checks
  localparam int HIST_RESTART_AT = 200;  // cycles into a clear for its reads and its restart
  localparam int HIST_CLEAR_MARGIN = 24;  // cycles kept clear of the end of a clear

  // DUT
  logic clk_dsp;
  logic rst_dsp_n;
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(Y_W)
  ) ffe_blk ();
  stg_dec_if #(.LANES(LANES)) slc_dec ();
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(SYM_W)
  ) bits_blk ();
  stg_set_if sets ();

  logic [             4:0] in_slice;
  logic [        CMDS-1:0] cmd_pulse;
  logic                    hist_rd_req;
  logic [  HIST_BIN_W-1:0] hist_rd_addr;
  logic                    hist_rd_valid;
  logic [HIST_COUNT_W-1:0] hist_rd_data;
  logic [  PRBS_ERR_W-1:0] prbs_errors;
  logic [  PRBS_ERR_W-1:0] prbs_bits_hi;
  logic                    prbs_sync;
  logic [   SNR_SUM_W-1:0] snr_signal;
  logic [   SNR_SUM_W-1:0] snr_error;
  logic                    prbs_event;
  logic                    hist_full_event;

  stg_monitor #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) dut (
      .clk_dsp        (clk_dsp),
      .rst_dsp_n      (rst_dsp_n),
      .ffe_blk        (ffe_blk),
      .in_slice       (in_slice),
      .slc_dec        (slc_dec),
      .bits_blk       (bits_blk),
      .sets           (sets),
      .cmd_pulse      (cmd_pulse),
      .hist_rd_req    (hist_rd_req),
      .hist_rd_addr   (hist_rd_addr),
      .hist_rd_valid  (hist_rd_valid),
      .hist_rd_data   (hist_rd_data),
      .prbs_errors    (prbs_errors),
      .prbs_bits_hi   (prbs_bits_hi),
      .prbs_sync      (prbs_sync),
      .snr_signal     (snr_signal),
      .snr_error      (snr_error),
      .prbs_event     (prbs_event),
      .hist_full_event(hist_full_event)
  );

  initial begin
    clk_dsp = 1'b0;
    forever #5 clk_dsp = !clk_dsp;
  end

  // BENCH STATE
  string     test_name;
  string     failure;
  int        cycle;  // number of the negedge at which the current inputs were driven
  ctrl_grp_t ctrl;

  function automatic void fail(string reason);
    if (failure == "") failure = $sformatf("cycle %0d: %s", cycle, reason);
  endfunction

  // Values the model expects to see at the negedge of a given cycle
  bit            expect_sync      [int];
  longint        expect_errors    [int];
  longint        expect_bits      [int];
  bit            expect_prbs_event[int];
  longint        expect_signal    [int];
  longint        expect_error_sum [int];
  int            prbs_checks;
  int            snr_checks;

  // STIMULUS OF THE CURRENT CYCLE
  bit            ffe_valid;
  int            ffe_y            [];
  int            slice_now;
  bit            bits_valid;
  bit     [ 1:0] bits_now         [];
  bit            run_now;
  bit            stop_now;
  bit            clear_now;
  bit            reset_now;
  bit            read_now;
  int            read_bin_now;
  bit            slc_valid_pipe   [$ ];
  int            slc_y_pipe       [$ ]  [];
  int            slice_pipe       [$ ];

  // PRBS SOURCE
  // b[i] = b[i-length] ^ b[i-tap], bit 0 of the history the newest
  bit     [30:0] source_history;
  int            source_length;
  int            source_tap;

  function automatic void source_start(int poly, longint seed);
    case (poly)
      0: begin
        source_length = 7;
        source_tap = 6;
      end
      1: begin
        source_length = 15;
        source_tap = 14;
      end
      default: begin
        source_length = 31;
        source_tap = 28;
      end
    endcase
    source_history = 31'(seed) | 31'd1;
  endfunction

  function automatic bit source_bit();
    bit fresh;
    fresh = source_history[source_length-1] ^ source_history[source_tap-1];
    source_history = {source_history[29:0], fresh};
    return fresh;
  endfunction

  // PRBS MODEL
  // Written from the PRBS checker rules: sync, generator and previous-block state
  bit model_sync;
  bit [30:0] model_generator;
  bit [30:0] model_previous;
  bit model_previous_valid;
  int model_block_errors[int];  // errors of the block driven in a cycle, -1 if not checked
  longint model_errors;
  longint model_bits;
  int model_poly;

  function automatic bit model_next(ref bit [30:0] history, input int poly);
    int length;
    int tap;
    bit fresh;
    length = (poly == 0) ? 7 : (poly == 1) ? 15 : 31;
    tap = (poly == 0) ? 6 : (poly == 1) ? 14 : 28;
    fresh = history[length-1] ^ history[tap-1];
    history = {history[29:0], fresh};
    return fresh;
  endfunction

  // One decoded block per cycle, valid or not
  function automatic void model_prbs_block(bit enable, bit valid, bit [1:0] symbols[],
                                           bit do_clear);
    bit [30:0] reference;
    bit [30:0] received_tail;
    bit stream[];
    int errors;
    bit checked;
    bit acquire;
    bit loss;
    int counted;

    stream = new[BITS];
    for (int lane = 0; lane < LANES; lane++) begin
      stream[2*lane]   = symbols[lane][1];
      stream[2*lane+1] = symbols[lane][0];
    end

    reference = model_sync ? model_generator : model_previous;
    errors = 0;
    received_tail = model_previous;
    for (int i = 0; i < BITS; i++) begin
      bit expected = model_next(reference, model_poly);
      if (expected != stream[i]) errors++;
      received_tail = {received_tail[29:0], stream[i]};
    end

    checked = enable && valid && model_sync;
    acquire = enable && valid && !model_sync && model_previous_valid && errors == 0;
    model_block_errors[cycle] = checked ? errors : -1;

    // The loss of the block two cycles back acts now
    counted = model_block_errors.exists(cycle - 2) ? model_block_errors[cycle-2] : -1;
    loss = counted >= int'(PRBS_LOSS_ERRORS);

    model_generator = reference;
    model_previous = received_tail;
    model_previous_valid = valid;
    if (!enable || loss) model_sync = 0;
    else if (acquire) model_sync = 1;

    if (do_clear) begin
      model_errors = 0;
      model_bits   = 0;
    end else if (counted >= 0) begin
      model_errors = (model_errors + counted > ERRORS_MAX) ? ERRORS_MAX : model_errors + counted;
      model_bits   = (model_bits + BITS > BITS_MAX) ? BITS_MAX : model_bits + BITS;
    end

    expect_sync[cycle+1] = model_sync;
    expect_errors[cycle+1] = model_errors;
    expect_bits[cycle+1] = model_bits;
    // The event of the block one cycle back shows before the next model step
    expect_prbs_event[cycle+1] = model_block_errors.exists(cycle - 1) &&
        model_block_errors[cycle-1] > 0;
  endfunction

  function automatic void model_prbs_clear();
    model_sync = 0;
    model_generator = '0;
    model_previous = '0;
    model_previous_valid = 0;
    model_errors = 0;
    model_bits = 0;
  endfunction

  // A reset edge drops the block it samples and the two blocks in the pipeline
  function automatic void model_prbs_reset();
    model_prbs_clear();
    model_block_errors[cycle] = -1;
    model_block_errors[cycle-1] = -1;

    expect_sync[cycle+1] = 0;
    expect_errors[cycle+1] = 0;
    expect_bits[cycle+1] = 0;
    expect_prbs_event[cycle+1] = 0;
  endfunction

  // HISTOGRAM MODEL
  longint hist_count         [int];  // per bin
  int     hist_taken_cycle   [int]             [$];  // per bin: cycles of its samples, in order
  bit     hist_counting;
  longint hist_full_expected;
  longint hist_full_seen;

  function automatic int bin_of(int y0, int y1, int slice, bit mode);
    int column;
    int row;
    column = (y1 + 128) >> 3;
    row = mode ? (((slice + 1) % 32) >> 1) : ((y0 + 128) >> 4);
    return row * 32 + column;
  endfunction

  // SNR MODEL
  longint snr_signal_acc;
  longint snr_error_acc;
  longint snr_window_count;
  longint snr_signal_out;
  longint snr_error_out;

  function automatic void model_snr_block(bit valid, int y[], int e[]);
    longint signal;
    longint error;
    if (valid) begin
      signal = 0;
      error  = 0;
      for (int lane = OBS_FIRST; lane < OBS_FIRST + 16; lane++) begin
        signal += y[lane] * y[lane];
        error += e[lane] * e[lane];
      end
      snr_signal_acc = (snr_signal_acc + signal > SUM_MAX) ? SUM_MAX : snr_signal_acc + signal;
      snr_error_acc  = (snr_error_acc + error > SUM_MAX) ? SUM_MAX : snr_error_acc + error;
      if (snr_window_count >= (longint'(1) << ctrl.snr_window) - 1) begin
        snr_signal_out = snr_signal_acc;
        snr_error_out = snr_error_acc;
        snr_signal_acc = 0;
        snr_error_acc = 0;
        snr_window_count = 0;
      end else begin
        snr_window_count++;
      end
    end
    expect_signal[cycle+3] = snr_signal_out;
    expect_error_sum[cycle+3] = snr_error_out;
  endfunction

  // The bench counts deferrals to show that the reads exercise them
  int deferred_reads;

  always @(posedge clk_dsp) begin
    if (rst_dsp_n && dut.u_hist.defer_op && !dut.u_hist.op_from_held) deferred_reads++;
  end

  // DRIVE ONE CYCLE
  // Inputs change at the negedge; the model sees the block the DUT samples at the next edge.
  // Each block is packed with blocking writes and driven whole. Verilator does not unroll a
  // lane loop of more than 64 passes, and then each non-blocking write of one lane replaces
  // the whole vector, so at 160 lanes only the last lane reached the monitor.
  int slc_error[];

  task automatic step();
    /*verilator no_inline_task*/
    int y_sorted[];
    bit slc_valid;
    int slc_y[];
    int slice_for_ffe;
    logic [LANES-1:0][Y_W-1:0] ffe_block;
    logic [LANES-1:0][ERR_W-1:0] error_block;
    logic [LANES-1:0][SYM_W-1:0] bits_block;

    @(negedge clk_dsp);
    cycle++;
    check_outputs();

    // FFE block and its slice, which enters SLICE_DELAY cycles ahead
    slice_pipe.push_back(slice_now);
    slice_for_ffe = (slice_pipe.size() > SLICE_DELAY) ? slice_pipe.pop_front() : 0;
    for (int lane = 0; lane < LANES; lane++) ffe_block[lane] = Y_W'(ffe_y[lane]);
    ffe_blk.valid <= ffe_valid;
    ffe_blk.tag <= 1'b0;
    ffe_blk.data <= ffe_block;
    in_slice <= 5'(slice_now);

    // Histogram sample of this FFE block
    if (ffe_valid && hist_counting) begin
      int bin = bin_of(ffe_y[0], ffe_y[1], slice_for_ffe, ctrl.hist_mode);
      longint previous_count = hist_count.exists(bin) ? hist_count[bin] : 0;
      hist_count[bin] = (previous_count + 1 > COUNT_MAX) ? COUNT_MAX : previous_count + 1;
      hist_taken_cycle[bin].push_back(cycle);
      if (previous_count + 1 >= COUNT_MAX) hist_full_expected++;
    end

    // Slicer block of the FFE block driven three cycles ago
    slc_valid_pipe.push_back(ffe_valid);
    slc_y_pipe.push_back(ffe_y);
    if (slc_valid_pipe.size() > LAT_SLICER) begin
      slc_valid = slc_valid_pipe.pop_front();
      slc_y = slc_y_pipe.pop_front();
    end else begin
      slc_valid = 0;
      slc_y = new[LANES];
    end
    for (int lane = 0; lane < LANES; lane++) error_block[lane] = ERR_W'(slc_error[lane]);
    slc_dec.valid <= slc_valid;
    slc_dec.tag <= 1'b0;
    slc_dec.err <= error_block;
    slc_dec.sym <= '0;
    slc_dec.flag <= '0;
    slc_dec.rail <= '0;
    slc_dec.feedback <= '0;
    model_snr_block(slc_valid, slc_y, slc_error);

    // Configuration takes effect with the blocks driven in the same cycle
    sets.set0.ctrl <= ctrl;
    sets.set1.ctrl <= ctrl;

    // Decoded bits
    for (int lane = 0; lane < LANES; lane++) bits_block[lane] = bits_now[lane];
    bits_blk.valid <= bits_valid;
    bits_blk.tag   <= 1'b0;
    bits_blk.data  <= bits_block;
    if (reset_now) model_prbs_reset();
    else model_prbs_block(ctrl.prbs_en, bits_valid, bits_now, clear_now);

    // A reset request holds rst_dsp_n low for exactly the next edge
    rst_dsp_n <= !reset_now;

    // Commands and the readout request
    cmd_pulse <= '0;
    cmd_pulse[CMD_HIST_RUN] <= run_now;
    cmd_pulse[CMD_HIST_STOP] <= stop_now;
    cmd_pulse[CMD_CLEAR] <= clear_now;
    hist_rd_req <= read_now;
    hist_rd_addr <= HIST_BIN_W'(read_bin_now);
    run_now   = 0;
    stop_now  = 0;
    clear_now = 0;
    reset_now = 0;
    read_now  = 0;
  endtask

  // OUTPUT CHECKS
  task automatic check_outputs();
    /*verilator no_inline_task*/
    if (expect_sync.exists(cycle)) begin
      prbs_checks++;
      if (prbs_sync !== expect_sync[cycle])
        fail($sformatf("prbs_sync %0b, model %0b", prbs_sync, expect_sync[cycle]));
    end
    if (expect_errors.exists(cycle)) begin
      if (longint'(prbs_errors) != expect_errors[cycle])
        fail($sformatf("prbs_errors %0d, model %0d", prbs_errors, expect_errors[cycle]));
      if (longint'(prbs_bits_hi) != (expect_bits[cycle] >> 16))
        fail($sformatf("prbs_bits_hi %0d, model %0d", prbs_bits_hi, expect_bits[cycle] >> 16));
    end
    if (expect_prbs_event.exists(cycle)) begin
      if (prbs_event !== expect_prbs_event[cycle])
        fail($sformatf("prbs_event %0b, model %0b", prbs_event, expect_prbs_event[cycle]));
    end
    if (expect_signal.exists(cycle)) begin
      snr_checks++;
      if (longint'(snr_signal) != expect_signal[cycle] || longint'(snr_error) != expect_error_sum[cycle])
        fail($sformatf(
             "snr %0d/%0d, model %0d/%0d",
             snr_signal,
             snr_error,
             expect_signal[cycle],
             expect_error_sum[cycle]
             ));
    end
    if (hist_full_event === 1'b1) hist_full_seen++;
  endtask

  // STIMULUS HELPERS
  task automatic set_idle();
    /*verilator no_inline_task*/
    ffe_valid  = 0;
    bits_valid = 0;
    foreach (ffe_y[lane]) ffe_y[lane] = 0;
    foreach (slc_error[lane]) slc_error[lane] = 0;
    foreach (bits_now[lane]) bits_now[lane] = 2'b00;
  endtask

  function automatic void next_prbs_block(int flips[$]);
    bit stream[];
    stream = new[BITS];
    for (int i = 0; i < BITS; i++) stream[i] = source_bit();
    foreach (flips[n]) stream[flips[n]] = !stream[flips[n]];
    for (int lane = 0; lane < LANES; lane++) bits_now[lane] = {stream[2*lane], stream[2*lane+1]};
    bits_valid = 1;
  endfunction

  // The next step drives the configuration
  task automatic apply_ctrl();
    /*verilator no_inline_task*/
  endtask

  // Read a bin through the request port and return the count and the cycle of the answer
  task automatic hist_read(int bin, output int count, output int answered, output int requested);
    /*verilator no_inline_task*/
    read_now = 1;
    read_bin_now = bin;
    requested = cycle + 1;
    do begin
      step();
    end while (hist_rd_valid !== 1'b1 && cycle < requested + 2000);
    if (hist_rd_valid !== 1'b1) fail($sformatf("read of bin %0d not answered", bin));
    count = int'(hist_rd_data);
    answered = cycle;
  endtask

  task automatic hist_run();
    /*verilator no_inline_task*/
    run_now = 1;
    set_idle();
    step();
    repeat (HIST_BINS + 8) step();
    hist_count.delete();
    hist_taken_cycle.delete();
    hist_counting = 1;
  endtask

  task automatic hist_stop();
    /*verilator no_inline_task*/
    stop_now = 1;
    hist_counting = 0;
    set_idle();
    step();
    repeat (8) step();
  endtask

  task automatic hist_compare_all();
    /*verilator no_inline_task*/
    int count;
    int answered;
    int requested;
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      hist_read(bin, count, answered, requested);
      if (count != (hist_count.exists(bin) ? hist_count[bin] : 0))
        fail(
            $sformatf(
            "bin %0d reads %0d, model %0d", bin, count, hist_count.exists(bin) ? hist_count[bin] : 0
            ));
    end
  endtask

  // TESTS
  task automatic test_prbs(int poly);
    /*verilator no_inline_task*/
    int injected;
    int flips[$];
    ctrl.prbs_poly = 2'(poly);
    ctrl.prbs_en   = 1;
    apply_ctrl();
    model_poly = poly;
    source_start(poly, $urandom());
    injected = 0;
    for (int block = 0; block < 600; block++) begin
      flips.delete();
      if (block == 300) clear_now = 1;
      if (block % 7 == 3 && block > 20) begin
        int errors = 1 + (block % 5);
        for (int n = 0; n < errors; n++) flips.push_back((block * 13 + n * 11) % BITS);
        if (block >= 300 && block % 50 != 25) injected += errors;
      end
      if (block % 50 == 25) begin
        // An invalid block still carries line bits, so the source moves on
        next_prbs_block(flips);
        bits_valid = 0;
      end else begin
        next_prbs_block(flips);
      end
      step();
    end
    set_idle();
    repeat (6) step();
    if (!prbs_sync) fail("checker out of sync at the end");
    if (longint'(prbs_errors) != injected)
      fail($sformatf("errors after CLEAR %0d, injected %0d", prbs_errors, injected));
  endtask

  task automatic test_prbs_loss(int poly);
    /*verilator no_inline_task*/
    int flips[$];
    int lost_at;
    int relocked_at;
    ctrl.prbs_poly = 2'(poly);
    ctrl.prbs_en   = 1;
    apply_ctrl();
    model_poly = poly;
    source_start(poly, $urandom());
    lost_at = -1;
    relocked_at = -1;
    for (int block = 0; block < 200; block++) begin
      flips.delete();
      // 32 errors in block 60 must drop sync; 31 in block 40 must not
      if (block == 40) for (int n = 0; n < 31; n++) flips.push_back((2 * n + 1) % BITS);
      if (block == 60) for (int n = 0; n < PRBS_LOSS_ERRORS; n++) flips.push_back((2 * n) % BITS);
      // A slip of one bit in block 120 loses the phase
      if (block == 120) void'(source_bit());
      next_prbs_block(flips);
      // Turn the checker off and on again
      if (block == 170) begin
        ctrl.prbs_en = 0;
        apply_ctrl();
      end
      if (block == 175) begin
        ctrl.prbs_en = 1;
        apply_ctrl();
      end
      step();
      if (block > 60 && lost_at < 0 && !prbs_sync) lost_at = block;
      if (lost_at >= 0 && relocked_at < 0 && prbs_sync) relocked_at = block;
    end
    set_idle();
    repeat (6) step();
    if (lost_at < 0 || relocked_at < 0) fail("sync was not lost and regained after block 60");
    if (!prbs_sync) fail("checker out of sync at the end");
    $display("sync lost at block %0d, regained at block %0d", lost_at, relocked_at);
  endtask

  // One-edge resets of the PRBS checker in sync, with errors in its pipeline and next to a clear
  task automatic test_prbs_reset_one();
    /*verilator no_inline_task*/
    int flips[$];
    int reset_blocks[$] = '{100, 160, 220, 222, 280};
    int last_reset;
    int injected;
    int resynced;
    ctrl.prbs_poly = PRBS_POLY_31;
    ctrl.prbs_en   = 1;
    apply_ctrl();
    model_poly = 2;
    source_start(2, $urandom());
    last_reset = -10;
    injected   = 0;
    resynced   = 0;
    for (int block = 0; block < 400; block++) begin
      flips.delete();
      foreach (reset_blocks[n]) begin
        if (reset_blocks[n] == block) reset_now = 1;
      end

      // The second of two close resets comes before sync is regained
      if (reset_now) begin
        if (block > last_reset + 4 && !prbs_sync)
          fail($sformatf("checker out of sync before the reset at block %0d", block));
        last_reset = block;
      end

      // Errors in both pipeline stages at the reset of block 160
      if (block == 158 || block == 159) flips.push_back(block % BITS);
      if (block == 279) clear_now = 1;
      if (block > 300 && block % 9 == 4) begin
        flips.push_back((block * 7) % BITS);
        flips.push_back((block * 7 + 3) % BITS);
        injected += 2;
      end

      next_prbs_block(flips);
      step();
      if (block == last_reset + 4) begin
        if (prbs_sync) resynced++;
        else fail($sformatf("no sync again after the reset at block %0d", last_reset));
      end
    end
    set_idle();
    repeat (6) step();
    if (resynced != reset_blocks.size() - 1)
      fail($sformatf("sync regained after %0d of the resets", resynced));
    if (!prbs_sync) fail("checker out of sync at the end");
    if (longint'(prbs_errors) != injected)
      fail($sformatf("errors after the last reset %0d, injected %0d", prbs_errors, injected));

    // The port shows only the top of the bit count, which one block more or less leaves alone
    if (longint'(dut.u_prbs.bits_q) != model_bits)
      fail($sformatf("bit count %0d, model %0d", dut.u_prbs.bits_q, model_bits));
  endtask

  task automatic test_hist_back_to_back();
    /*verilator no_inline_task*/
    hist_run();
    for (int n = 0; n < 3000; n++) begin
      ffe_valid = (n % 97) != 50;
      // Runs on one bin, then pairs and triples of bins
      if (n < 1000) begin
        ffe_y[0] = -70;
        ffe_y[1] = 33;
      end else if (n < 2000) begin
        ffe_y[0] = (n % 2) ? -70 : 100;
        ffe_y[1] = (n % 2) ? 33 : -128;
      end else begin
        ffe_y[0] = 16 * ((n % 3) - 1);
        ffe_y[1] = (n % 3 == 0) ? 127 : 8 * (n % 3);
      end
      step();
    end
    hist_stop();
    hist_compare_all();
  endtask

  task automatic test_hist_reads();
    /*verilator no_inline_task*/
    int count;
    int answered;
    int requested;
    int hot_bins[8];
    int reads_done;
    hist_run();
    for (int n = 0; n < 8; n++) hot_bins[n] = n * 37 + 5;
    reads_done = 0;
    deferred_reads = 0;
    for (int n = 0; n < 20000; n++) begin
      int pick = $urandom_range(0, 7);
      ffe_valid = $urandom_range(0, 3) != 0;
      ffe_y[0]  = ((hot_bins[pick] / 32) << 4) - 128 + $urandom_range(0, 15);
      ffe_y[1]  = ((hot_bins[pick] % 32) << 3) - 128 + $urandom_range(0, 7);
      if (n % 50 == 10) begin
        int target = hot_bins[$urandom_range(0, 7)];
        longint lower = count_at(target, cycle - READ_SLACK);
        hist_read(target, count, answered, requested);
        if (count < lower || count > count_at(target, answered))
          fail($sformatf(
               "bin %0d reads %0d while counting, bounds %0d..%0d",
               target,
               count,
               lower,
               count_at(
                   target, answered
               )
               ));
        reads_done++;
      end else begin
        step();
      end
    end
    hist_stop();
    hist_compare_all();
    $display("%0d reads while counting, %0d of them deferred a sample", reads_done, deferred_reads);
    if (deferred_reads == 0) fail("no read deferred a sample");
  endtask

  // Count of a bin after the samples driven up to a cycle, below saturation
  function automatic longint count_at(int bin, int at);
    longint count;
    count = 0;
    if (hist_taken_cycle.exists(bin)) begin
      foreach (hist_taken_cycle[bin][n]) begin
        if (hist_taken_cycle[bin][n] <= at) count++;
      end
    end
    return count;
  endfunction

  task automatic test_hist_saturate();
    /*verilator no_inline_task*/
    hist_run();
    hist_full_seen = 0;
    hist_full_expected = 0;
    ffe_valid = 1;
    ffe_y[0] = 127;
    ffe_y[1] = -128;
    repeat (COUNT_MAX + 66) step();
    hist_stop();
    hist_compare_all();
    if (hist_full_seen != hist_full_expected || hist_full_expected != 67)
      fail($sformatf("HIST_FULL events %0d, model %0d", hist_full_seen, hist_full_expected));
  endtask

  task automatic test_hist_mode1();
    /*verilator no_inline_task*/
    ctrl.hist_mode = 1;
    apply_ctrl();
    hist_run();
    for (int n = 0; n < 4000; n++) begin
      ffe_valid = 1;
      slice_now = $urandom_range(0, 31);
      ffe_y[0]  = $urandom_range(0, 255) - 128;
      ffe_y[1]  = $urandom_range(0, 255) - 128;
      step();
    end
    // A stop during a clear leaves the histogram idle and empty
    hist_counting = 0;
    run_now = 1;
    set_idle();
    step();
    repeat (100) step();
    stop_now = 1;
    step();
    repeat (HIST_BINS) step();
    ffe_valid = 1;
    repeat (200) step();
    set_idle();
    repeat (8) step();
    hist_count.delete();
    hist_compare_all();
    // Counting again after a fresh run
    hist_run();
    for (int n = 0; n < 2000; n++) begin
      ffe_valid = 1;
      slice_now = $urandom_range(0, 31);
      ffe_y[1]  = $urandom_range(0, 255) - 128;
      step();
    end
    hist_stop();
    hist_compare_all();
  endtask

  // A sample in the middle of a bin, mode 0
  function automatic void hist_sample(int bin);
    ffe_valid = 1;
    ffe_y[0]  = (bin / 32) * 16 - 128 + 8;
    ffe_y[1]  = (bin % 32) * 8 - 128 + 4;
  endfunction

  // A read during a clear returns the old count or 0
  task automatic hist_read_clearing(int bin, longint old, string step);
    /*verilator no_inline_task*/
    int count;
    int answered;
    int requested;
    hist_read(bin, count, answered, requested);
    if (count != old && count != 0)
      fail($sformatf("%s: bin %0d reads %0d during the clear, old count %0d", step, bin, count, old
           ));
    $display("%s: bin %0d reads %0d during the clear (old count %0d), answered after %0d cycles",
             step, bin, count, old, answered - requested);
  endtask

  // Samples of one bin until the cycle, then no sample until the clear that started at first has
  // ended with a margin; counting then starts afresh
  task automatic hist_clear_end(int bin, int first);
    /*verilator no_inline_task*/
    while (cycle < first + HIST_BINS - HIST_CLEAR_MARGIN) begin
      hist_sample(bin);
      step();
    end
    set_idle();
    while (cycle < first + HIST_BINS + HIST_CLEAR_MARGIN) step();
    hist_count.delete();
    hist_taken_cycle.delete();
    hist_counting = 1;
  endtask

  // Reads during a clear, HIST_RUN during a clear, and HIST_RUN with HIST_STOP on one cycle
  task automatic test_hist_commands();
    /*verilator no_inline_task*/
    int     low_bin = 5;  // cleared early in a clear
    int     high_bin = 480;  // cleared late
    int     first;
    int     restart;
    longint old_low;
    longint old_high;
    hist_run();
    for (int n = 0; n < 1000; n++) begin
      hist_sample((n % 2) ? low_bin : high_bin);
      step();
    end
    set_idle();
    repeat (8) step();
    old_low = hist_count[low_bin];
    old_high = hist_count[high_bin];

    // HIST_RUN clears; the samples of bin 200 meanwhile are not taken
    hist_counting = 0;
    run_now = 1;
    hist_sample(200);
    step();
    first = cycle;
    repeat (HIST_RESTART_AT) begin
      hist_sample(200);
      step();
    end
    hist_read_clearing(high_bin, old_high, "first clear");
    hist_read_clearing(low_bin, old_low, "first clear");

    // A second HIST_RUN restarts the clear from bin 0, so the samples of bin 200 up to the end
    // of the restarted clear, well after the first would have ended, are still not taken
    run_now = 1;
    hist_sample(200);
    step();
    restart = cycle;
    repeat (HIST_RESTART_AT) begin
      hist_sample(200);
      step();
    end
    hist_read_clearing(high_bin, old_high, "restarted clear");
    hist_read_clearing(low_bin, old_low, "restarted clear");
    if (restart + HIST_BINS - HIST_CLEAR_MARGIN <= first + HIST_BINS + HIST_CLEAR_MARGIN)
      fail("the restart is too close to the first HIST_RUN to tell the clears apart");
    hist_clear_end(200, restart);
    repeat (300) begin
      hist_sample(300);
      step();
    end
    hist_stop();
    hist_compare_all();

    // HIST_RUN and HIST_STOP on one cycle: the clear runs and counting follows
    hist_counting = 0;
    run_now = 1;
    stop_now = 1;
    hist_sample(77);
    step();
    first = cycle;
    hist_clear_end(77, first);
    repeat (300) begin
      hist_sample(400);
      step();
    end
    hist_stop();
    hist_compare_all();
    if (hist_count.exists(300) || !hist_count.exists(400) || hist_count[400] != 300)
      fail("the model does not hold exactly the 300 samples of bin 400 at the end");
  endtask

  task automatic test_snr(int window);
    /*verilator no_inline_task*/
    ctrl.snr_window = 4'(window);
    apply_ctrl();
    for (int n = 0; n < (40 << window); n++) begin
      ffe_valid = $urandom_range(0, 7) != 0;
      foreach (ffe_y[lane]) ffe_y[lane] = $urandom_range(0, 255) - 128;
      foreach (slc_error[lane]) slc_error[lane] = $urandom_range(0, 80) - 40;
      step();
    end
    set_idle();
    repeat (8) step();
  endtask

  task automatic test_snr_saturate();
    /*verilator no_inline_task*/
    ctrl.snr_window = 4'd15;
    apply_ctrl();
    ffe_valid = 1;
    foreach (ffe_y[lane]) ffe_y[lane] = -128;
    foreach (slc_error[lane]) slc_error[lane] = -128;
    repeat (2 * (1 << 15) + 10) step();
    if (longint'(snr_signal) != SUM_MAX || longint'(snr_error) != SUM_MAX)
      fail("SNR sums do not saturate");
    set_idle();
    repeat (8) step();
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "prbs31";
    failure = "";
    cycle = 0;
    ffe_y = new[LANES];
    slc_error = new[LANES];
    bits_now = new[LANES];
    ctrl = ctrl_default(VARIANT);
    ctrl.snr_window = 4'd2;
    sets.set0 = set_default(VARIANT);
    sets.set1 = set_default(VARIANT);
    sets.work_tag = 1'b0;
    apply_ctrl();
    model_prbs_clear();
    model_poly = 2;
    hist_counting = 0;
    slice_now = 0;
    run_now = 0;
    stop_now = 0;
    clear_now = 0;
    reset_now = 0;
    read_now = 0;
    read_bin_now = 0;
    set_idle();
    ffe_blk.valid = 1'b0;
    ffe_blk.tag = 1'b0;
    ffe_blk.data = '0;
    slc_dec.valid = 1'b0;
    slc_dec.tag = 1'b0;
    slc_dec.sym = '0;
    slc_dec.err = '0;
    slc_dec.flag = '0;
    slc_dec.rail = '0;
    slc_dec.feedback = '0;
    bits_blk.valid = 1'b0;
    bits_blk.tag = 1'b0;
    bits_blk.data = '0;
    in_slice = '0;
    cmd_pulse = '0;
    hist_rd_req = 1'b0;
    hist_rd_addr = '0;

    // Reset; the model starts from the reset state on the first driven cycle
    rst_dsp_n = 1'b0;
    repeat (4) @(negedge clk_dsp);
    rst_dsp_n = 1'b1;

    case (test_name)
      "prbs7": test_prbs(0);
      "prbs15": test_prbs(1);
      "prbs31": test_prbs(2);
      "prbs_loss": test_prbs_loss(2);
      "prbs7_loss": test_prbs_loss(0);
      "prbs15_loss": test_prbs_loss(1);
      "prbs_reset_one": test_prbs_reset_one();
      "hist_back_to_back": test_hist_back_to_back();
      "hist_reads": test_hist_reads();
      "hist_saturate": test_hist_saturate();
      "hist_mode1": test_hist_mode1();
      "hist_commands": test_hist_commands();
      "snr_windows": begin
        test_snr(2);
        test_snr(5);
      end
      "snr_saturate": test_snr_saturate();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (test_name.substr(0, 3) == "prbs" && prbs_checks < 100) fail("too few PRBS checks");
    if (test_name.substr(0, 2) == "snr" && snr_checks < 100) fail("too few SNR checks");
    if (failure == "") begin
      $display("TEST %s PASSED (%0d cycles)", test_name, cycle);
      $finish;
    end else begin
      $display("TEST %s FAILED: %s", test_name, failure);
      $fatal(1, "test failed");
    end
  end

endmodule
