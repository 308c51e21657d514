module stg_env_smoke_tb;
  timeunit 1ns; timeprecision 1ps;

  import stg_tb_pkg::*;

  localparam int LANES = 32;
  localparam int PI_LATENCY = 4;

  typedef logic [LANES*ADC_BITS-1:0] adc_block_t;
  typedef logic [2*LANES-1:0] rx_block_t;

  int    failures = 0;
  int    checks = 0;
  string cases_dir;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAILED: %s", message);
    end
  endfunction

  // INDEPENDENT PULSE TABLE

  real table_values[];
  int  table_spu;
  int  table_start;

  function automatic void read_table(string path);
    int    file = $fopen(path, "r");
    string line;
    string key;
    int    value;
    int    keys = 0;
    int    filled = 0;
    real   sample;
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(line, file) > 0) begin
      if (line[0] == "#") continue;
      if (keys < 3) begin
        void'($sscanf(line, "%s %d", key, value));
        if (key == "samples_per_ui") table_spu = value;
        if (key == "start_ui") table_start = value;
        if (key == "points") table_values = new[value];
        keys++;
      end else if ($sscanf(line, "%f", sample) == 1) begin
        table_values[filled++] = sample;
      end
    end
    $fclose(file);
    check(filled == table_values.size() && filled > 0, "test reads the pulse table");
  endfunction

  function automatic real table_point(int index);
    return (index >= 0 && index < table_values.size()) ? table_values[index] : 0.0;
  endfunction

  function automatic real pulse_at(real tau);
    real position = (tau - table_start) * table_spu;
    int  index = int'($floor(position));
    real weight = position - index;
    return (1.0 - weight) * table_point(index) + weight * table_point(index + 1);
  endfunction

  // MAPPING AND PRECODER

  task automatic test_mapping();
    stg_tx_model tx = new(PATTERN_RANDOM, 11, 1);
    int          previous = 0;
    int          wrong = 0;
    for (int i = 0; i < 4; i++) check(gray_to_index(index_to_gray(i)) == i, "gray round trip");
    check(gray_to_index(2'b10) == 3 && gray_to_index(2'b11) == 2, "gray order 00,01,11,10");
    check(index_to_level(0) == -3 && index_to_level(3) == 3, "level of index");
    check(vga_gain(6'd32) == 1.0, "VGA gain 1.0 at code 32");
    check(vga_gain(6'd36) > 1.122 && vga_gain(6'd36) < 1.123, "VGA 1 dB per 4 codes");

    repeat (20000) void'(tx.next_level());
    foreach (tx.sent[i]) begin
      int decoded = (tx.sent[i].index + previous) % 4;
      if (index_to_gray(decoded) != tx.sent[i].bits) wrong++;
      previous = tx.sent[i].index;
    end
    check(wrong == 0 && tx.sent.size() == 20000, "(1+D) mod 4 undoes the precoder");
  endtask

  // PRBS

  task automatic collect_bits(pattern_e pattern, int count, ref bit bits[$]);
    stg_tx_model tx = new(pattern, 5);
    repeat ((count + 1) / 2) void'(tx.next_level());
    foreach (tx.sent[i]) begin
      bits.push_back(tx.sent[i].bits[1]);
      bits.push_back(tx.sent[i].bits[0]);
    end
  endtask

  function automatic bit has_period(ref bit bits[$], input int period);
    for (int k = 0; k + period < bits.size(); k++) if (bits[k] != bits[k+period]) return 0;
    return 1;
  endfunction

  task automatic test_prbs();
    bit prbs7[$];
    bit prbs15[$];
    bit prbs31[$];
    int ones = 0;
    int broken = 0;
    collect_bits(PATTERN_PRBS7, 600, prbs7);
    collect_bits(PATTERN_PRBS15, 70000, prbs15);
    collect_bits(PATTERN_PRBS31, 100000, prbs31);

    check(has_period(prbs7, 127) && !has_period(prbs7, 1), "PRBS7 period 127");
    check(has_period(prbs15, 32767) && !has_period(prbs15, 32767 / 7) && !has_period(prbs15, 32767 / 31) &&
          !has_period(prbs15, 32767 / 151), "PRBS15 period 32767");
    for (int k = 31; k < prbs31.size(); k++) if (prbs31[k] != (prbs31[k-31] ^ prbs31[k-28])) broken++;
    foreach (prbs31[k]) ones += prbs31[k];
    check(broken == 0, "PRBS31 follows x^31 + x^28 + 1");
    check(ones > 49000 && ones < 51000, $sformatf("PRBS31 balance, %0d ones in 100000", ones));
  endtask

  // GAUSSIAN SOURCE

  task automatic test_gaussian();
    stg_rng rng = new(99);
    stg_rng same = new(99);
    real    sum = 0.0;
    real    power = 0.0;
    int     tails = 0;
    int     differ = 0;
    for (int i = 0; i < 200000; i++) begin
      real value = rng.gaussian();
      if (value != same.gaussian()) differ++;
      sum += value;
      power += value * value;
      if (value > 3.0 || value < -3.0) tails++;
    end
    check(differ == 0, "same seed, same sequence");
    check(sum / 200000.0 < 0.01 && sum / 200000.0 > -0.01, "Gaussian mean");
    check(power / 200000.0 > 0.98 && power / 200000.0 < 1.02, "Gaussian variance");
    check(tails > 400 && tails < 680, $sformatf("Gaussian tails beyond 3 sigma: %0d of 200000", tails));
  endtask

  // PHASE INTERPOLATOR

  task automatic test_pi();
    stg_pi_model pi = new(2);
    bit [6:0]    codes[] = '{10, 127, 0, 1, 64, 70, 70, 6, 6, 6};
    longint      expected[] = '{0, 0, 10, -1, 0, 1, 64, 70, 70, 6};
    foreach (codes[i]) begin
      longint phase = pi.step(codes[i]);
      check(phase == expected[i], $sformatf("PI phase at step %0d: %0d, expected %0d", i, phase,
                                             expected[i]));
    end
  endtask

  // CHANNEL, PI AND ADC AGAINST A DIRECT SUM

  task automatic test_channel(int blocks, real ppm, int check_first, int check_last);
    stg_tx_model          tx = new(PATTERN_PRBS15, 3);
    stg_channel_model     channel;
    stg_pi_model          pi = new(PI_LATENCY);
    stg_adc_model #(LANES) adc;
    real                  tx_fir[$] = '{-0.05, 0.9, -0.05};
    adc_block_t           data[$];
    logic [4:0]           slices[$];
    logic                 valids[$];
    bit [6:0]             codes[$];
    bit [5:0]             vga_codes[$];
    real                  line[];
    longint               phase = 0;
    bit [6:0]             applied = 0;
    int                   mismatched = 0;
    int                   ties = 0;
    int                   compared = 0;
    int                   symbols;
    int                   stored = 0;

    tx.set_fir(tx_fir, 1);
    channel = new(tx, {cases_dir, "/pulse_lr.txt"}, 21);
    channel.ppm = ppm;
    channel.sj_amplitude = 0.2;
    channel.sj_frequency = 0.0013;
    adc = new(channel, pi);
    adc.first_slice = 5;
    adc.scatter_slices(8, 2.0, 0.02);

    // Steady rotation with occasional large steps and wraps
    for (int c = 0; c < blocks; c++) begin
      adc_block_t block;
      logic [4:0] slice;
      logic       valid;
      bit [6:0]   code = 7'((c * 5 + ((c % 9 == 0) ? 60 : 0)) % 128);
      bit [5:0]   vga = 6'(32 + (c / 7) % 9 - 4);
      adc.next_block(code, vga, 4'd8, c % 13 == 6, block, slice, valid);
      codes.push_back(code);
      vga_codes.push_back(vga);
      if (c < check_first || c >= blocks - check_last) begin
        data.push_back(block);
        slices.push_back(slice);
        valids.push_back(valid);
      end
    end

    // line levels after the Tx FIR, from the transmitted indices
    symbols = tx.sent.size();
    line = new[symbols];
    for (int m = 0; m < symbols; m++) begin
      line[m] = 0.0;
      for (int j = 0; j < 3; j++)
        if (m + 1 - j >= 0 && m + 1 - j < symbols)
          line[m] += tx_fir[j] * index_to_level(tx.sent[m+1-j].index);
    end

    for (int c = 0; c < blocks; c++) begin
      bit [6:0] arriving = c >= PI_LATENCY ? codes[c-PI_LATENCY] : 7'd0;
      phase += longint'(signed'(7'(arriving - applied)));
      applied = arriving;
      if (!(c < check_first || c >= blocks - check_last)) continue;
      if (c != blocks - 1) begin
        check(valids[stored] == (c % 13 != 6), "adc_valid follows the drop request");
        check(slices[stored] == 5'((longint'(c) * LANES + 5) % 32), "adc_slice of lane 0");
        if (valids[stored]) begin
          for (int lane = 0; lane < LANES; lane++) begin
            longint n = longint'(c) * LANES + longint'(lane);
            int     s = int'((n + 5) % 32);
            real    cycles = 0.0013 * real'(n);
            real    t = real'(n) * (1.0 + ppm * 1.0e-6) + real'(phase) / 128.0 +
                0.2 * $sin(2.0 * 3.141592653589793 * (cycles - $floor(cycles)));
            real    value = 0.0;
            real    scaled;
            int     expected;
            int     model = int'(signed'(data[stored][lane*ADC_BITS+:ADC_BITS]));
            for (longint m = longint'($floor(t)) - 50; m <= longint'($floor(t)) + 6; m++)
              if (m >= 0 && m < longint'(symbols)) value += line[m] * pulse_at(t - real'(m));
            scaled = adc.slice_gain[s] * vga_gain(vga_codes[c]) * value + adc.slice_offset[s];
            expected = int'($floor(scaled + 0.5));
            if (expected < ADC_MIN) expected = ADC_MIN;
            if (expected > ADC_MAX) expected = ADC_MAX;
            compared++;
            if (model != expected) begin
              // summation order may differ right at a rounding boundary
              real distance = scaled + 0.5 - $floor(scaled + 0.5);
              if (distance < 1.0e-6 || distance > 1.0 - 1.0e-6) ties++;
              else begin
                mismatched++;
                if (mismatched <= 5)
                  $display("  sample %0d: model %0d, direct %0d (%f)", n, model, expected, scaled);
              end
            end
          end
        end
      end
      stored++;
    end
    check(mismatched == 0 && compared > 0, $sformatf(
          "ADC codes at %0.0f ppm match the direct sum (%0d compared, %0d wrong, %0d at rounding ties)",
          ppm, compared, mismatched, ties));
  endtask

  // RANDOM JITTER AND NOISE

  task automatic test_impairments();
    stg_tx_model      clean_tx = new(PATTERN_PRBS31, 4);
    stg_tx_model      noisy_tx = new(PATTERN_PRBS31, 4);
    stg_tx_model      jitter_tx = new(PATTERN_PRBS31, 4);
    stg_channel_model clean = new(clean_tx, {cases_dir, "/pulse_sr.txt"}, 1);
    stg_channel_model noisy = new(noisy_tx, {cases_dir, "/pulse_sr.txt"}, 1);
    stg_channel_model jittery = new(jitter_tx, {cases_dir, "/pulse_sr.txt"}, 1);
    real              sum = 0.0;
    real              power = 0.0;
    real              jitter_power = 0.0;
    real              slope_power = 0.0;
    noisy.noise_rms = 2.0;
    jittery.rj_rms = 0.01;
    for (int n = 0; n < 50000; n++) begin
      real reference = clean.next_sample(64, 1.0);
      real difference = noisy.next_sample(64, 1.0) - reference;
      real slope = clean.value_at(longint'(n), 0.505) - clean.value_at(longint'(n), 0.495);
      sum += difference;
      power += difference * difference;
      difference = jittery.next_sample(64, 1.0) - reference;
      jitter_power += difference * difference;
      slope_power += slope * slope;
    end
    check(power / 50000.0 > 3.9 && power / 50000.0 < 4.1, $sformatf("AWGN power %f, expected 4",
                                                                     power / 50000.0));
    check(sum / 50000.0 < 0.03 && sum / 50000.0 > -0.03, "AWGN mean");
    // small jitter acts through the slope: E[(slope/0.01 * 0.01 * g)^2]
    check(jitter_power > 0.8 * slope_power && jitter_power < 1.2 * slope_power,
          $sformatf("random jitter power %f against slope estimate %f", jitter_power, slope_power));
  endtask

  // PCS SINK

  task automatic test_sink();
    stg_tx_model        reference = new(PATTERN_PRBS31, 7);
    stg_tx_model        copy = new(PATTERN_PRBS31, 7);
    stg_pcs_sink #(LANES) sink = new(reference);
    stg_tx_model        lonely = new(PATTERN_PRBS31, 8);
    stg_pcs_sink #(LANES) lost = new(lonely);
    stg_rng             rng = new(17);
    bit [1:0]           bits[$];
    int                 shift = 100;
    longint             errors_before_slip;
    longint             errors_after_slip;

    sink.lane_reverse = 1;
    sink.bit_swap = 1;
    sink.report_errors = 0;

    for (int c = 0; c < 420; c++) begin
      rx_block_t        data;
      logic [LANES-1:0] reliability = '0;
      bit               valid = c % 17 != 3;

      repeat (LANES) begin
        void'(reference.next_level());
        void'(copy.next_level());
        bits.push_back(copy.sent.pop_front().bits);
      end
      if (c == 300) shift = 101;

      for (int j = 0; j < LANES; j++) begin
        longint   position = longint'(c) * LANES + longint'(j) - longint'(shift);
        bit [1:0] symbol = 2'(rng.next64());
        int       lane = LANES - 1 - j;
        if (valid && position >= 0) symbol = bits[position];

        // errors: 1 bit flagged, 2 bits unflagged, and a flagged correct symbol
        if (c == 50 && j == 3) begin
          symbol ^= 2'b01;
          reliability[lane] = 1;
        end
        if (c == 51 && j == 30) symbol ^= 2'b11;
        if (c == 52 && j == 0) reliability[lane] = 1;
        if (c == 53 && j == 9) symbol ^= 2'b10;

        data[2*lane+:2] = {symbol[0], symbol[1]};
      end
      sink.put(data, valid, reliability);
      if (c == 299) errors_before_slip = sink.symbol_errors;
      if (c == 310) errors_after_slip = sink.symbol_errors;
    end

    check(sink.aligned && sink.delay == 101, $sformatf("sink follows the slip (delay %0d)", sink.delay));
    check(errors_before_slip == 3, $sformatf("sink symbol errors %0d, expected 3", errors_before_slip));
    check(sink.bit_errors >= 4, "sink bit errors");
    check(sink.slips == 1, $sformatf("sink slips %0d, expected 1", sink.slips));
    check(sink.symbol_errors == errors_after_slip, "no errors after the slip is taken");
    sink.report("sink self-test");

    // A stream that never matches the transmitter
    lost.max_search_blocks = 10;
    lost.report_errors = 0;
    for (int c = 0; c < 30; c++) begin
      rx_block_t data;
      repeat (LANES) void'(lonely.next_level());
      for (int j = 0; j < LANES; j++) data[2*j+:2] = 2'(rng.next64());
      lost.put(data, 1'b1);
    end
    check(!lost.aligned && lost.gave_up, "sink gives up on unrelated data");
  endtask

  task automatic test_sink_counts();
    stg_tx_model        reference = new(PATTERN_PRBS31, 9);
    stg_tx_model        copy = new(PATTERN_PRBS31, 9);
    stg_pcs_sink #(LANES) sink = new(reference);
    bit [1:0]           bits[$];
    for (int c = 0; c < 40; c++) begin
      rx_block_t        data;
      logic [LANES-1:0] reliability = '0;
      repeat (LANES) begin
        void'(reference.next_level());
        void'(copy.next_level());
        bits.push_back(copy.sent.pop_front().bits);
      end
      for (int j = 0; j < LANES; j++) begin
        longint   o = longint'(c) * LANES + longint'(j);
        bit [1:0] symbol = o >= 40 ? bits[o-40] : 2'b00;
        if (c == 20 && j == 5) begin
          symbol ^= 2'b01;
          reliability[j] = 1;
        end
        if (c == 21 && j == 7) symbol ^= 2'b11;
        if (c == 22 && j == 1) reliability[j] = 1;
        data[2*j+:2] = symbol;
      end
      sink.put(data, 1'b1, reliability);
    end
    check(sink.delay == 40 && sink.symbol_errors == 2 && sink.bit_errors == 3 && sink.flagged == 2 &&
          sink.flagged_wrong == 1 && sink.unflagged_wrong == 1,
          $sformatf("sink counts: delay %0d, %0d symbol, %0d bit, %0d flagged, %0d/%0d wrong", sink.delay,
                    sink.symbol_errors, sink.bit_errors, sink.flagged, sink.flagged_wrong,
                    sink.unflagged_wrong));
  endtask

  // FIXED TAPS END TO END

  task automatic test_taps(string variant, bit precode);
    stg_taps_file          taps = new({cases_dir, "/taps_", variant, ".txt"});
    stg_tx_model           tx = new(PATTERN_PRBS31, 12, precode);
    stg_channel_model      channel;
    stg_pi_model           pi = new(PI_LATENCY);
    stg_adc_model #(LANES) adc;
    stg_pcs_sink #(LANES)  sink;
    int                    samples[$];
    int                    blocks = 1600;
    int                    peak = 0;
    int                    residual = 0;
    int                    references[4][4];
    int                    previous = 0;
    int                    previous_line = 0;
    rx_block_t             data;

    tx.set_fir(taps.tx_fir, taps.tx_main);
    channel = new(tx, {cases_dir, "/pulse_", variant, ".txt"}, 5);
    adc = new(channel, pi);
    sink = new(tx);

    for (int c = 0; c < blocks; c++) begin
      adc_block_t block;
      logic [4:0] slice;
      logic       valid;
      adc.next_block(7'(taps.pi_code), 6'd32, 4'd8, 1'b0, block, slice, valid);
      for (int lane = 0; lane < LANES; lane++)
        samples.push_back(int'(signed'(block[lane*ADC_BITS+:ADC_BITS])));
    end

    // r(s,t) = L[t] + ((h L[s] + 64) >>> 7), th(s,t) = (r(s,t) + r(s,t+1)) >>> 1
    foreach (references[s, t])
      references[s][t] = taps.levels[t] + ((taps.feedback * taps.levels[s] + 64) >>> 7);

    // y(k) = sat8((sum c_j x(k+M-j) + 32) >>> 6), then the 1-tap DFE slicer
    for (int k = 0; k < (blocks - 1) * LANES; k++) begin
      int       total = 32;
      int       y;
      int       decision = 0;
      int       best;
      bit [1:0] symbol;
      for (int j = 0; j < taps.taps; j++) begin
        int position = k + taps.main - j;
        if (position >= 0) total += taps.coefficients[j] * samples[position];
      end
      y = total >>> 6;
      if (y > 127) y = 127;
      if (y < -128) y = -128;
      for (int t = 0; t < 3; t++)
        if (y > ((references[previous][t] + references[previous][t+1]) >>> 1)) decision++;
      best = y - references[previous][decision];
      if (best < 0) best = -best;
      previous = decision;

      // The start of the run sees the silent line before symbol 0 and a DFE
      // that has not settled, so the first blocks stay out of the checks.
      if (k >= 8 * LANES) begin
        if (y > peak) peak = y;
        if (-y > peak) peak = -y;
        if (best > residual) residual = best;
      end

      symbol = index_to_gray(precode ? (decision + previous_line) % 4 : decision);
      previous_line = decision;
      data[2*(k%LANES)+:2] = symbol;
      if (k % LANES == LANES - 1) sink.put(data, k >= 8 * LANES);
    end

    sink.report({"taps_", variant});
    check(sink.aligned && sink.delay == 0, $sformatf("%s: FFE output aligned at delay 0 (%0d)", variant,
                                                      sink.delay));
    check(sink.symbol_errors == 0 && sink.symbols > 40000, $sformatf(
          "%s: fixed taps error-free without noise (%0d errors in %0d)", variant, sink.symbol_errors,
          sink.symbols));
    check(peak < 120, $sformatf("%s: FFE output peak %0d stays within the 8-bit range", variant, peak));
    check(residual < 0.25 * (taps.levels[2] - taps.levels[1]), $sformatf(
          "%s: largest distance to the reference %0d is inside the eye", variant, residual));
    $display("  %s: FFE output peak %0d, largest distance to the reference %0d", variant, peak, residual);
  endtask

  // APB BFM AGAINST A SMALL SLAVE

  logic pclk = 1'b0;
  bit   pclk_running = 1'b1;

  initial
    forever begin
      #2.5;
      if (pclk_running) pclk = !pclk;
    end

  stg_apb_if apb (.pclk(pclk));

  logic [31:0] registers[16];
  int          accesses;
  int          protocol_errors;
  logic        setup_seen;
  logic [11:0] setup_address;

  assign apb.pready = 1'b1;
  assign apb.pslverr = apb.psel && apb.penable && apb.paddr >= 12'h040;
  assign apb.prdata = (apb.psel && apb.penable && !apb.pwrite && apb.paddr < 12'h040) ?
      registers[apb.paddr[5:2]] : '0;

  always_ff @(posedge pclk) begin
    if (!apb.presetn) begin
      foreach (registers[i]) registers[i] <= '0;
      setup_seen <= 1'b0;
      accesses <= 0;
      protocol_errors <= 0;
    end else begin
      if (apb.psel && !apb.penable) begin
        setup_seen <= 1'b1;
        setup_address <= apb.paddr;
      end
      if (apb.psel && apb.penable) begin
        if (!setup_seen || setup_address != apb.paddr) protocol_errors <= protocol_errors + 1;
        setup_seen <= 1'b0;
        accesses <= accesses + 1;
        if (apb.pwrite && apb.paddr < 12'h040)
          for (int b = 0; b < 4; b++)
            if (apb.pstrb[b]) registers[apb.paddr[5:2]][8*b+:8] <= apb.pwdata[8*b+:8];
      end
      if (apb.penable && !apb.psel) protocol_errors <= protocol_errors + 1;
    end
  end

  task automatic test_apb();
    logic [31:0] data;
    logic        slverr;
    bit          done = 0;
    int          accesses_before;

    apb.presetn = 1'b0;
    repeat (3) @(posedge pclk);
    apb.presetn = 1'b1;

    apb.write(12'h004, 32'ha5a5_1234, 4'hf, slverr);
    check(!slverr, "APB write without error");
    apb.write(12'h004, 32'h0000_ff00, 4'b0010, slverr);
    apb.read(12'h004, data, slverr);
    check(data == 32'ha5a5_ff34 && !slverr, $sformatf("APB strobes and read back (0x%08h)", data));
    apb.read(12'h100, data, slverr);
    check(slverr && data == 0, "APB slave error returned");

    // clock stopped in the middle of a write
    accesses_before = accesses;
    fork
      begin
        apb.write(12'h008, 32'hdead_beef, 4'hf, slverr);
        done = 1;
      end
    join_none
    @(posedge pclk);
    @(posedge pclk);
    pclk_running = 0;
    #200;
    check(!done && accesses == accesses_before && registers[2] == 0, "APB write waits while pclk is stopped");
    pclk_running = 1;
    wait (done);
    check(registers[2] == 32'hdead_beef && accesses == accesses_before + 1, "APB write completes after restart");

    // clock stopped accesses_before a read starts
    done = 0;
    pclk_running = 0;
    #20;
    fork
      begin
        apb.read(12'h008, data, slverr);
        done = 1;
      end
    join_none
    #200;
    check(!done, "APB read waits for the clock");
    pclk_running = 1;
    wait (done);
    check(data == 32'hdead_beef && !slverr, "APB read completes after restart");
    check(protocol_errors == 0, "APB setup and access phases");
  endtask

  // RUN

  initial begin
    if (!$value$plusargs("cases_dir=%s", cases_dir)) cases_dir = "dv/tests/cases";
    read_table({cases_dir, "/pulse_lr.txt"});

    test_mapping();
    test_prbs();
    test_gaussian();
    test_pi();
    test_channel(300, 150.0, 150, 20);
    test_channel(40000, -300.0, 4, 8);
    test_impairments();
    test_sink();
    test_sink_counts();
    test_taps("sr", 0);
    test_taps("lr", 1);
    test_apb();

    if (failures == 0) $display("PASSED: stg_env_smoke_tb, %0d checks", checks);
    else $display("FAILED: stg_env_smoke_tb, %0d of %0d checks", failures, checks);
    if (failures != 0) $fatal(1, "environment smoke test failed");
    $finish;
  end

endmodule
