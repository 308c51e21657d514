// Convergence of the adaptation engine in the whole core, clock recovery in manual mode at the eye centre.
module stg_adapt_conv_tb;
  timeunit 1ns; timeprecision 1ps;

  import stg_pkg::*;
  import stg_tb_pkg::*;

  parameter int LANES = 32;
  parameter variant_e VARIANT = VARIANT_SR;

  localparam realtime DSP_HALF = 1.506ns;
  localparam realtime APB_HALF = 2.5ns;
  localparam int NT = int'(ntaps(VARIANT));
  localparam int PI_LATENCY = 4;
  localparam int SETTLE = 64;  // cycles for the pipeline and the PI after a change
  localparam int WINDOW = 1024;  // cycles per error-power window
  localparam int FINAL_WINDOWS = 8;  // windows averaged for the final error power
  localparam int COMMIT_POLLS = 5000;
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

  // Observation of the working set and the slicer errors
  set_t                    work_set;
  logic                    slicer_valid;
  err_t       [ LANES-1:0] slicer_err;

  stg_apb_if apb (.pclk(pclk));

  if (VARIANT == VARIANT_LR) begin : g_lr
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
    assign work_set = u_dut.u_core.sets.work_tag ? u_dut.u_core.sets.set1 : u_dut.u_core.sets.set0;
    assign slicer_valid = u_dut.u_core.slc_dec.valid;
    assign slicer_err = u_dut.u_core.slc_dec.err;
  end else begin : g_sr
    stg_pam4rx_sr #(
        .LANES(LANES)
    ) u_dut (
        .clk_dsp  (clk_dsp),
        .rst_dsp_n(rst_dsp_n),
        .pclk     (pclk),
        .presetn  (apb.presetn),
        .paddr    (apb.paddr),
        .psel     (apb.psel),
        .penable  (apb.penable),
        .pwrite   (apb.pwrite),
        .pwdata   (apb.pwdata),
        .pstrb    (apb.pstrb),
        .pprot    (apb.pprot),
        .prdata   (apb.prdata),
        .pready   (apb.pready),
        .pslverr  (apb.pslverr),
        .irq      (irq),
        .adc_data (adc_data),
        .adc_slice(adc_slice),
        .adc_valid(adc_valid),
        .pi_code  (pi_code),
        .vga_code (vga_code),
        .ctle_code(ctle_code),
        .rx_data  (rx_data),
        .rx_valid (rx_valid)
    );
    assign rx_reliability = '0;
    assign work_set = u_dut.u_core.sets.work_tag ? u_dut.u_core.sets.set1 : u_dut.u_core.sets.set0;
    assign slicer_valid = u_dut.u_core.slc_dec.valid;
    assign slicer_err = u_dut.u_core.slc_dec.err;
  end

  // ENVIRONMENT

  longint unsigned       seed;
  string                 start;  // preset or cursor
  real                   noise_rms;
  longint                adapt_cycles;
  int                    mu_ffe;
  int                    mu_level;
  int                    mu_fb;
  string                 cases_dir;

  stg_taps_file          taps;
  stg_tx_model           tx;
  stg_channel_model      channel;
  stg_pi_model           pi;
  stg_adc_model #(LANES) adc;
  stg_pcs_sink #(LANES)  sink;

  int                    failures = 0;

  function automatic void fail(string reason);
    failures++;
    $display("check failed: %s", reason);
  endfunction

  // CYCLE ENGINE AND MEASUREMENT

  longint cycle = 0;
  bit     channel_on = 1'b0;
  bit     measure_on = 1'b0;
  longint window_cycles = 0;
  longint window_blocks = 0;
  real    window_power = 0.0;
  longint window_errors_start = 0;
  real    power[$];  // mean e^2 over lanes 0..15 per window
  longint errors[$];  // sink symbol errors per window

  // Working coefficients over the last windows, sampled every cycle
  bit     tail_on = 1'b0;
  longint tail_cycles = 0;
  longint tap_sum[NT];
  longint tap_square[NT];

  function automatic void dsp_cycle();
    adc_block_t data = '0;
    logic [4:0] slice = '0;
    logic       valid = 1'b0;
    cycle++;
    if (sink != null) sink.put(rx_data, rx_valid, rx_reliability);
    if (measure_on) begin
      if (slicer_valid === 1'b1) begin
        for (int k = 0; k < 16; k++) window_power += real'(slicer_err[k]) ** 2;
        window_blocks++;
      end
      window_cycles++;
      if (window_cycles == WINDOW) begin
        power.push_back(window_power / real'(16 * (window_blocks > 0 ? window_blocks : 1)));
        errors.push_back(sink.symbol_errors - window_errors_start);
        window_errors_start = sink.symbol_errors;
        window_cycles = 0;
        window_blocks = 0;
        window_power = 0.0;
      end
    end
    if (tail_on) begin
      for (int tap = 0; tap < NT; tap++) begin
        tap_sum[tap] += longint'(work_set.coef.ffe[tap]);
        tap_square[tap] += longint'(work_set.coef.ffe[tap]) ** 2;
      end
      tail_cycles++;
    end
    if (channel_on) adc.next_block(pi_code, vga_code, ctle_code, 1'b0, data, slice, valid);
    adc_data  = data;
    adc_slice = slice;
    adc_valid = valid;
  endfunction

  always @(negedge clk_dsp) dsp_cycle();

  // REGISTER ACCESS

  task automatic wait_cycles(longint cycles);
    /*verilator no_inline_task*/
    repeat (cycles) @(posedge clk_dsp);
  endtask

  task automatic reg_read(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
    /*verilator no_inline_task*/
    logic slverr;
    apb.read(addr, data, slverr);
    if (slverr) $fatal(1, "read of 0x%03h returned PSLVERR", addr);
  endtask

  task automatic reg_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    /*verilator no_inline_task*/
    logic slverr;
    apb.write(addr, data, 4'hf, slverr);
    if (slverr) $fatal(1, "write of 0x%08h to 0x%03h returned PSLVERR", data, addr);
  endtask

  task automatic bank_write(int word, logic [31:0] data, int bank = 0);
    /*verilator no_inline_task*/
    reg_write(((bank == 0) ? REG_BANK0 : REG_BANK1) + ADDR_W'(4 * word), data);
  endtask

  task automatic ctrl_write(int word, logic [31:0] data);
    /*verilator no_inline_task*/
    reg_write(REG_CTRL + ADDR_W'(4 * word), data);
  endtask

  // Commit from a bank and wait until it is done
  task automatic commit(group_mask_t mask, bit bank = 1'b0);
    /*verilator no_inline_task*/
    logic [31:0] status;
    int          polls = 0;
    reg_write(REG_COMMIT, {23'b0, bank, 3'b0, mask});
    do begin
      reg_read(REG_COMMIT_STATUS, status);
      polls++;
    end while (status[0] && polls < COMMIT_POLLS);
    if (status[0]) $fatal(1, "commit of mask 0x%02h still busy after %0d polls", mask, polls);
    if (status[2:1] != 2'd1) $fatal(1, "commit of mask 0x%02h ended with result %0d", mask, status[2:1]);
  endtask

  function automatic logic [31:0] adapt_word(bit freeze);
    return {4'b0, 4'd0, 4'(mu_fb), 4'(mu_level), 4'(mu_ffe), 7'b0, freeze};
  endfunction

  // BRING-UP

  task automatic power_on();
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
    string variant = (VARIANT == VARIANT_LR) ? "lr" : "sr";
    tx = new(PATTERN_PRBS31, seed, 1'b0);
    tx.set_fir(taps.tx_fir, taps.tx_main);
    channel = new(tx, {cases_dir, "/pulse_", variant, ".txt"}, seed + 1);
    channel.noise_rms = noise_rms;
    pi = new(PI_LATENCY);
    adc = new(channel, pi, seed + 2);
    sink = new(tx);
    sink.armed = 1'b0;
    sink.report_errors = 1'b0;
    sink.max_search_blocks = 4000;
  endtask

  // Start taps, the file's shape, levels and feedback tap, frozen, manual phase at the file's code.
  // The main tap and the first precursor are held, at the file's main cursor.
  task automatic configure();
    /*verilator no_inline_task*/
    for (int word = 0; word < NT; word++) begin
      int value = (word < taps.taps) ? taps.coefficients[word] : 0;
      if (start == "cursor" && word != taps.main) value = 0;
      bank_write(BANK_FFE + word, {23'b0, COEF_W'(value)});
    end
    bank_write(BANK_FEEDBACK, {24'b0, FB_W'(taps.feedback)});
    bank_write(BANK_LEVELS, {LEVEL_W'(taps.levels[3]), LEVEL_W'(taps.levels[2]),
                             LEVEL_W'(taps.levels[1]), LEVEL_W'(taps.levels[0])});
    bank_write(BANK_SHAPE, {19'b0, 5'(taps.main), 3'b0, 5'(taps.taps)});
    if (VARIANT == VARIANT_LR) bank_write(BANK_MLSE, 32'h0);
    ctrl_write(CTRL_CDR, {12'b0, ctrl_default(VARIANT).ctle_code, 1'b0, 7'(taps.pi_code), 7'b0, 1'b1});
    ctrl_write(CTRL_HOLD, 32'((1 << taps.main) | ((taps.main > 0) ? (1 << (taps.main - 1)) : 0)));
    ctrl_write(CTRL_ADAPT, adapt_word(1'b1));
    commit(MASK_SETUP);
  endtask

  task automatic settle_manual();
    /*verilator no_inline_task*/
    int waited = 0;
    while (int'(pi_code) != taps.pi_code && waited < 1000) begin
      wait_cycles(1);
      waited++;
    end
    if (int'(pi_code) != taps.pi_code)
      $fatal(1, "manual walk stopped at pi_code %0d, expected %0d", pi_code, taps.pi_code);
    wait_cycles(PI_LATENCY + SETTLE);
  endtask

  function automatic string coef_text(set_t set);
    string text = "taps";
    for (int tap = 0; tap < NT; tap++) text = {text, $sformatf(" %0d", int'(set.coef.ffe[tap]))};
    text = {text, $sformatf(", feedback %0d, levels %0d %0d %0d %0d", int'(set.coef.feedback),
                            int'(set.coef.level[0]), int'(set.coef.level[1]),
                            int'(set.coef.level[2]), int'(set.coef.level[3]))};
    return text;
  endfunction

  // RESULT
  // Converged is the first window from which every later window stays within 10 percent of
  // the final error power (the mean of the last FINAL_WINDOWS windows).
  task automatic report(int frozen_windows);
    /*verilator no_inline_task*/
    real    final_power = 0.0;
    real    start_power = 0.0;
    int     converged = -1;
    longint errors_after = 0;
    longint symbols_after;
    set_t   set = work_set;
    for (int w = 0; w < frozen_windows; w++) start_power += power[w] / real'(frozen_windows);
    for (int w = power.size() - FINAL_WINDOWS; w < power.size(); w++)
      final_power += power[w] / real'(FINAL_WINDOWS);
    for (int w = power.size() - 1; w >= frozen_windows; w--) begin
      if (power[w] > 1.1 * final_power) break;
      converged = w;
    end
    for (int w = (converged < 0) ? power.size() : converged; w < power.size(); w++)
      errors_after += errors[w];
    symbols_after = longint'(power.size() - ((converged < 0) ? power.size() : converged)) * WINDOW * LANES;

    $display("start %s, noise %0.2f codes rms, mu_ffe %0d, mu_level %0d, mu_fb %0d", start,
             noise_rms, mu_ffe, mu_level, mu_fb);
    $display("error power per window (%0d cycles):", WINDOW);
    for (int w = 0; w < power.size(); w++)
      $display("  window %0d%s: %0.2f, %0d symbol errors", w, (w < frozen_windows) ? " (frozen)" : "",
               power[w], errors[w]);
    $display("final %s", coef_text(set));
    report_taps();
    $display("CONVERGENCE %s: frozen error power %0.2f, final %0.2f, converged after %0d cycles, %0d symbol errors in %0d symbols after convergence",
             start, start_power, final_power,
             (converged < 0) ? -1 : (converged - frozen_windows) * WINDOW, errors_after, symbols_after);
    sink.report("PCS sink");

    if (!sink.aligned) fail("PCS sink never aligned");
    if (sink.slips != 0) fail($sformatf("%0d symbol slips", sink.slips));
    if (converged < 0 || converged > power.size() - FINAL_WINDOWS)
      fail("error power did not settle within the run");
    if (final_power > start_power && start == "cursor")
      fail("adaptation from the cursor-only FFE did not lower the error power");
    if (final_power > 1.1 * start_power && start == "preset")
      fail("adaptation raised the error power of the preset taps by more than 10 percent");
    if (errors_after != 0) fail($sformatf("%0d symbol errors after convergence", errors_after));
    for (int tap = 0; tap < NT; tap++)
      if (int'(set.coef.ffe[tap]) == int'(set.ctrl.bound_tap) ||
          int'(set.coef.ffe[tap]) == -int'(set.ctrl.bound_tap))
        fail($sformatf("tap %0d ends on its bound", tap));
  endtask

  // Mean and spread of each tap over the last windows
  function automatic void report_taps();
    string means = "mean taps over the last windows";
    string spreads = "tap rms about the mean";
    for (int tap = 0; tap < NT; tap++) begin
      real mean = real'(tap_sum[tap]) / real'(tail_cycles);
      real spread = real'(tap_square[tap]) / real'(tail_cycles) - mean ** 2;
      means = {means, $sformatf(" %0.2f", mean)};
      spreads = {spreads, $sformatf(" %0.2f", (spread > 0.0) ? $sqrt(spread) : 0.0)};
    end
    $display("%s", means);
    $display("%s", spreads);
  endfunction

  // Study: the rounded mean taps and the final levels and feedback tap, frozen, for four windows
  task automatic refreeze();
    /*verilator no_inline_task*/
    set_t set = work_set;
    real  frozen = 0.0;
    for (int tap = 0; tap < NT; tap++) begin
      int value = int'($floor(real'(tap_sum[tap]) / real'(tail_cycles) + 0.5));
      bank_write(BANK_FFE + tap, {23'b0, COEF_W'(value)}, 1);
    end
    bank_write(BANK_FEEDBACK, {24'b0, set.coef.feedback}, 1);
    bank_write(BANK_LEVELS, {set.coef.level[3], set.coef.level[2], set.coef.level[1],
                             set.coef.level[0]}, 1);
    ctrl_write(CTRL_ADAPT, adapt_word(1'b1));
    commit(5'b10001, 1'b1);
    wait_cycles(SETTLE);
    while (window_cycles != 0) wait_cycles(1);
    measure_on = 1'b1;
    wait_cycles(4 * WINDOW);
    measure_on = 1'b0;
    for (int w = power.size() - 4; w < power.size(); w++) frozen += power[w] / 4.0;
    $display("rounded mean taps frozen: %s, error power %0.2f", coef_text(work_set), frozen);
  endtask

  // RUN

  int frozen_windows = 4;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("start=%s", start)) start = "preset";
    if (!$value$plusargs("noise_rms=%f", noise_rms)) noise_rms = 1.0;
    if (!$value$plusargs("cycles=%d", adapt_cycles)) adapt_cycles = 60000;
    if (!$value$plusargs("mu_ffe=%d", mu_ffe)) mu_ffe = 6;
    if (!$value$plusargs("mu_level=%d", mu_level)) mu_level = 6;
    if (!$value$plusargs("mu_fb=%d", mu_fb)) mu_fb = 6;
    if (!$value$plusargs("cases_dir=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (start != "preset" && start != "cursor") $fatal(1, "unknown start %s", start);
    $display("TEST adapt_conv_%s starting: variant %s, LANES %0d", start,
             (VARIANT == VARIANT_LR) ? "LR" : "SR", LANES);

    taps = new({cases_dir, (VARIANT == VARIANT_LR) ? "/taps_lr.txt" : "/taps_sr.txt"});
    power_on();
    make_channel();
    channel_on = 1'b1;
    configure();
    settle_manual();
    $display("start %s", coef_text(work_set));

    sink.armed = 1'b1;
    measure_on = 1'b1;
    wait_cycles(frozen_windows * WINDOW);

    // The unfreezing commit ends on a window boundary so that no window mixes the two
    while (window_cycles != 0) wait_cycles(1);
    ctrl_write(CTRL_ADAPT, adapt_word(1'b0));
    commit(MASK_CTRL);
    frozen_windows = power.size();
    wait_cycles(adapt_cycles - FINAL_WINDOWS * WINDOW);
    tail_on = 1'b1;
    wait_cycles(FINAL_WINDOWS * WINDOW);
    while (window_cycles != 0) wait_cycles(1);
    tail_on = 1'b0;
    measure_on = 1'b0;

    report(frozen_windows);
    if ($test$plusargs("refreeze")) refreeze();
    if (failures == 0) begin
      $display("TEST adapt_conv_%s PASSED", start);
      $finish;
    end else begin
      $display("TEST adapt_conv_%s FAILED (%0d failed checks)", start, failures);
      $fatal(1, "test failed");
    end
  end

endmodule
