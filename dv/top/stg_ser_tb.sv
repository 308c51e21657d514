// Symbol error rate of the LR top on PRBS31 through the channel model, with a sample dump for the floating-point model.
module stg_ser_tb;
  timeunit 1ns; timeprecision 1ps;

  import stg_pkg::*;
  import stg_tb_pkg::*;

  parameter int LANES = 160;

  localparam realtime DSP_HALF = 1.506ns;
  localparam realtime APB_HALF = 2.5ns;
  localparam int NT = int'(ntaps(VARIANT_LR));
  localparam int PI_LATENCY = 4;  // DSP cycles from pi_code to the sampling phase
  localparam int DATA_LATENCY = 28;  // upper limit of the LR data latency
  localparam int DUMP_LEAD = 64;  // blocks dumped before the sink is armed
  localparam int DUMP_TAIL = 4;  // blocks dumped after the last counted block
  localparam int COMMIT_POLLS = 5000;
  localparam int MANUAL_LIMIT = 1000;
  localparam group_mask_t MASK_SETUP = 5'b10111;  // COEF, SHAPE, MLSE, CTRL
  localparam group_mask_t MASK_CTRL = 5'b10000;

  typedef logic [LANES*ADC_W-1:0] adc_block_t;
  typedef logic [2*LANES-1:0] rx_block_t;

  // CLOCKS

  logic clk_dsp = 1'b0;
  logic pclk = 1'b0;

  always #(DSP_HALF) clk_dsp = !clk_dsp;
  always #(APB_HALF) pclk = !pclk;

  // DEVICE UNDER TEST

  logic                    rst_dsp_n = 1'b0;
  adc_block_t              adc_data = '0;
  logic       [       4:0] adc_slice = '0;
  logic                    adc_valid = 1'b0;
  logic       [  PI_W-1:0] pi_code;
  logic       [ VGA_W-1:0] vga_code;
  logic       [CTLE_W-1:0] ctle_code;
  rx_block_t               rx_data;
  logic                    rx_valid;
  logic       [ LANES-1:0] rx_reliability;
  logic                    irq;

  stg_apb_if apb (.pclk(pclk));

  stg_pam4rx_lr #(
      .LANES(LANES)
  ) u_dut (
      .clk_dsp       (clk_dsp),
      .rst_dsp_n     (rst_dsp_n),
      .pclk          (pclk),
      .presetn       (apb.presetn),
      .paddr         (apb.paddr),
      .psel          (apb.psel),
      .penable       (apb.penable),
      .pwrite        (apb.pwrite),
      .pwdata        (apb.pwdata),
      .pstrb         (apb.pstrb),
      .pprot         (apb.pprot),
      .prdata        (apb.prdata),
      .pready        (apb.pready),
      .pslverr       (apb.pslverr),
      .irq           (irq),
      .adc_data      (adc_data),
      .adc_slice     (adc_slice),
      .adc_valid     (adc_valid),
      .pi_code       (pi_code),
      .vga_code      (vga_code),
      .ctle_code     (ctle_code),
      .rx_data       (rx_data),
      .rx_valid      (rx_valid),
      .rx_reliability(rx_reliability)
  );

  // ENVIRONMENT

  longint unsigned          seed;
  longint                   target_symbols;
  real                      noise_rms;
  real                      ppm;
  real                      sj_amplitude;
  real                      sj_frequency;
  bit                       loop_mode;
  int                       acquire_cycles;
  bit                       adapt_mode;
  int                       adapt_cycles;
  string                    cases_dir;
  string                    dump_path;

  stg_taps_file             taps;
  stg_tx_model              tx;
  stg_channel_model         channel;
  stg_pi_model              pi;
  stg_adc_model #(LANES)    adc;
  stg_pcs_sink #(LANES)     sink;
  stg_sample_dump #(LANES)  dump;

  // CYCLE ENGINE STATE

  longint                   cycle = 0;
  longint                   watchdog_limit = 0;
  bit                       channel_on = 1'b0;
  bit                       dump_on = 1'b0;
  longint                   dump_first_symbol = 0;  // transmit number of the first dumped level index
  longint                   first_counted = -1;  // transmit number of the first counted symbol
  longint                   last_counted = -1;
  longint                   counted_blocks = 0;

  // Every counted block must follow the previous one at the sink's delay
  function automatic void count_output();
    longint symbols_before = sink.symbols;
    longint output_first = sink.cycles * LANES;
    sink.put(rx_data, rx_valid, rx_reliability);
    if (sink.symbols == symbols_before) return;
    if (first_counted < 0) first_counted = output_first - sink.delay;
    else if (output_first - sink.delay != last_counted + 1)
      $fatal(1, "counted block at transmit symbol %0d does not follow %0d", output_first - sink.delay,
             last_counted);
    last_counted = output_first - sink.delay + LANES - 1;
    counted_blocks++;
  endfunction

  function automatic void dsp_cycle();
    adc_block_t data = '0;
    logic [4:0] slice = '0;
    logic       valid = 1'b0;
    cycle++;
    if (sink != null) count_output();
    if (channel_on) adc.next_block(pi_code, vga_code, ctle_code, 1'b0, data, slice, valid);
    if (dump_on) dump.put(data, slice, valid);
    adc_data  = data;
    adc_slice = slice;
    adc_valid = valid;
  endfunction

  // Outputs are read and inputs driven half a cycle away from the sampling edge
  always @(negedge clk_dsp) dsp_cycle();

  always @(posedge clk_dsp)
    if (watchdog_limit > 0 && cycle > watchdog_limit)
      $fatal(1, "watchdog: still running after %0d cycles", watchdog_limit);

  // REGISTER ACCESS

  task automatic wait_cycles(longint cycles);
    repeat (cycles) @(posedge clk_dsp);
  endtask

  task automatic reg_read(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
    logic slverr;
    apb.read(addr, data, slverr);
    if (slverr) $fatal(1, "read of 0x%03h returned PSLVERR", addr);
  endtask

  task automatic reg_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    logic slverr;
    apb.write(addr, data, 4'hf, slverr);
    if (slverr) $fatal(1, "write of 0x%08h to 0x%03h returned PSLVERR", data, addr);
  endtask

  task automatic bank_write(int word, logic [31:0] data);
    reg_write(REG_BANK0 + ADDR_W'(4 * word), data);
  endtask

  task automatic ctrl_write(int word, logic [31:0] data);
    reg_write(REG_CTRL + ADDR_W'(4 * word), data);
  endtask

  function automatic logic [31:0] cdr_word(bit manual, int code);
    return {12'b0, ctrl_default(VARIANT_LR).ctle_code, 1'b0, 7'(code), 7'b0, manual};
  endfunction

  // Commit from bank 0 and wait until it is done
  task automatic commit(group_mask_t mask);
    logic [31:0] status;
    int          polls = 0;
    reg_write(REG_COMMIT, {23'b0, 1'b0, 3'b0, mask});
    do begin
      reg_read(REG_COMMIT_STATUS, status);
      polls++;
    end while (status[0] && polls < COMMIT_POLLS);
    if (status[0]) $fatal(1, "commit of mask 0x%02h still busy after %0d polls", mask, polls);
    if (status[2:1] != 2'd1) $fatal(1, "commit of mask 0x%02h ended with result %0d", mask, status[2:1]);
  endtask

  // BRING-UP

  task automatic power_on();
    logic [31:0] status;
    int          polls = 0;
    apb.presetn = 1'b0;
    rst_dsp_n   = 1'b0;
    repeat (4) @(apb.cb);
    wait_cycles(8);
    @(apb.cb);
    apb.presetn <= 1'b1;
    @(posedge clk_dsp);
    rst_dsp_n = 1'b1;
    do begin
      reg_read(REG_COMMIT_STATUS, status);
      polls++;
    end while (!status[5] && polls < COMMIT_POLLS);
    if (!status[5]) $fatal(1, "COMMIT_STATUS.ready stays low");
  endtask

  task automatic make_channel();
    tx = new(PATTERN_PRBS31, seed, 1'b0);
    tx.set_fir(taps.tx_fir, taps.tx_main);
    channel = new(tx, {cases_dir, "/pulse_lr.txt"}, seed + 1);
    channel.noise_rms = noise_rms;
    channel.ppm = ppm;
    channel.sj_amplitude = sj_amplitude;
    channel.sj_frequency = sj_frequency;
    pi = new(PI_LATENCY);
    adc = new(channel, pi, seed + 2);
    sink = new(tx);
    sink.armed = 1'b0;
    sink.report_errors = 1'b0;
  endtask

  // Taps, shape and levels of the file, MLSE on, manual phase at the file's code
  task automatic configure();
    for (int word = 0; word < NT; word++)
      bank_write(BANK_FFE + word, {23'b0, COEF_W'(word < taps.taps ? taps.coefficients[word] : 0)});
    bank_write(BANK_FEEDBACK, {24'b0, FB_W'(taps.feedback)});
    bank_write(BANK_LEVELS, {LEVEL_W'(taps.levels[3]), LEVEL_W'(taps.levels[2]),
                             LEVEL_W'(taps.levels[1]), LEVEL_W'(taps.levels[0])});
    bank_write(BANK_SHAPE, {19'b0, 5'(taps.main), 3'b0, 5'(taps.taps)});
    bank_write(BANK_MLSE, 32'h1);
    ctrl_write(CTRL_CDR, cdr_word(1'b1, taps.pi_code));
    commit(MASK_SETUP);
  endtask

  task automatic settle_manual();
    int waited = 0;
    while (int'(pi_code) != taps.pi_code && waited < MANUAL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    if (int'(pi_code) != taps.pi_code)
      $fatal(1, "manual walk stopped at pi_code %0d, expected %0d", pi_code, taps.pi_code);
    wait_cycles(PI_LATENCY + DATA_LATENCY + 8);
  endtask

  // Loop mode continues from the manual code with the default gear
  task automatic enter_loop();
    ctrl_write(CTRL_CDR, cdr_word(1'b0, taps.pi_code));
    commit(MASK_CTRL);
    wait_cycles(acquire_cycles);
  endtask

  // Sign-sign LMS from the file's taps with the default steps, the main and first precursor held
  task automatic adapt();
    logic [NT_MAX-1:0] holds = '0;
    holds[taps.main] = 1'b1;
    if (taps.main > 0) holds[taps.main-1] = 1'b1;
    ctrl_write(CTRL_HOLD, {6'b0, 1'b0, 1'b0, holds});
    ctrl_write(CTRL_ADAPT, {4'b0, 4'd0, 4'b0, 4'd8, 4'd8, 4'd8, 7'b0, 1'b0});
    commit(MASK_CTRL);
    wait_cycles(adapt_cycles);
  endtask

  // MEASUREMENT

  task automatic measure();
    longint blocks = (target_symbols + LANES - 1) / LANES;
    longint limit;
    dump = new(dump_path, tx, adc);
    dump_first_symbol = tx.count;
    dump_on = 1'b1;
    wait_cycles(DUMP_LEAD);

    sink.armed = 1'b1;
    limit = cycle + blocks + 4 * longint'(sink.max_search_blocks);
    while (sink.symbols < blocks * LANES && !sink.gave_up && cycle < limit) wait_cycles(1);
    sink.armed = 1'b0;
    wait_cycles(DUMP_TAIL);
    dump_on = 1'b0;
    dump.close();
  endtask

  // The dump gets the counted range and the bench's count, for the comparison script
  task automatic report();
    int file;
    if (!sink.aligned) $fatal(1, "PCS sink never aligned (%0d valid blocks searched)", sink.searched_blocks);
    if (sink.slips != 0) $fatal(1, "PCS sink saw %0d symbol slips", sink.slips);
    if (sink.symbols != counted_blocks * LANES || last_counted - first_counted + 1 != sink.symbols)
      $fatal(1, "counted range %0d to %0d does not match %0d symbols", first_counted, last_counted, sink.symbols);
    if (first_counted < dump_first_symbol)
      $fatal(1, "first counted symbol %0d precedes the dump (%0d)", first_counted, dump_first_symbol);

    file = $fopen(dump_path, "a");
    if (file == 0) $fatal(1, "cannot append to sample dump %s", dump_path);
    $fdisplay(file, "rtl_first %0d", first_counted - dump_first_symbol);
    $fdisplay(file, "rtl_symbols %0d", sink.symbols);
    $fdisplay(file, "rtl_errors %0d", sink.symbol_errors);
    if (adapt_mode) $fdisplay(file, "rtl_adapted 1");
    $fclose(file);

    sink.report("PCS sink");
    $display("SER_RTL %0d %0d", sink.symbol_errors, sink.symbols);
  endtask

  // RUN

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("symbols=%d", target_symbols)) target_symbols = 2000000;
    if (!$value$plusargs("noise_rms=%f", noise_rms)) noise_rms = 0.0;
    if (!$value$plusargs("ppm=%f", ppm)) ppm = 0.0;
    if (!$value$plusargs("sj_ui=%f", sj_amplitude)) sj_amplitude = 0.0;
    if (!$value$plusargs("sj_freq=%f", sj_frequency)) sj_frequency = 0.0;
    if (!$value$plusargs("acquire_cycles=%d", acquire_cycles)) acquire_cycles = 16384;
    if (!$value$plusargs("cases_dir=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (!$value$plusargs("dump=%s", dump_path)) dump_path = "ser_lr_dump.txt";
    if (!$value$plusargs("adapt_cycles=%d", adapt_cycles)) adapt_cycles = 24576;
    loop_mode = $test$plusargs("loop");
    adapt_mode = $test$plusargs("adapt");
    $display("SER run: LANES %0d, %0d symbols, noise %0.3f codes rms, %0.1f ppm, SJ %0.3f UI at %0.3g per symbol, %s%s",
             LANES, target_symbols, noise_rms, ppm, sj_amplitude, sj_frequency,
             loop_mode ? "loop mode" : "manual phase", adapt_mode ? ", adapted taps" : "");

    taps = new({cases_dir, "/taps_lr.txt"});
    watchdog_limit = 3 * (target_symbols / LANES) + acquire_cycles + (adapt_mode ? adapt_cycles : 0) + 40000;
    power_on();
    make_channel();
    channel_on = 1'b1;
    configure();
    settle_manual();
    if (loop_mode) enter_loop();
    if (adapt_mode) adapt();
    measure();
    report();

    // The floating-point model scores the same dumped symbols
    if ($test$plusargs("compare")) begin
      if ($system({"python3 dv/scripts/ser_compare.py ", dump_path}) != 0) begin
        $fatal(1, "SER comparison failed");
      end
    end
    $finish;
  end

endmodule
